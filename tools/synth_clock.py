#!/usr/bin/env python3
# ============================================================================
# synth_clock.py : clock verdict of a gatesyn log
# ============================================================================
"""Reads the FLOW-040 note of a gatesyn log, prints the clock figure and
exits 0 only if the estimate meets the clock. A log without exactly one
such note, a note whose clock figure does not parse, a missed clock or a
clock out of reach (FLOW-042) exits 1.

  synth_clock.py LOG"""

import re
import sys

NOTE = re.compile(r"\[FLOW-040\]")
FIGURE = re.compile(r"the clock of (\d+) ps is (met with|missed by) (\d+) ps")


def verdict(text):
    notes = [line for line in text.splitlines() if NOTE.search(line)]
    if len(notes) != 1:
        return False, "%d FLOW-040 notes, expected one" % len(notes)
    note = notes[0]
    figures = FIGURE.findall(note)
    if len(figures) != 1:
        return False, "clock figure not found in: %s" % note.strip()
    period, kind, value = figures[0]
    if "[FLOW-042]" in text:
        return False, "clock of %s ps out of reach (FLOW-042)" % period
    if kind == "missed by" or "missed" in note:
        return False, "clock of %s ps missed by %s ps" % (period, value)
    return True, "clock of %s ps met with %s ps" % (period, value)


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    try:
        text = open(sys.argv[1], errors="replace").read()
    except OSError as error:
        sys.exit("synth_clock.py: %s" % error)
    met, message = verdict(text)
    print("synth_clock.py: %s" % message)
    sys.exit(0 if met else 1)


if __name__ == "__main__":
    main()
