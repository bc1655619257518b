# Slow-corner timing of one synthesized netlist in OpenROAD
set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set platform $::env(FLOW_HOME)/platforms/asap7

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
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
report_design_area

# One summary line
set worst_slack [worst_slack -max]
set total_slack [total_negative_slack -max]
set area [sta::format_area [rsz::design_area] 1]
set cells [llength [get_cells *]]
# Registers carry the name of the signal they hold
proc register_name {pin} {
  if {[$pin is_top_level_port]} {
    return [get_full_name $pin]
  }
  return [regsub {_reg$} [get_full_name [$pin instance]] ""]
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
  set clock_ports {}
  foreach source [get_property [all_clocks] sources] {
    lappend clock_ports [get_full_name $source]
  }
  if {[get_full_name [lindex $pins 0]] in $clock_ports} {
    set pins [lrange $pins 1 end]
  }
  set start [register_name [lindex $pins 0]]
  set end [register_name [$path_end pin]]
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

set line [format "%-20s cells %7d  area %10s um2  wns %8.1f ps  tns %10.1f ps  levels %3d  %s -> %s" \
  $top $cells $area $worst_slack $total_slack $levels $start $end]
puts $line
set summary [open $out/summary.txt w]
puts $summary $line
close $summary
