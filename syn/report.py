#!/usr/bin/env python3
"""Cell count, area and worst setup slack per unit, and the worst paths, of one synthesis run."""
import json
import re
import sys
from pathlib import Path

work, top = Path(sys.argv[1]), sys.argv[2]
out = work / top
stat_file = work / "reports/asap7" / top / "base/synth_stat.txt"
netlist = work / "results/asap7" / top / "base/1_2_yosys.v"


def fail(message):
    sys.exit(f"report: {message}")


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


# Local cells, area and submodules of every module
modules = {}
for name, body in re.findall(r"^=== (\S+) ===\n(.*?)(?=^=== )", read(stat_file) + "=== end ===",
                             re.M | re.S):
    if name == "design hierarchy":
        continue
    local = body.split("Count including submodules")[0]
    cells = re.search(r"^\s+(\d+)\s+([\d.]+)?\s*cells$", local, re.M)
    area = re.search(r"Chip area for module .*?: ([\d.]+)", local)
    subs = re.search(r"^\s+\d+\s+submodules\n((?:\s+\d+\s+\S+\n)*)", local, re.M)
    modules[name.lstrip("\\")] = {
        "cells": int(cells.group(1)) if cells else 0,
        "area": float(area.group(1)) if area else 0.0,
        "subs": re.findall(r"(\d+)\s+(\S+)", subs.group(1)) if subs else [],
    }
if top not in modules:
    fail(f"no module {top} in {stat_file}")


def total(name):
    module = modules[name]
    cells, area = module["cells"], module["area"]
    for count, sub in module["subs"]:
        sub_cells, sub_area = total(sub.lstrip("\\"))
        cells += int(count) * sub_cells
        area += int(count) * sub_area
    return cells, area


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
    slack[fields[0]] = fields[1]
if "design" not in slack:
    fail("no design slack in slack.rpt")

own_cells, own_area = modules[top]["cells"], modules[top]["area"]
print(f"{'unit':<28} {'module':<22} {'cells':>10} {'area um2':>12} {'slack ps':>9}")
for instance, module in sorted(instances.items()):
    cells, area = total(module)
    print(f"{instance:<28} {module.split('$')[0]:<22} {cells:>10} {area:>12.1f} "
          f"{slack.get(instance, '-'):>9}")
print(f"{'top':<28} {'(glue and ports)':<22} {own_cells:>10} {own_area:>12.1f} "
      f"{slack.get('top', '-'):>9}")
cells, area = total(top)
print(f"{'design':<28} {top:<22} {cells:>10} {area:>12.1f} {slack['design']:>9}")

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
for step in ("yosys", "sta"):
    usage = read(out / f"{step}.time")
    wall = re.search(r"Elapsed \(wall clock\) time.*: (\S+)", usage)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", usage)
    if not wall or not peak:
        fail(f"unparsed {step}.time")
    print(f"{step}: {wall.group(1)} wall, {int(peak.group(1)) / 1e6:.1f} GB peak")
