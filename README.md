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
`doc/design.rst`, and the design review in `doc/design_review.rst`.

## Repository layout

| Folder | Content |
|---|---|
| `rtl/` | Verilog-2005 RTL, one module per file, `rtl/lib/` RAM and FIFO wrappers, `.f` file lists per build |
| `dv/` | testbenches (`top/`, `unit/`), bound assertion checkers (`check/`), proofs (`formal/`), gate-level scripts and testbenches (`gls/`), C reference model (`model/`), toy detector (`toy/`), test inputs (`tests/`), mutant tooling (`mutants/`) |
| `doc/` | specification, design, design review, release notes and known issues (reStructuredText) |
| `sw/` | `tak_regs.h`, register and word formats for software |
| `syn/` | synthesis and layout configuration |

## Release candidate

This tree is the candidate for release 1.0. It is not released yet, because sign-off is open and
some targets are missed. The ID register already reads release 1.0 (0x5441_4B10), ahead of the
release. Most of what is open concerns the layouts:

- Three pieces of RTL have no routed layout (tak_dedup, the rest of tak_comb and the rest of the
  product front end), and three are in no partition (the top of
  tak_bank, the logic of tak_fit around its sub-units and the glue of tak_top).
- The ingress layout has negative setup slack, and the group tile was laid out under an older SDC.
- spy, fitfront and hitlayer end under the 20 ps hold margin at BC, though not negative.
- The csrload and ingress layouts, and their netlist checks, are older than the last changes to
  their RTL.
- No partition holds 512 patterns, where the requirements ask that `make pnr` use 512.
- `make pnr` times the reset paths at sign-off now, but every layout in the table that has a reset
  was made before that.

Beside these, the fitter's row accumulators are 37 bits wide against the 42 bits of the
requirements, the mutant rows of tak_bank and tak_top run outside CI, and the closing CI run took
175.8 core-minutes of CPU against our budget of 150. `doc/release.rst` lists
every miss.

The synthesized one-bank netlist leaves reset from X with every control output known (`make gls`),
but its top-level test did not build within the memory cap in the last run. The whole design has
+429 ps at 2,778 ps before placement, and the fitter meets the 1.5 ns stage rule before placement
with +183 ps (`make synth`). The four proofs of bank and penc close the step between matching and
readout (`make formal`). One run of `make test` and `make ci` fails, run_resume_at, where the
reference model forgets the expected tag earlier than the block, and either outcome meets the
specification (see `doc/known_issues.rst`). No data corruption or hang is known. The targets of
the requirements stand beside the measured figures in `doc/release.rst`. The candidate brings
these changes:

- The road readout no longer closes a loop through every leaf encoder. Each bank keeps its two
  lowest unread roads in registers, and tak_penc picks among the eight bank heads, which is the
  one loop left across the array.
- The layer taps of the spy name every word by the event that was current when it was popped, so
  the failing event is found on every tap after a bad-tag word or a lost tlast.
- A late word dropped in the cycle an event starts is counted in that event, and layers 6 and 7
  drop the late words of every 6-layer event that ended in a row without their tlast, kept apart
  from the late words of a timeout cut, which are counted.
- The timeout expires only in a cycle in which no unfinished layer pops or holds a word, so it
  never cuts buffered words.
- A layer closed by the timeout starts an event on a word behind its cut tag, as any layer does,
  and only late words of the cut and 6-layer leftovers are kept from starting one.
- The SIZES register and the release number in ID.
- Proofs of the FIFOs, the fitter's credits, the pattern, the leaf encoder and the readout of bank
  and penc, and code and functional coverage, in CI, and 170 mutant rows over every RTL file but
  the two register-file wrappers, most of them in CI.
- `make synth` synthesizes and times the whole design, with repeated modules linked as parts (16
  minutes for the parts on three jobs in the last run, 15 of them for the fitter, whose own
  synthesis took 69 minutes with the track FIFO in flops).
- The track FIFO of the fitter sits in two banks of register files with prefetch registers
  (12 macros and 8,418 cells instead of 114,846 cells of flops), and each multiplier row of the
  fitter takes its own copy of the hit coordinate.
- tlast of m_track and m_mon is reset, so every control output is known after reset.
- A proof that the fired flops hold the matching rule's set at every leaf load, and SymbiYosys
  miters at reduced sizes for three mutant rows that are equivalent to the product (m49, m50
  and m80).
- Layout of partitions with port delays on the clock of a register of the partition, a netlist
  check with a simulation fallback, `make gls` and the reset testbench from unknown state.
- The trailer count TRACKS saturates at 0xFFFF instead of wrapping, IDLE_DROPS counts a word
  dropped in the cycle a flush takes effect, and a counter clear also clears the drops still on
  their way to the counter. stress_tracks, reset_first_flush and reset_first_flush_clear,
  written from the specification, found all three.
- Synthesis keeps every synchronous reset as the last gate ahead of its flop, so the netlist
  leaves reset from X in simulation as it does in silicon.
- Each hit place of the fitter's product front end is a module of its own (tak_fit_prod_hit),
  which can be laid out alone and meets the 1.5 ns stage rule before placement. eqy proves the
  front end equivalent to the one before the change (`make formal-fitsplit`, outside CI).
- Seven of the eight waived mutant rows are proved equivalent by eqy, Yosys and SymbiYosys, and
  the eighth left the table with its line.

## Build and test

The tools are Verilator 5.052 or later, slang, Yosys with `read_slang`, SymbiYosys with the yices,
bitwuzla and boolector solvers, eqy, Verible, Icarus Verilog, Python 3 with NumPy, gcc and ccache.
Synthesis and layout use the OpenROAD flow scripts (`$FLOW_HOME`) with the ASAP7
platform and OpenSTA.

```
make lint          # Verilator -Wall and slang on every shipped build
make elab          # Yosys: no latch, combinational loop, undriven or multiply driven net
make test          # model self-test, reset from X, unit tests and top-level tests on the one-bank and full builds
make reset-x       # reset from X on the RTL of the one-bank and formal builds in Icarus
make coverage      # the one-bank tests with line, branch and functional coverage, 90% per unit or fail
make formal        # unbounded proofs of the FIFOs, credits, pattern, leaf, fired set and readout, bank BMC at depth 18
make mutants       # the deliberate test bugs of dv/mutants/table.tsv, each on a copy of the tree
make mutants-eqy   # eqy, Yosys and SymbiYosys proofs of the rows of dv/mutants/equivalent (also run by mutants and ci)
make mutants-check # every mutant row reads its old text at its line (also run by mutants and ci)
make ci            # lint, elab, model self-test, formal, reset from X, the mutant table check, one-bank
                   # tests with coverage and the CI share of the mutants in one pool of jobs, the command that CI runs
make test-full     # the full-build top-level runs (outside CI)
make rate-full     # both rate cases on the full build, 1,000 events each (outside CI)
make test-selftest # the bank self-test runs on the one-bank build, which wait for the self-test RTL (outside CI)
make test-selftest-full  # the same runs on the full build (outside CI)
make formal-deep   # deeper bank BMC and its covers (outside CI, hours)
make formal-fitsplit  # eqy: tak_fit_prod against the tree before its hit places became modules (outside CI)
make formal-fitsplit-planted  # the same proof against a copy with a planted bug, which it must reject (outside CI)
make synth         # full-size synthesis for ASAP7 and OpenSTA at the slow corner (outside CI)
make synth-fit     # tak_fit alone with a 1,500 ps clock (outside CI)
make synth-fit-chip  # the netlist of synth-fit timed at the chip clock (outside CI)
make pnr PART=x    # layout of one partition of syn/config.mk, see Layouts below (outside CI)
make netlist-check PART=x  # routed netlist against the RTL by ABC dprove (outside CI)
make netlist-sim PART=x    # routed netlist beside the RTL in Icarus on random inputs (outside CI)
make gls           # one-bank netlist under tb_tak_top and the reset testbench (outside CI)
```

The shipped builds are `rtl/tak_full.f` (8 banks of 512 patterns), `rtl/tak_one.f` (one bank of
512) and `rtl/tak_formal.f` (one bank of 16). Most top-level runs use the one-bank build, listed in
`dv/top/tak_top/runs`, and the runs in `dv/top/tak_top/runs.full` use the full build. The runner
(`dv/run_tests.py`) compiles each testbench once per build through ccache and runs every run side
by side on `nproc` slots (`JOBS` overrides the count), printing the CPU time of every job and the
total. Builds go to `build/` unless `BUILD_DIR` is given. A single unit test runs with
`make test-unit UNIT=<name>`.

CI runs `.ci/run`, which calls `make ci`. Before that it installs make, gcc, g++, ccache, Icarus
Verilog and NumPy (python3-numpy) from Debian where they are missing. The other tools are not
installed, because Debian has no package of them that works here (its Verilator 5.032 rejects the
cycle delay ranges of the assertion checkers and its Yosys has no `read_slang`). `.ci/run` checks
that they are on the machine, and that Verilator is 5.052 or later, and fails naming the first
one that is not.

The closing run, on a clean clone with an empty HOME, passed in 32 min 10 s on 8 slots and took
175.8 core-minutes of CPU, over our budget of 150 core-minutes (see `doc/known_issues.rst`). Most
of it is compilation: 3,743 s for the testbenches and 3,052 s for the mutant builds. To keep CI
within its two hours on a machine of two cores, three things are left to targets outside CI, each
with its last result below: the full-build runs (`make test-full`, 31.4 core-minutes and 24 min
39 s on two slots in its last run, most of it the full-build compile, nine runs passed on the RTL of
this tree), the mutant rows on the tak_bank and tak_top testbenches (`make mutants`, minutes of CPU per
row), and the deep proofs (`make formal-deep`). In CI the readout of eight banks runs only in the
bank unit test, with 32 patterns per bank.

The proof that moving the hit places of the fitter's product front end into tak_fit_prod_hit left
tak_fit_prod unchanged (`make formal-fitsplit`) stays outside CI as well, because it takes the front
end from before that change out of git, which a shallow clone does not hold. eqy compares the two at
the product's 16 hits per buffer as one design, cut at every net that both sides name, and in its
last run it proved all 203 partitions (200 by Yosys sat, the multipliers and the store's read ports
by yices) in 423 s on two jobs with a sampled peak of 1.53 GB, so it was not split further by hit
place. `make formal-fitsplit-planted` runs the same proof on a copy whose tak_fit_prod_hit
sign-extends the low half of the constant (dv/formal/tak_fit_prod_split/planted.tsv). It was
rejected in 673 s with a counterexample in f4_low_reg.

`make synth` synthesizes hierarchically. Repeated modules (the bank slice with its 16 bank groups,
the ingress port, the hit-buffer layer and the fetch unit, eight of each), the fitter, comb, dedup,
rw and spy are synthesized once each as parts of their own, side by side, and black-boxed in the
design above them (syn/parts.mk). OpenSTA times each part alone and then the top with a timing model of each
part (see Synthesis and layout in `doc/design.rst`). The fitter runs at 1,500 ps, the rest at
2,778 ps. RAMs over 4,096 bits map to the ASAP7 fakeram and fakeregfile macros. The whole block
is several million cells (4,096 patterns and a fitter of 614,187 cells), which cannot be placed
and routed here, so `make pnr` lays out partitions of under about 60,000 cells.

`make gls` simulates the synthesized netlist of the one-bank build. It first brings the netlists of
`make synth SYNTH_BUILD=one` up to date in `build/synth_one`, where only the top differs from the
full build, and `dv/gls/link.py` writes each part netlist to a file of its own under
`build/gls/netlist`, dropping the parameters that the top keeps on a linked instance. Every
combinational cell becomes an assign of the function in its ASAP7 Verilog model, so an AO21x1 on
nets a, b and c driving y becomes `assign y = ((a & b) | c);`. Flops and macros stay instances. The
library writes these cells with gate primitives, whose X values the operators give too. On tak_rw
this cut Verilator from 1.5 to 0.7 GB and the Icarus compile from 857 to 588 MB. Then
`dv/gls/run.sh` runs two steps:

- tb_tak_top, built with `-DTAK_GLS` in Verilator, runs diag_version. Its events are checked
  against the C model as in the RTL run, and the ID and SIZES reads must give 0x5441_4B10 and
  0x1001_0008. Verilator cannot read the UDP tables of the library's flop, so
  `dv/gls/tak_gls_dff.v` stands in for it. Each linked part is verilated alone with
  `--lib-create` into a library and a wrapper module, inner parts first, and the top is built on
  the wrappers. A repeated part is then compiled once, and no Verilator process holds more than
  one part. The fitter's multiplier array (tak_fit.u_prod, 476,014 of the fitter's 638,763 cells
  before the hit places became modules) is split into a part of its own for the same reason. A
  part is built again only when its netlist or its command changes. Verilator's own
  `--hierarchical` does not help here, because its first process parses every netlist.
- The reset testbench `dv/gls/tb_reset_x.v` runs in Icarus with the library's own flop model, so
  every flop and RAM word starts at X. Icarus has no separate compilation and reads the whole
  netlist at once. Icarus has no DPI, so `dv/gls/reset_x_traffic.c` drives the C model with the
  testbench's loads, hits and register writes ahead of the run and writes the stimulus and the
  expected words to files. After the reset the testbench loads two patterns and their tables, sends
  17 events in five bursts under two commits, flushes while a burst is on its way out, offers a
  third pattern while run is set (s_load_tready must stay low until run clears) and runs
  check-pattern over it. Every control output must be 0 or 1 on every cycle, and every word on
  m_track and m_mon must equal the model's, except that inside the flush window a port may stop
  after any prefix and close its open frame with the word that Flush in the interface specification
  gives. The counters, STICKY, COMMIT and ACT_MODE0 are compared with the model after three of the
  bursts. Each reset length in `GLS_RESET_CYCLES` is a run of its own.

A cell or macro without a model fails the step, and so does a netlist without flops. To show that
the run fails where it should, `dv/gls/plant.py` copies the part netlists with one deliberate test
fault, and `dv/gls/run.sh` was run on three such copies of the one-bank netlists. With every flop
removed, link.py stopped with "the netlist has no flops". With one cell of the bank group renamed to
NAND2x9_ASAP7_75t_R, which has no model, the Verilator build of that block stopped on the missing
module. The reset step was not run on that copy, so the same check on the Icarus log was not shown.
With m_track_tvalid driven X for one period at the 701st rising edge after reset, the reset
testbench failed there ("m_track_tvalid = 0000000x at cycle 700"), after 657 s.

Each step is stopped, and fails, when less than `GLS_RESERVE_GB` (2) of memory is left on the
machine, and no process may take more than `GLS_PROCESS_GB` (6) of address space. The top-level
build has a cap of its own, `GLS_TB_GB` (8), because gcc needs more for the initial block of
tb_tak_top. In the last run it reached 7.5 GB there and ran out of address space under that cap. On
the whole netlist the part builds took 3.1 GB at most and Icarus needed 9.4 GB, so the reset step
needs `GLS_PROCESS_GB=12`. The other settings are these:

| Variable | Default | Use |
|---|---|---|
| `GLS_STEPS` | `test reset_x` | steps to run |
| `GLS_TEST` | `diag_version` | test of tb_tak_top in the test step |
| `GLS_SEED` | 98 | seed of that test |
| `GLS_RTL` | none | parts that run as RTL instead of their netlist |
| `GLS_BLOCKS` | every linked part with a netlist | parts verilated alone, inner parts first (empty for one Verilator model) |
| `GLS_SPLIT` | `tak_fit.u_prod` | instances given a file and part of their own |
| `GLS_ASSIGN` | 1 | 0 keeps the library's cell modules |
| `GLS_JOBS` | 3 | compile jobs |
| `GLS_RESET_CYCLES` | 1 | reset lengths of the reset step, in cycles, one run each |

A new fitter netlist comes in without synthesizing the rest again. After `make synth-fit` (or
`make synth`) has written it to `build/synth`, `make gls SYNTH_FROM=build/synth` copies every
linked part whose netlist there is newer than ours. The top is never copied, because its netlist
differs per build. The other parts read every RTL file, so a changed fitter makes the flow
synthesize them again, which took under 5 minutes each here.

## Measured results

The Target column gives the figure of the Tacking-AM requirements. A target marked (design budget)
is the design's own, from Rate budget in `doc/design.rst` or set for a test, and one marked (our
budget) is a limit we set for our tools. Met says whether the target holds on this tree. A figure
whose run came before a later change of the RTL it measures is marked "not measured on this tree"
and follows only for reference.

| Figure | Target | Measured | Met | Make target |
|---|---|---|---|---|
| 99th-percentile latency, last input word to end-event word, rate case with the extra hits on one layer, one bank (300 events) | under 6 us | 808 cycles, 2.24 us | yes | `make test`, `make ci` (dv/top/tak_top rate_one_layer) |
| the same with the extra hits on two layers, one bank (300 events) | under 6 us | 760 cycles, 2.11 us | yes | `make test`, `make ci` (rate_two_layers) |
| the same on the full build, roads over all eight banks, one layer (1,000 events) | under 6 us | 881 cycles, 2.45 us (largest 1,313 cycles) | yes | `make rate-full` |
| the same on the full build, two layers (1,000 events) | under 6 us | 902 cycles, 2.51 us (largest 1,243 cycles) | yes | `make rate-full` |
| the same on the full build, 60 events each, largest of 60 | under 6 us | 786 cycles, 2.18 us (one layer), and 1,070 cycles, 2.97 us (two layers) | yes | `make test-full` (rate_one_layer_full, rate_two_layers_full) |
| s_hit backpressure in the rate runs | none | none | yes | `make test`, `make test-full`, `make rate-full` |
| check-pattern finds every loaded pattern and none in the holes, all 4,096 addresses of the full build | every pattern | every pattern, 51 checks | yes | `make test-full` (tak_top.full diag_check_full) |
| unsaturated fit parameters within 1 LSB of the NumPy fit (1,069,272 parameters) | 99.9%, none beyond 4 LSB | 100.000%, largest error 0.937 LSB | yes | `make ci` (dv/unit/tak_fit post) |
| restored coordinates within 1 LSB (102,071 majority fits) | 99% | 99.59% | yes | `make ci` (dv/unit/tak_fit post) |
| fitter output against the C model, bit for bit | every bit (design budget) | every bit | yes | `make ci` (dv/unit/tak_fit) |
| road readout rate of the bank and penc (one bank of 512, two of 512, eight of 32) | 1 road per cycle | 1.000 | yes | `make ci` (dv/unit/tak_bank) |
| road warrior rate | 1 road per cycle (design budget) | 1.000 items per cycle | yes | `make ci` (dv/unit/tak_rw) |
| comb cycles per rate-case road | 2 (design budget) | 2.017 | no | `make ci` (dv/unit/tak_comb rate_one_layer) |
| ingress hits per cycle on 64-hit events | 8 | 8.00 within an event, 7.64 overall | no | `make ci` (dv/unit/tak_ingress throughput) |
| fitted candidates per cycle on rate-case roads | 1 per cycle | 1.878 overall | yes | `make ci` (dv/unit/tak_fit rate) |
| fitter combinations per cycle within an event, on rate-case roads | 2 (design budget) | 1.999 | no | `make ci` (dv/unit/tak_fit rate) |
| dedup tracks in per cycle | 2 (design budget) | 1.979 on 40 events sent back to back | no | `make test-unit UNIT=tak_dedup` (rate_long) |
| random test events on one bank, against the model bit for bit | bit for bit, over 2,000 events (design budget) | 2,000 (four seeds), with timeout cuts, flushes, skipped layers, foreign tags and commits | yes | `make ci` (random, random_seed2, random_seed3, random_long) |
| line and branch coverage per unit and for the design | 90% and 90% | 100% and 100% (2,196 lines and 1,001 branches, 23 points waived), 127 of 127 functional bins | yes | `make coverage`, `make ci` |
| proofs | context swap and kill proved | FIFOs (the track FIFO in its banks too), credits, pattern and leaf proved unbounded. The fired set at every leaf load of either context is proved equal to the matching rule's set for the hits since its init (tak_bank and tak_penc at 16 patterns, k-induction). Readout of bank and penc (both contexts, checks, flush, reset) proved unbounded with the pattern group abstracted to what the other three proofs give. Whole bank with patterns bounded at depth 18. Together, at 16 patterns in one group and under the assumed ingress, check and load-port behaviour, each event's roads are exactly the qualifying patterns, each reported once, in ascending order | yes | `make formal`, `make ci` |
| deliberate test bugs (170 rows) | every row killed or proved equivalent by eqy or mcy, at most two waived | 154 killed, 16 proved equivalent (7 by eqy, 4 by Yosys equiv scripts, 5 by SymbiYosys miters), none waived and none surviving. m102 is killed by tak_ingress/tags, which compares the expected tag with its model while an event is open. m167 is the same fault as m113. Five rows were run again on their drawn lines, the rest keep their earlier results | no | `make mutants`, `make mutants-eqy`, `make ci` |
| tak_fit at the chip clock of 2,778 ps, its netlist from `make synth` (the fitter part, as `make synth-fit` makes it), worst setup slack at the slow corner before placement | no negative slack | +296 ps (a port-to-port path under the 40% budgets of the unit run), +2,060 ps in the partial-product stage, +1,461 ps in the combination slots | yes | `make synth-fit-chip` |
| tak_fit alone at 1,500 ps, the fitter's stage rule, worst setup slack at the slow corner before placement | every stage under 1.5 ns | +183 ps (slot 0, stage 16 to 17), +203 ps (slot 1), +782 ps in the partial-product stage and +226 ps in the product sums, now that each hit place is a module of its own (it missed by 77 ps with the hit places in one module, see `doc/known_issues.rst`). 614,187 cells, 54 macros, 92,042 um2 | yes | `make synth` (its tak_fit part, the run of `make synth-fit`) |
| tak_bank_group alone at 2,778 ps, slow corner before placement | no negative slack, and 700 ps on paths across the array (design budget) | +1,219 ps (from the leaf_load port), +1,480 ps register to register. 28,112 cells, 4,315 um2 | yes | `make synth SYNTH_TOP=tak_bank_group` |
| tak_penc alone at 2,778 ps, slow corner before placement | no negative slack | +277 ps under the 40% port budgets (was -13 ps before the per-bank readout). 3,438 cells, 466 um2 | yes | `make synth SYNTH_TOP=tak_penc` |
| tak_bank_slice alone at 2,778 ps with its 16 groups linked as black boxes, slow corner before placement | no negative slack, and 700 ps on paths across the array (design budget) | +1,443 ps from the head_take port to the head registers, +1,994 ps register to register (group candidates through the pick of 16 groups to leaf_take), +2,642 ps from the bank stage to the group inputs. 450,499 cells with the groups, 69,166 um2 | yes | `make synth SYNTH_TOP=tak_bank_slice SYNTH_PARTS="tak_bank_group tak_bank_slice" SYNTH_BLACKBOXES=tak_bank_group SYNTH_MINIMUM_KEEP_SIZE=` |
| tak_ssmap alone at 2,778 ps, slow corner before placement | no negative slack | +953 ps from the mt_wr_addr port to the module-table valid flops, +1,792 ps register to register. 34,462 cells and 16 macros, 9,029 um2 | yes | `make synth SYNTH_TOP=tak_ssmap` |
| tak_hitbuf alone at 2,778 ps, slow corner before placement | no negative slack | +590 ps register to register, from the bucket register of a layer to the write mask of its head RAM through an unbuffered fan-out of 77 loads. 67,569 cells and 96 macros, 35,181 um2 | yes | `make synth SYNTH_TOP=tak_hitbuf` |
| tak_rw alone at 2,778 ps, slow corner before placement | no negative slack | +1,187 ps from the pat_wr_en port to the pattern RAM address, +1,771 ps register to register. 87,866 cells and 8 macros, 38,794 um2 | not measured on this tree | `make synth SYNTH_TOP=tak_rw` |
| tak_mon alone at 2,778 ps, slow corner before placement | no negative slack | +287 ps from the dp_flush port to the rm_ready port, through both port budgets, +2,385 ps register to register. 272 cells, 41 um2 | not measured on this tree | `make synth SYNTH_TOP=tak_mon` |
| tak_comb alone at 2,778 ps, slow corner before placement | no negative slack | -32 ps from the hb_hit_rd_data port to the hb_hit_rd_page port (the chain walk of a fetch unit), through both port budgets, +1,087 ps register to register. Timed in place only by hand (see `doc/known_issues.rst`). 87,707 cells and 4 macros, 12,579 um2 | no | `make synth SYNTH_TOP=tak_comb` |
| tak_dedup alone at 2,778 ps, slow corner before placement | no negative slack | +222 ps from the dp_flush port to the fd_ready port, through both port budgets, +1,507 ps register to register. 49,049 cells and 12 macros, 7,687 um2 | not measured on this tree | `make synth SYNTH_TOP=tak_dedup` |
| tak_csr alone at 2,778 ps, with check-pattern, slow corner before placement | no negative slack | +451 ps from the dp_idle port to the load_allow port, through both port budgets, +1,961 ps register to register (CHECK_RESULT, from the result FIFO read pointer through its 256 to 1 mux to the read data register). 26,586 cells, 3,660 um2 | not measured on this tree | `make synth SYNTH_TOP=tak_csr` |
| tak_load alone at 2,778 ps, slow corner before placement | no negative slack | +505 ps from the allow port to the s_load_tready port, through both port budgets, +2,258 ps register to register. 1,164 cells, 211 um2 | yes | `make synth SYNTH_TOP=tak_load` |
| tak_spy alone at 2,778 ps, slow corner before placement | no negative slack | +1,206 ps from the tap_sel port to the chip enable of the m_track tap RAM, +2,029 ps register to register. 20,103 cells and 14 macros, 12,789 um2 | yes | `make synth SYNTH_TOP=tak_spy` |
| tak_ingress alone at 2,778 ps, slow corner before placement | no negative slack | -235 ps from the run port under the 40% input budget that the SDC gave run then (41 levels to the newest-tag register, see `doc/known_issues.rst`, and the SDC now gives run, flush_busy and dp_flush 20%). Register to register it was timed only by hand (see `doc/known_issues.rst`). 18,364 cells and 32 register-file macros, 11,214 um2 | not measured on this tree | `make synth SYNTH_TOP=tak_ingress` |
| full design at 2,778 ps, worst setup slack at the slow corner before placement, data pins only | no negative slack | +429 ps in the top's run (u_csr flush state to the newest tag of u_ingress, 30 logic levels), no failing endpoint. 4,625,985 cells, 236 macros, 779,197 um2 | yes | `make synth` |
| the same, paths across the pattern array | no negative slack, 700 ps on paths across the array | none under 700 ps: +1,505 ps in tak_bank (top's run), +1,909 ps in the slice, +1,641 ps in the group, +2,179 ps on the readout loop into head_take | yes | `make synth` |
| the same, run time and memory on 8 shared cores beside a layout | none in the requirements, 3 hours and 20 GB (our budget) | 59:40 wall on two jobs (`SYNTH_JOBS=2`) for every part, of which the fitter's synthesis took 53:45 at 2.5 GB, the largest process, the top's 5:34 and the fitter's timing 3:02 | yes | `make synth` |
| one-bank netlist for the gate-level runs | none in the requirements | 1,468,854 cells, 189,367 flops, 236 macros. Every linked part copied from the `make synth` run and the top synthesized again in 240 s | no target | `make gls SYNTH_FROM=build/synth` |
| reset from X on the RTL in Icarus, the one-bank and formal builds, every control output 0 or 1 on every cycle for 1,000 cycles after a reset of 1 cycle and after one of 16 cycles | no X | no X in the four runs. In each, the same 82 m_track and 51 m_mon words as the C model gives, the flush cut m_track after 4 of its 54 words and m_mon after 9 of 18, the ID read accepted in the first cycle after reset, and SIZES and BUILD as specified. 65 s of wall time for the four | yes | `make reset-x` (also in `make test` and `make ci`) |
| one-bank netlist under tb_tak_top (diag_version) in Verilator, events against the C model, one read of ID and SIZES | the test passes, ID 0x5441_4B10, SIZES 0x1001_0008 | not met on this netlist: the build of the top stopped after 1,081 s, out of memory under `GLS_TB_GB=8` (gcc at 7.5 GB on the initial block of tb_tak_top, which has grown with the CTRL-write runs). The part builds passed, 3.1 GB at most (Verilator on the multiplier array). A second build with `GLS_TB_GB=12` was stopped unfinished after 16 minutes, when the working time ran out | no | `make gls GLS_STEPS=test` |
| reset from X on the one-bank netlist in Icarus, every control output 0 or 1 on every cycle for 1,000 cycles after reset | no X | no X on the whole netlist after a one-cycle reset, ID read accepted in the first cycle after reset, and the same 82 m_track and 51 m_mon words, registers and flush cut (m_track after 4 of 54 words, m_mon after 9 of 18) as on the RTL. 701 s, 9.4 GB. A 16-cycle reset was not run on this netlist | yes | `make gls GLS_STEPS=reset_x GLS_PROCESS_GB=12` |
| the gate-level run on copies of the one-bank netlists, each with one deliberate test fault from `dv/gls/plant.py` | the run fails | fails with every flop removed (link.py) and with one cell that has no model (Verilator block build). Fails on m_track_tvalid driven X for one cycle (reset testbench, cycle 700, 657 s). The unknown cell was not run through Icarus | yes | `dv/gls/run.sh`, the script of `make gls`, on each copy |
| CPU time of the closing `.ci/run`, user plus system | 150 core-minutes (our budget) | 175.8 core-minutes (10,547 s), 32 min 10 s of wall time on 8 slots, on a clean clone with an empty HOME. Every job passed but the listed run_resume_at: lint, elab, model self-test, reset from X, formal, the mutant table check, the unit and one-bank top-level runs with coverage, and the mutant step with 115 rows killed and 16 proved equivalent of the 131 rows in CI's share, none waived or surviving | no | `make ci` (`.ci/run`) |

The runs marked "not measured on this tree" came before these changes of their RTL:

| Run | RTL changes since |
|---|---|
| `make synth SYNTH_TOP=tak_rw` | the road window as parameter `WINDOW` |
| `make synth SYNTH_TOP=tak_mon` | tlast of m_mon reset with tvalid |
| `make synth SYNTH_TOP=tak_dedup` | tlast of m_track reset with tvalid, TRACKS saturating at 0xFFFF |
| `make synth SYNTH_TOP=tak_csr` | the idle drops discarded for two cycles after a counter clear |
| `make synth SYNTH_TOP=tak_ingress` | a word behind the cut tag starting an event on a layer closed by the timeout, the idle drop of a word in the port's input register at a flush, and 20% of the period as input delay for run, flush_busy and dp_flush in the SDC |

Per unit, from the same `make synth` run, the worst slack is the worse of the top's run and the
own runs of the parts inside the unit:

| unit | cells | macros | area um2 | worst setup slack |
|---|---|---|---|---|
| tak_bank (8 slices of 16 groups) | 3,609,372 | 0 | 555,183 | +1,505 ps |
| tak_comb | 88,375 | 4 | 12,652 | +998 ps |
| tak_csr | 26,859 | 0 | 3,692 | +875 ps |
| tak_dedup | 47,261 | 12 | 7,516 | +875 ps |
| tak_fit (its own run at 1,500 ps) | 614,187 | 54 | 92,042 | +183 ps |
| tak_hitbuf | 69,831 | 96 | 35,280 | +586 ps |
| tak_ingress | 18,903 | 32 | 11,278 | +429 ps |
| tak_load | 1,270 | 0 | 222 | +1,205 ps |
| tak_mon | 324 | 0 | 46 | +1,354 ps |
| tak_penc | 3,656 | 0 | 482 | +1,606 ps |
| tak_rw | 88,282 | 8 | 38,841 | +1,272 ps |
| tak_spy | 20,697 | 14 | 12,824 | +1,528 ps |
| tak_ssmap | 36,368 | 16 | 9,083 | +1,496 ps |
| glue and ports of tak_top | 600 | 0 | 56 | +880 ps |

## Layouts

Each partition is laid out by `make pnr PART=<name>` at the chip clock of 2,778 ps, from the one
`syn/config.mk` and `syn/constraint.sdc`, with setup and hold timed at WC and BC on the routed
parasitics, and then checked against its RTL by `make netlist-check PART=<name>` (ABC dprove) or,
where dprove does not decide, by `make netlist-sim PART=<name>` (the routed netlist beside the RTL
in Icarus from unknown state, 20,000 random cycles). Slack is worst and total negative slack in ps.
Hold repair aims at a margin of 20 ps. Register to register gives the data delay of the longest
path at WC, from the launching clock pin to the capturing data pin, so it leaves out setup time and
clock skew. The fitter's stage rule is read off the period that path needs (period less slack),
which `make pnr` prints beside it and this table leaves out (1,373 ps for fitback). Sign-off
removes the exception that the flow keeps on the reset paths and times them with every other
path, and it fails on hold under the margin at BC. Both came after every layout of the table but
fitback, which has no reset.

| PART | contents | cells | macros | util | setup WC | setup BC | hold WC | hold BC | reg to reg | DRC | peak | netlist check |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| pencmon | tak_penc and tak_mon | 4,308 | 0 | 44.6% | +138/0 | +366/0 | +104/0 | +51/0 | 1,141 ps | 0 | 3.0 GB | equivalent (dprove) |
| fitback | the back half of one combination slot of the fitter, from its stage 15 registers to the slot's outputs | 37,552 | 0 | 41.0% | +171/0 | +906/0 | +61/0 | +29/0 | 1,346 ps | 0 | 11.9 GB | dprove undecided after 1,200 s; netlist-sim 0 mismatches |
| fitfront | stages 2 to 15 of one combination slot of the fitter | 29,916 | 7 | 43.2% | +377/0 | +1,057/0 | +66/0 | +16/0 | 1,361 ps | 0 | 10.2 GB | dprove undecided after 400 s; netlist-sim 0 mismatches |
| hitlayer | one layer of tak_hitbuf | 10,056 | 12 | 40.8% | +653/0 | +1,172/0 | +82/0 | +16/0 | 1,637 ps | 0 | 6.4 GB | equivalent (dprove) |
| fetch | one fetch unit of tak_comb | 4,647 | 0 | 42.4% | +20/0 | +308/0 | +91/0 | +45/0 | 968 ps | 0 | 3.5 GB | equivalent (dprove) |
| slice | tak_bank_slice at two groups of two patterns (16 groups of 32 in the product): bank stage, candidate queue and group pick | 4,424 | 0 | 42.0% | +1,451/0 | +1,573/0 | +58/0 | +32/0 | 897 ps | 0 | 4.4 GB | equivalent (dprove) |
| trkfifo | tak_fit_trkfifo, the fitter's track FIFO, 64 entries of 258 bits in two register-file banks | 10,084 | 12 | 42.2% | +688/0 | +1,189/0 | +94/0 | +20/0 | 1,079 ps | 0 | 7.1 GB | equivalent (dprove) |
| rw | tak_rw at a window of 4 roads (64 in the product) | 22,379 | 8 | 40.4% | +723/0 | +1,236/0 | +88/0 | +21/0 | 1,253 ps | 0 | 17.5 GB | equivalent (dprove) |
| hitrest | tak_hitbuf with its eight layers cut out as ports, a die sized for its 2,817 port bits | 6,358 | 0 | 1.3% | +233/0 | +393/0 | +69/0 | +32/0 | 362 ps | 0 | 23.2 GB | equivalent (dprove) |
| csrload | tak_csr with check-pattern and tak_load | 29,174 | 0 | 41.4% | +296/0 | +436/0 | +69/0 | +33/0 | 1,386 ps | 0 | 10.2 GB | equivalent (dprove, 198 s) |
| ssmap | tak_ssmap | 36,870 | 16 | 41.1% | +596/0 | +1,136/0 | +59/0 | +28/0 | 992 ps | 0 | 14.9 GB | equivalent (dprove, 68 s) |
| fitprodhit | one hit place of the fitter's product front end (tak_fit_prod_hit): column select, row copies of the coordinate, 16 partial products and the eight row sums | 22,181 | 0 | 41.8% | +430/0 | +1,079/0 | +101/0 | +50/0 | 1,356 ps | 0 | 7.3 GB | dprove undecided after 838 s; netlist-sim 0 mismatches |
| spy | tak_spy | 25,330 | 14 | 41.2% | +948/0 | +1,312/0 | +83/0 | +7/0 | 1,114 ps | 0 | 14.5 GB | equivalent (dprove, 94 s) |
| group | tak_bank_group, 32 patterns (the tile of the bank, 128 per build) | 29,871 | 0 | 42% | +964 | not timed | not timed | +51 | not timed | 0 | 11.1 GB | equivalent (dprove, 27 s) |
| ingress | tak_ingress | 26,204 | 32 | 42.0% | -245/-1,591 | +275/0 | +99/0 | +31/0 | 2,154 ps | 0 | 13.8 GB | dprove undecided after 254 s; netlist-sim 0 mismatches |

The group tile was laid out in an earlier run, under the SDC of that time, which put the port
delays on the ideal clock edge, and was timed at WC for setup and BC for hold only. pencmon,
fitfront and hitlayer were laid out before the SDC gave run, flush_busy and dp_flush 20% of the
period as input delay, so their figures hold those inputs to 40%. The ingress row is its first
attempt, whose negative setup slack comes from those three inputs under the 40% budget. The second
attempt, with 20%, stopped in global routing, where detailed placement could not place four
repeaters. Both attempts are in `doc/known_issues.rst`. The slice and rw run at reduced sizes,
whose compare and pick networks are much smaller than in the product.

Every layout but fitprodhit and spy was synthesized before synthesis kept each synchronous reset
as the last gate ahead of its flop. fitprodhit was laid out with the first version of that map,
whose gates ABC did not see, and spy with the final one (see Synthesis and layout in
`doc/design.rst`). Some layouts are also older than a change to their own RTL:

| PART | RTL changes after the layout |
|---|---|
| pencmon | possibly the reset of tlast in tak_mon, because pencmon was first laid out before that change and the sources of the run in the table were not recorded |
| csrload | the IDLE_DROPS fix of tak_csr, which discards the idle drops still on their way for two cycles after a counter clear, so the netlist check compared the RTL before it |
| ingress | the IDLE_DROPS fixes of tak_ingress_port (a word in the input register when a flush takes effect) and tak_ingress, and the port's judging of each word with run as it was when the port took it, so the netlist simulation ran against the RTL before them |
| rw | none, it was laid out at `WINDOW=4` with the road-window parameter |
| fitprodhit | none, it is the hit place that the cut of the product front end made a module |
| the others | none |

The dedup layout (46,347 cells after synthesis, 12 macros, 40% utilization) has not routed yet.
Two runs were stopped by hand in detail routing when the time ran out, both in its second
iteration, one with 4,987 violations left and 16.5 GB in use, the other at 10% of it, with 14,765
violations left by the first iteration and 15.8 GB in use, after 1 h 45 min. The rest of tak_comb (combrest) and the rest of the
product front end with its hit places cut out (fitprodrest, defined at 2 of its 16 hits per
buffer, 60,648 cells after synthesis) are in no routed layout either. The first attempt at
combrest ran out of the machine's memory in detail routing (see `doc/known_issues.rst`), and
fitprodrest has not been started, because one layout runs at a time. No partition
holds the top of tak_bank (context records, the top stage of the fan-out tree and the end marker),
the logic of tak_fit around its product front end, slots and track FIFO (credits, stage registers
and three delay lines) or the glue of tak_top, so these are in no layout either, and neither are
the wires between partitions.

## Known issues

See `doc/known_issues.rst`.
