Known issues
============

Each entry is a feature not yet built, a target not yet met, a weakness or a test that fails, with
its reason. A failing test stays in the suite and is listed in dv/known_failures as well as here.

Failing tests
-------------

No run fails. dv/known_failures is empty.

Sign-off items not done
-----------------------

* Only the bank group tile has been laid out (``make pnr PART=group``), and its first run was in detailed routing when this
  was written. After global routing it had +975 ps of setup slack at WC, +52 ps of hold slack at BC
  (with a 20 ps margin), no negative slack and 42% utilization, with 28,112 cells before placement.
  The front-end,
  road-path and control partitions have their wrappers (syn/tak_part_*.v, linted by
  ``make lint-syn``) but no layout run yet, because one layout here takes one to three hours and
  the machine holds one at a time. The fitter partition is one combination slot, 62,453 cells with
  7 register-file macros in ``make synth-fit``, just over the 60,000 cells that a layout here holds
  in memory, and it has not been split or run. The rest of the fitter (the product front end of
  477,738 cells, the track FIFO of 129,778 cells and the other slot) is not routed.
* ``make netlist-check`` compares partitions without RAM macros only, because the macros have no
  function in their Liberty files. That leaves the group tile. On the group's synthesized netlist
  the check proved equivalence in 2 minutes, and a copy of that netlist with one AND3 cell changed
  to an OR3 was found different in the fourth cycle. The routed netlist has not been checked yet,
  because its layout had not finished.
* The whole-design timing of ``make synth`` has not been read. The bank group part took 5 minutes
  and the fitter is linked from its 69-minute ``make synth-fit`` run, but the top part had not
  finished synthesis after more than three hours on a machine loaded to about 20 on 8 cores. The top part still
  synthesizes its own copy of each of the eight layer ports, hit-buffer layers, fetch units and spy
  taps, and took over two hours on a loaded machine. Linking those modules as parts of their own
  is the next step. Until the whole design is timed, the bank stage, penc, dedup, comb and ingress
  paths have only the unit figures of the README.
* The proof of bank and penc at 16 patterns is complete for the readout only. The readout proof
  (dv/formal/tak_bank_readout) replaces the pattern group by what the pattern and leaf proofs
  guarantee, with each event's fired set free and fixed at its header. It is proved unbounded by
  k-induction (smtbmc yices, depth 2) in ``make formal``, where it took 136 s of CPU and 141 s on a
  machine loaded to about 13 on 8 cores. Loads and readouts of both contexts interleave freely, with
  check-pattern events, a flush and a port reset at any cycle and PE backpressure. Every road is one
  of its context's fired patterns with its bitmap, reported once and in ascending order inside its
  header and trailer. Every trailer follows the last road and carries the fired count, every header
  carries its context's descriptor, a context is released only after its trailer is taken, and a
  check reports its roads to the csr and releases its own context. The induction needs lemmas over
  the PE FIFO, the candidate queue, the context records, the end markers in the tree and the
  reference's state. They are written in the harness for the readout build only, so the formal
  simulation in Verilator runs the properties of the reference but not the lemmas.

  Its cover tasks, also in ``make formal``, show that the assumptions leave these scenes reachable.
  The roads of a check are reached at step 16 and context 1 read out while context 0 loads again at
  step 24. Without resets, flushes, checks, pattern writes or PE stalls, context 0 is read out a
  second time at step 33 (events n and n+2 in context 0, n+1 in context 1, one road each). An
  unconstrained search reached the same scene at step 33 as well, but took 17 minutes. Readouts
  of 16 roads are covered only by the whole harness's cover task in ``make formal-deep``. A search
  for two of them in the readout build, without resets, flushes, checks or stalls, got to step 56
  in 12 minutes without reaching the second (it needs about step 55, the third about step 77). Two
  things are not covered by the proof. It assumes, without proof, that the group's fired flops hold
  the matching rule's set when the leaf is loaded, with the tree drained and the firing rule
  settled. The pattern proof shows the match, kill and fired flops of one pattern against the rule
  under any order of inputs, but not that the settle count and the end marker give the tree enough
  cycles. The harness has one bank of one group, so the pick of the lowest group in tak_bank_slice
  and of the lowest bank in tak_penc are covered only by the unit tests.

  The whole harness with its patterns (dv/formal/tak_bank) is still bounded at depth 18 (steps 0
  to 17, abc bmc3) in CI. That checks every road of context 0 after a reset or a flush, every
  header and every event without roads through its release, but not the trailer and release after
  roads (first reached at step 18), the roads of a check (step 19) or the readout of context 1 (not
  reached by step 25). BMC costs seconds per step up to step 16, two minutes for step 17 and more
  than half an hour for step 18, and two full swaps at the largest event of the harness (two hit
  beats, 16 roads) take about 100 cycles. BMC of the readout model is no cheaper, because its cost
  also doubles per step from about step 15 (abc bmc3 took 33 s for step 19 and 82 s for step 20).

Targets not met
---------------

* dv/mutants/table.tsv has 162 rows over every RTL and library file. The two wrappers of the
  register-file models, which only connect ports, take no operator, and tak_top.v has five such
  lines where one per 80 lines would give eight. In the closing run of ``make ci`` (which ran every
  row, see below), 140 rows were killed by their named runs, three are proved equivalent by eqy in
  the mutant step (dv/mutants/equivalent, m106, m141 and m142), and eight are waived as equivalent
  on an argument alone (dv/mutants/waived), the limit of 5%. Ten rows survive and are listed in
  dv/mutants/survivors, which the mutant step reports without failing, the way a listed failing
  run does not fail the tests. m65 adds one more pass of the suffix sums in tak_comb_gather, whose
  writes fall outside the array, and an eqy proof with one partition per bit closed in about 430 s
  of CPU, too slow for CI. m80, m82, m87, m90 and m150 (tak_fit_delay, tak_fit_prod and
  tak_fit_slot) survive their named run, tak_fit/rate, and m49, m50, m113 and m167 (the bank stage
  and tak_penc) survive dv/unit/tak_bank. These nine have not been analyzed, so they are either
  equivalent or gaps of the unit tests. m67 (tak_csr) was stopped by the wall-clock time-out, which
  is no kill, so it is undecided. Row m77 left the table because it does not build.
* A mutant row whose run cannot start counts as killed. When ``make mutants`` runs only tak_fit
  rows with MUTANT_IDS, the tak_fit testbench stops at once because its result folder, which the
  test step makes, does not exist, and the runner takes that stop as a kill. The kills recorded
  for m80, m82, m87, m90 and m150 before the closing run were of this kind. In ``make ci`` the
  test step makes the folder first for the rows that run after it, but the order is not enforced.
* CI runs the mutant rows of the folders in dv/mutants/ci only. The rows on tak_bank and tak_top
  run in ``make mutants``, because a build of either testbench costs minutes of CPU: the tak_bank
  rows took 301 s of CPU each on average with their killing run, against 25 to 31 s for a row on
  the other unit testbenches, where ccache leaves only the two or three changed files to compile.
* The CPU time of the final ci target has not been measured as a whole. The closing run of
  ``.ci/run`` ran every mutant row, because the ci target had lost its list of CI's mutant folders
  in a merge, and took 442.5 core-minutes and 4,556 s on 8 slots with a synthesis, a layout and the
  full-build tests running beside it. Its per-job figures give about 124 core-minutes for the steps
  that CI now runs, which is within the 150 core-minutes of the budget but was not run as such.
  Since then the readout proof and its covers have joined ``make formal``, which took 6.1
  core-minutes (user plus system) and 371 s on a machine loaded to about 13, so CI comes to about
  127 core-minutes.
* The fitter's stages meet 1.5 ns only before placement. The first run of ``make synth-fit``
  (tak_fit alone at 1,500 ps, slow corner, before placement) gave -64 ps in a combination slot and
  -37 ps on the 19 x 9 partial products of t. After the slot was changed, the second run gave
  +152 ps and +183 ps for the two slots. Placement, buffering and wires are not in these figures.
  Note that ABC pads every path of a module up to its slowest one, so most stages of a slot sit
  close to the worst figure whatever their logic depth.
* In the fitter's own run the write enable of the constant store reaches the RAM address through
  one mux and misses by 14 ps, because the port budget of the unit run takes 40% of the period.
  Inside tak_top the enable comes from a flop.
* The ingress sends 8.00 hits per cycle within an event but spends three more cycles per event
  (the tlast pop, the trailer and the header), 7.64 hits per cycle overall on 64-hit events
  (``make test``, dv/unit/tak_ingress throughput). The rate case is not affected.
* Comb takes 2.017 cycles per rate-case road against a budget of 2, and 1.036 against 1 for
  single-combination roads, because headers and trailers take their own beats on the combination
  stream (``make test``, dv/unit/tak_comb rate runs).
* The fitter's row accumulators are 37 bits wide instead of the 42 bits of the specification.
  Every sum of eight 34-bit products fits 37 bits exactly, and the corrected sums B are 42 bits, so
  the results are the same bit for bit.

Design weaknesses
-----------------

* The road readout still closes one loop across the pattern array in a single cycle, though no
  longer through every leaf encoder. tak_penc picks the lowest of the eight registered bank heads,
  and its take moves that bank's candidate queue, while the loops through the leaf encoders stay
  inside one bank. Composed from the unit runs (head register, penc, queue registers), the loop has
  about +2,176 ps of slack before placement, and tak_penc alone has +289 ps in
  ``make synth SYNTH_TOP=tak_penc``, where the 40% input and output budgets stand in for the
  registers. The wire delay across the array is not in these figures.
* Each of layers 6 and 7 keeps one set of closed tags, either the run of 6-layer events or the tag
  of a timeout cut. When a 6-layer event ends without the layer's tlast while late words of a
  timeout cut are still due on that layer, the run replaces the cut tag. Those late words then
  reach the head as behind words, counted and flagged TAG_BEHIND in an 8-layer event or dropped
  without count in a 6-layer event, where Timeout counts them without a flag. No run covers the
  case.
* A layer tap of the spy treats words popped with no event current and the next current event as
  two events, even when they carry the same tag. That happens only when the expected tag was
  forgotten or flushed between a late word of a closed event and an event with the same tag. The
  spy unit test checks this choice, and no top-level run reaches the case.
* The check-pattern result FIFO is a 256-entry flop FIFO, so CHECK_RESULT is read through a 256 to
  1 mux of 12 bits ahead of the register read mux. This path has not been timed.
* tak_fifo works only for DEPTH below 2^COUNT_W, because s_ready compares the count with DEPTH cut
  to COUNT_W bits. Every instance meets this today, and nothing checks it at elaboration.
* After a stop whose tlast never arrives on one layer, that layer stays in push mode and the
  expected tag is never forgotten, so traffic that resumes at an unrelated tag is dropped for up to
  about 250 events. The specification asks software to flush before such a restart (review row
  23). diag_stop_lost_tlast shows both sides. Without a flush, traffic resumed 127 tags on is
  dropped and counted in one event until the tags come round. After a flush, only the first event
  loses that layer's words, which the port drops while the layer joins (JOIN_DROP).
* After a flush, a layer whose upstream is more than four events ahead of the others has its
  words dropped as bad tags, and the following events time out on that layer. This follows from
  the ahead limit of 4 and is the specified behaviour.
* The simulation models of the ASAP7 RAM macros hold their output while not read and return the
  old word on a read of the word being written. The macros' Liberty files give timing only, so this
  behaviour is assumed, not taken from the macros.
* The toy detector's sector constants come from an SVD. Generating them again with another LAPACK
  can change the committed file dv/tests/cases/toy_constants.txt, which is the reference.

Verification weaknesses
-----------------------

* CI runs the one-bank build only. The full-build runs (dv/top/tak_top/runs.full) run in
  ``make test`` and ``make test-full``, which took 22.6 core-minutes of CPU, 1,168 s of it for the
  build, so in CI the readout of eight banks of 512 is covered only by the bank unit test's run with
  eight banks of 32. The full-size random runs draw without +all_shapes, so there an event that may
  run with six layers keeps layers 6 and 7 short, and late words never arrive with the next
  event's first words.
* The bank unit test (dv/unit/tak_bank) measures the readout rate on one bank of 512, two banks of
  512 and eight banks of 32. Eight banks of 512 run only in the full-build top-level runs, which
  check the road order but do not measure the rate.
* The FIFO, credit, pattern and leaf proofs close by k-induction or PDR at small sizes. The
  ingress FIFO is proved at 8 and 16 words, where the RAM wrapper is a flop model, and the 512-word
  FIFO of the build tiles register-file macros that the proof does not see. The lemmas of these
  proofs name internal registers, so a renamed register fails the proof. The fitter's credit proof
  cuts tak_fit_prod, tak_fit_slot and tak_fit_delay, so it says nothing about the data.
* The bank harness narrows its stimulus to two-bit superstrips, the descriptor fields the bank
  reads and at most two hit beats per event, and it models the ingress start gate, the check
  sequence and the load port's idle rule itself. The leaf proof assumes that the candidate queue
  takes only a valid candidate and never in a load cycle, which the bank harness asserts only
  within its bound.
* Code coverage (``make coverage``) is measured on the one-bank build only. The full build is not
  instrumented, because coverage of its 4,096 pattern instances would multiply its build and run
  time. The bank count changes only loop bounds and generate counts, but whether the full build
  adds coverage points was not checked. rtl/lib/tak_ram_1p_model.v is not instantiated in the
  one-bank build, so it has no figure.
* The functional coverage of dv/top/tak_top/tak_cov.svh samples the block's ports and three
  internal points: the event start in the ingress, the COMMIT write in the csr and the units' idle
  bits. A commit counts as mid-event when an event is open on some hit port as the testbench drives
  it. A 7-of-8 fit is a majority track whose bitmap holds seven layers, and saturation is taken
  from the tracks sent, after duplicate removal.
* The block starts an event later than the reference model would, so the model learns which event
  took a commit from the generation in the block's end-event words. After a flush it learns the set
  in force from STATUS and COMMIT, because the event that took a commit may have been discarded.
* The random test cuts a layer by the timeout only after the block has drained, so that the cut
  must fall in the layer's pause. A cut of an event queued behind others is not drawn, and the
  planned cut is an error when the block does not make it.
* The random test stops the lanes between words before a flush and drops the events still queued
  after it, so that every layer resumes at one tag. A flush is never drawn within two events of a
  cut, and the case of late words waiting for the next event at a flush is tested only by the last
  step of timeout_cut. After a flush in traffic, m_mon words of an event discarded before it sent
  anything on m_track are checked for framing only, because their mode set is known only from an
  end-event word.
* The testbench allows 8 cycles between a COMMIT write and an event start before it requires the
  event to take the commit.
* The specification gives no delay from a word accepted at a hit port to the event start that it
  causes. After a flush with the hit inputs running, fast layers can start the next event while
  slow layers still drop the rest of the cut event while joining, and those drops are counted in
  the next event started, so their split between the first two events after the flush cannot be
  predicted. cov_flush_streaming therefore sends the next events only after every lane has sent
  the rest of the cut event and 30 more cycles. The model takes a flush in the cycle of its write
  response, as Registers gives it, and other register writes at the write handshake.
* tak_csr has no unit test. Byte strobes, COMMIT[10] and [31:24], check-pattern, the spy registers
  and SIZES are exercised by the top-level tests, with the csr, check-pattern and spy checkers
  bound there.
* The top-level testbench does not see when the ingress pops a word, so the spy tests match each
  layer tap against every write count that fits its position and the words accepted by the freeze.
  The m_mon and m_track taps are matched exactly. Nor does it see which event is current at a pop,
  so the spy tests name a layer word by its own tag, and a test that sends a word with a foreign
  tag (diag_spy_tagfault) names that word's event itself.
* The testbench master always strobes all four bytes, so the strobe test (diag_strobe) forces
  ``s_axil_wstrb``, ``s_axil_awaddr`` and ``s_axil_wdata`` for its partial writes, and
  diag_spy_read_meet forces ``s_axil_arvalid`` to place its reads. A release of the spy in the
  cycle of a freeze is tested only in the spy unit test, and the overflow of the check result FIFO
  only on the one-bank build.
* diag_check_after_load checks that a start is never refused while a STATUS read of the same cycle
  shows the datapath idle. The converse, a start refused while the state before the write shows
  the bank tree busy, is not checked.
