#!/usr/bin/env python3
"""Replace the old text of one line with the new text, in a copy of the tree."""

import sys
from pathlib import Path

path, line, old, new = Path(sys.argv[1]), int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = path.read_text().splitlines(keepends=True)
if line > len(lines) or old not in lines[line - 1]:
    sys.exit(1)
lines[line - 1] = lines[line - 1].replace(old, new, 1)
path.write_text("".join(lines))
print(f"applied to {path}:{line}: {new}")
