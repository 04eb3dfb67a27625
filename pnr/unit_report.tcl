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

# ============================================================================
# Port paths by corner
# ============================================================================

# Worst setup slack of every port bus, apart for the paths between the port
# and the unit's own registers or macros and for the paths that cross the
# unit from port to port. The budget estimate is calibrated from these.
proc port_bus {name} {
  regsub {\[[0-9]+\]$} $name {} bus
  return $bus
}

proc worst_path {corner from to} {
  if {[llength $from] == 0 || [llength $to] == 0} {
    return {}
  }
  set found [find_timing_paths -path_delay max -corner $corner -group_path_count 1 -from $from -to $to]
  if {[llength $found] == 0} {
    return {}
  }
  set path_end [lindex $found 0]
  return [list [get_property $path_end slack] \
            [port_bus [get_full_name [get_property $path_end startpoint]]] \
            [port_bus [get_full_name [get_property $path_end endpoint]]]]
}

set macro_cells [get_cells -quiet -filter "ref_name=~fake*"]
set macro_clocks {}
set macro_inputs {}
foreach pin [get_pins -quiet -of_objects $macro_cells -filter "direction==input"] {
  if {[get_property $pin lib_pin_name] in {clk rclk wclk}} {
    lappend macro_clocks $pin
  } else {
    lappend macro_inputs $pin
  }
}
set own_starts [concat [all_registers -clock_pins] $macro_clocks]
set own_ends   [concat [all_registers -data_pins] $macro_inputs]
set port_inputs [delete_from_list [all_inputs] [get_ports clk]]

set buses [dict create]
foreach port [concat $port_inputs [all_outputs]] {
  dict lappend buses [port_bus [get_full_name $port]] $port
}

set ports_file [file join $::env(REPORTS_DIR) unit_ports.txt]
set port_lines [open $ports_file w]
foreach corner $::env(CORNERS) {
  dict for {bus bits} $buses {
    set direction [get_property [lindex $bits 0] direction]
    if {$direction eq "input"} {
      set own   [worst_path $corner $bits $own_ends]
      set cross [worst_path $corner $bits [all_outputs]]
    } else {
      set own   [worst_path $corner $own_starts $bits]
      set cross [worst_path $corner $port_inputs $bits]
    }
    foreach {kind found} [list own $own cross $cross] {
      if {$found ne {}} {
        lassign $found slack start end
        puts $port_lines [format "%s %s %s %s %.1f %s %s" [string tolower $corner] $bus \
                            $direction $kind $slack $start $end]
      }
    }
  }
}
close $port_lines
puts "Port paths written to $ports_file"
