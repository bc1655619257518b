# One core clock for unit and full-chip synthesis (ASAP7 units are picoseconds)
set clk_period [expr {[info exists ::env(PERIOD_PS)] ? $::env(PERIOD_PS) : 2220}]
create_clock -name clk -period $clk_period [get_ports clk]

# Unit boundary budget
# Ports of a unit face another unit's logic, so each side gets a fifth of the period.
set io_budget [expr {0.2 * $clk_period}]
set ram_outputs {}
set ram_inputs {}
set data_inputs {}
set data_outputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {[string match *__ram_* $name]} {
    lappend ram_outputs $port
  } elseif {$name ne "rst_n"} {
    lappend data_inputs $port
  }
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {[string match *__ram_* $name]} {
    lappend ram_inputs $port
  } elseif {![string match *__clk $name]} {
    lappend data_outputs $port
  }
}
set_input_delay -clock clk -max $io_budget $data_inputs
set_input_delay -clock clk -min 0 $data_inputs
set_output_delay -clock clk -max $io_budget $data_outputs
set_output_delay -clock clk -min 0 $data_outputs

# Black-boxed RAM wrappers
# Their pins are cut into ports. Read data arrives a clock-to-output delay after
# the edge and every input must meet setup, with figures from the platform's
# fakeram7_256x256 model (218 ps and 50 ps).
set ram_clock_to_output 218
set ram_setup 50
if {[llength $ram_outputs] > 0} {
  set_input_delay -clock clk -max $ram_clock_to_output $ram_outputs
  set_input_delay -clock clk -min $ram_clock_to_output $ram_outputs
}
if {[llength $ram_inputs] > 0} {
  set_output_delay -clock clk -max $ram_setup $ram_inputs
  set_output_delay -clock clk -min 0 $ram_inputs
}

# Reset is left unbuffered until placement, so only data pins are timed.
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}

# Path groups
group_path -name reg2reg -from [all_registers] -to [all_registers]
if {[llength $ram_outputs] > 0} {
  group_path -name ram2reg -from $ram_outputs
}
if {[llength $ram_inputs] > 0} {
  group_path -name reg2ram -to $ram_inputs
}
group_path -name in2reg -from $data_inputs -to [all_registers]
group_path -name reg2out -from [all_registers] -to $data_outputs
group_path -name in2out -from $data_inputs -to $data_outputs
