#!/usr/bin/env python3
"""Run every test listed in dv/**/tests.txt and print a pass/fail summary."""
import argparse
import concurrent.futures
import glob
import os
import subprocess
import sys
import time

PASS_MARK = "TEST PASSED"


def collect(root):
    tests = []
    for listing in sorted(glob.glob(os.path.join(root, "dv", "**", "tests.txt"), recursive=True)):
        folder = os.path.dirname(listing)
        known = {}
        with open(listing) as handle:
            for number, line in enumerate(handle, 1):
                text = line.strip()
                if text.startswith("# known:"):
                    words = text[len("# known:"):].split(None, 1)
                    if words:
                        known[words[0]] = words[1] if len(words) > 1 else "no reason given"
                    continue
                if not text or text.startswith("#"):
                    continue
                words = text.split()
                if len(words) < 3:
                    sys.exit(f"{listing}:{number}: cannot parse '{text}'")
                name, top, seed = words[:3]
                tests.append({
                    "name": f"{os.path.basename(folder)}.{name}",
                    "short": name,
                    "files": os.path.join(folder, "files.f"),
                    "top": top,
                    "seed": seed,
                    "plusargs": words[3:],
                    "known": None,
                    "listing": listing,
                })
        for test in tests:
            if test["listing"] == listing and test["short"] in known:
                test["known"] = known[test["short"]]
    return tests


def run(test, sim, out, timeout):
    log_path = os.path.join(out, test["name"] + ".log")
    # random_init=MODULE starts MODULE's state from random values drawn from the seed
    environment = dict(os.environ)
    plusargs = []
    for word in test["plusargs"]:
        if word.startswith("random_init="):
            environment["SIM_RANDOM_INIT"] = test["seed"] + ":" + word.split("=", 1)[1]
        else:
            plusargs.append(word)
    command = [sim, test["files"], test["top"], test["seed"]] + plusargs
    start = time.time()
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=timeout, text=True, errors="replace", env=environment)
        text = result.stdout
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        text = (expired.stdout or b"").decode(errors="replace") if isinstance(expired.stdout, bytes) \
            else (expired.stdout or "")
        text += f"\nrun_tests: time-out after {timeout} s\n"
        code = -1
    with open(log_path, "w") as handle:
        handle.write(" ".join(command) + "\n" + text)
    passed = code == 0 and any(line.startswith(PASS_MARK) for line in text.splitlines())
    return test, passed, code, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default="build/flow/test")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    os.chdir(root)
    os.makedirs(args.out, exist_ok=True)
    tests = [t for t in collect(root) if args.only in t["name"]]
    if not tests:
        print("run_tests: no tests found")
        print("0 passed, 1 failed")
        return 1

    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = [pool.submit(run, t, args.sim, args.out, args.timeout) for t in tests]
        for job in concurrent.futures.as_completed(jobs):
            test, ok, code, seconds, log_path = job.result()
            if ok:
                passed += 1
                state = "PASS" if test["known"] is None else "PASS (listed as known issue)"
            elif test["known"] is not None:
                known_failed += 1
                state = f"KNOWN ISSUE ({test['known']})"
            else:
                failed += 1
                state = f"FAIL (exit {code}, log {log_path})"
            print(f"{test['name']:40s} {seconds:7.1f} s  {state}", flush=True)

    print(f"known issues failing: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
