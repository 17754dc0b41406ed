#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table."""

import argparse
import re
import subprocess
import sys
import tempfile
from pathlib import Path

UNITS = ["ctrl", "rd", "hash", "hist", "fill", "flush", "meta"]

# Engine units and the files their lines are drawn from
ENGINE_UNITS = ["bp_rd", "bp_build", "bp_table", "bp_probe", "bp_emit", "bp_wr", "bp_ctrl"]
ENGINE_FILES = "units/lhj_bp_*.sv"

# The table has no testbench of its own and is run on the build unit testbench
ENGINE_BENCH = {"bp_table": "bp_build"}

# Words that mark a line as control logic
CONTROL_WORDS = re.compile(
    r"valid|ready|state|phase|count|ptr|pending|credit|full|empty|done|abort|idle|"
    r"start|last|head|busy|free|grant|stall|hold|wrap|error|clear|pop|push|rst_ni|held|_seen|submit|overflow"
)

# Lines that carry no logic of their own
SKIP = re.compile(
    r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|"
    r"logic\b|begin\b|end\b|end\s+else|else\s*begin|always|assign\s+\w+\s*=\s*'0;|"
    r"\)|\.|case|endcase|default|function|endfunction|return\b|for\s*\(|generate|endgenerate|"
    r"[A-Za-z_]+_[AC]\b|`LHJ)"
)

# Assertion text and declarations
CHECK_WORDS = re.compile(r"\$stable|\$past|\$isunknown|\|->|\|=>|\$fatal|\$error|gen_\w*check|^\s*\w+_[te]\s+(\[|\w)")

# Target of a blocking, non-blocking or continuous assignment
ASSIGN_TARGET = re.compile(r"^\s*(assign\s+)?[\w.]+(\s*\[[^\]]*\])*\s*(<=|=)(?!=)")

# Target of a non-blocking assignment after a condition
NONBLOCKING_TARGET = re.compile(r"(\)\s*|\belse\s+|\bbegin\s+)([\w.]+(\s*\[[^\]]*\])*\s*<=)")

# Clearing a register to zero, as reset and clear branches do
CLEAR_LINE = re.compile(r"^\s*[\w.]+(\s*\[[^\]]*\])*\s*<=\s*(1'b0|'0)\s*;")

# Fixed list of fault operators: name, pattern, replacement
OPERATORS = [
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("le-to-lt", r"(?<!<)<=", "<"),
    ("gt-to-ge", r"(?<![->=])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<!\+)\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-:])-(?![-:>])", "+"),
    ("drop-not", r"!(?!=)", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
]


def unit_of(path, units=UNITS):
    name = Path(path).stem
    for unit in units:
        if name == f"lhj_{unit}" or name.startswith(f"lhj_{unit}_"):
            return unit
    return None


def mask(code):
    """Blank out text that a fault must not touch: part-selects and the target of an assignment."""
    masked = list(code)
    depth = 0
    for index, char in enumerate(code):
        if char == "[":
            depth += 1
        if depth:
            masked[index] = " "
        if char == "]":
            depth -= 1
    blanked = "".join(masked)
    target = ASSIGN_TARGET.match(blanked)
    if target:
        for index in range(target.end()):
            masked[index] = " "
    for target in NONBLOCKING_TARGET.finditer(blanked):
        for index in range(target.start(2), target.end(2)):
            masked[index] = " "
    return "".join(masked)


def mutate(code, pattern, replacement):
    match = re.search(pattern, mask(code))
    if not match:
        return None
    return code[: match.start()] + replacement + code[match.end():]


def candidate_lines(rtl_dir, files="units/*.sv", units=UNITS):
    lines = []
    for path in sorted(Path(rtl_dir).glob(files)):
        unit = unit_of(path, units)
        if unit is None:
            continue
        in_check = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0]
            # Skip assertion and cover macros with their continuation lines
            if code.strip().startswith("`LHJ_"):
                in_check = not code.rstrip().endswith(")")
                continue
            if in_check:
                in_check = not code.rstrip().endswith(")")
                continue
            if not code.strip() or SKIP.match(code) or CHECK_WORDS.search(code) or CLEAR_LINE.match(code):
                continue
            if not any(mutate(code, op[1], op[2]) for op in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            lines.append((str(path), number, unit, kind, text))
    return lines


def shuffle(items, seed):
    # Draw with shuf from a fixed random source so the draw can be repeated
    source = Path(tempfile.gettempdir()) / f"lhj-mutant-seed-{seed}"
    source.write_bytes((str(seed) * 4096).encode())
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(str(i) for i in range(len(items))),
        capture_output=True,
        text=True,
        check=True,
    )
    source.unlink()
    return [items[int(i)] for i in result.stdout.split()]


def engine_lines(rtl_dir):
    # Name each file by its place in the tree, whichever copy of the RTL was read
    lines = candidate_lines(rtl_dir, ENGINE_FILES, ENGINE_UNITS)
    return [(str(Path("rtl") / Path(path).relative_to(rtl_dir)), *rest) for path, *rest in lines]


def engine_tests(unit, top_list):
    lists = [f"{ENGINE_BENCH.get(unit, unit)}_tests.txt"]
    if top_list:
        lists.append(top_list)
    return ", ".join(lists)


def spread(lines, share):
    # Take the shuffled lines of each unit in turn
    queues = {}
    for line in lines:
        queues.setdefault(line[2], []).append(line)
    taken = []
    while len(taken) < share and any(queues.values()):
        for queue in queues.values():
            if queue and len(taken) < share:
                taken.append(queue.pop(0))
    return taken


def fault_row(index, line, seed, test):
    path, number, unit, kind, text = line
    code = text.split("//")[0]
    applicable = [op for op in OPERATORS if mutate(code, op[1], op[2])]
    name, pattern, replacement = shuffle(applicable, seed + index)[0]
    new = mutate(code, pattern, replacement) + text[len(code):]
    print(f"M{index:02d} {unit:8s} {kind:7s} {Path(path).name}:{number} {name}")
    return "\t".join([f"M{index:02d}", unit, kind, path, str(number), name, text.strip(), new.strip(), test, ""])


def read_rows(table):
    lines = table.read_text().splitlines()
    return lines[0], lines[1:]


def draw_engine(args, table):
    header, rows = read_rows(table)
    if any(row.split("\t")[1] in ENGINE_UNITS for row in rows):
        sys.exit(f"{table} already holds engine rows; later engine rows are only added with --add")

    # Count the candidates of each unit and kind
    pool = engine_lines(args.rtl)
    print(f"drawing {args.count} engine lines from {len(pool)} candidates")
    for unit in ENGINE_UNITS:
        control = sum(1 for line in pool if line[2] == unit and line[3] == "control")
        data = sum(1 for line in pool if line[2] == unit and line[3] == "data")
        print(f"  {unit:8s} {control:3d} control {data:3d} data")
    empty = [unit for unit in ENGINE_UNITS if not any(line[2] == unit for line in pool)]
    if empty and not args.partial:
        sys.exit(f"no candidate lines in {', '.join(empty)}; nothing written")

    # Take half control, half data, spread over the units
    control = shuffle([line for line in pool if line[3] == "control"], args.engine_seed)
    data = shuffle([line for line in pool if line[3] == "data"], args.engine_seed + 1)
    chosen = []
    for kind, group, share in (("control", control, args.count // 2), ("data", data, args.count - args.count // 2)):
        taken = spread(group, share)
        if len(taken) < share:
            if not args.partial:
                sys.exit(f"only {len(taken)} of {share} {kind} lines can be drawn; nothing written")
            print(f"warning: only {len(taken)} of {share} {kind} lines drawn")
        chosen.extend(taken)

    # Append after the last id
    next_id = max(int(row.split("\t")[0][1:]) for row in rows) + 1
    for offset, line in enumerate(chosen):
        rows.append(fault_row(next_id + offset, line, args.engine_seed, engine_tests(line[2], args.top_list)))
    table.write_text("\n".join([header] + rows) + "\n")
    print(f"added {len(chosen)} engine rows to {table}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--test", default="kill_tests.txt")
    parser.add_argument("--add", type=int, default=0, help="append this many rows to an existing table")
    parser.add_argument("--kind", choices=["control", "data"], default="data", help="kind of the added rows")
    parser.add_argument("--engine", action="store_true", help="draw from the engine's units")
    parser.add_argument("--engine-seed", type=int, default=7919)
    parser.add_argument("--top-list", default="", help="top-level list that engine rows name after their unit list")
    parser.add_argument("--partial", action="store_true", help="draw what unfinished engine RTL allows")
    args = parser.parse_args()

    table = Path(args.table)
    if args.engine and not table.exists():
        sys.exit(f"{table} does not exist; engine rows are added to the partitioner's table")
    if args.engine and not args.add:
        draw_engine(args, table)
        return
    if table.exists() and not args.add:
        sys.exit(f"{table} exists; rows are only added by a later draw (--add), never redrawn")
    if args.add:
        add_rows(args, table)
        return

    pool = candidate_lines(args.rtl)
    print(f"drawing {args.count} lines from {len(pool)} candidates")
    control = shuffle([line for line in pool if line[3] == "control"], args.seed)
    data = shuffle([line for line in pool if line[3] == "data"], args.seed + 1)

    # Take half control, half data, spread over the units
    chosen = []
    for group, share in ((control, args.count // 2), (data, args.count - args.count // 2)):
        taken = []
        per_unit = {}
        for line in group:
            if len(taken) == share:
                break
            if per_unit.get(line[2], 0) >= max(1, share // len(UNITS) + 1):
                continue
            per_unit[line[2]] = per_unit.get(line[2], 0) + 1
            taken.append(line)
        chosen.extend(taken)

    rows = ["id\tunit\tkind\tfile\tline\toperator\told\tnew\ttest\twaiver"]
    for index, (path, number, unit, kind, text) in enumerate(chosen, start=1):
        code = text.split("//")[0]
        applicable = [op for op in OPERATORS if mutate(code, op[1], op[2])]
        name, pattern, replacement = shuffle(applicable, args.seed + index)[0]
        new = mutate(code, pattern, replacement) + text[len(code):]
        rows.append(
            "\t".join(
                [f"M{index:02d}", unit, kind, path, str(number), name, text.strip(), new.strip(), args.test, ""]
            )
        )
        print(f"M{index:02d} {unit:5s} {kind:7s} {Path(path).name}:{number} {name}")
    table.write_text("\n".join(rows) + "\n")
    print(f"wrote {table}")


def add_rows(args, table):
    # Append rows drawn from lines that the table does not hold yet
    header, rows = read_rows(table)
    taken = {(row.split("\t")[3], row.split("\t")[6]) for row in rows}
    lines = engine_lines(args.rtl) if args.engine else candidate_lines(args.rtl)
    seed = args.engine_seed if args.engine else args.seed
    pool = [line for line in lines if line[3] == args.kind and (line[0], line[4].strip()) not in taken]
    drawn = shuffle(pool, seed + len(rows))[: args.add]
    next_id = max(int(row.split("\t")[0][1:]) for row in rows) + 1
    for offset, line in enumerate(drawn):
        test = engine_tests(line[2], args.top_list) if args.engine else args.test
        rows.append(fault_row(next_id + offset, line, seed, test))
    table.write_text("\n".join([header] + rows) + "\n")
    print(f"added {len(drawn)} rows to {table}")


if __name__ == "__main__":
    main()
