# Tacking-AM timing constraints, one clock
set clk_period 2778
if {[info exists ::env(SYNTH_PERIOD)]} {
  set clk_period $::env(SYNTH_PERIOD)
}

create_clock -name clk -period $clk_period [get_ports clk]

# The ports of a partition are flops of its neighbours on the same clock tree, so their delays are
# referred to the clock pin of one register of the partition (the middle one by name). A port then
# launches and captures like that register at every corner and stage once the tree is built,
# instead of at the ideal edge, which made every input look like a hold violation after clock
# tree synthesis. One latency set after the tree cannot do this, because the tree differs
# between the corners and between the estimate at that step and the routed tree.
set names {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend names [get_full_name $pin]
}
set reference {}
if {[llength $names]} {
  set names [lsort $names]
  set reference [list -reference_pin [get_pins [lindex $names [expr {[llength $names] / 2}]]]]
}

# Port budgets
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk {*}$reference -max [expr {0.4 * $clk_period}] $inputs
set_input_delay -clock clk {*}$reference -min [expr {0.05 * $clk_period}] $inputs
set_output_delay -clock clk {*}$reference -max [expr {0.4 * $clk_period}] [all_outputs]
set_output_delay -clock clk {*}$reference -min 0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]

# The synchronous reset reaches every flop unbuffered until the reset tree is built in
# placement, so its paths to registers are excluded in synthesis and in the flow's repair steps.
# Sign-off of a routed partition (syn/pnr_sta.tcl) removes the exception and times them. Its paths
# to output ports (the tready and tvalid gates that hold a port quiet in reset) stay timed
# throughout, so that repair buffers them apart from the tree. The back half of a fitter slot has
# no reset.
set reset [get_ports -quiet rst_n]
if {[llength $reset]} {
  set_false_path -from $reset -to [all_registers]
}
