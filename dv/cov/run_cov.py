#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL from the listed tests under Verilator."""
import argparse
import collections
import contextlib
import concurrent.futures
import fnmatch
import os
import re
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.dirname(HERE))
from run_tests import PASS_MARK, collect  # noqa: E402

# Warnings belong to the lint target, except that a cover module bound to a
# signal that is missing or has no driver stops the build
VERILATOR = ["verilator", "--main", "--exe", "--timing", "--assert",
             "--coverage-line", "--coverage-user", "--output-split", "20000",
             "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "-Wwarn-IMPLICIT", "-Werror-IMPLICIT", "-Wwarn-UNDRIVEN", "-Werror-UNDRIVEN"]

# Verilator inlines every task into its caller, so a top-level testbench
# became one coroutine of some 600,000 lines that gcc took most of an hour to
# compile, and a unit testbench one C++ file of about 20 MB (the PCIe
# adapter's) that a single gcc had to work through. We keep tasks as
# functions instead, which splits the C++ into small files that compile in
# parallel. Verilator then flags tasks that touch module variables (IMPURE),
# which is harmless here because no testbench calls one from combinational
# logic, and its fork wrappers call private members, which gcc accepts only
# without access checks.
NO_INLINE = ["-fno-inline-funcs", "-Wno-IMPURE"]
NO_INLINE_CPPFLAGS = "-fno-access-control"

# The configuration testbench stays inlined: its sleep_race test crashed
# freeing a task's coroutine frame when built the other way
INLINED = ("unit_cfg.",)

# gcc spends many minutes at -O1 on the huge function that an inlined
# testbench becomes, so a generated file past this size gets -O0
LARGE_FILE = 3 << 20

NOT_COUNTED = ("rtl/chk/", "rtl/common/macro_models/")

# Testbenches of whole routers, the two-router one included
TOP_LEVEL = ("top.", "dev.", "sys.")
NOT_UNITS = ("chk", "pkg", "if")


def run_logged(command, log, timeout, env=None, usage=None):
    """Run a command into a log. Its processor time and that of the children it
    waited for is added to usage[0]."""
    log.write(" ".join(command) + "\n")
    log.flush()
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, env=env)
    expired = threading.Event()
    timer = threading.Timer(timeout, lambda: (expired.set(), process.kill()))
    timer.start()
    _, status, resources = os.wait4(process.pid, 0)
    timer.cancel()
    if usage is not None:
        usage[0] += resources.ru_utime + resources.ru_stime
    if expired.is_set():
        log.write(f"\nrun_cov: time-out after {timeout} s\n")
        return -1
    return os.waitstatus_to_exitcode(status)


class JobSlots:
    """A GNU make jobserver shared by every compile and test of the run.
    Tests go first: a new build waits while a test waits for a slot, so a
    finished build's tests (the long top-level ones first of all) do not
    queue behind the unit builds."""

    def __init__(self, folder, slots):
        self.path = os.path.join(folder, "jobserver")
        if os.path.exists(self.path):
            os.remove(self.path)
        os.mkfifo(self.path)
        self.fd = os.open(self.path, os.O_RDWR | os.O_NONBLOCK)
        os.write(self.fd, b"+" * slots)
        self.env = dict(os.environ, MAKEFLAGS=f" -j{slots} --jobserver-auth=fifo:{self.path}")
        self.lock = threading.Lock()
        self.tests_waiting = 0

    @contextlib.contextmanager
    def slot(self, test):
        if test:
            with self.lock:
                self.tests_waiting += 1
        try:
            while True:
                with self.lock:
                    allowed = test or self.tests_waiting == 0
                if allowed:
                    try:
                        os.read(self.fd, 1)
                        break
                    except BlockingIOError:
                        pass
                time.sleep(0.2)
        finally:
            if test:
                with self.lock:
                    self.tests_waiting -= 1
        try:
            yield
        finally:
            os.write(self.fd, b"+")


# Exclusions become coverage_off lines of a Verilator configuration file

def exclusion_lines(spec, text):
    if spec == "*":
        return [(1, len(text))]
    if spec.startswith("function:"):
        start = re.compile(r"\bfunction\b.*\b" + re.escape(spec[9:]) + r"\s*\(")
        spans, first = [], None
        for number, line in enumerate(text, 1):
            if first is None and start.search(line):
                first = number
            if first is not None and re.search(r"\bendfunction\b", line):
                spans.append((first, number))
                first = None
        return spans
    if spec.startswith("/") and spec.endswith("/"):
        pattern = re.compile(spec[1:-1])
        return [(n, n) for n, line in enumerate(text, 1) if pattern.search(line)]
    first, _, last = spec.partition("-")
    return [(int(first), int(last or first))]


def write_exclusions(out):
    errors = []
    rules = ["`verilator_config\n"]
    with open(os.path.join(HERE, "exclusions")) as handle:
        for number, text in enumerate(handle, 1):
            words = text.split(None, 2)
            if not words or words[0].startswith("#"):
                continue
            where = f"dv/cov/exclusions:{number}"
            if len(words) < 3:
                errors.append(f"{where}: a rule needs a file, its lines and a reason")
                continue
            path = os.path.join(ROOT, words[0])
            if not os.path.exists(path):
                errors.append(f"{where}: no file {words[0]}")
                continue
            with open(path, errors="replace") as source:
                spans = exclusion_lines(words[1], source.read().splitlines())
            if not spans:
                errors.append(f"{where}: {words[1]} matches no line of {words[0]}")
            for first, last in spans:
                rules.append(f'coverage_off -file "*{words[0]}" -lines {first}-{last}\n')
    path = os.path.join(out, "exclusions.vlt")
    with open(path, "w") as handle:
        handle.writelines(rules)
    return path, errors


# Test selection and known misses

def read_rules(path, min_words):
    """Lines of a list file split into words, the last word holding the rest
    of the line. Comment and empty lines are skipped."""
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            rules.append((f"{os.path.relpath(path, ROOT)}:{number}",
                          text.split(None, min_words - 1)))
    return rules


def select_tests(tests, path, errors):
    """Tests named by a selection file, one pattern a line with an optional
    note after it. A pattern matches a test name (top.enum, pcie.*) or the
    folder of its tests.txt (dv/unit/*)."""
    chosen = set()
    for where, words in read_rules(path, 2):
        pattern = words[0]
        hits = [t["name"] for t in tests
                if fnmatch.fnmatch(t["name"], pattern) or
                fnmatch.fnmatch(os.path.relpath(os.path.dirname(t["listing"]), ROOT), pattern)]
        if not hits:
            errors.append(f"{where}: {pattern} matches no listed test")
        chosen.update(hits)
    return [t for t in tests if t["name"] in chosen]


def read_misses(path, errors):
    """Known misses: 'unit NAME lines|branches REASON' or
    'point FILE NAME REASON'. Each needs its reason."""
    units, points = {}, {}
    for where, words in read_rules(path, 4):
        if words[0] == "unit" and len(words) == 4 and words[2] in ("lines", "branches"):
            units[(words[1], words[2])] = words[3].strip()
        elif words[0] == "point" and len(words) == 4:
            points[(words[1], words[2])] = words[3].strip()
        else:
            errors.append(f"{where}: expected 'unit NAME lines|branches REASON' "
                          "or 'point FILE NAME REASON'")
    return units, points


# Build and run

def build(group, out, config, slots, timeout):
    """Verilate and compile one testbench. A slot is held throughout, and make
    takes further slots for its parallel compiles."""
    folder = os.path.join(out, "obj", group["name"])
    model = "V" + group["top"]
    inlined = group["name"].startswith(INLINED)
    times = [0.0, 0.0, 0.0]
    usage = [0.0]
    with slots.slot(test=False), \
            open(os.path.join(out, "log", group["name"] + ".build.log"), "w") as log:
        started = time.time()
        command = VERILATOR + ([] if inlined else NO_INLINE) + [
            "--top-module", group["top"], os.path.join(HERE, "coverage.vlt"), config,
            "-f", group["files"], "-f", os.path.join(HERE, "cover.f"), "--Mdir", folder]
        if run_logged(command, log, timeout) != 0:
            return None, log.name, times
        times[0] = time.time() - started
        with open(os.path.join(folder, "coverage.mk"), "w") as rules:
            rules.write(f"include {model}.mk\nOPT_FAST = -O1\nOPT_SLOW = -O0\nOPT_GLOBAL = -O1\n")
            if not inlined:
                rules.write(f"CPPFLAGS += {NO_INLINE_CPPFLAGS}\n")
            for name in sorted(os.listdir(folder)):
                if name.endswith(".cpp") and os.path.getsize(os.path.join(folder, name)) > LARGE_FILE:
                    rules.write(f"{name[:-4]}.o: OPT_FAST = -O0\n")
                    # The precompiled header carries -O1, so these files go without it
                    rules.write(f"{name[:-4]}.o: VK_PCH_I_FAST = -include {model}__pch.h\n")
        if run_logged(["make", "-C", folder, "-f", "coverage.mk"], log, timeout, slots.env,
                      usage) != 0:
            return None, log.name, times
        times[1] = time.time() - started - times[0]
        times[2] = usage[0]
    return os.path.join(folder, model), log.name, times


def run(test, binary, out, timeout, slots):
    with slots.slot(test=True):
        return run_one(test, binary, out, timeout)


def run_one(test, binary, out, timeout):
    """Run one test. Gives whether it passed, its data and log, and its
    processor and wall times."""
    data = os.path.join(out, "dat", test["name"] + ".dat")
    if os.path.exists(data):
        os.remove(data)
    # Verilator has no random start for one module, so random_init tests run
    # from its usual zero start here
    plusargs = [word for word in test["plusargs"] if not word.startswith("random_init=")]
    command = [binary, f"+verilator+seed+{test['seed']}", f"+verilator+coverage+file+{data}"]
    log_path = os.path.join(out, "log", test["name"] + ".log")
    started = time.time()
    with open(log_path, "w") as log:
        usage = [0.0]
        code = run_logged(command + plusargs, log, timeout, usage=usage)
    with open(log_path, errors="replace") as log:
        marked = any(line.startswith(PASS_MARK) for line in log)
    passed = code == 0 and marked and os.path.exists(data)
    return passed, data, log_path, usage[0], time.time() - started


# Figures

def read_points(merged):
    """Every point of the merged data, summed over the instances of its module."""
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(merged, encoding="latin-1") as handle:
        for text in handle:
            match = pattern.match(text.rstrip("\n"))
            if match:
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                              if "\x02" in item)
                fields["f"] = os.path.relpath(os.path.join(ROOT, fields.get("f", "")), ROOT)
                key = tuple(fields.get(name, "") for name in ("f", "l", "n", "t", "o", "bin"))
                if key not in points:
                    points[key] = dict(fields, count=0)
                points[key]["count"] += int(match.group(2))
    return points.values()


def unit_figures(points):
    """Lines and branches hit per unit. A line is hit when every point on it was."""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    for point in points:
        path = point["f"]
        if not path.startswith("rtl/") or path.startswith(NOT_COUNTED) or path.count("/") < 2:
            continue
        unit = path.split("/")[1]
        if point.get("t") == "branch":
            branches[unit][0] += point["count"] > 0
            branches[unit][1] += 1
        if point.get("t") in ("line", "branch"):
            span = point.get("S") or (point["l"] if point.get("t") == "line" else "")
            for part in filter(None, span.split(",")):
                first, _, last = part.partition("-")
                for line in range(int(first), int(last or first) + 1):
                    hit = lines[unit].get((path, line), True)
                    lines[unit][(path, line)] = hit and point["count"] > 0
    return {unit: (sum(lines[unit].values()), len(lines[unit])) + tuple(branches[unit])
            for unit in set(lines) | set(branches)}


def cover_points(points):
    """Cover properties and covergroup bins by file and name, which are unique."""
    covers = {}
    for point in points:
        if point.get("t") not in ("user", "covergroup"):
            continue
        name = point.get("o") if point["t"] == "user" else point.get("h", "")
        line, count = covers.get((point["f"], name), (int(point["l"] or 0), 0))
        covers[(point["f"], name)] = (line, count + point["count"])
    return covers


def declared_points():
    """Cover properties and coverpoint bins as the cover modules declare them."""
    declared = []
    for name in sorted(os.listdir(HERE)):
        if not name.endswith(".sv"):
            continue
        path = os.path.relpath(os.path.join(HERE, name), ROOT)
        with open(os.path.join(HERE, name)) as handle:
            text = re.sub(r"//.*", "", handle.read())
        for match in re.finditer(r"(\w+)\s*:\s*cover\s+property", text):
            declared.append((path, match.group(1)))
        for group in re.finditer(r"\bcovergroup\s+(\w+)(.*?)\bendgroup", text, re.S):
            body = group.group(2)
            for point in re.finditer(r"(\w+)\s*:\s*coverpoint[^{;]*\{", body):
                depth, end = 1, point.end()
                while depth and end < len(body):
                    depth += {"{": 1, "}": -1}.get(body[end], 0)
                    end += 1
                for bin_name in re.findall(r"(?<![\w])bins\s+(\w+)", body[point.end():end]):
                    declared.append((path, f"{group.group(1)}.{point.group(1)}.{bin_name}"))
    return declared


def not_built(covers):
    """Declared points that no build carries, such as a cover property that
    Verilator removed or a bin that it never created."""
    names = collections.defaultdict(list)
    for path, name in covers:
        names[path].append(name)
    return [(path, name) for path, name in declared_points()
            if not any(found == name or found.startswith(name + ".") or
                       (found.startswith(name) and found[len(name):].strip("[]0-9_") == "")
                       for found in names[path])]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", default="", help="run the tests whose name contains this")
    parser.add_argument("--select", default="",
                        help="run the tests that this file names, and check the targets")
    parser.add_argument("--misses", default=os.path.join(HERE, "misses"),
                        help="known misses, each with its reason")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=3,
                        help="compiles and tests that run at once, shared by all builds")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for one test")
    parser.add_argument("--build-timeout", type=int, default=5400, help="seconds for one build step")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data files of an earlier run in --out")
    args = parser.parse_args()

    started = time.time()
    os.chdir(ROOT)
    out = os.path.abspath(args.out)
    for folder in ("obj", "dat", "log"):
        os.makedirs(os.path.join(out, folder), exist_ok=True)
    config, problems = write_exclusions(out)
    for tool in ("verilator", "verilator_coverage"):
        if subprocess.run(["which", tool], stdout=subprocess.DEVNULL).returncode != 0:
            problems.append(f"{tool} is not installed")
    tests = [t for t in collect(ROOT) if args.only in t["name"]]
    if args.select:
        tests = select_tests(tests, os.path.abspath(args.select), problems)
    known_units, known_points = read_misses(args.misses, problems)
    if not tests:
        problems.append(f"no test matches '{args.only}'")
    if problems:
        for problem in problems:
            print(f"run_cov: {problem}")
        return 1

    # Top-level builds take longest, so they start first
    groups = collections.OrderedDict()
    for test in sorted(tests, key=lambda t: (not t["name"].startswith(TOP_LEVEL))):
        name = os.path.relpath(os.path.dirname(test["files"]), "dv").replace(os.sep, "_")
        group = groups.setdefault(f"{name}.{test['top']}",
                                  {"name": f"{name}.{test['top']}", "top": test["top"],
                                   "files": test["files"], "tests": []})
        group["tests"].append(test)

    failed, known, data = [], [], []
    if args.report_only:
        groups = {}
        for test in tests:
            dat = os.path.join(out, "dat", test["name"] + ".dat")
            log_path = os.path.join(out, "log", test["name"] + ".log")
            if os.path.exists(dat) and os.path.exists(log_path):
                with open(log_path, errors="replace") as log:
                    if any(line.startswith(PASS_MARK) for line in log):
                        data.append(dat)
        print(f"run_cov: data of {len(data)} of {len(tests)} tests that passed in an earlier run")
    else:
        print(f"run_cov: {len(tests)} tests in {len(groups)} builds")
    slots = JobSlots(out, max(1, args.jobs))
    build_seconds = {}
    test_seconds = 0.0
    builds_done = started
    threads = len(groups) + max(1, args.jobs)
    # Seconds of each step: a build's Verilator and C++ wall times and the C++
    # processor time, a test's processor and wall times
    timing = open(os.path.join(out, "times.txt"), "a")
    with concurrent.futures.ThreadPoolExecutor(max_workers=threads) as pool:
        builds = {pool.submit(build, g, out, config, slots, args.build_timeout): g
                  for g in groups.values()}
        runs = {}
        for job in concurrent.futures.as_completed(builds):
            group = builds[job]
            binary, log_path, times = job.result()
            build_seconds[group["name"]] = times
            timing.write(f"build {group['name']:40s} {times[0]:8.1f} {times[1]:8.1f} "
                         f"{times[2]:8.1f}\n")
            timing.flush()
            state = (f"ok, {times[0]:.0f} s Verilator, {times[1]:.0f} s C++ "
                     f"({times[2]:.0f} s processor time)" if binary else f"FAIL {log_path}")
            print(f"  build {group['name']:40s} {state}", flush=True)
            if not binary:
                failed.append(f"build {group['name']} (log {log_path})")
                continue
            for test in group["tests"]:
                runs[pool.submit(run, test, binary, out, args.timeout, slots)] = test
        builds_done = time.time()
        for job in concurrent.futures.as_completed(runs):
            test = runs[job]
            passed, dat, log_path, seconds, wall = job.result()
            test_seconds += seconds
            timing.write(f"test  {test['name']:40s} {seconds:8.1f} {wall:8.1f}\n")
            timing.flush()
            if passed:
                data.append(dat)
                state = "PASS"
            elif test["known"] is not None:
                known.append(test["name"])
                state = f"KNOWN ISSUE ({test['known']})"
            else:
                failed.append(f"test {test['name']} (log {log_path})")
                state = f"FAIL (log {log_path})"
            print(f"  run   {test['name']:40s} {state}", flush=True)
    timing.close()
    if build_seconds:
        slowest = max(build_seconds, key=lambda name: sum(build_seconds[name]))
        print(f"builds: all done after {builds_done - started:.0f} s, slowest {slowest} "
              f"({build_seconds[slowest][0]:.0f} s Verilator, {build_seconds[slowest][1]:.0f} s C++), "
              f"C++ processor time of all builds "
              f"{sum(times[2] for times in build_seconds.values()):.0f} s")
    print(f"tests: processor time {test_seconds:.0f} s")
    if not data:
        print("run_cov: no test passed, so there is no coverage data")
        print(f"coverage: 0 passed, {len(tests) - len(known)} failed")
        return 1

    # Merge and report with Verilator's own tool
    merged = os.path.join(out, "merged.dat")
    info = os.path.join(out, "merged.info")
    annotated = os.path.join(out, "annotated")
    for command in (["verilator_coverage", "--write", merged] + sorted(data),
                    ["verilator_coverage", "--write-info", info, merged],
                    ["verilator_coverage", "--annotate", annotated, "--annotate-min", "1",
                     merged]):
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
            print(f"run_cov: {' '.join(command[:2])} failed")
            return 1

    points = list(read_points(merged))
    figures = unit_figures(points)
    full_run = not args.only
    expected = [n for n in sorted(os.listdir("rtl"))
                if os.path.isdir(os.path.join("rtl", n)) and n not in NOT_UNITS]
    rows = [f"{'unit':10s} {'lines':>17s} {'branches':>17s}"]
    totals = [0, 0, 0, 0]
    below, listed, stale = [], [], []
    for name in sorted(set(figures) | set(expected if full_run else [])):
        if name not in figures:
            rows.append(f"{name:10s} {'no data':>17s}")
            below.append(f"{name} (no data)")
            continue
        figure = figures[name]
        totals = [a + b for a, b in zip(totals, figure)]
        line_pct, branch_pct = percent(*figure[:2]), percent(*figure[2:])
        rows.append(f"{name:10s} {figure[0]:5d}/{figure[1]:<5d} {line_pct:5.1f}% "
                    f"{figure[2]:5d}/{figure[3]:<5d} {branch_pct:5.1f}%")
        for kind, value in (("lines", line_pct), ("branches", branch_pct)):
            reason = known_units.get((name, kind))
            if value < args.target and reason:
                listed.append(f"{name} {kind} {value:.1f}%: {reason}")
            elif value < args.target:
                below.append(f"{name} {kind} {value:.1f}%")
            elif reason and full_run:
                stale.append(f"unit {name} {kind} is listed but reaches {value:.1f}%")
    rows.append(f"{'total':10s} {totals[0]:5d}/{totals[1]:<5d} {percent(*totals[:2]):5.1f}% "
                f"{totals[2]:5d}/{totals[3]:<5d} {percent(*totals[2:]):5.1f}%")

    points = cover_points(points)
    missed = sorted((path, line, name) for (path, name), (line, count) in points.items()
                    if count == 0)
    absent = not_built(points) if full_run else []
    with open(os.path.join(out, "cover_points.txt"), "w") as handle:
        for (path, name), (line, count) in sorted(points.items()):
            handle.write(f"{count:10d}  {path}:{line}  {name}\n")
    unlisted_points = []
    for path, line, name in missed:
        if (path, name) in known_points:
            listed.append(f"{path}:{line} {name} not hit: {known_points[(path, name)]}")
        else:
            unlisted_points.append(f"not hit: {path}:{line} {name}")
    for path, name in absent:
        if (path, name) in known_points:
            listed.append(f"{path} {name} in no build: {known_points[(path, name)]}")
        else:
            unlisted_points.append(f"declared but in no build: {path} {name}")
    if full_run:
        gone = {(path, name) for path, _, name in missed} | set(absent)
        stale += [f"point {path} {name} is listed but was hit"
                  for path, name in sorted(known_points) if (path, name) not in gone]

    print(f"\nLine and branch coverage from {len(data)} passing tests "
          f"(target {args.target:.0f}%, missed lines in {annotated})")
    print("\n".join(rows))
    print(f"cover points hit: {len(points) - len(missed)} of {len(points)} "
          f"(counts in {os.path.join(out, 'cover_points.txt')})")
    for entry in unlisted_points:
        print(f"  {entry}")
    for entry in listed:
        print(f"  known miss, {entry}")
    for entry in stale:
        print(f"  note: {entry}")
    if known:
        print(f"known issues failing, not counted: {' '.join(sorted(known))}")
    if below:
        print(f"below {args.target:.0f}% and not listed: {', '.join(below)}")
    for entry in failed:
        print(f"run_cov: FAIL {entry}")
    print(f"run time {time.time() - started:.0f} s")
    if not args.report_only:
        print(f"coverage: {len(data)} passed, {len(tests) - len(data) - len(known)} failed")

    # A partial run checks its tests only, as its figures cannot reach the target
    if failed or (full_run and (below or unlisted_points or not points)):
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
