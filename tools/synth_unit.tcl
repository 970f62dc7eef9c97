# Synthesis of one unit at the slow corner of IHP SG13G2.
# gatesyn tools/synth_unit.tcl TOP FILELIST SDC OUTDIR

lassign $argv top filelist sdc outdir
file mkdir $outdir
set cells $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell

read_liberty $cells/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_lef -tech $cells/lef/sg13g2_tech.lef
read_lef -library $cells/lef/sg13g2_stdcell.lef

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
read_rtl -top $top {*}$sources
link_design $top
read_sdc $sdc
set margin 0
if {[info exists ::env(SYNTH_MARGIN)] && $::env(SYNTH_MARGIN) ne ""} {
  set margin $::env(SYNTH_MARGIN)
}
if {$margin > 0} {
  set_clock_uncertainty -setup $margin [all_clocks]
}
set_thread_count 2
synthesize
write_netlist $outdir/$top.v
puts "setup margin $margin ns, taken from every path before its slack"

report_results
report_estimate -path_count 2
