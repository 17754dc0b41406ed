#!/usr/bin/env python3
"""Formal proof runner"""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Proofs as (name, sby file, task)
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
    ("hash", "formal/lhj_hash.sby", None),
    ("flush_credits", "formal/lhj_flush.sby", None),
    ("fill_bank_state", "formal/lhj_fill_bank.sby", "state"),
    ("fill_bank_rows", "formal/lhj_fill_bank.sby", "rows"),
    ("fill_bank_words", "formal/lhj_fill_bank.sby", "words"),
    ("fill_drain_order", "formal/lhj_fill_drain.sby", "order"),
    ("fill_drain_complete", "formal/lhj_fill_drain.sby", "complete"),
    ("fill_readout", "formal/lhj_fill_readout.sby", None),
]


def run_proof(proof, build_dir, timeout):
    name, sby_file, task = proof
    work_dir = os.path.join(build_dir, name)
    command = ["sby", "-f", "-d", work_dir, sby_file]
    if task:
        command.append(task)
    start = time.monotonic()
    process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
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
    args = parser.parse_args()

    selected = [proof for proof in PROOFS if re.search(args.filter, proof[0])]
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
