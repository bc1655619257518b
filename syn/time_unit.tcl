# Slow-corner timing of one synthesized netlist in OpenROAD
set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set platform $::env(FLOW_HOME)/platforms/asap7

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
if {[info exists ::env(SYN_MACRO_LEFS)]} {
  foreach lef $::env(SYN_MACRO_LEFS) {
    read_lef $lef
  }
}
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
read_sdc $::env(SYN_SDC)

# Buffer high-fanout nets
# There is no placement, so wires have no length and only pin loads count.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_max_fanout 32 [current_design]
initialize_floorplan -utilization 40 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
source $platform/setRC.tcl
repair_design -pre_placement

# Reports
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew net} -digits 1 \
  > $out/paths.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt

# Standard cells only, so RAM stubs and block models add nothing
set dbu [[[ord::get_db] getTech] getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "BLOCK"} {
    incr cells
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  }
}

set worst_slack [worst_slack -max]
set total_slack [total_negative_slack -max]

# Registers carry the name of the signal they hold
proc point_name {pin} {
  if {[$pin is_top_level_port]} {
    return [get_full_name $pin]
  }
  set instance [$pin instance]
  if {[string match rga_* [get_property $instance ref_name]]} {
    return [get_full_name $pin]
  }
  return [regsub {_reg$} [get_full_name $instance] ""]
}

# A path out of a RAM stub or block model starts at its clock pin, so we
# name the data pin after it
proc start_name {pins} {
  set first [lindex $pins 0]
  if {![$first is_top_level_port] && [llength $pins] > 1
      && [string match rga_* [get_property [$first instance] ref_name]]} {
    return [point_name [lindex $pins 1]]
  }
  return [point_name $first]
}

set clock_ports {}
foreach source [get_property [all_clocks] sources] {
  lappend clock_ports [get_full_name $source]
}
set path_ends [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
set start -
set end -
set levels 0
if {[llength $path_ends] > 0} {
  set path_end [lindex $path_ends 0]
  foreach candidate $path_ends {
    if {[$candidate slack] < [$path_end slack]} {
      set path_end $candidate
    }
  }

  # Pins come endpoint first and end at the ideal clock port
  set pins [lreverse [[$path_end path] pins]]
  if {[get_full_name [lindex $pins 0]] in $clock_ports} {
    set pins [lrange $pins 1 end]
  }
  set start [start_name $pins]
  set end [point_name [$path_end pin]]
  foreach pin $pins {
    if {[$pin is_driver] && ![$pin is_top_level_port]} {
      incr levels
    }
  }

  # The launching register is not a logic level
  if {![[lindex $pins 0] is_top_level_port]} {
    incr levels -1
  }
}

# Failing endpoints grouped by register, so a wide bus shows as one line
set failing [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
  -slack_max 0 -sort_by_slack]
array set group_slack {}
array set group_count {}
array set group_start {}
foreach failing_end $failing {
  set failing_pins [lreverse [[$failing_end path] pins]]
  if {[get_full_name [lindex $failing_pins 0]] in $clock_ports} {
    set failing_pins [lrange $failing_pins 1 end]
  }
  set group [regsub -all {\[[0-9]+\]} [point_name [$failing_end pin]] ""]
  set group_start_name [regsub -all {\[[0-9]+\]} [start_name $failing_pins] ""]
  set key "$group_start_name -> $group"
  if {![info exists group_slack($key)]} {
    set group_slack($key) [$failing_end slack]
    set group_count($key) 0
  }
  incr group_count($key)
}
set violators [open $out/violators.rpt w]
foreach key [lsort -command {apply {{a b} {
  upvar group_slack slack
  expr {$slack($a) < $slack($b) ? -1 : 1}
}}} [array names group_slack]] {
  puts $violators [format "%8.1f ps %6d endpoints  %s" [sta::time_sta_ui $group_slack($key)] \
    $group_count($key) $key]
}
close $violators

set line [format "%-24s cells %8d  area %10.1f um2  wns %8.1f ps  tns %12.1f ps  levels %3d  %s -> %s" \
  $top $cells $area $worst_slack $total_slack $levels $start $end]
puts $line
set summary [open $out/summary.txt w]
puts $summary $line
close $summary

# Boundary model for the level above
# Per port we keep the setup an input needs and the time an output settles
# after the clock edge, both taken from this run with its port budgets
# added back. OpenSTA's write_timing_model gives combinational arcs too, but
# it takes tens of minutes on the larger units, so paths that pass straight
# through a unit keep the budget on the far port instead.
if {[info exists ::env(SYN_MODEL)] && $::env(SYN_MODEL) ne ""} {
  set period [expr {[info exists ::env(PERIOD_PS)] ? $::env(PERIOD_PS) : 2220}]
  set budget [expr {0.2 * $period}]
  set ports [open $::env(SYN_MODEL) w]
  puts $ports "area [format %.1f $area]"
  foreach port [all_inputs] {
    set name [get_full_name $port]
    set slack [get_property $port slack_max]
    # An input that drives nothing reports a slack of minus its delay, not INF
    set net [[[ord::get_db_block] findBTerm $name] getNet]
    if {$name in $clock_ports} {
      puts $ports "clock $name"
    } elseif {$slack eq "INF" || $name eq "rst_n" || $net eq "NULL" || [llength [$net getITerms]] == 0} {
      puts $ports "input $name -"
    } else {
      puts $ports [format "input %s %.1f" $name [expr {$period - $budget - $slack}]]
    }
  }
  foreach port [all_outputs] {
    set slack [get_property $port slack_max]
    if {$slack eq "INF"} {
      puts $ports "output [get_full_name $port] -"
    } else {
      puts $ports [format "output %s %.1f" [get_full_name $port] [expr {$period - $budget - $slack}]]
    }
  }
  close $ports
}
