#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import signal
import subprocess
import sys
import time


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
        tests.append((fields[0], fields[1], fields[2] if len(fields) == 3 else ""))
    return tests


def run(test, timeout, log_dir):
    name, command, _ = test
    log_path = log_dir / f"{name}.log"
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
            seconds = time.monotonic() - start
            reason = "" if status == 0 else f"exit status {status} after {seconds:.0f} s"
        except subprocess.TimeoutExpired:
            # Kill the whole group so no build or simulator is left behind
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            reason = f"timed out after {timeout} s"
    return test, reason, time.monotonic() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test_list")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="", help="space-separated test names")
    arguments = parser.parse_args()

    tests = read_list(arguments.test_list)
    if arguments.only:
        wanted = arguments.only.split()
        unknown = set(wanted) - {test[0] for test in tests}
        if unknown:
            sys.exit(f"unknown tests: {' '.join(sorted(unknown))}")
        tests = [test for test in tests if test[0] in wanted]

    log_dir = pathlib.Path("build/tests")
    log_dir.mkdir(parents=True, exist_ok=True)

    passed = 0
    failed = 0
    known_lines = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(run, test, arguments.timeout, log_dir) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            (name, _, known), reason, seconds, log_path = future.result()
            if known:
                outcome = f"still fails, {reason}" if reason else "now passes"
                known_lines.append(f"KNOWN {name}: {outcome} ({known})")
            elif reason:
                failed += 1
                print(f"FAIL {name}: {reason}, log {log_path}", flush=True)
                for line in log_path.read_text(errors="replace").splitlines()[-15:]:
                    print(f"    {line}", flush=True)
            else:
                passed += 1
                print(f"PASS {name} ({seconds:.0f} s)", flush=True)

    for line in sorted(known_lines):
        print(line)
    if passed + failed == 0:
        print("no test ran")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
