# Yosys equivalence of tak_comb_fetch at product sizes behind the hitbuf's chain order, by induction
# over every signal matched by name. walk_pend_a_reg and the wires that read it are left out of the
# match (tak_comb_fetch.blacklist) and compared through pend_a_known instead. eqy's sby strategy
# could not close this one, because its x-propagation lets the induction start from x states.
read_slang +incdir+@GOLD@/rtl @GOLD@/rtl/tak_comb_fetch.v @GOLD@/rtl/lib/tak_fifo.v @GOLD@/dv/mutants/eqy/tak_comb_fetch_chains.sv --top tak_comb_fetch_chains
prep -top tak_comb_fetch_chains
flatten
memory_map
opt_clean
rename tak_comb_fetch_chains gold
design -stash gold

read_slang +incdir+@GATE@/rtl @GATE@/rtl/tak_comb_fetch.v @GATE@/rtl/lib/tak_fifo.v @GOLD@/dv/mutants/eqy/tak_comb_fetch_chains.sv --top tak_comb_fetch_chains
prep -top tak_comb_fetch_chains
flatten
memory_map
opt_clean
rename tak_comb_fetch_chains gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist @GOLD@/dv/mutants/eqy/tak_comb_fetch.blacklist gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 3
equiv_status -assert
