# Leaf encoder of a 16-pattern group, unbounded by PDR: after a load every fired pattern is the
# candidate exactly once, in ascending order, with its own bitmap
[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D FORMAL +incdir+. tak_bank_leaf.v tak_bank_leaf_ref_chk.sv tak_bank_leaf_fv.sv --top tak_bank_leaf_fv
prep -top tak_bank_leaf_fv

[files]
tak_defs.vh ../../../rtl/tak_defs.vh
tak_bank_leaf.v ../../../rtl/tak_bank_leaf.v
tak_bank_leaf_ref_chk.sv ../../check/tak_bank_leaf_ref_chk.sv
tak_bank_leaf_fv.sv tak_bank_leaf_fv.sv
