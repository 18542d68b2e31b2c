#!/usr/bin/env python3
"""Apply one mutant row to a copy of the RTL."""

import sys
from pathlib import Path

APPLIED = 0
GONE = 2


def locate(lines, line, old):
    """Return the line number that holds the old text, or a reason why there is none."""
    if 1 <= line <= len(lines) and old in lines[line - 1]:
        return line, None

    # Fall back to the one line in the file that still holds the text
    found = [number for number, text in enumerate(lines, start=1) if old in text]
    count = sum(text.count(old) for text in lines)
    if count == 1:
        return found[0], None
    if count == 0:
        return None, "old text occurs nowhere in the file"
    return None, f"old text occurs {count} times in the file (lines {', '.join(map(str, found))})"


def main():
    if len(sys.argv) != 5:
        print("usage: apply_mutant.py <file> <line> <old text> <new text>", file=sys.stderr)
        return 1
    path, line, old, new = Path(sys.argv[1]), int(sys.argv[2]), sys.argv[3], sys.argv[4]
    if not path.is_file():
        print(f"GONE {path}: file is missing")
        return GONE

    lines = path.read_text().splitlines(keepends=True)
    number, reason = locate(lines, line, old)
    if number is None:
        print(f"GONE {path}:{line}: {reason}")
        return GONE

    # Replace the text and check that the line really changed
    changed = lines[number - 1].replace(old, new, 1)
    if changed == lines[number - 1]:
        print(f"ERROR {path}:{number}: new text equals old text")
        return 1
    lines[number - 1] = changed
    path.write_text("".join(lines))
    moved = "" if number == line else f" (recorded at line {line})"
    print(f"applied {path}:{number}{moved}: {new.strip()}")
    return APPLIED


if __name__ == "__main__":
    sys.exit(main())
