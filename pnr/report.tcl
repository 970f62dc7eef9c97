source $::env(SCRIPTS_DIR)/load.tcl
set stage $::env(PNR_REPORT_STAGE)
load_design $stage.odb $stage.sdc

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set lines {}

# PARASITICS
if {[string match 5_*route $stage] || [string match 6_* $stage]} {
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef $::env(RESULTS_DIR)/$stage.spef
  write_spef $spef
  read_spef $spef
  set parasitics "extracted"
} else {
  estimate_parasitics -placement
  set parasitics "estimated from placement"
}

# CELLS AND AREA
set logic_cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set loose_supplies 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  foreach iterm [$inst getITerms] {
    set type [[$iterm getMTerm] getSigType]
    if {$type in {POWER GROUND}} {
      set net [$iterm getNet]
      set wanted [expr {$type eq "POWER" ? "VDD" : "VSS"}]
      if {$net eq "NULL" || [$net getName] ne $wanted} {
        incr loose_supplies
      }
    }
  }
  set area [expr {[$master getWidth] * double([$master getHeight]) / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && ![string match {*_decap_*} [$master getName]] \
      && ![string match {*_fill_*} [$master getName]]} {
    incr logic_cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {[$core dx] * double([$core dy]) / $dbu / $dbu}]
set die [$block getDieArea]
lappend lines [format "stage %s, parasitics %s" $stage $parasitics]
lappend lines [format "die %.1f x %.1f um" [expr {[$die dx] / double($dbu)}] \
  [expr {[$die dy] / double($dbu)}]]
lappend lines [format "cells %d standard, %d macros" $logic_cells $macros]
lappend lines [format "area %.0f um2 standard cells, %.0f um2 macros, core %.0f um2" \
  $cell_area $macro_area $core_area]
lappend lines [format "utilization %.1f%% of the core, %.1f%% of the core outside the macros" \
  [expr {100.0 * ($cell_area + $macro_area) / $core_area}] \
  [expr {100.0 * $cell_area / ($core_area - $macro_area)}]]

# ROUTED NETS
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
lappend lines [format "routed nets %d of %d" $routed_nets $signal_nets]
lappend lines "wires join every pin [expr {[design_is_routed] ? {yes} : {no}}]"

# ROUTER DRC
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set stream [open $drc_file]
  set drc_text [read $stream]
  close $stream
  set violations [regexp -all -line {^\s*violation type} $drc_text]
  if {$violations == 0 && [string trim $drc_text] ne ""} {
    lappend lines "router drc violations unknown (unread lines in $drc_file)"
  } else {
    lappend lines "router drc violations $violations"
  }
} else {
  lappend lines "router drc violations unknown (no $drc_file)"
}

# POWER GRID
# Every supply pin of a cell or macro must be on its own net, and every such pin must reach the
# grid's pins. The check writes the unconnected shapes of a net to its error file.
lappend lines "supply pins off their net $loose_supplies"
foreach net {VDD VSS} {
  set error_file $::env(REPORTS_DIR)/power_grid_$net.rpt
  file delete -force $error_file
  if {[catch {check_power_grid -net $net -error_file $error_file} connected]} {
    lappend lines "power grid $net unchecked: [lindex [split $connected \n] 0]"
  } elseif {$connected eq "1"} {
    lappend lines "power grid $net connected"
  } else {
    lappend lines "power grid $net unconnected supplies in $error_file"
  }
}

# SLACK BY CORNER
foreach corner $::env(CORNERS) {
  set scene [sta::find_corner $corner]
  set setup [sta::time_sta_ui [sta::worst_slack_scene $scene max]]
  set hold [sta::time_sta_ui [sta::worst_slack_scene $scene min]]
  lappend lines [format "corner %s setup slack %.3f ns, hold slack %.3f ns" $corner $setup $hold]
}

# CONSTRAINTS
# The check lists ports without a minimum or a maximum delay, untimed endpoints, unclocked
# registers and loops, one warning line each with the names below it, and leaves its file empty
# when it finds nothing.
set clock [get_clocks -quiet clk_i]
if {$clock eq ""} {
  lappend lines "clock clk_i missing"
} else {
  lappend lines [format "clock clk_i period %.4f ns" [get_property $clock period]]
}
set setup_file $::env(REPORTS_DIR)/check_setup.rpt
check_setup -verbose > $setup_file
set stream [open $setup_file]
set setup_text [read $stream]
close $stream
set warnings [regexp -all -line {^Warning: } $setup_text]
set unread [regexp -all -line {^(?!Warning: |\s+\S).+$} $setup_text]
if {$unread > 0} {
  lappend lines "constraint check unread ($unread lines in $setup_file)"
} else {
  lappend lines "constraint check warnings $warnings"
}

# CLOCK TREE ENDS
# The port delays refer to two clock pins of the tree, named in the stage's constraints. Each
# corner gives the earliest and latest sink and register and the arrival at every reference pin,
# so a sink that lands outside the reference pins shows by how much the port checks are off.
proc sink_latency {pin corner} {
  set name [get_full_name $pin]
  set ends [find_timing_paths -to [get_cells -of_objects $pin] -corner $corner -path_delay max \
    -group_path_count 20]
  foreach end $ends {
    set clock_path [$end target_clk_path]
    if {$clock_path ne "NULL" && $clock_path ne "" && [get_full_name [$clock_path pin]] eq $name} {
      return [sta::time_sta_ui [$end target_clk_delay]]
    }
  }
  return ""
}

set stream [open $::env(RESULTS_DIR)/$stage.sdc]
set sdc_text [read $stream]
close $stream
set reference_names {}
foreach {match braced bare} [regexp -all -inline -- \
    {-reference_pin \[get_pins (?:\{([^\}]*)\}|([^\s\]]+))\]} $sdc_text] {
  lappend reference_names [expr {$braced ne "" ? $braced : $bare}]
}
set reference_names [lsort -unique $reference_names]

# Returns the earliest and latest sink of the rising edge at a corner, each as latency and pin.
proc tree_ends {corner latency_file} {
  report_clock_latency -clock clk_i -corner $corner -digits 3 > $latency_file
  set stream [open $latency_file]
  set latency_text [read $stream]
  close $stream
  set rise_section [lindex [regexp -inline {rise -> rise\n(.*?)\n\s*\n} $latency_text] 1]
  set sinks [regexp -all -inline -line {^\s*(-?[0-9.]+)\s+network latency (\S+)$} $rise_section]
  if {[llength $sinks] != 6} {
    return {}
  }
  lassign $sinks match earliest earliest_pin match latest latest_pin
  return [list $earliest $earliest_pin $latest $latest_pin]
}

foreach corner $::env(CORNERS) {
  set sink_ends($corner) [tree_ends $corner $::env(REPORTS_DIR)/clock_latency_$corner.rpt]
  foreach name $reference_names {
    set pin [get_pins -quiet $name]
    set reference_latency($corner,$name) [expr {$pin eq "" ? "" : [sink_latency $pin $corner]}]
  }
}

# Macros of a core can be clocked far ahead of every register, and the bus registers that the
# reference pins stand for are registers, so the registers' own ends are found with the macros'
# clock pins left out.
set macro_clocks {}
foreach cell [get_cells -hierarchical *] {
  set inst [sta::sta_to_db_inst $cell]
  if {$inst ne "NULL" && [[$inst getMaster] isBlock]} {
    lappend macro_clocks {*}[get_pins -of_objects $cell -filter "is_register_clock == 1"]
  }
}
if {$macro_clocks ne ""} {
  set_disable_timing $macro_clocks
}
foreach corner $::env(CORNERS) {
  set register_ends($corner) \
    [tree_ends $corner $::env(REPORTS_DIR)/clock_latency_registers_$corner.rpt]
}
if {$macro_clocks ne ""} {
  unset_disable_timing $macro_clocks
}

foreach corner $::env(CORNERS) {
  if {$sink_ends($corner) eq "" || $register_ends($corner) eq ""} {
    lappend lines "clock tree $corner ends unread in $::env(REPORTS_DIR)"
    continue
  }
  lassign $sink_ends($corner) earliest earliest_pin latest latest_pin
  lassign $register_ends($corner) first_register first_register_pin last_register last_register_pin
  lappend lines [format "clock tree %s earliest sink %.3f ns at %s" $corner $earliest $earliest_pin]
  lappend lines [format "clock tree %s latest sink %.3f ns at %s" $corner $latest $latest_pin]
  lappend lines [format "clock tree %s earliest register %.3f ns at %s" $corner $first_register \
    $first_register_pin]
  lappend lines [format "clock tree %s latest register %.3f ns at %s" $corner $last_register \
    $last_register_pin]

  if {$reference_names eq ""} {
    lappend lines "clock tree $corner reference pin none in $stage.sdc"
  }
  foreach name $reference_names {
    set latency $reference_latency($corner,$name)
    if {$latency eq ""} {
      lappend lines "clock tree $corner reference pin $name unread"
      continue
    }
    lappend lines [format "clock tree %s reference pin %s %.3f ns, %s" $corner $name $latency \
      [format "%.3f ns after the earliest sink, %.3f ns after the earliest register, %.3f ns %s" \
        [expr {$latency - $earliest}] [expr {$latency - $first_register}] \
        [expr {$latest - $latency}] "before the latest sink"]]
  }
}

# PORTS AGAINST THE TREE ENDS
# Each port check takes one end of the tree from a reference pin, but a register of ours can sit
# beyond that pin. Every port slack is therefore also given less the distance from its reference
# pin to the registers' end that the check stands for, and a path from an input through to an
# output loses both distances.
proc reference_pin {sdc_text command bound} {
  set pattern {^COMMAND \S+ .*-BOUND .*-reference_pin \[get_pins (?:\{([^\}]*)\}|([^\s\]]+))\]}
  set pattern [string map [list COMMAND $command BOUND $bound] $pattern]
  set pins {}
  foreach {match braced bare} [regexp -all -inline -line -- $pattern $sdc_text] {
    lappend pins [expr {$braced ne "" ? $braced : $bare}]
  }
  return [lsort -unique $pins]
}

proc worst_port_slack {corner delay from to} {
  set options [list -path_delay $delay -corner $corner -group_path_count 1 \
    -endpoint_path_count 1]
  if {$from ne ""} {
    lappend options -from $from
  }
  if {$to ne ""} {
    lappend options -to $to
  }
  set worst ""
  foreach end [find_timing_paths {*}$options] {
    set slack [sta::time_sta_ui [$end slack]]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set outputs [all_outputs]
set port_pins(setup,in) [reference_pin $sdc_text set_input_delay max]
set port_pins(setup,out) [reference_pin $sdc_text set_output_delay max]
set port_pins(hold,in) [reference_pin $sdc_text set_input_delay min]
set port_pins(hold,out) [reference_pin $sdc_text set_output_delay min]

foreach corner $::env(CORNERS) {
  if {$register_ends($corner) eq ""} {
    lappend lines "ports $corner unread, no register ends"
    continue
  }
  lassign $register_ends($corner) first_register - last_register -
  foreach kind {setup hold} {
    set delay [expr {$kind eq "setup" ? "max" : "min"}]
    set errors {}
    foreach side {in out} {
      set pins $port_pins($kind,$side)
      if {[llength $pins] != 1} {
        break
      }
      set latency $reference_latency($corner,[lindex $pins 0])
      if {$latency eq ""} {
        break
      }
      # Setup launches inputs from the late end and captures outputs at the early end, and hold
      # the other way round.
      if {($kind eq "setup") == ($side eq "in")} {
        lappend errors [expr {max(0.0, $last_register - $latency)}]
      } else {
        lappend errors [expr {max(0.0, $latency - $first_register)}]
      }
    }
    set from_inputs [worst_port_slack $corner $delay $data_inputs ""]
    set to_outputs [worst_port_slack $corner $delay "" $outputs]
    set through [worst_port_slack $corner $delay $data_inputs $outputs]
    if {[llength $errors] != 2 || $from_inputs eq "" || $to_outputs eq "" || $through eq ""} {
      lappend lines "ports $corner $kind unread (reference pins or port paths missing)"
      continue
    }
    lassign $errors input_error output_error
    set worst [expr {min($from_inputs - $input_error, $to_outputs - $output_error, \
      $through - $input_error - $output_error)}]
    lappend lines [format "ports %s %s slack %.3f ns from inputs, %.3f ns to outputs, %.3f ns %s" \
      $corner $kind $from_inputs $to_outputs $through \
      [format "through; reference pins %.3f and %.3f ns inside the register ends; %s %.3f ns" \
        $input_error $output_error "worst against the register ends" $worst]]
  }
}

set stream [open $::env(PNR_SUMMARY) w]
puts $stream [join $lines "\n"]
close $stream
puts [join $lines "\n"]

# ROUTED NETLIST
if {[info exists ::env(PNR_NETLIST_OUT)]} {
  write_verilog $::env(PNR_NETLIST_OUT)
}

# WORST ENDPOINTS
# They go to the step's log only, for the paths behind a negative slack.
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 10 -format end
  report_checks -path_delay min -corner $corner -group_path_count 10 -format end
}
