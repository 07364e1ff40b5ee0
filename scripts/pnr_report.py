#!/usr/bin/env python3
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")


def metrics(log_dir, stem):
    path = log_dir / f"{stem}.json"
    if not path.is_file():
        raise ValueError(f"{path} is missing")
    return json.loads(path.read_text())


def metric(values, key):
    if key not in values:
        raise ValueError(f"metric {key} is missing")
    return values[key]


def run_cost(run):
    path = run / "time.txt"
    if not path.is_file():
        raise ValueError(f"{path} is missing")
    text = path.read_text()
    elapsed = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not elapsed or not memory:
        raise ValueError(f"{path} has no run time or peak memory")
    return elapsed[1].split(".")[0], int(memory[1]) / 1e6


def figures(run):
    logs = list(run.glob("logs/asap7/*/base"))
    reports = list(run.glob("reports/asap7/*/base"))
    if len(logs) != 1 or len(reports) != 1:
        raise ValueError(f"no single flow variant under {run}")
    finish = metrics(logs[0], "6_report")
    route = metrics(logs[0], "5_2_route")

    summary = reports[0] / "final_timing_summary.txt"
    if not summary.is_file():
        raise ValueError(f"{summary} is missing")
    text = summary.read_text()
    slacks = {}
    for corner in CORNERS:
        found = re.search(rf"^{corner}\s+setup WNS (\S+) ps, TNS (\S+) ps, hold WNS (\S+) ps",
                          text, re.M)
        if not found:
            raise ValueError(f"{summary} has no line for corner {corner}")
        slacks[corner] = (float(found[1]), float(found[3]))
    found = re.search(r"^unrouted nets (\d+)$", text, re.M)
    if not found:
        raise ValueError(f"{summary} has no unrouted net count")

    elapsed, memory = run_cost(run)
    return {
        "elapsed": elapsed,
        "memory": memory,
        "cells": int(metric(finish, "finish__design__instance__count__stdcell")),
        "macros": int(metric(finish, "finish__design__instance__count__macros")),
        "area": float(metric(finish, "finish__design__instance__area")),
        "utilization": float(metric(finish, "finish__design__instance__utilization")),
        "slacks": slacks,
        "drc": int(metric(route, "detailedroute__route__drc_errors")),
        "unrouted": int(found[1]),
    }


def main():
    runs = [pathlib.Path(argument) for argument in sys.argv[1:]]
    if not runs:
        sys.exit("usage: pnr_report.py RUN_DIR ...")

    header = ["block", "cells", "macros", "area um2", "util"]
    header += [f"{corner} {kind}" for corner in CORNERS for kind in ("setup", "hold")]
    header += ["DRC", "unrouted", "time", "GB", "result"]
    print("  ".join(f"{name:>10}" for name in header))

    failed = 0
    for run in runs:
        try:
            values = figures(run)
        except (ValueError, json.JSONDecodeError) as error:
            print(f"{run.name:>10}  error: {error}")
            failed += 1
            continue
        clean = (values["drc"] == 0 and values["unrouted"] == 0
                 and all(setup >= 0 and hold >= 0 for setup, hold in values["slacks"].values()))
        row = [run.name, values["cells"], values["macros"], f"{values['area']:.0f}",
               f"{values['utilization']:.2f}"]
        for corner in CORNERS:
            row += [f"{slack:.1f}" for slack in values["slacks"][corner]]
        row += [values["drc"], values["unrouted"], values["elapsed"], f"{values['memory']:.1f}",
                "pass" if clean else "FAIL"]
        print("  ".join(f"{str(field):>10}" for field in row))
        failed += not clean

    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
