#!/usr/bin/env python3
# System join of the partitioner and the engine

"""Partition two tables with the partitioner, join every partition pair with the engine, compare with NumPy."""

import argparse
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

import numpy as np

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(REPO, "dv", "scripts"))

from bp_crosscheck import equal_key_pairs, keys_of, sort_rows  # noqa: E402

BUILDS = ("contiguous", "paged")


# Tables

def tuples_with_keys(rng, keys, size, key64):
    """Tuples of size bytes: the key, a 4-byte row number where it fits, then random bytes."""
    count = keys.size
    table = rng.integers(0, 256, size=(count, size), dtype=np.uint8)
    key_bytes = 8 if key64 else 4
    table[:, :key_bytes] = keys.astype("<u8").view(np.uint8).reshape(count, 8)[:, :key_bytes]
    if size >= key_bytes + 4:
        table[:, key_bytes:key_bytes + 4] = np.arange(count, dtype="<u4").view(np.uint8).reshape(count, 4)
    return table


def uniform_tables(rng, case):
    """Keys from one pool of distinct 64-bit values, with misses on the probe side."""
    pool = np.unique(rng.integers(0, 1 << 63, size=case["distinct"], dtype=np.uint64) * np.uint64(2) + np.uint64(1))
    build_keys = pool[rng.integers(0, pool.size, size=case["build_count"])]
    probe_keys = pool[rng.integers(0, pool.size, size=case["probe_count"])]
    misses = rng.random(case["probe_count"]) < case["miss_share"]
    probe_keys[misses] = rng.integers(0, 1 << 63, size=int(misses.sum()), dtype=np.uint64) * np.uint64(2)
    return build_keys, probe_keys


def skewed_tables(rng, case):
    """32-bit radix keys of which a share lands in one hot partition."""
    bits, hot = case["bits"], case["hot_partition"]

    def keys_in(partitions, count):
        return (rng.integers(0, 1 << (32 - bits), size=count, dtype=np.uint64) << np.uint64(bits)) | partitions

    hot_pool = np.unique(keys_in(np.uint64(hot), case["hot_distinct"]))
    cold_pool = np.unique(keys_in(rng.integers(0, 1 << bits, size=case["cold_distinct"], dtype=np.uint64),
                                  case["cold_distinct"]))
    cold_pool = cold_pool[(cold_pool & np.uint64((1 << bits) - 1)) != np.uint64(hot)]

    def draw(count, hot_share, miss_share):
        roll = rng.random(count)
        keys = cold_pool[rng.integers(0, cold_pool.size, size=count)]
        in_hot = roll < hot_share
        keys[in_hot] = hot_pool[rng.integers(0, hot_pool.size, size=int(in_hot.sum()))]
        missing = roll > 1 - miss_share
        keys[missing] = keys_in(rng.integers(0, 1 << bits, size=int(missing.sum()), dtype=np.uint64),
                                int(missing.sum()))
        return keys

    return draw(case["build_count"], case["hot_build_share"], 0.0), draw(case["probe_count"], case["hot_probe_share"],
                                                                         case["miss_share"])


CASES = [
    dict(name="uniform", seed=1, tables=uniform_tables, build_count=24000, probe_count=40000, build_code=1,
         probe_code=0, key64=1, distinct=20000, miss_share=0.3, hash_mode=1, bits=6, shift=58,
         hash_const=0x9E3779B97F4A7C15, page_code=0, bucket_hash_mode=0, bucket_bits=11, bucket_shift=1,
         bucket_hash_const=1),
    dict(name="skewed", seed=2, tables=skewed_tables, build_count=40000, probe_count=30000, build_code=1,
         probe_code=0, key64=0, hot_partition=9, hot_distinct=15000, cold_distinct=12000, hot_build_share=0.53,
         hot_probe_share=0.5, miss_share=0.15, hash_mode=0, bits=5, shift=0, hash_const=1, page_code=1,
         bucket_hash_mode=0, bucket_bits=12, bucket_shift=5, bucket_hash_const=1, rounds_at_least=2),
]

TABLE_SETTINGS = ("build_code", "probe_code", "key64", "hash_mode", "bits", "shift", "hash_const", "page_code",
                  "bucket_hash_mode", "bucket_bits", "bucket_shift", "bucket_hash_const")


def write_tables(case, folder):
    rng = np.random.default_rng(case["seed"])
    build_keys, probe_keys = case["tables"](rng, case)
    build = tuples_with_keys(rng, build_keys, 8 << case["build_code"], case["key64"])
    probe = tuples_with_keys(rng, probe_keys, 8 << case["probe_code"], case["key64"])
    build.tofile(os.path.join(folder, "build.bin"))
    probe.tofile(os.path.join(folder, "probe.bin"))
    with open(os.path.join(folder, "tables.txt"), "w") as handle:
        for name in TABLE_SETTINGS:
            handle.write(f"{name} {case[name]:#x}\n")
    return build, probe


# Expected result

def numpy_join(build, probe, key64):
    """Every record of the whole tables, sorted bytewise."""
    build_index, probe_index = equal_key_pairs(keys_of(build, key64), keys_of(probe, key64))
    size = 2 * max(build.shape[1], probe.shape[1])
    records = np.zeros((build_index.size, size), dtype=np.uint8)
    records[:, :build.shape[1]] = build[build_index]
    records[:, build.shape[1]:build.shape[1] + probe.shape[1]] = probe[probe_index]
    return sort_rows(records)


def partition_counts(table, case):
    keys = keys_of(table, case["key64"])
    with np.errstate(over="ignore"):
        folded = keys * np.uint64(case["hash_const"]) if case["hash_mode"] else keys
    parts = (folded >> np.uint64(case["shift"])) & np.uint64((1 << case["bits"]) - 1)
    return np.bincount(parts.astype(np.int64), minlength=1 << case["bits"])


# Runs

def run_bench(binary, test, seed, folder, log, timeout):
    command = [binary, "--test", test, "--seed", str(seed)]
    env = dict(os.environ, LHJ_SYSTEM_DIR=folder)
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, env=env, timeout=timeout)
        except subprocess.TimeoutExpired:
            return f"{test} timed out after {timeout} s (log {log})"
    with open(log) as handle:
        lines = handle.read().splitlines()
    if result.returncode != 0 or not any(line.startswith("PASS ") for line in lines):
        failure = next((line for line in lines if line.startswith("FAIL ")), f"exit code {result.returncode}")
        return f"{test}: {failure} (log {log})"
    return None


def run_case(case, build_kind, binaries, work, timeout):
    try:
        return check_case(case, build_kind, binaries, work, timeout)
    except (OSError, ValueError, subprocess.SubprocessError) as error:
        return [f"{type(error).__name__}: {error}"]


def check_case(case, build_kind, binaries, work, timeout):
    folder = os.path.join(work, case["name"], build_kind)
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    build, probe = write_tables(case, folder)
    counts = partition_counts(build, case)
    print(f"{case['name']} {build_kind}: {build.shape[0]} build and {probe.shape[0]} probe tuples, "
          f"{1 << case['bits']} partitions, largest build partition {counts.max()}", flush=True)

    # Partition both tables, then join every pair
    problem = run_bench(binaries[build_kind], "system_partition", case["seed"], folder,
                        os.path.join(folder, "partition.log"), timeout)
    if problem:
        return [problem]
    problem = run_bench(binaries["engine"], "system_join", case["seed"], folder, os.path.join(folder, "join.log"),
                        timeout)
    if problem:
        return [problem]

    # Compare the union of the records with the join of the whole tables
    problems = []
    expected = numpy_join(build, probe, case["key64"])
    records = np.fromfile(os.path.join(folder, "records.bin"), dtype=np.uint8)
    if records.size % expected.shape[1]:
        return [f"records.bin holds {records.size} bytes, not whole records of {expected.shape[1]}"]
    got = sort_rows(records.reshape(-1, expected.shape[1]))
    if got.shape != expected.shape or not np.array_equal(got, expected):
        problems.append(f"the engine gave {got.shape[0]} records, NumPy {expected.shape[0]}, and they differ")

    # Check that the hot partition ran in rounds
    rounds = []
    with open(os.path.join(folder, "pairs.txt")) as handle:
        for line in handle:
            words = line.split()
            rounds.append(int(words[words.index("rounds") + 1]))
    if len(rounds) != 1 << case["bits"]:
        problems.append(f"{len(rounds)} partition pairs joined of {1 << case['bits']}")
    if max(rounds, default=0) < case.get("rounds_at_least", 1):
        problems.append(f"no partition ran {case['rounds_at_least']} rounds, so the case misses its purpose")
    print(f"{case['name']} {build_kind}: {got.shape[0]} records, NumPy {expected.shape[0]}, "
          f"most rounds {max(rounds, default=0)}", flush=True)
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--contiguous-binary", default=os.path.join(REPO, "build", "verilator", "lhj_tb"))
    parser.add_argument("--paged-binary", default=os.path.join(REPO, "build", "verilator_paged", "lhj_tb"))
    parser.add_argument("--engine-binary", default=os.path.join(REPO, "build", "bp_tb", "lhj_bp_tb"))
    parser.add_argument("--work-dir", default=os.path.join(REPO, "build", "system"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds for each run of a bench")
    parser.add_argument("--cases", nargs="*", help="names of the cases to run, all when omitted")
    parser.add_argument("--builds", nargs="*", choices=BUILDS, default=list(BUILDS))
    args = parser.parse_args()

    binaries = {"contiguous": args.contiguous_binary, "paged": args.paged_binary, "engine": args.engine_binary}
    missing = [binaries[name] for name in ["engine"] + args.builds if not os.access(binaries[name], os.X_OK)]
    if missing:
        print("missing bench: " + ", ".join(missing))
        print("0 passed, 1 failed")
        return 1

    runs = [(case, kind) for case in CASES for kind in args.builds if not args.cases or case["name"] in args.cases]
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda run: run_case(run[0], run[1], binaries, args.work_dir, args.timeout), runs))

    passed = failed = 0
    for (case, kind), problems in zip(runs, results):
        if problems:
            failed += 1
            print(f"FAIL system_join {case['name']} {kind}: " + "; ".join(problems), flush=True)
        else:
            passed += 1
            print(f"pass system_join {case['name']} {kind}", flush=True)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
