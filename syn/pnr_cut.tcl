# The rest of a unit for layout, with its repeated sub-units cut out and their pins as ports
yosys -import
set top $::env(CUT_TOP)
set out $::env(CUT_OUT)

set blackboxes {}
set macros {fakeram7_2048x39 fakeram_256x64 fakeregfile_128x64 fakeregfile_32x46}
foreach name [concat $::env(CUT_BOXES) $macros] {
  lappend blackboxes --blackboxed-module $name
}
read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions --top $top -f $::env(CUT_FILES) \
  {*}$blackboxes
hierarchy -top $top
yosys proc
flatten -noscopeinfo $top
opt_clean $top

# Each sub-unit instance leaves its inputs as outputs of the rest and its outputs as inputs
foreach name $::env(CUT_BOXES) {
  select -assert-min 1 $top/t:$name
  expose -evert $top/t:$name
}

# The clock reaches a sub-unit through its own tree, so it is not brought out as an output
yosys cd $top
delete o:*.clk
yosys cd
yosys rename $top ${top}_rest
hierarchy -top ${top}_rest

# Wires from an input straight to an output are left to the wiring between partitions, and
# syn/pnr_stage.py reads them from the wires file
write_json $out/${top}_cut.json
exec python3 [file dirname [info script]]/pnr_wires.py $out/${top}_cut.json ${top}_rest \
  $out/${top}_wires.ys $out/${top}_wires.txt >@ stdout
script $out/${top}_wires.ys
opt_clean

tee -o $out/${top}_stat.txt stat
write_verilog -noattr $out/${top}_rest.v
