#!/usr/bin/env python3
"""Carry the line numbers of table.tsv across committed RTL edits.

    dv/mutants/follow.py [BASE] [--write]

Each row's line in the table of BASE (by default the last commit that changed table.tsv) is
followed to HEAD with git blame --reverse, whitespace ignored. A row whose line was edited or
removed after BASE is listed with the commit that changed it and must be followed by hand."""
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = "dv/mutants/table.tsv"


def git(*args):
    return subprocess.run(["git", *args], cwd=ROOT, capture_output=True, text=True,
                          check=True).stdout


def rows_of(text):
    return {fields[0]: fields for fields in (line.split("\t") for line in text.splitlines())
            if len(fields) == 7 and re.match(r"m\d+$", fields[0])}


def main():
    arguments = [arg for arg in sys.argv[1:] if not arg.startswith("--")]
    base = git("rev-parse", arguments[0] if arguments else
               git("log", "-1", "--format=%H", "--", TABLE).strip()).strip()
    head = git("rev-parse", "HEAD").strip()
    then = rows_of(git("show", f"{base}:{TABLE}"))
    lines = (ROOT / TABLE).read_text().split("\n")
    by_hand = moved = 0
    for index, line in enumerate(lines):
        fields = line.split("\t")
        if len(fields) != 7 or fields[0] not in then:
            continue
        row_id, path, number = fields[0], then[fields[0]][1], then[fields[0]][2]
        old_file = git("show", f"{base}:{path}").split("\n")
        if old_file[int(number) - 1].strip() != then[row_id][4].strip():
            print(f"{row_id}: {path}:{number} does not read its old text at {base[:12]}")
            by_hand += 1
            continue
        if base == head:
            last, now = head, number
        else:
            blame = git("blame", "-w", "--porcelain", "--reverse", f"{base}..{head}", "-L",
                        f"{number},{number}", "--", path).split()
            last, now = blame[0], blame[1]
        if last != head:
            child = git("rev-list", "--ancestry-path", "--reverse", f"{last}..{head}").split()[0]
            print(f"{row_id}: {path}:{number} was edited or removed in {child[:12]}, "
                  "follow it by hand")
            by_hand += 1
            continue
        if fields[1] != path or fields[2] != now:
            print(f"{row_id}: {fields[1]}:{fields[2]} -> {path}:{now}")
            fields[1], fields[2] = path, now
            lines[index] = "\t".join(fields)
            moved += 1
    if "--write" in sys.argv and moved:
        (ROOT / TABLE).write_text("\n".join(lines))
    print(f"{moved} rows moved{' and written' if '--write' in sys.argv and moved else ''}, "
          f"{by_hand} to follow by hand, from {base[:12]}")
    return 1 if by_hand else 0


if __name__ == "__main__":
    sys.exit(main())
