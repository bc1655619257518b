# One core clock for unit and full-chip synthesis (ASAP7 units are picoseconds)
set clk_period [expr {[info exists ::env(PERIOD_PS)] ? $::env(PERIOD_PS) : 2220}]
create_clock -name clk -period $clk_period [get_ports clk]

# Boundary budget
# Ports of a unit face another unit's logic, so each side gets a fifth of the period.
set io_budget [expr {0.2 * $clk_period}]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}
set data_outputs [all_outputs]
set_input_delay -clock clk -max $io_budget $data_inputs
set_input_delay -clock clk -min 0 $data_inputs
set_output_delay -clock clk -max $io_budget $data_outputs
set_output_delay -clock clk -min 0 $data_outputs

# Reset is left unbuffered until placement, so only data pins are timed.
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}

# Path groups
# RAM stubs and block models have timing arcs but no flops, so they get
# groups of their own.
set macros [get_cells -quiet -hierarchical -filter "ref_name =~ rga_*"]
group_path -name reg2reg -from [all_registers] -to [all_registers]
if {[llength $macros] > 0} {
  group_path -name macro2reg -from $macros
  group_path -name reg2macro -to $macros
}
group_path -name in2reg -from $data_inputs -to [all_registers]
group_path -name reg2out -from [all_registers] -to $data_outputs
group_path -name in2out -from $data_inputs -to $data_outputs
