# Synthesis of a whole build with its SRAM macros at the slow corner of IHP SG13G2.
# gatesyn tools/synth_top.tcl TOP FILELIST SDC OUTDIR CFG THREADS UNITS MACRO..
# UNITS is a quoted list of instance names whose worst endpoints the summary lists.
# SYNTH_MARGIN in the environment, in ns, is taken from every path as a setup uncertainty, so a
# met clock leaves that much on each path by the estimate. SYNTH_ENDPOINTS, a list of register
# name patterns, adds the worst endpoint of each to the summary. SYNTH_EFFORT, if set, is the
# effort of the synthesize command (low, medium, high or max).

set macros [lassign $argv top filelist sdc outdir cfg threads units]
file mkdir $outdir
set cells $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
set sram $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# LIBRARIES
# The cell library comes first because it sets the time unit, and the macros follow it.
read_liberty $cells/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach macro $macros {
  read_liberty $sram/lib/${macro}_slow_1p08V_125C.lib
}
read_lef -tech $cells/lef/sg13g2_tech.lef
read_lef -library $cells/lef/sg13g2_stdcell.lef
foreach macro $macros {
  read_lef -library $sram/lef/$macro.lef
}

# DESIGN
set sources {}
set list [open $filelist]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $list
set_design_rules -same_polarity
read_rtl -top $top -define SRG_SRAM_MACROS -parameter CFG=$cfg {*}$sources
link_design $top
read_sdc $sdc
set margin 0
if {[info exists ::env(SYNTH_MARGIN)] && $::env(SYNTH_MARGIN) ne ""} {
  set margin $::env(SYNTH_MARGIN)
}
if {$margin > 0} {
  set_clock_uncertainty -setup $margin [all_clocks]
}
set_thread_count $threads
set options {}
if {[info exists ::env(SYNTH_EFFORT)] && $::env(SYNTH_EFFORT) ne ""} {
  lappend options -effort $::env(SYNTH_EFFORT)
}
if {[info exists ::env(SYNTH_STAGES_DIR)] && $::env(SYNTH_STAGES_DIR) ne ""} {
  lappend options -stages $::env(SYNTH_STAGES_DIR)
}
synthesize {*}$options
write_netlist $outdir/$top.v

# REPORTS
puts "SUMMARY-BEGIN"
puts "setup margin $margin ns, taken from every path before its slack"
report_results
report_memories
report_checks -path_count 10 -format end
foreach unit $units {
  if {[catch {report_checks -to [get_pins $unit.*/D] -path_count 2 -format end} message]} {
    puts "Unit $unit: no endpoint found ($message)"
  }
}
if {[info exists ::env(SYNTH_ENDPOINTS)]} {
  foreach pattern $::env(SYNTH_ENDPOINTS) {
    if {[catch {report_checks -to [get_pins $pattern/D] -path_count 1 -format end} message]} {
      puts "Endpoints $pattern: none found ($message)"
    }
  }
}
puts "SUMMARY-END"
puts "ESTIMATE-BEGIN"
report_estimate -path_count 4
puts "ESTIMATE-END"
report_checks -path_count 3
