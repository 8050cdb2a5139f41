#!/usr/bin/env python3
"""Prove tak_fit_prod of the tree equivalent to tak_fit_prod before its hit places became modules."""
import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
CONFIG = HERE / "tak_fit_prod_split.eqy"
PLANTED = HERE / "planted.tsv"

# The parent of "Fitter front end: hit places as tak_fit_prod_hit", the last tree with the eight
# hit places written out in tak_fit_prod
OLD_TREE = "abc8d7724a29c9e9eba6ef15c6bcc1afb8b249ce^"

EQY = os.environ.get("EQY", "eqy")
PAGE = os.sysconf("SC_PAGE_SIZE")


def descendants(pid):
    found = []
    try:
        tasks = list(Path(f"/proc/{pid}/task").iterdir())
    except OSError:
        return found
    for task in tasks:
        try:
            children = (task / "children").read_text().split()
        except OSError:
            continue
        for child in children:
            found += descendants(int(child)) + [int(child)]
    return found


def resident(pids):
    total = 0
    for pid in pids:
        try:
            total += int(Path(f"/proc/{pid}/statm").read_text().split()[1]) * PAGE
        except (OSError, IndexError, ValueError):
            pass
    return total


def old_tree(work):
    old = work / "old"
    old.mkdir()
    archive = subprocess.Popen(["git", "-C", str(ROOT), "archive", OLD_TREE, "rtl"],
                               stdout=subprocess.PIPE)
    unpacked = subprocess.run(["tar", "-x", "-C", str(old)], stdin=archive.stdout)
    archive.stdout.close()
    if archive.wait() != 0 or unpacked.returncode != 0:
        raise SystemExit(f"formal-fitsplit: git archive {OLD_TREE} failed, a clone with history is needed")


# planted.tsv rows: file, the exact line as it stands and its replacement
def planted_tree(new):
    shutil.copytree(ROOT / "rtl", new / "rtl")
    rows = [line.split("\t") for line in PLANTED.read_text().splitlines()
            if line.strip() and not line.startswith("#")]
    if not rows:
        raise SystemExit(f"formal-fitsplit: {PLANTED} holds no row")
    for row in rows:
        if len(row) != 3:
            raise SystemExit(f"formal-fitsplit: a row of {PLANTED.name} needs 3 tab-separated fields")
        name, old, replacement = row
        path = new / name
        lines = path.read_text().split("\n")
        hits = [number for number, line in enumerate(lines) if line.strip() == old.strip()]
        if len(hits) != 1:
            raise SystemExit(f"formal-fitsplit: {name} holds {len(hits)} copies of: {old.strip()}")
        line = lines[hits[0]]
        lines[hits[0]] = line[:len(line) - len(line.lstrip())] + replacement.strip()
        path.write_text("\n".join(lines))
        print(f"formal-fitsplit: planted in {name}:{hits[0] + 1}: {replacement.strip()}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.environ.get("BUILD_DIR", str(ROOT / "build")))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=1800.0, help="wall seconds for the proof")
    parser.add_argument("--memory", type=float, default=4.0,
                        help="GB that eqy and its solvers may hold together")
    parser.add_argument("--planted", action="store_true",
                        help="prove against a copy of rtl/ carrying planted.tsv, which passes only "
                             "when eqy shows a partition different")
    arguments = parser.parse_args()

    if shutil.which(EQY) is None:
        print(f"formal-fitsplit: {EQY} is missing")
        return 1
    name = "tak_fit_prod_split_planted" if arguments.planted else "tak_fit_prod_split"
    work = Path(arguments.build).resolve() / "formal" / name
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    old_tree(work)
    new = work / "new"
    new.mkdir()
    (new / "dv").symlink_to(ROOT / "dv")
    if arguments.planted:
        planted_tree(new)
    else:
        (new / "rtl").symlink_to(ROOT / "rtl")

    # eqy starts make and the solvers in sessions of their own, so a time-out or the memory cap
    # kills every descendant by its id
    log = work / "eqy.log"
    start = time.monotonic()
    stopped = None
    peak = 0
    with open(log, "w") as output:
        process = subprocess.Popen([EQY, "-f", "-j", str(arguments.jobs), "-d", "run", str(CONFIG)],
                                   cwd=work, stdout=output, stderr=subprocess.STDOUT)
        while process.poll() is None:
            tree = descendants(process.pid) + [process.pid]
            peak = max(peak, resident(tree))
            if peak > arguments.memory * 2**30:
                stopped = f"over {arguments.memory:g} GB"
            elif time.monotonic() - start > arguments.timeout:
                stopped = "timed out"
            if stopped:
                for pid in tree:
                    try:
                        os.kill(pid, 9)
                    except ProcessLookupError:
                        pass
                process.wait()
                break
            time.sleep(1)
    seconds = time.monotonic() - start
    text = log.read_text()
    figures = f"{seconds:.0f} s, peak {peak / 2**30:.2f} GB"

    # Every partition must be proved, by either strategy
    listing = work / "run" / "partition.list"
    partitions = len(listing.read_text().splitlines()) if listing.exists() else 0
    proved = {}
    for strategy in re.findall(r"Proved equivalence of partition '[^']+' using strategy '(\w+)'", text):
        proved[strategy] = proved.get(strategy, 0) + 1
    different = re.findall(r"Could not prove equivalence of partition '([^']+)' using strategy "
                           r"'(\w+)': partitions not equivalent", text)

    if arguments.planted:
        if different:
            for partition, strategy in different:
                print(f"formal-fitsplit planted: {partition} not equivalent by {strategy}")
            print(f"formal-fitsplit planted: caught in {figures}")
            return 0
        print(f"formal-fitsplit planted: not caught in {figures}"
              f"{f' ({stopped})' if stopped else ''}, no partition shown different, see {log}")
        for line in text.splitlines():
            if "Could not prove" in line or "ERROR" in line:
                print(line)
        return 1

    passed = (stopped is None and process.returncode == 0 and "DONE (PASS" in text
              and "Successfully proved designs equivalent" in text
              and partitions > 0 and sum(proved.values()) == partitions)
    counts = ", ".join(f"{count} by {strategy}" for strategy, count in sorted(proved.items()))
    if passed:
        print(f"formal-fitsplit passed in {figures}: {partitions} partitions proved ({counts})")
        return 0
    reason = stopped or f"eqy exit {process.returncode}"
    print(f"formal-fitsplit failed in {figures} ({reason}): {sum(proved.values())} of "
          f"{partitions} partitions proved, see {log}")
    for line in text.splitlines():
        if "Could not prove" in line or "Failed to prove" in line or "ERROR" in line:
            print(line)
    return 1


if __name__ == "__main__":
    sys.exit(main())
