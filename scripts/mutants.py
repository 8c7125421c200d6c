#!/usr/bin/env python3
# =============================================================================
# mutants.py
# Draw and run one-line RTL mutants
# =============================================================================

import argparse
import concurrent.futures
import glob
import hashlib
import os
import random
import re
import shutil
import subprocess
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
UNITS_FILE = os.path.join(ROOT, "dv", "mutants", "units.txt")
WAIVERS_FILE = os.path.join(ROOT, "dv", "mutants", "waivers.txt")
SEED_FILE = os.path.join(ROOT, "dv", "mutants", "seed")
EQY_DIR = os.path.join(ROOT, "dv", "mutants", "eqy")
SBY_DIR = os.path.join(ROOT, "dv", "mutants", "sby")
PROOF_TIMEOUT = 1800
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status"]
UNITS = ["link", "inbuf", "route", "switch", "fault", "mgmt"]
MAX_WAIVERS = 2

# Operators in a fixed order: (name, pattern, replacement)
OPERATORS = [
    ("eq", r"(?<![=!<>])==(?!=)", "!="),
    ("ne", r"!=(?!=)", "=="),
    ("and", r"&&", "||"),
    ("or", r"\|\|", "&&"),
    ("lt", r"(?<![<])<(?![<=])", "<="),
    ("gt", r"(?<![>=-])>(?![>=])", ">="),
    ("add", r"(?<![+])\+(?![+:=])", "-"),
    ("sub", r"(?<![-])-(?![-:>=])(?!1\s*:)", "+"),
    ("bitand", r"(?<![&])&(?![&=])", "|"),
    ("bitor", r"(?<![|])\|(?![|=])(?!->)", "&"),
    ("zero", r"1'b0", "1'b1"),
    ("one", r"1'b1", "1'b0"),
    ("not", r"~(?![&|^])", ""),
]
NONBLOCKING = re.compile(r"^(\s*[A-Za-z_][\w.\[\]:+\-\s']*?<=\s*)(?!'0\s*;)([^;]+)(;.*)$")
DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|localparam|parameter|typedef|import|module|"
    r"function|task|genvar|int|bit|interface|modport|end\w*)\b")
CONTROL = re.compile(r"\b(if|else|case|unique|priority)\b|state|valid|ready|gnt|grant|credit|"
                     r"req|ack|_en\b|\ben\b|enable", re.IGNORECASE)


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------

def read_table():
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields == COLUMNS:
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"{TABLE}: malformed row: {line.rstrip()}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_statuses(rows):
    by_id = {row["id"]: row for row in rows}
    lines = []
    with open(TABLE) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if not line.startswith("#") and len(fields) == len(COLUMNS) and fields[0] in by_id:
                fields = [by_id[fields[0]][column] for column in COLUMNS]
                line = "\t".join(fields) + "\n"
            lines.append(line)
    with open(TABLE, "w") as handle:
        handle.writelines(lines)


def read_list(path):
    entries = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split(None, 1)
                if fields:
                    entries.append((fields[0], fields[1].strip() if len(fields) > 1 else ""))
    return entries


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------

def mutations(text):
    code = text.split("//", 1)[0]
    found = []
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            found.append(text[:match.start()] + replacement + text[match.end():])
    match = NONBLOCKING.match(code)
    if match and match.group(2).strip() != "'0":
        found.append(match.group(1) + "'0" + match.group(3) + text[len(code):])
    return found


def candidates(taken):
    result = {"control": [], "data": []}
    for unit in UNITS:
        for path in sorted(glob.glob(os.path.join(ROOT, "rtl", unit, "**", "*.sv"),
                                     recursive=True)):
            relative = os.path.relpath(path, ROOT)
            with open(path) as handle:
                for number, text in enumerate(handle.read().splitlines(), 1):
                    code = text.split("//", 1)[0]
                    if ("\t" in text or not code.strip() or DECLARATION.match(code)
                            or code.lstrip().startswith(("/*", "*", "`", "for "))
                            or (relative, str(number)) in taken or not mutations(text)):
                        continue
                    kind = "control" if CONTROL.search(code) else "data"
                    result[kind].append((unit, relative, number, text))
    return result


def random_source(seed, path):
    # shuf needs a byte stream; expand the seed by hashing a counter
    with open(path, "wb") as handle:
        for counter in range(1 << 14):
            handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())


def shuffle_pick(items, count, source):
    keys = "\n".join(str(index) for index in range(len(items))) + "\n"
    picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=keys.encode(), stdout=subprocess.PIPE, check=True)
    return [items[int(index)] for index in picked.stdout.decode().split()]


def draw(count):
    with open(SEED_FILE) as handle:
        seed = handle.read().strip()
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = candidates(taken)
    output = os.path.join(run_tests.build_root(ROOT), "mutants")
    os.makedirs(output, exist_ok=True)
    source = os.path.join(output, "random_source")
    random_source(seed, source)

    wanted = {"control": (count + 1) // 2, "data": count // 2}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    new_rows = []
    for kind in ("control", "data"):
        if len(pool[kind]) < wanted[kind]:
            print(f"only {len(pool[kind])} {kind} lines available, {wanted[kind]} wanted")
        for unit, relative, number, text in shuffle_pick(pool[kind], min(wanted[kind],
                                                                         len(pool[kind])), source):
            chooser = random.Random(f"{seed}:{relative}:{number}")
            new_text = chooser.choice(mutations(text))
            new_rows.append([f"M{next_id:03d}", unit, relative, str(number), kind, text, new_text,
                             "-", "drawn"])
            next_id += 1
    with open(TABLE, "a") as handle:
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"appended {len(new_rows)} rows to {os.path.relpath(TABLE, ROOT)}")
    return 0


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

def apply(row, name=None):
    output = os.path.join(run_tests.build_root(ROOT), "mutants", name or row["id"])
    if os.path.exists(output):
        shutil.rmtree(output)
    shutil.copytree(ROOT, output, ignore=lambda directory, names:
                    [name for name in names if directory == ROOT and name in ("build", ".git")])
    path = os.path.join(output, row["file"])
    if not os.path.exists(path):
        return output, "file missing"
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        return output, "old text no longer on that line"
    lines[number - 1] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return output, None


def has_proof(row):
    return any(os.path.exists(os.path.join(directory, row["id"] + suffix))
               for directory, suffix in ((EQY_DIR, ".eqy"), (SBY_DIR, ".sby")))


def run_one(row, timeout):
    output, problem = apply(row)
    if problem:
        return "gone", problem

    tests = [test for test in run_tests.read_manifests(output) if test.name == row["test"]]
    if not tests:
        return "no test", f"test '{row['test']}' not in any manifest"
    # A mutant runs one test, so its bench is built at -O0 to save compile time
    run_tests.run_tests(output, tests, jobs=1, timeout=timeout,
                        output=os.path.join(output, "build"), fast="-O0")
    test = tests[0]
    outcome = {"FAIL": "killed", "PASS": "survived", "BUILD ERROR": "build error",
               "TIMEOUT": "timeout", "CRASH": "crash"}.get(test.status, test.status.lower())
    if outcome == "survived" and has_proof(row):
        return prove(row, output)
    return outcome, test.detail


def prove(row, output):
    if os.path.exists(os.path.join(SBY_DIR, row["id"] + ".sby")):
        return prove_sequential(row, output)
    return prove_equivalent(row, output)


def prove_sequential(row, output):
    # The template names the two trees @gold@ and @gate@ and the proof files @sby@
    directory = os.path.join(output, "build", "sby")
    os.makedirs(directory, exist_ok=True)
    with open(os.path.join(SBY_DIR, row["id"] + ".sby")) as handle:
        text = handle.read()
    for key, value in (("@gold@", ROOT), ("@gate@", output), ("@sby@", SBY_DIR)):
        text = text.replace(key, value)
    script = os.path.join(directory, row["id"] + ".sby")
    with open(script, "w") as handle:
        handle.write(text)
    log = os.path.join(directory, "sby.log")
    with open(log, "w") as handle:
        try:
            subprocess.run(["sby", "-f", "--prefix", "work", script], cwd=directory, stdout=handle,
                           stderr=subprocess.STDOUT, timeout=PROOF_TIMEOUT)
        except subprocess.TimeoutExpired:
            return "survived", f"sby ran past {PROOF_TIMEOUT} s ({log})"
        except FileNotFoundError:
            return "survived", "sby is not on PATH"
    # Every task of the file must pass
    with open(log) as handle:
        verdicts = re.findall(r"DONE \((\w+)", handle.read())
    if verdicts and all(verdict == "PASS" for verdict in verdicts):
        return "equivalent", "proved by " + os.path.relpath(os.path.join(SBY_DIR, row["id"] + ".sby"),
                                                           ROOT)
    failed = [verdict for verdict in verdicts if verdict != "PASS"] or ["ERROR"]
    return "survived", f"sby {failed[0]} ({log})"


def prove_equivalent(row, output):
    # The script reads gold/ (this repository) and gate/ (the mutated copy)
    directory = os.path.join(output, "build", "eqy")
    os.makedirs(directory, exist_ok=True)
    for name, target in (("gold", ROOT), ("gate", output)):
        link = os.path.join(directory, name)
        if not os.path.islink(link):
            os.symlink(target, link)
    script = os.path.join(EQY_DIR, row["id"] + ".eqy")
    log = os.path.join(directory, "eqy.log")
    with open(log, "w") as handle:
        result = subprocess.run(["eqy", "-f", "-j", "2", "-d", "work", script], cwd=directory,
                                stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode == 0:
        return "equivalent", "proved by " + os.path.relpath(script, ROOT)
    return "survived", f"eqy found no proof ({log})"


def run(jobs, timeout, update, ids):
    units = [name for name, _ in read_list(UNITS_FILE)]
    if not units:
        print("dv/mutants/units.txt enables no unit, so no mutants were run")
        return 0
    waivers = dict(read_list(WAIVERS_FILE))
    problems = []
    if len(waivers) > MAX_WAIVERS:
        problems.append(f"{len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
    problems += [f"waiver {key} has no reason" for key, reason in waivers.items() if not reason]

    rows = [row for row in read_table() if row["unit"] in units]
    if not rows:
        problems.append("no mutant rows for the enabled units: " + " ".join(units))
    if ids:
        unknown = sorted(set(ids) - {row["id"] for row in rows})
        problems += [f"{key} is not a row of an enabled unit" for key in unknown]
        rows = [row for row in rows if row["id"] in ids]
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, timeout), rows))

    print(f"{'id':<5} {'unit':<7} {'class':<8} {'test':<24} result")
    counts = dict.fromkeys(("killed", "equivalent", "waived", "survived", "build error",
                            "other"), 0)
    for row, (outcome, detail) in zip(rows, results):
        note = ""
        if outcome in ("killed", "equivalent", "build error"):
            counts[outcome] += 1
            if outcome == "build error":
                problems.append(f"{row['id']} did not build")
        elif outcome == "survived" and row["id"] in waivers:
            counts["waived"] += 1
            note = "waived: " + waivers[row["id"]]
        elif outcome == "survived":
            counts["survived"] += 1
            problems.append(f"{row['id']} survived")
        else:
            counts["other"] += 1
            problems.append(f"{row['id']} could not run: {outcome} {detail}")
        row["status"] = outcome
        print(f"{row['id']:<5} {row['unit']:<7} {row['class']:<8} {row['test']:<24} "
              f"{outcome} {note or detail}")
    if update:
        write_statuses(rows)
    print()
    for problem in problems:
        print("FAILED " + problem)
    print(f"{len(rows)} rows: {counts['killed']} killed, {counts['equivalent']} equivalent, "
          f"{counts['waived']} waived, {counts['survived']} survived, "
          f"{counts['build error']} build error, {counts['other']} could not run")
    return 1 if problems else 0


def prove_only(ids):
    failed = 0
    for row in read_table():
        if row["id"] not in ids:
            continue
        if not has_proof(row):
            print(f"{row['id']:<5} no proof in dv/mutants")
            failed += 1
            continue
        output, problem = apply(row, row["id"] + "_proof")
        outcome, detail = ("gone", problem) if problem else prove(row, output)
        failed += outcome != "equivalent"
        print(f"{row['id']:<5} {outcome} {detail}")
    return 1 if failed else 0


def follow():
    # A row whose old text moved keeps its place when that text stands once in the file
    rows = read_table()
    moved = 0
    for row in rows:
        path = os.path.join(ROOT, row["file"])
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            lines = handle.read().split("\n")
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1] == row["old"]:
            continue
        places = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
        if len(places) == 1:
            print(f"{row['id']}: line {number} -> {places[0]}")
            row["line"] = str(places[0])
            moved += 1
        else:
            print(f"{row['id']}: old text found {len(places)} times, row left as it is")
    if moved:
        write_statuses(rows)
    return 0


def main():
    parser = argparse.ArgumentParser(description="Draw and run RTL mutants.")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append N drawn rows to the table")
    draw_parser.add_argument("count", type=int)
    commands.add_parser("follow", help="move rows whose old text moved to its new line")
    prove_parser = commands.add_parser("prove", help="run the proofs of rows without their tests")
    prove_parser.add_argument("ids", nargs="+")
    run_parser = commands.add_parser("run", help="run the rows of the enabled units")
    run_parser.add_argument("-j", dest="jobs", type=int, default=1)
    run_parser.add_argument("--timeout", type=int, default=run_tests.DEFAULT_TIMEOUT)
    run_parser.add_argument("--update", action="store_true",
                            help="write each outcome into the status column")
    run_parser.add_argument("ids", nargs="*", help="rows to run (default: every row)")
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args.count)
    if args.command == "follow":
        return follow()
    if args.command == "prove":
        return prove_only(set(args.ids))
    return run(max(1, args.jobs), args.timeout, args.update, set(args.ids))


if __name__ == "__main__":
    sys.exit(main())
