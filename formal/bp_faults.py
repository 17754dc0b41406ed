#!/usr/bin/env python3
"""Planted faults for the engine's bound properties"""

import argparse
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Each fault: name, file, line as it stands, line with the fault, bench binary,
# test, seed, and the assertion that must stop the run
FAULTS = [
    ("bank_no_forward", "rtl/units/lhj_bp_build_bank.sv",
     "read_q.forward <= read_valid_q && (read_q.update.row == queue_head.row);",
     "read_q.forward <= 1'b0;",
     "build/bp_build_tb/lhj_bp_build_tb", "same_bucket", "1", "BankLink_A"),
    ("seq_slow_abort", "rtl/units/lhj_bp_ctrl_seq.sv",
     "localparam int unsigned ABORT_IDLE_CYCLES = 2;",
     "localparam int unsigned ABORT_IDLE_CYCLES = 3;",
     "build/bp_ctrl_tb/lhj_bp_ctrl_tb", "abort_timing", "1", "SeqPostBound_A"),
    ("wr_wrong_slot_freed", "rtl/units/lhj_bp_wr.sv",
     "if (b_fire) slot_free_q[m_axi_bid_i] <= 1'b1;",
     "if (b_fire) slot_free_q[m_axi_bid_i ^ 4'd1] <= 1'b1;",
     "build/bp_wr_tb/lhj_bp_wr_tb", "random_dense", "1", "WrSlotsHeld_A"),
    ("probe_early_free", "rtl/units/lhj_bp_probe_context.sv",
     "end else if (!match && !held && sent_q[context_id]) begin",
     "end else if (1'b0) begin",
     "build/bp_probe_tb/lhj_bp_probe_tb", "long_chains", "1", "ProbeNoWriteOwned_A"),
    ("emit_lost_result", "rtl/units/lhj_bp_emit.sv",
     "assign result_low_next = {1'b0, result_low_q} + (COUNT_HALF_W + 1)'(taken_results_q);",
     "assign result_low_next = {1'b0, result_low_q} + (COUNT_HALF_W + 1)'(taken_results_q[0]);",
     "build/bp_emit_tb/lhj_bp_emit_tb", "random_jobs", "1", "EmitResultCount_A"),
]


# Copy the working tree's files, so the fault never touches it
def make_copy(target):
    if os.path.exists(target):
        shutil.rmtree(target)
    listing = ["git", "ls-files", "--cached", "--others", "--exclude-standard"]
    files = subprocess.run(listing, cwd=ROOT, check=True, capture_output=True, text=True).stdout.split()
    for name in files:
        source = os.path.join(ROOT, name)
        if not os.path.isfile(source):
            continue
        os.makedirs(os.path.join(target, os.path.dirname(name)), exist_ok=True)
        shutil.copy2(source, os.path.join(target, name))


def plant(target, path, old, new):
    full = os.path.join(target, path)
    with open(full, encoding="utf-8") as handle:
        text = handle.read()
    if text.count(old) != 1:
        return f"line not found once in {path}"
    with open(full, "w", encoding="utf-8") as handle:
        handle.write(text.replace(old, new))
    return ""


def run_fault(fault, build_dir, jobs):
    name, path, old, new, binary, test, seed, assertion = fault
    target = os.path.join(build_dir, name)
    print(f"faults: {name}: copying and planting", flush=True)
    make_copy(target)
    error = plant(target, path, old, new)
    if error:
        return False, error
    print(f"faults: {name}: building {binary}", flush=True)
    build = subprocess.run(["make", f"JOBS={jobs}", binary], cwd=target, capture_output=True, text=True)
    if build.returncode != 0:
        return False, "build failed: " + (build.stdout + build.stderr).strip().splitlines()[-1]
    print(f"faults: {name}: running {test} {seed}", flush=True)
    run = subprocess.run([os.path.join(target, binary), "--test", test, "--seed", seed], cwd=target,
                         capture_output=True, text=True, timeout=1800)
    output = run.stdout + run.stderr
    with open(os.path.join(target, "run.log"), "w", encoding="utf-8") as handle:
        handle.write(output)
    fired = re.search(rf"\b{assertion}\b.*failed", output)
    if run.returncode != 0 and fired:
        return True, f"{assertion} fired"
    first = re.search(r"Assertion failed in \S+", output)
    seen = first.group(0) if first else "no assertion failed"
    return False, f"exit {run.returncode}, {seen}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/faults")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--filter", default="")
    args = parser.parse_args()

    build_dir = os.path.join(ROOT, args.build)
    os.makedirs(build_dir, exist_ok=True)
    selected = [fault for fault in FAULTS if re.search(args.filter, fault[0])]
    caught = 0
    for fault in selected:
        ok, detail = run_fault(fault, build_dir, args.jobs)
        print(f"faults: {fault[0]:<20} {'CAUGHT' if ok else 'MISSED'} ({detail})", flush=True)
        caught += ok
    print(f"{caught} caught, {len(selected) - caught} missed", flush=True)
    return 0 if caught == len(selected) else 1


if __name__ == "__main__":
    sys.exit(main())
