# Product and mutant ingress port in the environment of the expected tag, k-induction
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang +incdir+@GOLD@/rtl @GOLD@/rtl/tak_ingress_port.v @GOLD@/dv/mutants/eqy/tak_ingress_fifo_cut.sv @GOLD@/dv/mutants/eqy/tak_ingress_port_side.sv --top tak_ingress_port_side
prep -top tak_ingress_port_side
flatten
setundef -undriven -anyseq
rename tak_ingress_port_side gold_side
design -stash gold
read_slang +incdir+@GATE@/rtl @GATE@/rtl/tak_ingress_port.v @GOLD@/dv/mutants/eqy/tak_ingress_fifo_cut.sv @GOLD@/dv/mutants/eqy/tak_ingress_port_side.sv --top tak_ingress_port_side
prep -top tak_ingress_port_side
flatten
setundef -undriven -anyseq
rename tak_ingress_port_side gate_side
design -stash gate
design -copy-from gold -as gold_side gold_side
design -copy-from gate -as gate_side gate_side
read_verilog -formal -sv @GOLD@/dv/mutants/eqy/tak_ingress_port_miter.sv
prep -top tak_ingress_port_miter
