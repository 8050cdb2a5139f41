#!/usr/bin/env python3
"""Apply one mutant row to a copy of the tree: replace the drawn line, checking its old text.

The line number is where the line was drawn. When edits above it have moved it, the one line of
the file that still reads the old text is taken instead."""
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if line > len(lines) or lines[line - 1].strip() != old:
    matches = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
    if len(matches) != 1:
        sys.exit(f"{path}: no single line reads: {old}")
    line = matches[0]
current = lines[line - 1]
lines[line - 1] = current[:len(current) - len(current.lstrip())] + new
open(path, "w").write("\n".join(lines))
print(f"{path}:{line}")
