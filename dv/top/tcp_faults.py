#!/usr/bin/env python3
# ============================================================================
# tcp_faults.py : deliberate faults in a copy of the TCP model
# ============================================================================
"""Apply one deliberate test bug at a time to a copy of the testbench model
and run the TCP targets that should tell the engine apart from it. A fault
counts as caught only when the scoreboard reports a difference between the
engine and the faulty model. The test's own comparisons of the model with
the specification are not counted, because they do not involve the engine.
The product and the working tree are never changed."""

import os
import re
import shutil
import subprocess
import sys

MODEL = "dv/top/vfw_tb_model.svh"

# Name, old text, new text, targets. These are deliberate test bugs.
FAULTS = [
    ("old_segment_takes_window",
     "    if (int'(seg_end - c.dir[upper].edge_seq) < 0) return;\n",
     "    if (int'(seg_end - c.dir[upper].edge_seq) < 0) begin\n"
     "      c.dir[upper].window = d.window;\n"
     "      c.dir[upper].syn_window = 0;\n"
     "      return;\n"
     "    end\n",
     ["top-tcp-retransmit", "top-tcp-bidir-sweep"]),
    ("data_past_own_fin_taken",
     "    if (c.state == TCP_FIN_WAIT) return upper == c.first_fin_upper;\n",
     "    return 0;\n",
     ["top-tcp-close"]),
    ("syn_window_scaled",
     "return (scaling && !dir.syn_window) ?",
     "return (scaling) ?",
     ["top-tcp-scale", "top-tcp-syn-ack-early"]),
    ("errored_update_applied",
     "      if (cm.error || cm.creates) continue;",
     "      if (cm.creates) continue;",
     ["top-tcp-fcs"]),
    ("reopen_at_half_space",
     "plain_syn(d) && int'(d.seq - c.dir[upper].edge_seq) > 0;",
     "plain_syn(d) && (d.seq != c.dir[upper].edge_seq);",
     ["top-tcp-wrap"]),
    ("lost_update",
     "      if (cm.desc.protocol == ProtoTcp) void'(tcp_step(c, cm.desc, cm.upper));",
     "      if (cm.desc.protocol == ProtoTcp && cm.at % 97 != 5)"
     " void'(tcp_step(c, cm.desc, cm.upper));",
     ["top-tcp-bidir-sweep"]),
    ("rst_ack_checked",
     "      end else if (!in_window) return 0;",
     "      end else if (!in_window || !ack_ok) return 0;",
     ["top-tcp-rst"]),
    ("time_wait_from_either_side",
     "      end else if (c.state == TCP_CLOSING && upper == c.first_fin_upper &&\n"
     "                     d.ack == c.dir[!c.first_fin_upper].edge_seq) begin",
     "      end else if (c.state == TCP_CLOSING && d.ack == c.dir[!upper].edge_seq) begin",
     ["top-tcp-close"]),
    ("window_top_exclusive",
     "in_window = (int'(seg_end - snd.edge_seq) <= int'(rwin))",
     "in_window = (int'(seg_end - snd.edge_seq) < int'(rwin))",
     ["top-tcp-rst", "top-tcp-scale"]),
    ("no_provisional_delete",
     "        else if (c.originators_in_flight == 0) begin",
     "        else if (0) begin",
     ["top-tcp-fcs"]),
    ("floor_without_scaled_window",
     "int unsigned below = (rwin > 65535) ? rwin : 65535;",
     "int unsigned below = 65535;",
     ["top-tcp-scale"]),
    ("ack_floor_from_receiver",
     "int unsigned ack_below = (swin > 65535) ? swin : 65535;",
     "int unsigned ack_below = (rwin > 65535) ? rwin : 65535;",
     ["top-tcp-scale"]),
    ("stateless_direction_not_stored",
     "        if (r.action != ACT_DROP) begin\n          c.has_decision[upper] = 1;",
     "        if (0) begin\n          c.has_decision[upper] = 1;",
     ["top-tcp-stateless"]),
]

# The test's own comparisons of the model with the specification
OWN = re.compile(r"the model decides|the model holds|left open|the model keeps")


def board_errors(log):
    count = 0
    with open(log, errors="replace") as text:
        for line in text:
            if line.startswith("ERROR") and not OWN.search(line):
                count += 1
    return count


def main():
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    work = os.path.join(root, "build", "tcp-faults")
    only = sys.argv[1:]
    missed = 0
    for name, old, new, targets in FAULTS:
        if only and name not in only:
            continue
        copy = os.path.join(work, name)
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree(root, copy, ignore=shutil.ignore_patterns("build", ".git"))
        path = os.path.join(copy, MODEL)
        with open(path) as text:
            source = text.read()
        if source.count(old) != 1:
            print(f"{name}: the fault's text is not found once in the model")
            missed += 1
            continue
        with open(path, "w") as text:
            text.write(source.replace(old, new))
        for target in targets:
            run = subprocess.run(["make", target], cwd=copy, capture_output=True, text=True)
            log = os.path.join(copy, "build", "top", target[len("top-"):] + ".log")
            errors = board_errors(log) if os.path.exists(log) else 0
            caught = run.returncode != 0 and errors > 0
            missed += 0 if caught else 1
            print(f"FAULT: {name:32s} {target:24s} {'caught' if caught else 'missed'}"
                  f" ({errors} scoreboard errors)", flush=True)
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
