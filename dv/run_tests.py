#!/usr/bin/env python3
"""Build every testbench once per configuration, then run every run side by side in one pool."""
import argparse
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
import rows as mutant_rows  # noqa: E402
from rows import passed  # noqa: E402

VERILATOR_ARGS = ["--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
                  "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
                  "--verilate-jobs", "1"]

# Small output files for the mutant rows, so that a mutant, which changes one line of the design,
# recompiles only the files that hold that line and takes every other object from an earlier build
# (see Reuse). The other builds keep Verilator's default split, because every file costs the load
# of the precompiled header: tb_tak_top then compiles 115 files instead of 246, in 582 s of CPU
# instead of 688 s.
OUTPUT_SPLIT = ["--output-split", "3000", "--output-split-cfuncs", "3000"]

# Compile settings per configuration, chosen for the shortest build plus run, from CPU times
# measured on the shared machine. The unit testbenches build in 20 to 140 s at -O0 and their
# longest run is under 2 minutes, so -O1 costs them more build than it saves. The top-level
# builds compile the design at -O1, which makes the one-bank runs 10 times faster (the rate run
# drops from 200 s to 20 s) and the full-size runs 5 times faster (1,100 cycles per second on
# the rate run), for 581 s of gcc CPU on the full build instead of 379 s at -O0. -O2 is another
# 1.5 times faster on the full build but needs 988 s of gcc CPU, which pays off only above about
# 20 minutes of full-size simulation. The full build takes 4 slots as it heads the longest chain.
# The default --output-split keeps every other file under 1.4 MB. The Verilator runtime is
# compiled once, at -O2, for every testbench.
BUILD_SETTINGS = {
    "unit": {"jobs": 2, "fast": "-O0", "slow": "-O0"},
    "one": {"jobs": 3, "fast": "-O1", "slow": "-O0"},
    "full": {"jobs": 4, "fast": "-O1", "slow": "-O0"},
}
RUNTIME_OPT = "-O2"
BIG_FILE = 4 << 20

# Ordering hints when a job has no recorded time, in seconds
DEFAULT_ESTIMATE = {"verilate": 30, "compile": 60, "run": 120, "post": 30, "make": 60,
                    "prepare": 1}


def now():
    return time.monotonic()


def own_cpu():
    usage = resource.getrusage(resource.RUSAGE_SELF)
    return usage.ru_utime + usage.ru_stime


def job_slots():
    if os.environ.get("JOBS"):
        return int(os.environ["JOBS"])
    return len(os.sched_getaffinity(0))


class Reuse:
    """Objects of an earlier build of the same testbench, taken over where nothing they were
    compiled from has changed.

    A build that compiled with no error leaves its settings in STAMP. A later build with the same
    settings then copies every object, and every precompiled header, whose dependency file lists
    only files that are byte for byte the same in the new build, and make compiles the rest.
    Every generated .cpp includes the precompiled header and with it every class header, so a
    change to any header still compiles the whole testbench. The copies are stamped with the time
    of the copy, after Verilator wrote the sources, so that make takes them as up to date. Files
    under the earlier build's tree count as the same path under the new one, which is how the
    mutants' copies of the tree share objects."""

    STAMP = "tak_build.txt"

    def __init__(self, base_obj, base_root, obj, root):
        self.base_obj = Path(base_obj)
        self.base_root = Path(base_root)
        self.obj = Path(obj)
        self.root = Path(root)
        self.compared = {}

    def counterpart(self, path):
        for old, new in ((self.base_obj, self.obj), (self.base_root, self.root)):
            if path.is_relative_to(old):
                return new / path.relative_to(old)
        return path

    # A file outside both trees, such as a Verilator header, is the same file in both builds and
    # must only be older than the object
    def same(self, old, new, built):
        try:
            if old == new:
                return new.stat().st_mtime <= built
            if (old, new) not in self.compared:
                self.compared[old, new] = (old.stat().st_size == new.stat().st_size
                                           and old.read_bytes() == new.read_bytes())
        except OSError:
            return False
        return self.compared[old, new]

    def name(self, path):
        return str(path.relative_to(self.obj)) if path.is_relative_to(self.obj) else str(path)

    # A dependency file holds one rule, target: prerequisites, with lines joined by backslashes
    def take(self, stamp):
        try:
            if (self.base_obj / self.STAMP).read_text() != stamp:
                return 0
        except OSError:
            return 0
        copied = []
        for rule in sorted(self.base_obj.glob("*.d")):
            target, _, prerequisites = rule.read_text().replace("\\\n", " ").partition(":")
            target = target.strip()
            if not target or " " in target or not (self.base_obj / target).is_file():
                continue
            built = (self.base_obj / target).stat().st_mtime
            paths = []
            for name in prerequisites.split():
                old = Path(os.path.normpath(self.base_obj / name))
                new = self.counterpart(old)
                if not self.same(old, new, built):
                    break
                paths.append(self.name(new))
            else:
                if not paths:
                    continue
                shutil.copyfile(self.base_obj / target, self.obj / target)
                (self.obj / rule.name).write_text(f"{target}: " + " \\\n ".join(paths) + "\n")
                copied.append(self.obj / target)
        stamp_time = time.time()
        for path in copied:
            os.utime(path, (stamp_time, stamp_time))
        return len(copied)


def known_failures():
    path = ROOT / "dv" / "known_failures"
    names = set()
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#")[0].strip()
            if line:
                names.add(line)
    return names


def read_runs(path):
    runs = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) < 2:
            raise SystemExit(f"{path}:{number}: a run needs a name and a seed")
        runs.append((fields[0], fields[1], fields[2:]))
    return runs


def tail(path, count=15):
    try:
        lines = Path(path).read_text(errors="replace").splitlines()
    except OSError:
        return f"  ({path} missing)"
    return "\n".join(lines[-count:])


# A job's tier comes before its priority: the mutant rows take tiers above every other job, one
# per row, so that they start after the tests and finish row by row.
class Job:
    def __init__(self, name, kind, group, command=None, action=None, weight=1, needs=(),
                 after=(), cwd=ROOT, log=None, timeout=None, estimate=0.0):
        self.name = name
        self.kind = kind
        self.group = group
        self.command = command
        self.action = action
        self.weight = weight
        self.needs = list(needs)
        self.after = list(after)
        self.cwd = cwd
        self.log = log
        self.timeout = timeout
        self.estimate = estimate
        self.state = "waiting"
        self.rc = None
        self.timed_out = False
        self.start = None
        self.end = None
        self.process = None
        self.priority = 0.0
        self.tier = 0
        self.cpu = 0.0
        self.on_finish = []

    @property
    def seconds(self):
        if self.start is None or self.end is None:
            return 0.0
        return self.end - self.start

    @property
    def ok(self):
        return self.state == "done" and self.rc == 0


class Pool:
    def __init__(self, slots):
        self.stopping = False
        self.slots = max(1, slots)
        self.jobs = []
        self.running = []

    def add(self, job):
        self.jobs.append(job)
        return job

    # Longest path to the end of the work, so long chains and long runs start first
    def rank(self):
        successors = {id(job): [] for job in self.jobs}
        for job in self.jobs:
            for dep in job.needs + job.after:
                successors[id(dep)].append(job)
        memo = {}

        def path(job):
            if id(job) not in memo:
                rest = [path(next_job) for next_job in successors[id(job)]]
                memo[id(job)] = job.estimate + (max(rest) if rest else 0.0)
            return memo[id(job)]

        for job in self.jobs:
            job.priority = path(job)

    def cancel(self, job):
        if job.state == "waiting":
            job.state = "cancelled"
        elif job.state == "running" and job.process is not None:
            self.kill(job)
            job.state = "cancelled"

    @staticmethod
    def kill(job):
        try:
            os.killpg(job.process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    # wait4 gives the CPU time of the job's process and of every child it waited for, which
    # covers make, gcc and the simulator
    @staticmethod
    def reap(job, block=False):
        if job.process.returncode is not None:
            return job.process.returncode
        pid, status, usage = os.wait4(job.process.pid, 0 if block else os.WNOHANG)
        if pid == 0:
            return None
        job.cpu = usage.ru_utime + usage.ru_stime
        job.process.returncode = os.waitstatus_to_exitcode(status)
        return job.process.returncode

    def launch(self, job):
        job.state = "running"
        job.start = now()
        if job.action is not None:
            before = own_cpu()
            job.rc = job.action()
            job.cpu = own_cpu() - before
            self.finish(job)
            return
        if job.log is not None:
            Path(job.log).parent.mkdir(parents=True, exist_ok=True)
        output = open(job.log, "w") if job.log else subprocess.DEVNULL
        job.process = subprocess.Popen(job.command, cwd=job.cwd, stdout=output,
                                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                       start_new_session=True)
        if output is not subprocess.DEVNULL:
            output.close()
        self.running.append(job)

    def finish(self, job):
        job.end = now()
        if job.state == "running":
            job.state = "done"
        for callback in job.on_finish:
            callback(job)

    def free_slots(self):
        return self.slots - sum(min(job.weight, self.slots) for job in self.running)

    def run(self):
        self.rank()
        waiting = sorted(self.jobs, key=lambda job: (job.tier, -job.priority))
        while waiting or self.running:
            # SIGINT stops the pool and still gives the report, with the jobs not run
            if self.stopping:
                for job in list(self.running):
                    self.cancel(job)
                for job in waiting:
                    job.state = "cancelled"
                waiting = []
            # Jobs whose inputs failed never start
            for job in waiting:
                if job.state == "waiting" and any(dep.state in ("done", "skipped", "cancelled")
                                                  and not dep.ok for dep in job.needs):
                    job.state = "skipped"
            waiting = [job for job in waiting if job.state == "waiting"]

            free = self.free_slots()
            for job in waiting:
                if free <= 0:
                    break
                if any(dep.state != "done" for dep in job.needs):
                    continue
                if any(dep.state in ("waiting", "running") for dep in job.after):
                    continue
                # A wide job that does not fit yet keeps the free slots, so it is never starved
                if min(job.weight, self.slots) > free:
                    break
                self.launch(job)
                free = self.free_slots()
            waiting = [job for job in waiting if job.state == "waiting"]

            for job in list(self.running):
                if job.state == "cancelled":
                    self.reap(job, block=True)
                    self.running.remove(job)
                    self.finish(job)
                    continue
                rc = self.reap(job)
                if rc is None and job.timeout and now() - job.start > job.timeout:
                    self.kill(job)
                    self.reap(job, block=True)
                    job.timed_out = True
                    rc = 124
                if rc is not None:
                    job.rc = rc
                    self.running.remove(job)
                    self.finish(job)
            if self.running:
                time.sleep(0.2)


class Times:
    """Wall times of earlier runs, used only to order the pool."""

    def __init__(self, build):
        self.saved = ROOT / "dv" / "run_times.tsv"
        self.latest = build / "run_times.tsv"
        self.table = {}
        for path in (self.saved, self.latest):
            if path.exists():
                for line in path.read_text().splitlines():
                    fields = line.split("\t")
                    if len(fields) == 2 and not line.startswith("#"):
                        self.table[fields[0]] = float(fields[1])

    def get(self, key, kind):
        if key in self.table:
            return self.table[key]
        return DEFAULT_ESTIMATE[kind]

    def longest(self, prefix, kind):
        steps = ("verilate", "compile", "post")
        values = [seconds for key, seconds in self.table.items()
                  if key.startswith(prefix) and key[len(prefix):] not in steps]
        return max(values) if values else DEFAULT_ESTIMATE[kind]

    def save(self, jobs, path):
        table = dict(self.table)
        for job in jobs:
            if job.group != "mutants" and job.state == "done" and job.kind != "prepare":
                table[job.name] = round(job.seconds, 1)
        lines = [f"{key}\t{table[key]}" for key in sorted(table)]
        header = ("# Wall times of the last run of dv/run_tests.sh, written by it with --save-times."
                  "\n# They only decide which jobs start first.\n")
        Path(path).write_text(header + "\n".join(lines) + "\n")


class Runtime:
    """The Verilator runtime library, compiled once and linked into every testbench."""

    OBJECTS = ["verilated.o", "verilated_threads.o", "verilated_timing.o", "verilated_dpi.o"]
    # The coverage builds link these two as well, the second compiled with VM_COVERAGE set
    COVERAGE_OBJECTS = ["verilated_cov.o", "verilated_covergroup.o"]

    def __init__(self, pool, build):
        self.out = build / "verilated"
        top = "tak_runtime"
        self.prepare = pool.add(Job("runtime/source", "prepare", "test", action=self.write_source,
                                    estimate=0.0))
        command = ["verilator", *VERILATOR_ARGS, str(self.out / f"{top}.sv"), "--top-module", top,
                   "-Mdir", str(self.out / "obj")]
        self.verilate = pool.add(Job("runtime/verilate", "verilate", "test", command=command,
                                     needs=[self.prepare], log=self.out / "verilate.log",
                                     estimate=2.0))
        jobs = min(len(self.OBJECTS), pool.slots)
        make = f'make -s -C "{self.out / "obj"}" -f V{top}.mk -j{jobs}'
        command = ["bash", "-c",
                   f'{make} OPT_GLOBAL={RUNTIME_OPT} {" ".join(self.OBJECTS)} && '
                   f'{make} OPT_FAST={RUNTIME_OPT} VM_COVERAGE=1 {" ".join(self.COVERAGE_OBJECTS)}']
        self.compile = pool.add(Job("runtime/compile", "compile", "test", command=command,
                                    weight=jobs, needs=[self.verilate],
                                    log=self.out / "compile.log", estimate=30.0))

    def write_source(self):
        self.out.mkdir(parents=True, exist_ok=True)
        (self.out / "tak_runtime.sv").write_text(
            "module tak_runtime;\n  initial #1 $finish;\nendmodule\n")
        return 0

    # The objects are copied, not linked, because they must be newer than the testbench's own
    # makefile or make builds them again. The coverage objects go only to coverage builds. A
    # testbench with covergroups but without coverage compiles its own covergroup object, because
    # ours is compiled with VM_COVERAGE set and needs verilated_cov.o.
    def copy_command(self, obj):
        objects = " ".join(self.OBJECTS)
        coverage = " ".join(self.COVERAGE_OBJECTS)
        return (f'(cd "{self.out / "obj"}" && cp -f {objects} "{obj}"/ && '
                f'if grep -q "^VM_COVERAGE = 1" "{obj}"/*_classes.mk; then '
                f'cp -f {coverage} "{obj}"/; else rm -f "{obj}"/verilated_cov*.o; fi)')


class Testbench:
    """One testbench folder in one configuration: its build jobs, runs and post check.

    base names the builds whose objects this one may take where they are unchanged (see Reuse):
    "own" for this testbench's own last build, or a list of other testbenches, of which the first
    that compiled is taken. The plan step waits for the first of them."""

    def __init__(self, pool, times, runtime, folder, config, root, out, group, run_timeout,
                 label=None, prefix="", selected=None, with_post=True, runs_name="runs",
                 more_lists=(), base="own", small_files=False):
        self.folder = folder
        self.config = config
        self.name = Path(folder).name
        self.label = label or (self.name if config == "one" else f"{self.name}.{config}")
        self.prefix = prefix
        self.root = root
        self.out = out
        self.runtime = runtime
        self.slots = pool.slots
        self.base = base
        self.runs = []
        top = f"tb_{self.name}"
        self.settings = dict(BUILD_SETTINGS["unit" if folder.startswith("dv/unit") else config])
        if os.environ.get("TB_OPT"):
            self.settings["fast"] = os.environ["TB_OPT"]
        files = root / folder / "files.f"
        if config != "one":
            files = out / "files.f"

        self.prepare = None
        if config != "one":
            self.prepare = pool.add(Job(f"{prefix}{self.label}/files", "prepare", group,
                                        action=self.write_files, estimate=0.0))
        self.keep = None
        if base == "own":
            self.keep = pool.add(Job(f"{prefix}{self.label}/keep", "prepare", group,
                                     action=self.keep_last, estimate=0.0))

        command = ["verilator", *VERILATOR_ARGS, *(OUTPUT_SPLIT if small_files else []),
                   "+incdir+rtl", "+incdir+dv/model", "-f", str(files),
                   "--top-module", top, "-CFLAGS", f"-I{root}/dv/model",
                   "-Mdir", str(out / "obj"), "-o", str(out / "sim")]
        self.verilate = pool.add(Job(
            f"{prefix}{self.label}/verilate", "verilate", group, command=command, cwd=root,
            needs=[job for job in (self.prepare, self.keep) if job],
            log=out / "verilate.log", estimate=times.get(f"{self.label}/verilate", "verilate")))
        self.top = top
        self.plan = pool.add(Job(f"{prefix}{self.label}/plan", "prepare", group,
                                 action=self.write_plan, needs=[self.verilate],
                                 after=[base[0].compile] if isinstance(base, list) and base else [],
                                 estimate=0.0))
        self.compile = pool.add(Job(
            f"{prefix}{self.label}/compile", "compile", group, cwd=root,
            needs=[self.plan, runtime.compile], log=out / "compile.log",
            estimate=times.get(f"{self.label}/compile", "compile")))
        self.compile.on_finish.append(self.finish_build)
        self.update_compile()

        # A mutant's copy of the tree does not exist yet, and its runs are the product's
        runs_file = ROOT / folder / (runs_name if config == "one" else f"{runs_name}.{config}")
        listed = read_runs(runs_file)
        for name in more_lists:
            listed += read_runs(ROOT / folder / name)
        for run, seed, args in listed:
            if selected is not None and run not in selected:
                continue
            key = f"{self.label}/{run}"
            command = [str(out / "sim"), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
                       f"+seed={seed}", f"+results={out}", *args]
            estimate = times.table.get(key, times.longest(f"{self.label}/", "run"))
            self.runs.append(pool.add(Job(
                prefix + key, "run", group, command=command, cwd=root, needs=[self.compile],
                log=out / f"{run}.log", timeout=run_timeout, estimate=estimate)))

        self.post = None
        post = root / folder / "post"
        if with_post and config == "one" and os.access(post, os.X_OK):
            self.post = pool.add(Job(
                f"{prefix}{self.label}/post", "post", group, command=[str(post), str(out)], cwd=root,
                needs=[self.compile], after=self.runs, log=out / "post.log",
                estimate=times.get(f"{self.label}/post", "post")))

    def write_files(self):
        source = self.root / self.folder / "files.f"
        line = "-f rtl/tak_one.f"
        text = source.read_text().splitlines()
        if line not in [entry.strip() for entry in text]:
            print(f"{self.folder}/files.f lacks the line {line}, so runs.{self.config} cannot build")
            return 1
        self.out.mkdir(parents=True, exist_ok=True)
        lines = [f"-f rtl/tak_{self.config}.f" if entry.strip() == line else entry
                 for entry in text]
        (self.out / "files.f").write_text("\n".join(lines) + "\n")
        return 0

    # The make command, again after a change to the settings. make runs no more compilers than
    # the pool has slots.
    def update_compile(self):
        settings = self.settings
        jobs = min(settings["jobs"], self.slots)
        obj = self.out / "obj"
        make = (f'make -s -C "{obj}" -f V{self.top}.mk -f tak_opt.mk -j{jobs} '
                f'OPT_FAST="{settings["fast"]}" OPT_SLOW="{settings["slow"]}" '
                f'OPT_GLOBAL={RUNTIME_OPT}')
        self.compile.command = ["bash", "-c", f"{self.runtime.copy_command(obj)} && {make}"]
        self.compile.weight = jobs

    # The last build that compiled is kept aside for Reuse, and removed once this one is compiled
    def keep_last(self):
        obj = self.out / "obj"
        shutil.rmtree(self.out / "obj.last", ignore_errors=True)
        if (obj / Reuse.STAMP).exists():
            obj.rename(self.out / "obj.last")
        return 0

    def finish_build(self, job):
        obj = self.out / "obj"
        if job.ok:
            (obj / Reuse.STAMP).write_text(self.stamp)
        shutil.rmtree(self.out / "obj.last", ignore_errors=True)

    # Everything that decides the objects: the Verilator command, the make settings and the
    # per-file settings of tak_opt.mk, with the tree and output folders named alike for every build
    def settings_stamp(self):
        def named(text):
            return str(text).replace(str(self.out), "@OUT@").replace(str(self.root), "@ROOT@")
        make = re.sub(r" -j\d+ ", " -j ", named(self.compile.command[-1]))
        return "\n".join([" ".join(map(named, self.verilate.command)), make,
                          (self.out / "obj" / "tak_opt.mk").read_text()])

    def write_plan(self):
        self.write_overrides()
        self.stamp = self.settings_stamp()
        obj = self.out / "obj"
        if self.base == "own":
            source, source_root = self.out / "obj.last", self.root
        else:
            built = [bench for bench in self.base or []
                     if (bench.out / "obj" / Reuse.STAMP).exists()]
            if not built:
                return 0
            source, source_root = built[0].out / "obj", built[0].root
        taken = Reuse(source, source_root, obj, self.root).take(self.stamp)
        (self.out / "reuse.log").write_text(f"{taken} objects taken from {source}\n")
        return 0

    # gcc needs many minutes above -O0 for a file of some hundred thousand lines. So a fast file
    # above BIG_FILE is compiled like the slow files, with their precompiled header, because gcc
    # refuses a header precompiled at another -O level. Since the run tasks of tb_tak_top are
    # functions of their own, no file of that testbench comes near it (2 MB at most). Where the
    # fast and slow files have the same settings they share the fast header, and the slow one is
    # an empty file that make never builds.
    def write_overrides(self):
        obj = self.out / "obj"
        lines = []
        if self.settings["fast"] == self.settings["slow"]:
            (obj / f"V{self.top}__pch.h.slow.gch").write_bytes(b"")
            lines += ["VK_PCH_I_SLOW = $(VK_PCH_I_FAST)", "$(VK_PCH_H).slow.gch: ;",
                      "$(VK_OBJS_SLOW): $(VK_PCH_H).fast.gch"]
        else:
            for path in sorted(obj.glob(f"V{self.top}*.cpp")):
                if "__Slow" not in path.name and path.stat().st_size > BIG_FILE:
                    lines.append(f"{path.stem}.o: override OPT_FAST := $(OPT_SLOW)")
                    lines.append(f"{path.stem}.o: override VK_PCH_I_FAST := $(VK_PCH_I_SLOW)")
                    lines.append(f"{path.stem}.o: $(VK_PCH_H).slow.gch")
        (obj / "tak_opt.mk").write_text("".join(line + "\n" for line in lines))

    def build_failed(self):
        stages = [self.prepare, self.keep, self.verilate, self.plan, self.compile]
        return next((stage for stage in stages if stage is not None and not stage.ok), None)


# Coverage builds, one data file per run, merged and checked by dv/coverage.py. Only the one-bank
# builds are instrumented: the full build runs the same RTL files with more bank instances, and
# coverage of its 4,096 pattern instances would multiply its build and run time.
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]


def add_coverage(pool, benches, build, known):
    out = build / "coverage"
    expected = []
    runs = []
    for bench in benches:
        if bench.config != "one":
            continue
        bench.verilate.command[1:1] = COVERAGE_ARGS
        shutil.rmtree(bench.out / "coverage", ignore_errors=True)
        (bench.out / "coverage").mkdir(parents=True)
        for job in bench.runs:
            run = job.name.split("/", 1)[1]
            data = bench.out / "coverage" / f"{run}.dat"
            job.command.append(f"+verilator+coverage+file+{data}")
            expected.append(f"{'known:' if job.name in known else ''}{job.name}={data}")
            runs.append(job)
    command = [sys.executable, str(ROOT / "dv" / "coverage.py"), "--out", str(out), *expected]
    return pool.add(Job("coverage", "post", "coverage", command=command, after=runs,
                        log=build / "coverage.log", estimate=60.0))


def parse_arguments():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="*", help="testbench folders, e.g. dv/unit/tak_bank")
    parser.add_argument("--mutants", action="store_true",
                        help="also apply and run the enabled rows of dv/mutants/table.tsv")
    parser.add_argument("--make", action="append", default=[], metavar="TARGET:WEIGHT",
                        help="run a make target in the pool, taking WEIGHT slots")
    parser.add_argument("--coverage", action="store_true",
                        help="build the one-bank testbenches with coverage and check the merged data")
    parser.add_argument("--save-times", action="store_true",
                        help="write the wall times to dv/run_times.tsv")
    parser.add_argument("--builds", metavar="LIST",
                        help="only these builds, comma-separated (one, full); all by default")
    parser.add_argument("--list", metavar="NAME",
                        help="the runs of runs.NAME and runs.NAME.<build> instead of runs and runs.<build>")
    return parser.parse_args()


def main():
    arguments = parse_arguments()
    build = Path(os.environ.get("BUILD_DIR", ROOT / "build")).resolve()
    slots = job_slots()
    run_timeout = float(os.environ.get("RUN_TIMEOUT", 1800))
    build.mkdir(parents=True, exist_ok=True)
    start = now()

    pool = Pool(slots)
    times = Times(build)
    known = known_failures()

    # Make targets (lint, elab, model self-test)
    steps = []
    for request in arguments.make:
        target, _, weight = request.partition(":")
        steps.append(pool.add(Job(
            target, "make", target,
            command=["make", "--no-print-directory", target, f"BUILD_DIR={build}"],
            weight=int(weight or 1), log=build / f"{target}.log",
            estimate=times.get(target, "make"))))

    # Testbenches, one per folder and configuration
    runtime = Runtime(pool, build)
    benches = []
    for folder in arguments.folders:
        folder = folder.rstrip("/")
        runs_name = f"runs.{arguments.list}" if arguments.list else "runs"
        if not (ROOT / folder / runs_name).exists() or not (ROOT / folder / "files.f").exists():
            print(f"FAIL {folder}: no {runs_name} or files.f")
            return 1
        # A list such as runs.selftest is another set of runs, not a build
        configs = ["one"] + sorted(path.name[len(runs_name) + 1:]
                                   for path in (ROOT / folder).glob(f"{runs_name}.*")
                                   if re.fullmatch(re.escape(runs_name) + r"\.\w+", path.name)
                                   and (ROOT / "rtl" / f"tak_{path.name[len(runs_name) + 1:]}.f").exists())
        if arguments.builds:
            configs = [config for config in configs if config in arguments.builds.split(",")]
        for config in configs:
            name = Path(folder).name
            label = name if config == "one" else f"{name}.{config}"
            benches.append(Testbench(pool, times, runtime, folder, config, ROOT, build / label, "test",
                                     run_timeout, runs_name=runs_name))

    if arguments.coverage:
        steps.append(add_coverage(pool, benches, build, known))

    mutants = None
    if arguments.mutants:
        mutants = mutant_rows.Mutants(pool, times, runtime, build / "mutants", Testbench, Job)
        if not mutants.rows:
            print("no mutant is enabled")
            return 1

    for job in pool.jobs:
        if job.kind in ("run", "post") and job.group == "test":
            job.on_finish.append(lambda job: report_run(job, known))
    for job in steps:
        job.on_finish.append(report_step)

    signal.signal(signal.SIGINT, lambda number, frame: setattr(pool, "stopping", True))
    try:
        pool.run()
    finally:
        for job in pool.running:
            pool.kill(job)

    # Verdicts
    failures = []
    passed_count = 0
    known_count = 0
    for job in steps:
        if job.ok:
            passed_count += 1
        else:
            failures.append(job.name)
    for bench in benches:
        broken = bench.build_failed()
        if broken is not None:
            print(f"BUILD FAILED {bench.label} (see {broken.log})")
            if broken.log:
                print(tail(broken.log, 20))
            failures.append(f"{bench.label}:build")
            continue
        for job in bench.runs + ([bench.post] if bench.post else []):
            verdict = run_verdict(job, known)
            if verdict == "PASS":
                passed_count += 1
            elif verdict == "KNOWN FAIL":
                known_count += 1
            else:
                failures.append(job.name)

    report_times(pool, known)

    if mutants is not None:
        mutant_ok = mutants.summary()
        if mutant_ok:
            passed_count += 1
        else:
            failures.append("mutants")

    report_cpu(pool, build, now() - start, slots)

    Times.save(times, pool.jobs, build / "run_times.tsv")
    if arguments.save_times:
        Times.save(times, pool.jobs, ROOT / "dv" / "run_times.tsv")

    print(f"known failures: {known_count}")
    if failures:
        print("failed: " + " ".join(failures))
    print(f"{passed_count} passed, {len(failures)} failed")
    return 0 if not failures else 1


def report_times(pool, known):
    print()
    print("wall and CPU time (user plus system) per run, longest first:")
    runs = [job for job in pool.jobs if job.group == "test" and job.kind in ("run", "post")]
    for job in sorted(runs, key=lambda job: -job.seconds):
        print(f"  {job.seconds:8.1f} s {job.cpu:8.1f} s CPU  {run_verdict(job, known):10}  {job.name}")
    builds = [job for job in pool.jobs if job.group == "test" and job.kind in ("verilate", "compile")]
    for job in sorted(builds, key=lambda job: -job.seconds):
        print(f"  {job.seconds:8.1f} s {job.cpu:8.1f} s CPU  {'ok' if job.ok else 'FAILED':10}  {job.name}")


# Every job's CPU time comes from wait4, and the runner's own time from getrusage, so the total is
# the user plus system time of the whole command. The table in BUILD_DIR/run_cpu.tsv gives the
# same figures per job.
def report_cpu(pool, build, wall, slots):
    started = [job for job in pool.jobs if job.start is not None]
    lines = ["# job\tstep\tkind\twall s\tCPU s"]
    lines += [f"{job.name}\t{job.group}\t{job.kind}\t{job.seconds:.1f}\t{job.cpu:.1f}"
              for job in started]
    (build / "run_cpu.tsv").write_text("\n".join(lines) + "\n")
    print()
    for group in sorted({job.group for job in started}):
        members = [job for job in started if job.group == group]
        span = max(job.end for job in members) - min(job.start for job in members)
        cpu = sum(job.cpu for job in members)
        kinds = ", ".join(f"{kind} {sum(job.cpu for job in members if job.kind == kind):.0f} s"
                          for kind in sorted({job.kind for job in members}))
        print(f"step {group}: {span:.0f} s wall, {cpu:.0f} s CPU ({kinds})")
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    total = children.ru_utime + children.ru_stime + own_cpu()
    print(f"total wall time {wall:.0f} s on {slots} slots")
    print(f"total CPU time {total:.0f} s ({total / 60:.1f} core-minutes), user plus system of "
          f"the runner and every job")


def run_verdict(job, known):
    if job.state in ("skipped", "cancelled", "waiting"):
        return "NOT RUN"
    if job.rc == 0 and passed(job.log):
        return "PASS"
    if job.name in known:
        return "KNOWN FAIL"
    return "FAIL"


def report_run(job, known):
    verdict = run_verdict(job, known)
    if verdict == "PASS":
        print(f"PASS {job.name} ({job.seconds:.0f}s)", flush=True)
    elif verdict == "KNOWN FAIL":
        print(f"KNOWN FAIL {job.name} (rc {job.rc}, listed in dv/known_failures)", flush=True)
    elif verdict == "FAIL":
        reason = "wall-clock time-out" if job.timed_out else f"rc {job.rc}"
        print(f"FAIL {job.name} ({reason}, {job.seconds:.0f}s, see {job.log})\n{tail(job.log)}",
              flush=True)


def report_step(job):
    if job.ok:
        print(f"PASS {job.name} ({job.seconds:.0f}s)", flush=True)
    else:
        print(f"FAIL {job.name} (rc {job.rc}, see {job.log})\n{tail(job.log, 20)}", flush=True)


if __name__ == "__main__":
    signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(143))
    sys.exit(main())
