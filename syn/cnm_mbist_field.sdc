# Constraints of the field build (times in ps, loads in fF)

# Clocks
create_clock -name clk -period 2500 [get_ports i_clk]
create_clock -name tck -period 20000 [get_ports i_tck]

# The TAP reaches the clk domain only through the request/acknowledge
# handshake of the TCK crossing. The request and acknowledge pass two-flop
# synchronizers, and the access word going in and the result coming back are
# held while the other side captures them, which it does at least two periods
# of its own clock after they were launched. So we bound every path between
# the clocks by one period of the capturing clock, without clock latency, in
# place of the setup check, and drop the hold check. The synchronizer inputs
# take the same bound at no cost. Clock groups are not used, because in
# synthesis and in the router they win over a maximum delay.
set_max_delay -ignore_clock_latency 2500 -from [get_clocks tck] -to [get_clocks clk]
set_max_delay -ignore_clock_latency 20000 -from [get_clocks clk] -to [get_clocks tck]
set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]

# Each domain sees the reset of the other only through a two-flop synchronizer
# of its in-reset flag, so the reset ports are not timed into the other clock.
set_false_path -from [get_ports i_trst_n] -to [get_clocks clk]
set_false_path -from [get_ports i_rst_n] -to [get_clocks tck]

# Port groups
set clk_inputs [get_ports {i_rst_n i_bist_on_reset i_lbist_on_reset i_cc_scan_out* i_dat_req* i_tag_req* i_sf_req* i_efuse* i_apb_req* i_lock_gnt* i_coh_evt*}]
set clk_outputs [get_ports {o_func_ready o_cc_* o_dat_ready* o_dat_rdata* o_tag_ready* o_tag_rdata* o_sf_ready* o_sf_rdata* o_efuse* o_apb_rsp* o_irq o_lock_req* o_ret_level*}]
set tck_inputs [get_ports {i_trst_n i_tms i_tdi}]
set tck_outputs [get_ports {o_tdo o_tdo_oe}]
set pm_inputs [get_ports {i_ret_ack i_pm_hold_req}]
set pm_outputs [get_ports {o_ret_req o_pm_hold_ack}]

# The cache controller (data, tag and snoop-filter ports, scan paths, way lock
# and coherence events), the eFuse interface, the board's APB master and the
# interrupt controller launch from their own registers and capture in their
# own registers. We give each side a fifth of the period for its
# clock-to-output or setup time and its share of the wire. The minimum delays
# are the clock-to-output of a fast flop, for hold after layout.
set_input_delay -clock clk -max 500 $clk_inputs
set_input_delay -clock clk -min 40 $clk_inputs
set_output_delay -clock clk -max 500 $clk_outputs
set_output_delay -clock clk -min 0 $clk_outputs

# The board's JTAG controller drives TMS and TDI on the falling edge of TCK and
# samples TDO on the rising edge. We allow it a fifth of the TCK period on the
# board traces each way, counted from the edge on which it acts.
set_input_delay -clock tck -clock_fall -max 4000 $tck_inputs
set_input_delay -clock tck -clock_fall -min 1000 $tck_inputs
set_output_delay -clock tck -max 4000 $tck_outputs
set_output_delay -clock tck -min 0 $tck_outputs

# The power controller runs on a clock of its own. It drives i_ret_ack and
# i_pm_hold_req into the first flop of their two-flop synchronizers and
# nothing else, and it samples o_ret_req and o_pm_hold_ack through
# synchronizers of its own. Their delays are given against clk, with a fifth
# of the period on the controller's side as on the other ports. In place of
# the setup check each of these paths is bounded by one clk period without
# clock latency, so that a change at a pin reaches its flop within the cycle
# that the handshake's cycle counts assume, and no hold check applies.
set_input_delay -clock clk -max 500 $pm_inputs
set_input_delay -clock clk -min 40 $pm_inputs
set_output_delay -clock clk -max 500 $pm_outputs
set_output_delay -clock clk -min 0 $pm_outputs
set_max_delay -ignore_clock_latency 2500 -from $pm_inputs
set_max_delay -ignore_clock_latency 2500 -to $pm_outputs
set_false_path -hold -from $pm_inputs
set_false_path -hold -to $pm_outputs

# The power controller takes o_ret_level when it sees o_ret_req rise, and
# both leave their flops on the same edge, so the level may trail the request
# at the pins by at most 250 ps, a tenth of the clk period. The level keeps
# the plain clk timing of an output, because a maximum delay on it would
# replace this check in synthesis and in the router.
foreach level [get_ports o_ret_level*] {
  set_data_check -rise_from [get_ports o_ret_req] -to $level -setup -250
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $clk_inputs $tck_inputs $pm_inputs]
set_load 2 [concat $clk_outputs $tck_outputs $pm_outputs]

# Limits on fan-out and transition make synthesis buffer the broadcasts to the
# collars as layout would, so its area and timing include those buffers. The
# transition limit is that of the macro inputs.
set_max_fanout 24 [current_design]
set_max_transition 227 [current_design]
