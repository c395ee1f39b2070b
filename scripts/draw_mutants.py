#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw one-line RTL mutants across the units
# =============================================================================

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

UNITS = ["ingest", "wipe", "fft", "xmul", "comb", "peak", "sched", "regs"]
COLUMNS = ["id", "file", "line", "old", "new", "test"]
DEFAULT_SEED = "springbok-acq-mutants"

# =============================================================================
# Fault operators, tried in this order
# =============================================================================


def replace_first(pattern, replacement):
    regex = re.compile(pattern)

    def apply(text):
        match = regex.search(text)
        if not match:
            return None
        new = replacement(match) if callable(replacement) else replacement
        return text[: match.start()] + new + text[match.end() :]

    return apply


def invert_condition(text):
    match = re.search(r"\b(if|while)\s*\(", text)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                inner = text[match.end() : index]
                return text[: match.end()] + "!(" + inner + ")" + text[index:]
    return None


OPERATORS = [
    ("== to !=", replace_first(r" == ", " != ")),
    ("!= to ==", replace_first(r" != ", " == ")),
    ("< to <=", replace_first(r" < ", " <= ")),
    ("> to >=", replace_first(r" > ", " >= ")),
    (">= to >", replace_first(r" >= ", " > ")),
    ("+ to -", replace_first(r" \+ ", " - ")),
    ("- to +", replace_first(r" - ", " + ")),
    ("&& to ||", replace_first(r" && ", " || ")),
    ("|| to &&", replace_first(r" \|\| ", " && ")),
    ("& to |", replace_first(r" & ", " | ")),
    ("| to &", replace_first(r" \| ", " & ")),
    ("true to false", replace_first(r"1'b1\b", "1'b0")),
    ("false to true", replace_first(r"1'b0\b", "1'b1")),
    (
        "constant plus one",
        replace_first(
            r"(?:(?P<size>\b\d+)'d(?P<value>\d+)\b)|(?:(?<=[=<>+\-] )(?P<bare>(?P<value2>\d+))\b(?!'))",
            lambda m: (
                f"{m.group('size')}'d{int(m.group('value')) + 1}"
                if m.group("size")
                else str(int(m.group("value2")) + 1)
            ),
        ),
    ),
    ("invert condition", invert_condition),
]

# =============================================================================
# Candidate lines
# =============================================================================

CONTROL = re.compile(
    r"\b(if|else|case|unique|priority|start|last|first|enable|en)\b|"
    r"(valid|ready|count|state|full|empty|done|busy|stall|kill|abort|grant|"
    r"_en\b|_req\b|_ack\b)"
)

SKIP = re.compile(
    r"^(module|endmodule|import|input|output|inout|parameter|localparam|"
    r"typedef|logic|wire|reg|genvar|function|endfunction|task|endtask|"
    r"interface|modport|package|`)\b|\bassert\b|\bassume\b|\bcover\b|\$error|\$display|"
    r"\brst\w*|\breset"
)


def source_lines(path):
    in_block = False
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if in_block:
            if "*/" in text:
                in_block = False
            continue
        if text.startswith("/*"):
            in_block = "*/" not in text
            continue
        code = text.split("//", 1)[0].rstrip()
        if not code or SKIP.search(code):
            continue
        yield number, text


def candidates(root, excluded, units):
    control, other = [], []
    for unit in units:
        folder = root / "rtl" / unit
        if not folder.is_dir():
            print(f"draw_mutants: no folder rtl/{unit}", file=sys.stderr)
            continue
        for path in sorted(folder.rglob("*.sv")):
            # Bound checkers and generated constant tables are not mutated
            if re.search(r"(checker|_sva|_bind)", path.name):
                continue
            if "generated" in "".join(path.read_text().splitlines()[:10]).lower():
                continue
            relative = path.relative_to(root).as_posix()
            if any(re.search(pattern, relative) for pattern in excluded):
                continue
            for number, text in source_lines(path):
                code = text.split("//", 1)[0].rstrip()
                if not any(apply(code) for _, apply in OPERATORS):
                    continue
                site = f"{relative}:{number}"
                (control if CONTROL.search(code) else other).append(site)
    return control, other


# =============================================================================
# Repeatable draw
# =============================================================================


def random_source(path, seed, size=1 << 20):
    blocks = []
    for counter in range(size // 32):
        blocks.append(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    path.write_bytes(b"".join(blocks))


def shuf_draw(sites, count, source, scratch):
    if count == 0:
        return []
    listing = scratch / "sites.txt"
    listing.write_text("".join(site + "\n" for site in sites))
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
        check=True,
        capture_output=True,
        text=True,
    )
    return result.stdout.split()


def pick_fault(seed, site, code):
    applicable = [(name, apply) for name, apply in OPERATORS if apply(code)]
    digest = hashlib.sha256(f"{seed}:{site}".encode()).digest()
    name, apply = applicable[int.from_bytes(digest[:4], "big") % len(applicable)]
    return name, apply(code)


# =============================================================================
# Table
# =============================================================================


def read_table(path):
    rows = []
    if path.exists():
        lines = path.read_text().splitlines()
        for line in lines[1:]:
            if line.strip():
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(path, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("w") as table:
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(row.get(column, "") for column in COLUMNS) + "\n")


def next_id(rows, prefix):
    numbers = [int(row["id"][1:]) for row in rows if row["id"].startswith(prefix)]
    return max(numbers, default=0) + 1


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants into the mutant table.")
    parser.add_argument("--root", default=".", help="repository to draw from")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30, help="even number of new rows")
    parser.add_argument("--seed", default=DEFAULT_SEED)
    parser.add_argument("--scratch", default="build/mutants", help="folder for the draw's own files")
    parser.add_argument("--add", action="store_true", help="add rows to an existing table")
    parser.add_argument(
        "--fill",
        type=int,
        help="add rows until the table holds this many, with control rows as near half of all as the draw allows",
    )
    parser.add_argument(
        "--exclude",
        action="append",
        default=[],
        metavar="REGEX",
        help="leave out files whose path matches, decided before the draw",
    )
    parser.add_argument(
        "--unit",
        action="append",
        choices=UNITS,
        metavar="UNIT",
        help="draw only from these unit folders (default: every unit)",
    )
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    table = root / args.table
    scratch = root / args.scratch
    scratch.mkdir(parents=True, exist_ok=True)

    # An existing table only grows
    rows = read_table(table)
    if rows and not args.add:
        sys.exit(f"draw_mutants: {args.table} exists, and later draws only add rows (use --add)")

    # New rows of each kind
    if args.fill is not None:
        missing = args.fill - len(rows)
        if missing <= 0:
            sys.exit(f"draw_mutants: {args.table} already holds {len(rows)} rows")
        control_rows = sum(row["id"].startswith("C") for row in rows)
        wanted = {"C": min(missing, max(0, args.fill // 2 - control_rows))}
        wanted["O"] = missing - wanted["C"]
    else:
        if args.count % 2:
            sys.exit("draw_mutants: the count must be even, half of it in control logic")
        wanted = {"C": args.count // 2, "O": args.count // 2}

    # Sites already in the table are not drawn again
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    control, other = candidates(root, args.exclude, args.unit or UNITS)
    control = [site for site in control if site not in taken]
    other = [site for site in other if site not in taken]
    if len(control) < wanted["C"] or len(other) < wanted["O"]:
        sys.exit(
            f"draw_mutants: {len(control)} control and {len(other)} other sites,"
            f" {wanted['C']} and {wanted['O']} needed"
        )

    # The table's length keeps a later draw apart from the first
    source = scratch / "random-source.bin"
    random_source(source, f"{args.seed}:{len(rows)}")

    for prefix, sites in (("C", control), ("O", other)):
        number = next_id(rows, prefix)
        for site in shuf_draw(sites, wanted[prefix], source, scratch):
            file_name, line = site.rsplit(":", 1)
            text = (root / file_name).read_text().splitlines()[int(line) - 1].strip()
            code, marker, comment = text.partition("//")
            _, new = pick_fault(args.seed, site, code.rstrip())
            if marker:
                new = f"{new} {marker}{comment}"
            rows.append(
                {
                    "id": f"{prefix}{number:02d}",
                    "file": file_name,
                    "line": line,
                    "old": text,
                    "new": new,
                    "test": "",
                }
            )
            number += 1

    write_table(table, rows)
    print(f"draw_mutants: {len(rows)} rows in {args.table}")


if __name__ == "__main__":
    main()
