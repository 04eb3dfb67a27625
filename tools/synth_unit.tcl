# ============================================================================
# synth_unit.tcl : one unit synthesized alone, with its timing
# ============================================================================

# Arguments: top, output folder, constraints, Liberty files, sources, threads
# and the goal (balanced unless given)
lassign $argv top out_dir sdc libs sources threads goal
if {$goal eq ""} {
  set goal balanced
}

# ============================================================================
# Read
# ============================================================================

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs
set_design_rules -same_polarity
set_thread_count $threads
read_rtl -top $top $sources
link_design $top
read_sdc $sdc

# ============================================================================
# Build and report
# ============================================================================

synthesize -goal $goal
report_results
report_estimate
report_checks -digits 0
write_netlist $out_dir/$top.v

# The make target reads this line and the layout estimate of FLOW-040
puts [format "unit worst slack %.1f ps" [worst_slack]]
