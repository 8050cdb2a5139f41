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
* dv/top/tak_top timeout_cut (seed 24) fails in rounds 1 and 4, where the late words of a layer
  cut by the timeout arrive in the same cycles as the first words of the next event. One late word
  is counted in the dropped words of the event after the next one (event 10 reports 2 dropped
  words and event 11 reports 1, where the model expects 3 and 0). The Timeout section counts each
  late word in the event current when it is dropped, or in the next event started, and either way
  that is the next event. The other four rounds, with the late words 40 to 300 cycles before or
  after the next event's words, agree with the model. Until the ingress is fixed the random test
  draws late words only before or after the next event's words, so the same-cycle case is tested
  by timeout_cut alone.
* dv/top/tak_top six_leftover (seed 25) fails in rounds 2 and 3. Two six-layer events (10 and 11)
  end before the layer 6 and 7 words of the first arrive, and the next event (12) has eight
  layers. The block judges those 26 words behind in event 12, which reports TAG_BEHIND and 26
  dropped words, where Active layers drops words of a six-layer event's tag that reach layer 6 or
  7 after that event has ended, up to their tlast, without count or flag. With a single six-layer
  event before the eight-layer one (rounds 0 and 1), or a six-layer event after it (rounds 4 and
  5), the block agrees with the model. The random test met the same case (random_seed3 at 300
  events, random_long at 400). Until the ingress is fixed, the random test keeps layers 6 and 7
  of an event that may run with six layers no longer than its other layers, and sends it only
  when the lanes of layers 6 and 7 are idle, so that such an event never ends before its layer 6
  and 7 words are in. Layers 6 and 7 are the longest layers only in events that surely run with
  eight.

Features not built
------------------

* ``make pnr`` does not exist, so no layout figure has been measured.
* The formal proof of context swap and kill (``make formal``) passes bounded at depth 17. That
  covers the readout of the first event while the second loads, but not the second context's
  readout. It runs outside CI.
* The full-size build (8 banks) simulates about ten times slower than the one-bank build, so it
  runs only the seven runs of dv/top/tak_top/runs.full. Its rate runs send 60 events rather than
  300, so the 99th-percentile latency they report is the largest of 60. ``make rate-full``, outside
  CI, runs both rate cases with 1,000 events on the full build, about 10 minutes each. The other
  top-level tests run on one bank.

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
* Layers 6 and 7 drop the late words of 6-layer events without count only for the events that
  ended in a row without that layer's tlast, at most the last 127. If the timeout closes the layer
  in an 8-layer event before those words arrive, or the layer skips more than 127 such events, the
  older words reach the head as behind words and are counted and flagged TAG_BEHIND. The
  specification states no such bound yet.
* After a stop whose tlast never arrives on one layer, that layer stays in push mode and the
  expected tag is never forgotten, so traffic that resumes at an unrelated tag is dropped for up to
  about 250 events. The specification asks software to flush before such a restart (review row 23).
* After a flush, a layer whose upstream is more than four events ahead of the others has its
  words dropped as bad tags, and the following events time out on that layer. This follows from
  the ahead limit of 4 and is the specified behaviour.
* The block starts an event later than the reference model would, so the model learns which
  event took a commit from the generation in the block's end-event words. After a flush it learns
  the set in force from STATUS and COMMIT, because the event that took a commit may have been
  discarded.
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
* The interface does not give the delay from a word accepted at a hit port to the event start it
  causes. A word dropped while a layer joins is counted in the next event started, so a drop that
  is accepted within that delay can land in either of two events. The flush tests therefore start
  the next event only after every layer has sent the rest of the cut event (cov_flush_streaming
  lets the hit streams run through the flush and then waits for them to finish the cut event).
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
  freeze. The m_mon and m_track taps are matched exactly.
* The testbench master always strobes all four bytes, so the strobe test (diag_strobe) forces
  ``s_axil_wstrb``, ``s_axil_awaddr`` and ``s_axil_wdata`` for its partial writes. A release of
  the spy in the cycle of a freeze is tested only in the spy unit test, and the overflow of the
  check result FIFO only on the one-bank build.
* Review rows 17 to 21 of doc/design_review.rst settle requests that meet in the specification,
  and no run exercises them yet.
* The simulation models of the ASAP7 RAM macros hold their output while not read and return the
  old word on a read of the word being written. The macros' Liberty files give timing only, so
  this behaviour is assumed, not taken from the macros.
* ``make ci`` took 1,740 s (29 minutes) on 8 cores, just inside its 30 minutes, with a synthesis
  job running beside it. The mutant rows on the top-level testbench and the bank's watchdog runs
  make up the longest chain, and the job pool leaves slots idle while a wide build waits for them,
  so the load stayed near 5 for much of the run.
* The toy detector's sector constants come from an SVD. Generating them again with another
  LAPACK can change the committed file dv/tests/cases/toy_constants.txt, which is the reference.
* Two mutants of dv/mutants/table.tsv survive and are waived in dv/mutants/waived, each with its
  reason: both change the reset value of a register that is never read before it is loaded. Row
  m32 left the table after it was drawn. It sat on a tak_penc register that was read only one
  cycle after it was loaded either way, so no test could kill it, and that register is now a wire.
