Tacking-AM release candidate
============================

Tacking-AM matches the silicon hits of each event against 4,096 patterns of an 8-layer
associative memory and fits every hit combination of the matched roads with a linearized
fixed-point fitter, event after event, on one 360 MHz clock in ASAP7. This tree is a release
candidate, and its ID register reads 0x5441_4B10. It contains every unit and run-time mode that the
Tacking-AM requirements list, with two event contexts, check-pattern, the spy buffers and the
counters, along with the C reference model, the testbenches, the proofs and the mutant table. One
run of ``make test`` and ``make ci`` fails, run_resume_at, where the reference model forgets the
expected tag earlier than the block and either outcome meets the specification. No data corruption
or hang is known. It is not a release yet, because sign-off is open and some targets are missed.
Three pieces of RTL have no routed layout and three are in no partition, the ingress layout has
negative setup slack, three layouts end under the hold margin, two or three are older than their
RTL, no layout holds 512 patterns and none with a reset has its reset paths timed. What is not met, below, lists every miss.

Targets and figures
-------------------

Every target below is a figure of the Tacking-AM requirements (the block description, Use cases and
Verification and sign-off), except the CPU budget of CI, which is ours. The figure beside it is the
latest measured on this tree, by the make target given. Where the last measurement came before a
change to what it measures, the figure is given as not measured on this tree, and the older figure
follows only for reference. The rate case sends 400 kHz Poisson events with 64 hits per layer, 128
roads and 4 combinations per road.

Use cases
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 20 10

   * - Target
     - Figure
     - Make target
     - Met
   * - At least 99.9% of unsaturated parameters within 1 LSB of the double-precision NumPy fit
       with the same constants, over 100,000 combinations or more
     - 100.000% of 1,069,272 parameters from 214,019 combinations
     - ``make test-unit UNIT=tak_fit`` (post)
     - yes
   * - No unsaturated parameter beyond 4 LSB
     - largest error 0.937 LSB
     - ``make test-unit UNIT=tak_fit`` (post)
     - yes
   * - Restored coordinates within 1 LSB on 99% of majority fits
     - 99.59% of 102,071 majority fits
     - ``make test-unit UNIT=tak_fit`` (post)
     - yes
   * - 99th-percentile latency from the last input word to the end-event word under 6 us, full
       build, extra hits on one layer (1,000 events)
     - 881 cycles, 2.45 us (largest 1,313 cycles)
     - ``make rate-full``
     - yes
   * - The same with the extra hits on two layers (1,000 events)
     - 902 cycles, 2.51 us (largest 1,243 cycles)
     - ``make rate-full``
     - yes
   * - The same on the full build, 60 events per case
     - largest of 60 is 786 cycles, 2.18 us (one layer) and 1,070 cycles, 2.97 us (two layers)
     - ``make test-full`` (rate_one_layer_full, rate_two_layers_full)
     - yes
   * - The same on one bank, 300 events per case
     - 808 cycles, 2.24 us (one layer) and 760 cycles, 2.11 us (two layers)
     - ``make ci`` (rate_one_layer, rate_two_layers)
     - yes
   * - No input backpressure in the rate case
     - s_hit tready never low in the rate runs above
     - ``make ci``, ``make test-full``, ``make rate-full``
     - yes
   * - The random test, with modes changed between events, matches the model bit for bit
     - 2,000 events on one bank over four seeds, 200 on the full build over three seeds
     - ``make ci`` (random, random_seed2, random_seed3, random_long), ``make test-full``
     - yes
   * - Check-pattern finds every loaded pattern and none in the address holes
     - every pattern over all 4,096 addresses of the full build, 51 checks
     - ``make test-full`` (diag_check_full)
     - yes
   * - The spy buffers hold the failing event
     - the frozen buffers hold the flagged event, read back and compared with the words sent
     - ``make ci`` (diag_spy_parity, diag_spy_timeout, diag_spy_fitsat, diag_spy_hitcap,
       diag_spy_tagfault)
     - yes

``make rate-full`` last ran on the tree with the ingress that judges each word with run as it was
when taken, on two slots in 27 min 10 s of wall time and 44.6 core-minutes of CPU, most of it for
the full-build compile, with the machine loaded to about its eight cores. The figures are the same
as in the run before. Each case took 431 to 457 s for its 1,000 events (about 860,000 cycles).

Clock, throughput and sizes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 20 10

   * - Target
     - Figure
     - Make target
     - Met
   * - The whole design at one 360 MHz clock (2,778 ps), no negative setup slack
     - +429 ps before placement, no failing endpoint, and the fitter's netlist alone has +296 ps
       at 2,778 ps
     - ``make synth``, ``make synth-fit-chip``
     - yes, before placement
   * - Every fitter stage under 1.5 ns
     - +183 ps at 1,500 ps, slow corner before placement, +782 ps in the partial-product stage
     - ``make synth`` (its tak_fit part, as ``make synth-fit`` runs it)
     - yes, before placement
   * - 8 hits per cycle into the block
     - 8.000 hits per cycle within an event, 7.642 overall on 64-hit events sent back to back
     - ``make test-unit UNIT=tak_ingress`` (throughput)
     - no
   * - One fitted candidate per cycle at 400 kHz
     - 1.999 combinations per cycle within an event on the two slots, 1.878 overall
     - ``make test-unit UNIT=tak_fit`` (rate)
     - yes
   * - Road readout at one road per cycle
     - 1.000 roads per cycle on one bank of 512, two of 512 and eight of 32
     - ``make test-unit UNIT=tak_bank``
     - yes
   * - 4,096 patterns in 8 banks of 512, two event contexts
     - check-pattern reaches all 4,096 addresses of the full build
     - ``make test-full`` (diag_check_full)
     - yes
   * - 8 layers, 256 sectors, 256 hits per layer per event
     - SIZES reads 0x1001_0008 on the one-bank and full builds
     - ``make ci`` (diag_version), ``make test-full`` (diag_version_full)
     - yes

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 20 10

   * - Target
     - Figure
     - Make target
     - Met
   * - Verilator -Wall and slang clean on each shipped build, every waiver with a reason
     - clean in the closing run
     - ``make ci`` (lint)
     - yes
   * - No unintended latch, combinational loop, undriven or multiply driven net
     - none in the closing run
     - ``make ci`` (elab)
     - yes
   * - Self-checking tests pass
     - 245 jobs passed in the closing run of ``make ci`` (237 runs, the fitter's post check and
       seven steps), and run_resume_at failed as listed in dv/known_failures. The nine full-build
       runs passed in ``make test-full``
     - ``make ci``, ``make test-full``
     - no, run_resume_at fails
   * - CI within half an hour
     - 32 min 10 s on 8 slots, not run on a machine of two cores
     - ``make ci`` (``.ci/run``)
     - no
   * - 150 core-minutes of CPU, so that CI ends within its 120 minutes on two cores
     - 175.8 core-minutes
     - ``make ci`` (``.ci/run``)
     - no
   * - 90% of lines and branches per unit, every exclusion with a reason, and the cover points of
       the design document (Functional coverage)
     - 100% of 2,196 lines and 1,001 branches, 23 points waived, 127 of 127 functional bins, in
       the closing run
     - ``make coverage``, ``make ci``
     - yes
   * - Context swap and kill proved at 16 patterns, a bounded proof with its depth
     - proved unbounded by k-induction at 16 patterns (fired set at every leaf load and readout of
       both contexts), whole bank bounded at depth 18
     - ``make formal``, ``make ci``
     - yes
   * - Every mutant row killed or proved equivalent, at most two waived
     - 170 rows, 154 killed, 16 proved equivalent, none waived or surviving. 9 of the 16 proofs
       are Yosys equiv scripts or SymbiYosys miters rather than eqy or mcy
     - ``make mutants``, ``make mutants-eqy``, ``make ci``
     - no

The requirements set no CPU budget for CI. The 150 core-minutes are ours, drawn from CI's limit
of 120 minutes on a machine of two cores.

Sign-off
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 20 10

   * - Target
     - Figure
     - Make target
     - Met
   * - Every net routed, no router DRC violation, no negative setup or hold slack at the slow and
       fast corners, for the whole block or its partitions
     - 15 partitions routed with no DRC violation. Thirteen have no negative slack at WC and BC, but
       spy (+7 ps), fitfront (+16 ps) and hitlayer (+16 ps) end under the 20 ps hold margin at BC,
       and csrload was laid out and checked against the RTL before the last change of tak_csr. The
       ingress has -245 ps of setup at WC and predates the last changes of its RTL, and the group
       tile was timed for setup at WC and hold at BC only, under an older SDC. No layout with a
       reset has its reset paths timed (fitback, the one layout timed with them, has no reset).
       tak_dedup, the rest of tak_comb and the rest of the product front end are not laid out, and the top of tak_bank, the logic of tak_fit around
       its sub-units and the glue of tak_top are in no partition
     - ``make pnr PART=<name>``, ``make netlist-check PART=<name>``
     - no
   * - ``make pnr`` uses 512 patterns
     - no partition holds 512 patterns. The slice is laid out at 4 and the group tile at 32
     - ``make pnr PART=slice``, ``make pnr PART=group``
     - no
   * - The synthesized netlist passes one top-level test
     - not run to the end on the current netlist, because the build of tb_tak_top ran out of
       memory under ``GLS_TB_GB=8``, and a second build with a 12 GB cap was stopped unfinished
     - ``make gls GLS_STEPS=test``
     - no
   * - The netlist, started from X in Icarus, leaves reset with every control output known
     - no X in 1,000 cycles after a one-cycle reset on the whole one-bank netlist, an AXI4-Lite
       read accepted in the first cycle after reset, and every m_track and m_mon word as the C
       model gives it
     - ``make gls GLS_STEPS=reset_x GLS_PROCESS_GB=12``
     - yes
   * - The full-size design synthesized and timed
     - 4,625,985 cells, 236 macros, 779,197 um2, +429 ps at 2,778 ps before placement, 59:40 of
       wall time on two jobs
     - ``make synth``
     - yes

What is not met
---------------

Each item below is described in the known issues (Known issues), under the section given.

* The whole design and the fitter's 1.5 ns stage rule are met before placement only (Sign-off
  items not done).
* tak_dedup, the rest of tak_comb and the rest of the product front end have no layout, and the top of tak_bank, the logic of tak_fit around its sub-units and the
  glue of tak_top are in no partition. The ingress layout has negative setup slack, and the group
  tile was laid out under an older SDC and not timed at every corner (Sign-off items not done).
* spy (+7 ps), fitfront (+16 ps) and hitlayer (+16 ps) end under the 20 ps hold margin at BC
  (Sign-off items not done).
* The csrload and ingress layouts, and their netlist checks, were made from the RTL before the
  last changes of tak_csr, tak_ingress and tak_ingress_port (Sign-off items not done).
* No layout with a reset has its reset paths timed (Sign-off items not done).
* ``make pnr`` uses 512 patterns in no partition. The slice is laid out at 4 patterns and the group
  tile at 32 (Sign-off items not done).
* The ingress takes 8 hits per cycle within an event only. Each event costs it three more cycles,
  so 64-hit events sent back to back pass at 7.64 hits per cycle. The rate case is not affected
  (Targets not met).
* The fitter's row accumulators are 37 bits wide where the requirements give 42. Every sum fits
  37 bits, and the fitter matches the C model bit for bit (Targets not met).
* The top-level test has not passed on the current one-bank netlist, because its build ran out of
  memory under ``GLS_TB_GB=8`` (Sign-off items not done).
* run_resume_at fails on the reference model, which forgets the expected tag earlier than the
  block, where either outcome meets the specification (Failing tests).
* Nine of the 16 mutant rows proved equivalent are proved by Yosys equiv scripts or SymbiYosys
  miters, where the requirements name eqy or mcy (Targets not met).
* The mutant rows of tak_bank and tak_top run in ``make mutants`` only and not in CI, although the
  requirements put each unit's share in CI (Targets not met).
* The unit runs of tak_comb and tak_ingress have negative setup slack before placement under the
  port budgets of their own runs, -32 ps for tak_comb and -235 ps for tak_ingress, whose run was
  on older RTL with 40% of the period as input delay on run (Targets not met).
* Comb takes 2.017 cycles per rate-case road against its budget of 2, the fitter 1.999
  combinations per cycle within an event against 2, and dedup 1.979 tracks per cycle against 2.
  These budgets are the design's own, and the rate case meets its latency target (Targets not
  met).
* CI was not run on a machine of two cores, and its closing run took 32 min 10 s on 8 slots and
  175.8 core-minutes of CPU, over our budget of 150 (Verification weaknesses).
