# Own part of each stage that a port of the partition cuts, at WC, for syn/pnr_stage.py
if {![info exists port_step]} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 2_floorplan.odb 2_floorplan.sdc
  set port_step floorplan
}

# Every port is put on the ideal clock edge with zero delay, so each figure is the part of the
# period that the partition's side of the stage needs. The two sides of a cut then add up to what
# the whole stage needs without the wire between them, when both partitions see the clock at their
# clk port at the same time. rst_n comes from outside the fitter and keeps its own timing.
set period [get_property [get_clocks clk] period]
set inputs [delete_from_list [all_inputs] [get_ports -quiet {clk rst_n}]]
set outputs [all_outputs]
set_input_delay -clock clk 0 $inputs
set_output_delay -clock clk 0 $outputs
set port_file $::env(REPORTS_DIR)/pnr_ports_$port_step.txt
set file [open $port_file.part w]

proc worst_path {args} {
  set paths [find_timing_paths {*}$args -path_delay max -corner WC -group_path_count 1]
  if {![llength $paths]} {
    return {}
  }
  set path [lindex $paths 0]
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  return [list $slack $start $end]
}

# Registers and macros to registers and macros
set path [worst_path -from [all_registers -clock_pins] -to [all_registers -data_pins]]
if {$path eq {}} {
  error "pnr_ports: no register-to-register path"
}
set need [format %.1f [expr {$period - [lindex $path 0]}]]
puts $file "internal $need [lindex $path 1] [lindex $path 2]"

# Inputs to the registers and macros
set_false_path -to $outputs
foreach port $inputs {
  set name [get_full_name $port]
  set path [worst_path -from $port]
  if {$path eq {}} {
    puts $file "in $name none"
  } else {
    puts $file "in $name [format %.1f [expr {$period - [lindex $path 0]}]] [lindex $path 2]"
  }
}
unset_path_exceptions -to $outputs

# Registers and macros to the outputs
set_false_path -from $inputs
foreach port $outputs {
  set name [get_full_name $port]
  set path [worst_path -to $port]
  if {$path eq {}} {
    puts $file "out $name none"
  } else {
    puts $file "out $name [format %.1f [expr {$period - [lindex $path 0]}]] [lindex $path 1]"
  }
}
unset_path_exceptions -from $inputs

# Inputs straight through to the outputs, with every input that reaches the output
set_false_path -from [all_registers -clock_pins]
foreach port $outputs {
  set path [worst_path -to $port]
  if {$path ne {}} {
    set sources {}
    foreach pin [get_fanin -to $port -startpoints_only] {
      if {[get_property $pin is_port] && [get_property $pin direction] eq "input"} {
        lappend sources [get_full_name $pin]
      }
    }
    set need [format %.1f [expr {$period - [lindex $path 0]}]]
    puts $file "thru [get_full_name $port] $need [join $sources]"
  }
}
close $file
file rename -force $port_file.part $port_file
