# Port latency after clock tree synthesis, then the repair that cts.tcl skips for partitions

# The flow repairs timing right after building the tree, with no hook in between, so the
# partition skips that repair and we run it here once clk_io carries the insertion delay.
# Without a scene the report spans both corners (min from BC, max from WC), and one latency has
# to serve both, so we take the mean. A port then sees at most half the corner spread as skew.
sta::redirect_string_begin
report_clock_latency -clock clk -digits 6
set report [sta::redirect_string_end]

set latency {}
set lines [split $report "\n"]
set index [lsearch -regexp $lines {^\s*rise -> rise}]
if {$index >= 0} {
  foreach line [lrange $lines [expr {$index + 1}] end] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency$} $line -> min max]} {
      set latency [expr {($min + $max) / 2.0}]
      break
    }
  }
}
if {$latency eq {}} {
  puts $report
  error "pnr_cts: no rise latency of clk in the report above"
}
puts "pnr_cts: source latency of clk_io set to $latency, the mean insertion delay of clk"
set_clock_latency -source $latency [get_clocks clk_io]

# Repair as in cts.tcl
repair_timing_helper

set result [catch { detailed_placement } message]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $message"
}
check_placement -verbose
