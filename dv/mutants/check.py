#!/usr/bin/env python3
"""Check that every row of table.tsv stands on its line in today's RTL, without building anything."""
import re
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
from apply import locate  # noqa: E402
from rows import listed, read_table  # noqa: E402

# A row drawn twice is kept and declared in the table by a comment of this form
DUPLICATE = re.compile(r"^# (m\d+) duplicates (m\d+)\b")


def main():
    table = HERE / "table.tsv"
    rows = read_table(table)
    problems = []
    by_id = {}
    for row in rows:
        if row["id"] in by_id:
            problems.append(f"{row['id']}: the id is used twice")
        by_id[row["id"]] = row

    duplicates = {}
    for line in table.read_text().splitlines():
        match = DUPLICATE.match(line)
        if match:
            duplicates[match.group(1)] = match.group(2)

    # Each row on its line
    places = {}
    for row in rows:
        path = ROOT / row["file"]
        if not path.is_file():
            problems.append(f"{row['id']}: no file {row['file']}")
            continue
        if not row["line"].isdigit():
            problems.append(f"{row['id']}: the line is not a number: {row['line']}")
            continue
        old, new = row["old"].strip(), row["new"].strip()
        number, problem = locate(path.read_text().split("\n"), int(row["line"]), old)
        if number is None:
            problems.append(f"{row['id']}: {row['file']}: {problem}: {old}")
        if new == old:
            problems.append(f"{row['id']}: the new text is the old text")
        if not (ROOT / "dv" / "/".join(row["test"].split("/")[:2]) / "runs").is_file():
            problems.append(f"{row['id']}: no testbench folder for {row['test']}")
        places.setdefault((row["file"], row["line"]), []).append(row["id"])

    # Two rows on one line only where the table declares the second a duplicate of the first
    for (file, line), ids in places.items():
        for later in ids[1:]:
            if duplicates.get(later) not in ids:
                problems.append(f"{later}: on {file}:{line} with {', '.join(ids[:1])}, "
                                "and not declared a duplicate")
    for later, earlier in duplicates.items():
        first, second = by_id.get(earlier), by_id.get(later)
        if first is None or second is None:
            problems.append(f"{later} duplicates {earlier}: no such row")
        elif [first[key].strip() for key in ("file", "line", "old", "new")] != \
                [second[key].strip() for key in ("file", "line", "old", "new")]:
            problems.append(f"{later} is declared a duplicate of {earlier}, but its fault differs")

    # The lists name rows of the table
    for name in ("equivalent", "waived", "survivors"):
        for row_id in listed(HERE / name):
            if row_id not in by_id:
                problems.append(f"dv/mutants/{name}: {row_id} is not in the table")

    for problem in problems:
        print(f"mutant table: {problem}")
    print(f"mutant table: {len(problems)} problems in {len(rows)} rows" if problems
          else f"mutant table: all {len(rows)} rows stand on their lines")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
