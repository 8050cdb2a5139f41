#!/usr/bin/env python3
"""Merge the coverage data of the test runs and check it against the targets and the waivers."""
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"
HEADER = "# SystemC::Coverage-3"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Verilator's line coverage gives a point to every statement block and to every arm of an if,
# case or conditional operator. A branch is one arm: "elsif" is the first arm of an if chain, an
# if without an else gets an else point of its own, and cond_then and cond_else are the arms of ?:.
# A point lists the source lines of its statements, except the arms of ?: and an absent else.
ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
ENTRY = re.compile(r"C '(.*)' (\d+)$")


def stop(failures):
    for failure in failures:
        print(f"FAIL {failure}")
    print("coverage failed")
    return 1


def parse_key(key):
    fields = {}
    for field in key.split("\x01"):
        if not field:
            continue
        name, mark, value = field.partition("\x02")
        if not mark:
            raise ValueError(f"field without a value: {field!r}")
        fields[name] = value
    return fields


def read_data(path):
    lines = path.read_text(errors="replace").splitlines()
    if not lines or lines[0] != HEADER:
        raise ValueError(f"{path}: no {HEADER} header")
    points = []
    for number, line in enumerate(lines[1:], 2):
        match = ENTRY.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line {line[:80]!r}")
        points.append((parse_key(match.group(1)), int(match.group(2))))
    return points


def source_name(name):
    path = Path(name)
    if path.is_absolute():
        try:
            path = path.resolve().relative_to(ROOT)
        except ValueError:
            return None
    return str(path) if path.parts and path.parts[0] == "rtl" else None


def expand(ranges):
    lines = set()
    for part in ranges.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


class Waiver:
    """A code waiver names a file, a line or range of lines and a point kind (* for any)."""

    def __init__(self, number, name, lines, kind, reason):
        self.number = number
        self.name = name
        low, _, high = lines.partition("-")
        self.low = int(low)
        self.high = int(high or low)
        self.kind = kind
        self.reason = reason
        self.matched = 0
        self.hit = []

    def covers(self, name, line, comment):
        return (name == self.name and self.low <= line <= self.high
                and self.kind in ("*", comment))


def read_waivers(path, failures):
    code = []
    bins = {}
    if not path.exists():
        return code, bins
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 3)
        if fields[0] == "bin" and len(fields) >= 3:
            bins[fields[1]] = (number, line.split(None, 2)[2])
        elif len(fields) == 4 and re.fullmatch(r"\d+(-\d+)?", fields[1]):
            code.append(Waiver(number, *fields))
        else:
            failures.append(f"{path.name}:{number}: unparsed waiver {line!r}")
    return code, bins


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path, help="folder for the merged data and report")
    parser.add_argument("--waivers", type=Path, default=WAIVERS)
    parser.add_argument("--annotate", action="store_true", help="also write annotated sources")
    parser.add_argument("data", nargs="+",
                        help="run=file, or known:run=file for a run listed in dv/known_failures")
    arguments = parser.parse_args()
    out = arguments.out
    out.mkdir(parents=True, exist_ok=True)
    failures = []

    # Data files of the runs
    present = []
    absent_known = []
    for entry in arguments.data:
        known = entry.startswith("known:")
        name, _, path = entry[6 if known else 0:].partition("=")
        path = Path(path)
        if path.is_file() and path.stat().st_size > 0:
            present.append(path)
        elif known:
            absent_known.append(name)
        else:
            failures.append(f"no coverage data from {name} ({path})")
    for path in present:
        try:
            read_data(path)
        except ValueError as error:
            failures.append(str(error))
    if not present:
        failures.append("no coverage data at all")
        return stop(failures)

    # Merge
    merged = out / "merged.dat"
    result = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, present)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        failures.append(f"verilator_coverage --write: rc {result.returncode}\n{result.stderr}")
        return stop(failures)
    if arguments.annotate:
        subprocess.run(["verilator_coverage", "--annotate", str(out / "annotate"),
                        "--annotate-min", "1", str(merged)], capture_output=True, text=True)
    try:
        points = read_data(merged)
    except ValueError as error:
        failures.append(str(error))
        return stop(failures)

    # Code points of the RTL, every instance of a point summed
    blocks = defaultdict(int)
    arms = defaultdict(int)
    bins = {}
    for fields, count in points:
        kind = fields.get("t")
        if kind == "covergroup":
            if "bin_type" not in fields:
                bins[fields["h"]] = bins.get(fields["h"], 0) + count
            continue
        # Cover directives of the bound checkers are not counted here
        if kind == "user":
            continue
        if kind not in ("line", "branch"):
            failures.append(f"coverage point of unknown type {kind!r} in {fields.get('f')}")
            continue
        name = source_name(fields["f"])
        if name is None:
            continue
        comment = fields.get("o", "")
        key = (name, int(fields["l"]), int(fields.get("n", 0)), comment)
        if comment in ARMS:
            arms[key] += count
        elif comment != "block":
            failures.append(f"coverage point of unknown kind {comment!r} at {name}:{fields['l']}")
            continue
        if "S" in fields and not comment.startswith("cond_"):
            blocks[(key, fields["S"])] += count

    code_waivers, bin_waivers = read_waivers(arguments.waivers, failures)

    waived_points = defaultdict(set)

    def waived(name, line, column, comment, count):
        for waiver in code_waivers:
            if waiver.covers(name, line, comment):
                waiver.matched += 1
                waived_points[name].add((line, column, comment))
                if count:
                    waiver.hit.append(f"{line}:{column} {comment}")
                return True
        return False

    # Source lines: a line is hit when every block or arm that holds it was entered
    line_state = defaultdict(lambda: True)
    for ((name, line, column, comment), ranges), count in blocks.items():
        if waived(name, line, column, comment, count):
            continue
        for number in expand(ranges):
            line_state[(name, number)] &= count > 0
    units = defaultdict(lambda: {"lines": 0, "lines_hit": 0, "arms": 0, "arms_hit": 0,
                                 "waived": 0})
    missed_lines = defaultdict(list)
    for (name, number), hit in sorted(line_state.items()):
        units[name]["lines"] += 1
        units[name]["lines_hit"] += hit
        if not hit:
            missed_lines[name].append(number)
    missed_arms = []
    for (name, line, column, comment), count in sorted(arms.items()):
        if waived(name, line, column, comment, count):
            continue
        units[name]["arms"] += 1
        units[name]["arms_hit"] += count > 0
        if count == 0:
            missed_arms.append(f"{name}:{line}:{column} {comment}")

    for name, keys in waived_points.items():
        units[name]["waived"] = len(keys)
    for waiver in code_waivers:
        where = f"waiver at line {waiver.number} ({waiver.name} {waiver.low}-{waiver.high} {waiver.kind})"
        if not waiver.matched:
            failures.append(f"{where} names no coverage point")
        for point in waiver.hit:
            failures.append(f"{where} covers {point}, which was hit")

    # Report
    report = []
    report.append("Code coverage of the RTL from Verilator line coverage points, every instance "
                  "and every run merged.")
    report.append("line: source lines in statement blocks and arms, a line hit when every "
                  "point that holds it was entered")
    report.append("branch: arms of if, case and ?: (Verilator's if, elsif, else, case, "
                  "cond_then and cond_else points)")
    report.append(f"target {LINE_TARGET:.0f}% line and {BRANCH_TARGET:.0f}% branch per unit and "
                  "for the design, waived points left out")
    report.append("")
    report.append(f"{'unit':34} {'line':>16} {'branch':>16} {'waived':>7}")
    total = defaultdict(int)
    for name in sorted(units):
        unit = units[name]
        for field, value in unit.items():
            total[field] += value
        line = percent(unit["lines_hit"], unit["lines"])
        branch = percent(unit["arms_hit"], unit["arms"])
        report.append(f"{name:34} {unit['lines_hit']:5}/{unit['lines']:<5} {line:5.1f}% "
                      f"{unit['arms_hit']:5}/{unit['arms']:<5} {branch:5.1f}% {unit['waived']:7}")
        if line < LINE_TARGET or branch < BRANCH_TARGET:
            failures.append(f"{name}: {line:.1f}% line, {branch:.1f}% branch, under target")
    listed = [entry.strip() for entry in (ROOT / "rtl" / "tak_one.f").read_text().splitlines()]
    for name in sorted(entry for entry in listed if entry.endswith(".v") and entry not in units):
        text = (ROOT / name).read_text()
        reason = "not instantiated in the one-bank build" if "always" in text else "structural"
        report.append(f"{name:34} no coverage points, {reason}")
    line = percent(total["lines_hit"], total["lines"])
    branch = percent(total["arms_hit"], total["arms"])
    report.append(f"{'design':34} {total['lines_hit']:5}/{total['lines']:<5} {line:5.1f}% "
                  f"{total['arms_hit']:5}/{total['arms']:<5} {branch:5.1f}% {total['waived']:7}")
    if line < LINE_TARGET or branch < BRANCH_TARGET:
        failures.append(f"design: {line:.1f}% line, {branch:.1f}% branch, under target")

    # Functional coverage
    report.append("")
    groups = defaultdict(lambda: [0, 0])
    unhit_bins = []
    waived_bins = set()
    for name, count in sorted(bins.items()):
        group = name.rsplit(".", 2)[0]
        groups[group][1] += 1
        if count:
            groups[group][0] += 1
        elif name in bin_waivers:
            waived_bins.add(name)
        else:
            unhit_bins.append(name)
    for name, waiver in bin_waivers.items():
        if name not in waived_bins:
            failures.append(f"waiver at line {waiver[0]} names bin {name}, which "
                         f"{'was hit' if name in bins else 'does not exist'}")
    report.append(f"functional coverage: {sum(hit for hit, _ in groups.values())} of "
                  f"{len(bins)} bins hit")
    for group, (hit, count) in sorted(groups.items()):
        report.append(f"  {group:50} {hit:4}/{count:<4}")
    if not bins:
        failures.append("no covergroup bins in the data")

    report.append("")
    for waiver in code_waivers:
        report.append(f"waived {waiver.name} {waiver.low}-{waiver.high} {waiver.kind}: {waiver.reason}")
    for name in sorted(waived_bins):
        report.append(f"waived bin {name}: {bin_waivers[name][1]}")
    for name in absent_known:
        report.append(f"not counted: {name} failed without writing data (listed in dv/known_failures)")
    for name in sorted(missed_lines):
        report.append(f"unhit lines {name}: {compress(missed_lines[name])}")
    for point in missed_arms:
        report.append(f"unhit branch {point}")
    for name in unhit_bins:
        report.append(f"unhit bin {name}")
        failures.append(f"bin {name} never hit and not waived")

    text = "\n".join(report) + "\n"
    (out / "report.txt").write_text(text)
    print(text)
    for failure in failures:
        print(f"FAIL {failure}")
    print(f"coverage {'failed' if failures else 'passed'}: report in {out / 'report.txt'}")
    return 1 if failures else 0


def compress(numbers):
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(f"{low}" if low == high else f"{low}-{high}" for low, high in spans)


if __name__ == "__main__":
    sys.exit(main())
