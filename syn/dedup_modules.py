#!/usr/bin/env python3
"""Merge identical per-instance modules of an RTLIL design: dedup_modules.py <in> <out>"""
import re
import sys
from collections import defaultdict

AUTO_NAME = re.compile(r"\$[^\s]*\d[^\s]*")


def split_modules(text):
    # Module attributes precede their module line, so they travel with it.
    head, modules, order = [], {}, []
    pending = []
    current = None
    for line in text.splitlines(keepends=True):
        if current is not None:
            modules[current].append(line)
            if line.rstrip("\n") == "end":
                current = None
        elif line.startswith("attribute "):
            pending.append(line)
        elif line.startswith("module "):
            current = line.split()[1]
            order.append(current)
            modules[current] = pending + [line]
            pending = []
        else:
            head.extend(pending + [line])
            pending = []
    return head, modules, order


def signature(lines):
    names = {}
    out = []
    for line in lines:
        stripped = line.strip()
        if stripped.startswith("module "):
            continue
        if stripped.startswith("attribute "):
            continue
        words = stripped.split()
        start = 2 if words and words[0] == "cell" else 0
        for index in range(start, len(words)):
            word = words[index]
            if word.startswith("$") and AUTO_NAME.fullmatch(word):
                words[index] = names.setdefault(word, f"#{len(names)}")
        out.append(" ".join(words))
    return "\n".join(out)


def retype(modules, renames):
    cell_type = re.compile(r"^(\s*cell )(\S+)")

    def swap(match):
        return match.group(1) + renames.get(match.group(2), match.group(2))

    for name, lines in modules.items():
        modules[name] = [cell_type.sub(swap, line) for line in lines]


def main():
    text = open(sys.argv[1]).read()
    head, modules, order = split_modules(text)

    # MERGE IDENTICAL BODIES
    # Parents can only match once their children have been merged, so the
    # merge repeats until nothing changes.
    while True:
        classes = defaultdict(list)
        for name in order:
            if "$" in name[1:]:
                base = name.split("$", 1)[0]
                classes[(base, signature(modules[name]))].append(name)
        renames = {name: same[0] for same in classes.values() for name in same[1:]}
        if not renames:
            break
        order = [name for name in order if name not in renames]
        for name in renames:
            del modules[name]
        retype(modules, renames)

    # PLAIN NAMES
    # A body left alone under its base name takes that name.
    bases = defaultdict(list)
    for name in order:
        bases[name.split("$", 1)[0] if "$" in name[1:] else name].append(name)
    renames = {}
    for base, names in bases.items():
        if len(names) == 1 and names[0] != base:
            renames[names[0]] = base
    for old, new in renames.items():
        modules[new] = [
            line.replace(old, new, 1) if line.startswith("module ") else line
            for line in modules.pop(old)
        ]
    order = [renames.get(name, name) for name in order]
    retype(modules, renames)

    with open(sys.argv[2], "w") as out:
        out.writelines(head)
        for name in order:
            out.writelines(modules[name])


main()
