#!/usr/bin/env python3
"""RTL coverage report"""

import argparse
import functools
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Point kinds written by --coverage-line and --coverage-user
STATEMENT_TYPES = {"line", "branch"}
BRANCH_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
BLOCK_COMMENTS = {"block"}
COVER_TYPES = {"user", "covergroup"}

COVER_MACRO = re.compile(r"`LHJ_COVER\(\s*(\w+)\s*,")
MODULE_LINE = re.compile(r"^\s*module\s+\w+")
SPEC_LINES = re.compile(r"^(\d+)(?:-(\d+))?$")
SPEC_POINT = re.compile(r"^(\d+):(\w+)$")
SPEC_NAME = re.compile(r"^[A-Za-z_][\w.]*$")
SPEC_TEXT = re.compile(r"^(\S+)\s+'([^']+)'(?::(\w+))?\s+(.*)$")


class ReportError(Exception):
    pass


class Point:
    def __init__(self, path, line, column, kind, comment, lines):
        self.path = path
        self.line = line
        self.column = column
        self.kind = kind
        self.comment = comment
        self.lines = lines
        self.count = 0
        self.excluded_by = None

    @property
    def is_branch(self):
        return self.kind in STATEMENT_TYPES and self.comment in BRANCH_COMMENTS

    @property
    def is_statement(self):
        return self.kind in STATEMENT_TYPES

    @property
    def is_cover(self):
        return self.kind in COVER_TYPES

    @property
    def span(self):
        return self.lines if self.lines else {self.line}


class Exclusion:
    def __init__(self, number, path, spec, reason):
        self.number = number
        self.path = path
        self.spec = spec
        self.reason = reason
        self.lines = set()
        self.name = None
        self.point_line = None
        self.points = []
        self.line_count = 0

        # Find a line named by its whole text, which must be on exactly one line
        text = SPEC_TEXT.match(f"{path} {spec} {reason}")
        if text:
            found = [index for index, line in enumerate(source_lines(path), 1) if line.strip() == text.group(2)]
            if len(found) != 1:
                raise ReportError(f"exclusions line {number}: '{text.group(2)}' is on {len(found)} lines of {path}, "
                                  "not on exactly one")
            spec = f"{found[0]}:{text.group(3)}" if text.group(3) else str(found[0])
        match = SPEC_LINES.match(spec)
        point_match = SPEC_POINT.match(spec)
        if point_match:
            self.point_line = int(point_match.group(1))
            self.name = point_match.group(2)
        elif match:
            first = int(match.group(1))
            last = int(match.group(2) or first)
            if last < first:
                raise ReportError(f"exclusions line {number}: range {spec} runs backwards")
            self.lines = set(range(first, last + 1))
        elif SPEC_NAME.match(spec):
            self.name = spec
        else:
            raise ReportError(f"exclusions line {number}: '{spec}' is not a line, a range, a point or a cover point")

    def matches(self, point):
        if point.path != self.path:
            return False
        if self.point_line is not None:
            return point.is_statement and point.line == self.point_line and point.comment == self.name
        if self.name is not None:
            return point.is_cover and point.comment == self.name
        return point.span <= self.lines


def parse_line_set(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def parse_key_values(text):
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        key, separator, value = item.partition("\x02")
        if not separator:
            raise ReportError(f"unparsed key '{item}'")
        fields[key] = value
    return fields


def compress(numbers):
    ranges = []
    for number in sorted(numbers):
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ", ".join(str(first) if first == last else f"{first}-{last}" for first, last in ranges)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def unit_of(path):
    parts = Path(path).parts
    if len(parts) >= 3 and parts[1] == "units":
        stem = Path(path).stem
        words = stem.split("_")
        return words[1] if len(words) > 1 and words[0] == "lhj" else stem
    return parts[1] if len(parts) >= 3 else "rtl"


def rtl_files(filelist):
    files = set()
    for raw in filelist.read_text().splitlines():
        entry = raw.split("#", 1)[0].strip()
        if not entry or entry.startswith("+") or entry.startswith("-"):
            continue
        if not (ROOT / entry).is_file():
            raise ReportError(f"{filelist}: {entry} does not exist")
        files.add(entry)
    for header in (ROOT / "rtl").rglob("*.svh"):
        files.add(header.relative_to(ROOT).as_posix())
    return files


def merge(data_folders, output):
    inputs = []
    for folder in data_folders:
        found = sorted(folder.glob("*.dat"))
        if not found:
            raise ReportError(f"no coverage data in {folder}")
        print(f"report: {len(found)} coverage files in {folder}", flush=True)
        inputs += found
    tool = shutil.which("verilator_coverage")
    if not tool:
        raise ReportError("verilator_coverage is not installed")

    # Merge every run, then annotate the sources from the merged file
    merged = output / "merged.dat"
    annotated = output / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    print(f"report: merging into {merged}", flush=True)
    subprocess.run([tool, "--write", str(merged)] + [str(path) for path in inputs], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run([tool, "--annotate", str(annotated), "--annotate-min", "1", str(merged)], check=True,
                   stdout=subprocess.DEVNULL, cwd=ROOT)
    return merged


def load_points(merged, sources):
    points = {}
    skipped = defaultdict(int)
    for number, raw in enumerate(merged.read_text(errors="replace").splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            raise ReportError(f"{merged}:{number}: unparsed line")
        fields = parse_key_values(match.group(1))
        try:
            path = fields["f"]
            line = int(fields["l"])
            column = int(fields.get("n", "0"))
            kind = fields["t"]
            comment = fields.get("o", "")
            lines = parse_line_set(fields.get("S", ""))
        except (KeyError, ValueError) as error:
            raise ReportError(f"{merged}:{number}: missing or bad field {error}") from error

        # Name a covergroup bin by its path, which the file keeps in the hierarchy key
        if kind == "covergroup":
            comment = fields.get("h", fields.get("bin", ""))
        if Path(path).is_absolute():
            path = Path(path).resolve()
            path = path.relative_to(ROOT).as_posix() if path.is_relative_to(ROOT) else str(path)
        if path not in sources:
            skipped["outside rtl/"] += 1
            continue
        if kind not in STATEMENT_TYPES | COVER_TYPES:
            skipped[f"type {kind}"] += 1
            continue
        if kind in STATEMENT_TYPES and comment not in BRANCH_COMMENTS | BLOCK_COMMENTS:
            raise ReportError(f"{merged}:{number}: unknown {kind} point '{comment}'")

        # Sum the instances and benches of one source point
        key = (path, line, column, kind, comment)
        if key not in points:
            points[key] = Point(path, line, column, kind, comment, lines)
        points[key].count += int(match.group(2))
        points[key].lines |= lines
    for what, count in sorted(skipped.items()):
        print(f"report: ignored {count} points ({what})", flush=True)
    return list(points.values())


def load_exclusions(path, sources):
    exclusions = []
    if not path.is_file():
        raise ReportError(f"{path} does not exist")
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        quoted = SPEC_TEXT.match(text)
        if quoted:
            spec = f"'{quoted.group(2)}'" + (f":{quoted.group(3)}" if quoted.group(3) else "")
            words = [quoted.group(1), spec, quoted.group(4)]
        else:
            words = text.split(None, 2)
        if len(words) < 3 or not words[2].strip():
            raise ReportError(f"{path}:{number}: expected 'file line|range|point|'text'[:point] reason'")
        if words[0] not in sources:
            raise ReportError(f"{path}:{number}: {words[0]} is not an RTL source")
        exclusions.append(Exclusion(number, words[0], words[1], words[2].strip()))
    return exclusions


def apply_exclusions(points, exclusions, line_points):
    for exclusion in exclusions:
        for point in points:
            if point.excluded_by is None and exclusion.matches(point):
                point.excluded_by = exclusion
                exclusion.points.append(point)
        if not exclusion.points:
            raise ReportError(f"exclusion on line {exclusion.number} ({exclusion.path} {exclusion.spec}) "
                              "matches no coverage point")

    # Drop a line once every point over it is excluded
    for exclusion in exclusions:
        for attached in line_points.get(exclusion.path, {}).values():
            owners = {point.excluded_by for point in attached}
            if None not in owners and exclusion in owners:
                exclusion.line_count += 1


@functools.lru_cache(maxsize=None)
def source_lines(path):
    return (ROOT / path).read_text(errors="replace").splitlines()


def source_text(path, line):
    lines = source_lines(path)
    return lines[line - 1].strip() if 0 < line <= len(lines) else ""


def read_known_misses(path):
    """Cover points that no test reaches yet, each with its reason, as listed known issues."""
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        words = line.split(maxsplit=1)
        if len(words) < 2:
            raise ReportError(f"known misses line {number}: a cover point needs its reason")
        known[words[0]] = words[1]
    return known


def main():
    parser = argparse.ArgumentParser(description="Merge coverage data and report RTL coverage")
    parser.add_argument("--data", type=Path, action="append", required=True, help="folder of .dat files")
    parser.add_argument("--filelist", type=Path, default=ROOT / "rtl" / "lhj.f", help="RTL file list")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage" / "exclusions.txt")
    parser.add_argument("--known-misses", type=Path, default=ROOT / "dv" / "coverage" / "known_misses.txt")
    parser.add_argument("--output", type=Path, default=ROOT / "build" / "coverage", help="report folder")
    options = parser.parse_args()

    try:
        return report(options)
    except (ReportError, OSError, subprocess.CalledProcessError) as error:
        print(f"report: {error}", file=sys.stderr)
        print("coverage: FAIL (the report could not be made)")
        return 1


def report(options):
    options.output.mkdir(parents=True, exist_ok=True)
    sources = rtl_files(options.filelist)
    merged = merge(options.data, options.output)
    points = load_points(merged, sources)
    if not points:
        raise ReportError("the merged data holds no RTL points")

    # Collect the statement lines and their points per file
    line_points = defaultdict(lambda: defaultdict(list))
    for point in points:
        if point.is_statement:
            for line in point.lines:
                line_points[point.path][line].append(point)

    exclusions = load_exclusions(options.exclusions, sources)
    apply_exclusions(points, exclusions, line_points)

    # Count lines and branches per file
    # A line is covered only when every statement point over it was reached.
    rows = {}
    uncovered_lines = defaultdict(set)
    uncovered_branches = defaultdict(list)
    for path in sorted(line_points):
        line_hit = line_total = 0
        for line, attached in line_points[path].items():
            if all(point.excluded_by for point in attached):
                continue
            line_total += 1
            if all(point.count > 0 for point in attached if not point.excluded_by):
                line_hit += 1
            else:
                uncovered_lines[path].add(line)
        branches = [point for point in points if point.path == path and point.is_branch and not point.excluded_by]
        branch_hit = sum(1 for point in branches if point.count > 0)
        uncovered_branches[path] = sorted((point for point in branches if point.count == 0),
                                          key=lambda point: (point.line, point.column))
        rows[path] = (line_hit, line_total, branch_hit, len(branches))

    # Catch modules that no bench elaborated, and excluded points that were reached
    errors = []
    for point in points:
        if point.excluded_by and point.count > 0:
            errors.append(f"{point.path}:{point.line} {point.comment} is excluded as unreachable but was reached "
                          f"{point.count} times")
    with_points = {point.path for point in points}
    for path in sorted(sources):
        if path in with_points or not path.endswith(".sv"):
            continue
        text = (ROOT / path).read_text(errors="replace")
        if any(MODULE_LINE.match(line) for line in text.splitlines()):
            errors.append(f"{path} holds a module but has no coverage points")

    # Print the table by unit
    def row(unit, name, counts):
        line_hit, line_total, branch_hit, branch_total = counts
        return (f"{unit:<8} {name:<28} {f'{line_hit}/{line_total}':>11} {percent(line_hit, line_total):>6.1f}"
                f" {f'{branch_hit}/{branch_total}':>11} {percent(branch_hit, branch_total):>6.1f}")

    header = f"{'unit':<8} {'file':<28} {'lines':>11} {'%':>6} {'branches':>11} {'%':>6}"
    print()
    print(header)
    print("-" * len(header))
    units = defaultdict(list)
    for path in rows:
        units[unit_of(path)].append(path)
    totals = [0, 0, 0, 0]
    for unit in sorted(units):
        unit_totals = [0, 0, 0, 0]
        for path in sorted(units[unit]):
            print(row(unit, Path(path).name, rows[path]))
            unit_totals = [a + b for a, b in zip(unit_totals, rows[path])]
        if len(units[unit]) > 1:
            print(row(unit, "(unit)", unit_totals))
        totals = [a + b for a, b in zip(totals, unit_totals)]
    print("-" * len(header))
    print(row("total", "", totals))
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])

    # List the exclusions in use
    print()
    print(f"Exclusions ({len(exclusions)})")
    if not exclusions:
        print("  none")
    for exclusion in exclusions:
        first = min(point.line for point in exclusion.points)
        lines = f"{exclusion.line_count} line{'s' if exclusion.line_count != 1 else ''}"
        count = f"{len(exclusion.points)} point{'s' if len(exclusion.points) != 1 else ''}"
        print(f"  {exclusion.path}:{exclusion.spec} ({lines}, {count}) '{source_text(exclusion.path, first)}'")
        print(f"    {exclusion.reason}")

    # List the cover points, including any that never reached the data
    covers = sorted((point for point in points if point.is_cover), key=lambda point: (point.path, point.line))
    seen = {(point.path, point.comment) for point in covers}
    absent = []
    for path in sorted(sources):
        text = (ROOT / path).read_text(errors="replace")
        for match in COVER_MACRO.finditer(text):
            if (path, match.group(1)) not in seen:
                absent.append((path, text.count("\n", 0, match.start()) + 1, match.group(1)))
    cover_hit = sum(1 for point in covers if point.count > 0 and not point.excluded_by)
    cover_excluded = sum(1 for point in covers if point.excluded_by)
    cover_total = len(covers) + len(absent)
    known = read_known_misses(options.known_misses)
    print()
    print(f"Cover points ({cover_hit} hit, {cover_excluded} excluded, {cover_total} in all)")
    cover_known = 0
    for point in covers:
        state = "excluded" if point.excluded_by else ("hit" if point.count > 0 else "MISSED")
        note = ""
        if point.comment in known:
            if point.count == 0 and not point.excluded_by:
                state = "KNOWN"
                cover_known += 1
                note = f"  known issue: {known[point.comment]}"
            else:
                note = "  listed as a known miss but hit, so remove it from the list"
        print(f"  {state:<9} {point.count:>10}  {point.comment:<28} {point.path}:{point.line}{note}")
    for path, number, name in absent:
        print(f"  {'ABSENT':<9} {'-':>10}  {name:<28} {path}:{number} (not elaborated by any bench)")
    cover_missed = cover_total - cover_hit - cover_excluded - cover_known

    # Write the uncovered lines and branches with their source
    detail = options.output / "uncovered.txt"
    with open(detail, "w") as out:
        for path in sorted(rows):
            if not uncovered_lines[path] and not uncovered_branches[path]:
                continue
            out.write(f"{path}\n")
            if uncovered_lines[path]:
                out.write(f"  lines: {compress(uncovered_lines[path])}\n")
            for point in uncovered_branches[path]:
                out.write(f"  branch {point.line}:{point.column} {point.comment:<9} {source_text(path, point.line)}\n")
            out.write("\n")
    print()
    print(f"Uncovered lines and branches are listed in {detail}, the annotated sources in "
          f"{options.output / 'annotated'}")

    for error in errors:
        print(f"report: {error}", file=sys.stderr)
    verdicts = [
        (line_percent >= LINE_TARGET, f"lines {line_percent:.1f}% (target {LINE_TARGET:.0f}%)"),
        (branch_percent >= BRANCH_TARGET, f"branches {branch_percent:.1f}% (target {BRANCH_TARGET:.0f}%)"),
        (cover_missed == 0, f"cover points {cover_missed} missed, {cover_known} missed as listed known issues"),
        (not errors, f"{len(errors)} errors"),
    ]
    passed = all(ok for ok, _ in verdicts)
    print()
    print(f"coverage: {'PASS' if passed else 'FAIL'}: " + ", ".join(text for _, text in verdicts))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
