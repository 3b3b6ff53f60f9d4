#!/usr/bin/env python3
"""Line and branch coverage of the RTL, from every listed test built under Verilator."""
import argparse
import itertools
import os
import queue
import re
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
from run_tests import PASS_MARK, collect  # noqa: E402

# Warnings are left to the lint target, so here they never stop a build
VERILATOR_OPTIONS = [
    "--main", "--exe", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
]

# gcc takes several times longer at -O1 than at -O0 on the very large
# functions that the testbench initial blocks become, so files past this size
# are compiled at -O0, while the design's own code keeps -O1 for run time
LARGE_FILE = 3 << 20

# Code that is not counted: checkers and the simulation models of the macros
RTL_ROOT = "rtl/"
NOT_RTL = ("rtl/chk/", "rtl/common/macro_models/")


def build_name(test):
    folder = os.path.dirname(test["files"])
    suite = os.path.relpath(folder, "dv").replace(os.sep, "_")
    return f"{suite}.{test['top']}"


def log_tail(path, count=15):
    with open(path, errors="replace") as handle:
        return "".join(handle.readlines()[-count:])


# Build and run

def compile_makefile(folder, top, opt, large):
    """Compile the models at opt, but each very large file at -O0."""
    model = f"V{top}"
    big = []
    for name in sorted(os.listdir(folder)):
        path = os.path.join(folder, name)
        if name.endswith(".cpp") and os.path.getsize(path) > large:
            big.append(name[:-len(".cpp")] + ".o")
    path = os.path.join(folder, "coverage.mk")
    with open(path, "w") as handle:
        handle.write(f"include {model}.mk\n")
        handle.write(f"OPT_FAST = {opt}\nOPT_SLOW = -O0\nOPT_GLOBAL = {opt}\n")
        # The precompiled header holds the -O1 flags, so these take the plain one
        for name in big:
            handle.write(f"{name}: OPT_FAST = -O0\n")
            handle.write(f"{name}: VK_PCH_I_FAST = -include {model}__pch.h\n")
    return path, big


def build(group, out, build_jobs, opt, timeout):
    folder = os.path.join(out, "obj", group["name"])
    log_path = os.path.join(out, "log", group["name"] + ".build.log")
    verilate = ["verilator"] + VERILATOR_OPTIONS + [
        "--top-module", group["top"], os.path.join(HERE, "coverage.vlt"), "-f", group["files"],
        "--Mdir", folder]
    start = time.time()
    code = 0
    with open(log_path, "w") as log:
        for step in ("verilate", "compile"):
            if step == "compile":
                makefile, big = compile_makefile(folder, group["top"], opt, LARGE_FILE)
                log.write(f"run_cov: at -O0 for size: {' '.join(big) or 'none'}\n")
                command = ["make", "-C", folder, "-f", os.path.basename(makefile),
                           f"-j{build_jobs}"]
            else:
                command = verilate
            log.write(" ".join(command) + "\n")
            log.flush()
            remaining = max(1, timeout - (time.time() - start))
            try:
                code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                      timeout=remaining).returncode
            except subprocess.TimeoutExpired:
                log.write(f"\nrun_cov: build time-out after {timeout} s\n")
                code = -1
            if code != 0:
                break
    binary = os.path.join(folder, "V" + group["top"])
    ok = code == 0 and os.path.exists(binary)
    return ok, binary, log_path, time.time() - start


def run(test, binary, out, timeout):
    data = os.path.join(out, "dat", test["name"] + ".dat")
    log_path = os.path.join(out, "log", test["name"] + ".log")
    if os.path.exists(data):
        os.remove(data)
    command = [binary, f"+verilator+seed+{test['seed']}",
               f"+verilator+coverage+file+{data}"] + test["plusargs"]
    start = time.time()
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=timeout, text=True, errors="replace")
        text, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        text = expired.stdout or ""
        if isinstance(text, bytes):
            text = text.decode(errors="replace")
        text += f"\nrun_cov: time-out after {timeout} s\n"
        code = -1
    with open(log_path, "w") as handle:
        handle.write(" ".join(command) + "\n" + text)
    passed = (code == 0 and os.path.exists(data)
              and any(line.startswith(PASS_MARK) for line in text.splitlines()))
    return passed, code, data, log_path, time.time() - start


def build_and_run(tests, args):
    groups = {}
    for test in tests:
        name = build_name(test)
        group = groups.setdefault(name, {"name": name, "top": test["top"],
                                         "files": test["files"], "tests": []})
        group["tests"].append(test)

    # Top-level builds and their runs take longest, so they go first, and a
    # run always goes ahead of a build that has not started
    order = sorted(groups.values(), key=lambda g: (not g["name"].startswith(("top", "dev")),
                                                   -len(g["tests"]), g["name"]))
    results = {"builds": [], "runs": [], "errors": []}
    lock = threading.Lock()
    work = queue.PriorityQueue()
    sequence = itertools.count()

    def one_run(test, binary):
        passed, code, data, log_path, seconds = run(test, binary, args.out, args.timeout)
        if passed:
            state = "PASS" if test["known"] is None else "PASS (listed as known issue)"
        elif test["known"] is not None:
            state = f"KNOWN ISSUE ({test['known']})"
        else:
            state = f"FAIL (exit {code}, log {log_path})"
        with lock:
            results["runs"].append({"test": test, "passed": passed, "data": data,
                                    "log": log_path, "state": state})
            print(f"  run   {test['name']:40s} {seconds:7.1f} s  {state}", flush=True)

    def one_build(group):
        ok, binary, log_path, seconds = build(group, args.out, args.build_jobs, args.opt,
                                              args.build_timeout)
        with lock:
            results["builds"].append({"group": group, "ok": ok, "log": log_path})
            state = "ok" if ok else f"FAIL (log {log_path})"
            print(f"  build {group['name']:40s} {seconds:7.1f} s  {state}", flush=True)
            if not ok:
                print(log_tail(log_path), flush=True)
                return
        for test in group["tests"]:
            work.put((0, next(sequence), one_run, (test, binary)))

    def worker():
        while True:
            _, _, task, task_args = work.get()
            try:
                if task is not None:
                    task(*task_args)
            except Exception as error:  # noqa: BLE001, reported as a failure below
                with lock:
                    results["errors"].append(f"{task.__name__}: {error!r}")
            finally:
                work.task_done()
            if task is None:
                return

    for group in order:
        work.put((1, next(sequence), one_build, (group,)))
    threads = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in threads:
        thread.start()
    work.join()
    for _ in threads:
        work.put((2, next(sequence), None, ()))
    for thread in threads:
        thread.join()
    return results


# Coverage data

def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def span_lines(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(path):
    """Sum each point over its instances: one line or branch of one file."""
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            match = pattern.match(text.rstrip("\n"))
            if not match:
                continue
            fields = parse_point(match.group(1))
            kind = fields.get("t")
            if kind not in ("line", "branch", "user", "covergroup"):
                continue
            source = os.path.normpath(fields.get("f", ""))
            line = int(fields.get("l", "0"))
            what = fields.get("o") or fields.get("bin", "")
            key = (source, line, fields.get("n", ""), kind, what)
            point = points.setdefault(key, {"file": source, "line": line, "kind": kind,
                                            "what": what, "count": 0, "lines": set()})
            point["count"] += int(match.group(2))
            # An implicit else spans no line of its own
            if "S" in fields:
                point["lines"] |= span_lines(fields["S"])
            elif kind == "line":
                point["lines"].add(line)
    return points


def cover_points(points):
    """Cover properties and covergroup bins, wherever they are written."""
    covers = [p for p in points.values() if p["kind"] in ("user", "covergroup")]
    missed = sorted((p["file"], p["line"], p["kind"], p["what"]) for p in covers
                    if p["count"] == 0)
    return len(covers), len(covers) - len(missed), missed


def is_rtl(path):
    return path.startswith(RTL_ROOT) and not path.startswith(NOT_RTL)


def unit_of(path):
    return path.split("/")[1]


# Exclusions

def read_exclusions(path):
    """Each line: file, lines (N, N-M, *, /regex/ or function:NAME) and the reason."""
    rules = []
    errors = []
    if not os.path.exists(path):
        return rules, errors
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 2)
            if len(words) < 3 or not words[2].strip():
                errors.append(f"{path}:{number}: an exclusion needs a file, lines and a reason")
                continue
            rules.append({"file": os.path.normpath(words[0]), "lines": words[1],
                          "reason": words[2], "where": f"{path}:{number}", "used": 0})
    return rules, errors


def excluded_lines(rule, sources):
    text = sources.get(rule["file"])
    if text is None:
        return set()
    spec = rule["lines"]
    if spec == "*":
        return set(range(1, len(text) + 1))
    if spec.startswith("function:"):
        start = re.compile(r"\bfunction\b.*\b" + re.escape(spec[len("function:"):]) + r"\s*\(")
        lines = set()
        inside = False
        for number, line in enumerate(text, 1):
            inside = inside or bool(start.search(line))
            if inside:
                lines.add(number)
                if re.search(r"\bendfunction\b", line):
                    inside = False
        return lines
    if spec.startswith("/") and spec.endswith("/") and len(spec) > 2:
        pattern = re.compile(spec[1:-1])
        return {number for number, line in enumerate(text, 1) if pattern.search(line)}
    first, _, last = spec.partition("-")
    return set(range(int(first), int(last or first) + 1))


# Figures

def summarize(points, rules, root):
    sources = {}
    for point in points.values():
        if is_rtl(point["file"]) and point["file"] not in sources:
            with open(os.path.join(root, point["file"]), errors="replace") as handle:
                sources[point["file"]] = handle.read().splitlines()

    exclude = {}
    for rule in rules:
        for line in excluded_lines(rule, sources):
            exclude.setdefault((rule["file"], line), rule)

    # A line counts as hit only when every point that spans it was hit
    line_state = {}
    branches = []
    excluded = {"lines": set(), "branches": 0}
    for point in points.values():
        source = point["file"]
        if not is_rtl(source) or point["kind"] not in ("line", "branch"):
            continue
        if point["kind"] == "branch":
            rule = exclude.get((source, point["line"]))
            if rule:
                rule["used"] += 1
                excluded["branches"] += 1
            else:
                branches.append(point)
        for line in point["lines"]:
            rule = exclude.get((source, line))
            if rule:
                rule["used"] += 1
                excluded["lines"].add((source, line))
                continue
            hit = point["count"] > 0
            line_state[(source, line)] = line_state.get((source, line), True) and hit

    units = {}

    def tally(unit):
        return units.setdefault(unit, {"lines": 0, "lines_hit": 0,
                                       "branches": 0, "branches_hit": 0})

    for (source, _), hit in line_state.items():
        for name in (unit_of(source), None):
            entry = tally(name)
            entry["lines"] += 1
            entry["lines_hit"] += hit
    for point in branches:
        for name in (unit_of(point["file"]), None):
            entry = tally(name)
            entry["branches"] += 1
            entry["branches_hit"] += point["count"] > 0

    missed = sorted([(s, l, "line", "") for (s, l), hit in line_state.items() if not hit] +
                    [(p["file"], p["line"], "branch", p["what"]) for p in branches
                     if p["count"] == 0])
    return units, missed, sources, excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def write_missed(path, missed, sources):
    with open(path, "w") as handle:
        for source, line, kind, what in missed:
            text = sources.get(source, [])
            code = text[line - 1].strip() if 0 < line <= len(text) else ""
            label = kind if not what else f"{kind} {what}"
            handle.write(f"{source}:{line}: {label:18s} {code}\n")


def rtl_units(root):
    """Folders of rtl/ that hold logic; packages and interfaces are counted where they have any."""
    names = []
    for name in sorted(os.listdir(os.path.join(root, "rtl"))):
        path = os.path.join("rtl", name) + "/"
        if os.path.isdir(path) and not path.startswith(NOT_RTL) and name not in ("pkg", "if"):
            names.append(name)
    return names


def report(units, expected, target, out_path):
    rows = [f"{'unit':10s} {'lines':>15s} {'%':>7s} {'branches':>15s} {'%':>7s}"]
    below = []
    for name in sorted(set(n for n in units if n is not None) | set(expected)) + [None]:
        label = name if name is not None else "total"
        entry = units.get(name)
        if entry is None:
            rows.append(f"{label:10s} {'no data':>15s}")
            below.append(label)
            continue
        line_pct = percent(entry["lines_hit"], entry["lines"])
        branch_pct = percent(entry["branches_hit"], entry["branches"])
        rows.append(f"{label:10s} {entry['lines_hit']:7d}/{entry['lines']:<7d} {line_pct:6.1f}% "
                    f"{entry['branches_hit']:7d}/{entry['branches']:<7d} {branch_pct:6.1f}%")
        if line_pct < target or branch_pct < target:
            below.append(label)
    text = "\n".join(rows) + "\n"
    with open(out_path, "w") as handle:
        handle.write(text)
    return text, below


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=os.path.dirname(os.path.dirname(HERE)))
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--opt", default="-O1", help="C++ optimization of the models")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--build-timeout", type=int, default=1500)
    parser.add_argument("--only", default="")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--strict", action="store_true",
                        help="fail when a unit or the total is below the target")
    parser.add_argument("--report-only", action="store_true",
                        help="recompute the figures from the last run's data")
    args = parser.parse_args()

    started = time.time()
    root = os.path.abspath(args.root)
    args.out = os.path.abspath(args.out)
    os.chdir(root)
    for folder in ("obj", "dat", "log"):
        os.makedirs(os.path.join(args.out, folder), exist_ok=True)
    rules, errors = read_exclusions(os.path.join("dv", "cov", "exclusions"))
    for error in errors:
        print(f"run_cov: {error}")

    tests = [t for t in collect(root) if args.only in t["name"] or args.only in t["files"]]
    if not tests:
        print("run_cov: no tests found")
        return 1
    failed = []
    known = []
    if args.report_only:
        data = [os.path.join(args.out, "dat", t["name"] + ".dat") for t in tests]
        data = [d for d in data if os.path.exists(d)]
    else:
        print(f"run_cov: {len(tests)} tests, Verilator with line and branch coverage")
        results = build_and_run(tests, args)
        failed += [f"runner {error}" for error in results["errors"]]
        for entry in results["builds"]:
            if not entry["ok"]:
                failed.append(f"build {entry['group']['name']} (log {entry['log']})")
        for entry in results["runs"]:
            if entry["passed"]:
                continue
            if entry["test"]["known"] is not None:
                known.append(entry["test"]["name"])
            else:
                failed.append(f"test {entry['test']['name']} (log {entry['log']})")
        data = sorted(e["data"] for e in results["runs"] if e["passed"])
    if not data:
        print("run_cov: no coverage data")
        return 1

    # Merge, then keep an lcov copy for browsing
    merged = os.path.join(args.out, "merged.dat")
    command = ["verilator_coverage", "--write", merged] + data
    if subprocess.run(command).returncode != 0 or not os.path.exists(merged):
        print("run_cov: merging the coverage data failed")
        return 1
    subprocess.run(["verilator_coverage", "--write-info",
                    os.path.join(args.out, "merged.info"), merged],
                   stdout=subprocess.DEVNULL)

    points = read_points(merged)
    units, missed, sources, excluded = summarize(points, rules, root)
    if None not in units:
        print("run_cov: the coverage data holds no RTL")
        return 1
    for rule in rules:
        if rule["used"] == 0:
            errors.append(f"{rule['where']}: exclusion matches no coverage point")
    cover_total, cover_hit, cover_missed = cover_points(points)
    write_missed(os.path.join(args.out, "missed.txt"), missed + cover_missed, sources)
    table, below = report(units, rtl_units(root), args.target,
                          os.path.join(args.out, "summary.txt"))

    print()
    print(f"Line and branch coverage of the RTL from {len(data)} tests "
          f"(target {args.target:.0f}%)")
    print(table, end="")
    print(f"excluded: {len(excluded['lines'])} lines and {excluded['branches']} branches "
          f"by {len(rules)} rules in dv/cov/exclusions")
    if cover_total:
        print(f"cover points hit: {cover_hit} of {cover_total}")
    else:
        print("cover points: none written")
    print(f"missed lines, branches and cover points: {os.path.join(args.out, 'missed.txt')}")
    if known:
        print(f"known issues failing, not counted: {' '.join(sorted(known))}")
    if below:
        print(f"below target: {' '.join(below)}")
    for error in errors:
        print(f"run_cov: {error}")
    for entry in failed:
        print(f"run_cov: FAIL {entry}")
    print(f"run time {time.time() - started:.0f} s")

    if failed or errors:
        return 1
    if below and args.strict:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
