#!/usr/bin/env python3
"""Apply one mutant row to a copy of the tree: replace the drawn line, checking its old text."""
import sys


# The row's line must read its old text (indentation aside). We never search for the text
# elsewhere, because the same text often stands on several lines of a file (resets, pushes) and
# the nearest one need not be the line the row was drawn on.
def locate(lines, number, old):
    if not 1 <= number <= len(lines):
        return None, f"line {number} is past the end of the file ({len(lines)} lines)"
    if lines[number - 1].strip() != old:
        others = [number for number, text in enumerate(lines, 1) if text.strip() == old]
        where = f"lines {', '.join(map(str, others))} read it" if others else "no line reads it"
        return None, f"line {number} does not read the old text ({where})"
    return number, None


def main():
    path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3].strip(), sys.argv[4].strip()
    lines = open(path).read().split("\n")
    line, problem = locate(lines, number, old)
    if line is None:
        sys.exit(f"{path}: {problem}: {old}")
    if new == old:
        sys.exit(f"{path}:{line}: the new text is the old text")
    current = lines[line - 1]
    lines[line - 1] = current[:len(current) - len(current.lstrip())] + new
    open(path, "w").write("\n".join(lines))
    print(f"{path}:{line}")


if __name__ == "__main__":
    main()
