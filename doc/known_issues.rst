Known issues
============

Each entry is a feature not yet built, a target not yet met, a weakness or a test that fails, with
its reason. A failing test stays in the suite and is listed in dv/known_failures as well as here.

Failing tests
-------------

No test fails at present.
* dv/top/tak_top diag_spy_timeout (seed 42) fails. Two events around the one that the timeout
  closes end with counts that differ from the model: one reports 63 hits where the model expects
  62, the next 1 dropped word where the model expects 3. Flags, roads and tracks agree. The run
  passed on the spy test's own branch and fails since the scoreboard learned commits from the
  block's generations, so it is not yet known whether the model's accounting of late words or the
  ingress is wrong. Until that is settled, the hit and dropped counts of events next to a timeout
  must be taken as unverified.
* dv/top/tak_top cov_flush_streaming (seed 94) fails. It writes a flush while an event of 120 hits
  per layer streams in, with the hit inputs left running. Flags, roads and tracks agree with the
  model, but the dropped counts of the two events after each flush differ from it by 8 to 13
  words, one up and the next down. The model applies the flush at the AXI write handshake and the
  block a few cycles later, and the scoreboard stops skipping at the first hit accepted after the
  flush, so words accepted in between can be charged to different events. It is not yet known
  whether the model, the scoreboard or the block is wrong. The same cut with the inputs held for
  the flush (cov_flush_joining) passes. A failing run writes no coverage data, so this run adds
  nothing to ``make coverage``.

Features not built
------------------

* ``make pnr`` does not exist, so no layout figure has been measured.
* The coverage target does not exist, so the 90% line and branch figure is not measured.
* Only the bank group tile has been laid out (``make pnr PART=group``), and its first run had
  reached detailed routing when this was written. After global routing it had +975 ps of setup
  slack at WC, +52 ps of hold slack at BC and 42% utilization, with 28,112 cells before placement.
  The front-end, road-path and control partitions have their wrappers, linted by ``make lint-syn``,
  but no layout run. The fitter partition is one combination slot, 62,453 cells with 7
  register-file macros in ``make synth-fit``, just over the 60,000 cells that a layout here holds in
  memory, and it has not been run. The rest of the fitter (the product front end of 477,738 cells,
  the track FIFO of 129,778 cells and the other slot) is not routed.
* ``make netlist-check`` compares partitions without RAM macros only, because the macros have no
  function in their liberty files. That leaves the group tile. On the group's synthesized netlist
  the check proved equivalence in 2 minutes, and a copy of that netlist with one AND3 cell changed
  to an OR3 was found different in the fourth cycle. The routed netlist had not been checked yet.
* The formal proof of context swap and kill (``make formal``) passes bounded at depth 17. That
  covers the readout of the first event while the second loads, but not the second context's
  readout. It runs outside CI.
* The full-size build (8 banks) simulates about ten times slower than the one-bank build, so it
  runs only the seven runs of dv/top/tak_top/runs.full. Its rate runs send 60 events rather than
  300, so the 99th-percentile latency they report is the largest of 60. ``make rate-full``, outside
  CI, runs both rate cases with 1,000 events on the full build, about 10 minutes each. The other
  top-level tests run on one bank.
  300, so the 99th-percentile latency they report is the largest of 60. The other top-level tests
  run on one bank. The full-build runs are not part of CI. They run in ``make test`` and
  ``make test-full``, which took 22.6 core-minutes of CPU (1,168 s of it compiling the full
  build), so in CI the readout across eight banks is not tested.

Targets not met
---------------

* The proof of bank and penc at 16 patterns is not complete. Its harness (dv/formal/tak_bank)
  runs both contexts, check-pattern events, a flush and a port reset at any cycle and PE
  backpressure against a reference that sees only the ports of tak_bank and tak_penc. In CI it
  is bounded at depth 18 (steps 0 to 17). That checks every road of context 0 after a reset or
  a flush, every header and every event without roads through its release, but not the trailer
  and release after roads (first reached at step 18), the roads of a check (step 19) or the
  readout of context 1 (not reached by step 25). BMC costs seconds per step up to step 16, two
  minutes for step 17 and more than half an hour for step 18, and two full swaps at the largest
  event of the harness (two hit beats, 16 roads) take about 100 cycles. ``make formal-deep``
  runs the same harness deeper outside CI. The readout proof (dv/formal/tak_bank_readout) cuts
  the pattern group out and replaces it by what the pattern and leaf proofs guarantee, with
  each event's fired set free. PDR proved 3 of its 10 assertions and left 7 undecided in 15
  minutes, so it runs only in ``make formal-deep``. What is proved unbounded is one pattern's
  two contexts with its kill and firing rule and the leaf encoder's order. The tree and settle
  timing, the bank's candidate queue and the sequencing of tak_penc are covered by the bounded
  run and by simulation only. Closing the readout proof needs k-induction with invariants over
  the candidate queue, the PE FIFO and the context records.
* The timing of the full-size design has not been measured. ``make synth`` synthesizes it
  hierarchically, with the fitter linked from its own run, but the first run stopped after
  45 minutes on the flow's module-size threshold, which needs an area for the black-boxed fitter.
  The configuration now keeps every module. The second run was stopped unfinished, after
  45 minutes in synthesis, to free the machine for the tests. The synthesis of tak_fit alone takes about 70 minutes, and the slang front end gives
  every instance of a parameterized module (the 128 bank groups, the 24 constant RAMs) its own copy,
  so the full run takes well over an hour.
* The whole-design timing of ``make synth`` has not been read yet. The bank group part took
  5 minutes and 0.2 GB, and the fitter is linked from its 69-minute ``make synth-fit`` run (3.7 GB),
  but the top part, which still synthesizes its own copy of each of the eight layer ports, hit
  buffer layers, fetch units and spy taps, had run for over two hours on a machine loaded to about
  22 on 8 cores when this was written. Its timing step with the models of the group and the fitter
  follows the synthesis in the same run.
* The fitter's stages meet 1.5 ns only before placement. The first run of ``make synth-fit``
  (tak_fit alone at 1,500 ps, slow corner, before placement) gave -64 ps in a combination slot,
  on the path from the row-sum delay RAM, which became a macro, to the correction add, and -37 ps
  on the 19 x 9 partial products of t. After the slot was changed (the row sums registered after
  the delay RAM, d, t and the squares formed from partial products of at most 13 x 9 bits), the
  second run gave +152 ps and +183 ps for the two slots. Placement, buffering and wires are not
  in these figures. Note that ABC pads every path of a module up to its slowest one, so most
  stages of a slot sit close to the worst figure whatever their logic depth.
* In both runs the write enable of the constant store reaches the RAM address through one mux
  and misses by 14 ps, because the port budget of the unit run takes 40% of the period. Inside
  tak_top the enable comes from a flop.
* The ingress sends 8.00 hits per cycle within an event but spends three more cycles per event
  (the tlast pop, the trailer and the header), 7.64 hits per cycle overall on 64-hit events
  (``make test``, dv/unit/tak_ingress throughput). The rate case is not affected.
* Comb takes 2.017 cycles per rate-case road against a budget of 2, and 1.036 against 1 for
  single-combination roads, because headers and trailers take their own beats on the
  combination stream (``make test``, dv/unit/tak_comb rate runs).
* The fitter's row accumulators are 37 bits wide instead of the 42 bits of the specification.
  Every sum of eight 34-bit products fits 37 bits exactly, and the corrected sums B are 42 bits,
  so the results are the same bit for bit.

Weaknesses
----------

* A layer tap of the spy treats words popped with no event current and the next current event as
  two events, even when they carry the same tag. That happens only when the expected tag was
  forgotten or flushed between a late word of a closed event and an event with the same tag. The
  specification names such a late word's event by its own tag and does not say whether it is the
  same event. The spy unit test checks this choice, and no top-level run reaches the case.
* Each of layers 6 and 7 keeps one set of closed tags, either the range of 6-layer events or the
  tag of a timeout cut. When a 6-layer event ends without the layer's tlast while late words of a
  timeout cut are still due on that layer, the range replaces the cut tag. Those late words then
  reach the head as behind words, counted and flagged TAG_BEHIND in an 8-layer event or dropped
  without count in a 6-layer event, where the specification counts them without a flag. No run
  covers the case.
* The FIFO, credit, pattern and leaf proofs close by k-induction or PDR at small sizes. The
  ingress FIFO is proved at 8 and 16 words, where the RAM wrapper is a flop model, and the
  512-word FIFO of the build tiles register-file macros that the proof does not see. The lemmas
  of these proofs name internal registers, so a renamed register fails the proof.
* tak_fifo works only for DEPTH below 2^COUNT_W, because s_ready compares the count with DEPTH
  cut to COUNT_W bits. Every instance meets this today, and nothing checks it at elaboration.
* The fitter's credit proof cuts tak_fit_prod, tak_fit_slot and tak_fit_delay, so road_ready and
  every data word are free. It says nothing about the data.
* The bank harness narrows its stimulus to two-bit superstrips, the descriptor fields the bank
  reads and at most two hit beats per event, and it models the ingress start gate, the check
  sequence and the load port's idle rule itself. The leaf proof assumes that the candidate queue
  takes only a valid candidate and never in a load cycle, which the bank harness asserts only
  within its bound.
* A layer tap of the spy names an event by the tag of the word that follows a tlast. After a
  dropped bad-tag or behind word without tlast, the failing event on that layer carries the wrong
  name, and SPY_STATUS reports it missing on exactly the layer that failed, although its words are
  in the buffer (review row 22 in doc/design_review.rst).
* After a stop whose tlast never arrives on one layer, that layer stays in push mode and the
  expected tag is never forgotten, so traffic that resumes at an unrelated tag is dropped for up to
  about 250 events. The specification asks software to flush before such a restart (review row 23).
  diag_stop_lost_tlast shows both sides. Without a flush, traffic resumed 127 tags on is dropped
  and counted in one event until the tags come round. After a flush, only the first event loses
  that layer's words, which the port drops while the layer joins (JOIN_DROP).
* After a flush, a layer whose upstream is more than four events ahead of the others has its
  words dropped as bad tags, and the following events time out on that layer. This follows from
  the ahead limit of 4 and is the specified behaviour.
* The block starts an event later than the reference model would, so the model learns which
  event took a commit from the generation in the block's end-event words. After a flush it learns
  the set in force from STATUS and COMMIT, because the event that took a commit may have been
  discarded.
* The one-bank random runs draw every shape with +all_shapes. The full-size random runs draw
  without it, so there an event that may run with six layers keeps layers 6 and 7 short, and late
  words never arrive with the next event's first words.
* The random test cuts a layer by the timeout only after the block has drained, so that the cut
  must fall in the layer's pause. A cut of an event queued behind others is not drawn, and the
  planned cut is an error when the block does not make it.
* After a flush in traffic, m_mon words of an event discarded before it sent anything on m_track
  are checked for framing only, because their mode set is known only from an end-event word. The
  random test prints how many such words it saw.
* The random test stops the lanes between words before a flush and drops the events still queued
  after it, so that every layer resumes at one tag. A flush is never drawn within two events of a
  cut, and the case of late words waiting for the next event at a flush is tested only by the
  last step of timeout_cut.
* The testbench allows 8 cycles between a COMMIT write and an event start before it requires the
  event to take the commit, because the interface does not give the delay from the write
  handshake to the ingress.
* The random test shapes every event so that it can run as a six-layer event, so layers 6 and 7
  are never longer than the shortest of layers 0 to 5.
* Code coverage (``make coverage``) is measured on the one-bank build only. The full build is not
  instrumented, because coverage of its 4,096 pattern instances would multiply its build and run
  time. The bank count changes only loop bounds and generate counts, but whether the full build
  adds coverage points was not checked. rtl/lib/tak_ram_1p_model.v is not instantiated in the
  one-bank build, so it has no figure.
* The functional coverage of dv/top/tak_top/tak_cov.svh samples the block's ports and three
  internal points: the event start in the ingress, the COMMIT write in the csr and the units' idle
  bits. A commit counts as mid-event when an event is open on some hit port as the testbench
  drives it. A 7-of-8 fit is a majority track whose bitmap holds seven layers, and saturation is
  taken from the tracks sent, after duplicate removal.
* tak_csr has no unit test. Byte strobes, COMMIT[10] and [31:24], check-pattern and the spy
  registers are exercised by the top-level tests, with the csr, check-pattern and spy checkers
  bound there.
* The top-level testbench does not see when the ingress pops a word, so the spy tests match each
  layer tap against every write count that fits its position and the words accepted by the
  freeze. The m_mon and m_track taps are matched exactly. Nor does it see which event is current
  at a pop, so the spy tests name a layer word by its own tag, and a test that sends a word with a
  foreign tag (diag_spy_tagfault) names that word's event itself.
* The testbench master always strobes all four bytes, so the strobe test (diag_strobe) forces
  ``s_axil_wstrb``, ``s_axil_awaddr`` and ``s_axil_wdata`` for its partial writes. A release of
  the spy in the cycle of a freeze is tested only in the spy unit test, and the overflow of the
  check result FIFO only on the one-bank build.
* Review rows 17 to 21 of doc/design_review.rst settle requests that meet in the specification,
  and no run exercises them yet.
* The road readout still closes one loop across the whole pattern array in a single cycle.
  tak_penc picks the lowest of the eight registered bank heads, and its take moves that bank's
  candidate queue, while the loops through the leaf encoders stay inside one bank. Before
  placement the pick has +289 ps of slack in ``make synth SYNTH_TOP=tak_penc``, where the 40%
  input and output budgets stand in for the bank's head register and queue. The wire delay across
  the array is not in this figure and cannot be measured until a layout exists.
* The bank unit test (dv/unit/tak_bank) measures the readout rate on one bank of 512, two banks
  of 512 and eight banks of 32. Eight banks of 512 run only in the full-build top-level runs,
  which check the road order but do not measure the rate.
* diag_check_ovf_read finds the cycle in which the 257th address of its check reaches the full
  result FIFO from fired counts read at the same offsets after the start, and it takes a count
  read in the cycle of an address as the count before that address, as the specification gives
  for the counters. The specification does not say this for CHECK_STATUS, so a failure of that run
  may come from either rule.
* diag_check_after_load judges a check start only where its STATUS read is taken in the same
  cycle, and fails if that never happens. It checks that a start is never refused while STATUS
  shows the datapath idle. The converse is not checked, and the block does accept some starts
  whose STATUS read shows the bank tree busy, because the specification does not give the cycle
  in which a start is judged.
* diag_spy_read_meet presents its SPY_DATA read with the write, or holds it back by forcing the
  testbench master's arvalid so that it is taken one to three cycles after the write. It fails if
  no read is taken in the cycle of its write or in the cycle of the write response.
* The reference model starts an event on a late word of a layer closed by the timeout, which the
  specification forbids (Event start and end), and so keeps the expected tag after such words
  arrive behind a stop. Its outputs still agree when the next event has the next tag, so
  diag_stop_late resumes at that tag and checks the idle datapath and the forgotten expected tag
  against the specification by hand.
* The whole-design timing of ``make synth`` sees the bank group and the fitter through timing
  models written by their own runs. A model gives setup and hold at each input and the delay from
  the clock to each output, with ideal clocks and no wires, so a path through the group or the
  fitter is timed only up to its first and from its last register. The 128 groups share one
  model, so any difference between their placements is not in the figure.
* The bank unit test (dv/unit/tak_bank) reads out one or two banks. Readout across all eight
  banks, where the pick changes bank, runs only in the full-build top-level runs.
* The simulation models of the ASAP7 RAM macros hold their output while not read and return the
  old word on a read of the word being written. The macros' Liberty files give timing only, so
  this behaviour is assumed, not taken from the macros.
* ``make ci`` has not been run as a whole since its CPU budget was set, so its wall time on two
  cores is not measured. Its steps were run one at a time, each with an empty ccache, and
  dv/run_tests.py reported the user and system time of every job: lint 113 s, elab 281 s, the
  model self-test 18 s, the unit testbenches 1,118 s and the one-bank top-level testbench 725 s,
  37.6 core-minutes together. The mutant rows are given in the last two entries, and the coverage
  builds and ``make formal`` are not in these figures.
* The toy detector's sector constants come from an SVD. Generating them again with another
  LAPACK can change the committed file dv/tests/cases/toy_constants.txt, which is the reference.
* dv/mutants/table.tsv has 162 rows over every RTL and library file (two wrappers of the macro
  models, which only connect ports, take no operator, and tak_top.v has five such lines where one
  per 80 lines would be eight). In the last runs of ``make mutants``, one row at a time with
  MUTANT_IDS, 122 rows were killed, each by the run it now names. Three rows are proved
  equivalent by eqy in every run of the mutant step (dv/mutants/equivalent, ``make mutants-eqy``):
  m106 and the two tak_ram_1p_model rows m141 and m142. Eight are waived on an argument in
  dv/mutants/waived, the 5% limit, among them m58 (the reset value of comb's page register, which
  every header loads before a trailer reads it), m59 (chain a of a comb_fetch walk never ends
  before chain b) and m64 (``<`` or ``<=`` in a minimum whose arms are then equal). m65 (an extra
  pass of the suffix sums that writes outside the array) survives, so the mutant step fails until
  it is settled. eqy proves m64 and m65 with its default partitions in about 430 s of CPU each,
  which is too long for CI, and a single partition of tak_comb_gather did not close in minutes.
  The runs were stopped before 28 rows had run: the 22 rows on tak_top and the tak_bank rows m49, m50,
  m113, m165 to m168, m175 and m176. m30, m31, m34, m36 and m37 name the runs that killed them
  before the bank readout and register changes, and were not run again since. m77 left the table
  because it does not build.
* CI runs the mutant rows of the folders in dv/mutants/ci, and the eqy proof of every row in
  dv/mutants/equivalent whatever its folder (about 30 s of CPU for the three). The other rows on
  tak_bank and tak_top run in ``make mutants``, because a build of either testbench costs minutes of CPU: the tak_bank
  rows took 301 s of CPU each on average, with their killing run, against 25 to 31 s for a row on
  the other unit testbenches, where ccache leaves only the two or three changed files to compile.
  The rows in CI come to about 55 core-minutes, so with the steps above CI needs about 93
  core-minutes before coverage and ``make formal`` are added.
