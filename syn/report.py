#!/usr/bin/env python3
"""Cell count, area and worst setup slack per unit, and the worst paths, of one synthesis run."""
import json
import re
import sys
from pathlib import Path

work, top, parts = Path(sys.argv[1]), sys.argv[2], sys.argv[3:]
out = work / top
netlist = work / "results/asap7" / top / "base/1_2_yosys.v"


def fail(message):
    sys.exit(f"report: {message}")


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


# Local cells, area and submodules of every module, over the netlists that are linked
modules = {}
stats = "".join(read(work / "reports/asap7" / part / "base/synth_stat.txt") for part in parts)
for name, body in re.findall(r"^=== (\S+) ===\n(.*?)(?=^=== )", stats + "=== end ===", re.M | re.S):
    if name == "design hierarchy":
        continue
    local = body.split("Count including submodules")[0]
    cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", local, re.M)
    area = re.search(r"Chip area for module .*?: ([\d.]+)", local)
    subs = re.search(r"^\s+\d+\s+-\s+submodules\n((?:\s+\d+\s+-\s+\S+\n)*)", local, re.M)
    modules[name.lstrip("\\")] = {
        "cells": int(cells.group(1)) if cells else 0,
        "macros": sum(int(n) for n in re.findall(r"^\s+(\d+)\s+\S+\s+fake\S+$", local, re.M)),
        "area": float(area.group(1)) if area else 0.0,
        "subs": re.findall(r"(\d+)\s+-\s+(\S+)", subs.group(1)) if subs else [],
        "types": re.findall(r"^\s+(\d+)\s+\S+\s+(\S+)$",
                            re.split(r"^\s+\d+\s+-\s+submodules$", local, flags=re.M)[0], re.M),
    }
if top not in modules:
    fail(f"no module {top} in the statistics")

# A linked part is a black box cell where it is used. Count it as a submodule instead.
for module in modules.values():
    for count, kind in module["types"]:
        if kind.lstrip("\\") in modules:
            module["cells"] -= int(count)
            module["subs"].append((count, kind))


def total(name):
    module = modules[name]
    cells, macros, area = module["cells"], module["macros"], module["area"]
    inside = set()
    for count, sub in module["subs"]:
        sub = sub.lstrip("\\")
        sub_cells, sub_macros, sub_area, sub_inside = total(sub)
        cells += int(count) * sub_cells
        macros += int(count) * sub_macros
        area += int(count) * sub_area
        inside |= sub_inside | ({sub} & set(parts))
    return cells, macros, area, inside


# Instances of the top module, from the netlist
instances = {}
text = read(netlist)
start = re.search(rf"^module \\?{re.escape(top)}\s*\(", text, re.M)
if not start:
    fail(f"no module {top} in {netlist}")
body = text[start.end():text.index("\nendmodule", start.end())]
# A black box keeps its parameters, as in "tak_comb #(...) u_comb ("
for module, instance in re.findall(r"^\s+\\?(\S+)\s+(?:#\([^;]*?\)\s+)?\\?(\S+)\s+\(", body, re.M):
    if module in modules:
        instances[instance] = module

# Worst slack per instance, and of each linked part in its own run
def read_slack(part):
    values = {}
    for line in read(work / part / "slack.rpt").splitlines():
        fields = line.split()
        if len(fields) < 2:
            fail(f"unparsed line in the slack.rpt of {part}: {line}")
        value = None if fields[1] == "unconstrained" else float(fields[1])
        values[fields[0].replace("\\", "")] = None if value == float("inf") else value
    if "design" not in values:
        fail(f"no design slack in the slack.rpt of {part}")
    return values


def number(value):
    return "-" if value is None else f"{value:.0f}"


def worst(*values):
    values = [v for v in values if v is not None]
    return min(values) if values else None


slack = read_slack(top)
alone = {part: read_slack(part)["design"] for part in parts if part != top}

# Per unit: slack in the run of the top, worst slack inside the linked parts in their own runs
# (register to register), and the worse of the two
print(f"{'unit':<24} {'module':<20} {'cells':>9} {'macros':>6} {'area um2':>10} "
      f"{'top ps':>7} {'parts ps':>8} {'worst ps':>8}")
rows = []
for instance, module in sorted(instances.items()):
    cells, macros, area, inside = total(module)
    if module in parts:
        inside |= {module}
    rows.append((instance, module.split("$")[0], cells, macros, area, slack.get(instance),
                 worst(*(alone[part] for part in inside))))
mine = modules[top]
rows.append(("top", "(glue and ports)", mine["cells"], mine["macros"], mine["area"],
             slack.get("top"), None))
cells, macros, area, inside = total(top)
rows.append(("design", top, cells, macros, area, slack["design"],
             worst(*(alone[part] for part in inside))))
for part in parts:
    if part != top:
        cells, macros, area, _ = total(part)
        rows.append((f"{part} alone", part, cells, macros, area, None, alone[part]))
for instance, module, cells, macros, area, own, inner in rows:
    print(f"{instance:<24} {module:<20} {cells:>9} {macros:>6} {area:>10.0f} "
          f"{number(own):>7} {number(inner):>8} {number(worst(own, inner)):>8}")


def timing(part):
    """Worst slack per stage, generate indices folded, and the worst paths of one STA run."""
    where = work / part
    print(f"\n{part}: worst setup slack per stage (ps, endpoints)")
    stages = read(where / "stages.rpt").splitlines()
    if not stages:
        fail(f"no stages in the stages.rpt of {part}")
    for line in stages:
        fields = line.split()
        if len(fields) != 3:
            fail(f"unparsed line in the stages.rpt of {part}: {line}")
        value = None if fields[1] == "unconstrained" else float(fields[1])
        print(f"{number(None if value == float('inf') else value):>8} {fields[2]:>8}  {fields[0]}")

    checks = json.loads(read(where / "paths.json")).get("checks")
    if not checks:
        fail(f"no paths in the paths.json of {part}")
    print(f"\n{part}: worst paths (slack ps, logic levels, start, end)")
    for check in checks:
        names = []
        for point in check["source_path"]:
            name = point.get("instance", "")
            if name and name not in names:
                names.append(name)
        levels = max(len(names) - 2, 0)
        slack_ps = float(check["slack"]) * 1e12
        print(f"{slack_ps:8.0f} {levels:3d}  {check['startpoint']}  ->  {check['endpoint']}")


# The top with the linked parts as timing models, then each linked part alone
runs = [top] + [p for p in parts if p != top]
for part in runs:
    timing(part)


def listed(part):
    """Endpoints under the listing limit of one run, as (slack ps, start, end)."""
    text = read(work / part / "near.rpt")
    if "No paths found" in text:
        return []
    lines = [line for line in text.splitlines() if line.strip()]
    if not lines or not lines[0].startswith("Startpoint"):
        fail(f"no header in the near.rpt of {part}")
    paths = []
    for line in lines[2:]:
        row = re.match(r"^(\S+) \([^)]*\)\s+(\S+) \([^)]*\)\s+(-?[\d.]+)$", line)
        if not row:
            fail(f"unparsed line in the near.rpt of {part}: {line}")
        paths.append((float(row.group(3)), row.group(1), row.group(2)))
    return paths


# Worst path of the design over all runs
first = []
for part in runs:
    check = json.loads(read(work / part / "paths.json"))["checks"][0]
    first.append((float(check["slack"]) * 1e12, part, check["startpoint"], check["endpoint"]))
value, part, start, end = min(first)
print(f"\ndesign: worst path {value:.0f} ps in the run of {part}: {start} -> {end}")

# Every failing endpoint, then every path across the pattern array under 700 ps: paths in the
# runs of the bank slice and group, and paths of the top that start or end in the bank
array_parts = ("tak_bank_slice", "tak_bank_group")
failing, array = [], []
for part in runs:
    for value, start, end in listed(part):
        if value < 0:
            failing.append((value, part, start, end))
        crosses = part in array_parts or (part == top and "u_bank/" in start + " " + end)
        if crosses and value < 700:
            array.append((value, part, start, end))
for title, paths in (("failing endpoints", failing),
                     ("paths across the pattern array under 700 ps", array)):
    print(f"\n{title}: {len(paths)} (slack ps, run, start, end)")
    for value, part, start, end in sorted(paths):
        print(f"{value:8.0f}  {part}  {start}  ->  {end}")

# Run time and peak memory
for part in parts:
    for step in ("1_1_yosys_canonicalize", "1_2_yosys"):
        usage = re.search(r"Elapsed time: (\S+)\[h:\]min:sec.*Peak memory: (\d+)KB",
                          read(work / "logs/asap7" / part / f"base/{step}.log"))
        if not usage:
            fail(f"no run time in the {step} log of {part}")
        print(f"{part} {step}: {usage.group(1)} wall, {int(usage.group(2)) / 1e6:.1f} GB peak")
for part in parts:
    usage = read(work / part / "sta.time")
    wall = re.search(r"Elapsed \(wall clock\) time.*: (\S+)", usage)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", usage)
    if not wall or not peak:
        fail(f"unparsed sta.time of {part}")
    print(f"{part} sta: {wall.group(1)} wall, {int(peak.group(1)) / 1e6:.1f} GB peak")
