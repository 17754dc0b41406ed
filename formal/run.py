#!/usr/bin/env python3
"""Formal proof runner"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Proofs as (name, sby file, task), and mutant equivalences as (name, eqy file, mutant id)
PROOFS = [
    ("fifo_depth2", "formal/lhj_fifo.sby", "depth2"),
    ("fifo_depth3", "formal/lhj_fifo.sby", "depth3"),
    ("fifo_depth4", "formal/lhj_fifo.sby", "depth4"),
    ("mwq_push2_depth4", "formal/lhj_mwq.sby", "push2_depth4"),
    ("mwq_push4_depth4", "formal/lhj_mwq.sby", "push4_depth4"),
    ("mwq_push4_depth8", "formal/lhj_mwq.sby", "push4_depth8"),
    ("rd_ownership", "formal/lhj_rd.sby", "ownership"),
    ("rd_counts", "formal/lhj_rd.sby", "counts"),
    ("rd_rotate", "formal/lhj_rd_rotate.sby", None),
    ("hash", "formal/lhj_hash.sby", "partition"),
    ("hash_bucket", "formal/lhj_hash.sby", "bucket"),
    ("flush_credits", "formal/lhj_flush.sby", "credits"),
    ("flush_order", "formal/lhj_flush.sby", "order"),
    ("hist_bank_rows2", "formal/lhj_hist_bank.sby", "rows2"),
    ("hist_bank_rows4", "formal/lhj_hist_bank.sby", "rows4"),
    ("ctrl_seq_contiguous", "formal/lhj_ctrl_seq.sby", "contiguous"),
    ("ctrl_seq_paged", "formal/lhj_ctrl_seq.sby", "paged"),
    ("ctrl_seq_differs", "formal/lhj_ctrl_seq.sby", "differs"),
    ("mutant_m22_equiv", "formal/lhj_ctrl_m22.eqy", "M22"),
    ("fill_bank_state", "formal/lhj_fill_bank.sby", "state"),
    ("fill_bank_rows", "formal/lhj_fill_bank.sby", "rows"),
    ("fill_bank_words", "formal/lhj_fill_bank.sby", "words"),
    ("fill_drain_order", "formal/lhj_fill_drain.sby", "order"),
    ("fill_drain_complete", "formal/lhj_fill_drain.sby", "complete"),
    ("mutant_m36_equiv", "formal/lhj_fill_drain_equiv.eqy", "M36"),
    ("mutant_m37_equiv", "formal/lhj_fill_drain_equiv.eqy", "M37"),
    ("fill_readout", "formal/lhj_fill_readout.sby", None),
    ("meta_page_close_bound", "formal/lhj_meta_page.sby", "bound"),
    ("meta_page_close_reach", "formal/lhj_meta_page.sby", "reach"),
    ("meta_page_walk", "formal/lhj_meta_page.sby", "walk"),
    ("meta_page_walk_reach", "formal/lhj_meta_page.sby", "walk_reach"),
    ("hist_page_count", "formal/lhj_hist_page.sby", "count"),
    ("hist_page_derived", "formal/lhj_hist_page.sby", "derived"),
    ("hist_page_reach", "formal/lhj_hist_page.sby", "reach"),
    ("bp_build_bank4", "formal/lhj_bp_build_bank.sby", "depth4"),
    ("bp_build_bank8", "formal/lhj_bp_build_bank.sby", "depth8"),
    ("bp_build_bank_reach", "formal/lhj_bp_build_bank.sby", "reach"),
    ("bp_ctrl_seq", "formal/lhj_bp_ctrl_seq.sby", None),
    ("bp_wr", "formal/lhj_bp_wr.sby", "slots4"),
    ("bp_wr_reach", "formal/lhj_bp_wr.sby", "reach"),
    ("bp_emit_contexts", "formal/lhj_bp_emit.sby", "contexts"),
    ("bp_emit_counts", "formal/lhj_bp_emit.sby", "counts"),
    ("bp_emit_reach", "formal/lhj_bp_emit.sby", "reach"),
]
MUTANT_TABLE = os.path.join(ROOT, "dv/mutants/mutants.tsv")

# Refactor equivalences as (name, eqy file, gold commit, gate commit), where a
# gate commit of None stands for the working tree. They prove a module split
# equal to the module before it, so they run only with --refactors.
BEFORE_SPLIT = "5329b60db6ac12c5680d91168ca936f465022192"
RD_WALK_SPLIT = "c6066cd377fe6d98bd3ce29ca06cae7951fa72ce"
REFACTORS = [
    ("rd_walk_partitioner", "formal/lhj_rd_walk_equiv.eqy", BEFORE_SPLIT, None),
    ("rd_walk_engine", "formal/lhj_rd_walk_bp_equiv.eqy", BEFORE_SPLIT, RD_WALK_SPLIT),
    ("regs_core_contiguous", "formal/lhj_regs_core_contiguous_equiv.eqy", BEFORE_SPLIT, None),
    ("regs_core_paged", "formal/lhj_regs_core_paged_equiv.eqy", BEFORE_SPLIT, None),
    ("regs_core_engine", "formal/lhj_regs_core_bp_equiv.eqy", BEFORE_SPLIT, None),
]


# Lay out the RTL of a commit, or of the working tree, in a folder
def export_rtl(commit, target):
    if commit is None:
        shutil.copytree(os.path.join(ROOT, "rtl"), target)
        return ""
    os.makedirs(target)
    archive = subprocess.run(["git", "-C", ROOT, "archive", commit, "rtl"], capture_output=True)
    if archive.returncode != 0:
        return f"commit {commit} not found: {archive.stderr.decode(errors='replace').strip()}"
    unpack = subprocess.run(["tar", "-x", "--strip-components=1", "-C", target], input=archive.stdout,
                            capture_output=True)
    if unpack.returncode != 0:
        return f"cannot unpack the RTL of {commit}"
    return ""


def prepare_refactor(gold_commit, gate_commit, source_dir):
    if os.path.exists(source_dir):
        shutil.rmtree(source_dir)
    os.makedirs(source_dir)
    return (export_rtl(gold_commit, os.path.join(source_dir, "gold")) or
            export_rtl(gate_commit, os.path.join(source_dir, "gate")))


# Lay out the original RTL as gold and a mutated copy as gate
# The line is found by its text, as the mutant runner does, because later
# edits may have moved it.
def prepare_mutant(mutant_id, source_dir):
    with open(MUTANT_TABLE, newline="", encoding="utf-8") as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t") if row["id"] == mutant_id]
    if not rows:
        return f"mutant {mutant_id} is not in the table"
    row = rows[0]
    if os.path.exists(source_dir):
        shutil.rmtree(source_dir)
    os.makedirs(source_dir)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(source_dir, "gold"))
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(source_dir, "gate"))
    shutil.copytree(os.path.join(ROOT, "formal"), os.path.join(source_dir, "formal"))
    target = os.path.join(source_dir, "gate", os.path.relpath(row["file"], "rtl"))
    with open(target, encoding="utf-8") as handle:
        lines = handle.readlines()
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return f"mutant {mutant_id}: line not found in {row['file']}"
    index = min(matches, key=lambda candidate: abs(candidate + 1 - int(row["line"])))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(target, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    return ""


def proof_command(proof, build_dir):
    name, config, task = proof[:3]
    work_dir = os.path.join(build_dir, name)
    if len(proof) == 4:
        source_dir = os.path.join(build_dir, name + "_src")
        error = prepare_refactor(task, proof[3], source_dir)
        return ["eqy", "-f", "-j", "1", "-d", work_dir, os.path.join(ROOT, config)], source_dir, error
    if config.endswith(".eqy"):
        source_dir = os.path.join(build_dir, name + "_src")
        error = prepare_mutant(task, source_dir)
        # Run the partitions one at a time, because eqy otherwise starts them all at once
        return ["eqy", "-f", "-j", "1", "-d", work_dir, os.path.join(ROOT, config)], source_dir, error
    command = ["sby", "-f", "-d", work_dir, config]
    if task:
        command.append(task)
    return command, ROOT, ""


def run_proof(proof, build_dir, timeout):
    name = proof[0]
    start = time.monotonic()
    command, work_cwd, error = proof_command(proof, build_dir)
    if error:
        return name, False, time.monotonic() - start, error
    process = subprocess.Popen(command, cwd=work_cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        passed = process.returncode == 0 and re.search(r"DONE \(PASS, rc=0\)", output)
        detail = "" if passed else last_status(output)
    except subprocess.TimeoutExpired:
        stop_tree(process.pid)
        process.communicate()
        passed = False
        detail = f"timeout after {timeout} s"
    return name, bool(passed), time.monotonic() - start, detail


# End a proof and its solvers
# sby starts each engine in a group of its own, so the whole tree is found
# through the parent IDs and every process in it is ended by its ID.
def stop_tree(root):
    children = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat", encoding="ascii", errors="replace") as stat:
                parent = int(stat.read().rsplit(")", 1)[1].split()[1])
        except (OSError, IndexError, ValueError):
            continue
        children.setdefault(parent, []).append(int(entry))
    tree = [root]
    for pid in tree:
        tree.extend(children.get(pid, []))
    for pid in reversed(tree):
        try:
            os.kill(pid, signal.SIGTERM)
        except ProcessLookupError:
            pass


def last_status(output):
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", output)
    if done:
        return f"{done[-1][0]}, rc={done[-1][1]}"
    lines = [line for line in output.splitlines() if line.strip()]
    return lines[-1] if lines else "no output"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--filter", default="")
    parser.add_argument("--refactors", action="store_true",
                        help="run the refactor equivalences in place of the proof list")
    args = parser.parse_args()

    selected = [proof for proof in (REFACTORS if args.refactors else PROOFS) if re.search(args.filter, proof[0])]
    build_dir = os.path.join(ROOT, args.build)
    os.makedirs(build_dir, exist_ok=True)
    print(f"formal: {len(selected)} proofs, {args.jobs} at a time", flush=True)

    passed = 0
    failed = 0
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_proof, proof, build_dir, args.timeout) for proof in selected]
        for future in concurrent.futures.as_completed(futures):
            name, ok, seconds, detail = future.result()
            verdict = "PASS" if ok else "FAIL"
            note = f" ({detail})" if detail else ""
            print(f"formal: {name:<20} {verdict} {seconds:7.1f} s{note}", flush=True)
            passed += ok
            failed += not ok

    print(f"formal: total {time.monotonic() - start:.1f} s", flush=True)
    print(f"{passed} passed, {failed} failed", flush=True)
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
