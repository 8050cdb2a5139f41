# Equivalence of syn/tak_reset_last.v with the Yosys cells it maps (yosys -c syn/tak_reset_last_check.tcl)
yosys -import

set map [file join [file dirname [info script]] tak_reset_last.v]

# test files go to BUILD_DIR/reset_last_check
set root [file dirname [file dirname [file normalize [info script]]]]
set work [file join [expr {[info exists ::env(BUILD_DIR)] ? $::env(BUILD_DIR) : "$root/build"}] reset_last_check]
file mkdir $work

# one flop of every mapped type side by side
set lines [list "module reset_last_types (input C, input D, input R, input E, output \[39:0\] Q);"]
set index 0
foreach clock {N P} {
  foreach reset {N P} {
    foreach value {0 1} {
      lappend lines "  \\\$_SDFF_$clock$reset${value}_ f$index (.C(C), .D(D), .R(R), .Q(Q\[$index\]));"
      incr index
      foreach enable {N P} {
        foreach kind {SDFFE SDFFCE} {
          lappend lines "  \\\$_${kind}_$clock$reset$value${enable}_ f$index (.C(C), .D(D), .R(R), .E(E), .Q(Q\[$index\]));"
          incr index
        }
      }
    }
  }
}
lappend lines "endmodule"
set file [open $work/types.v w]
puts $file [join $lines "\n"]
close $file

read_verilog -icells $work/types.v
yosys rename reset_last_types gold
read_verilog -icells $work/types.v
yosys rename reset_last_types gate
techmap -map $map gate
select -assert-none gate/t:\$_SDFF*
select -assert-count $index gate/t:\$_AND_ gate/t:\$_OR_ %u gate/n:*reset_last %i
select -assert-count $index gate/w:* gate/a:keep %i
yosys proc
dffunmap
equiv_make gold gate check
equiv_induct check
equiv_status -assert check
puts "reset map: $index cell types proved equivalent"
