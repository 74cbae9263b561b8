# Constraints of a block laid out alone (times in ps, loads in fF)

# Clocks of the block. The unit-level blocks have either clock or both.
set clock_ports {}
if {[llength [get_ports -quiet i_clk]]} {
  create_clock -name clk -period 2500 [get_ports i_clk]
  lappend clock_ports i_clk
}
if {[llength [get_ports -quiet i_tck]]} {
  create_clock -name tck -period 20000 [get_ports i_tck]
  lappend clock_ports i_tck
}

# The two clocks meet only in the request/acknowledge handshake of the TCK
# crossing. The request and acknowledge pass two-flop synchronizers, and the
# access word and the result are held while the other side captures them, at
# least two periods of its own clock after their launch. Every path between
# the clocks is bounded by one period of the capturing clock without clock
# latency, in place of the setup check, and has no hold check. Clock groups
# would take the bound away, because they win over a maximum delay.
if {[llength $clock_ports] == 2} {
  set_max_delay -ignore_clock_latency 2500 -from [get_clocks tck] -to [get_clocks clk]
  set_max_delay -ignore_clock_latency 20000 -from [get_clocks clk] -to [get_clocks tck]
  set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]

  # Each domain sees the reset of the other only through a two-flop
  # synchronizer of its in-reset flag, so the reset ports are not timed into
  # the other clock.
  set_false_path -from [get_ports i_trst_n] -to [get_clocks clk]
  set_false_path -from [get_ports i_rst_n] -to [get_clocks tck]
}

# Ports of the TCK domain and of the power controller by name; every other
# port is on clk. A block on tck alone takes the board's TCK timing on all
# its ports.
set tck_names {i_trst_n i_tms i_tdi o_tdo o_tdo_oe i_tap_reset i_acc_valid i_acc_write
  i_acc_addr i_acc_wdata o_acc_status o_acc_rdata}
set pm_names {i_ret_ack i_pm_hold_req o_ret_req o_pm_hold_ack}
proc base_name {port} {
  return [regsub {\[[0-9]+\]$} $port {}]
}
proc on_tck {port clock_ports tck_names} {
  return [expr {[lsearch -exact $tck_names [base_name $port]] >= 0
                || $clock_ports eq "i_tck"}]
}
set inputs {}
set tck_inputs {}
set pm_inputs {}
foreach object [all_inputs] {
  set port [get_full_name $object]
  if {[lsearch -exact $clock_ports $port] >= 0} {
    continue
  }
  if {[lsearch -exact $pm_names [base_name $port]] >= 0} {
    lappend pm_inputs $port
  } elseif {[on_tck $port $clock_ports $tck_names]} {
    lappend tck_inputs $port
  } else {
    lappend inputs $port
  }
}
set outputs {}
set tck_outputs {}
set pm_outputs {}
foreach object [all_outputs] {
  set port [get_full_name $object]
  if {[lsearch -exact $pm_names [base_name $port]] >= 0} {
    lappend pm_outputs $port
  } elseif {[on_tck $port $clock_ports $tck_names]} {
    lappend tck_outputs $port
  } else {
    lappend outputs $port
  }
}

# Neighbouring logic launches and captures in its own registers. Each side
# gets a fifth of the period, as at the top level. The minimum delays are the
# clock-to-output of a fast flop, for hold.
if {[llength $inputs]} {
  set_input_delay -clock clk -max 500 [get_ports $inputs]
  set_input_delay -clock clk -min 40 [get_ports $inputs]
}
if {[llength $outputs]} {
  set_output_delay -clock clk -max 500 [get_ports $outputs]
  set_output_delay -clock clk -min 0 [get_ports $outputs]
}

# TMS and TDI change on the falling edge of TCK and TDO is sampled on the
# rising edge, with a fifth of the period on the board each way.
if {[llength $tck_inputs]} {
  set_input_delay -clock tck -clock_fall -max 4000 [get_ports $tck_inputs]
  set_input_delay -clock tck -clock_fall -min 1000 [get_ports $tck_inputs]
}
if {[llength $tck_outputs]} {
  set_output_delay -clock tck -max 4000 [get_ports $tck_outputs]
  set_output_delay -clock tck -min 0 [get_ports $tck_outputs]
}

# The power controller runs on a clock of its own. It drives its inputs into
# the first flop of their two-flop synchronizers and samples its outputs
# through synchronizers of its own. Their delays are given against clk with a
# fifth of the period on its side, and each path is bounded by one clk period
# without clock latency in place of the setup check, with no hold check.
if {[llength $pm_inputs]} {
  set_input_delay -clock clk -max 500 [get_ports $pm_inputs]
  set_input_delay -clock clk -min 40 [get_ports $pm_inputs]
  set_max_delay -ignore_clock_latency 2500 -from [get_ports $pm_inputs]
  set_false_path -hold -from [get_ports $pm_inputs]
}
if {[llength $pm_outputs]} {
  set_output_delay -clock clk -max 500 [get_ports $pm_outputs]
  set_output_delay -clock clk -min 0 [get_ports $pm_outputs]
  set_max_delay -ignore_clock_latency 2500 -to [get_ports $pm_outputs]
  set_false_path -hold -to [get_ports $pm_outputs]
}

# The power controller takes o_ret_level when it sees o_ret_req rise, and
# both change on the same edge, so the level may trail the request at the
# pins by at most 250 ps. The level is timed as a plain clk output, because
# a maximum delay on it would replace this check.
if {[llength [get_ports -quiet o_ret_req]]} {
  foreach level [get_ports o_ret_level*] {
    set_data_check -rise_from [get_ports o_ret_req] -to $level -setup -250
  }
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports [concat $inputs $tck_inputs $pm_inputs]]
set_load 2 [get_ports [concat $outputs $tck_outputs $pm_outputs]]
