#!/usr/bin/env python3
import argparse
import concurrent.futures
import heapq
import os
import pathlib
import re
import signal
import subprocess
import sys
import threading
import time

LOG_DIR = pathlib.Path("build/tests")
TIMES_FILE = LOG_DIR / "times.tsv"
RESULTS_FILE = LOG_DIR / "results.tsv"
RUN_WORD = re.compile(r"^(make\s.*?)\srun(\s.*)?$")


def read_list(path):
    tests = []
    names = set()
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) not in (2, 3) or not fields[0] or not fields[1]:
            sys.exit(f"{path}:{number}: expected 'name | command | known issue'")
        if fields[0] in names:
            sys.exit(f"{path}:{number}: test {fields[0]} is listed twice")
        names.add(fields[0])
        tests.append({"name": fields[0], "command": fields[1],
                      "known": fields[2] if len(fields) == 3 else ""})
    return tests


def read_times():
    times = {}
    if TIMES_FILE.exists():
        for line in TIMES_FILE.read_text().splitlines():
            key, _, seconds = line.rpartition("\t")
            try:
                times[key] = float(seconds)
            except ValueError:
                pass
    return times


def write_times(times):
    TIMES_FILE.write_text("".join(f"{key}\t{seconds:.1f}\n" for key, seconds in sorted(times.items())))


# Outcomes of earlier runs are kept, so make coverage knows the state of every
# test after a partial run
def write_results(results):
    outcomes = {}
    if RESULTS_FILE.exists():
        for line in RESULTS_FILE.read_text().splitlines():
            name, _, outcome = line.partition("\t")
            outcomes[name] = outcome
    for test, reason, _, _ in results:
        outcomes[test["name"]] = "FAIL" if reason else "PASS"
    RESULTS_FILE.write_text("".join(f"{name}\t{outcome}\n" for name, outcome in sorted(outcomes.items())))


# A test run as 'make ... run ...' has a Verilator build, which several tests
# can share. Its folder, printed by the build-dir target, names the build.
def build_of(command):
    match = RUN_WORD.match(command)
    if not match:
        return None
    tail = match.group(2) or ""
    result = subprocess.run(f"{match.group(1)} build-dir{tail}", shell=True, capture_output=True,
                            text=True, stdin=subprocess.DEVNULL)
    folder = result.stdout.strip().splitlines()[-1] if result.stdout.strip() else ""
    if result.returncode != 0 or not folder:
        return None
    return folder, f"{match.group(1)} build{tail}"


def execute(command, log_path, timeout, environment, mode="w"):
    start = time.monotonic()
    with open(log_path, mode) as log:
        log.flush()
        process = subprocess.Popen(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True,
                                   env=environment)
        try:
            status = process.wait(timeout=timeout)
            seconds = time.monotonic() - start
            reason = "" if status == 0 else f"exit status {status} after {seconds:.0f} s"
        except subprocess.TimeoutExpired:
            # Kill the whole group so no build or simulator is left behind
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            reason = f"timed out after {timeout} s"
    return reason, time.monotonic() - start


# SCHEDULER
# Workers take the longest known job first. Builds go ahead of runs of equal
# weight, and a build releases the runs that use it when it ends.
class Scheduler:
    def __init__(self, jobs, build_limit):
        self.jobs = jobs
        self.build_limit = build_limit
        self.building = 0
        self.queue = []
        self.pending = 0
        self.order = 0
        self.condition = threading.Condition()

    def submit(self, weight, job, is_build=False):
        with self.condition:
            heapq.heappush(self.queue, (-weight, self.order, is_build, job))
            self.order += 1
            self.pending += 1
            self.condition.notify()

    # The first job in order that fits, where a build fits only below the limit
    def take(self):
        for index, (_, _, is_build, job) in enumerate(sorted(self.queue)):
            if not is_build or self.building < self.build_limit:
                entry = sorted(self.queue)[index]
                self.queue.remove(entry)
                heapq.heapify(self.queue)
                self.building += is_build
                return is_build, job
        return None

    def worker(self):
        while True:
            with self.condition:
                taken = self.take()
                while taken is None and self.pending:
                    self.condition.wait()
                    taken = self.take()
                if taken is None:
                    return
                is_build, job = taken
            try:
                job()
            finally:
                with self.condition:
                    self.pending -= 1
                    self.building -= is_build
                    self.condition.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.worker) for _ in range(self.jobs)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


def main():
    cores = len(os.sched_getaffinity(0))
    parser = argparse.ArgumentParser()
    parser.add_argument("test_list")
    parser.add_argument("--jobs", type=int, default=0, help="parallel jobs, 0 for one per core")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test run")
    parser.add_argument("--build-timeout", type=int, default=3600, help="seconds per build")
    parser.add_argument("--only", default="", help="space-separated test names")
    parser.add_argument("--coverage-dir", default="build/coverage/data")
    arguments = parser.parse_args()
    jobs = arguments.jobs or cores

    # A compile job of a full-size model peaks near 3 GB, so builds run with
    # two compile jobs each, at most half the cores and one per 7 GB at a time
    os.environ.setdefault("VERILATOR_JOBS", "2")
    memory_gb = os.sysconf("SC_PAGE_SIZE") * os.sysconf("SC_PHYS_PAGES") // 2**30
    build_limit = max(1, min(cores // 2, memory_gb // 7))

    tests = read_list(arguments.test_list)
    if arguments.only:
        wanted = arguments.only.split()
        unknown = set(wanted) - {test["name"] for test in tests}
        if unknown:
            sys.exit(f"unknown tests: {' '.join(sorted(unknown))}")
        tests = [test for test in tests if test["name"] in wanted]

    LOG_DIR.mkdir(parents=True, exist_ok=True)
    coverage_dir = pathlib.Path(arguments.coverage_dir).resolve()
    coverage_dir.mkdir(parents=True, exist_ok=True)
    times = read_times()
    times_lock = threading.Lock()

    # BUILDS
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for test, build in zip(tests, pool.map(lambda test: build_of(test["command"]), tests)):
            test["build"] = build
    builds = {}
    for test in tests:
        if test["build"]:
            folder, command = test["build"]
            builds.setdefault(folder, {"command": command, "tests": []})["tests"].append(test)

    # Without earlier times the full-size builds go first, led by the top level
    # and the decoder, which hold the whole window and all engines
    def build_weight(folder, command):
        key = "build " + pathlib.Path(folder).name
        if key in times:
            return times[key]
        whole = "dv/tb/" in command or "dv/unit/decoder" in command
        return 1000.0 * ("N=128" in command) + 500.0 * whole + 100.0 * ("dv/tb/" in command)

    def run_weight(test):
        return times.get("run " + test["name"], 0.0)

    results = []
    results_lock = threading.Lock()
    scheduler = Scheduler(jobs, build_limit)

    def finish(test, reason, seconds, build_seconds=None):
        with results_lock:
            results.append((test, reason, seconds, build_seconds))
        known = test["known"]
        if known:
            return
        if reason:
            print(f"FAIL {test['name']}: {reason}, log {LOG_DIR / (test['name'] + '.log')}", flush=True)
            lines = (LOG_DIR / f"{test['name']}.log").read_text(errors="replace").splitlines()
            for line in lines[-15:]:
                print(f"    {line}", flush=True)
        else:
            print(f"PASS {test['name']} ({seconds:.0f} s)", flush=True)

    def run_job(test, build_seconds=None):
        def job():
            database = coverage_dir / f"{test['name']}.dat"
            database.unlink(missing_ok=True)
            environment = dict(os.environ, COVERAGE_FILE=str(database))
            reason, seconds = execute(test["command"], LOG_DIR / f"{test['name']}.log",
                                      arguments.timeout, environment)
            if not reason:
                with times_lock:
                    times["run " + test["name"]] = seconds
            finish(test, reason, seconds, build_seconds)
        return job

    def build_job(folder, build):
        def job():
            name = pathlib.Path(folder).name
            log_path = LOG_DIR / f"build_{name}.log"
            reason, seconds = execute(build["command"], log_path, arguments.build_timeout,
                                      dict(os.environ))
            print(f"{'BUILT' if not reason else 'BUILD FAILED'} {name} ({seconds:.0f} s)", flush=True)
            if reason:
                for test in build["tests"]:
                    (LOG_DIR / f"{test['name']}.log").write_text(
                        f"build failed, {reason}, log {log_path}\n" + log_path.read_text(errors="replace"))
                    finish(test, f"build {reason}", seconds)
                return
            with times_lock:
                times["build " + name] = seconds
            for test in build["tests"]:
                scheduler.submit(run_weight(test), run_job(test, seconds))
        return job

    for folder, build in builds.items():
        scheduler.submit(build_weight(folder, build["command"]), build_job(folder, build), True)
    for test in tests:
        if not test["build"]:
            scheduler.submit(run_weight(test), run_job(test))

    start = time.monotonic()
    scheduler.run()
    write_times(times)

    # SUMMARY
    # A test that left no result, because its job broke, counts as failed
    finished = {id(test) for test, _, _, _ in results}
    for test in tests:
        if id(test) not in finished:
            results.append((test, "no result", 0.0, None))
            print(f"FAIL {test['name']}: no result")
    write_results(results)
    passed = sum(1 for test, reason, _, _ in results if not test["known"] and not reason)
    failed = sum(1 for test, reason, _, _ in results if not test["known"] and reason)
    for test, reason, _, _ in sorted(results, key=lambda result: result[0]["name"]):
        if test["known"]:
            outcome = f"still fails, {reason}" if reason else "now passes"
            print(f"KNOWN {test['name']}: {outcome} ({test['known']})")

    print("slowest runs:")
    for test, _, seconds, build_seconds in sorted(results, key=lambda result: -result[2])[:15]:
        built = f", build {build_seconds:.0f} s" if build_seconds is not None else ""
        print(f"  {test['name']:32} {seconds:6.0f} s{built}")
    print(f"{len(results)} tests on {jobs} jobs in {time.monotonic() - start:.0f} s")
    if passed + failed == 0:
        print("no test ran")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
