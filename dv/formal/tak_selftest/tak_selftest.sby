# Self-test engine at 16 patterns. The harness holds a copy of 16 narrowed words with the
# registered read, the bank as a record of the pattern writes with free upsets, and an abstract
# readout that gives each check's fired set in ascending order at a free pace. It assumes only
# the first-cycle port reset, and pattern writes and start judgements while the engine is idle.
# Flushes, run writes, record reads, CTRL writes and check-pattern roads while the engine is
# idle are free. The copy and the bank record start with free contents.
#
# prove (make formal): unbounded by k-induction at depth 1 (smtbmc bitwuzla) with the lemmas of
# the harness, in about a minute on one core. We use bitwuzla because yices had not finished
# the induction step after 10 minutes.
# cover (make formal): smtbmc yices, reaches an abort that drops a queued check at step 7, both
# record kinds, both kinds of upset reported and a first commit with the next check queued at
# step 11, a duplicate without a record at step 14, and a clean run of two checks ending with
# done at step 17.
# wired (make formal-deep): the real bank and penc in place of the abstract readout, which then
# follows the real roads and checks them against its contract, abc bmc3 at depth 24, steps 0 to
# 23. A single run over one address with an upset commits at step 22 at the earliest, so it
# checks one whole check and no second one. Without the contract assertions, depth 24 took 8
# minutes on one core, and a run at depth 32 had checked steps 0 to 26 after 25 minutes.
[tasks]
cover
prove
wired

[options]
cover: mode cover
cover: depth 24
cover: timeout 600
prove: mode prove
prove: depth 1
prove: timeout 600
wired: mode bmc
wired: depth 24
wired: timeout 3600

[engines]
cover: smtbmc yices
prove: smtbmc bitwuzla
wired: abc bmc3

[script]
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
