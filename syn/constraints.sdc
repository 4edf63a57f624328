set clk_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min 0

# CLOCK
create_clock -name clk -period $clk_period [get_ports clk_i]

# INPUTS
# The neighbouring blocks launch every input from a register on clk_i and
# spend up to a fifth of the cycle on the way.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs

# rst_ni keeps these delays on purpose. It is asserted asynchronously but
# released by the chip's reset synchronizer on clk_i, so its release is timed
# like a data input, as recovery and removal at every flop.

# OUTPUTS
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
