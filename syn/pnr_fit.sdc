# Timing constraints of the two halves of a fitter slot
set clk_period $::env(SYNTH_PERIOD)

create_clock -name clk -period $clk_period [get_ports clk]

# Every port of a half is a flop or macro pin inside tak_fit, so each side of a port gets 15% of
# the period, which covers the 218 ps clock-to-output time of the register-file macros.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {0.15 * $clk_period}] $inputs
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $inputs
set_output_delay -clock clk -max [expr {0.15 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]

# The synchronous reset reaches every flop unbuffered until the reset tree is built in
# placement, so its paths are excluded here and timed after placement. The back half has none.
set reset [get_ports -quiet rst_n]
if {[llength $reset]} {
  set_false_path -from $reset
}
