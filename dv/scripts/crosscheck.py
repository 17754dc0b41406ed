#!/usr/bin/env python3
# Reference model cross-check

"""Check the C++ reference model against an independent NumPy partitioner.

Each case runs lhj_model_dump, which writes these files to a scratch folder:

  summary.txt     lines "status S", "count N" and "partitions P" (decimal)
  input.bin       the input table as generated, length * tuple_bytes bytes
  partitions.bin  partition of every tuple in input order, uint32 little-endian
  counts.bin      tuples per partition, uint32 little-endian
  ends.bin        end offset per partition, uint32 little-endian
  output.bin      the output array the job must write at out_addr
  bytes.bin       every byte the job must write, as runs of
                  (uint64 address, uint64 size, size data bytes), little-endian

The same input is regenerated here from the seed, partitioned with NumPy and
ordered with a stable argsort, and every file must match byte for byte.
"""

import math
import os
import sys
from itertools import accumulate

import numpy as np

import model_crosscheck

GOLDEN = np.uint64(0x9E3779B97F4A7C15)
MIX1 = np.uint64(0xBF58476D1CE4E5B9)
MIX2 = np.uint64(0x94D049BB133111EB)
ADDRESS_LIMIT = 1 << 48
STATUS_OK = 0x00
SOURCES = ["lhj_model.cpp", "lhj_stim.cpp", "lhj_model_dump.cpp"]


# Random numbers

def splitmix64(seed, count):
    """Return draws 1..count of a splitmix64 generator started at seed."""
    with np.errstate(over="ignore"):
        steps = np.arange(1, count + 1, dtype=np.uint64)
        z = np.uint64(seed) + steps * GOLDEN
        z = (z ^ (z >> np.uint64(30))) * MIX1
        z = (z ^ (z >> np.uint64(27))) * MIX2
        return z ^ (z >> np.uint64(31))


def zipf_cdf(n, s):
    # Sum in increasing rank with libm pow, as the generator does
    return np.array(list(accumulate(1.0 / math.pow(k, s) for k in range(1, n + 1))), dtype=np.float64)


# Jobs

def job_defaults(**fields):
    job = dict(in_addr=0x10000000, out_addr=0x20000000, meta_addr=0x30000000, length=1000,
               tuple_code=0, key_bits=64, mode="radix", bits=8, shift=0, hash_const=1,
               bits_max=12, seed=1, dist="uniform", zipf_s=1.0, zipf_n=1024, single_key=0,
               shift_ranks=False)
    job.update(fields)
    return job


def meta_stride(bits):
    return max(64, 4 << bits)


def validate(job):
    tuple_bytes = 8 << job["tuple_code"]
    data_bytes = job["length"] * tuple_bytes
    if job["bits"] == 0 or job["bits"] > job["bits_max"]:
        return 0x01
    if job["tuple_code"] > 3:
        return 0x02
    if job["out_addr"] % 64:
        return 0x04
    if job["meta_addr"] % 64:
        return 0x05
    if job["mode"] == "hash" and job["hash_const"] % 2 == 0:
        return 0x06
    ends = (job["in_addr"] + data_bytes, job["out_addr"] + data_bytes,
            job["meta_addr"] + 2 * meta_stride(job["bits"]))
    if max(ends) > ADDRESS_LIMIT:
        return 0x07
    return STATUS_OK


def generate_input(job):
    n = job["length"]
    tuple_bytes = 8 << job["tuple_code"]
    key_bytes = job["key_bits"] // 8
    payload = tuple_bytes - key_bytes
    index_bytes = 4 if payload >= 4 else 0
    rest = payload - index_bytes
    key_draws = 1 if job["dist"] in ("uniform", "zipf") else 0
    payload_draws = (rest + 7) // 8
    per_tuple = key_draws + payload_draws

    # Draw every value of the table at once
    draws = splitmix64(job["seed"], n * per_tuple).reshape(n, per_tuple)

    # Pick the keys
    if job["dist"] == "uniform":
        keys = draws[:, 0].copy()
    elif job["dist"] == "zipf":
        cdf = zipf_cdf(job["zipf_n"], job["zipf_s"])
        unit = (draws[:, 0] >> np.uint64(11)).astype(np.float64) * 2.0 ** -53
        ranks = np.minimum(np.searchsorted(cdf, unit * cdf[-1], side="left"), len(cdf) - 1)
        keys = ranks.astype(np.uint64)
        if job["shift_ranks"]:
            keys = keys << np.uint64(job["shift"])
    elif job["dist"] == "single":
        keys = np.full(n, job["single_key"], dtype=np.uint64)
    else:
        keys = np.arange(n, dtype=np.uint64)
    if key_bytes == 4:
        keys &= np.uint64(0xFFFFFFFF)

    # Lay out key, index and payload
    table = np.zeros((n, tuple_bytes), dtype=np.uint8)
    table[:, :key_bytes] = keys.astype("<u8").view(np.uint8).reshape(n, 8)[:, :key_bytes]
    if index_bytes:
        table[:, key_bytes:key_bytes + 4] = np.arange(n, dtype="<u4").view(np.uint8).reshape(n, 4)
    if rest:
        words = np.ascontiguousarray(draws[:, key_draws:]).astype("<u8")
        table[:, key_bytes + index_bytes:] = words.view(np.uint8).reshape(n, payload_draws * 8)[:, :rest]
    return table


def partition(job, table):
    n = table.shape[0]
    key_bytes = job["key_bits"] // 8
    padded = np.zeros((n, 8), dtype=np.uint8)
    padded[:, :key_bytes] = table[:, :key_bytes]
    keys = padded.view("<u8").reshape(n).astype(np.uint64)
    with np.errstate(over="ignore"):
        folded = keys * np.uint64(job["hash_const"]) if job["mode"] == "hash" else keys
    mask = np.uint64((1 << job["bits"]) - 1)
    return ((folded >> np.uint64(job["shift"])) & mask).astype(np.uint32)


def merge_runs(runs):
    merged = []
    for addr, data in sorted(runs):
        if not data:
            continue
        if merged and merged[-1][0] + len(merged[-1][1]) == addr:
            merged[-1] = (merged[-1][0], merged[-1][1] + data)
        else:
            merged.append((addr, data))
    return merged


def expected_files(job):
    status = validate(job)
    table = generate_input(job) if job["tuple_code"] <= 3 else np.zeros((0, 8), dtype=np.uint8)
    files = {"input.bin": table.tobytes()}
    if status != STATUS_OK:
        files.update({"partitions.bin": b"", "counts.bin": b"", "ends.bin": b"", "output.bin": b""})
        return status, 0, 0, files, []

    # Partition and order with a stable sort
    partitions = partition(job, table)
    order = np.argsort(partitions, kind="stable")
    output = table[order].tobytes()
    count = np.bincount(partitions, minlength=1 << job["bits"]).astype("<u4")
    ends = np.cumsum(count, dtype=np.uint64).astype("<u4")
    files.update({"partitions.bin": partitions.astype("<u4").tobytes(), "counts.bin": count.tobytes(),
                  "ends.bin": ends.tobytes(), "output.bin": output})

    # List every byte the job writes
    stride = meta_stride(job["bits"])
    runs = merge_runs([(job["out_addr"], output), (job["meta_addr"], count.tobytes()),
                       (job["meta_addr"] + stride, ends.tobytes())])
    return status, job["length"], 1 << job["bits"], files, runs


# Model runs

def spans(runs):
    return [(hex(addr), len(data)) for addr, data in runs]


def compare_case(dump, folder, job):
    status, count, partitions, files, runs = expected_files(job)
    note = model_crosscheck.run_dump(dump, folder, job)
    problems = []

    # Compare the summary
    summary = {}
    with open(os.path.join(folder, "summary.txt")) as handle:
        for line in handle:
            name, value = line.split()
            summary[name] = int(value)
    for name, value in (("status", status), ("count", count), ("partitions", partitions)):
        if summary.get(name) != value:
            problems.append(f"{name} {summary.get(name)} != {value}")

    # Compare the raw files
    for name, data in files.items():
        with open(os.path.join(folder, name), "rb") as handle:
            model = handle.read()
        if model != data:
            where = next((i for i, (a, b) in enumerate(zip(model, data)) if a != b), min(len(model), len(data)))
            problems.append(f"{name} differs at byte {where} (model {len(model)} bytes, numpy {len(data)})")

    # Compare the written byte set
    with open(os.path.join(folder, "bytes.bin"), "rb") as handle:
        model_runs = merge_runs(model_crosscheck.read_runs(handle.read()))
    if model_runs != runs:
        problems.append(f"byte map {spans(model_runs)[:4]} != {spans(runs)[:4]}")
    return problems, note


# Case list

def cases():
    odd_const = int(splitmix64(0x4C484A50, 1)[0]) | 1
    top = ADDRESS_LIMIT
    return [
        ("uniform 8B 4096 partitions", job_defaults(length=262144, bits=12, seed=11)),
        ("zipf 1.0 1024 partitions", job_defaults(length=65536, bits=10, dist="zipf", zipf_s=1.0,
                                                   zipf_n=1024, shift_ranks=True, seed=12)),
        ("zipf 1.0 ranks at shift 6", job_defaults(length=20000, bits=10, shift=6, dist="zipf",
                                                    zipf_n=1024, shift_ranks=True, seed=13)),
        ("zipf 1.3 hash", job_defaults(length=30000, bits=9, mode="hash", hash_const=odd_const,
                                       dist="zipf", zipf_s=1.3, zipf_n=5000, seed=14)),
        ("16B tuples", job_defaults(length=20000, tuple_code=1, bits=6, seed=21)),
        ("32B tuples", job_defaults(length=20000, tuple_code=2, bits=11, seed=22)),
        ("64B tuples 4096 partitions", job_defaults(length=20000, tuple_code=3, bits=12, seed=23)),
        ("32-bit keys 8B", job_defaults(length=30000, key_bits=32, bits=8, shift=20, seed=31)),
        ("32-bit keys 64B", job_defaults(length=5000, tuple_code=3, key_bits=32, bits=5, shift=3, seed=32)),
        ("32-bit keys shift 40", job_defaults(length=3000, key_bits=32, bits=7, shift=40, seed=33)),
        ("hash odd constant", job_defaults(length=50000, mode="hash", hash_const=odd_const, bits=12,
                                           shift=30, seed=41)),
        ("hash 32-bit keys", job_defaults(length=20000, tuple_code=1, key_bits=32, mode="hash",
                                          hash_const=odd_const, bits=10, shift=54, seed=42)),
        ("hash shift 60", job_defaults(length=5000, mode="hash", hash_const=odd_const, bits=8,
                                       shift=60, seed=43)),
        ("shift straddles bit 32", job_defaults(length=40000, bits=12, shift=26, seed=51)),
        ("shift 63", job_defaults(length=4000, bits=3, shift=63, seed=52)),
        ("1 bit", job_defaults(length=10001, bits=1, seed=61)),
        ("zero length", job_defaults(length=0, bits=5, seed=62)),
        ("unaligned input", job_defaults(in_addr=0x123456789 + 3, length=30000, tuple_code=1, bits=7,
                                         seed=71)),
        ("single key", job_defaults(length=8000, dist="single", single_key=0xDEADBEEF12345678, bits=12,
                                    shift=8, seed=81)),
        ("sequential keys", job_defaults(length=9000, dist="sequential", tuple_code=2, bits=4, seed=82)),
        ("input and metadata end at 2^48", job_defaults(length=1024, tuple_code=1, bits=6,
                                                        in_addr=top - 1024 * 16, out_addr=top - 0x10000,
                                                        meta_addr=top - 512, seed=91)),
        ("output ends at 2^48", job_defaults(length=1024, tuple_code=1, bits=2, in_addr=top - 0x30005,
                                             out_addr=top - 1024 * 16, meta_addr=top - 0x20000, seed=92)),
        ("bits max 4", job_defaults(length=3000, bits=4, bits_max=4, seed=97)),
        ("reject bits above max", job_defaults(length=100, bits=5, bits_max=4, seed=93)),
        ("reject input one byte over 2^48", job_defaults(length=100, in_addr=top - 800 + 1, seed=94)),
        ("reject even hash constant", job_defaults(length=100, mode="hash", hash_const=odd_const - 1,
                                                   seed=95)),
        ("reject tuple code 5", job_defaults(length=100, tuple_code=5, seed=96)),
    ]


if __name__ == "__main__":
    sys.exit(model_crosscheck.main(__doc__.splitlines()[0], "lhj_model_dump", "model", SOURCES, cases(),
                                   compare_case))
