#!/usr/bin/env python3
# ============================================================================
# run_formal.py : runs the proofs of rp_tm.sby and reports each
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
SBY_FILE = "rp_tm.sby"


def task_names():
    """Tasks listed in the [tasks] section of the proof file."""
    names = []
    section = None
    with open(os.path.join(HERE, SBY_FILE), encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("["):
                section = line
            elif section == "[tasks]" and line:
                names.append(line.split()[0])
    return names


def run_task(task, work, limit):
    """Run one task; return its name, its verdict, its log and a note."""
    folder = os.path.join(work, task)
    log = os.path.join(work, task + ".log")
    start = time.monotonic()
    with open(log, "w", encoding="utf-8") as handle:
        try:
            code = subprocess.call(["sby", "-f", "-d", folder, SBY_FILE, task], cwd=HERE,
                                   stdout=handle, stderr=subprocess.STDOUT, timeout=limit)
        except subprocess.TimeoutExpired:
            code = None
    seconds = time.monotonic() - start
    with open(log, encoding="utf-8", errors="replace") as handle:
        text = handle.read()

    # Only an explicit PASS from sby counts
    if code is None:
        return task, False, log, f"stopped after {limit} s"
    if code != 0 or not re.search(r"DONE \(PASS, rc=0\)", text):
        return task, False, log, f"sby exit code {code}"
    note = f"{seconds:.0f} s"
    reached = re.findall(r"Reached cover statement .* in step (\d+)", text)
    if reached:
        note += ", cover reached in step " + ", ".join(reached)
    return task, True, log, note


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--limit", type=int, default=1800, help="seconds per task")
    parser.add_argument("tasks", nargs="*")
    args = parser.parse_args()

    known = task_names()
    tasks = args.tasks or known
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)

    status = 0
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = []
        for task in tasks:
            if task not in known:
                print(f"FAIL  formal {task}  no such task in {SBY_FILE}")
                status = 1
                continue
            futures.append(pool.submit(run_task, task, work, args.limit))
        for future in concurrent.futures.as_completed(futures):
            task, passed, log, note = future.result()
            if passed:
                print(f"PASS  formal {task}  ({note})", flush=True)
            else:
                print(f"FAIL  formal {task}  {log}  ({note})", flush=True)
                status = 1
    print(f"formal wall time {time.monotonic() - start:.0f} s")
    return status


if __name__ == "__main__":
    sys.exit(main())
