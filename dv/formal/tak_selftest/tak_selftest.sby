# Self-test engine at 16 patterns against the abstract readout of its harness: a copy of 16
# narrowed words with a registered read, the bank as a record of the writes with free upsets,
# and a readout that gives each check's fired set in ascending order at a free pace. The
# harness assumes only the first-cycle port reset, pattern writes and start judgements while the
# engine is idle. Flushes, run writes, record reads, CTRL writes and the roads of check-pattern
# while the engine is idle are free.
# The prove task is not yet closed, see the design document, section Bank self-test, Formal
# proof. The cover task (smtbmc yices) reaches a clean run of two checks ending with done, both
# record kinds, a duplicate without a record, both upsets reported and an abort that drops a
# queued check.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
prove: timeout 900
cover: mode cover
cover: depth 30
cover: timeout 600

[engines]
smtbmc yices

[script]
read_slang -D FORMAL +incdir+. tak_csr_selftest.v tak_selftest_fv.sv --top tak_selftest_fv
prep -top tak_selftest_fv
memory_map
opt -fast

[files]
tak_defs.vh ../../../rtl/tak_defs.vh
tak_csr_selftest.v ../../../rtl/tak_csr_selftest.v
tak_selftest_fv.sv tak_selftest_fv.sv
