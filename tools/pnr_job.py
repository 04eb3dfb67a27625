# ============================================================================
# pnr_job.py : eqcheck job of one routed unit
# ============================================================================

"""Writes the eqcheck job that proves a unit's routed netlist (in/routed.v)
equal to the reference of its RTL (in/ref.v), guided by the synthesis
stages (in/stages). Paths count from the job's folder."""

import argparse
import os


def quoted(items):
    return "[" + ", ".join("'%s'" % item for item in items) + "]"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--libs", required=True)
    parser.add_argument("--threads", default="3")
    parser.add_argument("--wall", default="3600")
    parser.add_argument("--no-hints", action="store_true")
    parser.add_argument("-o", dest="output", required=True)
    args = parser.parse_args()

    folder = os.path.dirname(os.path.abspath(args.output))
    golden = ["in/ref.v"]
    candidate = ["in/routed.v"]

    # Macros, and the parts of a proof with boxes, are compared at their
    # pins, by the box list of the reference
    if os.path.exists(os.path.join(folder, "in/ref.v.boxes")):
        golden.append("in/ref.v.boxes")
        candidate.append("in/ref.v.boxes")

    libs = [os.path.abspath(lib) for lib in args.libs.split()]
    lines = [
        "input_paths:",
        "  - %s" % quoted(golden),
        "  - %s" % quoted(candidate),
        "verilog_design1_top: '%s'" % args.top,
        "verilog_design2_top: '%s'" % args.top,
        "liberty_files: %s" % quoted(libs),
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        "clock: ['clk']",
        "threads: %s" % args.threads,
        "budget_wall_s: %s" % args.wall,
        "report_json: report.json",
    ]

    # A proof with the parts as black boxes compares the unit's own logic
    # alone, which the stages of the whole synthesis do not describe
    if not args.no_hints:
        lines.append("hints: ['in/stages']")
    with open(args.output, "w") as job:
        job.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
