Known issues
============

Each entry is an open item of this tree with its reason, its best figure and the make target that
measured it. A failing run stays in the suite and is listed in dv/known_failures as well as here,
and no run fails today.
The full figures and the history behind each entry are in the release notes (Tacking-AM release
1.0), and the details of the tests under Test notes there.

Layouts
-------

* ``make pnr`` fails on this tree. The entries below give each reason, and the release notes
  (Layouts) give every figure.
* dedup ends at +19 ps of hold at BC and fitrest at +7 ps, under the 20 ps margin of sign-off,
  after repair to 40 ps. Every other figure of both is met, the reset paths included
  (``make pnr PART=dedup``, ``make pnr PART=fitrest``).
* fitprodrest (the product front end without its hit places, 61,199 cells at 2 of its 16 hits per
  buffer on a 560 um die) stopped in global routing with 216 overflowing edges, 166 of them on M6,
  around its product store. A lower placement density for it is the next attempt and was not run
  (``make pnr PART=fitprodrest``).
* ingress, csrload, fitback, spy, ssmap, rw, group and combrest were not laid out on this
  tree, for lack of working time with one or two layouts at a time. The ingress's last layout met
  sign-off on the RTL and settings of this tree, csrload's on its RTL with hold repaired to 20 ps.
  The other six have only layouts of older RTL or settings, or none, and the run of combrest was
  stopped in placement to free memory for the closing CI run (``make pnr``).
* The fitter's stage figure over every path after routing needs the final port figures of fitback
  and fitprodrest, so trkfifo, fitprodhit, fitfront and fitrest fail ``make pnr`` on it. Before placement it
  is 1,289 ps at worst (fitback and fitrest), under the 1,500 ps of the stage rule
  (``make pnr-stage PART=<name>``).
* No partition holds 512 patterns, where the requirements (Build order) ask that ``make pnr`` use
  512. A 512-pattern slice is about 450,000 cells after synthesis, so the slice is laid out at 4
  patterns and the group tile at 32, and the reduced slice and rw (a window of 4 roads) do not
  stand for the timing of the full-size units (``make pnr PART=slice``, ``make pnr PART=group``).
* The wires between partitions are in no layout, and those that pass straight through a rest
  (5,159 bits of fitrest and 6,231 of toprest, most of them the products on their way to the slots)
  are taken out of the rest as well. The port budgets leave such a wire no time, because each end
  may use 60% of the period. A path across partitions is timed from end to end only before
  placement (``make synth``, see Timing), and after routing only where the fitter's stage figure
  adds the two ends of a path between fitter partitions, without the wire (``make pnr``).
* Hold across a cut is timed by no run. An input counts on 5% of the period (139 ps) of minimum
  delay from its driver, while sign-off holds the driving partition's output only to the 20 ps
  margin, and ``make synth`` times setup alone (``make pnr``).
* A partition's layout is started again when any RTL file changes, because the flow follows every
  source of the design, not only those of the partition (``make pnr``).
* No netlist of this tree's layouts was checked against its RTL (``make netlist-check``,
  ``make netlist-sim``).
* The next values of run and the flush reach the hit-buffer layers, the fetch units, the product
  front end and the track FIFO through the rest partitions (hitrest, combrest, fitrest) as port to
  port wires, so that route has two wires between partitions instead of one (``make pnr``).
* The netlist check cuts the RAM macros out of both sides, so their behaviour rests on the models in
  rtl/lib. For a fitter half or hitrest it compares the netlist with what syn/pnr_split.tcl or
  syn/pnr_cut.tcl cut from the RTL, so the cut itself is not checked (``make netlist-check``).

Timing
------

* The whole design is timed only before placement, with ideal clocks and without wires, with +461
  ps at 2,778 ps on an older tree (``make synth``). The linked parts enter the top's run as timing
  models, so a path across a part's boundary is timed on the model's arcs.
* The fitter meets its 1.5 ns stage rule only before placement, with +183 ps at 1,500 ps
  (``make synth``, its tak_fit part), and over every path across the partition cuts with 1,289 ps
  at worst (``make pnr-stage PART=<name>``). No routed figure over every path is complete (Layouts).
* tak_comb alone misses by 32 ps from the hb_hit_rd_data port to the hb_hit_rd_page port under the
  40% port budgets (``make synth SYNTH_TOP=tak_comb``). Linked with the tak_hitbuf netlist as in
  tak_top the walk has +1,751 ps, so the RTL was left unchanged, but that link was made by hand.
* tak_ingress alone misses by 70 ps from pend_tag[3] to pend_taken (12 levels), a path charged 40%
  of the period at each end that inside tak_top runs from tak_csr back to tak_csr
  (``make synth SYNTH_TOP=tak_ingress``). Its register-to-register figure (+687 ps) was timed only
  by hand on an earlier synthesis.
* The road readout closes one loop across the pattern array in one cycle, from the eight bank heads
  through tak_penc back to head_take. It has +2,179 ps in the whole design (``make synth``), but
  the wire delay across the array is not in that figure.
* CHECK_RESULT is read through a 256 to 1 mux of the 256-entry flop FIFO of check-pattern. It has
  +1,961 ps before placement (``make synth SYNTH_TOP=tak_csr``), which leaves out the wires of the
  3,072 flops, so we left the FIFO as it is.

Gate-level runs
---------------

* Reset from X was not run on the release 1.1 netlist. Its memory guard stopped it while Icarus
  compiled, with 3 GB left beside the csrload layout (``make gls GLS_STEPS=reset_x``).
* The self-test run on the netlist is selftest_lost, with copy upsets only, because the bank-flop
  upsets of selftest_upset_single need the RTL hierarchy (``make gls GLS_TEST=selftest_lost``).

* The netlist runs one top-level test only, diag_version with 12 events in 5,138 cycles, which
  passed on the one-bank netlist of this tree. The random, rate and reset runs were not tried on
  the netlist, where the part builds alone took about 40 minutes (``make gls GLS_STEPS=test``).
* The reset step passed on the netlist after a one-cycle reset only, and the 16-cycle reset was not
  run there for lack of time. It needs ``GLS_PROCESS_GB=12`` (9.4 GB in Icarus), above the default
  cap of 6 GB, so beside a large layout it stops on memory and fails
  (``make gls GLS_STEPS=reset_x GLS_PROCESS_GB=12``).
* Both steps simulate the combinational cells as assigns of their library functions, checked against
  the library models with two values only, and Verilator runs with two values, so X is seen only in
  the Icarus reset run. On the netlist tb_tak_top is built with ``TAK_GLS``, which leaves out the
  bound checkers and the coverage sampling inside the design (``make gls``).
* Each planted fault of dv/gls/plant.py was run once, and the cell without a model was shown to stop
  the Verilator build only, because the reset step was not run on that copy (dv/gls/run.sh, the
  script of ``make gls``).

Targets not met
---------------

* The ingress takes 8.00 hits per cycle within an event only, and 7.64 overall on 64-hit events sent
  back to back, because each event costs three more cycles (``make test-unit UNIT=tak_ingress``,
  throughput). The rate case is not affected, and the run fails only below 7.5 hits per cycle, so
  it guards the measured figure and not the target.
* Comb takes 2.017 cycles per rate-case road against its budget of 2, and 1.036 against 1 for
  single-combination roads, because headers and trailers take their own beats on the combination
  stream (``make test``, dv/unit/tak_comb rate runs).
* The fitter takes 1.999 combinations per cycle within an event against its budget of 2, holding
  cc_ready low in about one cycle in 2,000 while comb offers a beat, and the cause was not looked
  into (``make test-unit UNIT=tak_fit``, rate). One fitted candidate per cycle is met (1.878).
* Dedup takes 1.979 tracks per cycle against its budget of 2 on 40 events sent back to back, about
  2.5 cycles lost per event (``make test-unit UNIT=tak_dedup``, rate_long). The run fails only below
  1.9, and the rate case meets its latency target.
* The fitter's row accumulators are 37 bits wide where the requirements give 42. Every sum of eight
  34-bit products fits 37 bits and the corrected sums are 42 bits, so the fit is the same bit for
  bit (``make ci``, dv/unit/tak_fit).
* Ten of the 17 mutant rows proved equivalent are proved by Yosys equiv scripts (m59, m64, m65,
  m90) or SymbiYosys miters (m49, m50, m80, m139, m140, m223), where the requirements name eqy or
  mcy. eqy does not decide the first four within a CI budget, and it cannot relate the two memories
  of m139 and m140 word by word. m223 is equivalent only because tak_ingress_event moves the
  expected tag one tag per event, which eqy cannot see in the port, where that tag is a free input
  (``make mutants-eqy``).
* The mutant rows on tak_bank and tak_top run in ``make mutants`` only and not in CI, although the
  requirements put each unit's share in CI, because a build of either testbench costs minutes of CPU
  (301 s per tak_bank row against 25 to 31 s on the other testbenches, ``make mutants``).

Continuous integration
----------------------

* CI was not run on a machine of two cores, where its 78.7 core-minutes of CPU would take about 40
  minutes (``.ci/run``).
* The mutant rows on tak_csr (m196 to m198) need tb_tak_top, whose build costs about 18
  core-minutes, so they run in ``make mutants`` only, and the whole table was not run on this tree
  (``make mutants``).
* CI runs the one-bank build only. The readout of eight banks of 512 runs only in the full-build
  runs (``make test-full``), which check the road order but do not measure the rate, and CI has the
  eight-bank readout only in the bank unit test with 32 patterns per bank.
* ``make formal-fitsplit`` runs outside CI, because it needs the old tree from git. It compares the
  front end at 16 hits per buffer only, so the 2-hit store of the fitprodrest layout is compared
  with nothing, and the store's macros are black boxes whose contents are not compared.
* ``make mutants-check`` shows that each row reads its old text at its number, not that the number
  is still the drawn line, so an edit that moves a line of the same text onto the number passes.
  dv/mutants/follow.py follows the numbers across edits but is run by hand, not in CI.

Road chaining
-------------

* The chain queues hold 2,048 words each, and the queue model of the rate case still finds each
  full in up to 0.03% of cycles over 300,000 Poisson events, so ``s_chain_tready`` or the road path
  can stall rarely at the rate case. The 300-event rate run saw no stall (``make ci``, tak_pair
  chain_rate).
* CHAIN_LEVEL is not modelled by the C model, so the testbenches bound it but never compare it.
* tak_chain reports ``drop_count`` and ``idle_drop`` one and two cycles after the drop, so a counter
  clear that meets them may keep or lose those words. The model accepts either.
* The same-cycle meeting of an upstream and a local end-event word cannot be seen at the ports.
  chain_meets sweeps the upstream word from 7 cycles before to 8 after, and every outcome was the
  same (``make ci``).
* The tak_chain proof runs at queues of 4 words with tags 0 to 3 and does not check the FORM and TAG
  fault bits of the merged end-event word (``make formal``).
* Mutant row m213 is waived as equivalent, the first waiver of the table, because a Yosys
  equiv_induct could not hold the output buffer's count invariant. Of rows m217 to m219 on tak_csr, m218 and m219 are killed by
  tak_top/saturate (CHAIN and CHAIN_TIMEOUT read against the model), and m217 is undecided: 70
  tak_top runs passed on it before its run was stopped at a 50-minute limit, ahead of the chain
  runs that count upstream roads (``make mutants``).
* The whole design was synthesized on the tree before the chain's local event count in tak_top,
  the ingress's queued-word output and the forget of the expected tag that now reads it, which are
  a few gates (``make synth``). The forget follows the push decision of every port and ends in
  registers only, and it was not timed.

Design weaknesses
-----------------

* selftest_clear reaches the bank slices and groups as an ordinary port with the 40% budget, ORed
  there with the local copy of the flush, as tak_penc has always taken it. It is not registered at
  each partition top as run and the flush are.

* tak_csr has 708 lines with the self-test glue, over the split limit of about 600 lines that the
  design keeps to. The self-test registers already sit in the engine.
* The beat registers of check-pattern are not 0 while it is idle, as the design's bank path asks of
  both engines. They hold the last header, and the mux selects on busy, so nothing reaches the bank.
* The self-test proof closes for the engine against an abstract readout. That the real bank and
  penc give that readout with two checks in flight is checked only to depth 23, which holds one
  check, and the unbounded bank-side contract of the design's plan is not built
  (``make formal-deep``, tak_selftest wired).
* The engine synthesized as its own top (``make synth SYNTH_TOP=tak_csr_selftest``) has -171 ps on
  the port-to-port path from copy_rd_data to error_flag, which is charged both 40% port budgets.
  Inside tak_csr that path ends at the sticky register, and no path from copy_rd_data has less
  than +520 ps (``make synth SYNTH_TOP=tak_csr``).

* A layer outside push mode at a stop takes one word with a corrupted later tag at its event
  boundary as having passed the stop tag S, as the specification states, so its words of S are
  dropped and event S ends without them, flagged JOIN_DROP (``make test-unit UNIT=tak_ingress``).
* A word with a corrupted tag up to 127 tags ahead, pushed while run is set, becomes the newest tag,
  as the specification states. A stop then keeps every layer pushing up to that tag's tlast, so
  events are still taken with run clear, or keeps the expected tag when that tag never comes
  (``make test-top``, tak_top/stop_random_seed3).
* A corrupted tag on the lone end-event word of an empty event S hides the tlast of S, because the
  event has no other word, so a pushing layer stays in push mode as for a tlast that never arrives.
* A port's end-event tag taken while the expected tag is not known (after a flush or a forget)
  counts when it lies 0 to 4 tags after the first E, as the specification gives, so a layer whose
  last event before the restart lies 1 to 4 tags after the restart's first tag is finished at a
  stop with JOIN_DROP and its words of that event are lost (``make ci``, tak_top/stale_end_restart,
  rounds 4 and 5).
* A layer 129 or more events behind the others whose port takes an end-event word holds a tag that
  reads as at or after E, as that layer's words do under the tag rule, so a stop can finish it with
  JOIN_DROP. This was found by reasoning, and no run drives it.
* After a stop whose tlast never arrives on one layer, traffic that resumes at an unrelated tag is
  dropped for up to about 250 events. The specification asks software to flush before such a restart
  (Tacking-AM design review), and diag_stop_lost_tlast shows both sides (``make ci``).
* After a flush, a layer whose upstream is more than four events ahead of the others has its words
  dropped as bad tags, and the following events time out on that layer. This follows from the
  ahead limit of 4 and is the specified behaviour.
* A layer tap of the spy treats words popped with no event current and the next current event as two
  events, even with the same tag, which happens only when the expected tag was forgotten or flushed
  in between. The spy unit test checks this choice, and no top-level run reaches it
  (``make test-unit UNIT=tak_spy``).
* The simulation models of the ASAP7 RAM macros hold their output while not read and return the
  old word on a read of the word being written. The Liberty files give timing only, so this
  behaviour is assumed.
* The toy detector's sector constants come from an SVD, so generating them again with another
  LAPACK can change dv/tests/cases/toy_constants.txt, which is the reference.

Test weaknesses
---------------

* The top-level stop runs accept JOIN_DROP with or without TAG_AHEAD when run is set again before a
  layer is finished at a stop, but every round saw the finish first, because the block finishes the
  layer sooner than a second AXI4-Lite write can set run. The C model accepts TAG_AHEAD for a run
  set within 16 cycles of the finish, a window of its own that the specification does not give
  (``make ci``, tak_top/stop_dropped_rerun, stop_dropped_flush_rerun).
* The random stop runs start every layer's event in the same cycle and set run again only while
  every layer is between events once the next event has begun, so a stop racing layers at different
  places in their events is drawn only at the clear. Their plan for a held layer can also tell the
  model of a timeout cut that the block ends as ahead instead, which one seed showed on an earlier
  build (``make ci``, tak_top/stop_random).
* The expected tag (STATUS[31:24]) is compared in tb_tak_ingress only, and only from the cycle after
  a header to the cycle before the trailer. No run reads STATUS in the middle of an event, so the
  path through tak_csr is not checked then, and m102 was not run against tak_top
  (``make test-unit UNIT=tak_ingress``).
* No planted bug was run against clear_at_drops, clear_at_ends or the run_*_at runs. The clear never
  changes run in the first two, and the run_*_at runs never restart under traffic with the layers at
  different places in their events, which only stop_restart_far and stop_restart_sweep do
  (``make ci``).
* A stop with a layer that comes after the others, in a 6-layer mode on layer 6 or 7 after the stop
  has drained, is checked in the model's own tests only, and no top-level run sets it up
  (``make model-test``).
* The comb testbench cannot tell a flush that takes effect one cycle early, so it would pass if
  comb cleared on dp_flush_next instead of its copy. The hit-buffer, dedup, ssmap and fitter
  testbenches do fail on that (``make test-unit UNIT=tak_comb``).
* The bank testbench's flush cut now lands one edge after its chosen readout point, since the flush
  takes effect at the second edge after the testbench sets the next value, and the bounded bank
  proof reaches a flush one step later than before, so it covers flush cases one step shallower
  (``make test-unit UNIT=tak_bank``, ``make formal``).
* In reset_one_edge most one-edge resets in traffic come after the input words have been taken, so
  they meet outputs in flight more often than words queued at the inputs (``make ci``).
* load_wrap was shown failing on the RTL before the wrap mend on its pattern part only. The module
  table, sector table and constant-set parts were shown correct on a variant that loads at address
  0 (``make ci``).
* The model learns which event took a commit from the generation in the block's end-event words, and
  after a flush the set in force from STATUS and COMMIT, because the block starts an event later
  than the model would (``make ci``).
* The random test cuts a layer by the timeout only after the block has drained, never draws a cut of
  a queued event or a second cut of a layer, and draws an older word ahead of the late words on
  layers 0 to 5 only. cut_order and stress_skew_cut cover part of the rest (``make ci``).
* The random test never draws a flush within two events of a cut, and stops the lanes before each
  flush. After a flush in traffic, m_mon words of an event discarded before it sent anything on
  m_track are checked for framing only (``make ci``).
* Two of the three full-build random runs keep layers 6 and 7 short on a 6-layer event (no
  ``+all_shapes``), and random_full_all_shapes draws every shape over 120 events only
  (``make test-full``).
* The testbench allows 8 cycles between a COMMIT write and an event start before it requires the
  event to take the commit, and no port shows the event start, so mode_at_start judges the boundary
  only by its sweep of offsets (``make ci``).
* Flush does not say whether s_load_tready may rise later than s_hit_tready, so flush_at_load and
  flush_at_check only print that distance (0 cycles in every round run). After a flush the words are
  checked for framing only up to the first hit word taken (``make ci``).
* cov_flush_streaming sends the next events only after every lane has sent the rest of the cut event
  and 30 more cycles, because the split of the join drops between the first two events after a flush
  cannot be predicted (``make ci``).
* flush_stalled requires each port to send its closing word at once after the held beat, which is
  stricter than Flush in the interface specification, so a design that meets the specification could
  fail it (``make ci``).
* No port shows when the fitter's output store is full, so the cycle in which the track FIFO and
  dedup's store fill was not observed in the track runs (``make ci``).
* tak_csr has no unit test. Its byte strobes, COMMIT fields, check-pattern start, spy registers and
  SIZES are exercised by the top-level tests with the csr, check-pattern and spy checkers bound
  (``make ci``). The check-pattern sequencer and result FIFO (tak_csr_check) have a unit
  testbench of their own, dv/unit/tak_csr_check.
* The top-level testbench does not see when the ingress pops a word or which event is current at a
  pop, so the spy tests match each layer tap against every write count that fits and name a layer
  word by its own tag (``make ci``).
* The testbench master always strobes all four bytes, so partial writes and reads placed against a
  write are made by forcing the AXI4-Lite signals. The overflow of the check result FIFO is tested
  on the one-bank build only (``make ci``).
* diag_check_after_load and diag_check_tree_busy use one-pattern packets only, so a pattern write in
  the bank tree inside a packet of several patterns is not tried (``make ci``).
* STATUS is read in a cycle that the block updates it only by meet_status_load, and only for
  STATUS[3]. STATUS[5] is not read at its update, and a COMMIT in the cycle the ingress applies the
  pending set is placed only by the sweep of mode_at_start (``make ci``).
* The reset testbench's traffic is modest (17 events, one flush, one check-pattern run). It never
  cuts a layer by the timeout, runs a 6-layer event, commits by tag or uses the spy, and a closing
  word on m_mon after its flush has not been seen (``make reset-x``, ``make gls``).
* The stress runs keep eight active layers and never cut a layer by the timeout, flush or reset, and
  their watchdog counts a sink holding a valid beat as progress (``make ci``).
* stress_skew_cut does not check the cycle in which the timeout expires, because the model has no
  cycles. With eight layers it cannot see which cut a layer remembers, and a deliberate model bug
  that keeps the oldest cut passed it (``make ci``).
* stress_cut_flush does not see at the ports whether the late words of a cut without an event behind
  it had left the input FIFO when the flush took effect, and both outcomes meet the specification
  (``make ci``).
* The bank unit test measures the readout rate on one bank of 512, two of 512 and eight of 32 only.
  The road checker of the formal harness is bound at 64 patterns or fewer, so flush_eight and the
  512-pattern runs are checked against the testbench's own list alone (``make ci``,
  dv/unit/tak_bank).
* The FIFO, credit, pattern and leaf proofs close at small sizes (the ingress FIFO at 8 and 16
  words on a flop model), their lemmas name internal registers, and the credit proof cuts the data
  path, so it says nothing about the data (``make formal``).
* The bank harness narrows its stimulus to two-bit superstrips and two hit beats per event and
  models the ingress start gate, check sequence and load-port idle rule itself. The leaf proof
  assumes that the candidate queue takes only a valid candidate and never in a load cycle, which the
  bank harness asserts only within its bound (``make formal``).
* tb_formal_sim runs the formal harnesses in Verilator from random initial state with one fixed
  seed in ``make formal``.
* The model self-test (``make model-test``) compares sw/tak_regs.h with rtl/tak_defs.vh only where
  tak_defs.vh defines the field. The fields of BUILD and STATUS, the read-back bits of COMMIT,
  CHECK_STATUS, the valid bit of CHECK_RESULT, the control and status fields of the spy, the field
  shifts of ID and the counter indices are listed as not compared.
* Code coverage is measured on the one-bank build only, because instrumenting the 4,096 patterns
  of the full build would multiply its build and run time, and whether the full build adds
  coverage points was not checked. rtl/lib/tak_ram_1p_model.v is not in the one-bank build, so it
  has no figure (``make coverage``).
* The eqy proofs of m22, m28 and m58 start both copies from the all-zero power-up state only, and
  the miters of m49, m50 and m80 hold at sizes smaller than the shipped ones. The miter of m223
  drives the expected tag from a model of the rule in tak_ingress_event, not from the module
  itself, and cuts the layer FIFO out of both ports (``make mutants-eqy``).
* Mutant rows m227 and m228, which keep one tag of a pushed tlast after the stop tag has passed it,
  run on tak_top/stale_push_six in ``make mutants`` only, and were not run on this tree.
* m167 is the same fault on the same line as m113, so the 210 mutant rows hold 209 distinct faults.
  Rows are only added, so both stay (``make mutants``).
* The self-test cover points are counts printed by each run, not bins of ``make coverage``, and no
  run fails on a point it misses (Tacking-AM design, section Functional coverage).
* Match flops are held by force at two patterns only (200 and 201 on one bank, 2600 and 2601 on the
  full build), and no kill flop is upset. selftest_upset_match and selftest_contexts take the
  context of event n after a flush to be n mod 2, as the design numbers them. The interface does
  not fix that numbering, so a design that numbers the contexts the other way round would fail both
  runs while meeting the interface (``make ci``, ``make test-selftest-full``).
* The cycles per checked address end at the first SELFTEST_STATUS read that shows busy clear, which
  can be a few cycles after the run ended (``make ci`` and ``make test-selftest-full``,
  selftest_cycles).
* selftest_saturate runs outside CI, because it is the longest one-bank self-test run
  (``make test-selftest``).
