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

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, eqy (`/opt/eqy/bin`, or `EQY`), Python 3
with NumPy, and gcc. Synthesis uses the OpenROAD flow scripts (`$FLOW_HOME`) with the ASAP7 platform and OpenSTA.

```
make lint      # Verilator -Wall and slang on every shipped build
make elab      # Yosys: no latch, combinational loop, undriven or multiply driven net
make test      # model self-test, unit tests and top-level tests on the one-bank and full builds
make mutants   # the deliberate test bugs of dv/mutants/table.tsv, each on a copy of the tree
make mutants-eqy # eqy proofs of the rows in dv/mutants/equivalent (also run by mutants and ci)
make ci        # all four in one pool of jobs, the command that CI runs
make formal    # bounded proof of context swap and kill at 16 patterns (outside CI)
make synth     # full-size synthesis for ASAP7 and OpenSTA at the slow corner (outside CI)
make synth-fit # tak_fit alone with a 1,500 ps clock (outside CI)
```

The shipped builds are `rtl/tak_full.f` (8 banks of 512 patterns), `rtl/tak_one.f` (one bank of
512) and `rtl/tak_formal.f` (one bank of 16). Most top-level runs use the one-bank build, listed in
`dv/top/tak_top/runs`, and the runs in `dv/top/tak_top/runs.full` use the full build. `make ci`
compiles each testbench once per build and runs every run side by side on all cores (`JOBS`
overrides the count). Builds go to `build/` unless `BUILD_DIR` is given. A single unit test runs
with `make test-unit UNIT=<name>`.

`make synth` synthesizes hierarchically. The fitter is synthesized alone at its own 1,500 ps clock
and linked into the top-level netlist for timing, and every other module is kept, so the pattern
module is synthesized once for all 4,096 instances. RAMs over 4,096 bits map to the ASAP7 fakeram
and fakeregfile macros (see the RAM section of `doc/design.rst`).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| 99th-percentile latency, last input word to end-event word, rate case with the extra hits on one layer, one bank (300 events) | under 6 us | 761 cycles, 2.11 us | `make test` (dv/top/tak_top rate_one_layer) |
| the same with the extra hits on two layers, one bank (300 events) | under 6 us | 735 cycles, 2.04 us | `make test` (rate_two_layers) |
| the same on the full build, roads over all eight banks, one layer (60 events, largest of 60) | under 6 us | 743 cycles, 2.06 us | `make test` (tak_top.full rate_one_layer_full) |
| the same on the full build, two layers (60 events, largest of 60) | under 6 us | 873 cycles, 2.42 us | `make test` (tak_top.full rate_two_layers_full) |
| s_hit backpressure in the four rate runs | none | none | `make test` |
| check-pattern finds every loaded pattern and none in the holes, all 4,096 addresses of the full build | every pattern | every pattern, 51 checks | `make test` (tak_top.full diag_check_full) |
| unsaturated fit parameters within 1 LSB of the NumPy fit (209,950 combinations) | 99.9% | 100.000%, largest error 0.937 LSB | `make test` (dv/unit/tak_fit post) |
| restored coordinates within 1 LSB (97,898 majority fits) | 99% | 99.61% | `make test` (dv/unit/tak_fit post) |
| fitter output against the C model, bit for bit | every bit | every bit of about 290,000 combinations | `make test` (dv/unit/tak_fit) |
| road readout rate of the bank and penc | 1 road per cycle | 1.000 | `make test` (dv/unit/tak_bank) |
| road warrior rate | 1 road per cycle | 1.000 items per cycle | `make test` (dv/unit/tak_rw) |
| comb cycles per rate-case road | 2 | 2.017 | `make test` (dv/unit/tak_comb rate_one_layer) |
| ingress hits per cycle on 64-hit events | 8 | 8.00 within an event, 7.64 overall | `make test` (dv/unit/tak_ingress throughput) |
| fitter combinations per cycle on rate-case roads | 2 | 1.999 within an event, 1.878 overall | `make test` (dv/unit/tak_fit rate) |
| dedup tracks in per cycle | 2 | 1.979 | `make test` (dv/unit/tak_dedup rate_long) |
| deliberate test bugs of dv/mutants/table.tsv caught (39 rows) | all, at most two waived | 37 killed, 2 waived as equivalent | `make mutants` |
| tak_fit alone at 1,500 ps, worst setup slack of the combination slots at the slow corner before placement | every stage under 1.5 ns | +152 ps (slot 0) and +183 ps (slot 1); 762,606 cells, 106,944 um2 | `make synth-fit` |
| the same, worst path of tak_fit, from the input cst_wr_en under the unit run's 40% port budget | no negative slack | -14 ps | `make synth-fit` |
| full design, worst setup slack at 2,778 ps | no negative slack | not measured, see `doc/known_issues.rst` | `make synth` |
| wall time of `make ci` on 8 cores | 30 minutes | 1,740 s (29 minutes), one run failing and listed | `make ci` |

Layout (`make pnr`) does not exist yet.

## Known issues

See `doc/known_issues.rst`.
