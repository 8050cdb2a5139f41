# Tacking-AM timing constraints, one clock
set clk_period 2778
if {[info exists ::env(SYNTH_PERIOD)]} {
  set clk_period $::env(SYNTH_PERIOD)
}

create_clock -name clk -period $clk_period [get_ports clk]

# The ports of a partition are flops of its neighbours on the same clock tree, so their delays
# refer to the virtual clock clk_io. Its source latency is zero while clocks are ideal, and the
# clock tree step of the layout sets it to the measured insertion delay of clk, so that a port
# launches and captures like a flop beside it instead of showing a false hold violation.
create_clock -name clk_io -period $clk_period
set_clock_latency -source 0 [get_clocks clk_io]

# Port budgets
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk_io -max [expr {0.4 * $clk_period}] $inputs
set_input_delay -clock clk_io -min [expr {0.05 * $clk_period}] $inputs
set_output_delay -clock clk_io -max [expr {0.4 * $clk_period}] [all_outputs]
set_output_delay -clock clk_io -min 0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]

# The synchronous reset reaches every flop unbuffered until the reset tree is built in
# placement, so its paths are excluded here and timed after placement. The back half of a
# fitter slot has no reset.
set reset [get_ports -quiet rst_n]
if {[llength $reset]} {
  set_false_path -from $reset
}
