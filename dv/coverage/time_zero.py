#!/usr/bin/env python3
import argparse
import os
import re
import sys
from collections import defaultdict

FILE_RE = re.compile(r"^(?P<cls>.+?)(?:__\d+)?(?P<slow>__Slow)?\.cpp$")
INSERT_RE = re.compile(
    r'__vlCoverInsert\(vlSelf->__Vcoverage \+ (\d+), first, true, "([^"]*)", (\d+), (\d+), "[^"]*", "(v_\w+)/[^"]*", "(\w+)"'
)
INCREMENT_RE = re.compile(r"\+\+\(vlSelf->__Vcoverage\[(\d+)\]\)")


def fail(message):
    print(f"time_zero.py: {message}", file=sys.stderr)
    sys.exit(1)


# Each model class numbers its own counters, so counters are kept per class. A counter
# that only the cold code (static, initial and settle evaluation) increments is counted
# at time zero and never again, whatever the stimulus.
def scan(folder):
    points = defaultdict(dict)
    increments = defaultdict(lambda: defaultdict(set))
    for name in sorted(os.listdir(folder)):
        match = FILE_RE.match(name)
        if not match or name.endswith("__ALL.cpp"):
            continue
        with open(os.path.join(folder, name), encoding="utf-8") as source:
            text = source.read()
        cls = match.group("cls")
        where = "cold" if match.group("slow") else "hot"
        for insert in INSERT_RE.finditer(text):
            index, path, line, column, page, kind = insert.groups()
            points[cls][int(index)] = (path, line, column, page[2:], kind)
        for increment in INCREMENT_RE.finditer(text):
            increments[cls][where].add(int(increment.group(1)))
    if not points:
        fail(f"no coverage points found in {folder}")

    state = {}
    for cls, table in points.items():
        for index in increments[cls]["cold"] | increments[cls]["hot"]:
            if index not in table:
                fail(f"{folder}: counter {index} of {cls} has no coverage point")
        for index, key in table.items():
            hot = index in increments[cls]["hot"]
            cold = index in increments[cls]["cold"]
            if hot:
                state[key] = "runs"
            elif cold and state.get(key) != "runs":
                state[key] = "time_zero"
            elif key not in state:
                state[key] = "never"
    return state


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--out", required=True)
    options = parser.parse_args()
    state = scan(options.folder)
    partial = options.out + ".part"
    with open(partial, "w", encoding="utf-8") as out:
        for key in sorted(state):
            out.write("\t".join(key + (state[key],)) + "\n")
    os.replace(partial, options.out)


if __name__ == "__main__":
    main()
