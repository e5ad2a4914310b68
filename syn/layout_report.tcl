# Figures of a routed unit

# Environment: PSC_LAYOUT_STEP (extract, or the corner to time), PSC_LAYOUT_RESULTS (the flow's
# results folder), PSC_LAYOUT_OUT (report folder), PSC_LAYOUT_PLATFORM (platform folder) and,
# for a corner, PSC_LAYOUT_LIBS (its Liberty files)
foreach name {STEP RESULTS OUT PLATFORM} {
  if {![info exists ::env(PSC_LAYOUT_$name)]} {
    puts stderr "layout report: PSC_LAYOUT_$name is not set"
    exit 2
  }
}
set step $::env(PSC_LAYOUT_STEP)
set results $::env(PSC_LAYOUT_RESULTS)
set out $::env(PSC_LAYOUT_OUT)
set platform $::env(PSC_LAYOUT_PLATFORM)
set spef $out/routed.spef

# Fillers and taps hold no logic
set physical_cells {TAPCELL* FILLER* DECAP*}

# Count the signal nets that need wires and those that have them
proc write_net_counts {block path} {
  set signal 0
  set routed 0
  set unrouted {}
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins < 2} {
      continue
    }
    incr signal
    if {[$net getWire] ne "NULL" && [$net getWire] ne ""} {
      incr routed
    } else {
      lappend unrouted [$net getName]
    }
  }
  set channel [open $path w]
  puts $channel "signal nets $signal"
  puts $channel "routed nets $routed"
  puts $channel "unrouted nets [llength $unrouted]"
  foreach name [lrange $unrouted 0 99] {
    puts $channel "unrouted net $name"
  }
  close $channel
}

# Count the cells that hold logic, the macros among them, and their area against the core's
proc write_cell_counts {block path physical_cells} {
  set units [$block getDbUnitsPerMicron]
  set cells 0
  set macros 0
  set area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set physical 0
    foreach pattern $physical_cells {
      if {[string match $pattern [$master getName]]} {
        set physical 1
      }
    }
    if {$physical} {
      continue
    }
    incr cells
    if {[$master isBlock]} {
      incr macros
    }
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $units / $units}]
  }
  set core [$block getCoreArea]
  set core_width [expr {double([$core dx]) / $units}]
  set core_height [expr {double([$core dy]) / $units}]
  set channel [open $path w]
  puts $channel "cells $cells"
  puts $channel "macros $macros"
  puts $channel [format "cell area %.1f" $area]
  puts $channel [format "core %.1f by %.1f" $core_width $core_height]
  close $channel
}

if {$step eq "extract"} {
  # Read the routed design alone: extraction needs no library timing
  read_db $results/5_route.odb
  set block [ord::get_db_block]
  write_net_counts $block $out/nets.rpt
  write_cell_counts $block $out/cells.rpt $physical_cells

  # Extract the routed metal once for both corners
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $platform/rcx_patterns.rules
  write_spef $spef

  # Write the routed netlist without the cells that hold no logic
  set removed {}
  foreach master_pattern $physical_cells {
    foreach library [[ord::get_db] getLibs] {
      foreach master [$library getMasters] {
        if {[string match $master_pattern [$master getName]]} {
          lappend removed [$master getName]
        }
      }
    }
  }
  write_verilog -remove_cells $removed $out/routed.v
  puts "layout report: nets, parasitics and netlist written to $out"
  exit 0
}

# Time one corner on the extracted wires
if {![info exists ::env(PSC_LAYOUT_LIBS)]} {
  puts stderr "layout report: PSC_LAYOUT_LIBS is not set"
  exit 2
}
foreach library $::env(PSC_LAYOUT_LIBS) {
  read_liberty $library
}
read_db $results/5_route.odb
read_sdc $results/5_route.sdc
source $platform/setRC.tcl
set_propagated_clock [all_clocks]
read_spef $spef

# Recovery and removal of the reset count with the other checks
set sta_recovery_removal_checks_enabled 1

set report $out/timing_$step.rpt
set channel [open $report w]
puts $channel "corner $step"
close $channel
report_worst_slack -max -digits 1 >> $report
report_tns -max -digits 1 >> $report
report_worst_slack -min -digits 1 >> $report
report_tns -min -digits 1 >> $report

# Gaps in the constraints, to be empty
check_setup -verbose > $out/checks_$step.rpt

# Worst paths and the reset's checks, for reading
set paths $out/paths_$step.rpt
report_checks -path_delay max -group_path_count 5 -digits 1 > $paths
report_checks -path_delay min -group_path_count 5 -digits 1 >> $paths
report_checks -path_delay max -path_group asynchronous -digits 1 >> $paths
report_checks -path_delay min -path_group asynchronous -digits 1 >> $paths
report_check_types -max_slew -max_capacitance -max_fanout -violators -digits 1 >> $paths
puts "layout report: corner $step timed, $report"
