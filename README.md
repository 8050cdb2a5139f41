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
- Check-pattern and spy buffers are specified but not yet built.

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
make lint    # Verilator -Wall and slang on every shipped build
make elab    # Yosys: no latch, combinational loop, undriven or multiply driven net
make test    # model self-test, unit and top-level tests
```

Builds go to `build/` unless `BUILD_DIR` is given. A single unit test runs with
`make test-unit UNIT=<name>`.

## Measured results

No figures have been measured yet. Each figure entered here will name the make target that
produced it.

## Known issues

See `doc/known_issues.rst`.
