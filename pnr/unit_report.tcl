# ============================================================================
# unit_report.tcl : figures of one routed unit by corner
# ============================================================================

# Runs after the final report, with the extracted parasitics loaded, and
# writes one figure per line to unit_figures.txt in the reports folder.
set figures_file [file join $::env(REPORTS_DIR) unit_figures.txt]
set figures [open $figures_file w]

# ============================================================================
# Cells and area
# ============================================================================

# Fill, decap and tap cells are left out of the cell count and the area
set block [ord::get_db_block]

set cells  0
set macros 0
set cell_area  0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP}} {
    continue
  }
  set area [expr {[ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}

set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
set die [$block getDieArea]
set die_area [expr {[ord::dbu_to_microns [$die dx]] * [ord::dbu_to_microns [$die dy]]}]

puts $figures [format "cells %d" $cells]
puts $figures [format "macros %d" $macros]
puts $figures [format "cell_area_um2 %.1f" $cell_area]
puts $figures [format "macro_area_um2 %.1f" $macro_area]
puts $figures [format "die_area_um2 %.1f" $die_area]
puts $figures [format "utilization_pct %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# ============================================================================
# Routing
# ============================================================================

# A signal net with two or more pins and no wire is open
set nets     0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures [format "routed_nets %d" [expr {$nets - $unrouted}]]
puts $figures [format "unrouted_nets %d" $unrouted]

# ============================================================================
# Slack by corner
# ============================================================================

foreach corner $::env(CORNERS) {
  foreach {kind side} {setup -max hold -min} {
    set wns [worst_slack $side -corner $corner]
    set tns [total_negative_slack $side -corner $corner]
    puts $figures [format "%s_%s_wns_ps %.1f" [string tolower $corner] $kind $wns]
    puts $figures [format "%s_%s_tns_ps %.1f" [string tolower $corner] $kind $tns]
  }
}

close $figures
puts "Unit figures written to $figures_file"

# ============================================================================
# Failing paths by corner
# ============================================================================

# Start, end and slack of the worst path, and of up to 20 failing
# endpoints, per corner and check
set paths_file [file join $::env(REPORTS_DIR) unit_paths.txt]
set paths [open $paths_file w]
foreach corner $::env(CORNERS) {
  foreach {kind side} {setup max hold min} {
    foreach path_end [find_timing_paths -path_delay $side -corner $corner -group_path_count 1] {
      puts $paths [format "%s %s worst %.1f %s %s" [string tolower $corner] $kind \
                     [get_property $path_end slack] \
                     [get_full_name [get_property $path_end startpoint]] \
                     [get_full_name [get_property $path_end endpoint]]]
    }
    foreach path_end [find_timing_paths -path_delay $side -corner $corner \
                        -group_path_count 20 -endpoint_path_count 1 -slack_max 0] {
      set start [get_full_name [get_property $path_end startpoint]]
      set end   [get_full_name [get_property $path_end endpoint]]
      puts $paths [format "%s %s failing %.1f %s %s" [string tolower $corner] $kind \
                     [get_property $path_end slack] $start $end]
    }
  }
}
close $paths
puts "Failing paths written to $paths_file"
