#!/usr/bin/env python3
# ============================================================================
# make_mutant.py : copies the unit with one deliberate fault
# ============================================================================
"""Write a copy of the connection table RTL with one row of mutants.tsv
applied, and a file list that runs the testbench on that copy.

Usage: make_mutant.py ID OUT_DIR. The id "none" copies the RTL unchanged.
The old text must occur exactly once in its file, or the row is stale and
the script fails.
"""

import os
import shutil
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", "..", ".."))
SOURCES = ["vfw_conn_pkg.sv", "vfw_conn_table_bank.sv", "vfw_conn_table_insert.sv",
           "vfw_conn_table.sv"]


def read_rows():
    rows = {}
    with open(os.path.join(HERE, "mutants.tsv")) as table:
        table.readline()
        for line in table:
            if line.strip() and not line.startswith("#"):
                ident, name, old, new, _ = line.rstrip("\n").split("\t")
                rows[ident] = (name, old.replace("\\n", "\n"), new.replace("\\n", "\n"))
    return rows


def main():
    ident, out = sys.argv[1], sys.argv[2]
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    for name in SOURCES:
        shutil.copy2(os.path.join(ROOT, "rtl", name), out)
    if ident != "none":
        name, old, new = read_rows()[ident]
        path = os.path.join(out, name)
        text = open(path).read()
        if text.count(old) != 1:
            sys.exit(f"{ident}: the recorded text is not found exactly once in {name}")
        open(path, "w").write(text.replace(old, new))
    files = []
    with open(os.path.join(ROOT, "dv", "unit", "conn_table", "files.f")) as listing:
        for line in listing:
            entry = line.strip()
            if os.path.basename(entry) in SOURCES:
                entry = os.path.join(out, os.path.basename(entry))
            files.append(entry)
    open(os.path.join(out, "files.f"), "w").write("\n".join(files) + "\n")


if __name__ == "__main__":
    main()
