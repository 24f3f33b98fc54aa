#!/usr/bin/env python3
# ============================================================================
# run_tests.py : run the test list in parallel
# ============================================================================
"""Run every test of the test list with the simulator."""

import argparse
import concurrent.futures
import hashlib
import os
import shlex
import signal
import subprocess
import sys
import threading
import time

PASS_MARK = "TEST PASSED"
FAIL_MARKS = ("TEST FAILED", "Error", "ERROR")
RERUN_MARK = "verilator:"
RANDOM_INIT = "random-init="
VERILATOR_PREFIX = "vl_"

# Processor seconds of every command run, for the closing report
CPU_TOTAL = {"cpu": 0.0}
CPU_LOCK = threading.Lock()


# ============================================================================
# Lists
# ============================================================================
def read_tests(path):
    """Return (tests, reruns, problems): tests as dicts in list order, and the
    names that a "verilator:" line asks to run under Verilator."""
    tests = []
    reruns = []
    problems = []
    seen = set()
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            if text.startswith(RERUN_MARK):
                reruns += [(name, number) for name in text[len(RERUN_MARK):].split()]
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
    for name, number in reruns:
        if name not in seen:
            problems.append(f"{path}:{number}: Verilator run of unlisted test {name}")
    return tests, [name for name, _ in reruns if name in seen], problems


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
def command_for(test, template, random_init=None):
    """Command of a one-step simulator. The random start state option is
    given by the simulator's own template, and a test that needs it fails
    without one."""
    words = shlex.split(template.format(filelist=test["filelist"],
                                        top=test["top"],
                                        seed=test["seed"]))
    for option in test["options"]:
        if option.startswith(RANDOM_INIT):
            if not random_init:
                raise ValueError(f"{option} needs --random-init")
            words += shlex.split(random_init.format(seed=test["seed"],
                                                    module=option[len(RANDOM_INIT):]))
        else:
            words.append(option)
    return words


# ============================================================================
# Verilator
# ============================================================================
# The C++ is built at -O1, and at -O0 for code that runs once, because the
# default -Os took several times longer to build the top-level testbench.
# A fast file over 4 MB holds the testbench's main process as one function,
# which took gcc 14 minutes of CPU at -O1 and under one at -O0. Such a file is
# built at -O0 and without the precompiled header, which was made at -O1 and
# would be refused. Output groups are off, because a group file would hide
# the large file inside a small one that includes it.
LARGE_FILE = "$(shell find $< -size +4M)"
VERILATOR_BUILD = ("--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style "
                   "--timescale 1ns/1ps --output-groups 0 "
                   "-MAKEFLAGS 'OPT_SLOW=-O0 OPT_GLOBAL=-O1' "
                   f"-MAKEFLAGS \"'OPT_FAST=$(if {LARGE_FILE},-O0,-O1)'\" "
                   f"-MAKEFLAGS \"'VK_PCH_I_FAST=$(if {LARGE_FILE},,"
                   "-include $(VM_PREFIX)__pch.h.fast)'\"")


def split_options(test):
    """Return (build options, run options) of a test under Verilator."""
    build = []
    run = []
    for option in test["options"]:
        if option.startswith("+define+") or option.startswith("-G"):
            build.append(option)
        elif option.startswith(RANDOM_INIT):
            # Verilator can randomise the start state only of the whole
            # model, testbench included, which breaks the testbench
            raise ValueError("a random start state of one module has no Verilator form")
        elif option.startswith("+"):
            run.append(option)
        else:
            raise ValueError(f"option {option} has no Verilator form")
    return build, run


class VerilatorBuilds:
    """One Verilator build per file list, top and build options, shared by
    the tests that need it and made once."""

    def __init__(self, verilator, flags, root, folder, threads):
        self.verilator = verilator
        self.flags = flags
        self.root = root
        self.folder = folder
        self.threads = threads
        self.lock = threading.Lock()
        self.builds = {}

    def key(self, test, build_options):
        return (test["filelist"], test["top"], tuple(build_options))

    def get(self, test, build_options, timeout):
        """Return (binary or None, log path)."""
        key = self.key(test, build_options)
        with self.lock:
            if key not in self.builds:
                self.builds[key] = {"lock": threading.Lock(), "done": False}
            entry = self.builds[key]
        with entry["lock"]:
            if not entry["done"]:
                entry.update(self.make(key, timeout))
                entry["done"] = True
        return entry["binary"], entry["log"]

    def make(self, key, timeout):
        filelist, top, build_options = key
        name = repr(key) + (" " + self.flags if self.flags else "")
        digest = hashlib.sha1(name.encode()).hexdigest()[:10]
        mdir = os.path.join(self.folder, f"{top}_{digest}")
        os.makedirs(mdir, exist_ok=True)
        log = os.path.join(mdir, "build.log")
        words = ([self.verilator] + shlex.split(VERILATOR_BUILD) + shlex.split(self.flags)
                 + ["-j", str(self.threads), "--top-module", top, "-f", filelist,
                    "-Mdir", mdir, "-o", "sim"] + list(build_options))
        code, _, _ = run_command(words, self.root, log, timeout)
        binary = os.path.join(mdir, "sim")
        return {"binary": binary if code == 0 and os.path.exists(binary) else None,
                "log": log}


def run_verilator_test(test, builds, root, log_dir, timeout, build_timeout, coverage_dir=None):
    name = VERILATOR_PREFIX + test["name"]
    log_path = os.path.join(log_dir, name + ".log")
    result = {"name": name, "timeout": False, "seconds": 0.0, "log": log_path}
    try:
        build_options, run_options = split_options(test)
    except ValueError as error:
        result["reason"] = str(error)
        return result
    start = time.monotonic()
    binary, build_log = builds.get(test, build_options, build_timeout)
    if binary is None:
        result["reason"] = f"Verilator build failed, see {build_log}"
        result["log"] = build_log
        return result
    words = [os.path.abspath(binary), f"+verilator+seed+{test['seed']}"] + run_options
    if coverage_dir:
        data = os.path.abspath(os.path.join(coverage_dir, name + ".dat"))
        if os.path.exists(data):
            os.remove(data)
        words.append(f"+verilator+coverage+file+{data}")
    usage = {}
    code, _, output = run_command(words, root, log_path, timeout, usage)
    result["cpu"] = usage.get("cpu", 0.0)
    result["reason"] = judge(code, output, timeout)
    result["timeout"] = code is None
    result["seconds"] = time.monotonic() - start
    return result


def run_command(words, root, log_path, timeout, usage=None):
    """Run one command; return (exit code or None on timeout, seconds, output).
    The processor seconds of the command and its children are added to
    usage["cpu"] when usage is given."""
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
        code, rusage = wait_child(process, start + timeout)
        if code is None:
            # The simulator may have children, so the whole group is ended.
            os.killpg(process.pid, signal.SIGKILL)
            _, rusage = wait_child(process, None)
    seconds = time.monotonic() - start
    if rusage is not None:
        cpu = rusage.ru_utime + rusage.ru_stime
        with CPU_LOCK:
            CPU_TOTAL["cpu"] += cpu
        if usage is not None:
            usage["cpu"] = usage.get("cpu", 0.0) + cpu
    with open(log_path, encoding="utf-8", errors="replace") as log:
        output = log.read()
    return code, seconds, output


def wait_child(process, deadline):
    """Wait for a child until the deadline; return (exit code or None, rusage).
    os.wait4 gives the child's own processor time, which Popen.wait drops."""
    pause = 0.01
    while True:
        pid, status, rusage = os.wait4(process.pid, os.WNOHANG)
        if pid == process.pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, rusage
        if deadline is not None and time.monotonic() >= deadline:
            return None, None
        time.sleep(pause)
        pause = min(0.2, pause * 2)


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


def run_test(test, template, random_init, root, log_dir, timeout):
    log_path = os.path.join(log_dir, test["name"] + ".log")
    try:
        words = command_for(test, template, random_init)
    except ValueError as error:
        return {"name": test["name"], "reason": str(error), "timeout": False,
                "seconds": 0.0, "log": log_path}
    usage = {}
    code, seconds, output = run_command(words, root, log_path, timeout, usage)
    return {
        "name": test["name"],
        "reason": judge(code, output, timeout),
        "timeout": code is None,
        "seconds": seconds,
        "cpu": usage.get("cpu", 0.0),
        "log": log_path,
    }


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim", default=None,
                        help="simulator command template with {filelist} {top} {seed}")
    parser.add_argument("--random-init", default=None,
                        help="simulator options for a random start state, with {seed} {module}")
    parser.add_argument("--verilator", default=None,
                        help="Verilator command for the Verilator runs")
    parser.add_argument("--verilator-flags", default="",
                        help="extra Verilator build options, such as coverage")
    parser.add_argument("--coverage-dir", default=None,
                        help="folder for the coverage data of each Verilator run")
    parser.add_argument("--verilator-all", action="store_true",
                        help="run every test under Verilator, not only the listed reruns")
    parser.add_argument("--tests", default="dv/tests.txt")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--logs", default="build/tests")
    parser.add_argument("--root", default=".", help="folder the tests run in")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=900.0,
                        help="wall-clock limit per test in seconds")
    parser.add_argument("--build-timeout", type=float, default=3600.0,
                        help="wall-clock limit per Verilator build in seconds")
    parser.add_argument("--skip-reruns", action="store_true",
                        help="leave out of the simulator run the tests of verilator: lines, "
                        "which the coverage run judges")
    parser.add_argument("--results", default=None,
                        help="file for one line a run: name, verdict, seconds, processor seconds")
    parser.add_argument("--only", nargs="*", default=None,
                        help="run only these tests (vl_NAME for a Verilator run)")
    args = parser.parse_args()
    if args.sim is None and args.verilator is None:
        parser.error("give --sim, --verilator or both")

    tests, reruns, problems = read_tests(args.tests)
    known = read_known(args.known)

    # Every run that the given simulators can make, one-step simulator first
    runs = []
    if args.sim is not None:
        runs += [(test["name"], "sim", test) for test in tests]
    if args.verilator is not None:
        runs += [(VERILATOR_PREFIX + test["name"], "verilator", test) for test in tests]
    if args.only is not None:
        available = {name for name, _, _ in runs}
        problems += [f"test {name} is not in {args.tests} or has no simulator given"
                     for name in args.only if name not in available]
        runs = [run for run in runs if run[0] in args.only]
    elif not args.verilator_all:
        runs = [run for run in runs if run[1] == "sim" or run[2]["name"] in reruns]
    if args.skip_reruns:
        runs = [run for run in runs if run[1] != "sim" or run[2]["name"] not in reruns]
    if not runs and not problems:
        problems.append(f"no test to run in {args.tests}")

    os.makedirs(args.logs, exist_ok=True)
    if args.coverage_dir:
        os.makedirs(args.coverage_dir, exist_ok=True)
    builds = None
    if args.verilator is not None:
        # The first test of each build goes first, so the builds start
        # together. Each build compiles with half the jobs, because the two
        # top testbench builds are the longest step of the run.
        keys = set()
        first = []
        rest = []
        for run in runs:
            key = None
            if run[1] == "verilator":
                try:
                    key = (run[2]["filelist"], run[2]["top"], tuple(split_options(run[2])[0]))
                except ValueError:
                    pass
            if key is not None and key not in keys:
                keys.add(key)
                first.append(run)
            else:
                rest.append(run)
        runs = first + rest
        builds = VerilatorBuilds(args.verilator, args.verilator_flags, args.root,
                                 os.path.abspath(os.path.join(args.logs, "verilator")),
                                 max(2, args.jobs // 2))
    passed = failed = known_failed = 0
    for problem in problems:
        print(f"FAIL  {problem}", flush=True)
        failed += 1

    lines = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = []
        for _, kind, test in runs:
            if kind == "sim":
                futures.append(pool.submit(run_test, test, args.sim, args.random_init,
                                           args.root, args.logs, args.timeout))
            else:
                futures.append(pool.submit(run_verilator_test, test, builds, args.root,
                                           args.logs, args.timeout, args.build_timeout,
                                           args.coverage_dir))
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            name = result["name"]
            verdict = "pass" if result["reason"] is None else "fail"
            lines.append(f"{name}\t{verdict}\t{result['seconds']:.1f}\t{result.get('cpu', 0.0):.1f}")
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

    if args.results:
        with open(args.results, "w", encoding="utf-8") as handle:
            handle.write("".join(line + "\n" for line in sorted(lines)))
    if known_failed:
        print(f"known issues failing as listed: {known_failed}")
    print(f"processor time {CPU_TOTAL['cpu'] / 60:.1f} min")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
