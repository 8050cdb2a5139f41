#!/usr/bin/env python3
"""Draw the mutant table once: lines picked with shuf, faults from a fixed operator list.

Rows are only ever added. Once new RTL is committed (a new unit or new lines in an old one),
the rows for it are drawn with

    dv/mutants/draw.py --add 10

which draws from the lines added since the last draw and appends the rows with the next ids.
The last draw is the commit in the table's last "# drawn on" line, or the commit that created
the table. A new row names only its testbench folder, so every run of the folder is tried until
one kills it.
"""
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


def candidate_lines(added=None):
    lines = []
    for path in sorted((ROOT / "rtl").glob("tak_*.v")):
        name = str(path.relative_to(ROOT))
        if added is None:
            if next((u for u in UNITS if path.name.startswith(u)), None) is None:
                continue
        elif path.name == "tak_top.v" or name not in added:
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if added is not None and number not in added[name]:
                continue
            code = text.split("//")[0]
            if code.strip() and not re.match(r"\s*(input|output|parameter|localparam|`|module|endmodule|wire \[[^=]*;|reg )", code):
                lines.append(f"{name}:{number}")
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


def shuffled(candidates):
    # shuf reads its randomness from a fixed byte stream, so the draw repeats
    rng = random.Random(20261220)
    with tempfile.NamedTemporaryFile() as source:
        source.write(bytes(rng.getrandbits(8) for _ in range(1 << 16)))
        source.flush()
        return subprocess.run(["shuf", f"--random-source={source.name}"],
                              input="\n".join(candidates) + "\n",
                              capture_output=True, text=True, check=True).stdout.split()


def pick(order, per_class, total):
    picked = {"control": [], "other": []}
    spare = []
    for location in order:
        path, number = location.rsplit(":", 1)
        text = (ROOT / path).read_text().splitlines()[int(number) - 1]
        kind = "control" if CONTROL_WORDS.search(text.split("//")[0]) else "other"
        new = mutate(text)
        if new is None:
            continue
        row = (path, number, text.strip(), new.strip(), kind)
        if len(picked[kind]) < per_class:
            picked[kind].append(row)
        else:
            spare.append(row)
        if all(len(rows) == per_class for rows in picked.values()):
            break
    rows = picked["control"] + picked["other"]
    # A class that runs short is made up from the other
    return rows + spare[:max(0, total - len(rows))]


def test_for(path):
    unit = "_".join(Path(path).stem.split("_")[:2])
    if unit in TESTS:
        return TESTS[unit]
    if (ROOT / "dv/unit" / unit / "runs").exists():
        return f"unit/{unit}"
    return "top/tak_top"


def git(*args):
    return subprocess.run(["git", *args], cwd=ROOT, capture_output=True, text=True,
                          check=True).stdout


def added_lines(base):
    added = {}
    path = None
    for line in git("diff", "--unified=0", "--no-color", base, "HEAD", "--", "rtl").splitlines():
        if line.startswith("+++ "):
            path = None if line == "+++ /dev/null" else line[6:]
        elif line.startswith("@@") and path is not None:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            start, count = int(match.group(1)), int(match.group(2) or 1)
            added.setdefault(path, set()).update(range(start, start + count))
    return added


def add_rows(count):
    if git("status", "--porcelain", "--", "rtl").strip():
        sys.exit("rtl/ has uncommitted changes; the draw is taken from HEAD, so commit them first")
    text = TABLE.read_text()
    marks = re.findall(r"^# drawn on ([0-9a-f]{40})", text, flags=re.M)
    base = marks[-1] if marks else git("log", "--diff-filter=A", "--format=%H", "--",
                                       str(TABLE.relative_to(ROOT))).split()[-1]
    head = git("rev-parse", "HEAD").strip()
    added = added_lines(base)
    rows = pick(shuffled(candidate_lines(added)), (count + 1) // 2, count)[:count]
    if not rows:
        sys.exit(f"no line added since {base[:12]} takes an operator")
    ids = [int(fields[0][1:]) for fields in (line.split("\t") for line in text.splitlines())
           if re.match(r"m\d+$", fields[0])]
    first = max(ids) + 1
    with TABLE.open("a") as out:
        out.write(f"# drawn on {head}: lines added since {base[:12]}\n")
        for index, (path, number, old, new, kind) in enumerate(rows, first):
            out.write(f"m{index:02d}\t{path}\t{number}\t{kind}\t{old}\t{new}\t{test_for(path)}\n")
    print(f"added m{first:02d} to m{first + len(rows) - 1:02d} from {len(added)} changed files")


def main():
    if "--add" in sys.argv:
        position = sys.argv.index("--add")
        count = int(sys.argv[position + 1]) if len(sys.argv) > position + 1 else 10
        add_rows(count)
        return
    if TABLE.exists() and "--force" not in sys.argv:
        sys.exit(f"{TABLE} exists; rows are only added (--add), never redrawn")
    rows = pick(shuffled(candidate_lines()), 15, 30)
    with TABLE.open("w") as out:
        out.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product.\n")
        out.write("# class: control when the line names a handshake, state, count or flush signal, other otherwise\n")
        out.write("# id\tfile\tline\tclass\told\tnew\ttest\n")
        for index, (path, number, old, new, kind) in enumerate(rows):
            out.write(f"m{index:02d}\t{path}\t{number}\t{kind}\t{old}\t{new}\t{test_for(path)}\n")


if __name__ == "__main__":
    main()
