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

# Properties of each task and the assertion name prefixes that state them
PROPERTIES = {
    "safety": [("cells", "a_cell_"), ("packet", "a_packet_"), ("order", "a_queue_order")],
    "service": [("service", "a_service_")],
    "dropmode": [("dropmode", "a_dropmode_")],
    "trip": [("trip", "a_trip_")],
}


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


def read_known(path):
    """Return {property: reason} for the formal_ lines of the known-issue list."""
    known = {}
    if not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            body, _, reason = line.partition("#")
            words = body.split()
            if words and words[0].startswith("formal_"):
                known[words[0][len("formal_"):]] = reason.strip()
    return known


def run_task(task, work, limit):
    """Run one task; return its name, its verdict, its log, a note and its failed assertions."""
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
    failed = re.findall(r"failed assertion \S*?(a_\w+)", text)
    if "counterexample trace" in text and not failed:
        failed = ["counterexample"]
    if code is None:
        return task, False, log, f"stopped after {limit} s", failed
    if code != 0 or not re.search(r"DONE \(PASS, rc=0\)", text):
        return task, False, log, f"sby exit code {code}", failed
    note = f"{seconds:.0f} s"
    reached = re.findall(r"Reached cover statement .* in step (\d+)", text)
    if reached:
        note += ", cover reached in step " + ", ".join(reached)
    return task, True, log, note, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--limit", type=int, default=3600, help="seconds per task")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("tasks", nargs="*")
    args = parser.parse_args()

    names = task_names()
    tasks = args.tasks or names
    known = read_known(args.known)
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)

    status = 0
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = []
        for task in tasks:
            if task not in names:
                print(f"FAIL  formal {task}  no such task in {SBY_FILE}")
                status = 1
                continue
            futures.append(pool.submit(run_task, task, work, args.limit))
        for future in concurrent.futures.as_completed(futures):
            task, passed, log, note, failed = future.result()
            for name, prefix in PROPERTIES.get(task, [(task, "")]):
                if passed:
                    listed = "  listed as a known issue, remove it" if name in known else ""
                    print(f"PASS  formal {name}  ({note}){listed}", flush=True)
                    continue
                # The btor engine names no assertion, so a counterexample fails every
                # property of its task; one that did not fail itself is undecided.
                if any(a.startswith(prefix) or a == "counterexample" for a in failed):
                    reason = "counterexample"
                else:
                    reason = "undecided"
                if name in known:
                    print(f"KNOWN formal {name}  ({reason}; {known[name]})", flush=True)
                    continue
                print(f"FAIL  formal {name}  {log}  ({reason}, {note})", flush=True)
                status = 1
    print(f"formal wall time {time.monotonic() - start:.0f} s")
    return status


if __name__ == "__main__":
    sys.exit(main())
