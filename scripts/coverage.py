#!/usr/bin/env python3
# =============================================================================
# coverage.py
# Merge Verilator coverage data and check the RTL targets
# =============================================================================

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TARGET = 90.0
KNOWN_NAME = "coverage"


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

def function_lines(path, name):
    # Line range of one function, so an exclusion follows the function when
    # lines above it move
    pattern = re.compile(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(")
    with open(os.path.join(ROOT, path)) as handle:
        text = handle.read().splitlines()
    for first, line in enumerate(text, 1):
        if pattern.search(line):
            for last in range(first, len(text) + 1):
                if re.match(r"\s*endfunction\b", text[last - 1]):
                    return first, last
    sys.exit(f"coverage exclusion: no function {name} in {path}")


def read_exclusions(path):
    # <path>[:<first>[-<last>] | :function <name>]  <reason>
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            fields = text.split(None, 1)
            if len(fields) < 2:
                sys.exit(f"{path}:{number}: an exclusion needs a reason")
            function = re.fullmatch(r"([^:]+):function", fields[0])
            if function:
                name, _, reason = fields[1].partition(" ")
                if not reason.strip():
                    sys.exit(f"{path}:{number}: an exclusion needs a reason")
                first, last = function_lines(function.group(1), name)
                rules.append((function.group(1), first, last))
                continue
            match = re.fullmatch(r"([^:]+)(?::(\d+)(?:-(\d+))?)?", fields[0])
            if not match:
                sys.exit(f"{path}:{number}: cannot parse '{fields[0]}'")
            first = int(match.group(2)) if match.group(2) else None
            last = int(match.group(3)) if match.group(3) else first
            rules.append((match.group(1), first, last))
    return rules


def excluded(rules, path, line):
    for pattern, first, last in rules:
        if not (path == pattern or (pattern.endswith("/") and path.startswith(pattern))):
            continue
        if first is None or (line is not None and first <= line <= last):
            return True
    return False


def read_known(root):
    path = os.path.join(root, "dv", "known_issues.txt")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split(None, 1)
            if fields and fields[0] == KNOWN_NAME:
                return fields[1].strip() if len(fields) > 1 else ""
    return None


def merge(data_files, info):
    command = ["verilator_coverage", "--write-info", info] + data_files
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        sys.exit("verilator_coverage failed:\n" + result.stdout.decode(errors="replace"))


def parse_info(info):
    # Instances of one module repeat each point, so a point counts as hit when
    # any instance hit it.
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    current = None
    with open(info) as handle:
        for raw in handle:
            raw = raw.strip()
            if raw.startswith("SF:"):
                current = os.path.relpath(os.path.join(ROOT, raw[3:]), ROOT)
            elif raw.startswith("DA:"):
                line, hits = raw[3:].split(",")[:2]
                key = int(line)
                lines[current][key] = lines[current].get(key, 0) + int(hits)
            elif raw.startswith("BRDA:"):
                line, block, name, hits = raw[5:].split(",")
                if name == "block":
                    continue
                key = (int(line), name)
                taken = 0 if hits == "-" else int(hits)
                branches[current][key] = branches[current].get(key, 0) + taken
            elif raw == "end_of_record":
                current = None
    return lines, branches


def read_user_points(data_files):
    # User points are the cover properties of the checkers
    points = collections.defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for path in data_files:
        with open(path, errors="replace") as handle:
            for raw in handle:
                match = pattern.match(raw.strip())
                if not match:
                    continue
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                              if "\x02" in item)
                if not fields.get("page", "").startswith("v_user"):
                    continue
                name = f"{os.path.relpath(os.path.join(ROOT, fields.get('f', '?')), ROOT)}:" \
                       f"{fields.get('l', '?')}"
                points[name] += int(match.group(2))
    return points


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Merge coverage data and check the targets.")
    parser.add_argument("--data", default=os.path.join(
        os.environ.get("HMK_BUILD") or os.path.join(ROOT, "build"), "coverage", "data"))
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage",
                                                             "exclusions.txt"))
    parser.add_argument("--scope", default="rtl/")
    args = parser.parse_args()

    data_files = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not data_files:
        print(f"no coverage data in {os.path.relpath(args.data, ROOT)}")
        return 1
    rules = read_exclusions(args.exclusions)
    info = os.path.join(args.data, "merged.info")
    merge(data_files, info)
    lines, branches = parse_info(info)

    rows = []
    totals = [0, 0, 0, 0]
    for path in sorted(set(lines) | set(branches)):
        if not path.startswith(args.scope) or excluded(rules, path, None):
            continue
        kept_lines = {key: hits for key, hits in lines[path].items()
                      if not excluded(rules, path, key)}
        kept_branches = {key: hits for key, hits in branches[path].items()
                         if not excluded(rules, path, key[0])}
        counts = [sum(1 for hits in kept_lines.values() if hits), len(kept_lines),
                  sum(1 for hits in kept_branches.values() if hits), len(kept_branches)]
        totals = [total + count for total, count in zip(totals, counts)]
        rows.append((path, counts))

    width = max(len(path) for path, _ in rows) if rows else 4
    print(f"{'file':<{width}}  {'lines':>13}  {'branches':>13}")
    for path, (line_hit, line_total, branch_hit, branch_total) in rows:
        print(f"{path:<{width}}  {line_hit:5d}/{line_total:<5d}{percent(line_hit, line_total):5.1f}%"
              f"  {branch_hit:5d}/{branch_total:<5d}{percent(branch_hit, branch_total):5.1f}%")

    design = sorted(os.path.relpath(path, ROOT) for path in
                    glob.glob(os.path.join(ROOT, args.scope, "**", "*.sv"), recursive=True))
    unmeasured = [path for path in design
                  if path not in lines and path not in branches and not excluded(rules, path, None)]
    for path in unmeasured:
        print(f"{path:<{width}}  no coverage data")

    points = read_user_points(data_files)
    missed = sorted(name for name, hits in points.items() if hits == 0)
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print()
    print(f"FIGURE coverage_lines {line_percent:.1f} % ({totals[0]} of {totals[1]})")
    print(f"FIGURE coverage_branches {branch_percent:.1f} % ({totals[2]} of {totals[3]})")
    print(f"FIGURE coverage_cover_points {len(points) - len(missed)} of {len(points)} hit")
    for name in missed:
        print(f"cover point never hit: {name}")

    problems = []
    if line_percent < TARGET:
        problems.append(f"line coverage {line_percent:.1f}% is below {TARGET:.0f}%")
    if branch_percent < TARGET:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {TARGET:.0f}%")
    if missed:
        problems.append(f"{len(missed)} cover points never hit")
    if unmeasured:
        problems.append(f"{len(unmeasured)} design files have no coverage data")
    if not problems:
        print("coverage targets met")
        return 0
    for problem in problems:
        print("coverage target missed: " + problem)
    known = read_known(ROOT)
    if known is not None:
        print(f"known issue {KNOWN_NAME}: {known}")
        return 0
    return 1


if __name__ == "__main__":
    sys.exit(main())
