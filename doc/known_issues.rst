Known issues
============

Each entry is a feature not yet built, a target not yet met, a weakness or a test that fails, with
its reason. A failing test stays in the suite and is listed in dv/known_failures as well as here.
Today no test fails.

Features not built
------------------

* The coverage target does not exist, so the 90% line and branch figure is not measured.
* ``make synth`` and ``make pnr`` do not exist. No timing, area or layout figure has been measured,
  and the RAM wrappers have no ASAP7 macro mapping yet.
* The formal proof of context swap and kill (``make formal``, about 7 minutes) passes bounded at
  depth 17. That covers the readout of the first event while the second loads, but not the second
  context's readout. It runs outside CI.
* The full-size build (8 banks) simulates about ten times slower than the one-bank build, so it
  runs only the short runs of dv/top/tak_top/runs.full. Its rate runs send 60 events rather than
  300, so the 99th-percentile latency they report is the largest of 60. The other top-level tests
  run on one bank.

Targets not met
---------------

* The ingress sends 8.00 hits per cycle within an event but spends three more cycles per event
  (the tlast pop, the trailer and the header), 7.64 hits per cycle overall on 64-hit events
  (``make test``, dv/unit/tak_ingress throughput). The rate case is not affected.
* Comb takes 2.017 cycles per rate-case road against a budget of 2, and 1.036 against 1 for
  single-combination roads, because headers and trailers take their own beats on the
  combination stream (``make test``, dv/unit/tak_comb rate runs).
* The fitter's row accumulators are 37 bits wide instead of the 42 bits of the specification.
  Every sum of eight 34-bit products fits 37 bits exactly, and the corrected sums B are 42 bits,
  so the results are the same bit for bit.
* The fitter's stages have not been timed after placement. Synthesis of tak_fit alone at
  1,500 ps (``make synth-fit``, before placement) gave a worst slack of -64 ps in a combination
  slot, on the path from the row-sum delay RAM, which became a macro, to the correction add of
  stage 18, and -37 ps on the 19 x 9 partial products of t. Both paths were changed after that
  run (the RAM output is now registered, and t is formed from 13 x 9 partial products), so the
  run must be repeated. Note that ABC pads every path of a module up to its slowest one, so before
  placement most stages of a slot sit close to 1.45 ns whatever their logic depth.
* In the same run the write enable of the constant store reaches the RAM address through one mux
  and misses by 14 ps, because the port budget takes 40% of the period. Inside tak_top the enable
  comes from a csr flop.
* CI (``make ci``) takes about 24 minutes on 8 cores, longer than the ten minutes it aims at.
  The testbenches are compiled at -O0 to keep the top-level build short, so the two rate runs take
  about two and a half minutes each, and the mutant runs rebuild a unit test for each row.

Weaknesses
----------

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
* The toy detector's sector constants come from an SVD. Generating them again with another
  LAPACK can change the committed file dv/tests/cases/toy_constants.txt, which is the reference.
* tak_csr has no unit test. Byte strobes, COMMIT[10] and [31:24], check-pattern and the spy
  registers are exercised only by the top-level tests. The csr assertions
  (dv/check/tak_csr_chk.sv and tak_csr_check_chk.sv) and the spy assertions are not yet listed in
  dv/top/tak_top/files.f, so ``make test`` does not run them.
* The top-level testbench does not see when the ingress pops a word, so the spy tests match each
  layer tap against every write count that fits its position and the words accepted by the
  freeze. The m_mon and m_track taps are matched exactly.
* The testbench master always strobes all four bytes, so the strobe test (diag_strobe) forces
  ``s_axil_wstrb``, ``s_axil_awaddr`` and ``s_axil_wdata`` for its partial writes. A release of
  the spy in the cycle of a freeze is tested only in the spy unit test.
* On the full-size build, the run diag_check_full of dv/top/tak_top/runs.full checks all 4,096
  addresses in 21 group checks and 30 others. In three runs it took 197 to 223 s of CPU time and
  224 to 572 s of wall time, the longest on a loaded machine. It was run by hand on a binary
  built from rtl/tak_full.f, because dv/run_tests.sh builds the one-bank binary only.
* Two mutants of dv/mutants/table.tsv survive and are waived in dv/mutants/waived, each with its
  reason: both change the reset value of a register that is never read before it is loaded.
