# Setup timing of the synthesized netlist at the slow corner, before placement
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}

# A linked part enters as the timing model that its own run wrote. OpenSTA took 2.7 GB for the
# fitter's 762,606 cells, so the flat design of about 4.5 million cells would need some 15 GB.
# Paths inside a part are timed in the part's own run.
foreach part $::env(LINKED) {
  read_liberty $::env(SYNTH_WORK)/$part/$part.lib
}
# The instances of a black box keep their parameters in the netlist, and OpenSTA refuses a
# parameter on a cell. They are dropped in a copy of the netlist.
set out $::env(SYNTH_OUT)
foreach netlist $::env(NETLIST) {
  if {$::env(LINKED) ne {}} {
    set file [open $netlist]
    set text [read $file]
    close $file
    foreach part $::env(LINKED) {
      regsub -all "\n(\\s*)$part #\\(\[^;\]*?\\) " $text "\n\\1$part " text
    }
    set netlist $out/[file tail $netlist]
    set file [open $netlist w]
    puts -nonewline $file $text
    close $file
  }
  read_verilog $netlist
}
link_design $::env(SYNTH_TOP)
read_sdc [file dirname [info script]]/constraint.sdc

# A linked part writes its model first. Its own figures then leave out the paths from and to its
# ports, because the run of the design above it times those through the model in their real
# context instead of the 40% port budgets.
if {$::env(MODEL) ne {}} {
  write_timing_model -library_name $::env(SYNTH_TOP) -cell_name $::env(SYNTH_TOP) $::env(MODEL)
  set_false_path -from [delete_from_list [all_inputs] [get_ports clk]]
  set_false_path -to [all_outputs]
}

# Worst paths, one per endpoint
set options {-path_delay max -group_path_count 20 -endpoint_path_count 1 -unique_paths_to_endpoint}
report_checks {*}$options -fields {fanout} -digits 0 > $out/paths.rpt
report_checks {*}$options -format json > $out/paths.json

# Every endpoint under LIST_SLACK (failing ones unless given), with its worst startpoint
set limit [expr {[info exists ::env(LIST_SLACK)] ? $::env(LIST_SLACK) : 0}]
report_checks -path_delay max -slack_max $limit -group_path_count 10000000 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format summary -digits 0 > $out/near.rpt

# Worst slack per instance below the top, taken over the flop data pins and the inputs of macros
# and linked parts inside it. Output ports count towards the top.
set slack [dict create]
set ends [all_registers -edge_triggered -data_pins]
foreach macro [get_cells -hierarchical -filter "ref_name =~ fake*"] {
  set ends [concat $ends [get_pins -of_objects $macro -filter "direction == input"]]
}
set boundary [dict create]
foreach part $::env(LINKED) {
  foreach box [get_cells -quiet -hierarchical -filter "ref_name == $part"] {
    foreach pin [get_pins -of_objects $box -filter "direction == input"] {
      if {[get_property $pin name] eq "clk"} {
        continue
      }
      lappend ends $pin
      dict set boundary [get_full_name $pin] 1
    }
  }
}

# The same per stage, with generate indices folded, so that the bank stage, the group stage, the
# patterns and the leaf encoders of all groups each give one figure. A linked part is flat, and
# there the stage is the prefix of the cell name. At a linked part's boundary it is the port.
set stages [dict create]
foreach pin $ends {
  set value [get_property $pin slack_max]
  set path [split [get_full_name $pin] /]
  set unit [expr {[llength $path] > 2 || [dict exists $boundary [get_full_name $pin]] ?
                  [lindex $path 0] : "top"}]
  dict lappend slack $unit $value
  set cell [regsub {\$.*} [lindex $path end-1] {}]
  set stage [lrange $path 0 end-2]
  if {[dict exists $boundary [get_full_name $pin]]} {
    lappend stage $cell [regsub {\[[0-9]+\]$} [lindex $path end] {}]
  } elseif {[string first . $cell] > 0} {
    lappend stage [string range $cell 0 [expr {[string last . $cell] - 1}]]
  }
  set stage [regsub -all {\\?\[[0-9]+\\?\]} [join $stage /] {[*]}]
  dict lappend stages [expr {$stage eq {} ? "top" : $stage}] $value
}
foreach port [all_outputs] {
  dict lappend slack top [get_property $port slack_max]
}

proc worst {values} {
  set worst {}
  foreach value $values {
    if {[string is double -strict $value] && ($worst eq {} || $value < $worst)} {
      set worst $value
    }
  }
  return [expr {$worst eq {} ? {unconstrained} : $worst}]
}

set file [open $out/slack.rpt w]
puts $file "design [worst_slack -max]"
dict for {unit values} $slack {
  puts $file "$unit [worst $values] [llength $values]"
}
close $file

set file [open $out/stages.rpt w]
foreach stage [lsort [dict keys $stages]] {
  set values [dict get $stages $stage]
  puts $file "$stage [worst $values] [llength $values]"
}
close $file
