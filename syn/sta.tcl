# Setup timing of the synthesized netlist at the slow corner, before placement
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(NETLIST) {
  read_verilog $netlist
}
link_design $::env(SYNTH_TOP)
read_sdc [file dirname [info script]]/constraint.sdc
set out $::env(SYNTH_OUT)

# Worst paths, one per endpoint
set options {-path_delay max -group_path_count 20 -endpoint_path_count 1 -unique_paths_to_endpoint}
report_checks {*}$options -fields {fanout} -digits 0 > $out/paths.rpt
report_checks {*}$options -format json > $out/paths.json

# Worst slack per instance below the top, taken over the flop and macro data pins inside it.
# Output ports count towards the top.
set slack [dict create]
set ends [all_registers -edge_triggered -data_pins]
foreach macro [get_cells -hierarchical -filter "ref_name =~ fake*"] {
  set ends [concat $ends [get_pins -of_objects $macro -filter "direction == input"]]
}
foreach pin $ends {
  set path [split [get_full_name $pin] /]
  set unit [expr {[llength $path] > 2 ? [lindex $path 0] : "top"}]
  dict lappend slack $unit [get_property $pin slack_max]
}
foreach port [all_outputs] {
  dict lappend slack top [get_property $port slack_max]
}
set file [open $out/slack.rpt w]
puts $file "design [worst_slack -max]"
dict for {unit values} $slack {
  set worst {}
  foreach value $values {
    if {[string is double -strict $value] && ($worst eq {} || $value < $worst)} {
      set worst $value
    }
  }
  puts $file "$unit [expr {$worst eq {} ? {unconstrained} : $worst}] [llength $values]"
}
close $file
