# Eaves-RS timing constraints (ASAP7, times in ps, loads in fF)

# One clock for the engine and both AXI ports
set clk_period 2778
set clk_port [get_ports clk_i]
create_clock -name clk_i -period $clk_period $clk_port

# Port budgets
# The AXI fabric and the register bus are registered at their side, so a port
# gets 30 % of the cycle outside the block at most. At least 5 % is spent
# outside on every input, and the receivers of the outputs need no hold time.
set in_max [expr {0.30 * $clk_period}]
set in_min [expr {0.05 * $clk_period}]
set out_max [expr {0.30 * $clk_period}]
set out_min 0

set data_inputs [all_inputs -no_clocks]
# A layout part passes the clock on to the parts cut out of it through output ports
# named after their clock input, which carry the clock and no data
set data_outputs {}
foreach port [all_outputs] {
  if {![string match *clk_i [get_property $port name]]} {
    lappend data_outputs $port
  }
}

set_input_delay -max $in_max -clock clk_i $data_inputs
set_input_delay -min $in_min -clock clk_i $data_inputs
set_output_delay -max $out_max -clock clk_i $data_outputs
set_output_delay -min $out_min -clock clk_i $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 $data_outputs

# Exceptions
# rst_ni is asynchronous. It clears the reset synchronizer directly and its
# deassertion reaches the rest of the block only through the synchronizer flops,
# so no path from the pin is timed against clk_i.
set_false_path -from [get_ports rst_ni]
