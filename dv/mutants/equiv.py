#!/usr/bin/env python3
# ============================================================================
# equiv.py : equivalence proofs of surviving mutants
# ============================================================================
"""Prove surviving mutants equivalent to the design.

Each mutant of PROOFS is applied to a copy of its file under
build/mutants-equiv/<id>, and the copy is proved equal to the design by the
method named for it. Every proof is run a second time against a control copy
that carries a deliberate difference of the same file, and that run must end
in a refuted proof, so that a proof which cannot fail is never counted. The
run passes only when every mutant is proved and every control is refuted. A
tool error, a time-out or an undecided proof fails it.

Methods:
  structural  Both copies are elaborated and flattened by Yosys, their nets
              are paired by name (equiv_make) and every pair is proved by
              SAT (equiv_simple). The macros are read as black boxes, so
              their pins are compared and their contents are not.
  miter       Both copies sit in one harness that drives them with the same
              free inputs, assumes reset in the first cycle and asserts that
              every output agrees in every later cycle. SymbiYosys proves it
              with ABC's PDR, which needs no depth.
"""

import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
WORK = os.path.join(ROOT, "build", "mutants-equiv")
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test"]
TIMEOUT_SECONDS = 1800

# Files read ahead of the unit, and the unit's top
PROOFS = {
    "M29": {
        "method": "structural",
        "top": "vfw_acl_slices",
        "files": ["rtl/vfw_pkg.sv", "rtl/vfw_acl_pkg.sv", "rtl/vfw_ram_pkg.sv",
                  "rtl/vfw_ram_1r1w_mask.sv"],
        "macros": ["dv/macros/fakeregfile_64x64.sv"],
        "control": ("product &= slice_rdata[s];", "product |= slice_rdata[s];"),
    },
}


def read_rows():
    rows = {}
    with open(os.path.join(HERE, "mutants.tsv")) as table:
        table.readline()
        for line in table:
            if line.strip():
                row = dict(zip(COLUMNS, line.rstrip("\n").split("\t")))
                rows[row["id"]] = row
    return rows


def replace_line(text, old, new):
    """The text with the one line that reads old replaced by new."""
    lines = text.split("\n")
    places = [number for number, line in enumerate(lines) if line.strip() == old]
    if len(places) != 1:
        raise ValueError(f"line '{old}' found {len(places)} times")
    line = lines[places[0]]
    lines[places[0]] = line[:len(line) - len(line.lstrip())] + new
    return "\n".join(lines)


def macro_stub(path):
    """A black box with the port list of a macro model."""
    text = open(os.path.join(ROOT, path)).read()
    header = re.search(r"module\s+\w+\s*\(.*?\);", text, re.S)
    return "(* blackbox *)\n" + header.group(0) + "\nendmodule\n"


def run_tool(command, folder, log):
    try:
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True,
                                timeout=TIMEOUT_SECONDS)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired:
        output = "time-out\n"
        code = None
    open(os.path.join(folder, log), "w").write(output)
    return code, output


def structural(proof, folder, gate_text, unit_path):
    open(os.path.join(folder, "gate.sv"), "w").write(gate_text)
    stubs = []
    for index, macro in enumerate(proof["macros"]):
        name = f"macro_{index}.sv"
        open(os.path.join(folder, name), "w").write(macro_stub(macro))
        stubs.append(name)
    files = [os.path.join(ROOT, name) for name in proof["files"]] + stubs
    top = proof["top"]
    script = []
    for design, unit in (("gold", os.path.join(ROOT, unit_path)), ("gate", "gate.sv")):
        script += [
            f"read_slang -DSYNTHESIS {' '.join(files)} {unit} --top {top}",
            f"hierarchy -top {top}",
            "proc",
            "flatten",
            "opt_clean",
            f"rename {top} {design}",
            f"design -stash {design}",
        ]
    script += [
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        "equiv_make gold gate equiv",
        "hierarchy -top equiv",
        "equiv_simple",
        "equiv_status",
    ]
    open(os.path.join(folder, "equiv.ys"), "w").write("\n".join(script) + "\n")
    code, output = run_tool(["yosys", "-m", "slang", "-s", "equiv.ys"], folder, "equiv.log")
    counts = re.search(r"Of those cells (\d+) are proven and (\d+) are unproven", output)
    if code != 0 or not counts:
        return "error", f"yosys exit {code}, see {folder}/equiv.log"
    proven, unproven = int(counts.group(1)), int(counts.group(2))
    if unproven == 0 and proven > 0:
        return "proved", f"{proven} net pairs proved"
    return "refuted", f"{unproven} of {proven + unproven} net pairs unproven"


def miter(proof, folder, gate_text, unit_path):
    top = proof["top"]
    gold = open(os.path.join(ROOT, unit_path)).read()
    open(os.path.join(folder, "gold.sv"), "w").write(
        re.sub(rf"\bmodule\s+{top}\b", f"module {top}_gold", gold, count=1))
    open(os.path.join(folder, "gate.sv"), "w").write(
        re.sub(rf"\bmodule\s+{top}\b", f"module {top}_gate", gate_text, count=1))
    shutil.copy2(os.path.join(ROOT, proof["harness"]), os.path.join(folder, "harness.sv"))
    harness_top = re.search(r"\bmodule\s+(\w+)", open(os.path.join(ROOT, proof["harness"])).read())
    names = [os.path.basename(name) for name in proof["files"]]
    config = [
        "[options]",
        "mode prove",
        "",
        "[engines]",
        "abc pdr",
        "",
        "[script]",
        f"read_slang -DSYNTHESIS {' '.join(names)} gold.sv gate.sv harness.sv "
        f"--top {harness_top.group(1)}",
        f"prep -top {harness_top.group(1)}",
        "async2sync",
        "",
        "[files]",
    ] + [os.path.join(ROOT, name) for name in proof["files"]] + [
        "gold.sv", "gate.sv", "harness.sv"]
    open(os.path.join(folder, "equiv.sby"), "w").write("\n".join(config) + "\n")
    code, output = run_tool(["sby", "-f", "-d", "proof", "equiv.sby"], folder, "equiv.log")
    if "DONE (PASS" in output and code == 0:
        return "proved", "PDR proof"
    if "DONE (FAIL" in output:
        return "refuted", "PDR found a differing trace"
    return "error", f"sby exit {code}, see {folder}/equiv.log"


def run_one(job):
    row, control = job
    proof = PROOFS[row["id"]]
    name = row["id"] + ("-control" if control else "")
    folder = os.path.join(WORK, name)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    text = open(os.path.join(ROOT, row["file"])).read()
    try:
        old, new = proof["control"] if control else (row["old"], row["new"])
        gate_text = replace_line(text, old, new)
    except ValueError as error:
        return name, control, "error", str(error)
    method = structural if proof["method"] == "structural" else miter
    status, note = method(proof, folder, gate_text, row["file"])
    return name, control, status, note


def main():
    rows = read_rows()
    selected = sys.argv[1:] or sorted(PROOFS)
    jobs = []
    for ident in selected:
        if ident not in PROOFS or ident not in rows:
            print(f"{ident}: no proof set up")
            return 1
        jobs += [(rows[ident], False), (rows[ident], True)]
    os.makedirs(WORK, exist_ok=True)
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        for name, control, status, note in pool.map(run_one, jobs):
            wanted = "refuted" if control else "proved"
            verdict = "ok" if status == wanted else "FAIL"
            if status != wanted:
                failures += 1
            print(f"{name}: {status} ({note}), expected {wanted}: {verdict}")
    print(f"equivalence: {len(jobs) - failures} of {len(jobs)} runs as expected")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
