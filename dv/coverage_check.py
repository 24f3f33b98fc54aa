#!/usr/bin/env python3
# ============================================================================
# coverage_check.py : coverage figures, exclusions and cover points
# ============================================================================
"""Check merged Verilator coverage against the thresholds and cover points."""

import argparse
import collections
import fnmatch
import os
import re
import sys

# Decision arms among the line points. Every other line point is a plain block.
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
COVER_TYPES = {"user", "covergroup"}
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")


# ============================================================================
# Coverage data
# ============================================================================
def read_points(path):
    """Return the points of a coverage data file as (fields, count)."""
    points = []
    problems = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT_LINE.match(text)
            if not match:
                problems.append(f"{path}:{number}: unparsed line")
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points, problems


def source_lines(span, first):
    """Lines named by a point's S field, such as 12, 15-17 or 4,8."""
    lines = set()
    for part in (span or str(first)).split(","):
        low, _, high = part.partition("-")
        if low.isdigit():
            lines.update(range(int(low), int(high or low) + 1))
    return lines


def code_points(points, pattern):
    """Line and branch points of the files matching pattern, merged over
    instances. Key (file, line, column, kind) gives (count, source lines)."""
    merged = {}
    for fields, count in points:
        kind = fields.get("t")
        if kind not in ("line", "branch"):
            continue
        path = fields.get("f", "")
        if not fnmatch.fnmatch(path, pattern):
            continue
        line = int(fields.get("l", "0"))
        key = (path, line, fields.get("n", ""), fields.get("o", ""))
        total, lines = merged.get(key, (0, source_lines(fields.get("S"), line)))
        merged[key] = (total + count, lines)
    return merged


# ============================================================================
# Exclusions
# ============================================================================
def read_exclusions(path):
    """Return ([(file, first, last, kind or None, line number)], problems).
    A line reads FILE:LINE[-LAST] [KIND]  # reason."""
    exclusions = []
    problems = []
    if not os.path.exists(path):
        return exclusions, [f"{path} is missing"]
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            body, _, reason = text.partition("#")
            body = body.strip()
            if not body:
                continue
            words = body.split()
            match = re.fullmatch(r"(.+):(\d+)(?:-(\d+))?", words[0])
            if not match or len(words) > 2:
                problems.append(f"{path}:{number}: expected FILE:LINE[-LAST] [KIND]  # reason")
                continue
            if not reason.strip():
                problems.append(f"{path}:{number}: exclusion without a reason")
                continue
            first = int(match.group(2))
            last = int(match.group(3) or first)
            kind = words[1] if len(words) == 2 else None
            exclusions.append((match.group(1), first, last, kind, number))
    return exclusions, problems


def apply_exclusions(merged, exclusions, path):
    """Drop the excluded points. An exclusion that names no point, or a point
    that was hit, is a problem: the first has gone stale, and the second
    shows reachable logic."""
    problems = []
    for file, first, last, kind, number in exclusions:
        keys = [key for key in merged
                if key[0] == file and first <= key[1] <= last and kind in (None, key[3])]
        if not keys:
            problems.append(f"{path}:{number}: no coverage point at {file}:{first}"
                            + (f"-{last}" if last != first else "")
                            + (f" of kind {kind}" if kind else ""))
            continue
        for key in keys:
            if merged[key][0] > 0:
                problems.append(f"{path}:{number}: excluded point {file}:{key[1]} {key[3]} "
                                f"was hit {merged[key][0]} times")
            del merged[key]
    return problems


# ============================================================================
# Figures
# ============================================================================
def figures(merged):
    """Return per-file and total (hit, all) for lines and branches, and the
    missed lines and branches."""
    line_hits = collections.defaultdict(int)
    for (path, _, _, kind), (count, lines) in merged.items():
        if kind in ("cond_then", "cond_else"):
            continue
        for line in lines:
            line_hits[(path, line)] = max(line_hits[(path, line)], count)
    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed_lines = []
    missed_branches = []
    for (path, line), count in sorted(line_hits.items()):
        per_file[path][1] += 1
        if count:
            per_file[path][0] += 1
        else:
            missed_lines.append((path, line))
    for (path, line, column, kind), (count, _) in sorted(merged.items()):
        if kind not in BRANCH_KINDS:
            continue
        per_file[path][3] += 1
        if count:
            per_file[path][2] += 1
        else:
            missed_branches.append((path, line, column, kind))
    return per_file, missed_lines, missed_branches


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def source_text(path, line, cache):
    if path not in cache:
        try:
            with open(path, encoding="utf-8", errors="replace") as handle:
                cache[path] = handle.read().splitlines()
        except OSError:
            cache[path] = []
    lines = cache[path]
    return lines[line - 1].strip() if 0 < line <= len(lines) else ""


# ============================================================================
# Cover points
# ============================================================================
def read_labels(path):
    """Return ([(label, line number)], problems)."""
    labels = []
    problems = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            body = text.split("#", 1)[0].strip()
            if not body:
                continue
            if len(body.split()) != 1:
                problems.append(f"{path}:{number}: expected LABEL  # description")
                continue
            labels.append((body, number))
    return labels, problems


def cover_counts(points, label):
    """Return the summed count of the cover points named label, or None.
    A cover property matches on its label, a covergroup bin on the end of
    its hierarchical name (GROUP.POINT.BIN)."""
    found = False
    total = 0
    for fields, count in points:
        if fields.get("t") not in COVER_TYPES:
            continue
        name = fields.get("h", "")
        if fields.get("o") == label or name == label or name.endswith("." + label):
            found = True
            total += count
    return total if found else None


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data file")
    parser.add_argument("--files", default="rtl/*", help="source files that count")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    parser.add_argument("--holes", default=None, help="file for the missed lines and branches")
    args = parser.parse_args()

    failures = []
    if not os.path.exists(args.data):
        print(f"FAIL  coverage data {args.data} is missing")
        return 1
    points, problems = read_points(args.data)
    failures += problems
    merged = code_points(points, args.files)
    if not merged:
        failures.append(f"no line or branch point in files {args.files}")

    exclusions, problems = read_exclusions(args.exclusions)
    failures += problems
    failures += apply_exclusions(merged, exclusions, args.exclusions)

    # Figures
    per_file, missed_lines, missed_branches = figures(merged)
    line_hit = sum(value[0] for value in per_file.values())
    line_all = sum(value[1] for value in per_file.values())
    branch_hit = sum(value[2] for value in per_file.values())
    branch_all = sum(value[3] for value in per_file.values())
    print(f"{'File':<28} {'Lines':>18} {'Branches':>18}")
    for path in sorted(per_file):
        hit, total, bhit, btotal = per_file[path]
        print(f"{path:<28} {hit:>5}/{total:<5} {percent(hit, total):5.1f}% "
              f"{bhit:>5}/{btotal:<5} {percent(bhit, btotal):5.1f}%")
    print(f"{'Total':<28} {line_hit:>5}/{line_all:<5} {percent(line_hit, line_all):5.1f}% "
          f"{branch_hit:>5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}%")
    print(f"exclusions: {len(exclusions)} entries of {args.exclusions}")

    # Holes
    cache = {}
    if args.holes:
        with open(args.holes, "w", encoding="utf-8") as handle:
            for path, line in missed_lines:
                handle.write(f"line    {path}:{line}  {source_text(path, line, cache)}\n")
            for path, line, _, kind in missed_branches:
                handle.write(f"branch  {path}:{line} {kind}  {source_text(path, line, cache)}\n")

    # Thresholds
    line_figure = percent(line_hit, line_all)
    branch_figure = percent(branch_hit, branch_all)
    results = [("line coverage", line_figure, args.line_target),
               ("branch coverage", branch_figure, args.branch_target)]
    for name, figure, target in results:
        if figure >= target:
            print(f"PASS  {name} {figure:.1f}% (target {target:.0f}%)")
        else:
            print(f"FAIL  {name} {figure:.1f}% below {target:.0f}%")

    # Cover points
    if not os.path.exists(args.cover_points):
        failures.append(f"cover point list {args.cover_points} is missing")
        labels = []
    else:
        labels, problems = read_labels(args.cover_points)
        failures += problems
        if not labels and not problems:
            failures.append(f"cover point list {args.cover_points} names no cover point")
    hit_labels = 0
    for label, number in labels:
        count = cover_counts(points, label)
        if count is None:
            failures.append(f"cover point {label} ({args.cover_points}:{number}) "
                            "is not in the coverage data")
        elif count == 0:
            failures.append(f"cover point {label} ({args.cover_points}:{number}) was never hit")
        else:
            hit_labels += 1
    if labels and hit_labels == len(labels):
        print(f"PASS  cover points {hit_labels} of {len(labels)} hit")
    elif labels:
        print(f"cover points hit: {hit_labels} of {len(labels)}")

    for failure in failures:
        print(f"FAIL  {failure}")
    below = [name for name, figure, target in results if figure < target]
    return 1 if failures or below else 0


if __name__ == "__main__":
    sys.exit(main())
