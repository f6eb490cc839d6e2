# Anoa-IFU timing constraints

# Clock
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets (ps)
# At the top level, inputs come from registers in the back end, L2 interface,
# ITLB and rename, so 40% of the period (1000 ps) is spent outside the block
# at most and 50 ps at least. Outputs leave 40% of the period to the logic
# that reads them.
# A unit laid out alone sees the logic of its neighbours at its ports. Most
# unit ports are a few gates from a register on the other side, so a quarter
# of the period (625 ps) is kept outside the unit at each side. Paths that
# cross units are timed whole only by the synthesis of the whole design.
set design af_ifu
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
}
if {$design eq "af_ifu"} {
  set outside_share 0.40
} else {
  set outside_share 0.25
}
set in_max  [expr {$outside_share * $clk_period}]
set in_min  50
set out_max [expr {$outside_share * $clk_period}]

# Hold every output 50 ps past the clock edge
# The hold requirement of an output is minus its minimum delay, so the margin
# for the receiving registers' hold is given as a negative minimum delay.
set out_hold_margin 50
set out_min [expr {-$out_hold_margin}]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -max $in_max  -clock clk $data_inputs
set_input_delay  -min $in_min  -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Static reset vector
# reset_pc is tied at the core boundary and only changes while rst_n is
# asserted and the clock has run for many cycles, so paths from it are false.
set static_inputs [get_ports -quiet reset_pc*]
if {[llength $static_inputs] > 0} {
  set_false_path -from $static_inputs
}

# Reset before placement
# The reset net reaches every register and is buffered only by placement, so
# before placement its paths carry an unbuffered fan-out of tens of thousands
# of loads and say nothing about the design. Cut them for synthesis and
# placement. The layout takes the cut back before the clock tree is built, so
# from then on the reset is timed like any other input.
set_false_path -from [get_ports rst_n]
