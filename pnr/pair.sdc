# Constraints of a bank-pair block (times in ps, loads in fF)

create_clock -name clk -period 2500 [get_ports i_clk]

# The pair sits inside the core, and the core's registers on the far side of
# each port hang on the same clock tree as the pair's own macros. We time
# every port from the clock's arrival at the clock pin of a main macro of
# the spare array, which sits between the two banks, so the port budgets
# carry the tree's insertion delay at each corner as the chip would see it
# (on this die about 700 ps at WC and 400 ps at BC). Timed against the ideal
# clock, each port path would take the whole insertion delay as a setup or
# hold loss. Before the clock tree is built the pin sees the ideal clock.
set reference [get_pins -quiet {u_spare.u_collar.u_ram.g_split.u_main_lo/clk}]
if {[llength $reference]} {
  set timing [list -clock clk -reference_pin $reference]
  puts "pair ports timed from [get_full_name $reference]"
} else {
  set timing [list -clock clk]
  puts "pair ports timed from the clock port"
}

set inputs {}
foreach object [all_inputs] {
  set port [get_full_name $object]
  if {$port ne "i_clk"} {
    lappend inputs $port
  }
}

# Core registers launch and capture with a fifth of the period on each side.
# The minimum input delay is the clock-to-output of a fast flop, and the
# minimum output delay leaves the core's capturing flop no hold margin of
# its own.
set_input_delay {*}$timing -max 500 [get_ports $inputs]
set_input_delay {*}$timing -min 40 [get_ports $inputs]
set_output_delay {*}$timing -max 500 [all_outputs]
set_output_delay {*}$timing -min 0 [all_outputs]

# The core drives the request buses through its own buffers, and each output
# reaches one port buffer or unit input of the core over a short wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports $inputs]
set_load 2 [all_outputs]
