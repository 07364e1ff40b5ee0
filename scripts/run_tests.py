#!/usr/bin/env python3
import argparse
import concurrent.futures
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

# BUILD ESTIMATES
# Seconds of Verilator and CPU seconds of C++ per build, used until
# build/tests/times.tsv holds measured times, and the peak GB of Verilator
# and of one compile job. The full-size models hold the whole window and all
# engines and are ten times the size of the rest.
ESTIMATES = {
    "full": (600.0, 3000.0, 3.5, 1.0),
    "reduced": (150.0, 600.0, 1.0, 1.0),
    "unit": (30.0, 60.0, 0.5, 0.5),
}

# Jobs up to this weight may start ahead of a job that waits for room
SHORT_SECONDS = 120.0

# A phase shorter than this found its outputs up to date, so its time is not kept
NO_WORK_SECONDS = 5.0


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


def available_memory_gb():
    for line in pathlib.Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 2**20
    return os.sysconf("SC_PAGE_SIZE") * os.sysconf("SC_PHYS_PAGES") / 2**30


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
    return folder, f"{match.group(1)} verilate{tail}", f"{match.group(1)} build{tail}"


def build_class(command):
    whole = "dv/tb/" in command or "dv/unit/decoder" in command
    if whole and "N=128" in command:
        return "full"
    return "reduced" if whole else "unit"


# Returns the failure reason, the wall time and the CPU time of the command
# and everything it started
def execute(command, log_path, timeout, environment, mode="w"):
    start = time.monotonic()
    with open(log_path, mode) as log:
        process = subprocess.Popen(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True,
                                   env=environment)
        timed_out = threading.Event()

        # Kill the whole group so no build or simulator is left behind
        def kill():
            timed_out.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, kill)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
    seconds = time.monotonic() - start
    if timed_out.is_set():
        reason = f"timed out after {timeout} s"
    elif process.returncode:
        reason = f"exit status {process.returncode} after {seconds:.0f} s"
    else:
        reason = ""
    return reason, seconds, usage.ru_utime + usage.ru_stime


# SCHEDULER
# Every job holds some cores and some memory while it runs. Jobs start in
# order of weight, the longest chain of work behind them. Only short jobs may
# go past one that waits for room, so a waiting compile gets its cores within
# a few test runs. A job larger than the machine runs alone.
class Scheduler:
    def __init__(self, cores, memory_gb):
        self.cores = cores
        self.memory_gb = memory_gb
        self.free_cores = cores
        self.free_memory = memory_gb
        self.running = 0
        self.queue = []
        self.order = 0
        self.condition = threading.Condition()
        self.threads = []

    def submit(self, weight, job, cores=1, memory_gb=0.0):
        with self.condition:
            self.queue.append((-weight, self.order, cores, memory_gb, job))
            self.order += 1
            self.queue.sort(key=lambda entry: entry[:2])
            self.condition.notify_all()

    def fits(self, cores, memory_gb):
        if self.running == 0:
            return True
        return cores <= self.free_cores and memory_gb <= self.free_memory

    def take(self):
        blocked = False
        for entry in self.queue:
            weight, _, cores, memory_gb, _ = entry
            if blocked and -weight > SHORT_SECONDS:
                continue
            if self.fits(cores, memory_gb):
                self.queue.remove(entry)
                return entry
            blocked = True
        return None

    def start(self, entry):
        _, _, cores, memory_gb, job = entry
        self.running += 1
        self.free_cores -= cores
        self.free_memory -= memory_gb

        def body():
            try:
                job()
            finally:
                with self.condition:
                    self.running -= 1
                    self.free_cores += cores
                    self.free_memory += memory_gb
                    self.condition.notify_all()

        thread = threading.Thread(target=body)
        self.threads.append(thread)
        thread.start()

    def run(self):
        with self.condition:
            while self.queue or self.running:
                entry = self.take()
                if entry is None:
                    self.condition.wait()
                    continue
                self.start(entry)
        for thread in self.threads:
            thread.join()


def main():
    cores = len(os.sched_getaffinity(0))
    parser = argparse.ArgumentParser()
    parser.add_argument("test_list")
    parser.add_argument("--jobs", type=int, default=0, help="cores to use, 0 for every core")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test run")
    parser.add_argument("--build-timeout", type=int, default=5400, help="seconds per build step")
    parser.add_argument("--memory", type=float, default=0.0,
                        help="GB to use, 0 for what is available less 2 GB")
    parser.add_argument("--only", default="", help="space-separated test names")
    parser.add_argument("--skip", default="", help="space-separated test names to leave out")
    parser.add_argument("--coverage-dir", default="build/coverage/data")
    arguments = parser.parse_args()
    jobs = arguments.jobs or cores
    memory_gb = arguments.memory or max(2.0, available_memory_gb() - 2.0)

    tests = read_list(arguments.test_list)
    if arguments.only:
        wanted = arguments.only.split()
        unknown = set(wanted) - {test["name"] for test in tests}
        if unknown:
            sys.exit(f"unknown tests: {' '.join(sorted(unknown))}")
        tests = [test for test in tests if test["name"] in wanted]
    skipped = [test["name"] for test in tests if test["name"] in arguments.skip.split()]
    if skipped:
        print(f"left out: {' '.join(skipped)}", flush=True)
    tests = [test for test in tests if test["name"] not in skipped]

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
            folder, verilate, command = test["build"]
            builds.setdefault(folder, {"verilate": verilate, "command": command, "tests": [],
                                       "name": pathlib.Path(folder).name,
                                       "class": build_class(command)})["tests"].append(test)

    def run_seconds(test):
        return times.get("run " + test["name"], 10.0)

    # A full-size compile takes half the cores and any other compile two.
    # Verilator of a full-size model keeps two threads busy.
    def compile_jobs(build):
        wanted = max(2, jobs // 2) if build["class"] == "full" else 2
        return min(wanted, jobs)

    def estimate(build):
        verilate, compile_cpu, verilate_memory, job_memory = ESTIMATES[build["class"]]
        verilate = times.get("verilate " + build["name"], verilate)
        compile_cpu = times.get("compile " + build["name"], compile_cpu)
        return verilate, compile_cpu, verilate_memory, job_memory

    results = []
    results_lock = threading.Lock()
    scheduler = Scheduler(jobs, memory_gb)
    environment = dict(os.environ)

    def finish(test, reason, seconds, build_seconds=None):
        with results_lock:
            results.append((test, reason, seconds, build_seconds))
        if test["known"]:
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
            reason, seconds, _ = execute(test["command"], LOG_DIR / f"{test['name']}.log",
                                      arguments.timeout, dict(environment, COVERAGE_FILE=str(database)))
            if not reason:
                with times_lock:
                    times["run " + test["name"]] = seconds
            finish(test, reason, seconds, build_seconds)
        return job

    def fail_build(build, reason, seconds, log_path):
        for test in build["tests"]:
            (LOG_DIR / f"{test['name']}.log").write_text(
                f"build failed, {reason}, log {log_path}\n" + log_path.read_text(errors="replace"))
            finish(test, f"build {reason}", seconds)

    # Each build is a Verilator step and a compile step, and its runs are
    # released as soon as the compile ends
    def compile_job(build, verilate_seconds):
        jobs_here = compile_jobs(build)

        def job():
            log_path = LOG_DIR / f"build_{build['name']}.log"
            reason, seconds, cpu = execute(build["command"], log_path, arguments.build_timeout,
                                           dict(environment, VERILATOR_JOBS=str(jobs_here)),
                                           mode="a")
            total = verilate_seconds + seconds
            print(f"{'BUILT' if not reason else 'BUILD FAILED'} {build['name']} "
                  f"(Verilator {verilate_seconds:.0f} s, C++ {seconds:.0f} s on {jobs_here} jobs "
                  f"and {cpu:.0f} CPU s)", flush=True)
            if reason:
                fail_build(build, reason, total, log_path)
                return
            if seconds > NO_WORK_SECONDS:
                with times_lock:
                    times["compile " + build["name"]] = cpu
            for test in build["tests"]:
                scheduler.submit(run_seconds(test), run_job(test, total), 1,
                                 1.0 if build["class"] == "full" else 0.2)
        return job, jobs_here

    def verilate_job(build):
        def job():
            log_path = LOG_DIR / f"build_{build['name']}.log"
            reason, seconds, _ = execute(build["verilate"], log_path, arguments.build_timeout,
                                         environment)
            if reason:
                print(f"BUILD FAILED {build['name']} (Verilator, {reason})", flush=True)
                fail_build(build, reason, seconds, log_path)
                return
            if seconds > NO_WORK_SECONDS:
                with times_lock:
                    times["verilate " + build["name"]] = seconds
            _, compile_cpu, _, job_memory = estimate(build)
            job_after, jobs_here = compile_job(build, seconds)
            tail = max(run_seconds(test) for test in build["tests"])
            scheduler.submit(compile_cpu / jobs_here + tail, job_after, jobs_here,
                             job_memory * jobs_here)
        return job

    for build in builds.values():
        verilate, compile_cpu, verilate_memory, _ = estimate(build)
        tail = max(run_seconds(test) for test in build["tests"])
        weight = verilate + compile_cpu / compile_jobs(build) + tail
        scheduler.submit(weight, verilate_job(build), 2 if build["class"] == "full" else 1,
                         verilate_memory)
    for test in tests:
        if not test["build"]:
            scheduler.submit(run_seconds(test), run_job(test))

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
    print(f"{len(results)} tests on {jobs} cores and {memory_gb:.0f} GB in {time.monotonic() - start:.0f} s")
    if passed + failed == 0:
        print("no test ran")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
