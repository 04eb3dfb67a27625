#!/usr/bin/env python3
# ============================================================================
# run.py : applies each mutant to a copy and runs its test
# ============================================================================
"""Run the mutant table: every row must be killed by its test.

Each mutant is applied to its own copy of the tracked tree under
build/mutants/<id>. A mutant counts as killed only when its test ran and
failed at run time (an error or failed assertion reported with a
simulation time, or the test's watchdog), as its make output or a log it left
under the copy's build folder shows. A build error is not a kill. Every
simulation of the test ends at its first error (SIM_STOP_ON_ERROR in
tools/flow.mk), since that error already fails it. Rows
listed in waivers.tsv are reported but do not fail the run. Rows listed in
open.tsv survived and wait for a test or a proof; they are run only with
--open and are listed as known issues. Rows listed in equivalent.tsv have
been proved equal to the design by equiv.py (make mutants-equiv) and are
not run.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "coverage"))

from jobslots import Slots  # noqa: E402
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test"]
RUNTIME_FAILURE = re.compile(
    r"^\s+Time: |watchdog|^FAIL|^\d+ passed, [1-9]\d* failed", re.MULTILINE)
TIMEOUT_SECONDS = 900


def read_tsv(path, columns):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as table:
        table.readline()
        for line in table:
            if line.strip():
                rows.append(dict(zip(columns, line.rstrip("\n").split("\t"))))
    return rows


def simulation_logs(work):
    """Logs the test left under the copy's build folder."""
    found = []
    for folder, _, names in os.walk(os.path.join(work, "build")):
        found += [os.path.join(folder, name) for name in names if name.endswith(".log")]
    return found


def run_one(row):
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    files = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True,
                           text=True, check=True).stdout.split("\n")
    for name in files:
        if not name or name.startswith("build/"):
            continue
        target = os.path.join(work, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(os.path.join(ROOT, name), target)

    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved with edits above it; follow it only when
        # its text stands exactly once in the file.
        places = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(places) != 1:
            return row, "stale", "line gone; the row must leave the table"
        index = places[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))

    try:
        # Each run ends at its first error, which already decides the kill
        result = subprocess.run(["make", "--no-print-directory", "SIM_STOP_ON_ERROR=1",
                                 row["test"]],
                                cwd=work, capture_output=True, text=True,
                                timeout=TIMEOUT_SECONDS)
    except subprocess.TimeoutExpired:
        return row, "timeout", "wall-clock time-out (not a kill)"
    finally:
        # The copy's compiled images are a few hundred megabytes for a top
        # test and are never used again
        shutil.rmtree(os.path.join(work, "build", "sim-cache"), ignore_errors=True)
    log = result.stdout + result.stderr
    open(os.path.join(work, "mutant.log"), "w").write(log)
    if result.returncode == 0:
        return row, "survived", "test passed"
    if RUNTIME_FAILURE.search(log) or any(
            RUNTIME_FAILURE.search(open(name, errors="replace").read())
            for name in simulation_logs(work)):
        return row, "killed", ""
    return row, "build_error", "test did not run (not a kill)"


def main():
    rows = read_tsv(os.path.join(HERE, "mutants.tsv"), COLUMNS)
    waived = {row["id"]: row["reason"]
              for row in read_tsv(os.path.join(HERE, "waivers.tsv"), ["id", "reason"])}
    # Open rows are survivors still waiting for a killing test or a proof.
    # They run only on request, like the known-failing tests.
    open_rows = {row["id"]: row["reason"]
                 for row in read_tsv(os.path.join(HERE, "open.tsv"), ["id", "reason"])}
    equivalent = {row["id"]: row["reason"]
                  for row in read_tsv(os.path.join(HERE, "equivalent.tsv"), ["id", "reason"])}
    for row in rows:
        if row["id"] in equivalent:
            print(f"{row['id']} {row['file']}:{row['line']}: equivalent, not run "
                  f"({equivalent[row['id']]})")
    rows = [row for row in rows if row["id"] not in equivalent]
    parser = argparse.ArgumentParser(description="Run the mutant table")
    parser.add_argument("--open", action="store_true", help="run only the rows of open.tsv")
    parser.add_argument("--jobs", type=int, default=max(1, os.cpu_count() // 2),
                        help="mutants at a time when make passes no jobserver")
    parser.add_argument("selected", nargs="*", help="tests or mutant ids")
    arguments = parser.parse_args()
    only_open = arguments.open
    selected = set(arguments.selected)
    if only_open:
        if not open_rows:
            print("mutants: no open rows")
            return 0
        rows = [row for row in rows if row["id"] in open_rows]
    else:
        for row in rows:
            if row["id"] in open_rows:
                print(f"{row['id']} {row['file']}:{row['line']}: open, not run "
                      f"({open_rows[row['id']]})")
        rows = [row for row in rows if row["id"] not in open_rows]
    if selected:
        rows = [row for row in rows if row["test"] in selected or row["id"] in selected]
    if not rows:
        print("no mutants selected")
        return 1

    # Rows of top-level tests start first, since each of them compiles and
    # runs the whole engine and takes longest
    rows.sort(key=lambda row: not row["test"].startswith("top-"))

    slots = Slots(arguments.jobs)
    print("mutants: " + ("job slots shared with make" if slots.shared
                         else f"{arguments.jobs} at a time"), flush=True)

    def with_slot(row):
        token = slots.take()
        try:
            return run_one(row)
        finally:
            slots.give(token)

    failures = 0
    killed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(rows)) as pool:
        for row, status, note in pool.map(with_slot, rows):
            mark = status
            if status != "killed":
                if row["id"] in waived:
                    mark = f"{status} (waived: {waived[row['id']]})"
                else:
                    failures += 1
            else:
                killed += 1
            print(f"{row['id']} {row['file']}:{row['line']} {row['operator']} "
                  f"{row['test']}: {mark} {note}".rstrip())
    print(f"mutants: {killed} killed, {failures} not killed, {len(rows)} run")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
