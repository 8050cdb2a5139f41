Known issues
============

Each entry is a feature not yet built, a target not yet met, a weakness or a test that fails, with
its reason. A failing test stays in the suite and is listed in dv/known_failures as well as here.

Failing tests
-------------

* dv/top/tak_top diag_spy_timeout (seed 42) fails. Two events around the one that the timeout
  closes end with counts that differ from the model: one reports 63 hits where the model expects
  62, the next 1 dropped word where the model expects 3. Flags, roads and tracks agree. The run
  passed on the spy test's own branch and fails since the scoreboard learned commits from the
  block's generations, so it is not yet known whether the model's accounting of late words or the
  ingress is wrong. Until that is settled, the hit and dropped counts of events next to a timeout
  must be taken as unverified.

Features not built
------------------

* The coverage target does not exist, so the 90% line and branch figure is not measured.
* ``make pnr`` does not exist, so no layout figure has been measured.
* The formal proof of context swap and kill (``make formal``) passes bounded at depth 17. That
  covers the readout of the first event while the second loads, but not the second context's
  readout. It runs outside CI.
* The full-size build (8 banks) simulates about ten times slower than the one-bank build, so it
  runs only the seven runs of dv/top/tak_top/runs.full. Its rate runs send 60 events rather than
  300, so the 99th-percentile latency they report is the largest of 60. The other top-level tests
  run on one bank. The full-build runs are not part of CI. They run in ``make test`` and
  ``make test-full``, which took 22.6 core-minutes of CPU (1,168 s of it compiling the full
  build), so in CI the readout across eight banks is not tested.

Targets not met
---------------

* The timing of the full-size design has not been measured. ``make synth`` synthesizes it
  hierarchically, with the fitter linked from its own run, but the first run stopped after
  45 minutes on the flow's module-size threshold, which needs an area for the black-boxed fitter.
  The configuration now keeps every module. The second run was stopped unfinished, after
  45 minutes in synthesis, to free the machine for the tests. The synthesis of tak_fit alone takes about 70 minutes, and the slang front end gives
  every instance of a parameterized module (the 128 bank groups, the 24 constant RAMs) its own copy,
  so the full run takes well over an hour.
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
* After a stop whose tlast never arrives on one layer, that layer stays in push mode and the
  expected tag is never forgotten, so traffic that resumes at an unrelated tag is dropped for up to
  about 250 events. The specification asks software to flush before such a restart (review row 23).
* After a flush, a layer whose upstream is more than four events ahead of the others has its
  words dropped as bad tags, and the following events time out on that layer. This follows from
  the ahead limit of 4 and is the specified behaviour.
* The block starts an event later than the reference model would, so the model learns which
  event took a commit from the generation in the block's end-event words. In the random test every
  event waits in the model for its end-event word, which suits neither a layer cut by the timeout
  nor a flush with the outputs held. Those are covered by their own tests, where commits are
  written only at known event boundaries.
* The testbench allows 8 cycles between a COMMIT write and an event start before it requires the
  event to take the commit, because the interface does not give the delay from the write
  handshake to the ingress.
* The random test shapes every event so that it can run as a six-layer event, so layers 6 and 7
  are never longer than the shortest of layers 0 to 5.
* tak_csr has no unit test. Byte strobes, COMMIT[10] and [31:24], check-pattern and the spy
  registers are exercised by the top-level tests, with the csr, check-pattern and spy checkers
  bound there.
* The top-level testbench does not see when the ingress pops a word, so the spy tests match each
  layer tap against every write count that fits its position and the words accepted by the
  freeze. The m_mon and m_track taps are matched exactly.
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
