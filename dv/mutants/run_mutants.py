#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# ============================================================================
"""Apply each mutant to its own copy of the tree and run its test there."""

import argparse
import concurrent.futures
import os
import shutil
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import run_tests  # noqa: E402
from draw_mutants import read_table  # noqa: E402

COPIED = ("rtl", "dv", "syn", "include")


# ============================================================================
# Copies
# ============================================================================
def make_copy(root, folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for name in COPIED:
        source = os.path.join(root, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(folder, name))


def apply_row(row, folder):
    """Replace the row's line in the copy; return an error text or None."""
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return f"{row['file']} is gone"
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        # The file changed since the draw: take the line if it is still unique.
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return f"line {number} of {row['file']} is gone"
        number = matches[0]
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return None


# ============================================================================
# One mutant
# ============================================================================
def run_row(row, test, args, limit):
    folder = os.path.join(args.work, row["id"])
    make_copy(".", folder)
    problem = apply_row(row, folder)
    if problem:
        return "gone", problem

    build = run_tests.command_for(test, args.build)
    code, _, _ = run_tests.run_command(build, folder, os.path.join(folder, "build.log"),
                                       limit)
    if code != 0:
        return "no-build", f"see {folder}/build.log"

    command = run_tests.command_for(test, args.sim)
    log_path = os.path.join(folder, "test.log")
    code, _, output = run_tests.run_command(command, folder, log_path, limit)
    # A wall-clock timeout or a mutant that does not build is not a kill.
    if code is None:
        return "timeout", f"past {limit:.0f} s"
    if run_tests.judge(code, output, limit) is None:
        return "survived", f"see {log_path}"
    # A failure of the testbench's own cycle watchdog counts as a kill.
    return "killed", ""


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim", required=True,
                        help="simulator command template with {filelist} {top} {seed}")
    parser.add_argument("--build", required=True,
                        help="build-only command template with {filelist} {top} {seed}")
    parser.add_argument("--units", default="", help="units to run, all if empty")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tests", nargs="+", default=["dv/tests.txt"])
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=900.0,
                        help="largest wall-clock limit per run in seconds")
    parser.add_argument("--baselines", nargs="*", default=[],
                        help="results files of a simulator run of the same tree; a test that "
                        "passed there needs no baseline run")
    args = parser.parse_args()

    # Tests already passed on this tree, with their run time
    passed_before = {}
    for path in args.baselines:
        if os.path.exists(path):
            with open(path, encoding="utf-8") as handle:
                for line in handle:
                    fields = line.split("\t")
                    if len(fields) >= 3 and fields[1] == "pass":
                        passed_before[fields[0]] = float(fields[2])

    units = set(args.units.split())
    rows = [row for row in read_table(args.table) if not units or row["unit"] in units]
    tests = {}
    for path in args.tests:
        tests.update({test["name"]: test for test in run_tests.read_tests(path)[0]})
    passed = failed = 0

    def report(ok, text):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
        print(("PASS  " if ok else "FAIL  ") + text, flush=True)

    if not rows:
        report(False, f"no mutant rows for units '{args.units}' in {args.table}")

    def judge_row(row, label, outcome, detail):
        status = row["status"]
        excused = status.startswith("waived") or status.startswith("equivalent")
        if outcome == "killed":
            report(True, f"{label} killed by {row['test']}")
        elif outcome == "survived" and excused:
            report(True, f"{label} survived, {status}")
        else:
            report(False, f"{label} {outcome} under {row['test']} ({detail})")

    waiting = {}
    for row in rows:
        label = f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']}"
        if row["test"] not in tests:
            report(False, f"{label}: test {row['test']} is not in {' '.join(args.tests)}")
        else:
            waiting.setdefault(row["test"], []).append((row, label))

    # Baselines: every test must pass on the unchanged tree, and its run
    # time sets the wall-clock limit of its mutants. The baselines share
    # the pool with the mutants, and each test's mutants start as soon as
    # its own baseline has passed.
    os.makedirs(os.path.join(args.work, "baseline"), exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        mutants = {}
        pending = set()

        def start_mutants(name, seconds):
            limit = min(args.timeout, max(300.0, 20.0 * seconds))
            for row, label in waiting[name]:
                mutant = pool.submit(run_row, row, tests[name], args, limit)
                mutants[mutant] = (row, label)
                pending.add(mutant)

        baselines = {}
        for name in sorted(waiting, key=lambda name: -len(waiting[name])):
            if name in passed_before:
                start_mutants(name, passed_before[name])
                continue
            log_path = os.path.join(args.work, "baseline", name + ".log")
            future = pool.submit(run_tests.run_command,
                                 run_tests.command_for(tests[name], args.sim), ".", log_path,
                                 args.timeout)
            baselines[future] = name
            pending.add(future)
        while pending:
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                if future in mutants:
                    row, label = mutants[future]
                    outcome, detail = future.result()
                    judge_row(row, label, outcome, detail)
                    continue
                name = baselines[future]
                code, seconds, output = future.result()
                if run_tests.judge(code, output, args.timeout) is not None:
                    for row, label in waiting[name]:
                        report(False, f"{label}: test {name} fails without the mutant")
                    continue
                start_mutants(name, seconds)

    print(f"processor time {run_tests.CPU_TOTAL['cpu'] / 60:.1f} min")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
