#!/usr/bin/env python3
"""Cells, area, utilization, slack, stage delay and DRC count of routed partitions."""
import json
import math
import os
import re
import sys
from pathlib import Path

import pnr_stage

work, parts = Path(sys.argv[1]), sys.argv[2:]
if not parts:
    parts = sorted(p.name for p in (work / "logs/asap7").glob("*") if p.is_dir())
if not parts:
    sys.exit("pnr report: no partitions")


def fail(message):
    sys.exit(f"pnr report: {message}")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"missing {path}")
    return path.read_text()


def metric(data, key, path):
    if not isinstance(data.get(key), (int, float)):
        raise Missing(f"no {key} in {path}")
    return data[key]


def number(text):
    """A slack or delay in ps. OpenSTA gives 1e30 where a corner has no path, which is no figure."""
    value = float(text)
    if not math.isfinite(value) or abs(value) >= 1e29:
        raise ValueError
    return value


# The hold margin of syn/config.mk, which sign-off asks for at BC
try:
    HOLD_MARGIN = float(os.environ["HOLD_SLACK_MARGIN"])
except (KeyError, ValueError):
    fail("HOLD_SLACK_MARGIN is not given as a number")
CHECKS = [(check, corner) for check in ("setup", "hold") for corner in ("WC", "BC")]
print(f"{'partition':<10} {'cells':>8} {'macros':>6} {'area um2':>10} {'util %':>6} "
      + " ".join(f"{f'{check} {corner} ws/tns':>18}" for check, corner in CHECKS)
      + f" {'reg2reg ps':>10} {'period ps':>9} {'DRC':>5} {'wall':>9} {'peak GB':>7}")
failures = []
def partition(part):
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

    # Slack at both corners and the worst register-to-register path at WC
    slack, stage, routed, reset = {}, None, None, None
    for line in read(reports / "pnr_slack.txt").splitlines():
        fields = line.split()
        try:
            if fields[0] == "routed" and len(fields) == 2 and routed is None:
                routed = fields[1] == "1"
            elif fields[0] in ("setup", "hold") and len(fields) == 4 and (fields[0], fields[1]) not in slack:
                slack[fields[0], fields[1]] = (number(fields[2]), number(fields[3]))
            elif fields[0] == "reset" and fields[1:] == ["none"] and reset is None:
                reset = {}
            elif fields[0] == "reset" and len(fields) == 4 and (fields[1], fields[2]) not in (reset or {}):
                reset = reset or {}
                reset[fields[1], fields[2]] = number(fields[3])
            elif fields[0] == "reg2reg" and len(fields) == 6 and stage is None:
                stage = (number(fields[2]), number(fields[3]))
            else:
                raise ValueError
        except (ValueError, IndexError):
            raise Missing(f"unparsed line in pnr_slack.txt of {part}: {line}")
    for check, corner in CHECKS:
        if (check, corner) not in slack:
            raise Missing(f"no {check} slack at {corner} for {part}")
    if stage is None or routed is None:
        raise Missing(f"no register-to-register path or routing state for {part}")
    # An empty record means the partition has no rst_n port
    if reset is None or (reset and set(reset) != {("setup", "WC"), ("hold", "BC")}):
        raise Missing(f"no reset timing for {part}")

    # Run time and peak memory over the steps of the flow
    seconds, peak = 0.0, 0
    steps = sorted(logs.glob("[1-6]_*.log"))
    if not steps:
        raise Missing(f"no step logs for {part}")
    for log in steps:
        found = re.findall(r"Elapsed time: (\S+)\[h:\]min:sec.*?Peak memory: (\d+)KB", log.read_text())
        if not found:
            raise Missing(f"no run time in {log}")
        for wall, memory in found:
            fields = [float(f) for f in wall.split(":")]
            seconds += sum(f * 60 ** i for i, f in enumerate(reversed(fields)))
            peak = max(peak, int(memory))
    hours, rest = divmod(int(seconds), 3600)
    print(f"{part:<10} {cells:>8} {macros:>6} {area:>10.0f} {util * 100:>6.1f} "
          + " ".join(f"{f'{slack[key][0]:.0f}/{slack[key][1]:.0f}':>18}" for key in CHECKS)
          + f" {stage[0]:>10.0f} {stage[1]:>9.0f} {drc:>5} {hours:>3}:{rest // 60:02}:{rest % 60:02}"
          f" {peak / 1e6:>7.1f}")
    if not reset:
        print(f"{part:<10} no rst_n port")
    else:
        print(f"{part:<10} rst_n paths: setup WC {reset['setup', 'WC']:.0f}, hold BC {reset['hold', 'BC']:.0f}")

    # Stage rule of the fitter over every path, the neighbours' sides of its cut stages included
    if part in pnr_stage.PARTS:
        try:
            lines, met = pnr_stage.report(work, "final", part)
        except pnr_stage.Fail as error:
            failures.append(f"{part} has no stage figure over every path: {error}")
        else:
            print("\n".join(lines))
            if not met:
                failures.append(f"{part} breaks the fitter's stage rule")

    # Sign-off: every net routed, no router DRC, no negative slack
    if not routed:
        failures.append(f"{part} has unrouted nets")
    if drc:
        failures.append(f"{part} has {drc} router DRC violations")
    for check, corner in CHECKS:
        if slack[check, corner][0] < 0:
            failures.append(f"{part} has negative {check} slack at {corner}")
    if slack["hold", "BC"][0] < HOLD_MARGIN:
        failures.append(f"{part} has hold slack under the {HOLD_MARGIN} ps margin at BC")
    if reset and reset["setup", "WC"] < 0:
        failures.append(f"{part} has negative setup slack on its reset paths at WC")
    if reset and reset["hold", "BC"] < HOLD_MARGIN:
        failures.append(f"{part} has reset hold slack under the {HOLD_MARGIN} ps margin at BC")


for part in parts:
    try:
        partition(part)
    except (Missing, ValueError, TypeError) as error:
        failures.append(f"{part} has no complete layout or timing: {error}")

if failures:
    print("\n".join(f"pnr report: {failure}" for failure in failures))
    fail(f"{len(failures)} failures in {len(parts)} partitions")
print(f"pnr report: {len(parts)} partitions meet sign-off")
