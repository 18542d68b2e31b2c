#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

# Units, their RTL folders or files and the test that should catch a fault in them
UNITS = {
    "lz_match": ("rtl/lz_match", "unit:lz_match"),
    "huff_tree": ("rtl/huff_tree", "unit:huff_tree"),
    "tok_buf": ("rtl/tok_buf", "top:sizes"),
    "enc": ("rtl/enc", "top:sizes"),
    "deflate": ("rtl/deflate", "top:smoke"),
    "inflate": ("rtl/inflate", "unit:inflate"),
    "cksum": ("rtl/cksum", "top:smoke"),
    "dma": ("rtl/dma", "top:sg"),
    "cmd": ("rtl/cmd", "top:queues"),
    "verify": ("rtl/top/abz_verify.sv", "top:verify_mix"),
    "integrity": ("rtl/integrity", "top:ecc"),
}

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("!", ""),
]

CONTROL = re.compile(r"\b(if|case|else)\b|valid|ready|state|_en\b|last|busy|full|empty|done|fire|err")
RESET_VALUE = re.compile(r"^\s*[\w.\[\]]+\s*<=\s*('0|'1|1'b[01]|\d+'[bdh]0+);")
CONDITIONAL = re.compile(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)")
ASSERTION = re.compile(r"^\s*(\w+\s*:\s*)?(assert|assume|cover|restrict)\b|\b(assert|assume|cover)\s+property\b")
SKIP = re.compile(r"^.*rst_ni.*$|^\s*(//|`|input|output|logic|localparam|parameter|typedef|import|module|end|assign\s+\w+\s*=\s*'0;)")


def simulation_only(stack):
    """Tell whether the open conditional branches leave SYNTHESIS undefined."""
    return any(fact == ("SYNTHESIS", False) for branch in stack for fact in branch["facts"])


def candidate_lines(folder):
    """Yield (path, number, text) of design lines that carry an operator."""
    paths = [Path(folder)] if folder.endswith(".sv") else sorted(Path(folder).glob("*.sv"))
    for path in paths:
        if path.name.endswith("_pkg.sv"):
            continue
        stack = []
        depth = 0
        until_semicolon = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0].rstrip()

            # Follow the conditional compilation as the macros each open branch defines or not
            directive = CONDITIONAL.match(code)
            if directive:
                word, name = directive.group(1), directive.group(2)
                if word in ("ifdef", "ifndef"):
                    condition = (name, word == "ifdef")
                    stack.append({"conditions": [condition], "facts": [condition]})
                elif stack and word in ("elsif", "else"):
                    branch = stack[-1]
                    failed = [(macro, not defined) for macro, defined in branch["conditions"]]
                    branch["facts"] = failed + ([(name, True)] if word == "elsif" else [])
                    if word == "elsif":
                        branch["conditions"].append((name, True))
                elif stack and word == "endif":
                    stack.pop()
                continue
            if simulation_only(stack):
                continue

            # Skip the rest of an assertion or cover statement
            if depth > 0 or until_semicolon:
                depth += code.count("(") - code.count(")")
                if until_semicolon and depth <= 0 and ";" in code:
                    until_semicolon = False
                    depth = 0
                continue
            if "`ABZ_" in code:
                depth = code.count("(") - code.count(")")
                continue
            if ASSERTION.search(code):
                depth = code.count("(") - code.count(")")
                until_semicolon = not (depth <= 0 and ";" in code)
                continue

            if SKIP.match(code) or RESET_VALUE.match(code):
                continue
            if mutate(code) is not None:
                yield str(path), number, code


def changed_lines(folder, since):
    """Return the (path, number) pairs that git shows as added or changed since a revision."""
    result = subprocess.run(["git", "diff", "-U0", since, "--", folder], capture_output=True,
                            text=True, check=True)
    lines, path = set(), None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and path:
            first, count = int(hunk.group(1)), int(hunk.group(2) or 1)
            lines.update((path, str(number)) for number in range(first, first + count))
    return lines


def mutate(code):
    """Apply the first operator that changes the line."""
    code = code.strip()
    for old, new in OPERATORS:
        if old == "<=" and re.search(r"^\s*[\w.\[\]]+\s*<=", code):
            continue
        if old in code:
            return old, new
    return None


def shuffled(items, seed):
    """Order items with shuf from a fixed random source."""
    if not items:
        return []
    source = Path("build/mutants/random_source")
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 100000).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def pick(pools, count, units, per_unit):
    """Take rows from the shuffled pools, half control, with at least per_unit rows per unit."""
    want = {"control": count // 2, "data": count - count // 2}
    taken = {"control": [], "data": []}
    per = {unit: 0 for unit in units}

    # Give every unit its share of each kind first
    for kind in ("control", "data"):
        share = per_unit // 2 if kind == "control" else per_unit - per_unit // 2
        for entry in pools[kind]:
            unit = entry.split("\t")[0]
            if sum(1 for e in taken[kind] if e.split("\t")[0] == unit) < share:
                taken[kind].append(entry)
                per[unit] += 1

    # Make up a unit short of one kind from the other kind
    for unit in units:
        for kind in ("data", "control"):
            for entry in pools[kind]:
                if per[unit] >= per_unit:
                    break
                if entry.split("\t")[0] == unit and entry not in taken[kind]:
                    taken[kind].append(entry)
                    per[unit] += 1

    # Fill each kind up to its half in shuffled order
    for kind in ("control", "data"):
        for entry in pools[kind]:
            if len(taken[kind]) >= want[kind]:
                break
            if entry not in taken[kind]:
                taken[kind].append(entry)
    return [(entry, kind) for kind in ("control", "data") for entry in taken[kind]]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", default=",".join(UNITS), help="comma-separated units to draw from")
    parser.add_argument("--per-unit", type=int, default=0, help="least number of rows in each unit")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--since", help="draw only from lines added or changed since this revision")
    parser.add_argument("--test", action="append", default=[],
                        help="unit=test, the catching test for this draw's rows of a unit")
    args = parser.parse_args()

    units = args.units.split(",")
    unknown = [unit for unit in units if unit not in UNITS]
    if unknown:
        sys.exit(f"draw: unknown units {', '.join(unknown)}")
    if args.per_unit * len(units) > args.count:
        sys.exit("draw: --per-unit times the number of units exceeds --count")

    table = Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    rows_before = [line.split("\t") for line in existing if line and not line.startswith("#")]
    drawn = {(row[2], row[3]) for row in rows_before}

    tests = dict(item.split("=", 1) for item in args.test)
    unknown = [unit for unit in tests if unit not in units]
    if unknown:
        sys.exit(f"draw: --test names units not drawn from: {', '.join(unknown)}")

    # Sort each candidate line not yet in the table into the control or the data pool
    control, data = [], []
    for unit in units:
        folder, test = UNITS[unit]
        test = tests.get(unit, test)
        changed = changed_lines(folder, args.since) if args.since else None
        for path, number, code in candidate_lines(folder):
            if (path, str(number)) in drawn:
                continue
            if changed is not None and (path, str(number)) not in changed:
                continue
            entry = f"{unit}\t{path}\t{number}\t{test}"
            (control if CONTROL.search(code) else data).append(entry)
    print(f"draw: {len(control)} control and {len(data)} data lines in {', '.join(units)}", file=sys.stderr)

    # Shuffle each pool once and take the rows
    pools = {"control": shuffled(control, args.seed), "data": shuffled(data, args.seed)}
    rows = []
    for entry, kind in pick(pools, args.count, units, args.per_unit):
        unit, path, number, test = entry.split("\t")
        code = Path(path).read_text().splitlines()[int(number) - 1].split("//")[0].rstrip()
        old, new = mutate(code)
        rows.append((unit, path, number, code.strip(), code.strip().replace(old, new, 1), test, kind))

    # Number new rows after the highest id, so that a removed row never gives its id away
    start = max((int(row[0][1:]) for row in rows_before), default=0)
    with table.open("a") as out:
        if not existing:
            out.write("# Deliberate test faults: each row is applied to a copy of the RTL, never to the\n")
            out.write("# design, and its test must fail. Columns: id, unit, file, line, class, old text,\n")
            out.write("# new text, test. Rows are only added; a row leaves only if it does not build or\n")
            out.write("# its line is gone.\n")
        for index, (unit, path, number, old, new, test, kind) in enumerate(rows, start=start + 1):
            out.write(f"M{index:02d}\t{unit}\t{path}\t{number}\t{kind}\t{old}\t{new}\t{test}\n")
    print(f"draw: {len(rows)} rows added to {table}", file=sys.stderr)


if __name__ == "__main__":
    main()
