#!/usr/bin/env python3
# =============================================================================
# run_tests.py
# Build and run the Verilator test manifests
# =============================================================================

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique", "-O2",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
DEFAULT_SEED = 1
# The top-level benches are compiled at -O0, where their longest tests took
# about 200 s of CPU time and up to 12 minutes on a loaded host
DEFAULT_TIMEOUT = 1800
BUILD_TIMEOUT = 5400
BUILD_JOBS = 2


# -----------------------------------------------------------------------------
# Manifests
# -----------------------------------------------------------------------------

# A row may name its simulator with +simulator=. An Icarus row runs its bench
# on RTL that Yosys has elaborated to plain Verilog, because Icarus does not
# read the array assignment of the voted registers. The row's file list and
# +dut= give that RTL and its top, +dut_param= a top parameter and +bench=
# the bench sources.
def option(plusargs, name, default=None):
    values = options(plusargs, name)
    return values[0] if values else default


def options(plusargs, name):
    prefix = f"+{name}="
    return [arg[len(prefix):] for arg in plusargs if arg.startswith(prefix)]


class Test:
    def __init__(self, name, top, filelist, plusargs, source, coverage=False):
        self.name = name
        self.top = top
        self.filelist = filelist
        self.plusargs = plusargs
        self.source = source
        self.coverage = coverage
        self.simulator = option(plusargs, "simulator", "verilator")
        self.status = "NOT RUN"
        self.build_seconds = 0.0
        self.seconds = 0.0
        self.detail = ""
        self.figures = []


def read_manifests(root, manifests=None, coverage_manifests=()):
    if manifests or coverage_manifests:
        paths = [(os.path.join(root, path), False) for path in manifests or []]
        paths += [(os.path.join(root, path), True) for path in coverage_manifests]
    else:
        paths = [(path, False) for path in
                 sorted(glob.glob(os.path.join(root, "dv", "unit", "*", "tests.txt")))]
        top = os.path.join(root, "dv", "top", "tests.txt")
        if os.path.exists(top):
            paths.append((top, False))
    tests = []
    for path, coverage in paths:
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                fields = line.split("#", 1)[0].split()
                if not fields:
                    continue
                source = f"{os.path.relpath(path, root)}:{number}"
                if len(fields) < 3:
                    sys.exit(f"{source}: expected <name> <top> <filelist> [plusargs]")
                tests.append(Test(fields[0], fields[1], fields[2], fields[3:], source, coverage))
    names = [test.name for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit("duplicate test names: " + " ".join(duplicates))
    return tests


def read_known_issues(root):
    known = {}
    path = os.path.join(root, "dv", "known_issues.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split(None, 1)
                if fields:
                    known[fields[0]] = fields[1].strip() if len(fields) > 1 else ""
    return known


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------

def clean_environment():
    # gcc 12 miscompiles the models under -march=native
    env = dict(os.environ)
    for key in ("CFLAGS", "CXXFLAGS", "CPPFLAGS"):
        flags = [flag for flag in env.get(key, "").split() if not flag.startswith("-march")]
        if flags:
            env[key] = " ".join(flags)
        else:
            env.pop(key, None)
    return env


# Benches and mutant copies share the Verilator runtime and most model files,
# so every build of one run compiles through one object cache
def object_cache(root):
    if shutil.which("ccache") is None:
        return []
    os.environ.setdefault("CCACHE_DIR", os.path.join(build_root(root), "ccache"))
    return ["-MAKEFLAGS", "OBJCACHE=ccache"]


def build_root(root):
    return os.path.abspath(os.environ.get("HMK_BUILD") or os.path.join(root, "build"))


def build_dir(output, top, filelist, coverage=False, simulator="verilator"):
    stem = os.path.splitext(os.path.basename(filelist))[0]
    if simulator == "icarus":
        return os.path.join(output, "icarus", top, stem)
    return os.path.join(output, "coverage" if coverage else "tests", top, stem)


def coverage_file(output, test):
    return os.path.join(output, "coverage", "data", test.name + ".dat")


# Cold code (construction and the first settle) is always compiled at -O0
def build(root, output, top, filelist, make_jobs, timeout=BUILD_TIMEOUT, coverage=False,
          fast="-O1"):
    directory = build_dir(output, top, filelist, coverage)
    os.makedirs(directory, exist_ok=True)
    command = ["verilator"] + VERILATOR_FLAGS + (COVERAGE_FLAGS if coverage else []) + [
        "-MAKEFLAGS", "OPT_FAST=" + fast, "-MAKEFLAGS", "OPT_SLOW=-O0",
    ] + object_cache(root) + [
        "-j", str(make_jobs), "-f", filelist, "--top-module", top,
        "-Mdir", directory, "-o", "sim",
    ]
    log = os.path.join(directory, "build.log")
    start = time.time()
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(part) for part in command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, cwd=root, stdout=handle, stderr=subprocess.STDOUT,
                                    env=clean_environment(), timeout=timeout)
            ok = result.returncode == 0
        except subprocess.TimeoutExpired:
            ok = False
    return ok, log, time.time() - start


# Icarus has no coverage, so an Icarus row gives its verdict only
def build_icarus(root, output, test, timeout=BUILD_TIMEOUT):
    directory = build_dir(output, test.top, test.filelist, simulator="icarus")
    os.makedirs(directory, exist_ok=True)
    netlist = os.path.join(directory, "dut.v")
    parameters = " ".join(f"-G {value}" for value in options(test.plusargs, "dut_param"))
    commands = [
        ["yosys", "-q", "-p", f"read_slang -f {test.filelist} --top {option(test.plusargs, 'dut')} "
         f"{parameters}; proc; opt_clean; write_verilog -noattr {netlist}"],
        ["iverilog", "-g2012", "-o", os.path.join(directory, "sim"), "-s", test.top, netlist]
        + options(test.plusargs, "bench"),
    ]
    log = os.path.join(directory, "build.log")
    start = time.time()
    ok = True
    with open(log, "w") as handle:
        for command in commands:
            handle.write(" ".join(shlex.quote(part) for part in command) + "\n")
            handle.flush()
            try:
                result = subprocess.run(command, cwd=root, stdout=handle, stderr=subprocess.STDOUT,
                                        timeout=timeout)
                ok = result.returncode == 0
            except (OSError, subprocess.TimeoutExpired) as error:
                handle.write(f"{error}\n")
                ok = False
            if not ok:
                break
    return ok, log, time.time() - start


def seed_of(test):
    for arg in test.plusargs:
        if arg.startswith("+seed="):
            return int(arg.split("=", 1)[1])
    return DEFAULT_SEED


def run(root, output, test, timeout):
    icarus = test.simulator == "icarus"
    coverage = test.coverage and not icarus
    directory = build_dir(output, test.top, test.filelist, coverage, test.simulator)
    log_dir = os.path.join(output, "coverage" if coverage else "tests", "logs")
    os.makedirs(log_dir, exist_ok=True)
    log = os.path.join(log_dir, test.name + ".log")
    seed = seed_of(test)
    # A manifest line may name the testbench scenario itself with +test=
    scenario = [arg.split("=", 1)[1] for arg in test.plusargs if arg.startswith("+test=")]
    if icarus:
        command = ["vvp", "-n", os.path.join(directory, "sim")]
    else:
        command = [os.path.join(directory, "sim"), "+verilator+rand+reset+2",
                   f"+verilator+seed+{seed}"]
    if not scenario:
        command.append(f"+test={test.name}")
    if not any(arg.startswith("+seed=") for arg in test.plusargs):
        command.append(f"+seed={seed}")
    command += test.plusargs
    if coverage:
        data = coverage_file(output, test)
        os.makedirs(os.path.dirname(data), exist_ok=True)
        if os.path.exists(data):
            os.remove(data)
        command.append(f"+verilator+coverage+file+{data}")
    start = time.time()
    try:
        result = subprocess.run(command, cwd=root, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=timeout)
        output = result.stdout.decode(errors="replace")
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace")
        code = None
    except OSError as error:
        output = f"{error}\n"
        code = 1
    test.seconds = time.time() - start
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(part) for part in command) + "\n" + output)

    lines = output.splitlines()
    test.figures = [line for line in lines if line.startswith("FIGURE ")]
    verdicts = [line.strip() for line in lines if line.startswith("TEST ")]
    final = verdicts[-1] if verdicts else ""
    if code is None:
        test.status, test.detail = "TIMEOUT", f"no finish within {timeout} s"
    elif code < 0:
        test.status, test.detail = "CRASH", f"signal {-code}"
    elif final in [f"TEST PASSED {name}" for name in [test.name] + scenario] and code == 0:
        test.status, test.detail = "PASS", ""
    elif final:
        test.status, test.detail = "FAIL", final
    else:
        test.status, test.detail = "FAIL", f"exit {code}, no TEST line"
    if test.status != "PASS":
        test.detail += f" ({log})"


def run_tests(root, tests, jobs=1, timeout=DEFAULT_TIMEOUT, output=None,
              build_timeout=BUILD_TIMEOUT, coverage=False, fast="-O1"):
    output = output or build_root(root)
    if coverage:
        for test in tests:
            test.coverage = True

    # Builds start in manifest order, and the tests of a build are queued as
    # soon as it is done, so runs overlap the builds still going. A build
    # runs BUILD_JOBS compiles of its own, so builds share a smaller pool, and
    # on two cores the two top-level benches never build side by side.
    targets = list(dict.fromkeys((test.top, test.filelist, test.coverage, test.simulator)
                                 for test in tests))
    runs = []
    build_workers = max(1, jobs // BUILD_JOBS)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=build_workers) as build_pool:

        def build_and_queue(target):
            top, filelist, target_coverage, simulator = target
            members = [test for test in tests
                       if (test.top, test.filelist, test.coverage, test.simulator) == target]
            if simulator == "icarus":
                ok, log, seconds = build_icarus(root, output, members[0], build_timeout)
            else:
                ok, log, seconds = build(root, output, top, filelist, BUILD_JOBS, build_timeout,
                                         target_coverage, fast)
            for test in members:
                test.build_seconds = seconds
                if ok:
                    runs.append(pool.submit(run, root, output, test, timeout))
                else:
                    test.status = "BUILD ERROR"
                    test.detail = log

        builds = [build_pool.submit(build_and_queue, target) for target in targets]
        for future in builds:
            future.result()
        for future in runs:
            future.result()
    return tests


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Build and run the test manifests.")
    parser.add_argument("-k", dest="filter", default="", help="run tests whose name matches this regular expression")
    parser.add_argument("-j", dest="jobs", type=int, default=1, help="parallel builds and runs")
    parser.add_argument("--timeout", type=int, default=DEFAULT_TIMEOUT, help="seconds per test")
    parser.add_argument("--build-timeout", type=int, default=BUILD_TIMEOUT,
                        help="seconds per build")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover-point coverage and keep the data")
    parser.add_argument("--manifest", action="append", default=[],
                        help="read this manifest instead of the CI ones (repeatable)")
    parser.add_argument("--coverage-manifest", action="append", default=[],
                        help="read this manifest and build its tests with coverage (repeatable)")
    args = parser.parse_args()

    tests = [test for test in read_manifests(ROOT, args.manifest, args.coverage_manifest)
             if re.search(args.filter, test.name)]
    if not tests:
        print("no tests selected")
        return 1
    known = read_known_issues(ROOT)
    run_tests(ROOT, tests, max(1, args.jobs), args.timeout, build_timeout=args.build_timeout,
              coverage=args.coverage)

    builds = {}
    for test in tests:
        label = f"{test.top} {test.filelist}{' (coverage)' if test.coverage else ''}"
        builds.setdefault(label, test.build_seconds)
    width = max(len(label) for label in builds)
    print(f"{'build':<{width}}  {'seconds':>7}")
    for label, seconds in builds.items():
        print(f"{label:<{width}}  {seconds:7.1f}")
    print()

    width = max(len(test.name) for test in tests)
    print(f"{'test':<{width}}  {'result':<12}  {'seconds':>7}  detail")
    passed, failed, known_failed, known_passed = [], [], [], []
    for test in tests:
        result = test.status
        # A listed test that could not be built or ran out of time still fails
        listed = test.name in known and test.status not in ("BUILD ERROR", "TIMEOUT")
        if listed:
            if test.status == "PASS":
                known_passed.append(test)
                result = "PASS (known)"
            else:
                known_failed.append(test)
                result = "KNOWN FAIL"
        if test.status == "PASS":
            passed.append(test)
        elif not listed:
            failed.append(test)
        print(f"{test.name:<{width}}  {result:<12}  {test.seconds:7.1f}  {test.detail}")

    figures = [(test.name, line) for test in tests for line in test.figures]
    if figures:
        print()
        for name, line in figures:
            print(f"{name}: {line}")
    if known_failed:
        print()
        for test in known_failed:
            print(f"known failure {test.name}: {known[test.name]}")
    for test in known_passed:
        print(f"listed as a known issue but passed: {test.name}")
    print()
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
