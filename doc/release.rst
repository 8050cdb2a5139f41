Tacking-AM release 1.0
======================

Tacking-AM matches the silicon hits of each event against 4,096 patterns of an 8-layer associative
memory and fits every hit combination of the matched roads with a linearized fixed-point fitter,
event after event, on one 360 MHz clock in ASAP7. This is release 1.0, and its ID register reads
0x5441_4B10. It contains every unit and run-time mode that the Tacking-AM requirements list, with
two event contexts, check-pattern, the spy buffers and the counters, along with the C reference
model, the testbenches, the proofs and the mutant table. Every run passes, and no data corruption
or hang is known. The release is made with sign-off items missed, each listed with its reason
under What is not met at the end. The largest are the layouts: 16 of the 22 partitions are routed
and 14 of them meet every figure but the hold margin, the rest of the comb, the rest of the product
front end and the three glue partitions have no layout, the ingress layout has negative setup
slack, and the whole design and the fitter's stage rule are met before placement only.

After release 1.0: the bank self-test
-------------------------------------

This tree adds the bank self-test (Tacking-AM interface, section Bank self-test) and reads ID
0x5441_4B11 (release 1.1). Its engine, tak_csr_selftest, sits in tak_csr beside check-pattern and
reads the pattern copy in tak_rw through that RAM's one port. The copy is written to zero after
every port reset, which holds s_load and check and self-test starts for N cycles. Release 1.1 is
stated with sign-off items missed: the csrload layout routed to 0 DRC violations but has -73 ps of
setup at WC on a reset path, the ingress, combrest, fitprodrest and bankrest layouts were not run
again, and reset from X was not run on its netlist. Its one-bank netlist passes diag_version (134
m_track and 86 m_mon words against the C model) and selftest_lost (copy upsets through the RAM
macro models, records against the model) after one-bank synthesis gave tak_rw the build's bank
count (``make gls GLS_STEPS=test``).

.. csv-table::
   :header: "Figure", "Result", "Run"

   "cycles per checked address, clean whole range, budget 16", "9.00 over 4,096 addresses (36,881
   cycles) on the full build, 9.03 over 512 on one bank", "``make test-selftest-full``
   (selftest_cycles_full), ``make ci`` (selftest_cycles)"
   "top-level self-test runs", "20 one-bank runs in CI, selftest_saturate outside it, 15 full-build
   runs, all passing", "``make ci``, ``make test-selftest``, ``make test-selftest-full``"
   "engine unit runs", "20 runs, engine lines 210 of 210 and branches 94 of 94, 48 of 48
   functional bins", "``make test-unit UNIT=tak_csr_selftest``, ``make coverage``"
   "proof at 16 patterns", "engine proved unbounded against an abstract readout (k-induction at
   depth 1 with bitwuzla, 64 s), covers reached by step 17, the real bank and penc checked to depth
   23 (one check, 436 s)", "``make formal`` (tak_selftest prove and cover), ``make formal-deep``
   (tak_selftest wired)"
   "mutant rows", "13 new rows (m186 to m198), all killed. m186 to m195 run in CI's share, m196 to
   m198 on tak_csr need tb_tak_top at about 18 core-minutes a build and run in ``make mutants``
   only", "``make mutants``, ``make ci``"
   "``make synth SYNTH_TOP=tak_csr`` at 2,778 ps", "+409 ps from the dp_idle port to the load_allow
   port through both port budgets, +520 ps on the self-test's worst path (copy_rd_data to the error
   count, 22 levels). 35,710 cells (8,477 in the engine), 4,837 um2, 6 min 36 s, 0.3 GB", "``make
   synth SYNTH_TOP=tak_csr``"
   "csrload layout", "routed, 0 DRC violations, 37,596 cells, 41.5% utilization, setup WC -73 ps on a
   reset path, setup BC +257 ps, hold WC +60 ps, hold BC +26 ps, longest register-to-register path
   1,823 ps, 2 h 45 min on four threads, 12.1 GB", "``make pnr PART=csrload``"

After release 1.1: road chaining
--------------------------------

This tree adds road chaining (Tacking-AM interface, section Road chaining) and reads ID
0x5441_4B12. tak_chain sits between tak_mon and m_mon, and ``s_chain`` takes the monitor stream of
the chip before. It has not been signed off, because its layout was still running when the tree
landed.

.. csv-table::
   :header: "Figure", "Result", "Run"

   "runs", "17 one-chip runs (tak_top chain_*), 11 two-chip runs (tak_pair), 22 unit runs of
   tak_chain, every existing run, all passing", "``make ci``"
   "rate, two one-bank chips with bitmaps, 300 events", "second chip's m_track p99 993 cycles
   (2.76 us), no backpressure on ``s_hit`` or ``s_chain``, queue peaks 1,404 local and 1,402
   upstream words", "``make ci`` (tak_pair chain_rate)"
   "queue model, 300,000 events", "2,048 words per queue, each full in at most 0.03% of cycles",
   "``python3 dv/top/tak_pair/queue_sim.py``"
   "proof at queues of 4 words", "unbounded by k-induction at depth 1 (bitwuzla, 67 s), 11 covers
   by step 13", "``make formal`` (tak_chain)"
   "coverage of tak_chain", "242 of 242 lines and 141 of 141 branches in its unit runs, 22 of 22
   chain bins in the top-level runs", "``make coverage``"
   "mutant rows m199 to m221", "19 killed in CI's share, m213 waived as equivalent, m217 to m219 on
   tak_csr not run", "``make ci``, ``make mutants``"
   "tak_chain alone at 2,778 ps", "+320 ps, 8,227 cells, 16 register-file macros, 5,414 um2",
   "``make synth SYNTH_TOP=tak_chain``"
   "whole design at 2,778 ps", "+461 ps (tak_chain), fitter +183 ps at 1,500 ps, 4,647,712 cells,
   253 macros, before the chain's local event count", "``make synth``"

Defects mended after release 1.1
--------------------------------

Six defects at the ports were found after release 1.1, in releases 1.0 and 1.1 alike, and are
mended in this tree. Two of them lost events or hung the block after an ordinary stop. Each run
below failed on the RTL before its mend, and passes now.

.. csv-table::
   :header: "Run", "Defect", "Mended in"
   :widths: 28 48 24

   "tak_top/stop_unjoined, stop_unjoined_timeout, stop_unjoined_mixed,
   stop_unjoined_mixed_timeout, tak_ingress/stop_unjoined, stop_mid_drop, stop_rerun", "a layer
   that had not joined when run was cleared dropped its words up to the stop tag, so the event
   waited for it forever, or the timeout closed it without that layer's hits", "tak_ingress_port,
   and the C model, which had the same fault"
   "tak_ingress/stop_pulse, stop_pulse2, stop_pulse40", "in the first form of that mend, a run set
   between two clears that pushed nothing made a layer that had passed the stop tag push again once
   its tags came round to at or before it, so an event reopened and waited", "tak_ingress_port and
   tak_ingress_newest"
   "tak_top/stop_restart_far, stop_restart_sweep, tak_ingress/restart_far", "the newest-tag
   register kept the old run's tag after a stop, so after a restart 128 to 255 tags later no layer
   left push mode at the next stop and the expected tag was never forgotten again", "tak_ingress
   and tak_ingress_event, and the C model"
   "tak_top/check_ovf_prefix and its seeds, tak_csr_check/random, random_b, flush", "check-pattern
   stored addresses again after its result FIFO had overflowed, leaving a gap in the ascending
   list", "tak_csr_check"
   "tak_top/load_wrap and load_wrap_seed2, tak_load/random, stalls, full_rate", "a load packet
   did not wrap its entry address from 0xFFFF to 0", "tak_load"
   "tak_top/axil_reset_valid and axil_reset_valid_seed2", "bvalid and rvalid were high in the
   first cycle of a port reset, before an edge had sampled it", "tak_csr"
   "tak_top/reset_one_edge, reset_one_edge_seed2, reset_one_edge_traffic", "the checker
   a_setting_still fired after a port reset of one edge, comparing with the state from before the
   reset", "tak_csr_chk"

Three more defects of the stop and restart of the hit inputs were found after those mends, and
the specification was changed for them (Tacking-AM interface, Joining, run and the expected tag).
Two reviews of the change, one of the text and one of the RTL, and a random stop run found further
cases of the same causes, which are mended too. Each run below failed before its mend and passes
now. Where a run's first form followed an earlier wording of the rule, it was corrected to the
text as it stands (stop_mid_drop, stop_late_tlast, stop_timeout_once).

.. csv-table::
   :header: "Run", "Defect", "Mended in"
   :widths: 28 48 24

   "tak_top/stop_later, stop_later_timeout, stop_later_sweep, tak_ingress/stop_badtag,
   stop_badtag_last", "a word with a later tag taken by a pushing layer at its boundary during a
   stop made the layer leave push mode, so its words of the stop tag were lost and the event hung
   or was closed by the timeout without them", "tak_ingress_port, the C model"
   "tak_top/forget_cut, forget_cut_late, forget_six, tak_ingress/forget_cut, forget_six", "timeout
   cut tags and the remembered 6-layer events outlived the forgetting of the expected tag, so a
   restart at those tags lost a layer's words or hung", "tak_ingress_event, the C model"
   "tak_top/stop_dropped, stop_dropped_silent, stop_dropped_flush, stop_dropped_rerun,
   stop_dropped_flush_rerun, stop_dropped_mixed, tak_ingress/stop_dropped, stop_dropped_quiet,
   stop_dropped_flush, stop_mid_gap", "with run clear, an event waited for ever for a layer whose
   words of it the port had already dropped (cut by a flush, or joined inside the event). Such a
   layer is now finished, with JOIN_DROP", "tak_ingress_port, tak_ingress, tak_ingress_event, the C
   model"
   "tak_ingress/stop_late_tlast, stop_early_tlast", "a corrupted tag on the tlast of the stop tag
   kept a pushing layer in push mode, or with the first form of the mend left it there until the
   tags came round", "tak_ingress_port, the C model"
   "tak_ingress/stop_run_later, stop_stale_end, stop_timeout", "a later word taken while run was set
   counted as passing the stop tag, an end-event word of idle traffic after a forget finished a
   layer of the next run, and a layer finished at a stop could also be closed by the timeout",
   "tak_ingress_port, tak_ingress_event, the C model"
   "tak_ingress/stop_stale_clear, tak_top/stop_random_seed4", "a layer leaving push mode at the
   clear joined again on a stale word judged in the first cycle of the stop, and the event that word
   opened never ended", "tak_ingress_port"
   "tak_ingress/stop_first_dropped, stop_first_dropped_clear, stop_first_ahead_push", "a layer
   that dropped an event's first word at a stop and pushed its tlast after run was set again was
   judged by one of the tlast's two tags, so at the next stop it kept pushing, or pushed a stale
   word in the first cycle of the stop that opened an event that never ended", "tak_ingress_port"
   "tak_ingress/stop_blip, stop_stream", "a clear of run for one cycle after the traffic had
   drained, or a stream of words being dropped, kept the expected tag", "tak_ingress_port,
   tak_ingress"
   "tak_top/stop_random, stop_random_seed2, stop_random_seed3", "the C model took the stop tag from
   each layer's last pushed word instead of every word pushed, so it disagreed with the
   specification and the RTL after a corrupted tag or a restart behind a kept expected
   tag", "the C model"

A port's remembered end-event tag, which the stop finish reads, was then found to be kept for ever,
so after 129 events without an end-event word on a layer it read as at or after E modulo 256 again,
and a stop finished that layer in an event whose words it still owed. Its hits were lost and its
tracks came out as majority fits with wrong parameters. The port now drops the tag once E has
passed it. A review and the new runs found three more paths to an old tag, mended in the same
way: a tag that reads as before E is not taken, a tag taken while E is not known counts only
within the ahead limit of the first E, and a pushed tlast stops counting as the tlast of the stop
tag once the stop tag has passed it. Each run below failed on the RTL before its mend and passes
now (Tacking-AM interface, Joining, run and the expected tag).

.. csv-table::
   :header: "Run", "Defect", "Mended in"
   :widths: 28 48 24

   "tak_top/stale_end_six, stale_end_six_timeout, stale_end_six_sweep, stale_end_rerun,
   stale_end_timeout, stale_end_sweep, stale_end_flush, stale_end_idle, stale_end_late,
   tak_ingress/stale_end_six,
   stale_end_boundary", "a remembered end-event tag 129 or more events old finished a layer at a
   stop, after a cut, a stop with run set again, six-layer events or timeout closes", "tak_ingress_port,
   tak_ingress, tak_ingress_event, the C model, the ingress checker"
   "tak_top/stale_stream", "with the first form of the ageing, a port that dropped 128 end-event
   words back to back at a stop dropped its tag, so each event it owed waited for the timeout",
   "tak_ingress_port, the C model"
   "tak_top/stale_end_restart", "a tag taken while E was not known finished a layer after a restart
   up to 127 tags before it", "tak_ingress_port, the C model, the ingress checker"
   "tak_top/stale_push_six, stale_push_sweep, stale_tlast_split", "a pushed tlast 256 events back,
   or 128 back with one of its tags corrupted, was taken for the tlast of the stop tag",
   "tak_ingress_port, the C model, the ingress checker"

Two timing budgets were also mended. run, flush_busy and dp_flush reached every unit from tak_csr
and were given 20% of the period as input delay, a budget that nothing on the driving side kept.
tak_csr now drives their next values and each unit registers its own copy at its top, so only
tak_csr's next-value logic and the wire lie ahead of that flop. These inputs now have the 40% input
delay of every other port (Tacking-AM design, Flush). The flush is busy for one cycle longer than
before. The fitter's stage figure after routing covered register-to-register paths only, and
``make pnr`` now adds the stages cut by the partition ports (Layouts). The ingress, laid out again
on this tree, meets sign-off (Layouts).

Changes in this release
-----------------------

* The road readout no longer closes a loop through every leaf encoder. Each bank keeps its two
  lowest unread roads in registers, and tak_penc picks among the eight bank heads, which is the
  one loop left across the array.
* The layer taps of the spy name every word by the event that was current when it was popped, so
  the failing event is found on every tap after a bad-tag word or a lost tlast.
* A late word dropped in the cycle an event starts is counted in that event, and layers 6 and 7
  drop the late words of every 6-layer event that ended in a row without their tlast, kept apart
  from the late words of a timeout cut, which are counted.
* The timeout expires only in a cycle in which no unfinished layer pops or holds a word, so it
  never cuts buffered words.
* A layer closed by the timeout starts an event on a word behind its cut tag, as any layer does,
  and only late words of the cut and 6-layer leftovers are kept from starting one.
* The SIZES register and the release number in ID.
* The fixes of the faults found by the tests (below).
* The track FIFO of the fitter sits in two banks of register files with prefetch registers
  (12 macros and 8,418 cells instead of 114,846 cells of flops), and each multiplier row of the
  fitter takes its own copy of the hit coordinate.
* Each hit place of the fitter's product front end is a module of its own (tak_fit_prod_hit),
  which can be laid out alone, and eqy proves the front end equivalent to the one before the
  change (``make formal-fitsplit``).
* ``make synth`` synthesizes and times the whole design, with repeated modules linked as parts,
  and synthesis keeps every synchronous reset as the last gate ahead of its flop, so the netlist
  leaves reset from X in simulation as it does in silicon.
* Layout of partitions with port delays on the clock of a register of the partition, a netlist
  check with a simulation fallback, ``make pnr-floorplan``, ``make gls`` and the reset testbench
  from unknown state. The glue around the units is cut into three partitions of its own (bankrest,
  fitrest and toprest).
* Proofs of the FIFOs, the fitter's credits, the pattern, the leaf encoder and the readout of bank
  and penc, a proof that the fired flops hold the matching rule's set at every leaf load, and code
  and functional coverage, all in CI.
* 170 mutant rows over every RTL file but the two register-file wrappers, most of them in CI.
  Seven of the eight rows that were waived are proved equivalent by eqy, Yosys and SymbiYosys, and
  the eighth left the table with its line.
* The reference model runs one instance per open outcome. A run set that finds the stop tag
  drained keeps one instance that holds the expected tag and one that forgets it, and the block's
  words must follow one of them whole (run_resume_at, run_resume_mixed).
* The run tasks of the top-level testbench and its busiest helpers are C++ functions of their own
  (``/*verilator no_inline_task*/``) instead of one inlined initial block.

Faults found by the tests
~~~~~~~~~~~~~~~~~~~~~~~~~

These runs, all written from the specification, failed until the fault they found was fixed, and
pass now. Each fix is described in the design document (Tacking-AM design) under the section
given.

.. csv-table::
   :header: "Run", "Fault found", "Fixed in"
   :widths: 28 48 24

   "tak_top/random_run (seed 247)", "the reference model returned its last expected tag in
   STATUS[31:24] after a stop had drained every layer, where the specification gives 0", "the model,
   which now reads 0 there"
   "tak_top/stress_tracks", "TRACKS wrapped modulo 2^16 on an event of 131,072 tracks", "tak_dedup"
   "tak_top/reset_first_flush and reset_first_flush_clear", "IDLE_DROPS missed a word in a port's
   input register at a flush, and a counter clear missed the drops still on their way to the
   counter", "tak_ingress and tak_csr"
   "the reset testbench on the RTL (``make reset-x``)", "m_track_tlast and m_mon_tlast at X from
   reset until the first word on their port", "tak_mon and tak_dedup"
   "the reset testbench on a mixed netlist (``make gls``)", "a failure on s_load_tready at cycle 44
   after reset, because synthesis had merged the synchronous resets into the next-state
   logic", "Synthesis and layout"
   "tak_top/diag_cut_six and cut_order", "a 6-layer event ending on layer 6 or 7 replaced the tag of
   a pending timeout cut, and a layer closed by the timeout could not start an event on a word
   behind the cut tag", "tak_ingress"

The formal harnesses also run in Verilator from random initial state (``make formal``,
tb_formal_sim). That run first failed in the harnesses and checkers, never in the RTL. Two
reference registers held their proof's initial value only in the proof, two cleared checks read a
register that starts random, one depth assumption applied during reset, the road count of the
testbench included the cycle before reset, and on some seeds a header held after the last stimulus
cycle broke an assumption. Each was fixed, and the run passes on seeds 1 to 40.

Builds and runs
---------------

The shipped builds are rtl/tak_full.f (8 banks of 512 patterns), rtl/tak_one.f (one bank of 512)
and rtl/tak_formal.f (one bank of 16). Most top-level runs use the one-bank build, listed in
dv/top/tak_top/runs, and the runs in dv/top/tak_top/runs.full use the full build. The runner
(dv/run_tests.py) compiles each testbench once per build, with a precompiled header, and runs every
run side by side on ``nproc`` slots (``JOBS`` overrides the count), printing the CPU time of every
job and the total. A build takes the objects of the last build of the same testbench whose sources
are unchanged, and a mutant row those of the first row of its testbench. Builds go to build/ unless ``BUILD_DIR`` is given.

.. csv-table::
   :header: "Folder", "Content"

   "``rtl/``", "Verilog-2005 RTL, one module per file, ``rtl/lib/`` RAM and FIFO wrappers, ``.f``
   file lists per build"
   "``dv/``", "testbenches (``top/``, ``unit/``), bound assertion checkers (``check/``), proofs
   (``formal/``), gate-level scripts and testbenches (``gls/``), C reference model (``model/``), toy
   detector (``toy/``), test inputs (``tests/``), mutant tooling (``mutants/``)"
   "``doc/``", "specification, design, design review, release notes and known issues
   (reStructuredText)"
   "``sw/``", "``tak_regs.h``, register and word formats for software"
   "``syn/``", "synthesis and layout configuration"

CI runs .ci/run, which calls ``make ci``. Before that it installs make, gcc, g++, Icarus
Verilog and NumPy (python3-numpy) from Debian where they are missing. The other tools are not
installed, because Debian has no package of them that works here (its Verilator 5.032 rejects the
cycle delay ranges of the assertion checkers and its Yosys has no ``read_slang``). .ci/run checks
that they are on the machine, and that Verilator is 5.052 or later, and fails naming the first one
that is not.

Targets and figures
-------------------

Every target below is a figure of the Tacking-AM requirements (the block description, Use cases and
Verification and sign-off), except where it is marked. A target marked (our budget) is a limit we
set for our tools, such as the CPU budget of CI, and one marked (design budget) is the design's
own, from Rate budget in the design document or set for a test. The figure beside it is the latest
measured on this tree, by the make target given. Where the last measurement came before a change
to what it measures, the figure is given as not measured on this tree, and the older figure
follows only for reference. The rate case sends 400 kHz Poisson events with 64 hits per layer, 128
roads and 4 combinations per road.

Use cases
~~~~~~~~~

.. csv-table::
   :header: "Target", "Figure", "Make target", "Met"
   :widths: 30 40 20 10

   "At least 99.9% of unsaturated parameters within 1 LSB of the double-precision NumPy fit with the
   same constants, over 100,000 combinations or more", "100.000% of 1,069,272 parameters from
   214,019 combinations", "``make test-unit UNIT=tak_fit`` (post)", "yes"
   "No unsaturated parameter beyond 4 LSB", "largest error 0.937
   LSB", "``make test-unit UNIT=tak_fit`` (post)", "yes"
   "Restored coordinates within 1 LSB on 99% of majority fits", "99.59% of 102,071 majority
   fits", "``make test-unit UNIT=tak_fit`` (post)", "yes"
   "99th-percentile latency from the last input word to the end-event word under 6 us, full build,
   extra hits on one layer (1,000 events)", "881 cycles, 2.45 us (largest 1,313
   cycles)", "``make rate-full``", "yes"
   "The same with the extra hits on two layers (1,000 events)", "902 cycles, 2.51 us (largest 1,243
   cycles)", "``make rate-full``", "yes"
   "The same on the full build, 60 events per case", "largest of 60 is 786 cycles, 2.18 us (one
   layer) and 1,070 cycles, 2.97 us (two layers)", "``make test-full`` (rate_one_layer_full,
   rate_two_layers_full)", "yes"
   "The same on one bank, 300 events per case", "808 cycles, 2.24 us (one layer) and 760 cycles,
   2.11 us (two layers)", "``make ci`` (rate_one_layer, rate_two_layers)", "yes"
   "No input backpressure in the rate case", "s_hit tready never low in the rate runs
   above", "``make ci``, ``make test-full``, ``make rate-full``", "yes"
   "The random test, with modes changed between events, matches the model bit for bit", "2,000
   events on one bank over four seeds, 200 on the full build over three seeds", "``make ci``
   (random, random_seed2, random_seed3, random_long), ``make test-full``", "yes"
   "Check-pattern finds every loaded pattern and none in the address holes", "every pattern over all
   4,096 addresses of the full build, 51 checks", "``make test-full`` (diag_check_full)", "yes"
   "The spy buffers hold the failing event", "the frozen buffers hold the flagged event, read back
   and compared with the words sent", "``make ci`` (diag_spy_parity, diag_spy_timeout,
   diag_spy_fitsat, diag_spy_hitcap, diag_spy_tagfault)", "yes"

``make rate-full`` last ran on the tree with the ingress that judges each word with run as it was
when taken, on two slots in 27 min 10 s of wall time and 44.6 core-minutes of CPU, most of it for
the full-build compile, with the machine loaded to about its eight cores. The figures are the same
as in the run before. Each case took 431 to 457 s for its 1,000 events (about 860,000 cycles).

Clock, throughput and sizes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "Target", "Figure", "Make target", "Met"
   :widths: 30 40 20 10

   "The whole design at one 360 MHz clock (2,778 ps), no negative setup slack", "+429 ps at the slow
   corner before placement in the top's run (u_csr flush state to the newest tag of u_ingress, 30
   logic levels), no failing endpoint", "``make synth``", "yes, before placement"
   "Every fitter stage under 1.5 ns", "+183 ps at 1,500 ps, slow corner before placement (slot 0,
   stage 16 to 17), +203 ps in slot 1, +782 ps in the partial-product stage and +226 ps in the
   product sums. 614,187 cells, 54 macros, 92,042 um2", "``make synth`` (its tak_fit part, as
   ``make synth-fit`` runs it)", "yes, before placement"
   "8 hits per cycle into the block", "8.000 hits per cycle within an event, 7.642 overall on 64-hit
   events sent back to back", "``make test-unit UNIT=tak_ingress`` (throughput)", "no"
   "One fitted candidate per cycle at 400 kHz", "1.999 combinations per cycle within an event on the
   two slots, 1.878 overall", "``make test-unit UNIT=tak_fit`` (rate)", "yes"
   "Road readout at one road per cycle", "1.000 roads per cycle on one bank of 512, two of 512 and
   eight of 32", "``make test-unit UNIT=tak_bank``", "yes"
   "4,096 patterns in 8 banks of 512, two event contexts", "check-pattern reaches all 4,096
   addresses of the full build", "``make test-full`` (diag_check_full)", "yes"
   "8 layers, 256 sectors, 256 hits per layer per event", "SIZES reads 0x1001_0008 on the one-bank
   and full builds", "``make ci`` (diag_version), ``make test-full`` (diag_version_full)", "yes"

The ingress throughput run fails only below 7.5 hits per cycle overall (``+throughput_min=7500``),
so it guards the measured figure and not the target of 8. The rate case is not affected, because
its events are 900 cycles apart on average and the input FIFOs take up the difference.

Design budgets
~~~~~~~~~~~~~~

.. csv-table::
   :header: "Target", "Figure", "Make target", "Met"
   :widths: 30 40 20 10

   "Fitter output against the C model, every bit (design budget)", "every bit", "``make ci``
   (dv/unit/tak_fit)", "yes"
   "Road warrior at 1 road per cycle (design budget)", "1.000 items per cycle", "``make ci``
   (dv/unit/tak_rw)", "yes"
   "Comb at 2 cycles per rate-case road (design budget)", "2.017, and 1.036 against 1 for
   single-combination roads", "``make ci`` (dv/unit/tak_comb rate_one_layer)", "no"
   "Fitter at 2 combinations per cycle within an event, on rate-case roads (design
   budget)", "1.999", "``make ci`` (dv/unit/tak_fit rate)", "no"
   "Dedup at 2 tracks in per cycle (design budget)", "1.979 on 40 events sent back to
   back", "``make test-unit UNIT=tak_dedup`` (rate_long)", "no"

The fitter's rate run uses rate-case roads whose combinations all come two to a beat. The dedup
run sends 40 events of about 485 tracks each and fails only below 1.9 (``+min_rate=1900``).

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "Target", "Figure", "Make target", "Met"
   :widths: 30 40 20 10

   "Verilator -Wall and slang clean on each shipped build, every waiver with a reason", "clean in
   the closing run", "``make ci`` (lint)", "yes"
   "No unintended latch, combinational loop, undriven or multiply driven net", "none in the closing
   run", "``make ci`` (elab)", "yes"
   "Self-checking tests pass", "all 288 jobs of the closing run of ``make ci`` passed, with
   run_resume_at, run_resume_mixed and the 20 one-bank self-test runs. The nine full-build runs
   passed in ``make test-full`` before the self-test and were not run again, and the 15 full-build
   self-test runs passed in ``make test-selftest-full``", "``make ci``, ``make test-full``,
   ``make test-selftest-full``", "yes"
   "CI within half an hour", "20 min 16 s on 8 slots, not run on a machine of two cores", "``make ci`` (``.ci/run``)", "yes"
   "150 core-minutes of CPU, so that CI ends within its 120 minutes on two cores (our
   budget)", "123.8 core-minutes, user plus system, 431 jobs passed. The mutant step
   killed 145 rows, proved 17 equivalent and waived one of 163", "``make ci`` (``.ci/run``)", "yes"
   "Reset from X on the RTL in Icarus, one-bank and formal builds, every control output 0 or 1 on
   every cycle for 1,000 cycles after a reset of 1 cycle and after one of 16 cycles", "no X in the
   four runs. In each, the same 82 m_track and 51 m_mon words as the C model gives, the flush cut
   m_track after 4 of its 54 words and m_mon after 9 of 18, the ID read accepted in the first cycle
   after reset, and SIZES and BUILD as specified. 65 s of wall time for the four", "``make reset-x``
   (also in ``make test`` and ``make ci``)", "yes"
   "90% of lines and branches per unit, every exclusion with a reason, and the cover points of the
   design document (Functional coverage)", "100% of 2,438 lines and 1,122 branches, 23 points
   waived, 175 of 175 functional bins, in the closing run", "``make coverage``, ``make ci``", "yes"
   "Context swap and kill proved at 16 patterns, a bounded proof with its depth", "FIFOs (the track
   FIFO in its banks too), credits, pattern and leaf proved unbounded. The fired set at every leaf
   load of either context is proved equal to the matching rule's set for the hits since its init
   (tak_bank and tak_penc at 16 patterns, k-induction). Readout of bank and penc (both contexts,
   checks, flush, reset) proved unbounded with the pattern group abstracted to what the other three
   proofs give. Whole bank with patterns bounded at depth 18. Together, at 16 patterns in one group
   and under the assumed ingress, check and load-port behaviour, each event's roads are exactly the
   qualifying patterns, each reported once, in ascending order", "``make formal``,
   ``make ci``", "yes"
   "Every mutant row killed or proved equivalent, at most two waived", "170 rows, 154 killed, 16
   proved equivalent (7 by eqy, 4 by Yosys equiv scripts, 5 by SymbiYosys miters), none waived or
   surviving", "``make mutants``, ``make mutants-eqy``, ``make ci``", "no, nine proofs are not by
   eqy or mcy"

The requirements set no CPU budget for CI. The 150 core-minutes are ours, drawn from CI's limit
of 120 minutes on a machine of two cores, where the closing run would take about an hour and a
half.

The closing run was made on a clean clone with an empty HOME. Every job passed but run_resume_at:
lint, elab, model self-test, reset from X, formal, the mutant table check, the unit and one-bank
top-level runs with coverage, and the mutant step (see Mutants). Most of the time is compilation,
3,743 s for the testbenches and 3,052 s for the mutant builds. The runs took 1,495 s, the mutant
runs 191 s, the proofs 800 s and the mutant proofs 292 s. The closing run before these runs and
jobs were added took 48.2 core-minutes. The largest single compile was the coverage build of the
one-bank top-level testbench, whose initial block held every run task inlined. The run tasks have
since become C++ functions of their own, which cut that build on two slots from 21 to 9 minutes
and from 1,553 s to 1,006 s of gcc CPU, measured alone and not in a CI run. Moving more mutant
folders out of CI's share has not been done.

To keep CI within its two hours on a machine of two cores, three things are left to targets
outside CI, each with its last result here. The full-build runs (``make test-full``) took 28.6
core-minutes and 8 min 33 s on four slots in their last run, 1,561 s of it for the full-build
compile, and all nine passed on this tree with the same rate figures as before. The mutant rows on the tak_bank and tak_top
testbenches run in ``make mutants`` (see Mutants), and the deep proofs run in
``make formal-deep``. In CI the readout of eight banks runs only in the bank unit test, with 32
patterns per bank.

The proof that moving the hit places of the fitter's product front end into tak_fit_prod_hit left
tak_fit_prod unchanged (``make formal-fitsplit``) stays outside CI as well, because it takes the
front end from before that change out of git, which a shallow clone does not hold. eqy compares the
two at the product's 16 hits per buffer as one design, cut at every net that both sides name, and in
its last run it proved all 203 partitions (200 by Yosys sat, the multipliers and the store's read
ports by yices) in 423 s on two jobs with a sampled peak of 1.53 GB, so it was not split further by
hit place. ``make formal-fitsplit-planted`` runs the same proof on a copy whose tak_fit_prod_hit
sign-extends the low half of the constant (dv/formal/tak_fit_prod_split/planted.tsv). It was
rejected in 673 s with a counterexample in f4_low_reg.

Sign-off
~~~~~~~~

.. csv-table::
   :header: "Target", "Figure", "Make target", "Met"
   :widths: 30 40 20 10

   "Every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast
   corners, for the whole block or its partitions", "13 of the 22 partitions of ``make pnr`` laid
   out on this tree with every net routed, no DRC violation and no negative slack, dedup and fitrest
   among them with hold at BC under the 20 ps margin of sign-off. fitprodrest stopped in global
   routing, eight partitions were not laid out on this tree, and the fitter's routed stage figure is
   not complete (see Layouts)", "``make pnr``", "no"
   "``make pnr`` uses 512 patterns", "no partition holds 512 patterns. The slice is laid out at 4
   and the group tile at 32", "``make pnr PART=slice``, ``make pnr PART=group``", "no"
   "The synthesized netlist passes one top-level test", "diag_version passed on the one-bank
   netlist (see Gate-level runs)", "``make gls GLS_STEPS=test``", "yes"
   "The netlist, started from X in Icarus, leaves reset with every control output known", "no X in
   1,000 cycles after a one-cycle reset on the whole one-bank netlist, an AXI4-Lite read accepted in
   the first cycle after reset, and every m_track and m_mon word as the C model gives
   it", "``make gls GLS_STEPS=reset_x GLS_PROCESS_GB=12``", "yes"
   "The full-size design synthesized and timed", "4,625,985 cells, 236 macros, 779,197 um2, +429 ps
   at 2,778 ps before placement", "``make synth``", "yes"

Synthesis
---------

``make synth`` synthesizes hierarchically. Repeated modules (the bank slice with its 16 bank
groups, the ingress port, the hit-buffer layer and the fetch unit, eight of each), the fitter,
comb, dedup, rw and spy are synthesized once each as parts of their own, side by side, and
black-boxed in the design above them (syn/parts.mk). OpenSTA times each part alone and then the
top with a timing model of each part, as the design document describes under Synthesis and layout.
The fitter runs at 1,500 ps, the rest at 2,778 ps. RAMs over 4,096 bits map to the ASAP7 fakeram
and fakeregfile macros. The whole block is several million cells, which cannot be placed and
routed here, so ``make pnr`` lays out partitions of under about 60,000 cells.

The whole design and the fitter's stage rule are given under Clock, throughput and sizes above.
The other runs of a unit alone, and the run time of ``make synth``, are these. Each unit run is at
2,778 ps, and its target is no negative setup slack at the slow corner before placement, with 700
ps on paths across the array for the bank group and slice (design budget).

.. csv-table::
   :header: "Run", "Figure", "Met"
   :widths: 30 60 10

   "``make synth-fit-chip``, tak_fit at 2,778 ps on its netlist from ``make synth``", "+296 ps (a
   port-to-port path under the 40% budgets of the unit run), +2,060 ps in the partial-product stage,
   +1,461 ps in the combination slots", "yes"
   "``make synth SYNTH_TOP=tak_bank_group``", "+1,219 ps (from the leaf_load port), +1,480 ps
   register to register. 28,112 cells, 4,315 um2", "yes"
   "``make synth SYNTH_TOP=tak_penc``", "+277 ps under the 40% port budgets (was -13 ps before the
   per-bank readout). 3,438 cells, 466 um2", "yes"
   "``make synth SYNTH_TOP=tak_bank_slice`` with ``SYNTH_PARTS=""tak_bank_group tak_bank_slice""``
   ``SYNTH_BLACKBOXES=tak_bank_group SYNTH_MINIMUM_KEEP_SIZE=``, the 16 groups linked as black
   boxes", "+1,443 ps from the head_take port to the head registers, +1,994 ps register to register
   (group candidates through the pick of 16 groups to leaf_take), +2,642 ps from the bank stage to
   the group inputs. 450,499 cells with the groups, 69,166 um2", "yes"
   "``make synth SYNTH_TOP=tak_ssmap``", "+953 ps from the mt_wr_addr port to the module-table valid
   flops, +1,792 ps register to register. 34,462 cells and 16 macros, 9,029 um2", "yes"
   "``make synth SYNTH_TOP=tak_hitbuf``", "+590 ps register to register, from the bucket register of
   a layer to the write mask of its head RAM through an unbuffered fan-out of 77 loads. 67,569 cells
   and 96 macros, 35,181 um2", "yes"
   "``make synth SYNTH_TOP=tak_rw``", "+1,187 ps from the pat_wr_en port to the pattern RAM address,
   +1,771 ps register to register. 87,866 cells and 8 macros, 38,794 um2", "not measured on this
   tree"
   "``make synth SYNTH_TOP=tak_mon``", "+287 ps from the dp_flush port to the rm_ready port, through
   both port budgets, +2,385 ps register to register. 272 cells, 41 um2", "not measured on this
   tree"
   "``make synth SYNTH_TOP=tak_comb``", "-32 ps from the hb_hit_rd_data port to the hb_hit_rd_page
   port (the chain walk of a fetch unit), through both port budgets, +1,087 ps register to register.
   Timed in place only by hand (see Synthesis notes). 87,707 cells and 4 macros, 12,579 um2", "no"
   "``make synth SYNTH_TOP=tak_dedup``", "+222 ps from the dp_flush port to the fd_ready port,
   through both port budgets, +1,507 ps register to register. 49,049 cells and 12 macros, 7,687
   um2", "not measured on this tree"
   "``make synth SYNTH_TOP=tak_csr``, with check-pattern", "+451 ps from the dp_idle port to the
   load_allow port, through both port budgets, +1,961 ps register to register (CHECK_RESULT, from
   the result FIFO read pointer through its 256 to 1 mux to the read data register). 26,586 cells,
   3,660 um2", "not measured on this tree"
   "``make synth SYNTH_TOP=tak_load``", "+505 ps from the allow port to the s_load_tready port,
   through both port budgets, +2,258 ps register to register. 1,164 cells, 211 um2", "yes"
   "``make synth SYNTH_TOP=tak_spy``", "+1,206 ps from the tap_sel port to the chip enable of the
   m_track tap RAM, +2,029 ps register to register. 20,103 cells and 14 macros, 12,789 um2", "yes"
   "``make synth SYNTH_TOP=tak_ingress``", "-70 ps from pend_tag[3] to pend_taken (12 levels), a
   path charged 40% of the period at each end (see Synthesis notes). Register to register it was
   timed only by hand, on an earlier synthesis. 18,364 cells and 32 register-file macros, 11,214 um2
   in that earlier synthesis", "no"
   "``make synth``, paths across the pattern array", "none under 700 ps. +1,505 ps in tak_bank
   (top's run), +1,909 ps in the slice, +1,641 ps in the group, +2,179 ps on the readout loop into
   head_take (target 700 ps)", "yes"
   "``make synth``, run time and memory on 8 shared cores beside a layout", "59:40 wall on two jobs
   (``SYNTH_JOBS=2``) for every part in the run that gives the figures above, of which the fitter's
   synthesis took 53:45 at 2.5 GB, the largest process, the top's 5:34 and the fitter's timing 3:02
   (none in the requirements, our budget is 3 hours and 20 GB)", "yes"

The runs marked not measured on this tree came before these changes of their RTL:

.. csv-table::
   :header: "Run", "RTL changes since"

   "``make synth SYNTH_TOP=tak_rw``", "the road window as parameter ``WINDOW``"
   "``make synth SYNTH_TOP=tak_mon``", "tlast of m_mon reset with tvalid"
   "``make synth SYNTH_TOP=tak_dedup``", "tlast of m_track reset with tvalid, TRACKS saturating at
   0xFFFF"
   "``make synth SYNTH_TOP=tak_csr``", "the idle drops discarded for two cycles after a counter
   clear"

Per unit, from the same ``make synth`` run, the worst slack is the worse of the top's run and the
own runs of the parts inside the unit:

.. csv-table::
   :header: "unit", "cells", "macros", "area um2", "worst setup slack"

   "tak_bank (8 slices of 16 groups)", "3,609,372", "0", "555,183", "+1,505 ps"
   "tak_comb", "88,375", "4", "12,652", "+998 ps"
   "tak_csr", "26,859", "0", "3,692", "+875 ps"
   "tak_dedup", "47,261", "12", "7,516", "+875 ps"
   "tak_fit (its own run at 1,500 ps)", "614,187", "54", "92,042", "+183 ps"
   "tak_hitbuf", "69,831", "96", "35,280", "+586 ps"
   "tak_ingress", "18,903", "32", "11,278", "+429 ps"
   "tak_load", "1,270", "0", "222", "+1,205 ps"
   "tak_mon", "324", "0", "46", "+1,354 ps"
   "tak_penc", "3,656", "0", "482", "+1,606 ps"
   "tak_rw", "88,282", "8", "38,841", "+1,272 ps"
   "tak_spy", "20,697", "14", "12,824", "+1,528 ps"
   "tak_ssmap", "36,368", "16", "9,083", "+1,496 ps"
   "glue and ports of tak_top", "600", "0", "56", "+880 ps"

An earlier ``make synth`` run, on three jobs, took 16:19 for every part with the fitter at 15:24
and 2.5 GB, and then 1:31 for the top and the ingress port after an RTL change, with the other
parts copied by ``SYNTH_FROM``. With the track FIFO still in flops the fitter's own synthesis had
taken 69 minutes.

Synthesis notes
~~~~~~~~~~~~~~~

The fitter's 1.5 ns stage rule holds before placement now that each hit place of the product
front end is a module of its own. With the eight hit places in one module the partial-product
stage missed by 77 ps in ``make synth-fit``, and by 6 ps in the run before the row copies of the
coordinate, which were the two attempts at it. On that RTL, tak_fit_prod alone at 1,500 ps
(``make synth SYNTH_TOP=tak_fit_prod SYNTH_PERIOD=1500``) missed by 1 ps register to register at
one endpoint of the partial-product stage (coefficient to low_part, the next endpoint +9 ps) and by
14 ps from the cst_wr_en port under the 40% port budget, with 479,575 cells, 24 macros and 67,952
um2. That run has not been repeated on this tree. We have not shown which part of the change gave
the 859 ps, and ABC's mapping of a large module varied by tens of picoseconds between runs before.
Under Layouts, the fitter partitions give their register-to-register figures after routing and
their figures over every path before placement.

In ``make synth SYNTH_TOP=tak_comb`` the chain walk of a fetch unit misses, because the run charges
40% of the period to each port. Inside tak_top the data come from the registered read of the hit
RAMs through the page mux of the hit buffer, and the page and address go through two gates to the
RAM pins. With the netlists of the tak_comb and tak_hitbuf runs linked in OpenSTA as in tak_top,
the walk has +1,751 ps before placement and no path through their ports has less than +1,434 ps,
so the RTL was left unchanged. That link was made by hand, and no make target repeats it.

In the ingress's own synthesis (``make synth SYNTH_TOP=tak_ingress``) the worst path now runs from
pend_tag to pend_taken through the event start logic. Those paths had +138 ps at worst before the
port judged each word with the run it was taken under, a change that did not touch them. They are
charged 40% of the period at each end, while inside tak_top they run from the pending-tag register
of tak_csr back to tak_csr. The run before, on older RTL, missed by 235 ps from the run port (41
levels to the newest-tag register) and flush_busy and dp_flush by 207 and 122 ps (about 38 levels),
under the 40% input budget that the SDC then gave these three inputs. Under today's 20%, and before
the port judged words with the run registered beside them, the worst path had +102 ps (dp_flush,
39 levels) and run had +184 ps. Since that change run reaches only its register in each port, and
flush_busy and dp_flush have +271 and +269 ps. Inside tak_top, run is the run register of tak_csr,
and flush_busy and dp_flush are compares of its 2-bit flush state register. Register to register
the ingress had +687 ps in an earlier synthesis, from OpenSTA run by hand on its netlist with the
paths limited to flops, and no make target repeats that run. These figures move by about 100 ps
from one synthesis to the next on nearly the same RTL.

The road readout loop, from a bank head register through tak_penc back into the candidate queue,
has about +2,176 ps before placement when composed from the unit runs (head register, penc, queue
registers). In the own run of tak_penc (see the table) the 40% input and output budgets stand in
for those registers. Timed in place by hand, with no make target, the netlist of that run
linked in OpenSTA to eight copies of the timing model of tak_bank_slice (written from the slice run
above), the loop from a bank head register through penc to head_take has +2,221 ps, and leaf_load
reaches the load registers of the banks with +2,457 ps when the top of tak_bank is linked too. The
wire delay across the array is not in these figures or in the whole design's.

The check-pattern result FIFO is a 256-entry flop FIFO, so CHECK_RESULT is read through a 256 to 1
mux of 12 bits ahead of the register read mux, the path of the tak_csr row above. The pop from the
s_axil_araddr port into the FIFO's pointers has +1,096 ps under the 40% input budget of ``make synth
SYNTH_TOP=tak_csr``, so we left the FIFO as it is. The 3,072 flops of the FIFO and the wires of its
mux are not in these figures. In an earlier whole-design run every endpoint of tak_csr had at least
+858 ps and the FIFO's own endpoints +1,115 ps.

Layouts
-------

``make pnr`` lays out every partition of PNR_PARTS in the Makefile, one after another, and then
reports them together. Each runs the OpenROAD flow at the chip clock of 2,778 ps from the one
syn/config.mk and syn/constraint.sdc, with setup and hold timed at WC and BC on the extracted
parasitics of the routed block (syn/pnr_sta.tcl). The report (syn/pnr_report.py) fails a partition
with an unrouted net, a router DRC violation, negative setup or hold slack at either corner, hold
under the 20 ps margin of sign-off at BC (reset paths included), or, for a fitter partition, a stage
of 1,500 ps or more over every path. ``make pnr`` fails when any partition fails or has no complete
layout. ``make pnr PART=<name>`` runs one partition. A partition whose layout and timing are up to
date is not run again, and one whose settings or headers changed starts again from synthesis.
Repair aims at 40 ps of hold, because detailed routing takes some of the repaired margin away.

The partitions hold every unit of the design. A unit of up to about 60,000 cells is laid out whole.
A larger unit is laid out as one of its repeated sub-units and the rest of the unit with the
sub-units cut out as ports (syn/pnr_cut.tcl), or at reduced parameters, as the requirements allow
past 40,000 cells. The fitter's combination slot is cut at its stage 15 registers into two halves
(syn/pnr_split.tcl). The product front end whole (fitprod) is defined in syn/config.mk but is not in
PNR_PARTS, because its hit place and its rest cover it.

.. csv-table::
   :header: "Unit", "Partitions"
   :widths: 30 70

   "tak_penc, tak_mon", "pencmon, both whole"
   "tak_csr (with check-pattern, self-test and the chain registers), tak_load", "csrload, both whole"
   "tak_ingress", "ingress, whole"
   "tak_ssmap, tak_spy, tak_dedup, tak_chain", "ssmap, spy, dedup and chain, each whole"
   "tak_bank", "slice (one bank slice at two groups of two patterns instead of 16 of 32), group (one
   group tile of 32 patterns, whole) and bankrest (the top of the bank without its slices)"
   "tak_rw", "rw, at a road window of 4 instead of 64"
   "tak_hitbuf", "hitlayer (one of eight layers) and hitrest"
   "tak_comb", "fetch (one of eight fetch units) and combrest"
   "tak_fit", "fitprodhit (one of eight hit places of the product front end), fitprodrest (the front end
   without its hit places, at 2 hits per buffer instead of 16), fitfront and fitback (the two halves
   of one of the two combination slots), trkfifo (the track FIFO) and fitrest (the fitter without
   those)"
   "tak_top", "toprest, the glue of the top without its units"

A rest is mostly wiring, so its die is square and sized for its port bits at about 3.6 per micron
of core edge rather than for its cells. Wires that pass from an input of a rest straight to an
output join sub-units or ports of the unit, so the cut leaves them out (syn/pnr_wires.py) and they
belong with the wires between partitions, which no layout holds. This takes 5,159 bits out of
fitrest and 6,231 out of toprest, and leaves the two with 2,467 and 842 port bits. syn/pnr_stage.py
reads the fitter's straight wires back from the cut as paths of no delay.

The port budgets leave no time for a wire between partitions. syn/constraint.sdc gives each input
and output port 40% of the period as maximum delay, so each end of a wire may use 60% of the period
and the two ends together 120%. A path across partitions is timed from end to end only before
placement (``make synth``). After routing, only the fitter's stage figure adds the two ends of a
path between fitter partitions, and it adds no wire between them (``make pnr``). Hold across a cut is timed by no
run, because an input counts on 5% of the period of minimum delay from its driver, while sign-off
holds an output only to the 20 ps hold margin.

The table gives the layouts of this tree (``make pnr PART=<name>``, run one or two at a time beside
each other on eight cores, each on three to five threads). Slack is worst and total negative slack
in ps. Reset gives the worst setup slack at WC and hold slack at BC of the paths from rst_n.
Register to register is the data delay of the longest path at WC.

.. csv-table::
   :header: "PART", "cells", "macros", "util", "setup WC", "setup BC", "hold WC", "hold BC", "reset",
            "reg to reg", "DRC", "time", "peak", "sign-off"

   "pencmon", "4,516", "0", "44.8%", "+130/0", "+364/0", "+99/0", "+50/0", "+1,386 / +160", "947 ps",
   "0", "0:09", "2.3 GB", "met"
   "fetch", "4,638", "0", "42.2%", "+23/0", "+301/0", "+104/0", "+51/0", "+1,448 / +157", "1,023 ps",
   "0", "0:11", "2.6 GB", "met"
   "slice", "4,521", "0", "42.9%", "+1,314/0", "+1,511/0", "+73/0", "+38/0", "+1,314 / +166", "850
   ps", "0", "0:13", "2.7 GB", "met"
   "hitlayer", "10,004", "12", "40.9%", "+717/0", "+1,191/0", "+103/0", "+34/0", "+1,014 / +145",
   "1,544 ps", "0", "0:42", "5.6 GB", "met"
   "hitrest", "2,634", "0", "12.6%", "+277/0", "+431/0", "+79/0", "+39/0", "+1,119 / +162", "611
   ps", "0", "0:08", "2.5 GB", "met"
   "toprest", "2,081", "0", "4.0%", "+185/0", "+378/0", "+126/0", "+58/0", "+1,501 / +159", "287 ps",
   "0", "0:06", "2.5 GB", "met"
   "bankrest", "7,636", "0", "2.4%", "+196/0", "+379/0", "+95/0", "+48/0", "+1,296 / +224", "691 ps",
   "0", "0:41", "14.4 GB", "met"
   "chain", "11,278", "16", "41.5%", "+284/0", "+435/0", "+104/0", "+36/0", "+284 / +201", "1,790
   ps", "0", "0:46", "6.2 GB", "met"
   "trkfifo", "10,390", "12", "32.0%", "+698/0", "+1,191/0", "+104/0", "+47/0", "+1,402 / +164",
   "1,304 ps", "0", "0:33", "5.3 GB", "met, stage figure not complete"
   "fitfront", "31,194", "7", "43.9%", "+363/0", "+1,061/0", "+77/0", "+39/0", "+1,554 / +150",
   "1,342 ps", "0", "0:53", "9.9 GB", "met, stage figure not complete"
   "fitprodhit", "22,181", "0", "41.8%", "+430/0", "+1,079/0", "+101/0", "+50/0", "no reset", "1,356
   ps", "0", "0:33", "6.4 GB", "met, stage figure not complete"
   "dedup", "48,994", "12", "25.9%", "+330/0", "+459/0", "+95/0", "+19/0", "+330 / +172", "1,697 ps",
   "0", "2:11", "17.8 GB", "hold at BC 1 ps under the margin"
   "fitrest", "37,364", "4", "17.9%", "+220/0", "+406/0", "+73/0", "+7/0", "+1,268 / +163", "1,327
   ps", "0", "1:18", "16.7 GB", "hold at BC 13 ps under the margin, stage figure not complete"
   "fitprodrest", "61,199 after synthesis", "0", "8% (560 um die)", "", "", "", "", "", "", "", "1:03
   to global routing", "4.2 GB", "global routing ended with 216 overflows, 166 of them on M6"

A fitter partition's stage figure over every path needs the final port figures of every fitter
partition it shares a stage with, and fitback and fitprodrest have none, so trkfifo, fitprodhit,
fitfront and fitrest fail ``make pnr`` on it as well. Before placement the figure is 1,289 ps for fitback and
fitrest, 1,246 ps for fitfront, 1,205 ps for fitprodrest, 1,178 ps for fitprodhit and 707 ps for
trkfifo (``make pnr-stage PART=<name>`` after ``make pnr-floorplan`` of the six), the same as before
the straight wires left fitrest. The worst stage across those wires, 1,205 ps, runs from the
products of fitprodrest to the first sum registers of fitfront.

fitprodrest is placed at 8% of its 560 um die, but the placer packs the product store to the
default density of 0.60, and global routing could not clear 216 overflowing edges around it. A
lower placement density for this partition is the next attempt and has not been run. The routed
hold of dedup and fitrest at BC fell from the repair target of 40 ps to +19 and +7 ps.

Partitions not laid out on this tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These eight were not run again since the last change to their RTL or settings, because one or two
layouts run at a time on this machine and the time went to the partitions above. Their last figures
are for reference only and do not count for this tree.

.. csv-table::
   :header: "PART", "last layout", "what changed since"

   "ingress", "met sign-off on the RTL and settings of this tree (setup +30 ps at WC, hold +46 ps at
   BC, reset paths +180 / +165 ps, 38,308 cells, 0 DRC)", "nothing, but ``make pnr`` has not rerun it"
   "csrload", "met sign-off on the RTL of this tree (setup +302 ps at WC, hold +27 ps at BC, 0
   DRC)", "hold repair aims at 40 ps instead of 20"
   "fitback", "an older RTL, met", "the reset timing of sign-off, hold repair"
   "spy", "an older RTL, hold +7 ps at BC", "the copies of run and the flush, the reset timing of
   sign-off, hold repair"
   "ssmap", "an older RTL, met", "the copies of run and the flush, the reset timing of sign-off,
   hold repair"
   "rw", "an older RTL at a window of 4, met", "the copies of run and the flush, the reset timing of
   sign-off, hold repair"
   "group", "an older SDC, timed for setup at WC and hold at BC only", "the port delays, the reset
   timing of sign-off, hold repair"
   "combrest", "none", "its run on this tree was stopped in placement to free memory for the closing
   CI run"

No partition holds 512 patterns, where the requirements (Build order) ask that ``make pnr`` use
512. A slice of 512 patterns (16 groups of 32) is about 450,000 cells after synthesis, so the slice
is laid out at two groups of two patterns and the group tile at 32, and the pick among 16 groups and
the bank stage that feeds 16 groups are in no layout at their product size.

No netlist of this tree's layouts was checked against its RTL (``make netlist-check``, ``make
netlist-sim``).

Gate-level runs
---------------

``make gls`` simulates the synthesized netlist of the one-bank build (1,468,854 cells, 189,367
flops, 236 macros). It first brings the netlists of ``make synth SYNTH_BUILD=one`` up to date in
build/synth_one, where only the top differs from the full build, and dv/gls/link.py writes each
part netlist to a file of its own under build/gls/netlist, dropping the parameters that the top
keeps on a linked instance. In the last run every linked part was copied from the ``make synth``
run (``make gls SYNTH_FROM=build/synth``) and the top was synthesized again in 240 s. Every
combinational cell becomes an assign of the function in its ASAP7 Verilog model, so an AO21x1 on
nets a, b and c driving y becomes ``assign y = ((a & b) | c);``. Flops and macros stay instances.
The library writes these cells with gate primitives, whose X values the operators give too. On
tak_rw this cut Verilator from 1.5 to 0.7 GB and the Icarus compile from 857 to 588 MB. The
assigns were checked against the library models with two values only. Then dv/gls/run.sh runs two
steps:

* tb_tak_top, built with ``-DTAK_GLS`` in Verilator, runs diag_version, which sends 12 events with
  roads and tracks. Its events are checked against the C model as in the RTL run, and the ID and
  SIZES reads must give 0x5441_4B10 and 0x1001_0008. On the netlist, tb_tak_top leaves out the
  bound checkers and the coverage sampling inside the design, and Verilator runs it with two
  values, so X is seen only in the Icarus reset run. Verilator cannot read the UDP tables of the
  library's flop, so dv/gls/tak_gls_dff.v stands in for it. Each linked part is verilated alone
  with ``--lib-create`` into a library and a wrapper module, inner parts first, and the top is
  built on the wrappers. A repeated part is then compiled once, and no Verilator process holds more
  than one part. The fitter's multiplier array (tak_fit.u_prod, 476,014 of the fitter's 638,763
  cells before the hit places became modules) is split into a part of its own for the same reason.
  A part is built again only when its netlist or its command changes. Verilator's own
  ``--hierarchical`` does not help here, because its first process parses every netlist.
* The reset testbench dv/gls/tb_reset_x.v runs in Icarus with the library's own flop model, so
  every flop and RAM word starts at X. Icarus has no separate compilation and no DPI, so it reads
  the whole netlist at once, and dv/gls/reset_x_traffic.c runs the C model on the testbench's
  stimulus ahead of the run and writes the stimulus and the expected words to files. The traffic is
  given under Test notes. Every control output must be 0 or 1 on every cycle, and every word on
  m_track and m_mon must equal the model's, except that inside the flush window a port may stop
  after any prefix and close its open frame with the word that Flush in the interface
  specification gives. rst_n is held low for one cycle by default (``+reset_cycles=N``), and each
  reset length in ``GLS_RESET_CYCLES`` is a run of its own.

In the last run the reset step passed on the whole netlist after a one-cycle reset, as Port reset
allows, in 701 s with 9.4 GB in Icarus. No control output was X, the ID read was accepted in the
first cycle after reset, and the words, the registers and the flush cut were the same as on the
RTL (see Continuous integration). A 16-cycle reset passed on the RTL but was not run on this
netlist for lack of time.

The test step passed on the one-bank netlist of this tree. diag_version sent its 12 events in 5,138
cycles, and its 131 m_track words (12 of them end-event words) and 92 m_mon words equalled the C
model's, and ID and SIZES read 0x5441_4B10 and 0x1001_0008. The synthesis of the parts took 53 min
on two jobs beside a layout (``make gls`` runs it first). The part builds took 3.1 GB at most
(Verilator on the multiplier array, 472 s, and its compile 695 s), the testbench build 319 s and
1.3 GB, and the run 30 s. The run tasks of tb_tak_top are C++ functions of their own, so its build
needs 0.67 GB of gcc on the RTL and ``GLS_TB_GB`` is 4. Before that, with every run task inlined
into one function, the build ran out of memory under a cap of 8 GB with gcc at 7.5 GB.

A cell or macro without a model fails the step, and so does a netlist without flops. To show that
the run fails where it should, dv/gls/plant.py copies the part netlists with one deliberate test
fault, and dv/gls/run.sh was run once on each of three such copies of the one-bank netlists. With
every flop removed, link.py stopped with "the netlist has no flops". With one cell of the bank group
renamed to NAND2x9_ASAP7_75t_R, which has no model, the Verilator build of that block stopped on
the missing module. The reset step was not run on that copy, so the same check on the Icarus log
was not shown. With m_track_tvalid driven X for one period at the 701st rising edge after reset,
the reset testbench failed there ("m_track_tvalid = 0000000x at cycle 700"), after 657 s.

Each step is stopped, and fails, when less memory than ``GLS_RESERVE_GB`` is left on the machine,
and no process may take more address space than ``GLS_PROCESS_GB``. The reset step needs
``GLS_PROCESS_GB=12`` for Icarus, so beside a large layout it stops on memory and fails. The
settings are these:

.. csv-table::
   :header: "Variable", "Default", "Use"

   "``GLS_STEPS``", "``test reset_x``", "steps to run"
   "``GLS_TEST``", "``diag_version``", "test of tb_tak_top in the test step"
   "``GLS_SEED``", "98", "seed of that test"
   "``GLS_RTL``", "none", "parts that run as RTL instead of their netlist"
   "``GLS_BLOCKS``", "every linked part with a netlist", "parts verilated alone, inner parts first
   (empty for one Verilator model)"
   "``GLS_SPLIT``", "``tak_fit.u_prod``", "instances given a file and part of their own"
   "``GLS_ASSIGN``", "1", "0 keeps the library's cell modules"
   "``GLS_JOBS``", "3", "compile jobs"
   "``GLS_RESET_CYCLES``", "1", "reset lengths of the reset step, in cycles, one run each"
   "``GLS_RESERVE_GB``", "2", "memory in GB that must stay free on the machine"
   "``GLS_PROCESS_GB``", "6", "address space in GB of any process"
   "``GLS_TB_GB``", "4", "address space in GB of the testbench build of the test step"

A new fitter netlist comes in without synthesizing the rest again. After ``make synth-fit`` (or
``make synth``) has written it to build/synth, ``make gls SYNTH_FROM=build/synth`` copies every
linked part whose netlist there is newer than ours. The top is never copied, because its netlist
differs per build. The other parts read every RTL file, so a changed fitter makes the flow
synthesize them again, which took under 5 minutes each here.

Mutants
-------

dv/mutants/table.tsv has 170 rows over every RTL and library file except the two wrappers of the
register-file models, which only connect ports and take no operator. tak_top.v has only five lines
that take an operator, where one row per 80 lines would give eight. Each row names the run that
kills it. 154 rows are killed by their named runs, 16 are proved equivalent (dv/mutants/equivalent)
in ``make mutants-eqy``, and none is waived or survives. ``make mutants`` and ``make ci`` fail the
mutant step when more than two enabled rows are waived, the limit of the Tacking-AM requirements
(Verification and sign-off). m87 left the table because its line is gone (the multipliers of the
hit places are now instances of tak_fit_prod_hit), and m77 because it does not build. m167 is the
same fault on the same line as m113, because the stale number of m113 hid its line from the quota
draw. Rows are only added, so both stay, the table marks m167 as a duplicate, and the 170 rows hold
169 distinct faults.

CI runs the rows of the folders in dv/mutants/ci only. Its closing run ran the 131 rows of its
share, with 115 killed, 16 proved equivalent and none waived, each row on its drawn line. The rows
on tak_bank and tak_top run in ``make mutants`` only, although the requirements put each unit's
share in CI, because a build of either testbench costs minutes of CPU. A tak_bank row took 301 s of
CPU on average with its killing run, against 25 to 31 s for a row on the other unit testbenches,
where ccache leaves only the two or three changed files to compile. An earlier run of ``make ci``
over every row killed 140 rows, and the others (m67, m82, m113, m150, m167 and m177 to m185) were
killed in ``make mutants`` runs of those rows alone (``MUTANT_IDS``). m67 (tak_csr) is killed by the
testbench's limit of 2,000 cycles on a register access, because the SPY_DATA read of
diag_spy_reset gets no response. ``make mutants-eqy JOBS=2`` proves the 16 rows in 277 s of CPU and
243 s on two jobs, on a machine shared with other runs. The longest proof is m59 (67 s, 44 s of
CPU) and the largest m58 (280 MB).

apply.py used to take the line nearest to a row's number that read the row's old text, and 66 of
the 170 numbers had gone stale as the RTL was edited. Five rows had therefore run on other lines
than they were drawn on, all with the same text as the drawn line:

.. csv-table::
   :header: "Row", "Drawn on", "Run on before", "Result on the drawn line"

   "m33", "tak_penc.v:144, road push in S_ROADS", ":158, trailer push", "killed by
   tak_bank/small_bank, cycle watchdog"
   "m38", "tak_spy.v:409, rd_valid_reg reset", ":369, read_frozen_reg reset", "killed by
   tak_spy/random"
   "m102", "tak_ingress_event.v:492, expected tag update", ":481, mode set update", "killed by
   tak_ingress/tags, once the testbench compared the expected tag"
   "m109", "tak_ingress_port.v:116, push up to the stop tag", ":114, push while run is set", "killed
   by tak_ingress/run_clear_lag"
   "m113", "tak_penc.v:210, release_reg reset", ":219, chk_release_reg reset", "killed by
   tak_bank/flush_readout"

Each number is now the line drawn at the row's drawing commit, followed to today's tree with git
blame --reverse and, separately, a walk over the diffs of every commit in between. Both gave the
same line for the 166 rows whose line was never edited. m99 and m107 follow lines whose text was
edited after the draw (the diff walk pairs the edited line), m86 a line that moved into
tak_fit_prod_hit.v (git blame -C traces it) and m177 the guard of the coordinate copy, whose always
block moved whole into the same file (followed by reading both versions). No drawn line is gone.
apply.py now applies a row only at its number and fails when that line does not read the old text,
and draw.py skips every line that a row stands on. ``make mutants-check`` (part of ``make mutants``
and ``make ci``) checks every row that way in under a second. It shows that each row reads its old
text at its number, not that the number is still the drawn line, so an edit that moves a line of
the same text onto the number passes. dv/mutants/follow.py follows every number across committed
edits with git blame --reverse and lists the rows whose line was edited or removed, but it is run
by hand, not in CI.

m38, m102 and m109 were run with their test fields set to the folder, so that every run of the
folder was tried until one killed the row, and m113 on flush_readout, the run that kills m167. m33
stops the readout, so only the tak_bank watchdog of 400,000 cycles stops its runs. Its first run,
small_bank, hit the wall-clock limit of 283 s (ten times the run's recorded time) at -O0 on a
loaded machine, and named alone it hit the 600 s limit of a named run. Run by hand, the same binary
reached the watchdog after 441 s of CPU in small_bank and after 542 s in flush_readout and
reset_mid. A named run now gets 1,200 s (``MUTANT_TIMEOUT``), and with that ``make mutants``
(``MUTANT_IDS=m33``) saw the watchdog kill m33 in small_bank after 485 s of CPU.

m102 shows in STATUS[31:24] the tag that the next event would start with, one above the open
event's tag, and it survived while no testbench read the expected tag during an event.
tb_tak_ingress now compares that tag with its model's tag of the open event in every cycle from the
one after the header to the one before the trailer, and checks that it reads 0 once run clear has
made the ingress forget it, also while a busy check-pattern holds back the start of waiting words.
tak_ingress/tags kills m102, and each of the 22 runs of the folder fails on it when run by hand. A
copy of the testbench that printed every comparison with 0 showed the mutant reading the waiting
words' tag (182 in run_clear) instead of 0 in 37 of the 40 held cycles of run_clear and 38 of
run_clear_lag, while it read 0 at the points without waiting words. The other 14 killed rows on
tak_ingress were run again with the new checks, and each is still killed by its named run.
dv/mutants/survivors lists no row.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

Only seven of the 16 rows are proved by eqy (m22, m28, m58, m100, m106, m141 and m142), where the
requirements name eqy or mcy. m59, m64, m65 and m90 are proved by Yosys equiv scripts and m49, m50,
m80, m139 and m140 by SymbiYosys miters, all in the same step. The first four stay on their scripts
because eqy does not decide them within a CI budget. tak_comb_gather as one partition with the sby
strategy (bitwuzla, depth 2) had not closed after 150 s, and its default partitioning gives 2,915
partitions of about a second each. The partitioning of tak_fit_slot alone took about three
minutes, and m59 with the sby strategy at depth 3 ended with the head_data partition unknown after
72 s of CPU.

m22, m28, m58 and m100 are proved by eqy at the shipped sizes, and m59 by a Yosys equiv induction
at the shipped sizes (dv/mutants/eqy/tak_comb_fetch.ys). The eqy configs of m22, m28 and m58 start
both copies from one power-up state with every flop at zero, because the sby strategy of eqy
leaves the product's power-up state as x and its induction cannot pair an x state with the
mutant's. A reset may come in any cycle, but other power-up states are not covered. m22 and m58
hold the input to headers until the first header is taken, the framing rule of the design document
(Framed streams). m59 holds the hit store to the order in which the hitbuf links a bucket (chain b
never has a next hit that chain a lacks, and the second head pointer is valid only with the
first). eqy could not close m59, because the x states of its induction give counterexamples that
no reset reaches. Each of the four sequential proofs compares the changed flop only in the cycles
where it is read, through a wire of the wrapper in dv/mutants/eqy that both copies share by name.
m100 keeps the layer ports, the event logic and the tag tracker as black boxes, and the ninth port
of the mutant, which drives nothing, is removed before the comparison.

m139 and m140 change only how tak_ram_1p fills its macros (m139 tiles the fitter constants and the
three spy buffers from the 2048 x 39 macro instead of the 256 x 64 one, and m140 writes ones into
the unused pad bits of the last macro column). eqy cannot relate two memories word by word, and
flops at the shipped sizes (about 640 kbit for the pattern RAM) are out of reach. So m139.sby and
m140.sby track one free macro line (an anyconst) in both copies and prove by k-induction at depth
2, at the shipped sizes of every build the row changes, that the data bits of that line, the read
registers whose last read was that line and rd_data after such a read stay equal, assuming the two
copies equal on the tracked line and the read registers in the first cycle.

The miters of m80, m49 and m50 put the product and a copy with the row applied side by side on the
same inputs and close by k-induction (smtbmc, with yices for m80 and bitwuzla for m49 and m50).
They hold at the sizes they are built at, which are smaller than the shipped ones. m80 resets the
pointer of tak_fit_delay to all ones, which moves every word one slot down, so we pair each mutant
state with the product state whose pointer is one higher and whose words sit one slot up. m80.sby
proves at depth 2 that the pairing lasts and keeps the outputs equal, for the four delay lines of
the fitter with a 2-bit word in the flop RAM (4 s of CPU). m49 and m50 (tak_bank_stage) let the
hits and inits in flight through a flush or reset, or send hits on every layer during it. They only
change the match and kill flops of a context that no init has cleared since the flush, and a
context is read only after the init of a header sent after the flush. tak_bank_stage.sby proves
that tak_bank and tak_penc (one bank of two patterns) give the same outputs from the same power-up
state, at depth 4 with lemmas over the contexts cleared since the flush, the end markers in the
tree and the readout sequence (about 15 s of CPU each with bitwuzla, against 110 s with yices). It
assumes that after the port reset and after a flush every item on the SM stream other than a
header follows a header, the rule that a_item_open of dv/check/tak_bank_chk.sv asserts in the unit
and top-level testbenches. Without it the miter of m49 fails at step 12, because a trailer right
after the reset marks context 0 done before any init has cleared its match flops, so no run that
keeps the framing rule can kill these two rows.

Each kind of proof was run once on a copy of the tree with a change that is not equivalent in place
of the row, and each failed. m106.eqy (sat strategy) failed on a lead_max that takes the smaller
lead, and m22.eqy (sby strategy) on a mon_en_reg loaded with the inverted header bit. The Yosys
equiv scripts left unproven $equiv cells for tak_comb_gather.ys with taken[l] taking the larger of
its two arms or with the suffix sums joined by an OR, for tak_fit_slot.ys with the rounded residual
inverted or with the last residual left out of g_res, and for tak_comb_fetch.ys with
walk_pend_a_reg loaded from the inverse of next_a. The miters failed in their base case, m80.sby
with the read address of tak_fit_delay one higher, tak_bank_stage.sby with hit_reg loaded from the
inverted hits and m140.sby with the write data of tak_ram_1p inverted, and a data bit flipped on
write or on read fails both m139.sby and m140.sby, which share their miter. The other rows' proofs
were not run on a changed copy.

Test notes
----------

These notes give the detail behind the test weaknesses of the known issues. An entry that needs
no more detail, such as those on the proofs' sizes and lemmas, code coverage and the model
self-test, is given there only.

run_resume_at clears run while one layer is late and sets it again at a swept cycle. The
specification (Joining, run and the expected tag) gives no delay from an accepted word to the
forgetting of the expected tag, so a set after the last word of the stop tag may find the tag kept
or forgotten. With seed 245 the block forgot it when run was set again 9 or more cycles after the
late layer's tlast of the stop tag was taken, and kept it from 2 to 8 cycles (rounds 31 to 37),
starting an empty event with the old tag plus one, flagged TAG_AHEAD, which took the join drops.
The model used to forget the tag as soon as every word of the stop tag had been taken, so the run
failed there. In round 31 the block sent an end-event word of tag 98 with DROPPED 6 and the flags
TAG_AHEAD and JOIN_DROP, where the model expected no event 98 and the six drops in event 99, and
the errors of rounds 38 to 43 were only the seven extra events carried in EVENTS and the TAG_AHEAD
counter. From such a set the model now runs one instance that keeps the tag and one that forgets
it, drops every instance that the block's words refute, and the block's words and counters must
follow one of them whole, so the run passes. run_resume_mixed keeps one m_mon end-event word after
the second such stop from the scoreboard, so that m_mon no longer follows the outcome that m_track
shows, and passes only if the scoreboard refuses the mix.

After a stop whose tlast never arrives on one layer, that layer stays in push mode and the
expected tag is never forgotten. diag_stop_lost_tlast shows both sides. Without a flush, traffic
resumed 127 tags on is dropped and counted in one event until the tags come round. After a flush,
only the first event loses that layer's words, which the port drops while the layer joins.

* The expected tag (STATUS[31:24]) is checked in tb_tak_ingress only, from the cycle after the
  header to the cycle before the trailer, and with 0 at one point after run clear in run_clear,
  run_clear_lag and run_edge and in the 40 cycles in which check-pattern holds back a start there.
  Between events and while words wait after a port reset or a flush it is not compared. tb_tak_top
  compares STATUS with the model only when no event is open, so the path through tak_csr is not
  checked during an event, m102 was not run against tak_top, and whether a STATUS read in the cycle
  of a start returns the value before the update (Requests that meet) is not checked.
* The testbench gives a counter clear and run to the model in the cycle of the write response,
  ahead of that cycle's hit and m_track words, and the flush of the same write after them.
  clear_at_drops sweeps the clear across a burst of idle drops on all eight lanes (36 offsets), and
  clear_at_ends across six end-event words let go in consecutive cycles (14 offsets), each round
  reading all 23 counters and checking the counts against the words taken from the measured cycle
  of the clear. The clear never changes run there. run_stop_clear_at and run_start_clear_at do
  both in one write, but around only noise hits, so the road and track counters stay near 0. A
  clear with a flush under traffic is run by reset_first_flush_clear, right after the port reset,
  and by half of the flushes of stress_cut_flush. No planted bug was run against clear_at_drops or
  clear_at_ends.
* The run_*_at runs check IDLE_DROPS against the joining rules applied to a log of every hit word
  taken and every CTRL response, besides all 23 counters and every output word. Their traffic is
  built so that the event that takes the join drops never depends on when the block starts an
  event, and run_flush_at flushes only while the first event is still open at the ingress, so
  restarts under running traffic with layers at different places in their events are not run.
  random_run clears run at random cycles under random traffic with output stalls, half of the time
  with the counter clear, but sets it again only once the block is idle and the lanes are quiet. No
  planted bug was run against these runs.
* Two of the three full-size random runs draw without +all_shapes, so an event that may run with
  six layers keeps layers 6 and 7 short there. random_full_all_shapes draws every shape over 120
  events with five timeout cuts, one on layer 6 and one whose late words come in the same cycles as
  the next event's first words. It passed in its last run, with 12.0 s of CPU.
* The bank unit test cuts traffic with a one-cycle flush or a reset of one to four cycles at a road
  or trailer, at a check road or the end of a check, and at random cycles of the SM stream. The road
  checker of the formal harness (dv/check/tak_bank_road_chk.sv) is bound only at 64 patterns or
  fewer, so flush_eight (eight banks of 32) and the runs at 512 patterns are checked against the
  testbench's own list of expected items alone.
* The random test cuts a layer by the timeout only after the block has drained, so that the cut
  falls in the layer's pause. It draws no cut of a queued event and no second cut of a layer, since
  cuts are at least two events apart, and draws a word of an older tag ahead of the late words on
  layers 0 to 5 only, because on layer 6 or 7 ahead of a 6-layer event the count of the late words
  could fall in either event. cut_order sends both orders, and stress_skew_cut draws cuts of queued
  events and second cuts. Note that a model that forgot the cut on the older word gives the same
  counts and flags when the late words meet an 8-layer event, so only the rounds of cut_order that
  pass a 6-layer event tell them apart.
* The random test stops the lanes before a flush, drops the events still queued after it and never
  draws a flush within two events of a cut. stress_cut_flush and the last step of timeout_cut do.
  After a flush in traffic, m_mon words of an event discarded before it sent anything on m_track
  are checked for framing only, because their mode set is known only from an end-event word.
* The port reset and flush runs at chosen moments (reset_at_* and flush_at_*) stop the traffic in
  one state each and require a transfer on every port at the first edge with rst_n high, or a word
  on every waiting lane in the first cycle with s_hit_tready high again after a flush. Flush does
  not say whether s_load_tready may rise later than s_hit_tready when the flush meets a pattern
  write in the bank tree or a check, so flush_at_load and flush_at_check only print that distance
  (0 cycles in every round run), while flush_at_idle requires the same cycle. After a flush the
  words are checked for framing only up to the first hit word taken.
* The testbench allows 8 cycles between a COMMIT write and an event start before it requires the
  event to take the commit. mode_at_start sweeps the write from 9 cycles before to 9 cycles after
  the first words of an event, and the event took the commit up to a write taken 2 cycles after its
  first words, and the next event from 3 cycles on, in both directions of the change. No port
  shows the event start itself.
* After a flush with the hit inputs running, the join drops of slow layers are counted in the next
  event started, so their split between the first two events after the flush cannot be predicted.
  cov_flush_streaming therefore sends the next events only after every lane has sent the rest of
  the cut event and 30 more cycles.
* flush_stalled requires each port to send its closing word at once after the held beat. Flush in
  the interface specification also lets a port send further words of the events in flight first,
  so a design that does so fails that run while meeting the specification. track_flush_full checks
  the rule as written, with the words after the held beat compared as a prefix.
* No port shows when the fitter's output store is full. The release sweeps (track_release_first and
  track_release_mid) let a held m_track go at every offset from 0 to 319 cycles behind events of
  256 to 769 combinations, and the 64-entry track FIFO and the 64 tracks of dedup's store fill well
  inside that range, but the cycle in which they fill was not observed. The s_hit check of these
  runs does not judge tready during a flush.
* The top-level testbench does not see when the ingress pops a word or which event is current at a
  pop, so the spy tests match each layer tap against every write count that fits and name a layer
  word by its own tag. The m_mon and m_track taps are matched exactly.
* The testbench master always strobes all four bytes, so diag_strobe and diag_flush_twice force
  ``s_axil_wstrb``, ``s_axil_awaddr`` and ``s_axil_wdata``, and diag_spy_read_meet,
  diag_check_tree_busy and diag_meet_same_register force ``s_axil_arvalid`` to place a read against
  a write. The overflow of the check result FIFO is tested only on the one-bank build.
* diag_check_after_load and diag_check_tree_busy judge a check start by a STATUS read accepted in
  the cycle before the start takes effect (STATUS[0] and STATUS[3]). Only one-pattern packets are
  used, and the judged cycle falls on a busy bank tree only for starts 4 to 6 cycles after the
  header, so a pattern write in the tree inside a packet of several patterns is not tried. Note
  that the cycle right after the packet's tlast reads idle before the bank tree turns busy. A start
  judged there is accepted, and in every such round the check found the pattern just written.
* Every row of Requests that meet in the interface specification has a top-level run, but STATUS
  is read in a cycle the block updates it only by meet_status_load, and only for STATUS[3]. Most
  other fields change at moments no port shows to the cycle, and STATUS[5] is not read at its
  update. STICKY is read at its update in diag_meet_read and CHECK_STATUS in diag_check_ovf_read. A
  COMMIT in the cycle the ingress applies the pending set is placed only by the sweep of
  mode_at_start. The runs that meet an end-event word (diag_meet_read, diag_meet_clear,
  diag_meet_sticky and diag_meet_release) let a held m_track go in one chosen cycle and must reach
  the cycle of the rule and the cycles on either side. The model takes register writes other than
  CTRL at the handshake, so these runs check the outcome themselves.
* The reset testbench's traffic is modest: 17 events in five bursts on three patterns, two untagged
  commits, one interrupt, one flush, one load offered with run set and one check-pattern run that
  fires two patterns. It never cuts a layer by the timeout, runs a 6-layer event, commits by tag or
  uses the spy. Its one flush cut m_track inside a frame and m_mon between frames on the RTL and the
  netlist, so a closing word on m_mon has not been seen, and inside the flush window any prefix is
  accepted, so a port that stops early is not caught there. The counters, STICKY, COMMIT and
  ACT_MODE0 are compared at three quiet points only. The check that s_load_tready stays low with
  run set has been seen to fail only with s_load_tready forced high from outside the design, not on
  a planted fault in the RTL.
* The stress runs (stress_big to stress_repeat) keep eight active layers and never cut a layer by
  the timeout, flush or reset. Their skewed layers run with the timeout off or at 4,000 cycles,
  which no layer reached. Their watchdog fails a run after 20,000 cycles in which words are owed and
  no port transfers (400,000 in stress_combs, which fits 131,072 combinations), but a sink holding a
  valid beat counts as progress, so a stall of the testbench's own making never trips it.
* stress_skew_cut (seeds 251 and 252) holds one layer of every seventh skewed event, with the
  timeout at 4,000 cycles, so that only the timeout ends the event. About a third of the holds go
  on into the next event, which cuts the layer again, and every second hold slows both sinks to one
  beat in 20 cycles, so that the cut event waits behind older events. Both seeds drew 23 held
  events each, 9 and 10 second cuts, and 18 and 20 cuts behind older events. The point of each cut
  is exact, but the cycle of expiry is not checked, because the model has no cycles, so a timeout
  that expires some cycles late passes. With eight active layers the rule that a layer keeps the tag
  of its newest cut only cannot be seen at the ports, because both cuts give the same flags and
  counts. It would show on layer 6 or 7 of a 6-layer event, which stress_skew_cut does not run.
* stress_cut_flush (seed 253) flushes 32 times within two events of a cut, with both sinks
  stalling at random, while the late words are held, right after they went into the next event,
  right after they went with no event behind the cut, and just before an event that is cut. Half of
  the flushes also clear the counters. Each round compares the outputs as a prefix around the flush
  and reads all 23 counters. Whether the late words of the third kind had left the input FIFO when
  the flush took effect is not seen at the ports, and both outcomes meet the specification.
* meet_status_load (seed 254) places a STATUS read from 3 cycles before to 3 cycles after the
  header or the tlast of a load packet of 1 to 6 sectors, and must reach the cycle of each change
  of STATUS[3] and the cycle after it.

The last three runs were tried against the deliberate test bugs below, each applied to a copy of
the tree. Only the first changes the RTL, on the line that mutant row m158 quotes. The others
change the model or the testbench, so that it expects or sees what a block with that fault would
do, which shows that the stimulus reaches the case and that the run compares its outcome, but names
no RTL line. The RTL and testbench bugs were built with ``dv/run_tests.sh --builds one
dv/top/tak_top`` on the copy with its runs file cut down to the runs named, and the model bugs were
linked against the product's compiled testbench.

.. csv-table:: Deliberate test bugs for the timeout, flush and STATUS runs
   :header: "Bug", "Change in the copy", "Run", "Result"
   :widths: 30 34 16 20

   "the timeout expires at an eighth of TIMEOUT", "RTL, tak_ingress_event, ``timer_reg >= timeout``
   becomes ``timer_reg >= (timeout >> 3)``", "stress_skew_cut, both seeds", "fails in event 0, a
   skewed layer cut with TIMEOUT"
   "the layer keeps the tag of its oldest cut", "model, close_layer leaves late_tag alone while late
   words are owed", "stress_skew_cut, both seeds", "passes, see the rule of the newest cut above"
   "no second cut while late words are owed", "model, a layer that owes late words is not closed
   again", "stress_skew_cut, both seeds", "fails at the first second cut (DROPPED)"
   "the cut reaches the event queued behind the cut event", "model, closing a layer also cuts it
   after 0 words in the next event", "stress_skew_cut, both seeds", "fails at the first event queued
   behind a cut event"
   "late words dropped while an event is current count in the next event", "model, consume_active
   adds them to the pending late count", "stress_skew_cut, both seeds, and stress_cut_flush", "fails
   in all three (DROPPED)"
   "a flush keeps the pending late count", "model, the flush leaves
   late_drops", "stress_cut_flush", "fails in round 2, the first flush with late words and no event
   behind"
   "a clear written with a flush is lost", "model, a clear followed by a flush in the same cycle is
   taken back", "stress_cut_flush", "fails in round 1, the first flush with the clear (COUNTER0)"
   "a STATUS read returns STATUS[3] after the update of its own cycle", "testbench, the read data of
   STATUS carries the packet state after that cycle's handshake", "meet_status_load", "fails in the
   10 rounds read in the cycle of a header or a tlast"

What is not met
---------------

Each item below is an entry of the known issues (Known issues), under the section given, where
its figure and make target are.

* The whole design and the fitter's 1.5 ns stage rule are met before placement only (Timing).
* The unit runs of tak_comb and tak_ingress have negative setup slack before placement under the
  port budgets of their own runs (Timing).
* ``make pnr`` fails. dedup and fitrest end with hold at BC under the 20 ps margin, fitprodrest
  stops in global routing, eight partitions were not laid out on this tree, and the fitter's routed
  stage figure is not complete. The wires between partitions are in no layout, the port budgets
  leave them no time, and hold across a cut is timed by no run (Layouts).
* ``make pnr`` uses 512 patterns in no partition. The slice is laid out at 4 patterns and the group
  tile at 32 (Layouts).
* The netlist ran one top-level test, and the 16-cycle reset was not run on it (Gate-level runs).
* The ingress takes 8 hits per cycle within an event only. The rate case is not affected (Targets
  not met).
* The fitter's row accumulators are 37 bits wide where the requirements give 42. Every sum fits 37
  bits, and the fitter matches the C model bit for bit (Targets not met).
* Nine of the 16 mutant rows proved equivalent are proved by Yosys equiv scripts or SymbiYosys
  miters, where the requirements name eqy or mcy (Targets not met).
* The mutant rows of tak_bank and tak_top run in ``make mutants`` only and not in CI, although the
  requirements put each unit's share in CI (Targets not met).
* Comb, the fitter and dedup each miss their rate budget slightly. These budgets are the design's
  own, and the rate case meets its latency target (Targets not met).
* CI was not run on a machine of two cores (Continuous integration).
