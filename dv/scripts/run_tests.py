#!/usr/bin/env python3
# Regression scheduler

import glob
import os
import re
import shlex
import subprocess
import sys
import threading
import time

TIMES_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "run_times.txt")
DEFAULT_BUILD_TIME = 120
DEFAULT_RUN_TIME = 60
TOP_LIMIT = 1800
UNIT_LIMIT = 900
FAILED_PATTERN = re.compile(r"TEST FAILED|%Error|%Fatal")

lock = threading.Lock()


def say(text):
    with lock:
        print(text, flush=True)


def read_times():
    times = {}
    if os.path.exists(TIMES_FILE):
        with open(TIMES_FILE) as handle:
            for line in handle:
                words = line.split("#")[0].split()
                if len(words) == 2:
                    times[words[0]] = float(words[1])
    return times


class Job:
    def __init__(self, name, cost, build=None):
        self.name = name
        self.cost = cost
        self.build = build
        self.runs = []
        self.done = False
        self.ok = False
        self.reason = ""

    def priority(self):
        # A build ranks by the work it unlocks, so builds start ahead of the runs they feed
        return self.cost + sum(run.cost for run in self.runs)


class Build(Job):
    def __init__(self, name, cost, directory, flags, file_list, module):
        super().__init__(name, cost)
        self.directory = directory
        self.flags = flags
        self.file_list = file_list
        self.module = module

    def execute(self, jobs_per_build):
        os.makedirs(self.directory, exist_ok=True)
        log = os.path.join(self.directory, "build.log")

        # Expand the source patterns of the flags, failing on one that matches nothing
        words = []
        for word in self.flags:
            if word.endswith(".sv") and any(c in word for c in "*?["):
                matches = sorted(glob.glob(word))
                if not matches:
                    self.reason = f"source {word} is missing"
                    return
                words += matches
            elif word.endswith(".sv") and not os.path.isfile(word):
                self.reason = f"source {word} is missing"
                return
            else:
                words.append(word)

        say(f"== {self.name}: build")
        begin = time.time()
        command = ["verilator", "-j", str(jobs_per_build), *words, "-f", self.file_list,
                   "--top-module", self.module, "-Mdir", self.directory]
        with open(log, "w") as output:
            status = subprocess.call(command, stdout=output, stderr=subprocess.STDOUT)
        if status != 0:
            with open(log, errors="replace") as handle:
                say("".join(handle.readlines()[-30:]).rstrip())
            self.reason = f"build error, see {log}"
            return
        self.ok = True
        say(f"== {self.name}: built in {time.time() - begin:.0f} s")


class Run(Job):
    def __init__(self, name, cost, build, binary, log, result, arguments, limit, show_perf):
        super().__init__(name, cost, build)
        self.binary = binary
        self.log = log
        self.result = result
        self.arguments = arguments
        self.limit = limit
        self.show_perf = show_perf

    def record(self, verdict):
        with open(self.result, "w") as handle:
            handle.write(verdict + "\n")

    def execute(self, jobs_per_build):
        if not self.build.ok:
            self.record(f"FAIL {self.build.reason}")
            say(f"== {self.name}: FAIL ({self.build.reason})")
            return

        say(f"== {self.name}: run")
        begin = time.time()
        with open(self.log, "w") as output:
            try:
                status = subprocess.call(["timeout", str(self.limit), self.binary, *self.arguments],
                                         stdout=output, stderr=subprocess.STDOUT)
            except OSError as error:
                output.write(f"%Error: could not start {self.binary}: {error}\n")
                status = 127
        seconds = time.time() - begin
        with open(self.log, errors="replace") as handle:
            text = handle.read()

        # Show the figures of a top-level run and the closing lines of a unit run
        lines = text.splitlines()
        if self.show_perf:
            shown = [line for line in lines if line.startswith("PERF")]
        else:
            shown = lines[-5:]
        if shown:
            say("\n".join(shown))

        # Judge the run from its exit status and its log
        if status == 0 and "TEST PASSED" in text and not FAILED_PATTERN.search(text):
            self.record("PASS")
            self.ok = True
            say(f"== {self.name}: PASS ({seconds:.0f} s)")
        elif status == 124:
            self.record(f"FAIL timeout, see {self.log}")
            say(f"== {self.name}: FAIL (wall-clock time-out, log {self.log})")
        else:
            self.record(f"FAIL exit {status}, see {self.log}")
            if self.show_perf:
                say("\n".join(lines[-10:]))
            say(f"== {self.name}: FAIL (exit {status} after {seconds:.0f} s, log {self.log})")


def plan(build_dir, names, times):
    sim_flags = shlex.split(os.environ.get("SIM_FLAGS", ""))
    top_flags = shlex.split(os.environ.get("TOP_FLAGS", ""))
    macro_flags = shlex.split(os.environ.get("MACRO_FLAGS", ""))
    run_flags = shlex.split(os.environ.get("RUN_FLAGS", ""))
    corpus = f"+corpus={build_dir}/corpus"
    coverage = f"{build_dir}/coverage/data"
    builds = {}
    runs = []

    def build_of(kind, unit=None):
        key = f"unit:{unit}" if kind == "unit" else kind
        if key not in builds:
            cost = times.get(f"build:{key}", DEFAULT_BUILD_TIME)
            if kind == "unit":
                extra = shlex.split(os.environ.get(f"UNIT_FLAGS_{unit}", ""))
                builds[key] = Build(f"unit {unit}", cost, f"{build_dir}/unit/{unit}",
                                    sim_flags + extra, f"dv/unit/{unit}/files.f", f"tb_{unit}")
            else:
                flags = top_flags + (macro_flags if kind == "top_macro" else [])
                builds[key] = Build(kind, cost, f"{build_dir}/{kind}", flags, "dv/tb/files.f",
                                    "tb_top")
        return builds[key]

    for name in names:
        parts = name.split(":")
        if parts[0] == "unit" and len(parts) == 2:
            unit = parts[1]
            build = build_of("unit", unit)
            run = Run(f"unit {unit}", times.get(name, DEFAULT_RUN_TIME), build,
                      f"{build.directory}/Vtb_{unit}", f"{build.directory}/run.log",
                      f"{build_dir}/results/unit.{unit}",
                      run_flags + [corpus, f"+verilator+coverage+file+{coverage}/unit_{unit}.dat"],
                      UNIT_LIMIT, False)
        elif parts[0] in ("top", "top_macro") and len(parts) == 3:
            kind, test, seed = parts
            build = build_of(kind)
            run = Run(f"{kind} {test}.{seed}", times.get(name, DEFAULT_RUN_TIME), build,
                      f"{build.directory}/Vtb_top", f"{build.directory}/{test}.{seed}.log",
                      f"{build_dir}/results/{kind}.{test}.{seed}",
                      run_flags + [f"+TEST={test}", f"+SEED={seed}", corpus,
                                   f"+verilator+coverage+file+{coverage}/{kind}_{test}_{seed}.dat"],
                      TOP_LIMIT, True)
        else:
            say(f"run_tests: unparsed job {name}")
            sys.exit(1)
        build.runs.append(run)
        runs.append(run)
    return list(builds.values()), runs


def main():
    if len(sys.argv) < 3:
        print("usage: run_tests.py <build dir> unit:<name> | top:<test>:<seed> | "
              "top_macro:<test>:<seed> ...")
        return 1
    build_dir = sys.argv[1]
    slots = int(os.environ.get("TEST_SLOTS") or len(os.sched_getaffinity(0)))
    os.makedirs(f"{build_dir}/results", exist_ok=True)
    os.makedirs(f"{build_dir}/coverage/data", exist_ok=True)
    times = read_times()
    builds, runs = plan(build_dir, sys.argv[2:], times)
    pending = builds + runs
    say(f"== tests: {len(builds)} builds and {len(runs)} runs on {slots} slots")

    # Start the cheapest build first when ccache is in use. Its Verilator runtime is then in the
    # cache before the larger builds reach theirs, so the runtime is compiled once.
    first = None
    if os.environ.get("OBJCACHE") and len(builds) > 1:
        first = min(builds, key=lambda build: build.cost)

    # Start the ready job of highest priority whenever a slot is free
    start = time.time()
    busy = []
    while pending or busy:
        for thread in [thread for thread in busy if not thread.is_alive()]:
            thread.join()
            busy.remove(thread)
        ready = [job for job in pending if job.build is None or job.build.done]
        ready.sort(key=lambda job: (job is first, job.priority()), reverse=True)
        while ready and len(busy) < slots:
            job = ready.pop(0)
            pending.remove(job)

            # Give a build the cores that no other job holds, so that a build alone at the
            # start or the end does not leave a core idle
            jobs_per_build = max(1, slots - len(busy)) if not ready and not busy else 1

            def work(job=job, jobs_per_build=jobs_per_build):
                try:
                    job.execute(jobs_per_build)
                finally:
                    job.done = True

            thread = threading.Thread(target=work)
            thread.start()
            busy.append(thread)
        time.sleep(0.2)

    passed = sum(run.ok for run in runs)
    say(f"== tests: {passed} of {len(runs)} runs passed in {time.time() - start:.0f} s")
    return 0 if passed == len(runs) else 1


if __name__ == "__main__":
    sys.exit(main())
