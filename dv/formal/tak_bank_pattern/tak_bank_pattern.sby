# Two contexts of one pattern, unbounded by k-induction with the flop lemmas of the harness.
# Every input is free in every cycle, so any order of inits, hits, kills and readout context
# changes is covered, including those the tree never sends.
[options]
mode prove
depth 3
timeout 120

[engines]
smtbmc yices

[script]
read_slang -D FORMAL +incdir+. tak_bank_pattern.v tak_bank_pattern_ref_chk.sv tak_bank_pattern_fv.sv --top tak_bank_pattern_fv
prep -top tak_bank_pattern_fv

[files]
tak_defs.vh ../../../rtl/tak_defs.vh
tak_bank_pattern.v ../../../rtl/tak_bank_pattern.v
tak_bank_pattern_ref_chk.sv ../../check/tak_bank_pattern_ref_chk.sv
tak_bank_pattern_fv.sv tak_bank_pattern_fv.sv
