# Context swap and kill of bank and penc at 16 patterns, bounded (depth per task)
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 26

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL +incdir+. tak_fifo.v tak_bank_pattern.v tak_bank_leaf.v tak_bank_group.v tak_bank_slice.v tak_bank_stage.v tak_bank.v tak_penc.v tak_bank_ref_chk.sv tak_bank_fv.sv --top tak_bank_fv
prep -top tak_bank_fv

[files]
tak_defs.vh ../../../rtl/tak_defs.vh
tak_fifo.v ../../../rtl/lib/tak_fifo.v
tak_bank_pattern.v ../../../rtl/tak_bank_pattern.v
tak_bank_leaf.v ../../../rtl/tak_bank_leaf.v
tak_bank_group.v ../../../rtl/tak_bank_group.v
tak_bank_slice.v ../../../rtl/tak_bank_slice.v
tak_bank_stage.v ../../../rtl/tak_bank_stage.v
tak_bank.v ../../../rtl/tak_bank.v
tak_penc.v ../../../rtl/tak_penc.v
tak_bank_ref_chk.sv tak_bank_ref_chk.sv
tak_bank_fv.sv tak_bank_fv.sv
