#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its tests."""

import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SKIP_LINKS = {"rtl", "build", ".git"}

# Units whose logic differs between the builds, so their mutants also meet the paged list
PAGED_UNITS = {"ctrl", "hist", "meta", "flush"}


def read_table(path):
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def prepare(row, work):
    # Copy the RTL and link the rest of the tree
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    for entry in ROOT.iterdir():
        if entry.name not in SKIP_LINKS:
            (work / entry.name).symlink_to(entry)

    # Find the drawn line, which later edits may have moved
    target = work / row["file"]
    if not target.exists():
        return False
    lines = target.read_text().splitlines(keepends=True)
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda candidate: abs(candidate + 1 - int(row["line"])))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def run_list(binary, test_list, log_dir, jobs):
    command = [sys.executable, str(ROOT / "dv/scripts/run_tests.py"), "--binary", str(binary),
               "--list", str(test_list), "--log-dir", str(log_dir), "--jobs", str(jobs)]
    result = subprocess.run(command, capture_output=True, text=True)
    killers = []
    passers = []
    for line in result.stdout.splitlines():
        if line.startswith("FAIL ") and "time limit" not in line and "not found" not in line:
            killers.append(line.split()[1].rstrip(":"))
        elif line.startswith("PASS "):
            passers.append(line.split()[1])
    return killers, passers


def run_mutant(row, options):
    work = ROOT / "build/mutants" / row["id"]
    if not prepare(row, work):
        return row["id"], "line gone", ""

    # A row that names a list of its own runs that list alone, and every test
    # in it must fail. A list named paged_* runs on the paged build.
    lists = [name.strip() for name in row["test"].split(",") if name.strip()]
    own_list = bool(lists) and Path(options.test_list).name not in lists
    if own_list:
        targets = [(options.paged_binary_target if name.startswith("paged_") else options.binary_target,
                    Path(options.test_list).parent / name) for name in lists]
    else:
        targets = [(options.binary_target, Path(options.test_list))]
        if row["unit"] == "fill":
            targets.append((options.fill_binary_target, Path(options.fill_test_list)))
        if row["unit"] in PAGED_UNITS:
            targets.append((options.paged_binary_target, Path(options.paged_test_list)))

    killers = []
    for binary_target, test_list in targets:
        if not (ROOT / test_list).is_file():
            return row["id"], "list missing", str(test_list)
        build = subprocess.run(["make", "-C", str(work), "-f", str(ROOT / "Makefile"), binary_target],
                               capture_output=True, text=True)
        if build.returncode != 0:
            (work / "build.log").write_text(build.stdout + build.stderr)
            return row["id"], "does not build", ""
        found, passed = run_list(work / binary_target, ROOT / test_list, work / "logs", options.test_jobs)
        if own_list and passed:
            return row["id"], "survived", "passed: " + ", ".join(passed)
        killers.extend(found)
        if killers:
            break
    if killers:
        return row["id"], "killed", ", ".join(killers) if own_list else killers[0]
    return row["id"], "survived", ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="", help="comma-separated units to run, default all")
    parser.add_argument("--ids", default="", help="comma-separated mutant ids to run, default all")
    parser.add_argument("--binary-target", required=True)
    parser.add_argument("--fill-binary-target", required=True)
    parser.add_argument("--paged-binary-target", required=True)
    parser.add_argument("--test-list", default="dv/mutants/kill_tests.txt")
    parser.add_argument("--fill-test-list", default="dv/mutants/fill_kill_tests.txt")
    parser.add_argument("--paged-test-list", default="dv/mutants/paged_kill_tests.txt")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 4))
    parser.add_argument("--test-jobs", type=int, default=4)
    options = parser.parse_args()

    rows = read_table(ROOT / options.table)
    units = set(filter(None, options.units.split(",")))
    ids = set(filter(None, options.ids.split(",")))
    rows = [row for row in rows if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    waived = {row["id"] for row in rows if row.get("waiver", "").strip()}
    print(f"mutants: running {len(rows)} mutants, {options.jobs} at a time", flush=True)

    results = {}
    killers = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_mutant, row, options) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            mutant, outcome, killer = future.result()
            results[mutant] = outcome
            killers[mutant] = killer
            note = f" by {killer}" if outcome == "killed" else (f" ({killer})" if killer else "")
            print(f"{mutant}: {outcome}{note}", flush=True)

    # Record each outcome beside its row
    report = ROOT / "build/mutants/results.tsv"
    report.parent.mkdir(parents=True, exist_ok=True)
    with open(report, "w") as handle:
        handle.write("id\tunit\toutcome\tdetail\n")
        for row in rows:
            handle.write(f"{row['id']}\t{row['unit']}\t{results[row['id']]}\t{killers[row['id']]}\n")
    print(f"mutants: outcomes written to {report.relative_to(ROOT)}")

    survivors = [m for m, outcome in results.items() if outcome == "survived" and m not in waived]
    unusable = [m for m, outcome in results.items() if outcome in ("line gone", "does not build", "list missing")]
    killed = sum(1 for outcome in results.values() if outcome == "killed")
    print(f"mutants: {killed} killed, {len(survivors)} survived, {len(waived)} waived, "
          f"{len(unusable)} unusable ({', '.join(sorted(unusable)) or 'none'})")
    if unusable:
        print("mutants: an unusable row must leave the table in a commit of its own", file=sys.stderr)
    sys.exit(1 if survivors or unusable else 0)


if __name__ == "__main__":
    main()
