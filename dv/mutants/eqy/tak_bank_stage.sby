# Product and mutant tree stages in the bank and penc at two patterns, k-induction with lemmas
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang +incdir+@GOLD@/rtl @GOLD@/rtl/lib/tak_fifo.v @GOLD@/rtl/tak_bank_pattern.v @GOLD@/rtl/tak_bank_leaf.v @GOLD@/rtl/tak_bank_group.v @GOLD@/rtl/tak_bank_slice.v @GOLD@/rtl/tak_bank_stage.v @GOLD@/rtl/tak_bank.v @GOLD@/rtl/tak_penc.v @GOLD@/dv/formal/lib/tak_bank_penc_fv.sv @GOLD@/dv/mutants/eqy/tak_bank_side.sv --top tak_bank_side
prep -top tak_bank_side
flatten
rename tak_bank_side gold_side
design -stash gold
read_slang +incdir+@GATE@/rtl @GATE@/rtl/lib/tak_fifo.v @GATE@/rtl/tak_bank_pattern.v @GATE@/rtl/tak_bank_leaf.v @GATE@/rtl/tak_bank_group.v @GATE@/rtl/tak_bank_slice.v @GATE@/rtl/tak_bank_stage.v @GATE@/rtl/tak_bank.v @GATE@/rtl/tak_penc.v @GOLD@/dv/formal/lib/tak_bank_penc_fv.sv @GOLD@/dv/mutants/eqy/tak_bank_side.sv --top tak_bank_side
prep -top tak_bank_side
flatten
rename tak_bank_side gate_side
design -stash gate
design -copy-from gold -as gold_side gold_side
design -copy-from gate -as gate_side gate_side
read_verilog -formal -sv -I @GOLD@/rtl @GOLD@/dv/mutants/eqy/tak_bank_miter.sv
prep -top tak_bank_miter
memory_map
opt -fast
