#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : merged RTL line and branch coverage per unit
# =============================================================================

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '(?P<body>.*)' (?P<count>\d+)$")
LINE_SPAN = re.compile(r"^(\d+)(?:-(\d+))?$")
EXCLUSION = re.compile(r"^(?P<file>\S+):(?P<first>\d+)(?:-(?P<last>\d+))?\s+(?P<point>\S+)\s+(?P<reason>\S.*)$")

# Verilator point types and the comments that mark a branch arm
LINE_TYPE = "line"
BRANCH_TYPE = "branch"
CASE_ARM = "case"
USER_TYPE = "user"
STRUCTURAL_TYPES = {"line", "branch", "toggle", "expr", "fsm"}
UNREQUIRED_BINS = {"ignore", "illegal", "default"}
POINT_KINDS = {"all", "line", "block", "if", "else", "elsif", "case", "cond_then", "cond_else"}
REASON_MIN_WORDS = 4


class CoverageError(Exception):
    pass


# =============================================================================
# Coverage file parser
# =============================================================================


def parse_fields(body, where):
    fields = {}
    for item in body.split("\x01"):
        if not item:
            continue
        key, separator, value = item.partition("\x02")
        if not separator:
            raise CoverageError(f"{where}: field without a value: {item!r}")
        fields[key] = value
    for key in ("f", "l"):
        if key not in fields:
            raise CoverageError(f"{where}: point without field '{key}'")
    if not fields["l"].isdigit():
        raise CoverageError(f"{where}: line number {fields['l']!r} is not a number")
    return fields


def read_coverage(path):
    if not path.is_file():
        raise CoverageError(f"{path}: coverage file is missing")
    points = []
    with path.open(encoding="utf-8", errors="strict") as stream:
        lines = stream.read().splitlines()
    if not lines or lines[0] != HEADER:
        raise CoverageError(f"{path}: first line is not '{HEADER}'")
    for number, text in enumerate(lines[1:], start=2):
        if not text.strip():
            continue
        match = RECORD.match(text)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line")
        fields = parse_fields(match["body"], f"{path}:{number}")
        points.append((fields, int(match["count"])))
    if not points:
        raise CoverageError(f"{path}: no coverage points")
    return points


def covered_lines(fields, where):
    span = fields.get("S", "")
    if not span:
        return [int(fields["l"])]
    lines = []
    for part in span.split(","):
        match = LINE_SPAN.match(part)
        if not match:
            raise CoverageError(f"{where}: line list {span!r} not understood")
        first = int(match[1])
        last = int(match[2] or match[1])
        lines.extend(range(first, last + 1))
    return lines


def rtl_path(name, rtl_root):
    # Builds run in a folder of links, so the recorded names are relative
    # paths that start at the repository or absolute ones that pass through
    # it. Both are cut back to the part from the RTL folder on.
    parts = Path(name).parts
    if rtl_root in parts:
        index = len(parts) - 1 - parts[::-1].index(rtl_root)
        return "/".join(parts[index:])
    return None


# =============================================================================
# Merge
# =============================================================================


class Merged:
    def __init__(self, rtl_root):
        self.rtl_root = rtl_root
        self.raw = defaultdict(int)
        self.lines = {}
        self.branches = {}
        self.covers = {}

    def add(self, points, where):
        for fields, count in points:
            raw_key = "".join(f"\x01{key}\x02{value}" for key, value in fields.items())
            self.raw[raw_key] += count

            kind = fields.get("t", USER_TYPE)
            comment = fields.get("o", "")
            source = rtl_path(fields["f"], self.rtl_root)

            # Cover points come from the testbench and checkers. Ignored,
            # illegal and default bins need no hit.
            if kind not in STRUCTURAL_TYPES:
                if fields.get("bin_type", "") not in UNREQUIRED_BINS:
                    name = self.cover_name(fields)
                    self.covers[name] = self.covers.get(name, 0) + count
                continue

            # Instances and parameter sets of one module share a point
            if source is None:
                continue
            line = int(fields["l"])
            column = fields.get("n", "0")
            if kind == LINE_TYPE:
                for covered in covered_lines(fields, where):
                    key = (source, covered)
                    self.lines[key] = max(self.lines.get(key, 0), count)
                if comment == CASE_ARM:
                    key = (source, line, column, comment)
                    self.branches[key] = self.branches.get(key, 0) + count
            elif kind == BRANCH_TYPE:
                key = (source, line, column, comment)
                self.branches[key] = self.branches.get(key, 0) + count

    @staticmethod
    def cover_name(fields):
        label = fields.get("h", "") or fields.get("o", "")
        return f"{fields['f']}:{fields['l']} {label}".strip()

    def write(self, path):
        with path.open("w", encoding="utf-8") as stream:
            stream.write(HEADER + "\n")
            for key, count in sorted(self.raw.items()):
                stream.write(f"C '{key}' {count}\n")


# =============================================================================
# Exclusions
# =============================================================================


class Exclusion:
    def __init__(self, source, first, last, point, reason, where):
        self.source = source
        self.first = first
        self.last = last
        self.point = point
        self.reason = reason
        self.where = where
        self.used = False
        self.hit = []

    def matches_line(self, source, line):
        return self.point in ("all", "line") and self.covers(source, line)

    def matches_branch(self, source, line, comment):
        if self.point in ("all", comment):
            return self.covers(source, line)
        return False

    def covers(self, source, line):
        return source == self.source and self.first <= line <= self.last


def read_exclusions(path, rtl_root):
    if not path.is_file():
        raise CoverageError(f"{path}: exclusion list is missing")
    exclusions = []
    for number, text in enumerate(path.read_text(encoding="utf-8").splitlines(), start=1):
        stripped = text.strip()
        if not stripped or stripped.startswith("#"):
            continue
        where = f"{path}:{number}"
        match = EXCLUSION.match(stripped)
        if not match:
            raise CoverageError(f"{where}: expected 'FILE:LINE[-LINE] POINT REASON'")
        source = match["file"]
        if not source.startswith(rtl_root + "/"):
            raise CoverageError(f"{where}: {source} is not under {rtl_root}/")
        first = int(match["first"])
        last = int(match["last"] or match["first"])
        if last < first:
            raise CoverageError(f"{where}: line range runs backwards")
        if match["point"] not in POINT_KINDS:
            raise CoverageError(f"{where}: point kind {match['point']!r} is not one of {sorted(POINT_KINDS)}")
        reason = match["reason"].strip()
        if len(reason.split()) < REASON_MIN_WORDS:
            raise CoverageError(f"{where}: the reason is too short to explain the exclusion")
        exclusions.append(Exclusion(source, first, last, match["point"], reason, where))
    return exclusions


# =============================================================================
# Tally per unit
# =============================================================================


def unit_of(source):
    parts = source.split("/")
    return parts[1] if len(parts) > 2 else "(top folder)"


def tally(merged, exclusions):
    totals = defaultdict(lambda: {"lines": [0, 0], "branches": [0, 0], "excluded": 0})
    missed = defaultdict(list)

    for (source, line), count in merged.lines.items():
        rule = next((rule for rule in exclusions if rule.matches_line(source, line)), None)
        if rule:
            rule.used = True
            if count > 0:
                rule.hit.append(f"{source}:{line} line")
            totals[unit_of(source)]["excluded"] += 1
            continue
        entry = totals[unit_of(source)]["lines"]
        entry[1] += 1
        if count > 0:
            entry[0] += 1
        else:
            missed[source].append(f"{line} line")

    for (source, line, column, comment), count in merged.branches.items():
        rule = next((rule for rule in exclusions if rule.matches_branch(source, line, comment)), None)
        if rule:
            rule.used = True
            if count > 0:
                rule.hit.append(f"{source}:{line}:{column} {comment}")
            totals[unit_of(source)]["excluded"] += 1
            continue
        entry = totals[unit_of(source)]["branches"]
        entry[1] += 1
        if count > 0:
            entry[0] += 1
        else:
            missed[source].append(f"{line}:{column} {comment}")

    return totals, missed


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# =============================================================================
# Main
# =============================================================================


def print_row(label, entry, target):
    lines_hit, lines_all = entry["lines"]
    branches_hit, branches_all = entry["branches"]
    line_share = percent(lines_hit, lines_all)
    branch_share = percent(branches_hit, branches_all)
    note = "below target" if min(line_share, branch_share) < target else ""
    print(f"{label:<14} {lines_hit:>7}/{lines_all:<7} {line_share:>7.1f}% "
          f"{branches_hit:>7}/{branches_all:<7} {branch_share:>8.1f}% "
          f"{entry['excluded']:>9}  {note}".rstrip())
    return line_share, branch_share


def main():
    parser = argparse.ArgumentParser(description="Merged RTL line and branch coverage per unit")
    parser.add_argument("--run", action="append", default=[], metavar="NAME=DIR",
                        help="a run folder holding coverage.dat and status")
    parser.add_argument("--rtl", default="rtl", help="RTL folder, as named in the points")
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--merged", type=Path, help="write the merged points here")
    parser.add_argument("--missed", type=Path, help="write every missed point here")
    args = parser.parse_args()

    if not args.run:
        raise CoverageError("no runs given")
    failures = []

    # Runs
    merged = Merged(args.rtl)
    print(f"{'Run':<32} {'Points':>8}  Status")
    for item in args.run:
        name, separator, folder = item.partition("=")
        if not separator:
            raise CoverageError(f"--run {item!r} is not NAME=DIR")
        folder = Path(folder)
        status_file = folder / "status"
        status = status_file.read_text().strip() if status_file.is_file() else "no status file"
        try:
            points = read_coverage(folder / "coverage.dat")
        except (CoverageError, OSError, UnicodeDecodeError) as error:
            failures.append(str(error))
            print(f"{name:<32} {'none':>8}  {status}")
            continue
        merged.add(points, str(folder / "coverage.dat"))
        print(f"{name:<32} {len(points):>8}  {status}")
    print()

    if not merged.lines:
        raise CoverageError(f"no points lie under {args.rtl}/")
    if args.merged:
        merged.write(args.merged)

    # Unit table
    try:
        exclusions = read_exclusions(args.exclusions, args.rtl)
    except (CoverageError, OSError, UnicodeDecodeError) as error:
        failures.append(str(error))
        exclusions = []
    totals, missed = tally(merged, exclusions)
    print(f"{'Unit':<14} {'Lines':>15} {'Line %':>8} {'Branches':>15} {'Branch %':>9} {'Excluded':>9}")
    grand = {"lines": [0, 0], "branches": [0, 0], "excluded": 0}
    for unit in sorted(totals):
        entry = totals[unit]
        print_row(unit, entry, args.target)
        for key in ("lines", "branches"):
            grand[key][0] += entry[key][0]
            grand[key][1] += entry[key][1]
        grand["excluded"] += entry["excluded"]
    line_total, branch_total = print_row("total", grand, args.target)

    # The same total with every exclusion taken back
    unexcluded, _ = tally(merged, [])
    raw = {"lines": [0, 0], "branches": [0, 0], "excluded": 0}
    for entry in unexcluded.values():
        for key in ("lines", "branches"):
            raw[key][0] += entry[key][0]
            raw[key][1] += entry[key][1]
    print_row("no exclusions", raw, args.target)
    print()

    if args.missed:
        with args.missed.open("w", encoding="utf-8") as stream:
            for source in sorted(missed):
                for point in sorted(missed[source], key=lambda text: int(re.split(r"[: ]", text)[0])):
                    stream.write(f"{source}:{point}\n")

    # RTL files that no build elaborated with procedural code
    rtl_dir = Path(args.rtl)
    if rtl_dir.is_dir():
        measured = {source for source, _ in merged.lines}
        silent = sorted(str(path) for path in rtl_dir.rglob("*.sv") if str(path) not in measured)
        print(f"RTL files without line points: {len(silent)}")
        for path in silent:
            print(f"  {path}")
        print()

    # Cover points
    width = max((len(name) for name in merged.covers), default=11)
    print(f"{'Cover point':<{width}} {'Hits':>10}")
    covers_missed = 0
    for name in sorted(merged.covers):
        count = merged.covers[name]
        covers_missed += count == 0
        print(f"{name:<{width}} {count:>10}")
    print()

    # Verdict
    for rule in exclusions:
        if not rule.used:
            failures.append(f"{rule.where}: exclusion matches no point")

    # An excluded point is meant to be unreachable, so a hit on one shows
    # that its reason is wrong.
    for rule in exclusions:
        if rule.hit:
            failures.append(f"{rule.where}: excluded point was hit ({rule.hit[0]})")
    if line_total < args.target:
        failures.append(f"line coverage {line_total:.1f}% is below {args.target:.0f}%")
    if branch_total < args.target:
        failures.append(f"branch coverage {branch_total:.1f}% is below {args.target:.0f}%")
    if not merged.covers:
        failures.append("no cover points were recorded")
    if covers_missed:
        failures.append(f"{covers_missed} of {len(merged.covers)} cover points were never hit")
    print(f"{len(exclusions)} exclusions, {grand['excluded']} points excluded")
    for failure in failures:
        print(f"COVERAGE FAIL {failure}")
    if failures:
        return 1
    print("COVERAGE PASS")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, UnicodeDecodeError) as error:
        print(f"COVERAGE FAIL {error}")
        sys.exit(1)
