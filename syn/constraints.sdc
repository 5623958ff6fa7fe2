# Core clock and port constraints

# Times are in picoseconds, as in the ASAP7 libraries. The back end, the L2
# interface and the TLB drive and sample these ports from registers, so a
# quarter of the period is left for the wires on each side.
set clock_period 2604
set input_max    [expr {0.25 * $clock_period}]
set input_min    40
set output_max   [expr {0.25 * $clock_period}]
set output_min   20

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 25 [get_clocks core_clk]

# Inputs and outputs
set data_inputs [all_inputs -no_clocks]
set_input_delay  -clock core_clk -max $input_max  $data_inputs
set_input_delay  -clock core_clk -min $input_min  $data_inputs
set_output_delay -clock core_clk -max $output_max [all_outputs]
set_output_delay -clock core_clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The reset is released synchronously by the integrator's synchronizer, and
# its net stays unbuffered until layout, so paths from it are not timed here.
set_false_path -from [get_ports rst_ni]
