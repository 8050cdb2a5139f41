# Bank and penc at 16 patterns: both contexts, check-pattern events, flush and port reset at
# any cycle, PE backpressure, against the reference of dv/check/tak_bank_road_chk.sv.
#
# This proof is bounded and does not reach two full swaps. From the port reset the first
# road leaves PE 16 cycles later at the earliest (a pattern write, the event, the tree, the
# settle and the fill cycles of tak_penc), and the readout of context 1 ends near cycle 30
# with two roads per event. Two full swaps at the largest event of the harness (two hit
# beats, 16 roads) take about 100 cycles, 32 of them for the pattern writes, which the load
# port spaces two per four cycles. BMC needs seconds per step up to depth 16 and then minutes
# per step, so the CI task (bmc) stops at depth 18. That checks the headers and the first
# roads of context 0 after a reset or a flush, and empty events through their release, but
# no readout of context 1 and no check-pattern roads. The deep and cover tasks run outside
# CI. The matching rule per context, the kill flops and the leaf encoder are proved unbounded
# in tak_bank_pattern and tak_bank_leaf.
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
read_slang -D FORMAL +incdir+. tak_fifo.v tak_bank_pattern.v tak_bank_leaf.v tak_bank_group.v tak_bank_slice.v tak_bank_stage.v tak_bank.v tak_penc.v tak_bank_road_chk.sv tak_bank_fv.sv --top tak_bank_fv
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
tak_bank_fv.sv tak_bank_fv.sv
