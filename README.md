# Tacking-AM

Tacking-AM is a track-trigger engine for a collider tracking upgrade. It matches the silicon hits of
each event against 4,096 stored patterns in an 8-layer associative memory, fits every hit
combination of the matched roads with a linearized fixed-point fitter and sends the tracks out in
event order. It is designed for a 400 kHz event rate on one 360 MHz clock in ASAP7.

```
 s_hit0..7 (32-bit AXI4-Stream, tag in tuser)
     |
     v
 +---------+   +-------+   +-------------+   +------+   +----+
 | ingress |-->| ssmap |-->| bank 8x512  |-->| penc |-->| rw |--> mon --> chain --> m_mon (32 bit)
 | 8 FIFOs |   |       |   | 2 contexts  |   +------+   +----+              ^
 +---------+   |       |   +-------------+                |       s_chain (upstream chip)
               |       |-->| hitbuf      |<---------+     v
               +-------+   | 2 pages     |          +--- comb
                           +-------------+                |
                                                          v
                                     m_track <-- dedup <-- fit (64 multipliers, 2 slots)
                                     (256 bit)

 s_axil (AXI4-Lite), s_load (64-bit AXI4-Stream) --> csr: registers, counters, loading,
                                                          check-pattern, bank self-test --> irq
 spy: circular buffers on the eight layer inputs, m_mon, m_track and s_chain, frozen by a flagged event
```

## Features

- Eight hit inputs, one per layer, aligned by event tag, with parity check, hit cap, a timeout
  for a missing end-event word and per-module superstrip mapping with a sector mask.
- 4,096 patterns (8 banks of 512) in two event contexts, with 16-bit layer words, up to 2
  don't-care bits per layer, majority threshold, required-layer mask and 6 or 8 active layers.
- Readout in ascending pattern address at one road per cycle with an optional layer bitmap, and
  duplicate-road removal within a 64-road window.
- Up to 16 hits and a combination cap per road, and majority fits restoring the missing coordinate.
- Bit-exact fixed-point fit of five parameters and a chi-square, with 256 sector constant sets and
  two combination slots, and duplicate-track removal by shared hits within a 32-track window.
- Mode changes at event boundaries, committed by event tag, and flags and a mode generation in
  every end-event word, with a sticky register, interrupt, counters and a datapath flush.
- Check-pattern, which runs eight check words through the bank and returns the fired addresses in
  order, and spy buffers on every layer input and both outputs, frozen by a flagged event.
- Bank self-test, which checks a range of stored patterns against the pattern copy through the
  check-pattern path, two checks at a time, and records every pattern that did not fire in its own
  check and every other pattern that fired without being a duplicate. The copy is written to zero
  after every port reset.
- Road chaining: s_chain takes the monitor stream of the chip before this one, and tak_chain merges
  it event by event with the chip's own roads onto m_mon, with parity on every monitor word, whole
  packets, tag, count and timeout checks, a lost-upstream state, chain fault flags, counters and
  a spy tap, so the last chip of a chain delivers every road of the chain.
- AXI4-Lite byte strobes on every writable register, and ID and SIZES registers with the block
  code, the release number and the build's sizes.

## Build and test

The tools are Verilator 5.052 or later, slang, Yosys with `read_slang`, SymbiYosys with the yices,
bitwuzla and boolector solvers, eqy, Verible, Icarus Verilog, Python 3 with NumPy and gcc.
Synthesis and layout use the OpenROAD flow scripts (`$FLOW_HOME`) with ASAP7 and OpenSTA. CI
(`.ci/run`) installs make, gcc, g++, Icarus Verilog and NumPy from Debian. Debian's
Verilator 5.032 rejects the cycle delay ranges of the assertion checkers and its Yosys has no
`read_slang`, so the other tools must be on the machine.

```
make lint          # Verilator -Wall and slang on every shipped build
make elab          # Yosys: no latch, combinational loop, undriven or multiply driven net
make test          # model self-test, reset from X, unit and top-level tests, both builds
make test-unit UNIT=<name>  # one unit test
make reset-x       # reset from X on the RTL in Icarus
make coverage      # line, branch and functional coverage, 90% per unit or fail
make formal        # unbounded proofs and the bank BMC at depth 18
make mutants       # every row of dv/mutants/table.tsv on a copy of the tree
make mutants-eqy   # equivalence proofs of dv/mutants/equivalent
make mutants-check # every mutant row reads its old text at its line
make ci            # the CI command: checks, one-bank tests, proofs and CI's mutant share
make test-full     # full-build top-level runs (outside CI)
make rate-full     # both rate cases on the full build, 1,000 events each (outside CI)
make test-selftest # the one-bank self-test run that CI leaves out, selftest_saturate (outside CI)
make test-selftest-full  # the self-test runs on the full build (outside CI)
make formal-deep   # deeper bank BMC and its covers (outside CI, hours)
make formal-fitsplit  # eqy: product front end against its form before the split (outside CI)
make formal-fitsplit-planted  # the same proof on a planted bug, which must fail (outside CI)
make synth         # full-size synthesis and OpenSTA at the slow corner (outside CI)
make synth-fit     # tak_fit alone at 1,500 ps (outside CI)
make synth-fit-chip  # that netlist timed at the chip clock (outside CI)
make pnr           # layout of every partition, one at a time, and their sign-off report (outside CI)
make pnr PART=x    # layout of one partition of syn/config.mk (outside CI)
make pnr-floorplan PART=x  # synthesis, floorplan and pin placement of a partition (outside CI)
make pnr-stage PART=x      # stage figure of a fitter partition over every path, on the floorplans (outside CI)
make netlist-check PART=x  # routed netlist against the RTL by ABC dprove (outside CI)
make netlist-sim PART=x    # routed netlist beside the RTL in Icarus (outside CI)
make gls           # one-bank netlist under tb_tak_top and the reset testbench (outside CI)
```

`make pnr` lays out the 22 partitions of the Makefile's PNR_PARTS one at a time and fails if any
misses sign-off. A unit of up to about 60,000 cells is laid out whole (tak_penc with tak_mon,
tak_csr with tak_load, the ingress, ssmap, spy, dedup and chain). Larger units are laid out as
their repeated sub-unit and the rest of the unit (the bank's slice and group tile and its top, the
hit buffer's layer, comb's fetch unit, the fitter's hit place, slot halves and track FIFO, and the
top's glue), with the slice at 4 patterns, rw at a window of 4 roads and the rest of the product
front end at 2 hits per buffer. Wires straight through a rest are left to the wiring between
partitions, which no layout holds, and the port budgets leave those wires no time
(`doc/known_issues.rst`, Layouts).

## Results

| Figure | Target | Measured | Met | Make target |
|---|---|---|---|---|
| fit accuracy against the NumPy fit | 99.9% of unsaturated parameters within 1 LSB, none beyond 4 LSB, restored coordinates within 1 LSB on 99% | 100.000% of 1,069,272 parameters, largest error 0.937 LSB, 99.59% of 102,071 restored coordinates | yes | `make ci` (dv/unit/tak_fit post) |
| 99th-percentile latency at rate, one bank, 300 events per case | under 6 us, no input backpressure | 808 cycles, 2.24 us (one layer), 760 cycles, 2.11 us (two layers), no backpressure | yes | `make ci` (rate_one_layer, rate_two_layers) |
| the same on the full build, 1,000 events per case | under 6 us, no input backpressure | 881 cycles, 2.45 us (one layer), 902 cycles, 2.51 us (two layers), no backpressure | yes | `make rate-full` |
| random test events on one bank against the model | bit for bit, over 2,000 events (design budget) | 2,000 (four seeds) | yes | `make ci` (random, random_seed2, random_seed3, random_long) |
| check-pattern over all 4,096 addresses of the full build | every pattern, none in the holes | every pattern, 51 checks | yes | `make test-full` (diag_check_full) |
| self-test cycles per checked address, clean whole range | 16 on average (design budget) | 9.03 over 512 addresses (one bank), 9.00 over 4,096 (full build) | yes | `make ci` (selftest_cycles), `make test-selftest-full` (selftest_cycles_full) |
| whole design at 2,778 ps, slow corner before placement | no negative slack | +461 ps (tak_chain), no failing endpoint, 4,647,712 cells, 253 macros, on the tree before the chain's event count in tak_top and the copies of run and the flush | yes, before placement | `make synth` |
| tak_fit at 1,500 ps, slow corner before placement | every stage under 1.5 ns | +183 ps | yes, before placement | `make synth` (its tak_fit part, as `make synth-fit` runs it) |
| fitter stages over every path, the stages cut by partition ports included, slow corner before placement | every stage under 1.5 ns | 1,289 ps (fitback, fitrest), 1,246 ps (fitfront), 1,205 ps (fitprodrest), 1,178 ps (fitprodhit); the routed figure is not complete | yes, before placement | `make pnr-stage PART=<name>` after `make pnr-floorplan` of the six fitter partitions |
| layouts routed clean at sign-off (see `doc/release.rst`, Layouts) | every net routed, no DRC violation, no negative slack at WC and BC, 20 ps of hold at BC | 14 of the 22 partitions laid out on this tree: 8 met sign-off (pencmon, fetch, slice, hitlayer, hitrest, toprest, bankrest, chain), trkfifo, fitprodhit and fitfront every figure but their routed stage figure, which is not complete, dedup and fitrest routed clean with hold at BC of +19 and +7 ps, fitprodrest stopped in global routing; 8 not laid out on this tree; `make pnr` fails | no | `make pnr PART=<name>` |
| top-level test on the one-bank netlist of release 1.1 | the test passes | passed: diag_version (134 m_track and 86 m_mon words against the C model, ID and SIZES as specified) and selftest_lost (9 self-test runs with copy upsets, records against the model) | yes | `make gls GLS_STEPS=test`, `GLS_TEST=selftest_lost` |
| reset from X on the one-bank netlist in Icarus | no X on any control output | release 1.0 only: no X in 1,000 cycles after a one-cycle reset; not run on release 1.1 (memory beside a layout) | no | `make gls GLS_STEPS=reset_x GLS_PROCESS_GB=12` |
| chain rate: two one-bank chips with bitmaps, 300 events | second chip's m_track p99 under 6 us, no backpressure on s_hit or s_chain | 993 cycles, 2.76 us, no backpressure, queue peaks 1,404 (local) and 1,402 (upstream) words | yes | `make ci` (tak_pair chain_rate) |
| road-chaining runs | every run passes | 17 one-chip runs (tak_top chain_*) and 11 two-chip runs (tak_pair), one per design-review row and fault kind | yes | `make ci` |
| tak_chain proof at queues of 4 words | nothing lost, duplicated or moved, order kept, end word only after both sides | proved unbounded by k-induction (bitwuzla, 67 s), 11 covers by step 13 | yes | `make formal` (tak_chain prove, cover) |
| tak_chain alone at 2,778 ps | no negative slack | +320 ps, 8,227 cells, 16 macros | yes, before placement | `make synth SYNTH_TOP=tak_chain` |
| line and branch coverage per unit, functional bins | 90% and 90% | 100% and 100% of 2,896 lines and 1,352 branches (22 points waived), 197 of 197 bins | yes | `make coverage`, `make ci` |
| proofs | context swap and kill proved | proved unbounded at 16 patterns, whole bank bounded at depth 18 | yes | `make formal`, `make ci` |
| self-test proof at 16 patterns: no record from a bank that agrees with its copy, every upset reported | proved | proved unbounded for the engine against an abstract readout (k-induction), with the real bank and penc bounded at depth 23 (one check) | yes for the engine, bounded for the bank | `make formal` (tak_selftest prove), `make formal-deep` (tak_selftest wired) |
| deliberate test bugs (210 rows) | every row killed or proved equivalent by eqy or mcy, at most two waived | 167 killed, 16 proved equivalent (7 by eqy), none surviving. Rows m199 to m221 on the chain: 21 killed, m213 waived as equivalent, m217 undecided (stopped at a 50-minute limit). Rows m222 to m228 on the ageing of the ingress tags: m222 and m224 to m226 killed, m223 proved equivalent, m227 and m228 (tak_top rows) not run. CI's share on this tree: 145 killed, 17 equivalent, 1 waived of 163. Older rows as before | no | `make mutants`, `make mutants-eqy`, `make ci` |
| CPU time of the closing CI run | 150 core-minutes (our budget) | 123.8 core-minutes, 20 min 16 s on 8 slots | yes | `.ci/run` (`make ci`) |
| port and stop defects of releases 1.0 and 1.1 | each new run fails before its mend and passes after it | 33 top-level runs (stop_*, forget_*, check_ovf_prefix*, load_wrap*, axil_reset_valid*, reset_one_edge*), 32 ingress unit runs, 6 unit runs of tak_csr_check and tak_load, all passing. stop_random_clean, stop_first_ahead and stop_first_ahead_clear also passed before the mends | yes | `make ci` |
| old remembered end-event tags and pushed tlasts | each new run fails before its mend and passes after it | 14 top-level runs (stale_*) and 2 ingress unit runs (stale_end_six, stale_end_boundary), all passing; stale_tlast_plain, a control, passes before and after | yes | `make ci` |

`.ci/run` on a clean clone of this tree with an empty HOME passed (`make ci`: 431 jobs passed, no
listed failure, 145 mutant rows killed, 17 proved equivalent and one waived of 163 in CI's share) in
20 min 16 s on 8 slots, with 123.8 core-minutes of CPU. The commits after that run change only
README.md and doc/*.rst. It was not run on a machine of two cores, where that CPU time would take
about 62 minutes.

## Documents

The ports and registers are specified in `doc/interface.rst`, the microarchitecture is in
`doc/design.rst` and its review in `doc/design_review.rst`. Every figure with its run, the layouts
and the gate-level flow are in `doc/release.rst`, and every open item is in `doc/known_issues.rst`.

## Release

This tree is release 1.1 with road chaining added, and its ID reads 0x5441_4B12. Release 1.1 (the
bank self-test, ID 0x5441_4B11) is stated with its sign-off misses in `doc/release.rst`. Nine
defects at the ports of releases 1.0 and 1.1 are mended in this tree (`doc/release.rst`, Defects
mended after release 1.1). Five of them lost a layer's words or hung the block at a stop or a
restart: a layer that had not joined at a stop, a restart 128 to 255 tags away, a word with a later
tag during a stop, timeout cuts and 6-layer events that outlived a forgotten tag, and an event that
waited for words the port had already dropped. The others were check-pattern after an overflow, the
load address wrap, bvalid and rvalid in the first cycle of a reset, and a checker that fired after
a one-edge reset. A port's remembered end-event tag and its newest pushed tlast were also kept
for ever, so after 129 or 256 events without traffic on a layer a stop could finish that layer
early or take an old tlast for the stop tag's and lose its words. Both now go once the expected or
the stop tag has passed them. The ingress, which holds these mends, met sign-off on the RTL and
settings of this tree, and the chain layout of this tree meets sign-off, but `make pnr` as a whole
fails (`doc/known_issues.rst`, Layouts). Every run of this tree passes. No data corruption or hang
is known on traffic that follows the specification. Where the 8-bit tag cannot tell old from new,
a restart 1 to 4 tags before a layer's last event, or a layer 129 or more events behind the others,
the specified stop rule loses that layer's words of an event and flags it JOIN_DROP. With corrupted
tags, a few cases lose one layer's words of an event with its flag, and a corrupted tag on the only word of an empty event
acts as a lost tlast, which only the timeout or a flush ends (`doc/known_issues.rst`, Design
weaknesses).
