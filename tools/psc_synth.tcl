# Synthesis of psc_top, one variant

# Words: output folder, SURGERY_EN, top file list, constraints, settings, Liberty files with the
# macros' last, because the first file sets the time unit
if {[llength $argv] < 6} {
  puts stderr "usage: gatesyn psc_synth.tcl OUT_DIR SURGERY_EN FILE_LIST SDC SETTINGS LIB.."
  exit 2
}
lassign $argv out_dir surgery file_list sdc_file settings_file
set lib_files [lrange $argv 5 end]

# Units of psc_top, by instance; registers of the top itself and the output ports are reported
# apart
set units {
  reset_sync  u_reset_sync.*
  link_rx     u_link_rx.*
  cmd_ctrl    u_cmd_ctrl.*
  det_build   u_det_build.*
  win_store   u_win_store.*
  win_sched   u_win_sched.*
  decoder     g_tile*.u_decoder.*
  frame_out   u_frame_out.*
  event_merge u_merge_*
  health_csr  u_health_csr.*
}

# Read file lists without the checkers and their bindings
source [file join [file dirname [info script]] psc_file_list.tcl]

# Libraries and cell settings
foreach lib $lib_files {
  read_liberty $lib
}
source $settings_file
set_thread_count 8

# Design rules: a register holds its own value, not its complement
set_design_rules -same_polarity
set_reset_inputs rst_ni

# Sources with the RAM wrapper on the macros
set sources [read_file_list $file_list]
puts "synth: [llength $sources] sources, SURGERY_EN=$surgery"
read_rtl -top psc_top -define PSC_ASAP7_MACROS -parameter SURGERY_EN=$surgery \
  -ignore_assertions {*}$sources
read_sdc $sdc_file

# Before layout the synchronized reset is one unbuffered net to every register, so synthesis
# must neither size it nor take its wire into the recovery checks. Layout reads the constraints
# without this line, buffers the net and times its recovery and removal.
set_ideal_network [get_nets rst_n]

synthesize
puts "synth: synthesis done"

# Totals
report_results > $out_dir/results.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_checks -path_count 20 -format end > $out_dir/worst_ends.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt

# Worst path of each unit, by the cells at its end
foreach {name pattern} $units {
  set ends [get_cells -quiet $pattern]
  if {[llength $ends] == 0} {
    puts stderr "synth: no cell of unit $name matches $pattern"
    exit 1
  }
  report_checks -to $ends > $out_dir/unit_$name.rpt
  report_checks -to $ends -path_count 10 -format end > $out_dir/unit_${name}_ends.rpt
}

# Registers of the top level and the output ports
set top_registers {}
foreach cell [all_registers -cells] {
  if {[string first . [get_full_name $cell]] < 0} {
    lappend top_registers $cell
  }
}
report_checks -to [concat $top_registers [all_outputs]] > $out_dir/unit_top.rpt

write_netlist $out_dir/psc_top.v
puts "synth: reports written to $out_dir"
