# Cross-check runner shared by the model cross-checks

"""Run a model dump program over a list of cases, each compared with NumPy by its cross-check."""

import argparse
import os
import shutil
import subprocess

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
MODEL_INCLUDE = os.path.join(REPO, "dv", "model")


def command_flags(options):
    """Turn a dict of options into dump flags: True is a switch, False is left out, ints are hex."""
    words = []
    for name, value in options.items():
        flag = "--" + name.replace("_", "-")
        if value is True:
            words.append(flag)
        elif value is False:
            continue
        elif isinstance(value, float):
            words += [flag, repr(value)]
        elif isinstance(value, int):
            words += [flag, hex(value)]
        else:
            words += [flag, str(value)]
    return words


def run_dump(dump, folder, options):
    """Run the dump program into folder and return what it printed."""
    result = subprocess.run([dump, "--dir", folder] + command_flags(options), capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError("model dump failed: " + (result.stderr.strip() or result.stdout.strip()))
    return result.stdout.strip()


def read_runs(data):
    """Split the runs format, (uint64 address, uint64 size, size bytes) little-endian, into (address, bytes)."""
    runs = []
    offset = 0
    while offset < len(data):
        if offset + 16 > len(data):
            raise ValueError("truncated run header")
        addr = int.from_bytes(data[offset:offset + 8], "little")
        size = int.from_bytes(data[offset + 8:offset + 16], "little")
        chunk = data[offset + 16:offset + 16 + size]
        if len(chunk) != size:
            raise ValueError("truncated run data")
        runs.append((addr, chunk))
        offset += 16 + size
    return runs


def build_dump(folder, name, source_folder, sources):
    os.makedirs(folder, exist_ok=True)
    target = os.path.join(folder, name)
    paths = [os.path.join(REPO, "dv", source_folder, source) for source in sources]
    command = ["g++", "-std=c++17", "-O2", "-Wall", "-Wextra", "-I" + MODEL_INCLUDE, "-o", target] + paths
    print("building " + target, flush=True)
    subprocess.run(command, check=True)
    return target


def case_folder(build_dir, index):
    folder = os.path.join(build_dir, "crosscheck", f"case{index:02d}")
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    return folder


def main(description, dump_name, source_folder, sources, cases, compare):
    """Parse the command line and run every case.

    compare(dump, folder, options) returns a list of problems and a note.
    """
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--model-dump", help=f"{dump_name} executable (built from the sources when omitted)")
    parser.add_argument("--build-dir", default=os.path.join(REPO, "build", source_folder),
                        help="folder for the executable and the case folders")
    args = parser.parse_args()

    dump = args.model_dump or build_dump(args.build_dir, dump_name, source_folder, sources)
    if not os.access(dump, os.X_OK):
        print(f"model dump {dump} is not an executable file")
        print("0 passed, 1 failed")
        return 1

    passed = failed = 0
    for index, (name, options) in enumerate(cases):
        try:
            problems, note = compare(dump, case_folder(args.build_dir, index), options)
        except (OSError, RuntimeError, ValueError) as error:
            problems, note = [str(error)], ""
        if problems:
            failed += 1
            print(f"FAIL {name}: " + "; ".join(problems), flush=True)
        else:
            passed += 1
            print(f"pass {name}" + (f": {note}" if note else ""), flush=True)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0
