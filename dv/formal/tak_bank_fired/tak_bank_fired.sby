# Fired flops of the pattern group at every leaf load, with bank and penc at 16 patterns, both
# contexts, check-pattern events, flush and port reset at any cycle and PE backpressure, against
# dv/check/tak_bank_fired_ref_chk.sv. The reference keeps the words written at the load port and
# each context's match bits and modes from the items at the bank's input. At each leaf load the
# readout context has had its init and its trailer since the last reset or flush, and the fired
# flops and avail bits equal the matching rule's set for its event, with the matched active
# layers as bitmaps. From the load until tak_penc ends the readout (ctx_read), the readout
# context stays put, the fired flops and bitmaps hold, and the avail bits are the set less the
# candidates taken. With a take only of a valid candidate and never with a load, also asserted
# here, that is the environment the leaf proof assumes.
# The harness models what the upstream units guarantee and assumes only that:
#   - the port reset is asserted in the first cycle
#   - items are framed and a header opens an event only in a free context, the contexts
#     alternating from 0 after a reset or a flush (ingress start gate)
#   - a check starts only on an idle datapath, takes the next context and sends its header,
#     one hit beat and its trailer on consecutive cycles (check sequence of the csr)
#   - a pattern write comes only a cycle after an idle datapath, with no SM item and no check
#     (load port)
# Superstrips and pattern fields are narrowed to two bits and the descriptor to the fields the
# bank reads. The number of hit beats per event is not bounded.
# Unbounded by k-induction (prove task, smtbmc bitwuzla, depth 2) with the lemmas of the harness.
# We use bitwuzla here because yices had not finished the induction step after 7 minutes.
# The pattern flops, with the items in flight replayed on them, meet the reference. The end
# markers, items and writes in the tree keep their order per context, the firing rule copies
# settle behind the readout context, and the leaf, the candidate queue, the PE FIFO and the
# release pulses follow each context's life. The cover task (smtbmc yices) reaches a leaf load
# with fired patterns of context 0 at step 14, of context 1 at step 21, of a check at step 15,
# after a flush that dropped an event at step 16, and with the next event's items in the tree at
# step 14. Both tasks run in make formal.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
prove: timeout 600
cover: mode cover
cover: depth 24
cover: timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL +incdir+. tak_fifo.v tak_bank_pattern.v tak_bank_leaf.v tak_bank_group.v tak_bank_slice.v tak_bank_stage.v tak_bank.v tak_penc.v tak_bank_penc_fv.sv tak_bank_fired_ref_chk.sv tak_bank_fired_fv.sv --top tak_bank_fired_fv
prep -top tak_bank_fired_fv
memory_map
opt -fast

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
tak_bank_penc_fv.sv ../lib/tak_bank_penc_fv.sv
tak_bank_fired_ref_chk.sv ../../check/tak_bank_fired_ref_chk.sv
tak_bank_fired_fv.sv tak_bank_fired_fv.sv
