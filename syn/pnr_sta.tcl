# Setup and hold at both corners of a routed partition, on the parasitics of the final report
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set slack_file $::env(REPORTS_DIR)/pnr_slack.txt
set file [open $slack_file.part w]
puts $file "routed [expr {[design_is_routed] ? 1 : 0}]"

# The flow leaves the reset paths out until the reset tree is built. The routed partition has its
# tree, so sign-off times them with every other path and gives their own worst slack as well.
set reset [get_ports -quiet rst_n]
if {[llength $reset]} {
  unset_path_exceptions -from $reset -to [all_registers]
  if {[llength [find_timing_paths -from $reset -to [all_registers -data_pins] -group_path_count 1]]
      != 1} {
    error "pnr_sta: the reset paths to registers are still excluded"
  }
  foreach check {setup hold} flag {max min} corner {WC BC} {
    set paths [find_timing_paths -from $reset -path_delay $flag -corner $corner -group_path_count 1]
    if {[llength $paths] != 1} {
      error "pnr_sta: no $check path from rst_n at $corner"
    }
    puts $file "reset $check $corner [get_property [lindex $paths 0] slack]"
  }
} else {
  puts $file "reset none"
}
foreach check {setup hold} flag {-max -min} {
  foreach corner {WC BC} {
    puts $file "$check $corner [worst_slack -corner $corner $flag]\
      [total_negative_slack -corner $corner $flag]"
  }
}

# Worst register-to-register path at WC and the period it needs (clock period less slack). The
# data delay runs from the launching clock pin to the capturing data pin, so it leaves out the
# setup time and clock skew that the period includes.
set paths [find_timing_paths -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -path_delay max -corner WC -group_path_count 1]
if {[llength $paths] != 1} {
  error "pnr_sta: no register-to-register path"
}
# Every figure of the path is read before the pin query below, which may free the path.
set path [lindex $paths 0]
set slack [get_property $path slack]
set arrival [get_property [lindex [get_property $path points] end] arrival]
set start [get_property $path startpoint]
set end [get_full_name [get_property $path endpoint]]
set clock_pin [get_pins -of_objects [get_cells -of_objects $start] -filter "is_clock == 1"]
set launch [get_property [lindex $clock_pin 0] arrival_max_rise]
set period [get_property [get_clocks clk] period]
puts $file "reg2reg WC [expr {$arrival - $launch}] [expr {$period - $slack}]\
  [get_full_name $start] $end"
close $file

# Worst paths of each check at each corner
foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -group_path_count 5 -fields {fanout} -digits 0 \
    > $::env(REPORTS_DIR)/pnr_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 -digits 0 \
    > $::env(REPORTS_DIR)/pnr_hold_$corner.rpt
}

# Each port's own part of the stages it cuts, for the stage figure of a fitter partition
if {$::env(PNR_PORTS)} {
  set port_step final
  source [file dirname [info script]]/pnr_ports.tcl
}

# The slack file goes in place last, so that make takes a partition as timed only after a whole run
file rename -force $slack_file.part $slack_file
