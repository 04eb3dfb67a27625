#!/usr/bin/env python3
# ============================================================================
# faults.py : deliberate test bugs in copies of the tracker
# ============================================================================
"""Apply each deliberate bug to a copy of the tracker under the build folder,
run the proof task on the copy, and require the run to fail on the property
that the bug is meant to break."""

import argparse
import pathlib
import re
import shutil
import subprocess
import sys

# ============================================================================
# Deliberate test bugs
# ============================================================================

# name, RTL file, text in the file, text put in its place, task, property
FAULTS = [
    ("release_in_attach_hold", "rtl/vfw_miss_tracker.sv",
     "          && !(attach_hold_q && attach_hold_entry_q == entry_t'(e))\n"
     "          && !(join_now && hit_entry == entry_t'(e))\n",
     "          && !(join_now && hit_entry == entry_t'(e))\n",
     "sweep_bmc", "p_attach_kept"),
    ("lock_beside_lookup", "rtl/vfw_miss_tracker.sv",
     "  assign lock_ready  = !req_valid;\n",
     "  assign lock_ready  = 1'b1;\n",
     "sweep_bmc", "p_lock_apart"),
    ("lock_waits_two_slots", "rtl/vfw_miss_tracker.sv",
     "  assign lock_ready  = !req_valid;\n",
     "  assign lock_ready  = !req_valid && !m1_valid_q;\n",
     "sweep_bmc", "p_lock_answer"),
    ("held_entry_reused", "rtl/vfw_miss_tracker.sv",
     "      if (!live[e]) begin\n        free_found = 1'b1;\n",
     "      if (!live[e] || phase_q[e] == PHASE_SWEEP) begin\n        free_found = 1'b1;\n",
     "sweep_bmc", "p_swept_kept"),
    ("take_keeps_phase", "rtl/vfw_miss_tracker.sv",
     "          if (lock_take && hit_entry == entry_t'(e)) begin\n"
     "            phase_q[e] <= PHASE_SWEEP;\n",
     "          if (lock_take && hit_entry == entry_t'(e)) begin\n",
     "sweep_bmc", "p_swept_held"),
    ("attach_any_phase", "rtl/vfw_miss_tracker.sv",
     "end else if (m1_lock_walk_q && phase_q[hit_entry] == PHASE_RESIDENT) begin",
     "end else if (m1_lock_walk_q) begin",
     "sweep_bmc", "p_attach_resident"),
    ("key_fetch_beside_candidate", "rtl/vfw_miss_tracker_match.sv",
     "      key_read_done_q <= key_read && !candidate_read;\n",
     "      key_read_done_q <= key_read;\n",
     "sweep_bmc", "p_key_read"),
]

# ============================================================================
# Runs
# ============================================================================


def run_fault(root, build, sby, name, path, old, new, task, prop):
    folder = build / name
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)

    # Copy of the RTL file with the bug
    text = (root / path).read_text()
    if text.count(old) != 1:
        print(f"{name}: text to replace found {text.count(old)} times in {path}")
        return False
    copy = folder / pathlib.Path(path).name
    copy.write_text(text.replace(old, new))

    # Copy of the proof script that reads the copy
    script = (root / sby).read_text()
    script = re.sub(r"^" + re.escape(path) + r"$", str(copy), script, flags=re.M)
    if str(copy) not in script:
        print(f"{name}: {path} not in the [files] section of {sby}")
        return False
    script = re.sub(r"^\[files\]$", "[files]", script, flags=re.M)
    job = folder / "fault.sby"
    job.write_text(script)

    work = folder / task
    result = subprocess.run(["sby", "-f", "-d", str(work), str(job), task],
                            cwd=root, capture_output=True, text=True)
    log = result.stdout + result.stderr
    (folder / "run.log").write_text(log)
    status = (work / "status").read_text().split()[0] if (work / "status").exists() else "NONE"
    failed = [line for line in log.splitlines() if "failed assertion" in line]
    caught = status == "FAIL" and any(prop in line for line in failed)
    print(f"{name}: status {status}, {'caught by ' + prop if caught else 'NOT caught by ' + prop}")
    for line in failed:
        print(f"  {line.split('summary:')[-1].strip()}")
    return caught


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--sby", default="dv/formal/miss_merge/miss_merge.sby")
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    build = pathlib.Path(args.build).resolve()
    chosen = [f for f in FAULTS if not args.names or f[0] in args.names]
    missed = [f[0] for f in chosen if not run_fault(root, build, args.sby, *f)]
    if missed:
        print(f"FAIL: faults not caught: {' '.join(missed)}")
        return 1
    print(f"PASS: {len(chosen)} deliberate faults caught")
    return 0


if __name__ == "__main__":
    sys.exit(main())
