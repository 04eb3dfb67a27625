#!/usr/bin/env python3
# ============================================================================
# draw.py : draws mutant lines with shuf and appends table rows
# ============================================================================
"""Draw one-line RTL faults and append them to mutants.tsv.

Lines are drawn once with shuf under a fixed seed, half from control logic
and half from data logic, and each drawn line takes one fault from the
fixed operator list below. Existing rows are never changed: a later draw
only adds rows, skipping lines that already have one.
"""

import argparse
import glob
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test"]

# Test that must catch a fault in each file. Units whose sweeper ports only
# the top drives take the top test that drives them.
TESTS = [
    (r"rtl/vfw_policy_loader", "test-loader"),
    (r"rtl/vfw_rule_counters", "test-rule_counters"),
    (r"rtl/vfw_events", "test-events"),
    (r"rtl/vfw_sweeper_acl", "top-commit-flood"),
    (r"rtl/vfw_sweeper_attach", "top-commit-revalidate"),
    (r"rtl/vfw_conn_table_evict", "top-overflow-evict"),
    (r"rtl/vfw_sweep", "test-sweeper"),
    (r"rtl/vfw_admission", "test-admission"),
    (r"rtl/vfw_lookup", "test-lookup"),
    (r"rtl/vfw_miss_tracker", "test-lookup"),
    (r"rtl/vfw_parser", "test-parser"),
    (r"rtl/vfw_pkt_buf", "test-pkt_buf"),
    (r"rtl/vfw_egress", "test-egress"),
    (r"rtl/vfw_host_mux", "test-egress"),
    (r"rtl/vfw_csr", "test-csr"),
    (r"rtl/vfw_counters", "test-csr"),
    (r"rtl/vfw_ram_", "test-ram"),
    (r"rtl/vfw_acl", "test-acl"),
    (r"rtl/vfw_tcp_", "test-tcp"),
    (r"rtl/vfw_flow_ctrl", "mutant-top"),
    (r"rtl/vfw_rx_gate", "mutant-top"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|else)\b|valid|ready|state|count|ptr|head|tail|full|empty|"
    r"grant|req|sof|last|done|busy|pending|hold|phase")


def replace_first(text, old, new):
    index = text.find(old)
    if index < 0:
        return None
    return text[:index] + new + text[index + len(old):]


def negate_if(text):
    match = re.search(r"\bif \(", text)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for position in range(start, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                inner = text[start + 1:position]
                return text[:start] + "(!(" + inner + "))" + text[position + 1:]
    return None


def drop_not(text):
    match = re.search(r"!(?!=)", text)
    if not match:
        return None
    return text[:match.start()] + text[match.end():]


def stuck_zero(text):
    match = re.match(r"^(\s*[\w\.\[\]:]+\s*<?=\s*)([^;]+);", text)
    if not match or match.group(2).strip() in ("'0", "1'b0", "'1"):
        return None
    return match.group(1) + "'0;" + text[match.end():]


OPERATORS = [
    ("eq_to_ne", lambda t: replace_first(t, " == ", " != ")),
    ("ne_to_eq", lambda t: replace_first(t, " != ", " == ")),
    ("and_to_or", lambda t: replace_first(t, " && ", " || ")),
    ("or_to_and", lambda t: replace_first(t, " || ", " && ")),
    ("lt_to_le", lambda t: replace_first(t, " < ", " <= ")),
    ("gt_to_ge", lambda t: replace_first(t, " > ", " >= ")),
    ("plus_to_minus", lambda t: replace_first(t, " + ", " - ")),
    ("one_to_zero", lambda t: replace_first(t, "1'b1", "1'b0")),
    ("zero_to_one", lambda t: replace_first(t, "1'b0", "1'b1")),
    ("negate_if", negate_if),
    ("drop_not", drop_not),
    ("stuck_zero", stuck_zero),
]


def test_for(path):
    for prefix, test in TESTS:
        if path.startswith(prefix):
            return test
    return None


def candidate_lines(path):
    """Lines of logic outside assertions, comments and declarations."""
    lines = open(os.path.join(ROOT, path)).read().split("\n")
    skip = False
    result = []
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            skip = True
        if skip:
            if stripped.startswith("`endif"):
                skip = False
            continue
        if not stripped or stripped.startswith("//"):
            continue
        if re.match(r"^(input|output|logic|localparam|parameter|typedef|module|"
                    r"import|end|begin|genvar|assign\s+\w+\s*=\s*'0;)", stripped):
            continue
        if "assert" in stripped or "$" in stripped:
            continue
        # Loop bounds and port or parameter connections are structure, not
        # logic, and a fault there mostly fails to build
        if re.match(r"^(for\s*\(|\.\w+\s*\()", stripped):
            continue
        result.append((number, text))
    return result


def shuf(items, count, seed):
    """Pick count items with shuf, seeded by a fixed byte stream."""
    if not items:
        return []
    source = os.path.join(ROOT, "build", "mutants", f"shuf-seed-{seed}")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as stream:
        stream.write((f"velar-fw-{seed}-" * 200000).encode())
    output = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [line for line in output.stdout.split("\n") if line]


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as table:
            header = table.readline()
            for line in table:
                if line.strip():
                    rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pools = {"control": [], "data": []}
    for pattern in args.files:
        for path in sorted(glob.glob(os.path.join(ROOT, pattern))):
            relative = os.path.relpath(path, ROOT)
            test = test_for(relative)
            if test is None:
                continue
            for number, text in candidate_lines(relative):
                if (relative, str(number)) in taken:
                    continue
                if not any(operator(text) for _, operator in OPERATORS):
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                pools[kind].append(f"{relative}:{number}")

    half = args.count // 2
    drawn = [("control", item) for item in shuf(pools["control"], args.count - half, args.seed)]
    drawn += [("data", item) for item in shuf(pools["data"], half, args.seed + 1)]

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    new_rows = []
    for kind, item in drawn:
        path, number = item.rsplit(":", 1)
        text = open(os.path.join(ROOT, path)).read().split("\n")[int(number) - 1]
        applicable = [(name, op(text)) for name, op in OPERATORS if op(text)]
        name_list = shuf([name for name, _ in applicable], 1, args.seed + int(number))
        name = name_list[0]
        mutated = dict(applicable)[name]
        new_rows.append({
            "id": f"M{next_id:02d}", "file": path, "line": number, "kind": kind,
            "operator": name, "old": text.strip(), "new": mutated.strip(),
            "test": test_for(path)})
        next_id += 1

    write_header = not os.path.exists(TABLE)
    with open(TABLE, "a") as table:
        if write_header:
            table.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"added {len(new_rows)} rows to {os.path.relpath(TABLE, ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
