#!/usr/bin/env python3
# ============================================================================
# prove_equiv.py : equivalence proofs of mutants marked equivalent
# ============================================================================
"""Apply each mutant that has a proof file to a copy and run the proof.

A .eqy file is a partitioned equivalence check. A .ys file writes a miter of
the gold and mutant units to build/equiv/ID/miter.aig, for a fault that is
masked only in a later cycle. ABC then merges the registers it proves equal
(scorr) and proves the miter output never asserted (pdr).
"""

import os
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_mutants  # noqa: E402
from draw_mutants import read_table  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))

MITER_SCRIPT = "read_aiger {}; strash; scorr; pdr"


def run_proof(ident, kind, folder, handle):
    """Run one proof with its output in handle; return the line that passes it."""
    proof = os.path.join(HERE, "equiv", ident + kind)
    if kind == ".eqy":
        code = subprocess.call(["eqy", "-f", "-d", os.path.join(folder, "work"), proof],
                               stdout=handle, stderr=subprocess.STDOUT)
        return code, "Successfully proved designs equivalent"
    code = subprocess.call(["yosys", "-q", "-s", proof], stdout=handle, stderr=subprocess.STDOUT)
    if code == 0:
        handle.flush()
        command = MITER_SCRIPT.format(os.path.join(folder, "miter.aig"))
        code = subprocess.call(["yosys-abc", "-c", command], stdout=handle,
                               stderr=subprocess.STDOUT)
    return code, "Property proved."


def main():
    rows = {row["id"]: row for row in read_table(os.path.join(HERE, "mutants.tsv"))}
    proofs = sorted(os.path.splitext(name) for name in os.listdir(os.path.join(HERE, "equiv"))
                    if name.endswith((".eqy", ".ys")))
    # Only the named mutants, where any are named
    if sys.argv[1:]:
        proofs = [proof for proof in proofs if proof[0] in sys.argv[1:]]
    if not proofs:
        print("FAIL  no equivalence proofs found")
        return 1
    status = 0
    for ident, kind in proofs:
        folder = os.path.join("build", "equiv", ident)
        run_mutants.make_copy(".", os.path.join(folder, "mutant"))
        error = run_mutants.apply_row(rows[ident], os.path.join(folder, "mutant"))
        if error:
            print(f"FAIL  equivalence {ident}: {error}")
            status = 1
            continue
        log = os.path.join(folder, "proof.log")
        with open(log, "w", encoding="utf-8") as handle:
            code, passed = run_proof(ident, kind, folder, handle)
        with open(log, encoding="utf-8") as handle:
            text = handle.read()
        proved = code == 0 and passed in text
        print(("PASS  " if proved else "FAIL  ") + f"equivalence {ident}  {log}")
        status |= 0 if proved else 1
    return status


if __name__ == "__main__":
    sys.exit(main())
