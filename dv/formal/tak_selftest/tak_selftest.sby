# Self-test engine at 16 patterns. The harness holds a copy of 16 narrowed words with the
# registered read, the bank as a record of the pattern writes with free upsets, and an abstract
# readout that gives each check's fired set in ascending order at a free pace. It assumes only
# the first-cycle port reset, and pattern writes and start judgements while the engine is idle.
# Flushes, run writes, record reads, CTRL writes and check-pattern roads while the engine is
# idle are free.
#
# bmc (make formal): abc bmc3 at depth 13, steps 0 to 12, 2 minutes on one core of a loaded
# machine. The copy and the bank record start with free contents, so a run can start in step 1.
# The cover task reaches the first commit of a run with the next check queued at step 11, so the
# depth holds one whole check with a second one in flight. Each step costs about twice the one
# before, and depth 14 took 5 minutes.
# cover (make formal): smtbmc yices, reaches an abort that drops a queued check at step 7, both
# record kinds, both kinds of upset reported and a first commit with the next check queued at
# step 11, a duplicate without a record at step 14, and a clean run of two checks ending with
# done at step 17.
# prove (make formal-deep): k-induction (smtbmc yices, depth 1) with the lemmas of the harness.
# It has not closed: the induction step was still undecided after 10 minutes, so the task fails
# by its time limit.
# wired (make formal-deep): the real bank and penc in place of the abstract readout, abc bmc3
# at depth 24, steps 0 to 23, 8 minutes on one core. A single run over one address with an
# upset commits at step 23 at the earliest, so it checks the agreement and upset properties of
# one check and no second one.
[tasks]
bmc
cover
prove
wired

[options]
bmc: mode bmc
bmc: depth 13
bmc: timeout 600
cover: mode cover
cover: depth 24
cover: timeout 600
prove: mode prove
prove: depth 1
prove: timeout 1800
wired: mode bmc
wired: depth 24
wired: timeout 3600

[engines]
bmc: abc bmc3
cover: smtbmc yices
prove: smtbmc yices
wired: abc bmc3

[script]
bmc: read_slang -D FORMAL +incdir+. tak_csr_selftest.v tak_selftest_fv.sv --top tak_selftest_fv
cover: read_slang -D FORMAL +incdir+. tak_csr_selftest.v tak_selftest_fv.sv --top tak_selftest_fv
prove: read_slang -D FORMAL -D LEMMAS +incdir+. tak_csr_selftest.v tak_selftest_fv.sv --top tak_selftest_fv
wired: read_slang -D FORMAL -D WIRED +incdir+. tak_fifo.v tak_bank_pattern.v tak_bank_leaf.v tak_bank_group.v tak_bank_slice.v tak_bank_stage.v tak_bank.v tak_penc.v tak_bank_penc_fv.sv tak_csr_selftest.v tak_selftest_fv.sv --top tak_selftest_fv
prep -top tak_selftest_fv
memory_map
opt -fast

[files]
tak_defs.vh ../../../rtl/tak_defs.vh
tak_csr_selftest.v ../../../rtl/tak_csr_selftest.v
tak_selftest_fv.sv tak_selftest_fv.sv
tak_fifo.v ../../../rtl/lib/tak_fifo.v
tak_bank_pattern.v ../../../rtl/tak_bank_pattern.v
tak_bank_leaf.v ../../../rtl/tak_bank_leaf.v
tak_bank_group.v ../../../rtl/tak_bank_group.v
tak_bank_slice.v ../../../rtl/tak_bank_slice.v
tak_bank_stage.v ../../../rtl/tak_bank_stage.v
tak_bank.v ../../../rtl/tak_bank.v
tak_penc.v ../../../rtl/tak_penc.v
tak_bank_penc_fv.sv ../lib/tak_bank_penc_fv.sv
