#!/usr/bin/env python3
"""Apply one mutant row to a copy of the tree: replace the drawn line, checking its old text.

The recorded line number is only a hint, because edits above the line move it. The line taken is
the one that reads the old text (whitespace aside) nearest to the hint. The row fails, and is not
skipped, when no line reads the old text or when two such lines are equally near."""
import sys


def locate(lines, hint, old):
    matches = [number for number, text in enumerate(lines, 1) if text.strip() == old]
    if not matches:
        return None, "no line reads"
    distances = sorted((abs(number - hint), number) for number in matches)
    if len(distances) > 1 and distances[0][0] == distances[1][0]:
        return None, f"lines {distances[0][1]} and {distances[1][1]} are equally near and read"
    return distances[0][1], None


def main():
    path, hint, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3].strip(), sys.argv[4].strip()
    lines = open(path).read().split("\n")
    line, problem = locate(lines, hint, old)
    if line is None:
        sys.exit(f"{path}: {problem}: {old}")
    if new == old:
        sys.exit(f"{path}:{line}: the new text is the old text")
    current = lines[line - 1]
    lines[line - 1] = current[:len(current) - len(current.lstrip())] + new
    open(path, "w").write("\n".join(lines))
    moved = f", moved {line - hint:+d} from {hint}" if line != hint else ""
    print(f"{path}:{line}{moved}")


if __name__ == "__main__":
    main()
