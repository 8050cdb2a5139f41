# Split of tak_fit_slot into two layout partitions at its stage 15 registers
yosys -import
set out $::env(SPLIT_OUT)

set macros {}
foreach name {fakeram7_2048x39 fakeram_256x64 fakeregfile_128x64 fakeregfile_32x46} {
  lappend macros --blackboxed-module $name
}
read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions --top tak_fit_slot \
  -f $::env(SPLIT_FILES) {*}$macros
hierarchy -top tak_fit_slot
yosys proc
yosys memory tak_fit_slot
opt -nosdff -nodffe tak_fit_slot
yosys cd tak_fit_slot

# Buffers on the outputs, so that the back half ends at the slot's own ports and not at the
# whole arrays of the output pipelines
insbuf o:*
setattr -set keep 1 {t:$_BUF_}

# Back half, grown stage by stage from the outputs. It ends at x_rest_s15_reg, rest_sat_s15_reg,
# the output of the row-sum delay line and the slot's inputs. The front half keeps the rest.
select -set bound w:x_rest_s15_reg w:rest_sat_s15_reg %u {%ci1:+$dff[Q]} {t:$dff} %i
select -assert-count 2 @bound
select -assert-none {t:$*dff* t:$*latch* t:$mem* %u %u} {t:$dff} %d
proc grow {from to} {
  select -set $to @$from %cie*
  select -set $to @$to @$to {%ci1:+$dff[Q]} {t:$dff} %i @bound %d %u
  select -set $to @$to @$to {t:$dff} %i {%ci1:+$dff[D]} %u
}
select -set back o:*
for {set stage 0} {$stage < 40} {incr stage} {
  grow back back
}
grow back next
select -assert-none @next @back %d
select -set front {t:*} @back {t:*} %i %d
submod -name tak_fit_slot_back @back {t:*} %i
submod -name tak_fit_slot_front @front
yosys cd
yosys rename tak_fit_slot tak_fit_slot_split

tee -o $out/split_stat.txt stat
write_verilog -noattr $out/tak_fit_slot_split.v
