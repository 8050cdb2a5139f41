#!/usr/bin/env python3
"""Both rate cases on the full build with 1,000 events each (make rate-full, outside CI)."""
import os
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

RUNS = ("rate_one_layer_full", "rate_two_layers_full")
LATENCY = re.compile(r"rate: (\d+) events, 99th-percentile latency (\d+) cycles \(([\d.]+) us\), max (\d+) cycles")
BACKPRESSURE = re.compile(r"rate: s_hit backpressure in (\d+) lane-cycles")


def main():
    events = int(os.environ.get("RATE_EVENTS", 1000))
    build = Path(os.environ.get("BUILD_DIR", ROOT / "build")).resolve()
    slots = int(os.environ.get("JOBS", 2))
    out = build / "tak_top.rate_full"
    pool = run_tests.Pool(slots)
    times = run_tests.Times(build)
    runtime = run_tests.Runtime(pool, build)
    bench = run_tests.Testbench(pool, times, runtime, "dv/top/tak_top", "full", ROOT, out, "test",
                                float(os.environ.get("RUN_TIMEOUT", 4 * 3600)), selected=set(RUNS),
                                with_post=False, label="tak_top.full")
    if len(bench.runs) != len(RUNS):
        print(f"FAIL rate-full: dv/top/tak_top/runs.full lacks one of {', '.join(RUNS)}")
        return 1

    # Compiles keep to the slots given
    for job in (runtime.compile, bench.compile):
        job.command = [re.sub(r"-j\d+", f"-j{slots}", arg) for arg in job.command]
        job.weight = slots

    # The CI runs send fewer events, so the event count is replaced and the logs renamed
    for job in bench.runs:
        job.command = [arg for arg in job.command if not arg.startswith("+events=")]
        job.command.append(f"+events={events}")
        job.log = out / f"{job.name.split('/')[-1]}_{events}.log"
    pool.run()

    broken = bench.build_failed()
    if broken is not None:
        print(f"FAIL rate-full: build failed, see {broken.log}")
        print(run_tests.tail(broken.log, 20))
        return 1
    failed = 0
    for job in bench.runs:
        text = Path(job.log).read_text(errors="replace") if Path(job.log).exists() else ""
        latency = LATENCY.search(text)
        pressure = BACKPRESSURE.search(text)
        passed = job.rc == 0 and run_tests.passed(job.log)
        if not passed or latency is None or pressure is None:
            failed += 1
            print(f"FAIL {job.name} with {events} events (rc {job.rc}, {job.seconds:.0f} s, see {job.log})")
            print(run_tests.tail(job.log, 15))
            continue
        print(f"PASS {job.name}: {latency.group(1)} events, 99th-percentile latency {latency.group(2)} cycles "
              f"({latency.group(3)} us), largest {latency.group(4)} cycles, s_hit backpressure in "
              f"{pressure.group(1)} lane-cycles, {job.seconds:.0f} s")
    print(f"{len(bench.runs) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
