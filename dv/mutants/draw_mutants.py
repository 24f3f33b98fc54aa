#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py : draw one-line RTL faults into the mutant table
# ============================================================================
"""Draw RTL lines with shuf and add one fault per line to the mutant table."""

import argparse
import csv
import os
import random
import re
import subprocess
import sys
import tempfile

COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]

HEADER = """\
# Deliberate test bugs. Each row is one fault that run_mutants.py applies alone
# to a copy of rtl/ and runs against its test; the RTL itself is never changed.
# A row is removed only if it does not build or its line is gone. Status is
# active, or waived or equivalent with the reason after a colon.
"""

SEED = 1
RANDOM_SOURCE_BYTES = 1 << 20

CONTROL_NAMES = re.compile(r"valid|ready|state|enable|_en\b|_en_|\bsel|select")
CONTROL_KEYWORDS = re.compile(r"^\s*(if|else\s+if|case[xz]?|assign|wire)\b")
SKIP_START = re.compile(
    r"^\s*(module|endmodule|input|output|inout|reg|integer|genvar|localparam|"
    r"parameter|function|endfunction|generate|endgenerate|for|`|\.|\)|end\b|"
    r"begin\b|default\s*:\s*;)")


# ============================================================================
# Fault operators, tried in this order
# ============================================================================
def _find(pattern):
    regex = re.compile(pattern)
    return lambda code: [(m.start(), m.end()) for m in regex.finditer(code)]


OPERATORS = [
    ("== to !=", _find(r"(?<![=!<>])==(?!=)"), "!="),
    ("!= to ==", _find(r"!=(?!=)"), "=="),
    ("< to <=", _find(r"(?<![<])<(?![<=])"), "<="),
    ("<= to <", _find(r"(?<![<>=!])<=(?!=)"), "<"),
    ("> to >=", _find(r"(?<![>=-])>(?![>=])"), ">="),
    (">= to >", _find(r"(?<![>])>=(?!=)"), ">"),
    ("&& to ||", _find(r"&&"), "||"),
    ("|| to &&", _find(r"\|\|"), "&&"),
    ("& to |", _find(r"(?<![&~])&(?!&)"), "|"),
    ("| to &", _find(r"(?<![|~])\|(?!\|)"), "&"),
    ("+ to -", _find(r"\+(?![:+])"), "-"),
    ("- to +", _find(r"(?<![-])-(?![:>-])"), "+"),
    ("constant 0 to 1", _find(r"1'b0"), "1'b1"),
    ("constant 1 to 0", _find(r"1'b1"), "1'b0"),
    ("~ removed", _find(r"~(?![&|^])"), ""),
    ("! removed", _find(r"!(?!=)"), ""),
]
TERNARY = "ternary arms swapped"


def protected_spans(code):
    """Spans that no operator may touch: [] selects and assignment <=."""
    spans = []
    depth = 0
    bracket_start = None
    assigned = False
    index = 0
    while index < len(code):
        char = code[index]
        if char == "[":
            if bracket_start is None:
                bracket_start = index
            depth += 1
        elif char == "]" and depth:
            depth -= 1
            if depth == 0:
                spans.append((bracket_start, index + 1))
                bracket_start = None
        elif char == ";":
            assigned = False
        elif depth == 0 and code.startswith("<=", index) and not assigned:
            if paren_depth(code, index) == 0:
                spans.append((index, index + 2))
                assigned = True
                index += 2
                continue
        elif depth == 0 and char == "=" and not assigned:
            before = code[index - 1] if index else ""
            after = code[index + 1] if index + 1 < len(code) else ""
            if before not in "=!<>" and after != "=" and paren_depth(code, index) == 0:
                assigned = True
        index += 1
    return spans


def paren_depth(code, position):
    return code[:position].count("(") - code[:position].count(")")


def ternary_swap(code):
    """Swap the arms of a one-line cond ? a : b; after an assignment."""
    match = re.match(r"^(.*?(?:<=|=)\s*[^?;]*\?)([^?:;]+):([^?:;]+);\s*$", code)
    if not match or "[" in match.group(2) + match.group(3):
        return None
    first = match.group(2).strip()
    second = match.group(3).strip()
    if first == second:
        return None
    return f"{match.group(1)} {second} : {first};"


def faults_for(code):
    """All (operator name, new code) that apply to one line of code."""
    spans = protected_spans(code)
    faults = []
    for name, finder, replacement in OPERATORS:
        for start, end in finder(code):
            if any(low <= start < high or low < end <= high for low, high in spans):
                continue
            faults.append((name, code[:start] + replacement + code[end:]))
            break
    swapped = ternary_swap(code)
    if swapped:
        faults.append((TERNARY, swapped))
    return faults


# ============================================================================
# Candidate lines
# ============================================================================
def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def candidates(path):
    """Lines of one file that take a fault: (line number, text, is control)."""
    found = []
    in_block_comment = False
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if in_block_comment:
                if "*/" in text:
                    in_block_comment = False
                continue
            if text.lstrip().startswith("/*"):
                in_block_comment = "*/" not in text
                continue
            code = strip_comment(text)
            if not code.strip() or SKIP_START.match(code):
                continue
            if code.lstrip().startswith("wire") and "=" not in code:
                continue
            if not faults_for(code.strip()):
                continue
            control = bool(CONTROL_KEYWORDS.match(code) and CONTROL_NAMES.search(code))
            found.append((number, text.strip(), control))
    return found


def unit_of(path, tests):
    base = os.path.splitext(os.path.basename(path))[0]
    matches = [unit for unit in tests if base == unit or base.startswith(unit + "_")]
    return max(matches, key=len) if matches else None


def shuffle(lines, source):
    """Order lines with shuf and the fixed random source."""
    if not lines:
        return []
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as pool:
        pool.write("\n".join(lines) + "\n")
    try:
        result = subprocess.run(["shuf", f"--random-source={source}", pool.name],
                                check=True, capture_output=True, text=True)
    finally:
        os.unlink(pool.name)
    return result.stdout.splitlines()


# ============================================================================
# Table
# ============================================================================
def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, encoding="utf-8") as handle:
        body = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(path, rows):
    with open(path, "w", encoding="utf-8", newline="") as handle:
        handle.write(HEADER)
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t",
                                quoting=csv.QUOTE_NONE, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("files", nargs="+", help="unit RTL files")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST",
                        help="test that should catch faults in UNIT")
    parser.add_argument("--count", type=int, default=30, help="rows to add")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--random-source", default="build/mutants/random_source.bin")
    args = parser.parse_args()

    tests = dict(item.split("=", 1) for item in args.test)
    rows = read_table(args.table)
    used = {(row["file"], row["old"]) for row in rows}

    control_pool = []
    other_pool = []
    texts = {}
    for path in args.files:
        relative = os.path.relpath(path)
        unit = unit_of(relative, tests)
        if unit is None:
            sys.exit(f"no --test given for the unit of {relative}")
        for number, text, control in candidates(path):
            if (relative, text) in used:
                continue
            key = f"{relative}:{number}"
            texts[key] = (unit, relative, number, text)
            (control_pool if control else other_pool).append(key)

    os.makedirs(os.path.dirname(args.random_source) or ".", exist_ok=True)
    with open(args.random_source, "wb") as handle:
        handle.write(random.Random(SEED).randbytes(RANDOM_SOURCE_BYTES))

    control_order = shuffle(control_pool, args.random_source)
    other_order = shuffle(other_pool, args.random_source)
    control_share = args.count // 2
    drawn = control_order[:control_share]
    drawn += other_order[:args.count - len(drawn)]
    if len(drawn) < args.count:
        drawn += control_order[control_share:control_share + args.count - len(drawn)]

    next_id = 1 + max((int(row["id"].lstrip("M")) for row in rows), default=0)
    for key in drawn:
        unit, relative, number, text = texts[key]
        code, marker, comment = text.partition("//")
        faults = faults_for(code.strip())
        name, new = faults[next_id % len(faults)]
        if marker:
            new = f"{new} {marker}{comment}"
        rows.append({
            "id": f"M{next_id:03d}",
            "unit": unit,
            "file": relative,
            "line": number,
            "old": text,
            "new": new,
            "test": tests[unit],
            "status": "active",
        })
        print(f"M{next_id:03d}  {relative}:{number}  {name}")
        next_id += 1

    write_table(args.table, rows)
    print(f"{len(drawn)} rows added, {len(rows)} in {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
