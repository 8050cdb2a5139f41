# Readout of the bank at 16 patterns with the pattern group cut out and replaced by the
# guarantees of the pattern and leaf proofs: the bank's candidate queue, tak_penc, both
# contexts, check-pattern events, flush and port reset, against dv/check/tak_bank_road_chk.sv.
# Assumed, not proved: the group's fired flops hold the reference's fired set of the readout
# context when the leaf is loaded. PDR has not converged on this harness in 15 minutes, so the
# proof runs only in make formal-deep, where it fails as undecided until it has the invariants
# of the candidate queue, the PE FIFO and the context records for k-induction.
[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL -D ABSTRACT_GROUPS +incdir+. --blackboxed-module tak_bank_group tak_fifo.v tak_bank_pattern.v tak_bank_leaf.v tak_bank_group.v tak_bank_slice.v tak_bank_stage.v tak_bank.v tak_penc.v tak_bank_road_chk.sv tak_bank_fv.sv --top tak_bank_fv
cutpoint -blackbox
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
tak_bank_road_chk.sv ../../check/tak_bank_road_chk.sv
tak_bank_fv.sv ../tak_bank/tak_bank_fv.sv
