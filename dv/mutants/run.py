#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its tests."""

import argparse
import concurrent.futures
import csv
import os
import shutil
import signal
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SKIP_LINKS = {"rtl", "build", ".git"}

# Units whose logic differs between the builds, so their mutants also meet the paged list
PAGED_UNITS = {"ctrl", "hist", "meta", "flush"}

# Engine rows name lists of dv/tests, each run on the testbench of the same name
ENGINE_UNITS = ["bp_rd", "bp_build", "bp_table", "bp_probe", "bp_emit", "bp_wr", "bp_ctrl"]
ENGINE_LISTS = Path("dv/tests")
ENGINE_TOP_LIST = "bp_tests.txt"

# Stop a unit test after 30 s. Unit tests take a few seconds, so one still
# running has hung past its watchdog, and its time-out, like any other, is no kill.
ENGINE_TEST_TIMEOUT = 30

# Process groups of the running test lists
RUNNERS = set()

# The test that killed each row in the last full run, which is tried first
FIRST_KILLS = Path("dv/mutants/first_kills.tsv")


def read_first_kills(path):
    first = {}
    if not path.is_file():
        return first
    for line in path.read_text().splitlines():
        words = line.split("\t")
        if len(words) == 2 and not line.startswith("#") and words[0] != "id":
            first[words[0]] = words[1]
    return first


def ordered_list(test_list, first, work):
    """Copy a test list with the row's known killer first and the rest by rising time limit"""
    entries = []
    for raw in test_list.read_text().splitlines():
        words = raw.split("#", 1)[0].split()
        if not words:
            continue
        timeout = next((float(word.split("=", 1)[1]) for word in words if word.startswith("timeout=")), 0.0)
        entries.append((words[0] != first, timeout, raw.split("#", 1)[0].strip()))
    entries.sort(key=lambda entry: (entry[0], entry[1]))
    ordered = work / "lists" / test_list.name
    ordered.parent.mkdir(parents=True, exist_ok=True)
    ordered.write_text("".join(entry[2] + "\n" for entry in entries))
    return ordered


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


def is_kill(line):
    return line.startswith("FAIL ") and "time limit" not in line and "not found" not in line


def run_list(binary, test_list, log_dir, jobs):
    command = [sys.executable, str(ROOT / "dv/scripts/run_tests.py"), "--binary", str(binary),
               "--list", str(test_list), "--log-dir", str(log_dir), "--jobs", str(jobs)]
    result = subprocess.run(command, capture_output=True, text=True)
    killers = []
    passers = []
    for line in result.stdout.splitlines():
        if is_kill(line):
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
        # The fill unit testbench builds in a fraction of the top level's time, so fill rows try it first
        targets = [(options.binary_target, Path(options.test_list))]
        if row["unit"] == "fill":
            targets.insert(0, (options.fill_binary_target, Path(options.fill_test_list)))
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
        if own_list:
            found, passed = run_list(work / binary_target, ROOT / test_list, work / "logs", options.test_jobs)
            if passed:
                return row["id"], "survived", "passed: " + ", ".join(passed)
            killers.extend(found)
            continue

        # Any one kill decides the row, so stop at the first
        listed = ordered_list(ROOT / test_list, options.first_kills.get(row["id"]), work)
        killer, _ = run_until_kill(work / binary_target, listed, work / "logs" / test_list.stem,
                                   ["--in-order"], jobs=options.test_jobs)
        if killer:
            killers.append(killer)
            break
    if killers:
        return row["id"], "killed", ", ".join(killers) if own_list else killers[0]
    return row["id"], "survived", ""


def run_until_kill(binary, test_list, log_dir, extra, jobs=1):
    # Stop the runner and its test at the first kill, because a later test
    # cannot change the outcome and may hang until its time-out
    command = [sys.executable, str(ROOT / "dv/scripts/run_tests.py"), "--binary", str(binary),
               "--list", str(test_list), "--log-dir", str(log_dir), "--jobs", str(jobs), *extra]
    timeouts = 0
    with subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.DEVNULL, text=True,
                          start_new_session=True) as runner:
        RUNNERS.add(runner.pid)
        for line in runner.stdout:
            if is_kill(line):
                os.killpg(runner.pid, signal.SIGTERM)
                runner.wait()
                RUNNERS.discard(runner.pid)
                return line.split()[1], timeouts
            if line.startswith("FAIL ") and "time limit" in line:
                timeouts += 1
        runner.wait()
        RUNNERS.discard(runner.pid)
    return None, timeouts


def stop_runners(signum, frame):
    # Stop the test lists, which run in sessions of their own, before leaving
    for group in list(RUNNERS):
        try:
            os.killpg(group, signal.SIGTERM)
        except ProcessLookupError:
            pass
    os._exit(128 + signum)


def engine_binary(list_name):
    bench = list_name[: -len("_tests.txt")]
    return f"build/{bench}_tb/lhj_{bench}_tb"


def run_engine_mutant(row, first_kills):
    work = ROOT / "build/mutants" / row["id"]
    if not prepare(row, work):
        return row["id"], "line gone", ""

    lists = [name.strip() for name in row["test"].split(",") if name.strip()]
    for name in lists:
        if not name.endswith("_tests.txt") or not (ROOT / ENGINE_LISTS / name).is_file():
            return row["id"], "list missing", name

    # Build each testbench on one core from the copy, then stop at the first list that kills
    timeouts = 0
    for name in lists:
        binary_target = engine_binary(name)
        build = subprocess.run(["make", "-C", str(work), "-f", str(ROOT / "Makefile"), "JOBS=1", binary_target],
                               capture_output=True, text=True)
        if build.returncode != 0:
            (work / "build.log").write_text(build.stdout + build.stderr)
            return row["id"], "does not build", name

        # Leave out the rate entries of the top-level list, whose time limits reach 40 minutes
        if name == ENGINE_TOP_LIST:
            extra = ["--skip-rate"]
        else:
            extra = ["--timeout", str(ENGINE_TEST_TIMEOUT)]
        listed = ordered_list(ROOT / ENGINE_LISTS / name, first_kills.get(row["id"]), work)
        killer, list_timeouts = run_until_kill(work / binary_target, listed, work / "logs" / Path(name).stem,
                                               extra + ["--in-order"])
        timeouts += list_timeouts
        if killer:
            return row["id"], "killed", killer
    return row["id"], "survived", f"{timeouts} tests timed out" if timeouts else ""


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
    parser.add_argument("--block", choices=["all", "partitioner", "engine"], default="all")
    parser.add_argument("--engine-units", default="all",
                        help="comma-separated engine units whose rows run, or 'all'")
    parser.add_argument("--engine-jobs", type=int, default=os.cpu_count() or 1,
                        help="engine mutants run at once, each on one core")
    parser.add_argument("--write-first-kills", action="store_true",
                        help=f"write the killer of each killed row into {FIRST_KILLS}")
    options = parser.parse_args()
    options.first_kills = read_first_kills(ROOT / FIRST_KILLS)

    rows = read_table(ROOT / options.table)
    units = set(filter(None, options.units.split(",")))
    ids = set(filter(None, options.ids.split(",")))
    rows = [row for row in rows if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    if options.block != "all":
        rows = [row for row in rows if (row["unit"] in ENGINE_UNITS) == (options.block == "engine")]

    # Leave out the engine rows of units that have not joined the run yet
    joined = set(ENGINE_UNITS) if options.engine_units == "all" else set(filter(None, options.engine_units.split(",")))
    if joined - set(ENGINE_UNITS):
        sys.exit(f"mutants: no engine unit named {', '.join(sorted(joined - set(ENGINE_UNITS)))}")
    waiting = sorted({row["unit"] for row in rows if row["unit"] in ENGINE_UNITS and row["unit"] not in joined})
    rows = [row for row in rows if row["unit"] not in ENGINE_UNITS or row["unit"] in joined]
    if waiting:
        print(f"mutants: leaving out the rows of {', '.join(waiting)}, which have not joined", flush=True)

    waived = {row["id"] for row in rows if row.get("waiver", "").strip()}
    partitioner_rows = [row for row in rows if row["unit"] not in ENGINE_UNITS]
    engine_rows = [row for row in rows if row["unit"] in ENGINE_UNITS]

    results = {}
    killers = {}

    def record(future):
        mutant, outcome, killer = future.result()
        results[mutant] = outcome
        killers[mutant] = killer
        note = f" by {killer}" if outcome == "killed" else (f" ({killer})" if killer else "")
        print(f"{mutant}: {outcome}{note}", flush=True)

    # Run the partitioner's rows, then the engine's
    signal.signal(signal.SIGTERM, stop_runners)
    signal.signal(signal.SIGINT, stop_runners)
    if partitioner_rows:
        print(f"mutants: running {len(partitioner_rows)} mutants, {options.jobs} at a time", flush=True)
        with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
            futures = [pool.submit(run_mutant, row, options) for row in partitioner_rows]
            for future in concurrent.futures.as_completed(futures):
                record(future)
    if engine_rows:
        print(f"mutants: running {len(engine_rows)} engine mutants, {options.engine_jobs} at a time", flush=True)
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.engine_jobs)) as pool:
            futures = [pool.submit(run_engine_mutant, row, options.first_kills) for row in engine_rows]
            for future in concurrent.futures.as_completed(futures):
                record(future)

    # Record each outcome beside its row
    report = ROOT / "build/mutants/results.tsv"
    report.parent.mkdir(parents=True, exist_ok=True)
    with open(report, "w") as handle:
        handle.write("id\tunit\toutcome\tdetail\n")
        for row in rows:
            handle.write(f"{row['id']}\t{row['unit']}\t{results[row['id']]}\t{killers[row['id']]}\n")
    print(f"mutants: outcomes written to {report.relative_to(ROOT)}")

    # Keep the known killers of rows that did not run, and replace those that did
    if options.write_first_kills:
        first = dict(options.first_kills)
        for mutant, outcome in results.items():
            if outcome == "killed" and "," not in killers[mutant]:
                first[mutant] = killers[mutant]
        order = {row["id"]: index for index, row in enumerate(read_table(ROOT / options.table))}
        with open(ROOT / FIRST_KILLS, "w") as handle:
            handle.write("# Written by dv/mutants/run.py --write-first-kills: the test that killed each row in\n"
                         "# the last run, which run.py tries first. A stale entry only costs time.\n")
            handle.write("id\ttest\n")
            for mutant in sorted(first, key=lambda name: order.get(name, len(order))):
                handle.write(f"{mutant}\t{first[mutant]}\n")
        print(f"mutants: first killers written to {FIRST_KILLS}")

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
