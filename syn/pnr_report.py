#!/usr/bin/env python3
"""Cells, area, utilization, WC setup and BC hold slack and DRC count of routed partitions."""
import json
import re
import sys
from pathlib import Path

work, parts = Path(sys.argv[1]), sys.argv[2:]
if not parts:
    parts = sorted(p.name for p in (work / "logs/asap7").glob("*") if p.is_dir())
if not parts:
    sys.exit("pnr report: no partitions")


def fail(message):
    sys.exit(f"pnr report: {message}")


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def metric(data, key, path):
    if key not in data:
        fail(f"no {key} in {path}")
    return data[key]


print(f"{'partition':<10} {'cells':>8} {'macros':>6} {'area um2':>10} {'util %':>6} "
      f"{'setup WC ws/tns ps':>20} {'hold BC ws/tns ps':>19} {'DRC':>5} {'wall':>9} {'peak GB':>7}")
for part in parts:
    logs = work / "logs/asap7" / part / "base"
    reports = work / "reports/asap7" / part / "base"

    final = logs / "6_report.json"
    data = json.loads(read(final))
    cells = metric(data, "finish__design__instance__count__stdcell", final)
    macros = metric(data, "finish__design__instance__count__macros", final)
    area = metric(data, "finish__design__instance__area", final)
    util = metric(data, "finish__design__instance__utilization", final)

    route = logs / "5_2_route.json"
    drc = metric(json.loads(read(route)), "detailedroute__route__drc_errors", route)

    slack = {}
    for line in read(reports / "pnr_slack.txt").splitlines():
        fields = line.split()
        if len(fields) != 4:
            fail(f"unparsed line in pnr_slack.txt of {part}: {line}")
        slack[fields[0]] = f"{float(fields[2]):.0f}/{float(fields[3]):.0f}"
    for check in ("setup", "hold"):
        if check not in slack:
            fail(f"no {check} slack for {part}")

    # Run time and peak memory over the steps of the flow
    seconds, peak = 0.0, 0
    steps = sorted(logs.glob("[1-6]_*.log"))
    if not steps:
        fail(f"no step logs for {part}")
    for log in steps:
        for wall, memory in re.findall(r"Elapsed time: (\S+)\[h:\]min:sec.*?Peak memory: (\d+)KB",
                                       log.read_text()):
            fields = [float(f) for f in wall.split(":")]
            seconds += sum(f * 60 ** i for i, f in enumerate(reversed(fields)))
            peak = max(peak, int(memory))
    hours, rest = divmod(int(seconds), 3600)
    print(f"{part:<10} {cells:>8} {macros:>6} {area:>10.0f} {util * 100:>6.1f} "
          f"{slack['setup']:>20} {slack['hold']:>19} {drc:>5} {hours:>3}:{rest // 60:02}:{rest % 60:02} "
          f"{peak / 1e6:>7.1f}")
