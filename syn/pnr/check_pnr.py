#!/usr/bin/env python3
# ============================================================================
# check_pnr.py : sign-off checks on one layout run
# ============================================================================
"""Checks one layout run against the sign-off limits.

Usage: check_pnr.py RUN REPORTS_DIR LOGS_DIR

Exits 1 on a miss, and also when a report, a line or a key is missing or
cannot be read.
"""

import json
import os
import re
import sys

# ============================================================================
# Limits
# ============================================================================
CORNERS = ("WC", "BC")
MIN_SLACK_PS = 0.0


class ReportError(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path} is missing")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


# ============================================================================
# Slack and open nets
# ============================================================================
def read_signoff(path):
    values = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            if words[0] in ("setup_slack", "hold_slack") and len(words) == 3:
                values[(words[0], words[1])] = float(words[2])
            elif words[0] in ("signal_nets", "unrouted_nets") and len(words) == 2:
                values[words[0]] = int(words[1])
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot read '{line}'") from None

    needed = [(kind, corner) for kind in ("setup_slack", "hold_slack") for corner in CORNERS]
    needed += ["signal_nets", "unrouted_nets"]
    missing = [str(key) for key in needed if key not in values]
    if missing:
        raise ReportError(f"{path}: no value for {', '.join(missing)}")
    return values


# ============================================================================
# Router DRC
# ============================================================================
def read_route_drc(reports_dir, logs_dir):
    metrics_path = os.path.join(logs_dir, "5_2_route.json")
    try:
        metrics = json.loads(read_text(metrics_path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{metrics_path}: {error}") from None
    key = "detailedroute__route__drc_errors"
    if not isinstance(metrics.get(key), (int, float)):
        raise ReportError(f"{metrics_path}: no value for {key}")

    # The router writes its DRC report empty when nothing is left.
    report_path = os.path.join(reports_dir, "5_route_drc.rpt")
    text = read_text(report_path)
    markers = len(re.findall(r"^\s*violation type", text, re.MULTILINE))
    if text.strip() and markers == 0:
        raise ReportError(f"{report_path}: holds text but no violation entries")
    return int(metrics[key]), markers


# ============================================================================
# Main
# ============================================================================
def main():
    if len(sys.argv) != 4:
        print(__doc__.strip().splitlines()[2], file=sys.stderr)
        return 2
    run, reports_dir, logs_dir = sys.argv[1:]

    try:
        signoff = read_signoff(os.path.join(reports_dir, "6_signoff.rpt"))
        drc_count, drc_markers = read_route_drc(reports_dir, logs_dir)
    except ReportError as error:
        print(f"FAIL  {run}  {error}")
        return 1

    misses = []
    for kind in ("setup_slack", "hold_slack"):
        for corner in CORNERS:
            if signoff[(kind, corner)] < MIN_SLACK_PS:
                misses.append(f"{kind} {corner} {signoff[(kind, corner)]:.2f} ps")
    if signoff["signal_nets"] == 0:
        misses.append("no signal nets found")
    if signoff["unrouted_nets"]:
        misses.append(f"{signoff['unrouted_nets']} unrouted nets")
    if drc_count or drc_markers:
        misses.append(f"{max(drc_count, drc_markers)} router DRC violations")

    summary = (
        f"setup WC {signoff[('setup_slack', 'WC')]:+.1f} BC {signoff[('setup_slack', 'BC')]:+.1f}  "
        f"hold WC {signoff[('hold_slack', 'WC')]:+.1f} BC {signoff[('hold_slack', 'BC')]:+.1f} ps  "
        f"unrouted {signoff['unrouted_nets']} of {signoff['signal_nets']}  DRC {drc_count}"
    )
    if misses:
        print(f"FAIL  {run}  {summary}  ({'; '.join(misses)})")
        return 1
    print(f"PASS  {run}  {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
