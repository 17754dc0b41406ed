#!/usr/bin/env python3
"""Synthesis summary of the shipped builds"""

import argparse
import re
import sys
from pathlib import Path

FIGURES = [
    "clock period (ps)",
    "worst setup slack (ps)",
    "total negative slack (ps)",
    "failing endpoints",
    "estimated slack, layout (ps)",
    "cells, macros included",
    "flip-flops",
]
NUMBER = re.compile(r"-?[0-9]+(\.[0-9]+)?")


def read_summary(path, labels):
    """Return the figures of one summary, or raise ValueError"""
    if not path.is_file():
        raise ValueError(f"{path} is missing")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        words = line.strip().rsplit(None, 1)
        label, value = (words[0].strip(), words[1]) if len(words) == 2 else ("", "")
        if label not in labels or not NUMBER.fullmatch(value):
            raise ValueError(f"{path}:{number}: unparsed line: {line}")
        if label in figures:
            raise ValueError(f"{path}:{number}: {label} given twice")
        figures[label] = value
    missing = [label for label in labels if label not in figures]
    if missing:
        raise ValueError(f"{path}: no figure for {', '.join(missing)}")
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--macros", required=True, help="macro names, separated by spaces")
    parser.add_argument("folders", nargs="+", type=Path, help="synthesis folder of each build")
    args = parser.parse_args()

    labels = FIGURES + [f"macros {name}" for name in args.macros.split()]
    columns = []
    status = 0
    for folder in args.folders:
        try:
            columns.append((folder.name, read_summary(folder / "summary.txt", labels)))
        except ValueError as error:
            print(f"synth: {error}", file=sys.stderr)
            columns.append((folder.name, {}))
            status = 1

    # Print one column per build
    width = max(len(label) for label in labels) + 2
    print("".ljust(width) + "".join(name.rjust(14) for name, _ in columns))
    for label in labels:
        values = "".join(figures.get(label, "missing").rjust(14) for _, figures in columns)
        print(label.ljust(width) + values)
    return status


if __name__ == "__main__":
    sys.exit(main())
