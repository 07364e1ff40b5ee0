#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import sys

TARGET = 90.0
BRANCH_COMMENTS = {"if", "else", "elsif", "case"}


def read_points(path):
    # Each line is C '<key><value>...' count, with keys and values separated
    # by the control characters 0x01 and 0x02
    points = []
    for line in pathlib.Path(path).read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


# A line naming a cover point excludes that point, with its reason. A line
# range names the text of its first line and, after " ... ", of its last line,
# and a folder names a text that each of its files holds. A waiver whose text
# is not in place waives nothing and fails the run, because the RTL has moved.
def read_waivers(path, excluded):
    waivers = []
    problems = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("|")
        where = parts[0].strip()
        reason = parts[-1].strip() if len(parts) > 1 else ""
        if not reason:
            sys.exit(f"{path}:{number}: a waiver needs a reason after its last '|'")
        if where.startswith("c_"):
            excluded[where] = reason
            continue

        name = f"{path}:{number} ({where})"
        code = "|".join(parts[1:-1]).strip()
        if not code:
            problems.append(f"waiver {name} names no code")
            continue
        file_name, _, lines = where.partition(":")
        if not lines:
            sources = [pathlib.Path(file_name)]
            if file_name.endswith("/"):
                sources = sorted(source for source in pathlib.Path(file_name).rglob("*")
                                 if source.suffix in (".v", ".sv"))
            if not sources or not all(source.is_file() for source in sources):
                problems.append(f"waiver {name} names no source file")
                continue
            lacking = [str(source) for source in sources if code not in source.read_text()]
            if lacking:
                problems.append(f"waiver {name}: '{code}' is not in {' '.join(lacking)}")
                continue
            waivers.append([file_name, 0, 10**9, 0])
            continue

        first, _, last = lines.partition("-")
        low = int(first)
        high = int(last) if last else low
        texts = [text.strip() for text in code.split(" ... ")]
        if len(texts) != (1 if low == high else 2):
            problems.append(f"waiver {name} needs the text of its first line"
                            + ("" if low == high else " and, after ' ... ', of its last line"))
            continue
        source = []
        if pathlib.Path(file_name).is_file():
            source = pathlib.Path(file_name).read_text().splitlines()
        moved = False
        for line_number, text in zip((low, high), texts):
            if line_number > len(source) or text not in source[line_number - 1]:
                now = [index for index, current in enumerate(source, 1) if text in current]
                problems.append(f"waiver {name}: line {line_number} does not hold '{text}'"
                                + (f", which is now on line {now[0]}" if len(now) == 1 else ""))
                moved = True
        if not moved:
            waivers.append([file_name, low, high, 0])
    return waivers, problems


# Files with procedural blocks, which always carry line points once elaborated.
# Structural files have none, so line coverage cannot tell whether they ran.
def procedural_files(lists):
    files = set()
    for list_path in lists:
        for line in pathlib.Path(list_path).read_text().splitlines():
            line = line.strip()
            if line.startswith("rtl/") and line.endswith(".sv"):
                if re.search(r"\balways(_ff|_comb|_latch)?\b", pathlib.Path(line).read_text()):
                    files.add(line)
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("database")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--lists", nargs="+", required=True)
    parser.add_argument("--uncovered", required=True)
    arguments = parser.parse_args()

    points = read_points(arguments.database)
    excluded = {}
    waivers, problems = read_waivers(arguments.waivers, excluded)
    failed = False
    for problem in problems:
        print(f"FAIL {problem}")
        failed = True

    # LINES AND BRANCHES
    # A point counts once over all instances and builds, hit when any of them hit it.
    merged = collections.defaultdict(int)
    for point in points:
        file_name = point.get("f", "")
        if point.get("t") not in ("line", "branch") or not file_name.startswith("rtl/"):
            continue
        if file_name.startswith("rtl/checkers/"):
            continue
        key = (file_name, int(point["l"]), point.get("n", ""), point.get("t"), point.get("o", ""))
        merged[key] += point["count"]

    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    uncovered = []
    for (file_name, line, column, kind, comment), count in sorted(merged.items()):
        waiver = next((w for w in waivers if w[1] <= line <= w[2] and (w[0] == file_name or (
            w[0].endswith("/") and file_name.startswith(w[0])))), None)
        if waiver:
            waiver[3] += 1
            continue
        totals = per_file[file_name]
        if kind == "line":
            totals[0] += 1
            totals[1] += count > 0
        if kind == "branch" or comment in BRANCH_COMMENTS:
            totals[2] += 1
            totals[3] += count > 0
        if count == 0:
            uncovered.append(f"{file_name}:{line}:{column} {comment}")

    print(f"{'file':48} {'lines':>15} {'branches':>15}")
    sums = [0, 0, 0, 0]
    for file_name, totals in sorted(per_file.items()):
        sums = [a + b for a, b in zip(sums, totals)]
        print(f"{file_name:48} {totals[1]:5}/{totals[0]:<5} {percent(totals[1], totals[0]):3.0f}%"
              f" {totals[3]:5}/{totals[2]:<5} {percent(totals[3], totals[2]):3.0f}%")
    line_total = percent(sums[1], sums[0])
    branch_total = percent(sums[3], sums[2])
    print(f"{'total':48} {sums[1]:5}/{sums[0]:<5} {line_total:3.0f}%"
          f" {sums[3]:5}/{sums[2]:<5} {branch_total:3.0f}%")
    pathlib.Path(arguments.uncovered).write_text("\n".join(uncovered) + "\n")
    print(f"uncovered points listed in {arguments.uncovered}")

    waived_files = {w[0] for w in waivers}
    for file_name in sorted(procedural_files(arguments.lists) - set(per_file) - waived_files):
        print(f"FAIL {file_name}: no test ran it")
        failed = True
    for waiver in waivers:
        if waiver[3] == 0:
            print(f"warning: waiver {waiver[0]}:{waiver[1]} matches no point")
    if line_total < TARGET or branch_total < TARGET:
        print(f"FAIL line or branch coverage below {TARGET:.0f}%")
        failed = True

    # COVER POINTS
    hits = collections.defaultdict(int)
    for point in points:
        if point.get("t") == "user":
            hits[point.get("o", "")] += point["count"]
    listed = re.findall(r"``(c_[a-z0-9_]+)``", pathlib.Path(arguments.plan).read_text())
    listed = list(dict.fromkeys(listed))
    for name in [name for name in listed if name in excluded]:
        if hits.get(name, 0):
            print(f"warning: excluded cover point {name} is hit, so its exclusion can go")
        print(f"excluded cover point {name}: {excluded[name]}")
    for name in sorted(set(excluded) - set(listed)):
        print(f"FAIL excluded cover point {name} is not in the test plan")
        failed = True
    planned = set(listed)
    listed = [name for name in listed if name not in excluded]
    for name in listed:
        if name not in hits:
            print(f"FAIL cover point {name} is in no database")
        elif hits[name] == 0:
            print(f"FAIL cover point {name} not hit")
    hit = sum(hits.get(name, 0) > 0 for name in listed)
    failed = failed or hit < len(listed)
    for name in sorted(set(hits) - planned):
        print(f"warning: cover point {name} is not in the test plan")
    print(f"cover points hit: {hit} of {len(listed)}")

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
