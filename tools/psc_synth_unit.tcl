# Synthesis of one unit of psc_top alone

# Words: output folder, top module, file list, constraints, settings, Liberty files with the
# macros' last, because the first file sets the time unit
if {[llength $argv] < 6} {
  puts stderr "usage: gatesyn psc_synth_unit.tcl OUT_DIR TOP FILE_LIST SDC SETTINGS LIB.."
  exit 2
}
lassign $argv out_dir top file_list sdc_file settings_file
set lib_files [lrange $argv 5 end]

# Read file lists without the checkers and their bindings
source [file join [file dirname [info script]] psc_file_list.tcl]

# Libraries and cell settings; four threads leave room for other jobs
foreach lib $lib_files {
  read_liberty $lib
}
source $settings_file
set_thread_count 4

# Design rules as for the top
set_design_rules -same_polarity
set_reset_inputs rst_ni

set sources [read_file_list $file_list]
puts "synth: [llength $sources] sources, top $top"
# Parameters of the unit's top, NAME=VALUE words from the make variable SYNTH_UNIT_PARAMS
set parameter_options {}
if {[info exists ::env(PSC_SYNTH_UNIT_PARAMS)]} {
  foreach assignment $::env(PSC_SYNTH_UNIT_PARAMS) {
    lappend parameter_options -parameter $assignment
  }
}
puts "synth: parameters of $top: [expr {[llength $parameter_options] ? $parameter_options : {defaults}}]"
read_rtl -top $top -define PSC_ASAP7_MACROS -ignore_assertions {*}$parameter_options {*}$sources
read_sdc $sdc_file

# The reset input is the top's unbuffered synchronized reset, treated as at the top
set_ideal_network [get_ports rst_ni]

# Inner stages guide the equivalence check of the netlist and leave it as it is
synthesize -stages $out_dir/stages
puts "synth: synthesis done"

report_results > $out_dir/results.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_checks -path_count 1 > $out_dir/worst.rpt
report_checks -path_count 20 -format end > $out_dir/worst_ends.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
write_netlist $out_dir/$top.v
puts "synth: reports written to $out_dir"
