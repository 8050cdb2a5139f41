# Yosys equivalence of tak_fit_slot, with its delay line a black box because the row leaves
# tak_fit_delay unchanged
read_verilog -lib @GOLD@/rtl/tak_fit_delay.v
read_verilog -I @GOLD@/rtl @GOLD@/rtl/tak_fit_slot.v
prep -top tak_fit_slot
design -stash gold

read_verilog -lib @GATE@/rtl/tak_fit_delay.v
read_verilog -I @GATE@/rtl @GATE@/rtl/tak_fit_slot.v
prep -top tak_fit_slot
design -stash gate

design -copy-from gold -as gold tak_fit_slot
design -copy-from gate -as gate tak_fit_slot
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct -icells
equiv_simple
equiv_status -assert
