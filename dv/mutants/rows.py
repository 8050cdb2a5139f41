"""Mutant rows as jobs of the test pool: copy, apply, build the row's testbench, run its runs."""
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
# The requirements allow at most two waived rows
WAIVED_LIMIT = 2
# The pool's time-out of a proof comes 30 s after eqy.py's own, which also stops eqy's solvers
EQY_TIMEOUT = 900.0


def listed(path):
    names = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split("#")[0].split(None, 1) if not line.startswith("#") else []
            if fields:
                names[fields[0]] = fields[1].strip() if len(fields) > 1 else ""
    return names


# A folder's other lists of runs on the one-bank build, such as runs.selftest, whose runs a row
# tries after those of runs. A runs.<name> file with an rtl/tak_<name>.f is a build, not a list.
def run_lists(folder):
    names = []
    for path in sorted((ROOT / "dv" / folder).glob("runs.*")):
        suffix = path.name[len("runs."):]
        if "." not in suffix and not (ROOT / "rtl" / f"tak_{suffix}.f").exists():
            names.append(path.name)
    return names


def read_table(path):
    rows = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 7:
            raise SystemExit(f"{path}: a row needs 7 tab-separated fields: {line}")
        rows.append(dict(zip(("id", "file", "line", "class", "old", "new", "test"), fields)))
    return rows


class Row:
    def __init__(self, fields, work):
        self.__dict__.update(fields)
        parts = self.test.split("/")
        self.folder = "/".join(parts[:2])
        self.run = parts[2] if len(parts) > 2 else None
        self.work = work / self.id
        self.tree = self.work / "tree"
        self.bench = None
        self.prepare = None
        self.killer = None
        self.evidence = None
        self.proof = None
        self.config = None

    def apply(self):
        shutil.rmtree(self.work, ignore_errors=True)
        self.tree.mkdir(parents=True)
        shutil.copytree(ROOT / "rtl", self.tree / "rtl")
        shutil.copytree(ROOT / "dv", self.tree / "dv", ignore=shutil.ignore_patterns("__pycache__"))
        shutil.copy(ROOT / "Makefile", self.tree / "Makefile")
        with open(self.work / "apply.log", "w") as log:
            return subprocess.call([sys.executable, str(HERE / "apply.py"), str(self.tree / self.file),
                                    self.line, self.old, self.new], stdout=log, stderr=log)

    def verdict(self):
        where = f"{self.file}:{self.line}"
        if self.prepare.state != "done":
            return "NOT-RUN", where
        if not self.prepare.ok:
            return "NOT-LOCATED", f"{where}, see {self.work / 'apply.log'}"
        if self.proof is not None:
            if self.proof.ok:
                return "EQUIVALENT", f"{where}, proved by dv/mutants/{self.config}"
            return "UNPROVED", (f"{where}, dv/mutants/{self.config} did not prove it, "
                                f"see {self.proof.log}")
        if self.bench is None:
            return "WAIVED", f"{where}, applied and not run"
        broken = self.bench.build_failed()
        if broken is not None and broken.state == "cancelled":
            return "NOT-RUN", where
        if broken is not None:
            return "NO-BUILD", where
        if self.killer is not None:
            return "KILLED", f"{where} ({self.test}) by {self.killer}: {self.evidence}"
        timed_out = [job.name for job in self.bench.runs if job.timed_out]
        if timed_out:
            return "TIMEOUT", f"{where} ({self.test}) at {timed_out[0]}"
        if any(job.state != "done" for job in self.bench.runs):
            return "NOT-RUN", where
        broken = [job for job in self.bench.runs if not (job.rc == 0 and passed(job.log))]
        if broken:
            return "RUN-ERROR", (f"{where} ({self.test}) at {broken[0].name}, rc {broken[0].rc}, "
                                 f"no failed check or watchdog in {broken[0].log}")
        return "SURVIVED", f"{where} ({self.test})"


class Mutants:
    """Every enabled row builds only its own testbench and runs only its own run, if it names
    one. A row that names only its folder tries the folder's runs one after the other, shortest
    first, and stops at the first that kills it. A kill is a failed check or the testbench's
    cycle watchdog, read from the run's output (see failed_check). A build error, a wall-clock
    time-out or a run that stops without either is an error of the row, never a kill."""

    def __init__(self, pool, times, runtime, work, testbench, job_type):
        self.work = work
        self.rows = []
        enabled = listed(Path(os.environ.get("MUTANT_FOLDERS", HERE / "enabled")))
        self.waived = listed(HERE / "waived")
        self.survivors = listed(HERE / "survivors")
        self.equivalent = listed(HERE / "equivalent")
        only = os.environ.get("MUTANT_IDS", "").replace(",", " ").split()
        seen = {}
        # A row that stops the bank readout (m33) is stopped only by the tak_bank watchdog of
        # 400,000 cycles, which took 441 to over 600 s of CPU at -O0 on a loaded machine
        timeout = float(os.environ.get("MUTANT_TIMEOUT", 1200))
        for fields in read_table(HERE / "table.tsv"):
            row = Row(fields, work)
            # The eqy proofs take seconds, so they run whatever folders are enabled
            if row.folder not in enabled and row.id not in self.equivalent:
                continue
            if only and row.id not in only:
                continue
            row.prepare = pool.add(job_type(f"{row.id}/apply", "prepare", "mutants", action=row.apply,
                                       estimate=1.0))
            # A row listed as equivalent is resolved by its eqy proof in this run, never by the
            # list alone, so a proof that fails or cannot run leaves the row unresolved
            if row.id in self.equivalent and not os.environ.get("MUTANT_WAIVED"):
                row.config = self.equivalent[row.id].split()[0]
                row.proof = pool.add(job_type(
                    f"{row.id}/eqy", "eqy", "mutants",
                    command=[sys.executable, str(HERE / "eqy.py"), "--build", str(work), "--jobs", "1",
                             "--timeout", str(EQY_TIMEOUT), row.id],
                    log=str(work / "eqy" / f"{row.id}.log"), timeout=EQY_TIMEOUT + 30, estimate=15.0))
                row.proof.tier = 1 + (only.index(row.id) if only else len(self.rows))
                self.rows.append(row)
                continue
            # A waived row is argued equivalent, so it is only applied, which shows that its
            # line is still there
            if row.id in self.waived and not os.environ.get("MUTANT_WAIVED"):
                self.rows.append(row)
                continue
            # The first row of a testbench compiles it whole, and the later rows build on the
            # objects of the first that compiled, mostly compiling a few files on one slot. No
            # row builds on the product's objects, because coverage changes where a mutant fails
            # (m02 fails its flush run at 411 us with coverage and at 85 us without). The
            # top-level rows compile at -O0, as their killing runs are short, and come last
            # because they cost most.
            name = Path(row.folder).name
            earlier = seen.setdefault(row.folder, [])
            row.bench = testbench(pool, times, runtime, f"dv/{row.folder}", "one", row.tree,
                                  row.work / name, "mutants", timeout, label=name,
                                  prefix=f"{row.id}/", selected=[row.run] if row.run else None,
                                  with_post=False, more_lists=run_lists(row.folder),
                                  base=list(earlier), small_files=True)
            if row.run and not row.bench.runs:
                raise SystemExit(f"mutant {row.id}: no run {row.run} in dv/{row.folder}/runs")
            row.bench.verilate.needs.append(row.prepare)
            row.bench.settings["fast"] = "-O0"
            if earlier:
                row.bench.settings["jobs"] = 1
            row.bench.update_compile()
            earlier.append(row.bench)
            order = only.index(row.id) if only else len(self.rows)
            tier = 1 + order + (10000 if row.folder.startswith("top/") else 0)
            for job in [row.prepare, row.bench.verilate, row.bench.plan, row.bench.compile,
                        *row.bench.runs]:
                job.tier = tier
            if not row.run:
                self.chain(row.bench.runs, timeout)
            for job in row.bench.runs:
                job.on_finish.append(lambda job, row=row: self.stop_at_kill(pool, row, job))
            self.rows.append(row)

    # A mutant that hangs a run costs its time-out, so each run of a chain gets ten times its
    # recorded time, at least two minutes
    @staticmethod
    def chain(runs, timeout):
        runs.sort(key=lambda job: job.estimate)
        for before, after in zip(runs, runs[1:]):
            after.after.append(before)
        for job in runs:
            job.timeout = min(timeout, max(120.0, 10 * job.estimate))

    @staticmethod
    def stop_at_kill(pool, row, job):
        if job.state != "done" or job.timed_out or row.killer is not None:
            return
        if job.rc == 0 and passed(job.log):
            return
        evidence = failed_check(job.log)
        if evidence is not None:
            row.killer = job.name.split("/", 1)[1]
            row.evidence = evidence
            for other in row.bench.runs:
                if other is not job:
                    pool.cancel(other)

    def summary(self):
        lines = []
        killers = []
        killed = proved = waived = survived = neither = 0
        for row in self.rows:
            verdict, detail = row.verdict()
            stages = [row.prepare]
            if row.bench is not None:
                stages += [row.bench.verilate, row.bench.plan, row.bench.compile] + row.bench.runs
            if row.proof is not None:
                stages.append(row.proof)
            jobs = [job for job in stages if job.end is not None]
            seconds = max(job.end for job in jobs) - row.prepare.start if jobs and row.prepare.start else 0.0
            cpu = sum(job.cpu for job in jobs)
            lines.append(f"{row.id} {verdict} {detail}, {seconds:.0f} s, {cpu:.0f} s CPU")
            if row.killer is not None:
                killers.append(f"{row.id}\t{row.folder}/{row.killer.split('/', 1)[1]}")
            if verdict == "KILLED":
                killed += 1
            elif verdict == "EQUIVALENT":
                proved += 1
            elif verdict in ("SURVIVED", "WAIVED") and row.id in self.waived:
                waived += 1
            elif verdict == "SURVIVED" and row.id in self.survivors:
                survived += 1
            else:
                neither += 1
        self.work.mkdir(parents=True, exist_ok=True)
        (self.work / "summary.txt").write_text("\n".join(lines) + "\n")
        (self.work / "killers.tsv").write_text("".join(line + "\n" for line in killers))
        print()
        print("\n".join(lines))
        print(f"mutants: {killed} killed, {proved} proved equivalent, {waived} waived, "
              f"{survived} surviving and listed in dv/mutants/survivors, {neither} neither, "
              f"of {len(self.rows)} enabled")
        if waived > WAIVED_LIMIT:
            print(f"mutants: more than {WAIVED_LIMIT} rows waived")
        return neither == 0 and waived <= WAIVED_LIMIT


# Lines that show a failed check: the testbench's verdict, a failed $error or assertion, a check
# printed as ERROR or the cycle watchdog. A $fatal of the testbench's setup (a file it cannot
# open, an unknown test) and a crash print none of them.
CHECK_FAILED = re.compile(r"TEST FAILED|%Error: \S+:\d+: Assertion failed|\bwatchdog\b|^ERROR\b")
SETUP_FAILED = re.compile(r"unknown test")


def failed_check(log):
    try:
        with open(log, errors="replace") as text:
            for line in text:
                if CHECK_FAILED.search(line) and not SETUP_FAILED.search(line):
                    return line.strip()[:160]
    except OSError:
        pass
    return None


def passed(log):
    try:
        with open(log, errors="replace") as text:
            return any(line.startswith("TEST PASSED") for line in text)
    except OSError:
        return False
