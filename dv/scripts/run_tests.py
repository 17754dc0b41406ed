#!/usr/bin/env python3
"""Top-level test runner"""

import argparse
import os
import queue
import re
import select
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
DEFAULT_LIST = ROOT / "dv" / "tests" / "tests.txt"
DEFAULT_TIMEOUT = 900


class JobSlots:
    """Job slots shared with make through its jobserver, or a plain count without one.

    The first worker runs on the slot that make gave the runner. Every other
    worker takes a token from the jobserver for each test and gives it back
    after the test, so lists that make starts side by side keep to its job
    limit and share the slots as their tests end."""

    def __init__(self):
        self.read_fd = self.write_fd = None
        match = re.search(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        if not match:
            return
        auth = match.group(1)
        try:
            if auth.startswith("fifo:"):
                self.read_fd = self.write_fd = os.open(auth[len("fifo:"):], os.O_RDWR | os.O_NONBLOCK)
            else:
                read_fd, write_fd = (int(number) for number in auth.split(","))
                os.fstat(read_fd)
                os.fstat(write_fd)
                self.read_fd, self.write_fd = read_fd, write_fd
        except (OSError, ValueError):
            self.read_fd = self.write_fd = None

    @property
    def shared(self):
        return self.read_fd is not None

    def take(self, wanted):
        """Wait for a token while wanted() holds, and return it, or None once it no longer holds"""
        if not self.shared:
            return None
        while wanted():
            ready, _, _ = select.select([self.read_fd], [], [], 0.2)
            if not ready:
                continue
            try:
                token = os.read(self.read_fd, 1)
            except (BlockingIOError, InterruptedError):
                continue
            if token:
                return token
        return None

    def give(self, token):
        if token is not None:
            os.write(self.write_fd, token)


class Entry:
    def __init__(self, line_number, name, seed, args, known, timeout, rate):
        self.line_number = line_number
        self.name = name
        self.seed = seed
        self.args = args
        self.known = known
        self.timeout = timeout
        self.rate = rate

    @property
    def label(self):
        extra = " " + " ".join(self.args) if self.args else ""
        return f"{self.name} {self.seed}{extra}"


def parse_list(path, default_timeout):
    entries = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        words = raw.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) < 2 or not re.fullmatch(r"\d+", words[1]):
            raise ValueError(f"{path}:{number}: expected 'name seed [options]'")
        known = False
        rate = False
        timeout = default_timeout
        args = []
        for word in words[2:]:
            if word == "known":
                known = True
            elif word == "rate":
                rate = True
            elif word.startswith("timeout="):
                timeout = float(word.split("=", 1)[1])
            else:
                args.append(word)
        entries.append(Entry(number, words[0], words[1], args, known, timeout, rate))
    return entries


def work(slots, own_slot, pending, done, binary, log_dir):
    """Run entries from the queue until it is empty, one slot for each test"""
    # A worker without a slot of its own stops waiting for a token once the queue is empty
    while True:
        token = None if own_slot else slots.take(lambda: not pending.empty())
        if not own_slot and token is None and slots.shared:
            return
        try:
            entry = pending.get_nowait()
        except queue.Empty:
            slots.give(token)
            return
        try:
            done.put((entry, run_entry(binary, entry, log_dir)))
        finally:
            slots.give(token)


def run_entry(binary, entry, log_dir):
    """Run one test and return (passed, reason, seconds)"""
    command = [str(binary), "--test", entry.name, "--seed", entry.seed] + entry.args
    log_path = log_dir / f"{entry.line_number:03d}_{entry.name}_{entry.seed}.log"
    start = time.monotonic()
    try:
        with open(log_path, "w") as log:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=entry.timeout,
                                    stdin=subprocess.DEVNULL)
    except subprocess.TimeoutExpired:
        return False, f"time limit of {entry.timeout:.0f} s", time.monotonic() - start, log_path
    except OSError as error:
        return False, f"could not run: {error}", time.monotonic() - start, log_path
    seconds = time.monotonic() - start

    lines = [line for line in log_path.read_text(errors="replace").splitlines() if line.strip()]
    last = lines[-1] if lines else ""
    if result.returncode == 0 and last.startswith("PASS "):
        return True, "", seconds, log_path
    failure = next((line for line in lines if line.startswith("FAIL ") or "%Error" in line), None)
    if failure:
        return False, failure, seconds, log_path
    if result.returncode < 0:
        return False, f"killed by signal {-result.returncode}, last line: {last}", seconds, log_path
    if result.returncode != 0:
        return False, f"exit code {result.returncode}, last line: {last}", seconds, log_path
    return False, f"no PASS line, last line: {last}", seconds, log_path


def main():
    parser = argparse.ArgumentParser(description="Run top-level tests in parallel")
    parser.add_argument("--binary", required=True, type=Path, help="testbench binary")
    parser.add_argument("--list", type=Path, default=DEFAULT_LIST, help="test list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="tests run at once")
    parser.add_argument("--timeout", type=float, default=DEFAULT_TIMEOUT, help="seconds per test")
    parser.add_argument("--log-dir", type=Path, default=ROOT / "build" / "test" / "logs", help="test logs")
    parser.add_argument("--filter", default="", help="run only tests whose name matches this pattern")
    rate = parser.add_mutually_exclusive_group()
    rate.add_argument("--skip-rate", action="store_true", help="leave out the entries marked rate")
    rate.add_argument("--only-rate", action="store_true", help="run only the entries marked rate")
    parser.add_argument("--name", default="", help="prefix of the progress lines, for lists run side by side")
    parser.add_argument("--in-order", action="store_true", help="start the entries in the order of the list")
    options = parser.parse_args()
    prefix = f"{options.name}: " if options.name else ""

    try:
        entries = parse_list(options.list, options.timeout)
    except (OSError, ValueError) as error:
        print(f"run_tests: {error}", file=sys.stderr)
        print("0 passed, 1 failed")
        return 1
    if options.filter:
        entries = [entry for entry in entries if re.search(options.filter, entry.name)]
    if options.skip_rate:
        skipped = [entry.label for entry in entries if entry.rate]
        entries = [entry for entry in entries if not entry.rate]
        if skipped:
            print(f"{prefix}run_tests: leaving out {len(skipped)} rate entries: {', '.join(skipped)}", flush=True)
    if options.only_rate:
        entries = [entry for entry in entries if entry.rate]
        if not entries:
            print(f"{prefix}run_tests: no rate entries in {options.list}", flush=True)
            print("0 passed, 0 failed")
            return 0
    if not entries:
        print(f"run_tests: no tests in {options.list}", file=sys.stderr)
        print("0 passed, 1 failed")
        return 1

    # Count every test as failed without a binary
    binary = options.binary.resolve()
    if not binary.is_file() or not os.access(binary, os.X_OK):
        for entry in entries:
            print(f"{prefix}FAIL  {entry.label}: binary {options.binary} not found")
        print(f"0 passed, {len(entries)} failed")
        return 1

    # Start the entries with the longest time limits first, so that a long test
    # does not end the run alone, unless the list gives the order
    if not options.in_order:
        entries = sorted(entries, key=lambda entry: -entry.timeout)

    options.log_dir.mkdir(parents=True, exist_ok=True)
    slots = JobSlots()
    shared = ", sharing make's job slots" if slots.shared else ""
    print(f"{prefix}running {len(entries)} tests from {options.list.name}, {options.jobs} at a time{shared}",
          flush=True)

    pending = queue.Queue()
    for entry in entries:
        pending.put(entry)
    done = queue.Queue()
    workers = [threading.Thread(target=work, args=(slots, index == 0, pending, done, binary, options.log_dir),
                                daemon=True) for index in range(max(1, min(options.jobs, len(entries))))]
    for worker in workers:
        worker.start()

    passed = failed = known_failed = 0
    for _ in entries:
        entry, (ok, reason, seconds, log_path) = done.get()
        if ok and entry.known:
            passed += 1
            print(f"{prefix}PASS  {entry.label} ({seconds:.1f} s), listed as a known issue", flush=True)
        elif ok:
            passed += 1
            print(f"{prefix}PASS  {entry.label} ({seconds:.1f} s)", flush=True)
        elif entry.known:
            known_failed += 1
            print(f"{prefix}KNOWN {entry.label} ({seconds:.1f} s): {reason}", flush=True)
        else:
            failed += 1
            print(f"{prefix}FAIL  {entry.label} ({seconds:.1f} s): {reason} [log {log_path}]", flush=True)
    for worker in workers:
        worker.join()

    if known_failed:
        print(f"{prefix}{known_failed} known issues failed as listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
