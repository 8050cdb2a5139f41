# Product and mutant delay lines of the fitter from paired power-up states, k-induction
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang +incdir+@GOLD@/rtl @GOLD@/rtl/lib/tak_ram_1r1w_model.v @GOLD@/rtl/lib/tak_ram_1r1w.v @GOLD@/rtl/lib/fakeregfile_128x64.v @GOLD@/rtl/lib/fakeregfile_32x46.v @GOLD@/rtl/tak_fit_delay.v @GOLD@/dv/mutants/eqy/tak_fit_delay_side.sv --top tak_fit_delay_side
prep -top tak_fit_delay_side
flatten
rename tak_fit_delay_side gold_side
design -stash gold
read_slang +incdir+@GATE@/rtl @GATE@/rtl/lib/tak_ram_1r1w_model.v @GATE@/rtl/lib/tak_ram_1r1w.v @GATE@/rtl/lib/fakeregfile_128x64.v @GATE@/rtl/lib/fakeregfile_32x46.v @GATE@/rtl/tak_fit_delay.v @GOLD@/dv/mutants/eqy/tak_fit_delay_side.sv --top tak_fit_delay_side
prep -top tak_fit_delay_side
flatten
rename tak_fit_delay_side gate_side
design -stash gate
design -copy-from gold -as gold_side gold_side
design -copy-from gate -as gate_side gate_side
read_verilog -formal -sv @GOLD@/dv/mutants/eqy/tak_fit_delay_miter.sv
prep -top tak_fit_delay_miter
