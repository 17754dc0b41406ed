#!/usr/bin/env python3
# Build-and-probe model cross-check

"""Check the engine's C++ reference model against an independent NumPy join.

Each case runs lhj_bp_model_dump, which writes these files to its own folder:

  descriptor.bin  the 16 descriptor words, uint32 little-endian
  build.bin       the N build tuples as generated, in source order
  probe.bin       the M probe tuples as generated, in source order
  image.bin       the memory image as runs of (uint64 address, uint64 size,
                  size data bytes), little-endian
  outcome.txt     lines "status S", "rounds R", "count C", "round_counts ..."
                  and "deferred ..." (the size of each round's list)
  records.bin     every result record, sorted bytewise
  deferred_R.bin  the deferred list of round R, sorted bytewise

Here the descriptor is decoded and validated again, both sides are gathered
from the image (page chains are walked with their own checks), the join is
formed with a stable argsort and searchsorted on the keys, and the rounds are
replayed from the deferral rule with NumPy arrays. Every file must agree.
"""

import os
import sys

import numpy as np

import model_crosscheck

ADDRESS_LIMIT = 1 << 48
NODE_STORE_BYTES = 262144
PAGE_ALIGN = 4096
STATUS_OK = 0x00
STATUS_CHAIN_ERROR = 0x13
STATUS_OUTPUT_FULL = 0x14
SOURCES = ["lhj_bp_model.cpp", "lhj_bp_model_dump.cpp"]


class ChainError(Exception):
    pass


# Descriptor

def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def decode(words):
    w = [int(x) for x in words]
    return dict(
        build_addr=w[0] | field(w[1], 0, 16) << 32,
        probe_addr=w[2] | field(w[3], 0, 16) << 32,
        n=w[4], m=w[5],
        build_code=field(w[6], 0, 3), probe_code=field(w[6], 4, 3),
        key64=bool(field(w[6], 8, 1)), hash_mode=bool(field(w[6], 9, 1)),
        build_chain=bool(field(w[6], 10, 1)), probe_chain=bool(field(w[6], 11, 1)),
        bits=field(w[6], 16, 4), shift=field(w[6], 24, 6),
        hash_const=w[7] | w[8] << 32,
        out_addr=w[9] | field(w[10], 0, 16) << 32,
        capacity=w[11] | field(w[12], 0, 16) << 32,
        ovf_addr=w[13] | field(w[14], 0, 16) << 32,
        ovf_length=w[15] | field(w[14], 16, 16) << 32,
        tag=field(w[10], 16, 16),
    )


def region_bytes(job):
    return -(-job["m"] * (8 << job["probe_code"]) // 64) * 64


def validate(job):
    if job["bits"] == 0 or job["bits"] > 15:
        return 0x01
    if job["build_code"] > 3 or job["probe_code"] > 3:
        return 0x02
    if (job["build_chain"] and job["build_addr"] % PAGE_ALIGN) or (job["probe_chain"] and job["probe_addr"] % PAGE_ALIGN):
        return 0x03
    if job["out_addr"] % 64:
        return 0x04
    if job["ovf_addr"] % 64:
        return 0x05
    if job["hash_mode"] and job["hash_const"] % 2 == 0:
        return 0x06
    ranges = [(job["out_addr"], job["capacity"]), (job["ovf_addr"], job["ovf_length"])]
    if not job["build_chain"]:
        ranges.append((job["build_addr"], job["n"] * (8 << job["build_code"])))
    if not job["probe_chain"]:
        ranges.append((job["probe_addr"], job["m"] * (8 << job["probe_code"])))
    if any(size and addr + size > ADDRESS_LIMIT for addr, size in ranges):
        return 0x07
    if job["n"] > NODE_STORE_BYTES // (8 << job["build_code"]) and job["ovf_length"] < 2 * region_bytes(job):
        return 0x08
    return STATUS_OK


# Memory image

class Image:
    def __init__(self, data):
        self.blocks = {}
        for addr, chunk in model_crosscheck.read_runs(data):
            if addr % 4096 or len(chunk) != 4096:
                raise ValueError(f"image run at {addr:#x} of {len(chunk)} bytes is not one 4 KB block")
            self.blocks[addr] = np.frombuffer(chunk, dtype=np.uint8)
        self.zero = np.zeros(4096, dtype=np.uint8)

    def read(self, addr, size):
        pieces = []
        while size:
            base = addr - addr % 4096
            take = min(size, base + 4096 - addr)
            pieces.append(self.blocks.get(base, self.zero)[addr - base:addr - base + take])
            addr += take
            size -= take
        return np.concatenate(pieces) if pieces else np.zeros(0, dtype=np.uint8)

    def word(self, addr, width):
        return int.from_bytes(self.read(addr, width).tobytes(), "little")


def gather_dense(image, addr, count, size):
    return image.read(addr, count * size).reshape(count, size)


def gather_chain(image, head, count, size):
    pages = []
    page, taken = head, 0
    while True:
        next_page = image.word(page, 8)
        tuples = image.word(page + 8, 4)
        flags = image.word(page + 14, 1)
        code = image.word(page + 15, 1)
        if code > 4:
            raise ChainError(f"size code {code} at {page:#x}")
        page_bytes = PAGE_ALIGN << code
        if page + page_bytes > ADDRESS_LIMIT:
            raise ChainError(f"page {page:#x} ends above 2^48")
        if tuples == 0 or tuples > (page_bytes - 64) // size:
            raise ChainError(f"count {tuples} at {page:#x}")
        if flags & 1 and taken + tuples < count:
            raise ChainError(f"last page at {page:#x} after {taken + tuples} of {count} tuples")
        use = min(tuples, count - taken)
        pages.append(image.read(page + 64, use * size).reshape(use, size))
        taken += use
        if taken == count:
            return np.concatenate(pages)
        if next_page % PAGE_ALIGN or next_page >= ADDRESS_LIMIT:
            raise ChainError(f"next address {next_page:#x} at {page:#x}")
        page = next_page


# Join

def keys_of(tuples, key64):
    width = 8 if key64 else 4
    padded = np.zeros((tuples.shape[0], 8), dtype=np.uint8)
    padded[:, :width] = tuples[:, :width]
    return padded.view("<u8").reshape(-1).astype(np.uint64)


def buckets_of(keys, job):
    folded = keys * np.uint64(job["hash_const"]) if job["hash_mode"] else keys
    return ((folded >> np.uint64(job["shift"])) & np.uint64((1 << job["bits"]) - 1)).astype(np.int64)


def equal_key_pairs(build_keys, probe_keys):
    """Return the build and probe index of every pair with equal keys."""
    order = np.argsort(build_keys, kind="stable")
    ordered = build_keys[order]
    low = np.searchsorted(ordered, probe_keys, side="left")
    high = np.searchsorted(ordered, probe_keys, side="right")
    counts = high - low
    probe_index = np.repeat(np.arange(probe_keys.size), counts)
    starts = np.repeat(low - (np.cumsum(counts) - counts), counts)
    build_index = order[starts + np.arange(probe_index.size)]
    return build_index, probe_index


def sort_rows(rows):
    """Sort byte rows in bytewise order through big-endian 64-bit columns."""
    if rows.shape[0] < 2:
        return rows
    columns = rows.view(">u8")
    return rows[np.lexsort(columns.T[::-1])]


def replay_rounds(job, build_keys, probe_keys):
    n = build_keys.size
    capacity = NODE_STORE_BYTES // (8 << job["build_code"])
    build_buckets = buckets_of(build_keys, job)
    probe_buckets = buckets_of(probe_keys, job)
    inputs = np.arange(probe_keys.size)
    counts, deferred = [], []
    round_index = 0
    while True:
        first, end = round_index * capacity, min((round_index + 1) * capacity, n)

        # Count the matches against the held tuples
        held = np.sort(build_keys[first:end])
        wanted = probe_keys[inputs]
        matched = np.searchsorted(held, wanted, side="right") - np.searchsorted(held, wanted, side="left")
        counts.append(int(matched.sum()))

        # Defer what shares a bucket with a later build tuple
        later = np.zeros(1 << job["bits"], dtype=bool)
        later[build_buckets[end:]] = True
        kept = inputs[later[probe_buckets[inputs]]]
        deferred.append(kept)
        if n <= end or kept.size == 0:
            return counts, deferred
        inputs = kept
        round_index += 1


def expected_outcome(folder):
    words = np.fromfile(os.path.join(folder, "descriptor.bin"), dtype="<u4")
    job = decode(words)
    status = validate(job)
    result = dict(status=status, rounds=0, count=0, round_counts=[], deferred=[], records=None)
    if status != STATUS_OK or job["n"] == 0 or job["m"] == 0:
        return job, result

    build_size, probe_size = 8 << job["build_code"], 8 << job["probe_code"]
    record_size = 2 * max(build_size, probe_size)
    with open(os.path.join(folder, "image.bin"), "rb") as handle:
        image = Image(handle.read())

    # Gather both sides and compare them with the tuples as generated
    try:
        build = (gather_chain(image, job["build_addr"], job["n"], build_size) if job["build_chain"]
                 else gather_dense(image, job["build_addr"], job["n"], build_size))
        probe = (gather_chain(image, job["probe_addr"], job["m"], probe_size) if job["probe_chain"]
                 else gather_dense(image, job["probe_addr"], job["m"], probe_size))
    except ChainError as error:
        result.update(status=STATUS_CHAIN_ERROR, rounds=1, chain_error=str(error))
        return job, result
    generated_build = np.fromfile(os.path.join(folder, "build.bin"), dtype=np.uint8).reshape(-1, build_size)
    generated_probe = np.fromfile(os.path.join(folder, "probe.bin"), dtype=np.uint8).reshape(-1, probe_size)
    if not np.array_equal(build, generated_build) or not np.array_equal(probe, generated_probe):
        raise ValueError("tuples gathered from the image differ from the generated sides")

    # Join on equal keys
    build_keys, probe_keys = keys_of(build, job["key64"]), keys_of(probe, job["key64"])
    build_index, probe_index = equal_key_pairs(build_keys, probe_keys)
    records = np.zeros((build_index.size, record_size), dtype=np.uint8)
    records[:, :build_size] = build[build_index]
    records[:, build_size:build_size + probe_size] = probe[probe_index]

    # Replay the rounds
    round_counts, deferred = replay_rounds(job, build_keys, probe_keys)
    if sum(round_counts) != build_index.size:
        raise ValueError(f"rounds meet {sum(round_counts)} pairs of {build_index.size}")
    count = int(build_index.size)
    status = STATUS_OUTPUT_FULL if count * record_size > job["capacity"] else STATUS_OK
    result.update(status=status, rounds=len(round_counts), count=count, round_counts=round_counts,
                  deferred=[sort_rows(probe[d]) for d in deferred], records=sort_rows(records))
    return job, result


# Model runs

def read_outcome(folder):
    fields = {}
    with open(os.path.join(folder, "outcome.txt")) as handle:
        for line in handle:
            name, *values = line.split()
            fields[name] = [int(value) for value in values]
    return fields


def descriptor_problems(job, options):
    """Compare the decoded descriptor with the options given to the dump."""
    wanted = dict(n=options["build_count"], m=options["probe_count"], build_code=options.get("build_code", 0),
                  probe_code=options.get("probe_code", 0), key64=options.get("key_bits", 64) == 64,
                  hash_mode=options.get("mode") == "hash", build_chain=options.get("build_chain", False),
                  probe_chain=options.get("probe_chain", False), bits=options.get("bits", 8),
                  shift=options.get("shift", 0), tag=options["seed"] & 0xFFFF,
                  hash_const=int(options.get("hash_const", "1"), 0))
    if "capacity" in options:
        wanted["capacity"] = options["capacity"]
    if "ovf_length" in options:
        wanted["ovf_length"] = options["ovf_length"]
    return [f"descriptor {name} {job[name]:#x} != {value:#x}" for name, value in wanted.items() if job[name] != value]


def compare_case(dump, folder, options):
    note = model_crosscheck.run_dump(dump, folder, options)

    job, expected = expected_outcome(folder)
    model = read_outcome(folder)
    problems = descriptor_problems(job, options)

    # Compare the figures
    figures = (("status", [expected["status"]]), ("rounds", [expected["rounds"]]), ("count", [expected["count"]]),
               ("round_counts", expected["round_counts"]), ("deferred", [d.shape[0] for d in expected["deferred"]]))
    for name, value in figures:
        if model.get(name) != value:
            problems.append(f"{name} {model.get(name)} != {value}")

    # Compare the records and the deferred lists
    records = np.fromfile(os.path.join(folder, "records.bin"), dtype=np.uint8)
    wanted = expected["records"]
    if wanted is None:
        if records.size:
            problems.append(f"{records.size} record bytes where none are expected")
    elif records.size != wanted.size or not np.array_equal(records.reshape(wanted.shape), wanted):
        problems.append(f"records differ ({records.size} bytes from the model, {wanted.size} here)")
    for round_index, kept in enumerate(expected["deferred"]):
        path = os.path.join(folder, f"deferred_{round_index}.bin")
        listed = np.fromfile(path, dtype=np.uint8) if os.path.exists(path) else None
        if listed is None or listed.size != kept.size or not np.array_equal(listed.reshape(kept.shape), kept):
            problems.append(f"deferred list of round {round_index} differs")
    if "chain_error" in expected:
        note += f" ({expected['chain_error']})"
    return problems, note


# Case list

ODD_CONSTANT = "0x9e3779b97f4a7c15"


def cases():
    return [
        ("8B 64-bit radix, one round",
         dict(seed=101, build_count=20000, probe_count=50000, build_code=0, probe_code=0, bits=12,
               build_keys=30000, probe_keys=40000)),
        ("32-bit keys under random upper bytes, hash",
         dict(seed=102, build_count=8000, probe_count=20000, build_code=1, probe_code=0, key_bits=32,
               mode="hash", hash_const=ODD_CONSTANT, bits=10, shift=40, build_keys=5000, probe_keys=6000)),
        ("duplicates 16B x 32B at N = C",
         dict(seed=103, build_count=16384, probe_count=30000, build_code=1, probe_code=2, mode="hash",
               hash_const="0x2545f4914f6cdd1d", bits=9, shift=50, build_keys=2000, probe_keys=2000)),
        ("N = C + 1 with 64B build tuples",
         dict(seed=104, build_count=4097, probe_count=20000, build_code=3, probe_code=1, bits=13,
               build_keys=8000, probe_keys=8000)),
        ("2.5 C in three rounds",
         dict(seed=105, build_count=10240, probe_count=40000, build_code=3, probe_code=0, bits=15,
               build_keys=20000, probe_keys=20000)),
        ("Zipf 1.0 keys over 2 rounds",
         dict(seed=106, build_count=40000, probe_count=3000, build_code=0, probe_code=1, mode="hash",
               hash_const=ODD_CONSTANT, bits=8, shift=56, dist="zipf", zipf_s=1.0, build_keys=50000,
               probe_keys=50000)),
        ("hot key in a C + 1 build",
         dict(seed=107, build_count=8193, probe_count=3000, build_code=2, probe_code=0, bits=6,
               dist="hot", hot_percent=5, build_keys=4000, probe_keys=4000)),
        ("chained build of 2.4 C, random pages",
         dict(seed=108, build_count=40000, probe_count=30000, build_code=1, probe_code=1, mode="hash",
               hash_const=ODD_CONSTANT, bits=14, shift=30, build_keys=50000, probe_keys=50000,
               build_chain=True, page_code="random", random_fill=True)),
        ("both sides chained on full 4 KB pages",
         dict(seed=109, build_count=5000, probe_count=7000, build_code=0, probe_code=3, bits=11, shift=20,
               key_shift=20, build_keys=3000, probe_keys=3000, build_chain=True, probe_chain=True, page_code=0)),
        ("chained probe, 32-bit keys, 2 rounds, M*P off 64",
         dict(seed=110, build_count=9000, probe_count=12347, build_code=2, probe_code=0, key_bits=32, bits=12,
               build_keys=6000, probe_keys=6000, probe_chain=True, page_code=2, random_fill=True)),
        ("radix shift 63, 15 bits, rounds on 2 buckets",
         dict(seed=111, build_count=4600, probe_count=5001, build_code=3, probe_code=0, bits=15, shift=63,
               key_shift=52, build_keys=4096, probe_keys=4096)),
        ("output capacity partial",
         dict(seed=112, build_count=3000, probe_count=3000, build_code=1, probe_code=1, bits=10,
               build_keys=1000, probe_keys=1000, capacity=32 * 5000 + 31)),
        ("output capacity zero",
         dict(seed=113, build_count=3000, probe_count=3000, build_code=0, probe_code=2, bits=10,
               build_keys=1000, probe_keys=1000, capacity=0)),
        ("dense sources at odd byte addresses",
         dict(seed=114, build_count=7000, probe_count=9000, build_code=1, probe_code=2, bits=9,
               build_keys=4000, probe_keys=4000, build_offset=3, probe_offset=0x1235)),
        ("3 C build against 256K probe tuples",
         dict(seed=115, build_count=3 * 32768, probe_count=262144, build_code=0, probe_code=0, mode="hash",
               hash_const=ODD_CONSTANT, bits=15, shift=40, build_keys=1 << 17, probe_keys=1 << 17)),
        ("empty probe side above C",
         dict(seed=116, build_count=5000, probe_count=0, build_code=3, bits=8)),
        ("empty build side",
         dict(seed=117, build_count=0, probe_count=5000, bits=8, probe_chain=True)),
        ("chain marked last too soon",
         dict(seed=118, build_count=3000, probe_count=2000, build_code=1, bits=8, build_chain=True,
               page_code=0, chain_fault="last-early")),
        ("chain with a zero count",
         dict(seed=119, build_count=20000, probe_count=2000, build_code=1, bits=8, build_chain=True,
               page_code="random", random_fill=True, chain_fault="zero-count")),
        ("chain to an unaligned page",
         dict(seed=120, build_count=3000, probe_count=2000, build_code=0, bits=8, build_chain=True,
               page_code=1, chain_fault="unaligned")),
        ("overflow area too short",
         dict(seed=121, build_count=4097, probe_count=999, build_code=3, probe_code=0, bits=8,
               ovf_length=2 * 8000 - 1)),
    ]


if __name__ == "__main__":
    sys.exit(model_crosscheck.main(__doc__.splitlines()[0], "lhj_bp_model_dump", "bp_model", SOURCES, cases(),
                                   compare_case))
