#!/usr/bin/env python3
import math
import re
import subprocess
import sys

CORES = 4
MARKER_ID_BITS = 16            # ID columns 0 to 3 of the marker words and their check bits
RUN_FAILURE = 1e-3             # chance that the bound is missed on a correct design


def inner_level_error(es_n0_db):
    """Sign error of a 16QAM overhead bit, which sits on the inner level 32."""
    sigma = math.sqrt(10240.0 / (2.0 * 10.0 ** (es_n0_db / 10.0)))
    return 0.5 * math.erfc(32.0 / sigma / math.sqrt(2.0))


def frames_in_lock_bound(counted, persist):
    """Fewest frames in lock after which all four lanes have counted persist
    markers, except with probability RUN_FAILURE."""
    frames = persist
    while True:
        short = sum(math.comb(frames, k) * counted ** k * (1.0 - counted) ** (frames - k)
                    for k in range(persist))
        if CORES * short < RUN_FAILURE:
            return frames
        frames += 1


def read_case(path):
    settings = {"id_persist": 3}
    with open(path) as case:
        for line in case:
            fields = line.split("#")[0].split()
            if len(fields) >= 2:
                settings[fields[0]] = fields[1]
    return settings


def main():
    if len(sys.argv) != 3:
        print("usage: check_core_id.py MODEL CASE")
        return 2
    model, case_path = sys.argv[1:]
    settings = read_case(case_path)
    es_n0_db = float(settings["es_n0_db"])
    persist = max(1, int(settings["id_persist"]))

    # Bound from the core-ID rule
    error = inner_level_error(es_n0_db)
    counted = (1.0 - error) ** MARKER_ID_BITS
    lock_frames = frames_in_lock_bound(counted, persist)

    # A lane locks on a frame L, the first frame read is L+1 or later, and a lane
    # is served from the frame whose marker completes its ID, at the latest
    # L + lock_frames - 1. So at most lock_frames - 2 frames lack a lane.
    bound = lock_frames - 2

    trace = subprocess.run([model, "trace", case_path], capture_output=True, text=True)
    if trace.returncode != 0:
        print(trace.stdout + trace.stderr)
        print("FAIL: the model run failed")
        return 1
    reads = re.findall(r"read \d+: frame (\d+) at \d+, lanes (-?\d+) (-?\d+) (-?\d+) (-?\d+)",
                       trace.stdout)
    missing = 0
    for read in reads:
        if all(int(lane) >= 0 for lane in read[1:]):
            break
        missing += 1
    else:
        print(f"FAIL: {len(reads)} frames read and some core ID never accepted")
        return 1

    print(f"sign error {error:.2e}, ID columns right in {counted:.1%} of markers, "
          f"every ID within {lock_frames} frames in lock")
    print(f"{missing} frames read before every logical lane was served, bound {bound}")
    if missing > bound:
        print("FAIL: core IDs accepted later than the bound")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
