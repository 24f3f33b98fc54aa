#!/usr/bin/env python3
# ============================================================================
# prove_equiv.py : equivalence proofs of mutants marked equivalent
# ============================================================================
"""Apply each mutant that has a proof file to a copy and run the proof."""

import os
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_mutants  # noqa: E402
from draw_mutants import read_table  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))


def main():
    rows = {row["id"]: row for row in read_table(os.path.join(HERE, "mutants.tsv"))}
    proofs = sorted(name[:-4] for name in os.listdir(os.path.join(HERE, "equiv"))
                    if name.endswith(".eqy"))
    if not proofs:
        print("FAIL  no equivalence proofs found")
        return 1
    status = 0
    for ident in proofs:
        folder = os.path.join("build", "equiv", ident)
        run_mutants.make_copy(".", os.path.join(folder, "mutant"))
        error = run_mutants.apply_row(rows[ident], os.path.join(folder, "mutant"))
        if error:
            print(f"FAIL  equivalence {ident}: {error}")
            status = 1
            continue
        log = os.path.join(folder, "eqy.log")
        with open(log, "w", encoding="utf-8") as handle:
            code = subprocess.call(["eqy", "-f", "-d", os.path.join(folder, "work"),
                                    os.path.join(HERE, "equiv", ident + ".eqy")],
                                   stdout=handle, stderr=subprocess.STDOUT)
        with open(log, encoding="utf-8") as handle:
            text = handle.read()
        proved = code == 0 and "Successfully proved designs equivalent" in text
        print(("PASS  " if proved else "FAIL  ") + f"equivalence {ident}  {log}")
        status |= 0 if proved else 1
    return status


if __name__ == "__main__":
    sys.exit(main())
