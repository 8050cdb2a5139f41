# Tacking-AM

Tacking-AM is a track-trigger engine for a collider tracking upgrade. It matches the silicon hits
of each event against 4,096 stored patterns in an 8-layer associative memory, fits every hit
combination of the matched roads with a linearized fixed-point fitter and sends the tracks out,
event by event and in order. It is designed for a 400 kHz event rate on one 360 MHz clock in
ASAP7.

```
 s_hit0..7 (32-bit AXI4-Stream, tag in tuser)
     |
     v
 +---------+   +-------+   +-------------+   +------+   +----+
 | ingress |-->| ssmap |-->| bank 8x512  |-->| penc |-->| rw |---------------> m_mon (32 bit)
 | 8 FIFOs |   |       |   | 2 contexts  |   +------+   +----+
 +---------+   |       |   +-------------+                |
               |       |-->| hitbuf      |<---------+     v
               +-------+   | 2 pages     |          +--- comb
                           +-------------+                |
                                                          v
                                     m_track <-- dedup <-- fit (64 multipliers, 2 slots)
                                     (256 bit)

 s_axil (AXI4-Lite), s_load (64-bit AXI4-Stream) --> csr: registers, counters, loading,
                                                          check-pattern --> irq
 spy: circular buffers on the eight layer inputs, m_mon and m_track, frozen by a flagged event
```

## Features

- Eight hit inputs, one per layer, with event alignment by tag, parity check, hit cap and a
  timeout for a missing end-event word.
- Per-module superstrip mapping with a sector mask.
- 4,096 patterns (8 banks of 512) with 16-bit layer words and up to 2 don't-care bits per layer,
  majority threshold and required-layer mask, 6 or 8 active layers.
- Two event contexts, so one event loads while the previous one is read out and fitted.
- Readout in ascending pattern address at one road per cycle, with an optional layer bitmap.
- Duplicate-road removal within a 64-road window.
- Up to 16 hits and a programmable combination cap per road, with majority fits and restoration of
  the missing coordinate.
- Bit-exact fixed-point fit of five parameters and a chi-square with 256 sector constant sets and two
  combination slots.
- Duplicate-track removal by shared hits within a 32-track window.
- Mode changes at event boundaries, committed by event tag, with a generation number in every
  end-event word.
- Flags in every end-event word, a sticky register with interrupt, and counters.
- A datapath flush that keeps configuration and closes open output frames.
- Check-pattern, which runs eight check words through the pattern bank and returns the fired
  addresses in ascending order.
- Spy buffers on every layer input and on both output ports, frozen by a flagged event.
- AXI4-Lite byte strobes on every writable register.
- ID and SIZES registers that give the block code, the release number and the build's sizes.

The ports, registers and formats are specified in `doc/interface.rst`, the microarchitecture in
`doc/design.rst`, and the review of the plan in `doc/design_review.rst`.

## Repository layout

| Folder | Content |
|---|---|
| `rtl/` | Verilog-2005 RTL, one module per file, `rtl/lib/` RAM and FIFO wrappers, `.f` file lists per build |
| `dv/` | testbenches (`top/`, `unit/`), bound assertion checkers (`check/`), C reference model (`model/`), toy detector (`toy/`), test inputs (`tests/`), mutant tooling (`mutants/`) |
| `doc/` | specification, design, design review and known issues (reStructuredText) |
| `sw/` | `tak_regs.h`, register and word formats for software |
| `syn/` | synthesis and layout configuration |

## Release 1.0

The ID register reads release 1.0 (0x5441_4B10). This tree is the 1.0 release candidate and is
not released yet, because three sign-off items are open. The readout of bank and penc is proved
unbounded with the pattern group abstracted, but the whole bank with its patterns is bounded at
depth 18, and the fired set at the leaf load is assumed between the two. Only the bank group tile
has been laid out, and the timing of the whole full-size design has not been read. No run is
listed as failing, and no data corruption or hang is known. What changed for 1.0:

- The road readout no longer closes a loop across the pattern array. Each bank keeps its two
  lowest unread roads in registers, and tak_penc picks among the eight bank heads.
- The layer taps of the spy name every word by the event that was current when it was popped, so
  the failing event is found on every tap after a bad-tag word or a lost tlast.
- A late word dropped in the cycle an event starts is counted in that event, and layers 6 and 7
  drop the late words of every 6-layer event that ended in a row without their tlast.
- The SIZES register and the release number in ID.
- Proofs of the FIFOs, the fitter's credits, the pattern and the leaf encoder, and code and
  functional coverage, in CI, and 162 mutant rows over every RTL file, most of them in CI.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, eqy, Python 3 with NumPy,
gcc and ccache. Synthesis and layout use the OpenROAD flow scripts (`$FLOW_HOME`) with the ASAP7
platform and OpenSTA.

```
make lint          # Verilator -Wall and slang on every shipped build
make elab          # Yosys: no latch, combinational loop, undriven or multiply driven net
make test          # model self-test, unit tests and top-level tests on the one-bank and full builds
make coverage      # the one-bank tests with line and functional coverage, 90% per unit or fail
make formal        # unbounded proofs of the FIFOs, credits, pattern, leaf and readout, bank BMC at depth 18
make mutants       # the deliberate test bugs of dv/mutants/table.tsv, each on a copy of the tree
make mutants-eqy   # eqy proofs of the rows of dv/mutants/equivalent (also run by mutants and ci)
make ci            # lint, elab, model self-test, formal, one-bank tests with coverage and the
                   # CI share of the mutants in one pool of jobs, the command that CI runs
make test-full     # the full-build top-level runs (outside CI)
make rate-full     # both rate cases on the full build, 1,000 events each (outside CI)
make formal-deep   # deeper bank BMC and its covers (outside CI, hours)
make synth         # full-size synthesis for ASAP7 and OpenSTA at the slow corner (outside CI)
make synth-fit     # tak_fit alone with a 1,500 ps clock (outside CI)
make pnr PART=x    # layout of one partition: group, front, road, control or fitslot (outside CI)
make netlist-check PART=x  # routed netlist against the RTL by ABC dprove (outside CI)
```

The shipped builds are `rtl/tak_full.f` (8 banks of 512 patterns), `rtl/tak_one.f` (one bank of
512) and `rtl/tak_formal.f` (one bank of 16). Most top-level runs use the one-bank build, listed in
`dv/top/tak_top/runs`, and the runs in `dv/top/tak_top/runs.full` use the full build. The runner
(`dv/run_tests.py`) compiles each testbench once per build through ccache and runs every run side
by side on `nproc` slots (`JOBS` overrides the count), printing the CPU time of every job and the
total. Builds go to `build/` unless `BUILD_DIR` is given. A single unit test runs with
`make test-unit UNIT=<name>`.

CI runs `.ci/run`, which installs what the checks use and calls `make ci`. To stay within 150
core-minutes of CPU, so that CI finishes within its two hours on a machine of two cores, three
things are left to targets outside CI, each with its last result below: the full-build runs
(`make test-full`, 22.6 core-minutes), the mutant rows on the tak_bank and tak_top testbenches
(`make mutants`, minutes of CPU per row), and the deep proofs (`make formal-deep`). The eight-bank
readout is covered in CI by the bank unit test's run with eight banks of 32 patterns.

`make synth` synthesizes hierarchically. The bank group (128 instances) and the fitter are each
synthesized once as parts of their own, at 2,778 ps and 1,500 ps, and black-boxed in the top, and
OpenSTA times the top with a timing model of each part (see Synthesis and layout in
`doc/design.rst`). RAMs over 4,096 bits map to the ASAP7 fakeram and fakeregfile macros. The
whole block is several million cells (4,096 patterns and a fitter of 762,606 cells), which cannot
be placed and routed here, so `make pnr` lays out partitions of under about 60,000 cells.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| 99th-percentile latency, last input word to end-event word, rate case with the extra hits on one layer, one bank (300 events) | under 6 us | 808 cycles, 2.24 us | `make test`, `make ci` (dv/top/tak_top rate_one_layer) |
| the same with the extra hits on two layers, one bank (300 events) | under 6 us | 760 cycles, 2.11 us | `make test`, `make ci` (rate_two_layers) |
| the same on the full build, roads over all eight banks, one layer (1,000 events) | under 6 us | 824 cycles, 2.29 us (largest 1,017 cycles), RTL before the per-bank readout | `make rate-full` |
| the same on the full build, two layers (1,000 events) | under 6 us | 900 cycles, 2.50 us (largest 1,280 cycles), RTL before the per-bank readout | `make rate-full` |
| the same on the full build with the final RTL, 60 events each, largest of 60 | under 6 us | 786 cycles, 2.18 us (one layer); 1,070 cycles, 2.97 us (two layers) | `make test-full` (rate_one_layer_full, rate_two_layers_full) |
| s_hit backpressure in the rate runs | none | none | `make test`, `make test-full`, `make rate-full` |
| check-pattern finds every loaded pattern and none in the holes, all 4,096 addresses of the full build | every pattern | every pattern, 51 checks | `make test-full` (tak_top.full diag_check_full) |
| unsaturated fit parameters within 1 LSB of the NumPy fit (1,049,068 parameters) | 99.9%, none beyond 4 LSB | 100.000%, largest error 0.937 LSB | `make ci` (dv/unit/tak_fit post) |
| restored coordinates within 1 LSB (97,898 majority fits) | 99% | 99.61% | `make ci` (dv/unit/tak_fit post) |
| fitter output against the C model, bit for bit | every bit | every bit | `make ci` (dv/unit/tak_fit) |
| road readout rate of the bank and penc (one bank of 512, two of 512, eight of 32) | 1 road per cycle | 1.000 | `make ci` (dv/unit/tak_bank) |
| road warrior rate | 1 road per cycle | 1.000 items per cycle | `make ci` (dv/unit/tak_rw) |
| comb cycles per rate-case road | 2 | 2.017 | `make ci` (dv/unit/tak_comb rate_one_layer) |
| ingress hits per cycle on 64-hit events | 8 | 8.00 within an event, 7.64 overall | `make ci` (dv/unit/tak_ingress throughput) |
| fitter combinations per cycle on rate-case roads | 2 | 1.999 within an event, 1.878 overall | `make ci` (dv/unit/tak_fit rate) |
| dedup tracks in per cycle | 2 | 1.963 | `make ci` (dv/unit/tak_dedup rate_long) |
| random test events on one bank, against the model bit for bit | 2,000 | 2,000 (four seeds), with timeout cuts, flushes, skipped layers, foreign tags and commits | `make ci` (random, random_seed2, random_seed3, random_long) |
| line and branch coverage per unit and for the design | 90% and 90% | 100% and 100% (23 points waived), 127 of 127 functional bins | `make coverage`, `make ci` |
| proofs | context swap and kill proved | FIFOs, credits, pattern and leaf proved unbounded; readout of bank and penc (both contexts, checks, flush, reset) proved unbounded by k-induction with the pattern group abstracted, assuming the fired set at the leaf load; whole bank with patterns bounded at depth 18 | `make formal`, `make ci` |
| deliberate test bugs (162 rows) | every row killed or proved equivalent, at most 5% waived | 140 killed, 3 proved equivalent by eqy, 8 waived (5%), 10 survive and are listed in dv/mutants/survivors (6 of them in CI's share), 1 undecided (m67, time-out) | `make mutants`, `make ci` |
| tak_fit alone at 1,500 ps, worst setup slack of the combination slots at the slow corner before placement | every stage under 1.5 ns | +152 ps (slot 0) and +183 ps (slot 1); 762,606 cells, 106,944 um2 | `make synth-fit` |
| the same, worst path of tak_fit, from the input cst_wr_en under the unit run's 40% port budget | no negative slack | -14 ps | `make synth-fit` |
| tak_bank_group alone at 2,778 ps, slow corner before placement | no negative slack, 700 ps on paths across the array | +1,219 ps (from the leaf_load port), +1,480 ps register to register; 28,112 cells, 4,315 um2 | `make synth SYNTH_TOP=tak_bank_group` |
| tak_penc alone at 2,778 ps, slow corner before placement | no negative slack | +277 ps under the 40% port budgets (was -13 ps before the per-bank readout); 3,438 cells, 466 um2 | `make synth SYNTH_TOP=tak_penc` |
| full design, worst setup slack at 2,778 ps | no negative slack | not measured, see `doc/known_issues.rst` | `make synth` |
| bank group tile layout, setup at WC and hold at BC | no negative slack, every net routed, no DRC | in detailed routing when this was written; after global routing +975 ps setup (WC), +52 ps hold (BC, 20 ps margin), 42% utilization | `make pnr PART=group` |
| front end, road path, control and fitter slot layouts | the same | not run, see `doc/known_issues.rst` | `make pnr PART=front`, `road`, `control`, `fitslot` |
| CPU time of the closing `.ci/run`, user plus system | 150 core-minutes | not measured as a whole for the final ci target. The closing run also ran the 28 rows on tak_bank and tak_top, because the ci target had lost its folder list in a merge: 442.5 core-minutes and 4,556 s on 8 slots. From its per-job figures, the steps that CI now runs come to about 124 core-minutes (tests 57, CI's mutant rows 56, elab, lint, formal and the rest 10). The readout proof and its covers added since bring `make formal` to 6.1 core-minutes and CI to about 127 | `make ci`, `make formal` |

## Known issues

See `doc/known_issues.rst`.
