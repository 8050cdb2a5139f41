#!/usr/bin/env python3
"""Draw the mutant table once: lines picked with shuf, faults from a fixed operator list."""
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.tsv"
UNITS = ["tak_ingress", "tak_ssmap", "tak_hitbuf", "tak_bank", "tak_penc", "tak_rw",
         "tak_comb", "tak_fit", "tak_dedup", "tak_mon", "tak_csr", "tak_load"]
CONTROL_WORDS = re.compile(r"valid|ready|state|busy|release|kind|last|flush|credit|count|ptr|"
                           r"kill|free|pend|first|full|empty|idle|stall|done")

# Units tested inside another unit's testbench
TESTS = {"tak_csr": "top/tak_top", "tak_load": "top/tak_top", "tak_penc": "unit/tak_bank",
         "tak_hitbuf": "unit/tak_comb"}

# Fixed operator list, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r">=", ">"), (r"<=(?=\s*[^=]*;)", None), (r"<(?![=<])", "<="), (r">(?![=>])", ">="),
    (r"\+ 1'b1", "- 1'b1"), (r"- 1'b1", "+ 1'b1"), (r"1'b1", "1'b0"), (r"1'b0", "1'b1"),
    (r" \+ ", " - "), (r" - ", " + "), (r" & ", " | "), (r" \| ", " & "), (r" \^ ", " & "),
    (r"if \(!", "if ("), (r"if \((?!!)", "if (!"),
]


def candidate_lines():
    lines = []
    for path in sorted((ROOT / "rtl").glob("tak_*.v")):
        unit = next((u for u in UNITS if path.name.startswith(u)), None)
        if unit is None:
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            if code.strip() and not re.match(r"\s*(input|output|parameter|localparam|`|module|endmodule|wire \[[^=]*;|reg )", code):
                lines.append(f"{path.relative_to(ROOT)}:{number}")
    return lines


def mutate(text):
    code, _, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        if replacement is None:
            continue
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return new + ("//" + comment if comment else "")
    return None


def main():
    if TABLE.exists() and "--force" not in sys.argv:
        sys.exit(f"{TABLE} exists; rows are only added, never redrawn")
    # shuf reads its randomness from a fixed byte stream, so the draw repeats
    rng = random.Random(20261220)
    with tempfile.NamedTemporaryFile() as source:
        source.write(bytes(rng.getrandbits(8) for _ in range(1 << 16)))
        source.flush()
        order = subprocess.run(["shuf", f"--random-source={source.name}"],
                               input="\n".join(candidate_lines()) + "\n",
                               capture_output=True, text=True, check=True).stdout.split()
    picked = {"control": [], "other": []}
    for location in order:
        path, number = location.rsplit(":", 1)
        text = (ROOT / path).read_text().splitlines()[int(number) - 1]
        kind = "control" if CONTROL_WORDS.search(text.split("//")[0]) else "other"
        new = mutate(text)
        if new is None or len(picked[kind]) >= 15:
            continue
        picked[kind].append((path, number, text.strip(), new.strip(), kind))
        if all(len(rows) == 15 for rows in picked.values()):
            break
    with TABLE.open("w") as out:
        out.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product.\n")
        out.write("# class: control when the line names a handshake, state, count or flush signal, other otherwise\n")
        out.write("# id\tfile\tline\tclass\told\tnew\ttest\n")
        for index, (path, number, old, new, kind) in enumerate(picked["control"] + picked["other"]):
            unit = "_".join(Path(path).stem.split("_")[:2])
            test = TESTS.get(unit, f"unit/{unit}")
            out.write(f"m{index:02d}\t{path}\t{number}\t{kind}\t{old}\t{new}\t{test}\n")


if __name__ == "__main__":
    main()
