# Readout of the bank at 16 patterns with the pattern group cut out: the bank's candidate
# queue, tak_penc, both contexts, check-pattern events, flush and port reset, against
# dv/check/tak_bank_road_chk.sv with each event's fired set free and given at its header.
# The group is replaced by these assumptions:
#   - after a load its candidate is the lowest pattern of the readout context's fired set not
#     yet taken, and it is empty once all are taken (leaf proof, tak_bank_leaf)
#   - the set at the load is the readout context's own, untouched by the other context's hits
#     and kills (pattern proof, tak_bank_pattern)
#   - the fired flops hold the matching rule's set when the leaf is loaded, with the tree
#     drained and the firing rule settled (fired-set proof, tak_bank_fired)
# The leaf proof's own assumption, a take only of a valid candidate and never with a load, is
# asserted here.
# Unbounded by k-induction (prove task, smtbmc yices, depth 2) with the lemmas of the harness
# (ABSTRACT_GROUPS part of tak_bank_fv.sv). The PE FIFO is replayed on the reference's readout
# state and must end where tak_penc stands. Each fired set splits into roads taken or in
# flight, the candidate queue and the group's rest, in ascending order, and the road count is
# tied to the fired patterns below the queue head. The context records, the end markers in the
# tree and the check sequence agree with the events alive.
# The cover tasks show that the assumptions leave the scenes of the proof reachable. The cover
# task reaches the roads of a check and context 1 read out while context 0 loads again. The
# swap task, without resets, flushes, checks, pattern writes or PE stalls, also reaches context
# 0 read out a second time (events n and n+2 in context 0, n+1 in context 1) at step 33.
# All three tasks run in make formal.
[tasks]
prove
cover
swap

[options]
prove: mode prove
prove: depth 2
prove: timeout 900
cover: mode cover
cover: depth 26
cover: timeout 600
swap: mode cover
swap: depth 40
swap: timeout 600

[engines]
smtbmc yices

[script]
~swap: read_slang -D FORMAL -D ABSTRACT_GROUPS +incdir+. --blackboxed-module tak_bank_group tak_fifo.v tak_bank_pattern.v tak_bank_leaf.v tak_bank_group.v tak_bank_slice.v tak_bank_stage.v tak_bank.v tak_penc.v tak_bank_penc_fv.sv tak_bank_road_chk.sv tak_bank_fv.sv --top tak_bank_fv
swap: read_slang -D FORMAL -D QUIET_SCENES -D ABSTRACT_GROUPS +incdir+. --blackboxed-module tak_bank_group tak_fifo.v tak_bank_pattern.v tak_bank_leaf.v tak_bank_group.v tak_bank_slice.v tak_bank_stage.v tak_bank.v tak_penc.v tak_bank_penc_fv.sv tak_bank_road_chk.sv tak_bank_fv.sv --top tak_bank_fv
cutpoint -blackbox
prep -top tak_bank_fv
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
tak_bank_road_chk.sv ../../check/tak_bank_road_chk.sv
tak_bank_fv.sv ../tak_bank/tak_bank_fv.sv
