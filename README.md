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

 s_axil (AXI4-Lite), s_load (64-bit AXI4-Stream) --> csr: registers, counters, loading --> irq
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

The tools are Verilator 5, slang, Yosys with `read_slang`, Python 3 with NumPy, and gcc.

```
make lint      # Verilator -Wall and slang on every shipped build
make elab      # Yosys: no latch, combinational loop, undriven or multiply driven net
make test      # model self-test, unit tests and top-level tests
make mutants   # the deliberate test bugs of dv/mutants/table.tsv, each on a copy of the tree
make ci        # all four, the command that CI runs
make formal    # bounded proof of context swap and kill at 16 patterns (outside CI)
```

The shipped builds are `rtl/tak_full.f` (8 banks of 512 patterns), `rtl/tak_one.f` (one bank of
512) and `rtl/tak_formal.f` (one bank of 16). Top-level tests run on the one-bank build. Builds go
to `build/` unless `BUILD_DIR` is given. A single unit test runs with `make test-unit UNIT=<name>`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| 99th-percentile latency, last input word to end-event word, rate case with the extra hits on one layer (300 events) | under 6 us | 761 cycles, 2.11 us | `make test` (dv/top/tak_top rate_one_layer) |
| the same with the extra hits on two layers (300 events) | under 6 us | 735 cycles, 2.04 us | `make test` (rate_two_layers) |
| s_hit backpressure in both rate runs | none | none | `make test` |
| unsaturated fit parameters within 1 LSB of the NumPy fit (209,950 combinations) | 99.9% | 100.000%, largest error 0.937 LSB | `make test` (dv/unit/tak_fit post) |
| restored coordinates within 1 LSB (97,898 majority fits) | 99% | 99.61% | `make test` (dv/unit/tak_fit post) |
| fitter output against the C model, bit for bit | every bit | every bit of about 290,000 combinations | `make test` (dv/unit/tak_fit) |
| road readout rate of the bank and penc | 1 road per cycle | 1.000 | `make test` (dv/unit/tak_bank) |
| road warrior rate | 1 road per cycle | 1.000 items per cycle | `make test` (dv/unit/tak_rw) |
| comb cycles per rate-case road | 2 | 2.017 | `make test` (dv/unit/tak_comb rate_one_layer) |
| ingress hits per cycle on 64-hit events | 8 | 8.00 within an event, 7.64 overall | `make test` (dv/unit/tak_ingress throughput) |
| fitter combinations per cycle on rate-case roads | 2 | 1.999 within an event, 1.878 overall | `make test` (dv/unit/tak_fit rate) |
| dedup tracks in per cycle | 2 | 1.979 | `make test` (dv/unit/tak_dedup rate_long) |
| deliberate test bugs of dv/mutants/table.tsv caught | 30, at most two waived | 28 killed, 2 waived as equivalent | `make mutants` |

Timing, area and layout have not been measured: `make synth` and `make pnr` do not exist yet.

## Known issues

See `doc/known_issues.rst`.
