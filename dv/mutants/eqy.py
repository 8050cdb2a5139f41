#!/usr/bin/env python3
"""Prove the rows of dv/mutants/equivalent, each on a copy of rtl/ with its row applied.

A config ending in .eqy runs eqy, one ending in .ys runs a Yosys script that must end in
equiv_status -assert, and one ending in .sby runs a SymbiYosys proof of a miter."""
import argparse
import os
import resource
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
import apply  # noqa: E402
import rows  # noqa: E402

EQY = os.environ.get("EQY", "/opt/eqy/bin/eqy")
YOSYS = os.environ.get("YOSYS", "yosys")
SBY = os.environ.get("SBY", "sby")


def listed():
    entries = []
    for line in (HERE / "equivalent").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            fields = line.split("\t")
            if len(fields) != 3:
                raise SystemExit(f"dv/mutants/equivalent: a row needs 3 tab-separated fields: {line}")
            entries.append(fields)
    return entries


def gate_tree(row, work):
    tree = work / "gate"
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    path = tree / row["file"]
    lines = path.read_text().split("\n")
    number, problem = apply.locate(lines, int(row["line"]), row["old"].strip())
    if number is None:
        return f"{row['file']}: {problem}: {row['old'].strip()}"
    current = lines[number - 1]
    lines[number - 1] = current[:len(current) - len(current.lstrip())] + row["new"].strip()
    path.write_text("\n".join(lines))
    return None


def descendants(pid):
    found = []
    for child in Path(f"/proc/{pid}/task/{pid}/children").read_text().split():
        found += descendants(int(child)) + [int(child)]
    return found


# The configs name the two trees as @GOLD@ and @GATE@, filled in here
def prove(row, config, work, timeout, cpu_limit):
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    log = work / "eqy.log"
    problem = gate_tree(row, work)
    if problem is not None:
        log.write_text(problem + "\n")
        return False, 0.0
    text = (HERE / config).read_text().replace("@GOLD@", str(ROOT)).replace("@GATE@", str(work / "gate"))
    if config.endswith(".ys"):
        (work / "proof.ys").write_text(text)
        command = [YOSYS, "-s", "proof.ys"]
        success = "Equivalence successfully proven!"
    elif config.endswith(".sby"):
        (work / "proof.sby").write_text(text)
        command = [SBY, "-f", "proof.sby"]
        success = "DONE (PASS, rc=0)"
    else:
        (work / "proof.eqy").write_text(text)
        command = [sys.executable, EQY, "-f", "proof.eqy", "-d", "run"]
        success = "Successfully proved designs equivalent"
    # Every process of the proof gets cpu_limit seconds of CPU, so that a loaded machine
    # stretches the wall time without failing the proof, while a runaway proof still stops
    def limit_cpu():
        resource.setrlimit(resource.RLIMIT_CPU, (int(cpu_limit), int(cpu_limit) + 5))

    start = time.monotonic()
    timed_out = False
    with open(log, "w") as output:
        # eqy starts make and the solvers in sessions of their own, so a time-out kills every
        # descendant by its id rather than one process group
        process = subprocess.Popen(command, cwd=work, stdout=output, stderr=subprocess.STDOUT,
                                   preexec_fn=limit_cpu)
        try:
            process.wait(timeout)
        except subprocess.TimeoutExpired:
            timed_out = True
            for pid in descendants(process.pid) + [process.pid]:
                try:
                    os.kill(pid, 9)
                except ProcessLookupError:
                    pass
            process.wait()
    seconds = time.monotonic() - start
    # eqy passes only when every partition is proved, equiv_status -assert only when every
    # $equiv cell is and sby only when every assertion is, so an unknown result is a failure
    passed = process.returncode == 0 and success in log.read_text()
    if timed_out:
        passed = False
    return passed, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="rows to prove (all listed rows by default)")
    parser.add_argument("--build", default=os.environ.get("BUILD_DIR", str(ROOT / "build")))
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS") or os.cpu_count()),
                        help="proofs side by side (JOBS, else every CPU)")
    parser.add_argument("--timeout", type=float, default=900.0, help="wall seconds per proof")
    parser.add_argument("--cpu-limit", type=float, default=120.0,
                        help="CPU seconds per process of a proof")
    arguments = parser.parse_args()

    table = {row["id"]: row for row in rows.read_table(HERE / "table.tsv")}
    entries = [entry for entry in listed() if not arguments.ids or entry[0] in arguments.ids]
    work = Path(arguments.build).resolve() / "mutants-eqy"
    if not Path(EQY).exists():
        print(f"mutants-eqy: {EQY} is missing")
        return 1
    if shutil.which(YOSYS) is None:
        print(f"mutants-eqy: {YOSYS} is missing")
        return 1
    if any(entry[1].endswith(".sby") for entry in entries) and shutil.which(SBY) is None:
        print(f"mutants-eqy: {SBY} is missing")
        return 1

    def one(entry):
        ident, config, _ = entry
        if ident not in table:
            return ident, False, 0.0
        return (ident, *prove(table[ident], config, work / ident, arguments.timeout,
                              arguments.cpu_limit))

    with ThreadPoolExecutor(max(1, arguments.jobs)) as executor:
        results = list(executor.map(one, entries))
    failed = 0
    for ident, passed, seconds in results:
        print(f"{ident} {'PROVED' if passed else 'FAILED'} in {seconds:.1f} s"
              + ("" if passed else f", see {work / ident / 'eqy.log'}"))
        failed += not passed
    work.mkdir(parents=True, exist_ok=True)
    (work / "proved").write_text("".join(f"{ident}\n" for ident, passed, _ in results if passed))
    times = os.times()
    print(f"mutants-eqy: {len(results) - failed} proved, {failed} failed, "
          f"{times.children_user + times.children_system:.1f} s CPU")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
