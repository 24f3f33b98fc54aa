#!/usr/bin/env python3
# ============================================================================
# run_tests.py : run the test list in parallel
# ============================================================================
"""Run every test of the test list with the simulator."""

import argparse
import concurrent.futures
import os
import shlex
import signal
import subprocess
import sys
import time

PASS_MARK = "TEST PASSED"
FAIL_MARKS = ("TEST FAILED", "Error", "ERROR")


# ============================================================================
# Lists
# ============================================================================
def read_tests(path):
    """Return (tests, problems): tests as dicts in list order."""
    tests = []
    problems = []
    seen = set()
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            fields = text.split()
            if len(fields) < 4 or not fields[3].lstrip("-").isdigit():
                problems.append(f"{path}:{number}: expected NAME FILELIST TOP SEED [OPTIONS...]")
                continue
            name = fields[0]
            if name in seen:
                problems.append(f"{path}:{number}: test {name} is listed twice")
                continue
            seen.add(name)
            tests.append({
                "name": name,
                "filelist": fields[1],
                "top": fields[2],
                "seed": fields[3],
                "options": fields[4:],
            })
    return tests, problems


def read_known(path):
    """Return {name: reason} from the known-issue list."""
    known = {}
    if not path or not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            body, _, reason = text.partition("#")
            body = body.strip()
            if body:
                known[body.split()[0]] = reason.strip()
    return known


# ============================================================================
# One test
# ============================================================================
def command_for(test, template):
    words = shlex.split(template.format(filelist=test["filelist"],
                                        top=test["top"],
                                        seed=test["seed"]))
    return words + test["options"]


def run_command(words, root, log_path, timeout):
    """Run one command; return (exit code or None on timeout, seconds, output)."""
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("# " + shlex.join(words) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(words, cwd=root, stdout=log,
                                       stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL,
                                       start_new_session=True)
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return -1, 0.0, ""
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # The simulator may have children, so the whole group is ended.
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    seconds = time.monotonic() - start
    with open(log_path, encoding="utf-8", errors="replace") as log:
        output = log.read()
    return code, seconds, output


def judge(code, output, timeout):
    """Return None for a pass, else the reason for the failure."""
    if code is None:
        return f"timeout after {timeout:.0f} s"
    if code != 0:
        return f"exit code {code}"
    lines = output.splitlines()[1:]
    for line in lines:
        for mark in FAIL_MARKS:
            if mark in line:
                return f"output holds '{mark}'"
    if not any(PASS_MARK in line for line in lines):
        return f"no '{PASS_MARK}' line"
    return None


def run_test(test, template, root, log_dir, timeout):
    log_path = os.path.join(log_dir, test["name"] + ".log")
    code, seconds, output = run_command(command_for(test, template), root,
                                        log_path, timeout)
    return {
        "name": test["name"],
        "reason": judge(code, output, timeout),
        "timeout": code is None,
        "seconds": seconds,
        "log": log_path,
    }


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim", required=True,
                        help="simulator command template with {filelist} {top} {seed}")
    parser.add_argument("--tests", default="dv/tests.txt")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--logs", default="build/tests")
    parser.add_argument("--root", default=".", help="folder the tests run in")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=900.0,
                        help="wall-clock limit per test in seconds")
    parser.add_argument("--only", nargs="*", default=None,
                        help="run only these tests")
    args = parser.parse_args()

    tests, problems = read_tests(args.tests)
    known = read_known(args.known)
    if args.only is not None:
        missing = sorted(set(args.only) - {test["name"] for test in tests})
        problems += [f"test {name} is not in {args.tests}" for name in missing]
        tests = [test for test in tests if test["name"] in args.only]
    if not tests and not problems:
        problems.append(f"no test to run in {args.tests}")

    os.makedirs(args.logs, exist_ok=True)
    passed = failed = known_failed = 0
    for problem in problems:
        print(f"FAIL  {problem}", flush=True)
        failed += 1

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_test, test, args.sim, args.root, args.logs,
                               args.timeout) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            name = result["name"]
            took = f"{result['seconds']:.1f} s"
            if result["reason"] is None:
                passed += 1
                note = "  listed as a known issue, remove it" if name in known else ""
                print(f"PASS  {name}  ({took}){note}", flush=True)
            elif name in known:
                known_failed += 1
                print(f"KNOWN {name}  ({result['reason']}; {known[name]})", flush=True)
            else:
                failed += 1
                print(f"FAIL  {name}  ({result['reason']}, {took})  {result['log']}",
                      flush=True)

    if known_failed:
        print(f"known issues failing as listed: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
