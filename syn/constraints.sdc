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

# Port delays count from the clock at the neighbours' registers, which this virtual clock stands
# for. Layout aligns it with the clock tree, so a unit's tree latency is not charged to its ports.
create_clock -name core_io -period $clock_period
set_clock_uncertainty 25 [all_clocks]

# Inputs and outputs
set data_inputs [all_inputs -no_clocks]
set_input_delay  -clock core_io -max $input_max  $data_inputs
set_input_delay  -clock core_io -min $input_min  $data_inputs
set_output_delay -clock core_io -max $output_max [all_outputs]
set_output_delay -clock core_io -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The reset is released synchronously by the integrator's synchronizer, and
# its net stays unbuffered until layout, so paths from it are not timed here.
set_false_path -from [get_ports rst_ni]

# Unit budgets
#
# Layout runs unit by unit with this file. Every unit port gets the quarter above, which holds
# where the neighbouring unit registers the port. The ports below carry a path that continues
# through logic in the neighbouring unit in the same cycle, so the period is split between the two
# units instead, and the two shares of each path add up to the whole period.
set unit [current_design]
# Synthesis returns the design object here and layout its name
if {![string match dif_* $unit]} {
  set unit [get_name $unit]
}

# P1 loop: the start register in dif_bpu, the L0 BTB compare and the next-start selection back in
# dif_bpu take one cycle. The L0 BTB gets 40% of it, dif_bpu 15% before and 45% after.
set l0_lookup_in   [expr {0.15 * $clock_period}]
set l0_lookup_out  [expr {0.45 * $clock_period}]
if {$unit eq "dif_l0_btb"} {
  set_input_delay  -clock core_io -max $l0_lookup_in  [get_ports lookup_start_i*]
  set_output_delay -clock core_io -max $l0_lookup_out [get_ports {lookup_hit_o lookup_entry_o*}]
}
if {$unit eq "dif_bpu"} {
  set_output_delay -clock core_io -max [expr {$clock_period - $l0_lookup_in}] [get_ports l0_start_o*]
  set_input_delay  -clock core_io -max [expr {$clock_period - $l0_lookup_out}] \
    [get_ports {l0_hit_i l0_entry_i*}]
}

# P2: the read data of the L1 BTB, bimodal, TAGE and corrector RAMs passes through the logic of its
# own unit and then the override selection of dif_bpu, and the FTQ writes the result at the end of
# the cycle. The FTQ keeps a quarter of the cycle at its write port. The bimodal and corrector units
# and the TAGE metadata get 60% for the reads and the lookup behind them, and dif_bpu 15%.
#
# The L1 BTB gets 47%, because only the macro read and the lane and hold select of its RAM wrapper
# lie on its side. That path used 46% of the cycle at WC in the unit's own layout (1,282 ps at the
# port, with its clock tree). dif_bpu then has 28% for the tag compare, the way select and the
# fan-out of the select to every predicted field and to the loop keys.
#
# TAGE's directions get 56%, because dif_bpu needs about 450 ps at WC from them to the FTQ's write
# port for the select among the outcomes of the directions and the output buffers. The TAGE layout
# meets 56% with 97 ps to spare.
set p2_read_out   [expr {0.40 * $clock_period}]
set tage_dir_out  [expr {0.44 * $clock_period}]
set l1_read_out   [expr {0.53 * $clock_period}]
if {$unit in {dif_bimodal dif_tage dif_sc}} {
  set_output_delay -clock core_io -max $p2_read_out [get_ports -quiet {rd_ctr_o* p2_*}]
}
if {$unit eq "dif_tage"} {
  set_output_delay -clock core_io -max $tage_dir_out [get_ports {p2_taken_o* p2_dir_src_o*}]
}
if {$unit eq "dif_btb_l1"} {
  set_output_delay -clock core_io -max $l1_read_out [get_ports {rd_lines_o* rd_valid_o*}]
}
if {$unit eq "dif_bpu"} {
  set_input_delay -clock core_io -max [expr {$clock_period - $p2_read_out}] \
    [get_ports {t0_ctr_i* tage_meta_i* sc_part_i* sc_meta_i*}]
  set_input_delay -clock core_io -max [expr {$clock_period - $tage_dir_out}] \
    [get_ports {tage_taken_i* tage_dir_src_i*}]
  set_input_delay -clock core_io -max [expr {$clock_period - $l1_read_out}] \
    [get_ports {l1_lines_i* l1_valid_i*}]
}

# dif_path_merge, dif_ckpt_keep, dif_sweep_limit and dif_side_join: these units hold the gates that
# join the units of a side, so most of their paths run from port to port and continue through the
# neighbours in the same cycle (the decode count into dif_decode, the merged pd_info and pd_redirect
# into dif_ftq and dif_bpu, the repair checkpoint from the FTQ read into dif_hist and dif_ras). Their
# ports keep the quarter above on each side. A split would change the budgets that the neighbours
# were laid out with, so the whole of each path is timed only by the synthesis of the whole design.
