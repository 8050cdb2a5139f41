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
    }
if top not in modules:
    fail(f"no module {top} in the statistics")


def total(name):
    module = modules[name]
    cells, macros, area = module["cells"], module["macros"], module["area"]
    for count, sub in module["subs"]:
        sub_cells, sub_macros, sub_area = total(sub.lstrip("\\"))
        cells += int(count) * sub_cells
        macros += int(count) * sub_macros
        area += int(count) * sub_area
    return cells, macros, area


# Instances of the top module, from the netlist
instances = {}
text = read(netlist)
start = re.search(rf"^module \\?{re.escape(top)}\s*\(", text, re.M)
if not start:
    fail(f"no module {top} in {netlist}")
body = text[start.end():text.index("\nendmodule", start.end())]
for module, instance in re.findall(r"^\s+\\?(\S+)\s+\\?(\S+)\s+\(", body, re.M):
    if module in modules:
        instances[instance] = module

# Worst slack per instance
slack = {}
for line in read(out / "slack.rpt").splitlines():
    fields = line.split()
    if len(fields) < 2:
        fail(f"unparsed line in slack.rpt: {line}")
    value = float(fields[1]) if fields[1] != "unconstrained" else None
    slack[fields[0].replace("\\", "")] = "-" if value is None else f"{value:.0f}"
if "design" not in slack:
    fail("no design slack in slack.rpt")

mine = modules[top]
print(f"{'unit':<38} {'module':<22} {'cells':>9} {'macros':>6} {'area um2':>10} {'slack ps':>8}")
rows = [(i, m.split("$")[0], *total(m)) for i, m in sorted(instances.items())]
rows.append(("top", "(glue and ports)", mine["cells"], mine["macros"], mine["area"]))
rows.append(("design", top, *total(top)))
for instance, module, cells, macros, area in rows:
    print(f"{instance:<38} {module:<22} {cells:>9} {macros:>6} {area:>10.0f} "
          f"{slack.get(instance, '-'):>8}")

# Worst paths
checks = json.loads(read(out / "paths.json")).get("checks")
if not checks:
    fail("no paths in paths.json")
print("\nworst paths (slack ps, logic levels, start, end)")
for check in checks:
    points = check["source_path"]
    names = []
    for point in points:
        name = point.get("instance", "")
        if name and name not in names:
            names.append(name)
    levels = max(len(names) - 2, 0)
    slack_ps = float(check["slack"]) * 1e12
    print(f"{slack_ps:8.0f} {levels:3d}  {check['startpoint']}  ->  {check['endpoint']}")

# Run time and peak memory
for part in parts:
    for step in ("1_1_yosys_canonicalize", "1_2_yosys"):
        usage = re.search(r"Elapsed time: (\S+)\[h:\]min:sec.*Peak memory: (\d+)KB",
                          read(work / "logs/asap7" / part / f"base/{step}.log"))
        if not usage:
            fail(f"no run time in the {step} log of {part}")
        print(f"{part} {step}: {usage.group(1)} wall, {int(usage.group(2)) / 1e6:.1f} GB peak")
usage = read(out / "sta.time")
wall = re.search(r"Elapsed \(wall clock\) time.*: (\S+)", usage)
peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", usage)
if not wall or not peak:
    fail("unparsed sta.time")
print(f"sta: {wall.group(1)} wall, {int(peak.group(1)) / 1e6:.1f} GB peak")
