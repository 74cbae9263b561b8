# Constraints of the factory build (times in ps, loads in fF)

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
set clk_inputs [get_ports {i_rst_n i_bist_on_reset i_lbist_on_reset i_cc_scan_out* i_dat_req* i_tag_req* i_sf_req* i_efuse*}]
set clk_outputs [get_ports {o_func_ready o_cc_* o_dat_ready* o_dat_rdata* o_tag_ready* o_tag_rdata* o_sf_ready* o_sf_rdata* o_efuse*}]
set tck_inputs [get_ports {i_trst_n i_tms i_tdi}]
set tck_outputs [get_ports {o_tdo o_tdo_oe}]

# The cache controller (bank ports and scan paths) and the eFuse interface
# launch from their own registers and capture in their own registers. We give each side a fifth of
# the period for its clock-to-output or setup time and its share of the wire.
# The minimum delays are the clock-to-output of a fast flop, for hold after
# layout.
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

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $clk_inputs $tck_inputs]
set_load 2 [concat $clk_outputs $tck_outputs]

# Limits on fan-out and transition make synthesis buffer the broadcasts to the
# collars as layout would, so its area and timing include those buffers. The
# transition limit is that of the macro inputs.
set_max_fanout 24 [current_design]
set_max_transition 227 [current_design]
