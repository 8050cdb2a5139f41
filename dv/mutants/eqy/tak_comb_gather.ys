# Yosys equivalence of tak_comb_gather, signals matched by name and proved by structure and SAT
read_verilog -I @GOLD@/rtl @GOLD@/rtl/tak_comb_gather.v
prep -top tak_comb_gather
design -stash gold

read_verilog -I @GATE@/rtl @GATE@/rtl/tak_comb_gather.v
prep -top tak_comb_gather
design -stash gate

design -copy-from gold -as gold tak_comb_gather
design -copy-from gate -as gate tak_comb_gather
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert
