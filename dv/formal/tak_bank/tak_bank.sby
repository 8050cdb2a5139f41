# Bank and penc at 16 patterns: both contexts, check-pattern events, flush and port reset at
# any cycle, PE backpressure, against the reference of dv/check/tak_bank_road_chk.sv.
#
# This proof is bounded and does not reach two full swaps. The first road of context 0 leaves
# PE at step 16 after the port reset (a pattern write, the event, the tree, the settle and the
# fill cycles of tak_penc). The cover task reaches its trailer after roads at step 18 and the
# roads of a check at step 19, and not the trailer of context 1 after roads by step 25. Two
# full swaps at the largest event of the harness (two hit beats, 16 roads) take about 100
# cycles, 32 of them for the pattern writes, which the load port spaces two per four cycles.
# BMC costs seconds per step up to step 16, two minutes for step 17 and more than half an hour
# for step 18, so the CI task (bmc) stops at depth 18 (steps 0 to 17). Within it every road
# of context 0 after a reset or a flush is checked for being fired, new, in order and framed,
# and every header, every trailer of an event without roads and every release. Not reached
# in CI: the trailer count and the release after roads, the readout of context 1 and the
# roads of a check. The deep and cover tasks run outside CI (make formal-deep). The matching
# rule per context, the kill flops and the leaf encoder are proved unbounded in
# tak_bank_pattern and tak_bank_leaf, and the readout of both contexts with the group cut out
# in tak_bank_readout.
[tasks]
bmc
deep
cover

[options]
bmc: mode bmc
bmc: depth 18
bmc: timeout 900
deep: mode bmc
deep: depth 20
deep: timeout 10800
cover: mode cover
cover: depth 30
cover: timeout 10800

[engines]
bmc: abc bmc3
deep: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL +incdir+. tak_fifo.v tak_bank_pattern.v tak_bank_leaf.v tak_bank_group.v tak_bank_slice.v tak_bank_stage.v tak_bank.v tak_penc.v tak_bank_penc_fv.sv tak_bank_road_chk.sv tak_bank_fv.sv --top tak_bank_fv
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
tak_bank_penc_fv.sv ../lib/tak_bank_penc_fv.sv
tak_bank_road_chk.sv ../../check/tak_bank_road_chk.sv
tak_bank_fv.sv tak_bank_fv.sv
