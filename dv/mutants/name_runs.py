#!/usr/bin/env python3
"""Write the run that killed each row into the test field of table.tsv.

    dv/mutants/name_runs.py BUILD_DIR/mutants/killers.tsv

Only rows whose test names just a folder are changed, to the folder's run that killed them in the
mutant run that wrote killers.tsv, so CI then builds that row for this one run."""
import re
import sys
from pathlib import Path

TABLE = Path(__file__).resolve().parent / "table.tsv"


def main():
    killers = {}
    for line in Path(sys.argv[1]).read_text().splitlines():
        row_id, test = line.split("\t")
        killers[row_id] = test
    lines = TABLE.read_text().split("\n")
    named = 0
    for index, line in enumerate(lines):
        fields = line.split("\t")
        if len(fields) != 7 or not re.match(r"m\d+$", fields[0]) or fields[0] not in killers:
            continue
        if fields[6].count("/") != 1:
            continue
        if not killers[fields[0]].startswith(fields[6] + "/"):
            sys.exit(f"{fields[0]}: killed by {killers[fields[0]]}, outside {fields[6]}")
        fields[6] = killers[fields[0]]
        lines[index] = "\t".join(fields)
        named += 1
    TABLE.write_text("\n".join(lines))
    print(f"named the killing run of {named} rows")


if __name__ == "__main__":
    main()
