Known issues
============

Each entry is a feature not yet built, a target not yet met, a weakness or a test that fails, with
its reason. A failing test stays in the suite and is listed in dv/known_failures as well as here.

Failing tests
-------------

No run fails today. The reset testbench on a mixed netlist of ``make gls`` (outside CI) failed at
cycle 44 after reset on s_load_tready until synthesis kept each synchronous reset as the last gate
ahead of its flop, and it passes now on the whole netlist (Synthesis and layout in the design
document).

tak_top/stress_tracks, written against the specification, found that the trailer count TRACKS
wrapped modulo 2^16 instead of saturating at 0xFFFF. Its first event fires all 512 patterns of the
bank with 256 combinations each and sends 131,072 tracks, and the block sent 0 and added 0 to
COUNTER8. tak_dedup now holds the count at 0xFFFF, and the run passes.

reset_first_flush and reset_first_flush_clear, written against the specification, found two
faults in IDLE_DROPS (COUNTER9) when a CTRL write is taken in the first cycle after the port reset
while every layer drops words with run clear. The word still in a port's input register when a
flush took effect was emptied without being counted, and a counter clear missed the drop counts
still on their two-cycle way to the counter, so words taken just before the clear survived it. The
port now counts that word, judged with run as it was when the word was taken, and tak_csr discards
the idle drops that arrive in the two cycles after a clear, so both runs pass.

The reset testbench (``dv/gls/reset_x.sh``), written against the specification, also found
m_track_tlast and m_mon_tlast at X from the end of reset until the first word left on their port,
with tvalid low, on the RTL. Both tlast registers are now reset with tvalid, and the testbench
passes on the RTL of the formal and one-bank builds.

Two runs written against the specification failed until the ingress was changed, and both
pass now. diag_cut_six found that a 6-layer event ending on
layer 6 or 7 replaced the tag of a pending timeout cut, so the late words of the cut were flagged
TAG_BEHIND or not counted. cut_order found that a layer closed by the timeout could not start an
event while it held a word behind the cut tag at its head, which Event start and end allows, so the
event started late and its dropped words were split between two events. Only a late word of a cut
or a 6-layer leftover at the head now keeps a layer from starting an event.

Sign-off items not done
-----------------------

* Not every unit has a routed layout yet. Layout runs one partition at a time (memory), and each
  took 4 to 36 minutes on 6 cores here, with up to 17.5 GB for rw and 23.2 GB for the rest of the
  hit buffer, whose die is sized for its 2,817 port bits, which leaves no room for a second job. Two
  starts of the spy were killed by the kernel for lack of memory while other builds ran beside them,
  which we do not count as attempts. The layout table of the README lists every partition laid out
  so far. Twelve of them routed with no unrouted net, no router DRC violation and no negative setup
  or hold slack at WC and BC, at 2,778 ps with the one syn/config.mk and syn/constraint.sdc.
  pencmon, fitfront and hitlayer were laid out before the SDC gave run, flush_busy and dp_flush 20%
  of the period, so they hold those inputs to 40%. Only spy and later partitions were synthesized
  with the final reset map, and the layouts of csrload and the ingress predate the IDLE_DROPS fixes.
  The dedup layout was stopped in detail routing when the time ran out, in its second iteration with
  4,987 violations left and 16.5 GB in use, which is not counted as an attempt. Of tak_top, this
  leaves tak_dedup, the rest of tak_comb (combrest), the back half of the fitter slot (fitback), the
  other slot and the rest of the product front end (fitprodrest) without a layout. fitprodrest can
  only be laid out at a reduced store of 2 hits per buffer (60,648 cells after synthesis, against
  292,270 at the product's 16), which leaves out most of the fan-out of the constant block to the
  eight hit places. The wires between partitions are in no layout, and the reduced partitions (slice
  at two groups, rw at a window of 4 roads) do not stand for the timing of the full-size units. The
  group tile is from an earlier run under the SDC of that time, which put the port delays on the
  ideal clock edge, and was timed for setup at WC and hold at BC only.
* The port delays of a partition refer to the clock pin of one of its registers
  (``-reference_pin``), so that after clock tree synthesis a port launches and captures like a
  register on the same tree. The first layout of fitfront, with the delays on the ideal clock
  edge, stopped in clock tree synthesis after 5,921 hold buffers with -128 ps of hold left. A
  second attempt with a virtual port clock whose latency was set to the mean insertion delay after
  clock tree synthesis (251 ps) routed with -12 ps of hold at BC on 17 outputs, because the routed
  tree was 108 to 149 ps at BC and 177 to 242 ps at WC. The reference pin keeps the spread of the
  tree between registers, about half of it at most for a port. fitfront routed with +16 ps of hold
  at BC, which is under the 20 ps margin that repair aims at but not negative.
* The ingress has no clean layout after two attempts. The first had -245 ps of setup at WC
  (total -1,591 ps) from the inputs run, flush_busy and dp_flush, which reach the newest-tag
  register through about 40 levels and had 40% of the period as input delay. They come from the
  run and flush state registers of tak_csr through at most one compare, so syn/constraint.sdc now
  gives these three inputs 20% of the period in every unit, with that reason. Register to register
  the first layout needed 2,170 ps, and every other figure of it was met. The second attempt, with
  20%, stopped in global routing, where detailed placement after the repair could not place four
  repeaters (DPL-0036), probably between the 32 register-file macros at 42% utilization. A lower
  utilization or a wider macro halo for this partition was not tried.
* ``make netlist-check`` cuts the RAM macros out of both sides of its miter, because their liberty
  files have no function. Each macro's outputs become free inputs shared by the RTL and the
  netlist, and its inputs become outputs that must match, so the check covers the logic around the
  macros and every connection to a macro pin, but not the macros' behaviour, which rests on the
  models in rtl/lib. On the group's synthesized netlist the check proved
  equivalence in 2 minutes, and a copy of that netlist with one AND3 cell changed to an OR3 was
  found different in the fourth cycle. The routed group netlist is proved equivalent to the RTL
  (``make netlist-check PART=group``, 27 s).
* The netlist check does not decide every routed partition. ``dprove`` proved the routed netlists of
  pencmon, hitlayer, hitrest, fetch, slice, trkfifo, rw, csrload, ssmap, spy and the bank group tile
  equivalent to their RTL, but left fitfront undecided after 400 s, the ingress after 254 s and
  fitprodhit after 838 s. For those, ``make netlist-sim`` ran the routed netlist in Icarus beside
  its RTL from unknown state on 20,000 cycles of random inputs and compared every output bit that
  the RTL gives as 0 or 1, with no mismatch (6,371,936 bits for fitfront and 5,439,184 for
  fitprodhit). That is a simulation, not a proof, and random inputs reach little of the ingress's
  event logic. The check of a fitter half or of hitrest compares the netlist with what
  syn/pnr_split.tcl or syn/pnr_cut.tcl cut from the RTL, so the cut itself is not checked.
* The whole design is timed only before placement, with ideal clocks and without wires
  (``make synth``). The linked parts enter the top's run as timing models written from their own
  netlists, so a path that crosses a part's boundary is timed on the model's arcs. The ten spy taps
  are still synthesized one by one inside the spy's part, because they use three entry widths.
* The fitter meets its 1.5 ns stage rule only before placement. In the last ``make synth`` its part
  at 1,500 ps has +183 ps (a combination slot) and +781 ps in the partial-product stage, after each
  hit place of the product front end became a module of its own (tak_fit_prod_hit). With the eight
  hit places in one module the stage missed by 77 ps in ``make synth-fit``, and by 6 ps in the run
  before the row copies of the coordinate, which were the two attempts at it. We have not shown
  which part of the change gave the 858 ps, and ABC's mapping of a large module varied by tens of
  picoseconds between runs before. Only fitfront, fitprodhit and trkfifo of the fitter have a
  routed layout, and their longest register-to-register paths after routing are 1,361, 1,356 and
  1,079 ps at WC.
* ``make gls`` runs one top-level test and the reset testbench on the synthesized one-bank netlist
  (1,469,595 cells, 189,366 flops, 236 macros), and both pass. tb_tak_top runs diag_version only,
  which sends 12 events with roads and tracks and reads ID and SIZES. On the netlist, tb_tak_top
  leaves out the bound checkers and the coverage sampling inside the design (``TAK_GLS``), and
  Verilator runs it with two values, so X is seen only in the Icarus reset run. The reset step
  needs 9.4 GB in Icarus and runs only with ``GLS_PROCESS_GB=12``, above the default cap of 6 GB,
  so beside a large layout it stops on memory and fails. Both steps simulate the combinational
  cells as assigns of their library functions, which were checked against the library models with
  two values only. The reset testbench holds rst_n for 16 cycles on the netlist. The part netlists
  of this run came from ``make synth`` with the tak_ingress_port part and the top synthesized
  again after the last RTL change.

Targets not met
---------------

* dv/mutants/table.tsv has 170 rows over every RTL and library file except the two wrappers of the
  register-file models, which only connect ports and take no operator. tak_top.v has only five
  lines that take an operator, where one row per 80 lines would give eight. In an earlier run of
  ``make ci`` that ran every row, 140 rows were killed by their named runs. Since then, in
  ``make mutants`` with MUTANT_IDS set to them, m82 and m150 are killed by tak_fit/flush and the
  new tak_fit/ties, m67 (tak_csr) by top/tak_top diag_spy_reset, whose SPY_DATA read gets no
  response and is failed by the testbench's limit of 2,000 cycles on every register access, and
  m113 and m167 (tak_penc) by the new run
  unit/tak_bank flush_readout, which flushes in the cycle in which a trailer is taken or a check
  road leaves. m177, drawn on the row copies of the hit coordinate in tak_fit_prod_hit, and m178 to
  m185, drawn on the track FIFO in register-file banks, are killed by tak_fit/reset. m64, m65 and
  m90 are proved equivalent by Yosys equiv scripts in the mutant step (``make mutants-eqy``), which
  takes m64 out of the waivers, and m49, m50 and m80 by SymbiYosys miters in the same step. That
  gave 154 killed rows, nine proved equivalent (m106, m141 and m142 by eqy, m64, m65 and m90 by
  Yosys, m49, m50 and m80 by miters) and eight waived as equivalent on an argument alone. Seven of
  the waived rows have since been proved (below), and m87 left the table because its line is gone
  (the multipliers of the eight hit places are now instances of tak_fit_prod_hit). That leaves 170
  rows, 154 killed, 16 proved equivalent (dv/mutants/equivalent) and none waived, and no row
  survives. The
  Tacking-AM requirements (Verification and sign-off) allow at most two waived rows, and ``make
  mutants`` and ``make ci`` now fail the mutant step when more than two enabled rows are waived. The
  requirements name eqy or mcy for the proofs, but only seven rows are proved by eqy. m59, m64, m65
  and m90 are proved by Yosys equiv scripts and m49, m50, m80, m139 and m140 by SymbiYosys miters.
  The closing run of ``make ci`` ran the 131 rows of its share (below), with 115 killed, 16 proved
  equivalent and none waived. Row m77 left the table because it does not build.

  m22, m28, m58 and m100 are proved by eqy at the shipped sizes, and m59 by a Yosys equiv induction
  at the shipped sizes (dv/mutants/eqy/tak_comb_fetch.ys). The eqy configs of m22, m28 and m58 start
  both copies from one power-up state with every flop at zero, because the sby strategy of eqy
  leaves the product's power-up state as x and its induction cannot pair an x state with the
  mutant's. A reset may come in any cycle, but other power-up states are not covered. m22 and m58
  hold the input to headers until the first header is taken, which is the framing rule of the
  design document (Framed streams). m59 holds the hit store to the order in which the hitbuf links a
  bucket, where chain b never has a next hit that chain a lacks and the second head pointer is valid
  only with the first. eqy could not close m59, because the x states of its induction give
  counterexamples that no reset reaches. Each of the four sequential proofs compares the changed flop
  only in the cycles where it is read, through a wire of the wrapper in dv/mutants/eqy that both
  copies share by name. m100 keeps the layer ports, the event logic and the tag tracker as black
  boxes, and the ninth port of the mutant, which drives nothing, is removed before the comparison.

  m139 and m140 change only how tak_ram_1p fills its macros. m139 tiles the fitter constants and the
  three spy buffers from the 2048 x 39 macro instead of the 256 x 64 one, and m140 writes ones into
  the unused pad bits of the last macro column. eqy cannot relate two memories word by word, and
  mapping them to flops at the shipped sizes (about 640 kbit for the pattern RAM) is out of reach.
  So dv/mutants/eqy/m139.sby and m140.sby track one free macro line (an anyconst) in both copies and
  prove by k-induction at depth 2, at the shipped sizes of every build the row changes, that the
  data bits of that line, the read registers whose last read was that line and rd_data after such a
  read stay equal. The first cycle assumes the two copies equal on the tracked line and the read
  registers. Copies of the mutant trees with a data bit flipped on write or on read fail both
  miters. ``make mutants-eqy`` now proves 16 rows in 127 s of CPU (79 s on two jobs), against
  78 s for the nine rows before.

  The miters of m80, m49 and m50 put the product and a copy with the row applied side by side on the
  same inputs and close by k-induction (smtbmc with yices). They hold at the sizes they are built
  at, which are smaller than the shipped ones. m80 resets the pointer of tak_fit_delay to all ones,
  which moves every word one slot down. We pair each mutant state with the product state whose
  pointer is one higher and whose words sit one slot up. Every power-up state of either copy has
  exactly one partner, and dv/mutants/eqy/m80.sby proves at depth 2 that the pairing lasts and keeps
  the outputs equal, for the four delay lines of the fitter at their own depths and delays with a
  2-bit word in the flop RAM (1 s of CPU). m49 and m50 (tak_bank_stage) let the hits and inits in
  flight through a flush or reset, or send hits on every layer during it. They only change the match
  and kill flops of a context that no init has cleared since the flush, and a context is read only
  after the init of a header sent after the flush, which follows the same stages.
  dv/mutants/eqy/tak_bank_stage.sby proves that tak_bank and tak_penc (one bank of two patterns)
  give the same outputs from the same power-up state, at depth 4 with lemmas over the contexts
  cleared since the flush, the end markers in the tree and the readout sequence (about 40 s of CPU
  each). It assumes that after the port reset and after a flush every item on the SM stream other
  than a header follows a header, the rule that a_item_open of dv/check/tak_bank_chk.sv asserts in
  the unit and top-level testbenches. Without that assumption the miter of m49 fails at step 12,
  where the mutant sends a road and the product the trailer, because a trailer right after the reset
  marks context 0 done before any init has cleared its match flops. So no run that keeps the framing
  rule can kill these two rows.
* CI runs the mutant rows of the folders in dv/mutants/ci only. The rows on tak_bank and tak_top
  run in ``make mutants``, because a build of either testbench costs minutes of CPU: the tak_bank
  rows took 301 s of CPU each on average with their killing run, against 25 to 31 s for a row on
  the other unit testbenches, where ccache leaves only the two or three changed files to compile.
* In ``make synth SYNTH_TOP=tak_comb`` the chain walk of a fetch unit misses by 32 ps, from the
  hb_hit_rd_data port to the hb_hit_rd_page port. That figure charges 40% of the period to each
  port, but inside tak_top the data come from the registered read of the hit RAMs through the page
  mux of the hit buffer, and the page and address go through two gates to the RAM pins. With the
  netlists of the tak_comb and tak_hitbuf runs linked in OpenSTA as in tak_top, the walk has
  +1,751 ps before placement and no path through their ports has less than +1,434 ps, so the RTL
  was left unchanged.
* In the ingress's own run (``make synth SYNTH_TOP=tak_ingress``) the inputs run, flush_busy and
  dp_flush reach the newest-tag register of tak_ingress_newest through about 40 levels and miss by
  235, 207 and 122 ps, because the SDC of that run gave them 40% of the period. It gives them 20%
  now, and the unit run was not repeated. Inside tak_top, run is the run register of tak_csr, and
  flush_busy and dp_flush are compares of its 2-bit flush state register. Register to register the
  ingress has +687 ps, from OpenSTA run by hand on the netlist of the same run with its paths
  limited to flops. An earlier run of the same target on nearly the same RTL missed by 127 ps on
  these paths, so the figure moves by about 100 ps from run to run.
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
  about +2,176 ps of slack before placement, and tak_penc alone has +277 ps in
  ``make synth SYNTH_TOP=tak_penc``, where the 40% input and output budgets stand in for the
  registers. Timed in place, with the netlist of that run linked by hand in OpenSTA to eight
  copies of the timing model of tak_bank_slice (written from the slice run of the README), the
  loop from a bank head register through penc to head_take has +2,221 ps, and leaf_load reaches
  the load registers of the banks with +2,457 ps when the top of tak_bank is linked too. In the
  whole design (``make synth``) the loop into the banks' head_take has +2,179 ps. The wire delay
  across the array is not in these figures.
* A layer tap of the spy treats words popped with no event current and the next current event as
  two events, even when they carry the same tag. That happens only when the expected tag was
  forgotten or flushed between a late word of a closed event and an event with the same tag. The
  spy unit test checks this choice, and no top-level run reaches the case.
* The check-pattern result FIFO is a 256-entry flop FIFO, so CHECK_RESULT is read through a 256 to
  1 mux of 12 bits ahead of the register read mux. In ``make synth SYNTH_TOP=tak_csr`` this path,
  from the FIFO's read pointer to the read data register, has +1,961 ps before placement, and the
  pop from the s_axil_araddr port into the FIFO's pointers has +1,096 ps under the 40% input
  budget, so we left the FIFO as it is. The 3,072 flops of the FIFO and the wires of its mux are
  not in these figures. In an earlier whole-design run (``make synth``) every endpoint of tak_csr
  had at least +858 ps and the FIFO's own endpoints +1,115 ps, and in the last one tak_csr has
  +875 ps.
* After a stop whose tlast never arrives on one layer, that layer stays in push mode and the
  expected tag is never forgotten, so traffic that resumes at an unrelated tag is dropped for up to
  about 250 events. The specification asks software to flush before such a restart (Tacking-AM
  design review). diag_stop_lost_tlast shows both sides. Without a flush, traffic resumed 127
  tags on is dropped and counted in one event until the tags come round. After a flush, only the
  first event loses that layer's words, which the port drops while the layer joins (JOIN_DROP).
* After a flush, a layer whose upstream is more than four events ahead of the others has its
  words dropped as bad tags, and the following events time out on that layer. This follows from
  the ahead limit of 4 and is the specified behaviour.
* The simulation models of the ASAP7 RAM macros hold their output while not read and return the
  old word on a read of the word being written. The macros' Liberty files give timing only, so this
  behaviour is assumed, not taken from the macros.
* The toy detector's sector constants come from an SVD. Generating them again with another LAPACK
  can change the committed file dv/tests/cases/toy_constants.txt, which is the reference.
* The port judges a word one cycle after taking it, with run as it is then. A CTRL write that
  changes run therefore applies the new run to the words taken in the cycle before the write takes
  effect, where Joining, run and the expected tag would judge them with the old one. The words
  still in the port registers when a flush takes effect are the exception and keep the old run.
  This was found by reading the RTL and no run shows it, because the testbench gives run to the
  model when the address and data of a write without the flush bit are taken, so the model makes
  the same choice.

Verification weaknesses
-----------------------

* The testbench gives a counter clear to the model in the cycle in which the write response is
  raised, ahead of the hit words and m_track words of that cycle, and gives it run and the rest of
  the CTRL write at the handshake as before. clear_at_drops sweeps the clear across a burst of idle
  drops on all eight lanes (36 offsets, every second burst with gaps), and clear_at_ends across six
  end-event words that a held m_track lets go in consecutive cycles (14 offsets). After every round
  both read all 23 counters against the model, and check IDLE_DROPS, or EVENTS and FLAG_UPSTREAM,
  against a count of the words taken in or after the measured cycle of the clear. Both pass. The
  clear never changes run in these runs, so run and clear in one write under traffic are not
  tried. The events around the clear hold only noise hits, so the road and track counters stay
  near 0 there. A clear with a flush under traffic is run only by reset_first_flush_clear, in the
  first cycle after the port reset. No planted bug was run against clear_at_drops or
  clear_at_ends.
* The closing ``.ci/run`` took 48.2 core-minutes of CPU (user plus system) and 9 min 15 s of wall
  time on a machine of 8 cores (58.5 core-minutes in the run before it, beside a layout, and 44.7 in
  an earlier closing run with 42 fewer runs). It was not run on a machine of two
  cores, where the same CPU time spread over two slots gives about half an hour, within CI's limit
  of 120 minutes. The largest jobs are the coverage build of the one-bank top-level testbench and
  the mutant builds.

* CI runs the one-bank build only. The full-build runs (dv/top/tak_top/runs.full) run in ``make
  test`` and ``make test-full``, which took 14.4 core-minutes of CPU on two slots in its last run
  (34.6 core-minutes in the run before, 1,917 s of it for the build, on a machine loaded to several
  times its cores). So in CI the readout of eight banks of 512 is covered only by the bank unit
  test's run with eight banks of 32. Two of the three full-size random runs draw without
  +all_shapes, so there an event that may run with six layers keeps layers 6 and 7 short.
  random_full_all_shapes draws every shape over 120 events, and its seed gives five timeout cuts,
  one of them on layer 6 and one whose late words come in the same cycles as the next event's first
  words. It passed in its one run, with 10.7 s of CPU.
* The bank unit test (dv/unit/tak_bank) measures the readout rate on one bank of 512, two banks of
  512 and eight banks of 32. Eight banks of 512 run only in the full-build top-level runs, which
  check the road order but do not measure the rate.
* The bank unit test cuts traffic with a one-cycle flush, as tak_csr gives it, or a reset of one
  to four cycles. Its cut points are a road or trailer taken on PE, tak_penc's take of a check road
  or its end of a check, and random cycles of the SM stream. The road checker of the formal harness
  (dv/check/tak_bank_road_chk.sv) is bound only at 64 patterns or fewer, so flush_eight (eight
  banks of 32) and the runs at 512 patterns are checked against the testbench's own list of
  expected items alone.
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
  planned cut is an error when the block does not make it. A word of an older tag ahead of the
  late words is drawn on layers 0 to 5 only. On layer 6 or 7 ahead of a 6-layer event it would
  hold the late words back until that event starts, and they would then be dropped while it ends,
  so their count could fall in either event. A second cut of a layer before the late words of the
  first is never drawn, because cuts are at least two events apart. cut_order sends both orders.
  Note that a model that forgot the cut on the older word would give the same counts and flags
  when the late words meet an 8-layer event, because the older word is counted and flagged
  TAG_BEHIND there too, so only the rounds of cut_order that pass a 6-layer event tell them apart.
* The random test stops the lanes between words before a flush and drops the events still queued
  after it, so that every layer resumes at one tag. A flush is never drawn within two events of a
  cut, and the case of late words waiting for the next event at a flush is tested only by the last
  step of timeout_cut. After a flush in traffic, m_mon words of an event discarded before it sent
  anything on m_track are checked for framing only, because their mode set is known only from an
  end-event word.
* The testbench allows 8 cycles between a COMMIT write and an event start before it requires the
  event to take the commit.
* The port reset and flush runs at chosen moments (reset_at_* and flush_at_*) stop the traffic in
  one state each (idle, inside an event, m_mon or m_track held inside a frame, inside a pattern
  packet, an AXI4-Lite transfer in a set phase, a check busy). They require a transfer on every
  port at the first edge with rst_n high, and after a flush a word on every waiting lane in the
  first cycle with s_hit_tready high again. Flush does not say whether s_load_tready may rise
  later than s_hit_tready when the flush meets a pattern write in the bank tree or a check, so
  flush_at_load and flush_at_check only print that distance (0 cycles in every round run), while
  flush_at_idle requires the same cycle. The words after a flush are checked for framing only up
  to the first hit word taken, as in the other flush runs.
* mode_at_start takes the COMMIT write from 9 cycles before to 9 cycles after the first words of
  an event on an idle block, and the model gets the hit words 12 cycles late in that run, so that
  it waits for the generation of the block's end-event word at every offset. In the runs made, the
  event took the commit up to a write taken 2 cycles after its first words, and the next event from
  3 cycles on, in both directions of the change. The event start itself is shown by no port.
* The specification gives no delay from a word accepted at a hit port to the event start that it
  causes. After a flush with the hit inputs running, fast layers can start the next event while
  slow layers still drop the rest of the cut event while joining, and those drops are counted in
  the next event started, so their split between the first two events after the flush cannot be
  predicted. cov_flush_streaming therefore sends the next events only after every lane has sent
  the rest of the cut event and 30 more cycles. The model takes a flush in the cycle of its write
  response, as Registers gives it, and other register writes at the write handshake.
* flush_stalled predicts a flush with both outputs held exactly. After the held beat, each port
  must send its closing word at once. The interface specification (Flush) also lets a port go on
  with further words of the events in flight before its closing word, so a design that does so
  fails that run while meeting the specification. track_flush_full checks the rule as written,
  with the words after the held beat compared as a prefix of the model's words.
* No port shows when the fitter's output store is full. The track runs hold m_track for hundreds
  of cycles behind events of 256 to 769 combinations, and the release sweeps (track_release_first
  and track_release_mid) let m_track go at every offset from 0 to 319 cycles, one offset per step.
  At two combinations per cycle the 64-entry track FIFO and the 64 tracks of dedup's store fill
  well inside that range, but the cycle in which they fill was not observed. The s_hit check of
  these runs bounds the words in each input FIFO by those accepted since it was last emptied, less
  the words of events whose end-event word has left, and it does not judge tready during a flush.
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
  diag_flush_twice forces them for a second flush that the model must not see.
  diag_spy_read_meet, diag_check_tree_busy and diag_meet_same_register force ``s_axil_arvalid`` to
  place a read together with a write or a set number of cycles after it. The overflow of the check
  result FIFO is tested only on the one-bank build.
* diag_check_after_load and diag_check_tree_busy judge a check start by a STATUS read accepted in
  the cycle before the start takes effect, which must refuse the start when it shows the datapath
  busy or a packet open, and accept it otherwise. STATUS[0] does not include an open packet, so
  the run judges by STATUS[3] as well. Only one-pattern packets are used, and the judged cycle
  falls on a busy bank tree after the packet only for starts taken 4 to 6 cycles after its header,
  so a pattern write in the tree inside a packet of several patterns is not tried. Note that the
  cycle right after the packet's tlast reads idle with the packet closed, before the bank tree
  turns busy. A start judged there is accepted, and in every such round the check found the
  pattern just written.
* Every row of Requests that meet in the interface specification has a top-level run except one.
  No run reads STATUS in a cycle the block updates it (STICKY is read so in diag_meet_read and
  CHECK_STATUS in diag_check_ovf_read). A COMMIT in the cycle the ingress applies the pending set
  is placed only by the offset sweep of mode_at_start, because no port shows the cycle an event
  starts. The runs that meet an
  end-event word (diag_meet_read, diag_meet_clear, diag_meet_sticky and diag_meet_release) hold
  m_track and let the word go in one chosen cycle, and judge each round by the cycles measured, a
  read by the cycle it was accepted and a write by the cycle of its response. Each of them must
  reach the cycle of the rule and the cycles on either side of it. The model takes register writes
  other than a flush or a counter clear at the handshake, so these runs check the outcome
  themselves and clear STICKY and the counters at idle after each round to bring the model back in
  step.
* The reset testbench holds rst_n low for 16 cycles by default (``+reset_cycles=N`` changes it),
  although Port reset asks for one sampled edge only. A one-cycle reset was run on the RTL of the
  formal build. Its traffic is small: one pattern at address 3, eight events, one commit and one
  interrupt. It never flushes, loads with run set or starts a check, and it checks the words on
  m_track and m_mon for type, tag and count only. On a netlist it has run only in ``make gls``,
  with a 16-cycle reset, and it passes there on the whole one-bank netlist.
* The stress runs (stress_big to stress_repeat in dv/top/tak_top/runs) keep eight active layers
  and never cut a layer by the timeout, flush or reset. Their skewed layers run with the timeout
  off (stress_skew) or at 4,000 cycles (stress_skew_seed2), which no layer reached, so no expiry
  under skew is drawn. Their watchdog fails a run after 20,000 cycles in which words are owed and
  no port transfers (400,000 in stress_combs, where duplicate removal keeps m_track quiet while
  131,072 combinations are fitted). A sink holding a valid beat counts as progress, so a stall of
  the testbench's own making never trips it. The s_hit readiness check of the track runs is on in
  these runs, with its bound taken from the end-event words that have left.
