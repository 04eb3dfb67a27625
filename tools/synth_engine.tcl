# ============================================================================
# synth_engine.tcl : whole engine synthesis with timing and area reports
# ============================================================================

# Arguments: top, output folder, constraints, Liberty files, macro names,
# sources, threads, the mode (flat unless units is given) and the defines
lassign $argv top out_dir sdc libs macros sources threads mode defines

# ============================================================================
# Read
# ============================================================================

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs
set_design_rules -same_polarity
set_thread_count $threads

# For the area table the logic is optimized over the unit borders, and the
# cells are then grouped by unit so that their names carry the unit path.
if {$mode eq "units"} {
  set_keep_hierarchy -all -across -min_size 2000
}

foreach macro $macros {
  read_rtl -blackbox $macro
}
set define_args {}
foreach define $defines {
  lappend define_args -define $define
}
read_rtl {*}$define_args -top $top $sources
link_design $top
read_sdc $sdc

# ============================================================================
# Build and report
# ============================================================================

synthesize
report_results
report_estimate -path_count 4
report_checks -path_count 40 -format end -digits 0
report_checks -path_count 5 -digits 0
write_netlist -flat -paths $out_dir/$top.v
