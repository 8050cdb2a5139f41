# Product and mutant tak_ram_1p builds with pad bits at the shipped sizes, k-induction over one
# tracked macro line
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang +incdir+@GOLD@/rtl @GOLD@/rtl/lib/fakeram7_2048x39.v @GOLD@/rtl/lib/fakeram_256x64.v @GOLD@/rtl/lib/tak_macro_model.v @GOLD@/rtl/lib/tak_ram_1p.v @GOLD@/rtl/lib/tak_ram_1p_model.v @GOLD@/dv/mutants/eqy/tak_ram_1p_pad_side.sv --top tak_ram_1p_pad_side
prep -top tak_ram_1p_pad_side
flatten
rename tak_ram_1p_pad_side gold_side
design -stash gold
read_slang +incdir+@GATE@/rtl @GATE@/rtl/lib/fakeram7_2048x39.v @GATE@/rtl/lib/fakeram_256x64.v @GATE@/rtl/lib/tak_macro_model.v @GATE@/rtl/lib/tak_ram_1p.v @GATE@/rtl/lib/tak_ram_1p_model.v @GOLD@/dv/mutants/eqy/tak_ram_1p_pad_side.sv --top tak_ram_1p_pad_side
prep -top tak_ram_1p_pad_side
flatten
rename tak_ram_1p_pad_side gate_side
design -stash gate
design -copy-from gold -as gold_side gold_side
design -copy-from gate -as gate_side gate_side
read_verilog -formal -sv @GOLD@/dv/mutants/eqy/tak_ram_1p_pad_miter.sv
prep -top tak_ram_1p_pad_miter
