#!/usr/bin/env python3
"""Draw the mutant table once: lines picked with shuf, faults from a fixed operator list.

Rows are only ever added. Once new RTL is committed (a new unit or new lines in an old one),
the rows for it are drawn with

    dv/mutants/draw.py --add 10

which draws from the lines added since the last draw and appends the rows with the next ids.
The last draw is the commit in the table's last "# drawn on" line, or the commit that created
the table. A new row names only its testbench folder, so every run of the folder is tried until
one kills it.

    dv/mutants/draw.py --add --quota

draws, file by file over rtl/ and rtl/lib/, the rows that a file lacks for one row per 80 lines
and at least two, half of them on control lines where the file has them.

    dv/mutants/draw.py --add --lines rtl/tak_fit_slot.v:200-210 [--lines ...]

draws one row from each given range of lines, for features that the other draws missed.

    dv/mutants/draw.py --add --since 3b4816b --files rtl/tak_csr_selftest.v:8 rtl/tak_rw.v:2

draws the given number of rows in each named file from its lines added since that commit, for a
feature whose edits are the only ones to draw on. The rows are appended under one mark.
"""
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(Path(__file__).resolve().parent))
TABLE = ROOT / "dv/mutants/table.tsv"
UNITS = ["tak_ingress", "tak_ssmap", "tak_hitbuf", "tak_bank", "tak_penc", "tak_rw",
         "tak_comb", "tak_fit", "tak_dedup", "tak_mon", "tak_csr", "tak_load"]
CONTROL_WORDS = re.compile(r"valid|ready|state|busy|release|kind|last|flush|credit|count|ptr|"
                           r"kill|free|pend|first|full|empty|idle|stall|done")

# Units tested inside another unit's testbench. A library file goes to a unit that instantiates
# it (the macro models only where the wrapper picks that macro). No build instantiates
# tak_ram_1p_model, since every single-port RAM is above the wrapper's flop limit.
TESTS = {"tak_csr_selftest": "unit/tak_csr_selftest", "tak_csr": "top/tak_top", "tak_load": "top/tak_top", "tak_penc": "unit/tak_bank",
         "tak_hitbuf": "unit/tak_comb", "tak_fifo": "unit/tak_comb",
         "tak_ram_1r1w_model": "unit/tak_fit", "tak_ram_1r1w": "unit/tak_comb",
         "tak_ram_1p_model": "top/tak_top", "tak_macro_model": "unit/tak_comb", "tak_ram_1p": "unit/tak_rw",
         "fakeram7_2048x39": "unit/tak_rw", "fakeram_256x64": "unit/tak_spy",
         "fakeregfile_128x64": "unit/tak_ssmap", "fakeregfile_32x46": "unit/tak_dedup"}

# Fixed operator list, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r">=", ">"), (r"<=(?=\s*[^=]*;)", None), (r"(?<![<>])<(?![=<])", "<="), (r"(?<![<>=])>(?![=>])", ">="),
    (r"\+ 1'b1", "- 1'b1"), (r"- 1'b1", "+ 1'b1"), (r"1'b1", "1'b0"), (r"1'b0", "1'b1"),
    (r" \+ ", " - "), (r" - ", " + "), (r" & ", " | "), (r" \| ", " & "), (r" \^ ", " & "),
    (r"if \(!", "if ("), (r"if \((?!!)", "if (!"),
]


def rtl_files():
    return sorted((ROOT / "rtl").glob("*.v")) + sorted((ROOT / "rtl/lib").glob("*.v"))


def mutable(text):
    code = text.split("//")[0]
    return bool(code.strip()) and not re.match(
        r"\s*(input|output|parameter|localparam|`|module|endmodule|wire \[[^=]*;|reg )", code)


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
    # A loop's step is left alone, because a wrong step hangs the build or the simulation
    # rather than failing a check
    reach = code.rfind(";") if re.match(r"\s*for\s*\(", code) else len(code)
    for pattern, replacement in OPERATORS:
        if replacement is None:
            continue
        match = re.search(pattern, code[:reach])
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
    stem = Path(path).stem
    if stem in TESTS:
        return TESTS[stem]
    unit = "_".join(stem.split("_")[:2])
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
    taken = taken_lines()
    candidates = [location for location in candidate_lines(added) if location not in taken]
    rows = pick(shuffled(candidates), (count + 1) // 2, count)[:count]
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


def append_rows(rows, mark):
    text = TABLE.read_text()
    ids = [int(fields[0][1:]) for fields in (line.split("\t") for line in text.splitlines())
           if re.match(r"m\d+$", fields[0])]
    first = max(ids) + 1
    with TABLE.open("a") as out:
        out.write(f"# drawn on {git('rev-parse', 'HEAD').strip()}: {mark}\n")
        for index, (path, number, old, new, kind) in enumerate(rows, first):
            out.write(f"m{index:02d}\t{path}\t{number}\t{kind}\t{old}\t{new}\t{test_for(path)}\n")
    print(f"added m{first:02d} to m{first + len(rows) - 1:02d}")


def rows_per_file():
    have = {}
    for line in TABLE.read_text().splitlines():
        fields = line.split("\t")
        if re.match(r"m\d+$", fields[0]) and len(fields) == 7:
            have[fields[1]] = have.get(fields[1], 0) + 1
    return have


def taken_lines():
    """Lines that a row already mutates. A row that no longer reads its old text at its line
    stops the draw, because the line it stands on is then unknown and could be drawn again."""
    from apply import locate
    taken = set()
    for line in TABLE.read_text().splitlines():
        fields = line.split("\t")
        if re.match(r"m\d+$", fields[0]) and len(fields) == 7:
            text = (ROOT / fields[1]).read_text().split("\n")
            number, problem = locate(text, int(fields[2]), fields[4].strip())
            if number is None:
                sys.exit(f"{fields[0]}: {fields[1]}: {problem}; set its line before drawing")
            taken.add(f"{fields[1]}:{number}")
    return taken


def add_quota():
    have = rows_per_file()
    taken = taken_lines()
    rows = []
    short = []
    for path in rtl_files():
        name = str(path.relative_to(ROOT))
        text = path.read_text().splitlines()
        need = max(2, -(-len(text) // 80)) - have.get(name, 0)
        if need <= 0:
            continue
        candidates = [f"{name}:{number}" for number, line in enumerate(text, 1)
                      if mutable(line) and f"{name}:{number}" not in taken]
        drawn = pick(shuffled(candidates), (need + 1) // 2, need)[:need]
        if len(drawn) < need:
            short.append(f"{name} has only {len(drawn)} lines that take an operator")
        rows += drawn
    if not rows:
        sys.exit("every file has its rows")
    mark = "rows that each file lacked for one per 80 lines and two per file"
    append_rows(rows, "; ".join([mark] + short))


def add_ranges(ranges):
    rows = []
    taken = taken_lines()
    for entry in ranges:
        name, _, span = entry.rpartition(":")
        first, _, last = span.partition("-")
        text = (ROOT / name).read_text().splitlines()
        candidates = [f"{name}:{number}" for number in range(int(first), int(last or first) + 1)
                      if number <= len(text) and mutable(text[number - 1])
                      and f"{name}:{number}" not in taken]
        drawn = pick(shuffled(candidates), 1, 1)[:1]
        if not drawn:
            sys.exit(f"{entry}: no line takes an operator")
        rows += drawn
    append_rows(rows, "targeted draw, one row from each range " + " ".join(ranges))


def add_files(since, specs):
    added = added_lines(since)
    taken = taken_lines()
    rows = []
    for spec in specs:
        name, _, count = spec.rpartition(":")
        text = (ROOT / name).read_text().splitlines()
        candidates = [f"{name}:{number}" for number in sorted(added.get(name, ()))
                      if number <= len(text) and mutable(text[number - 1])
                      and f"{name}:{number}" not in taken]
        need = int(count)
        drawn = pick(shuffled(candidates), (need + 1) // 2, need)[:need]
        if len(drawn) < need:
            sys.exit(f"{name}: only {len(drawn)} lines added since {since} take an operator")
        rows += drawn
    append_rows(rows, f"lines added since {git('rev-parse', since).strip()[:12]}, "
                      + ", ".join(f"{count} rows in {name}" for name, _, count
                                  in (spec.rpartition(":") for spec in specs)))


def main():
    if "--add" in sys.argv and "--files" in sys.argv:
        if git("status", "--porcelain", "--", "rtl").strip():
            sys.exit("rtl/ has uncommitted changes; commit them first")
        since = sys.argv[sys.argv.index("--since") + 1]
        start = sys.argv.index("--files") + 1
        specs = [arg for arg in sys.argv[start:] if not arg.startswith("--")]
        add_files(since, specs)
        return
    if "--add" in sys.argv and "--quota" in sys.argv:
        if git("status", "--porcelain", "--", "rtl").strip():
            sys.exit("rtl/ has uncommitted changes; commit them first")
        add_quota()
        return
    if "--add" in sys.argv and "--lines" in sys.argv:
        if git("status", "--porcelain", "--", "rtl").strip():
            sys.exit("rtl/ has uncommitted changes; commit them first")
        add_ranges([sys.argv[i + 1] for i, arg in enumerate(sys.argv) if arg == "--lines"])
        return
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
