Known issues
============

Each entry is a feature not yet built, a target not yet met, a weakness or a test that fails, with
its reason. A failing test stays in the suite and is listed in dv/known_failures as well as here.

Failing tests
-------------

One run of tak_top fails today, on the reference model rather than on the block.

run_resume_at clears run while one layer is late and sets it again at a swept cycle. The model
forgets the expected tag at the set as soon as every word of the stop tag has been taken, but the
block forgets it only once those words have left its FIFOs and the event has closed. Joining, run
and the expected tag in the interface specification ties the forget to that state and gives no
delay from an accepted word to it, so either outcome meets the specification when run is set
again in between. With seed 245 the block forgot the tag when run was set again 9 or more cycles
after the late layer's tlast of the stop tag was taken, and kept it from 2 to 8 cycles (rounds 31
to 37). In those rounds it started an empty event with the old tag plus one, flagged TAG_AHEAD,
which took the join drops. In round 31 the block sent an end-event word of tag 98 with DROPPED 6
and the flags TAG_AHEAD and JOIN_DROP, where the model expected no event 98 and the six drops in
event 99. Rounds 0 to 30 pass, and the errors of rounds 38 to 43 are only the seven extra events
carried in EVENTS and the TAG_AHEAD counter. The model would have to accept both outcomes in that
window, or the sweep leave it out.

These runs, all written against the specification, failed until the fault they found was fixed,
and pass now. Each fix is described in the design document, under the section given.

.. list-table::
   :header-rows: 1
   :widths: 28 48 24

   * - Run
     - Fault found
     - Fixed in
   * - tak_top/random_run (seed 247)
     - the reference model returned its last expected tag in STATUS[31:24] after a stop had
       drained every layer, where the specification gives 0
     - the model, which now reads 0 there
   * - tak_top/stress_tracks
     - TRACKS wrapped modulo 2^16 on an event of 131,072 tracks
     - tak_dedup
   * - tak_top/reset_first_flush and reset_first_flush_clear
     - IDLE_DROPS missed a word in a port's input register at a flush, and a counter clear missed
       the drops still on their way to the counter
     - tak_ingress and tak_csr
   * - the reset testbench on the RTL (``make reset-x``)
     - m_track_tlast and m_mon_tlast at X from reset until the first word on their port
     - tak_mon and tak_dedup
   * - the reset testbench on a mixed netlist (``make gls``, outside CI)
     - a failure on s_load_tready at cycle 44 after reset, because synthesis had merged the
       synchronous resets into the next-state logic
     - Synthesis and layout
   * - tak_top/diag_cut_six and cut_order
     - a 6-layer event ending on layer 6 or 7 replaced the tag of a pending timeout cut, and a
       layer closed by the timeout could not start an event on a word behind the cut tag
     - tak_ingress

Features not yet built
----------------------

The bank self-test and the copy walk after the port reset (Tacking-AM interface, sections Bank
self-test and Copy walk) are specified, with ID 1.1, but not built. The reference model has them
and ``make model-test`` checks it on hand-worked cases. The top-level runs are in
dv/top/tak_top/runs.selftest and runs.selftest.full (``make test-selftest`` and
``make test-selftest-full``). They fail against today's RTL, so they stay out of runs, runs.full
and dv/known_failures until the RTL lands. The run fault_paths, which shows that the testbench
reaches the bank flops and the copy RAM for its upsets, needs no new RTL and is in runs.

Sign-off items not done
-----------------------

* Not every unit has a routed layout yet. Layout runs one partition at a time (memory), and each
  took 4 to 36 minutes on 6 cores here, with up to 17.5 GB for rw and 23.2 GB for the rest of the
  hit buffer, whose die is sized for its 2,817 port bits, which leaves no room for a second job. Two
  starts of the spy were killed by the kernel for lack of memory while other builds ran beside them,
  which we do not count as attempts. The layout table of the README lists every partition laid out
  so far. Thirteen of them routed with no unrouted net, no router DRC violation and no negative setup
  or hold slack at WC and BC, at 2,778 ps with the one syn/config.mk and syn/constraint.sdc.
  pencmon, fitfront and hitlayer were laid out before the SDC gave run, flush_busy and dp_flush 20%
  of the period, so they hold those inputs to 40%. Only spy was synthesized with the final reset
  map, and csrload, the ingress and possibly pencmon are older than a change to their own RTL, as
  the README gives under Layouts.
  The back half of a fitter combination slot (fitback, the same RTL in both slots) routed clean in
  1 h 48 min on six threads with 11.9 GB at most. Two dedup layouts were stopped by hand in
  detail routing when the time ran out, one in its second iteration with 4,987 violations left and
  16.5 GB in use, the other at 10% of its second iteration, with 14,765 violations left by the
  first, after 1 h 45 min and with 15.8 GB in use, so that CI could run. Neither failed, and neither is counted as an attempt. The first attempt at the rest of tak_comb (combrest),
  on a die of 280 um sized for its 4,573 port bits, was killed for lack of memory at 24.3 GB in
  the first pass of detail routing, 60% through it on six threads, with most of the memory in the
  router's workers. syn/config.mk now routes combrest and fitprodrest on two threads, and the
  second attempt at combrest has not run. Of tak_top, this leaves three pieces of RTL without a
  layout: tak_dedup, combrest and the rest of the product front end (fitprodrest), which has not
  been started. The top of
  tak_bank, the logic of tak_fit around its sub-units and the glue of tak_top are in no partition,
  so they have no layout either. fitprodrest can only be laid out at a reduced store of 2 hits per
  buffer (60,648 cells after synthesis, against 292,270 at the product's 16), which leaves out most
  of the fan-out of the constant block to the eight hit places. The wires between partitions are in
  no layout, and the reduced partitions (slice at two groups, rw at a window of 4 roads) do not
  stand for the timing of the full-size units. The group tile is from an earlier run under the SDC
  of that time, which put the port delays on the ideal clock edge, and was timed for setup at WC
  and hold at BC only.
* The port delays of a partition refer to the clock pin of one of its registers
  (``-reference_pin``), so that after clock tree synthesis a port launches and captures like a
  register on the same tree. The first layout of fitfront, with the delays on the ideal clock
  edge, stopped in clock tree synthesis after 5,921 hold buffers with -128 ps of hold left. A
  second attempt with a virtual port clock whose latency was set to the mean insertion delay after
  clock tree synthesis (251 ps) routed with -12 ps of hold at BC on 17 outputs, because the routed
  tree was 108 to 149 ps at BC and 177 to 242 ps at WC. The reference pin keeps the spread of the
  tree between registers, about half of it at most for a port.
* Three layouts end under the hold margin of 20 ps at BC that repair aims at (``HOLD_SLACK_MARGIN``
  in syn/config.mk): spy with +7 ps and fitfront and hitlayer with +16 ps (``make pnr``, layout
  table of the README). Their hold slack is not negative, which the requirements ask, but it falls
  short of the margin, and none of the three has been laid out again.
* No partition holds 512 patterns, where the Tacking-AM requirements (Build order) ask that
  ``make pnr`` use 512. The bank slice is laid out at two groups of two patterns (4 patterns) and
  the group tile at 32 patterns, because a slice of 512 patterns (16 groups of 32) is about 450,000
  cells after synthesis, far beyond the 60,000 cells that one layout can take here. The pick among
  16 groups and the bank stage that feeds 16 groups are therefore in no layout at their product
  size.
* No layout with a reset has its reset paths timed yet. syn/constraint.sdc sets a false path from
  rst_n, because the reset reaches every flop unbuffered until placement builds its tree, and
  every layout of the README's table but fitback, which has no reset, was timed with that exception
  still in place. So the routed slack of those partitions leaves out the synchronous reset network.
  Sign-off in ``make pnr`` (syn/pnr_sta.tcl) now removes the exception and times the reset paths
  with every other path, and reports their worst setup and hold slack on their own, but no
  partition with a reset has been laid out since. Its commands were run by hand on the dedup
  layout after clock tree synthesis, with placement parasitics and not routed: with the exception
  no path from rst_n was timed, and without it the reset paths had +362 ps of setup slack at WC
  and +157 ps of hold slack at BC. That is no sign-off figure, and no make target repeats it.
* The ingress has no clean layout after two attempts. The first had -245 ps of setup at WC
  (total -1,591 ps) from the inputs run, flush_busy and dp_flush, which reach the newest-tag
  register through about 40 levels and had 40% of the period as input delay. They come from the
  run and flush state registers of tak_csr through at most one compare, so syn/constraint.sdc now
  gives these three inputs 20% of the period in every unit, with that reason. Its longest
  register-to-register data path was 2,154 ps at WC (``make pnr PART=ingress``, the layout table of
  the README), and every other figure of it was met. The second attempt, with 20%, stopped in
  global routing, where detailed placement after the repair could not place four repeaters
  (DPL-0036), probably between the 32 register-file macros at 42% utilization. A lower utilization
  or a wider macro halo for this partition was not tried.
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
  equivalent to their RTL, but left fitfront undecided after 400 s, the ingress after 254 s,
  fitprodhit after 838 s and fitback at its limit of 1,200 s. For those, ``make netlist-sim`` ran the routed netlist in Icarus beside
  its RTL from unknown state on 20,000 cycles of random inputs and compared every output bit that
  the RTL gives as 0 or 1, with no mismatch (6,371,936 bits for fitfront, 5,439,184 for
  fitprodhit and 2,739,041 for fitback). That is a simulation, not a proof, and random inputs reach little of the ingress's
  event logic. The check of a fitter half or of hitrest compares the netlist with what
  syn/pnr_split.tcl or syn/pnr_cut.tcl cut from the RTL, so the cut itself is not checked.
* The whole design is timed only before placement, with ideal clocks and without wires
  (``make synth``). The linked parts enter the top's run as timing models written from their own
  netlists, so a path that crosses a part's boundary is timed on the model's arcs. The ten spy taps
  are still synthesized one by one inside the spy's part, because they use three entry widths.
* The fitter meets its 1.5 ns stage rule only before placement. In the last ``make synth`` its part
  at 1,500 ps has +183 ps (a combination slot) and +782 ps in the partial-product stage, after each
  hit place of the product front end became a module of its own (tak_fit_prod_hit). With the eight
  hit places in one module the stage missed by 77 ps in ``make synth-fit``, and by 6 ps in the run
  before the row copies of the coordinate, which were the two attempts at it. On that RTL,
  tak_fit_prod alone at 1,500 ps (``make synth SYNTH_TOP=tak_fit_prod SYNTH_PERIOD=1500``) missed
  by 1 ps register to register at one endpoint of the partial-product stage (coefficient to
  low_part, the next endpoint +9 ps) and by 14 ps from the cst_wr_en port under the 40% port
  budget, with 479,575 cells, 24 macros and 67,952 um2. That run has not been repeated on this
  tree. We have not shown
  which part of the change gave the 859 ps, and ABC's mapping of a large module varied by tens of
  picoseconds between runs before. fitfront, fitback, fitprodhit and trkfifo of the fitter have a
  routed layout, and their longest register-to-register data paths after routing are 1,361, 1,346,
  1,356 and 1,079 ps at WC (``make pnr``), without the setup time and clock skew that the stage
  rule counts. With them, the fitback path needs a period of 1,373 ps.
* ``make gls`` runs one top-level test and the reset testbench on the synthesized one-bank netlist
  (1,468,854 cells, 189,367 flops, 236 macros). The reset step passes there. The top-level test did
  not pass on this netlist, because the build of tb_tak_top stopped out of memory under
  ``GLS_TB_GB=8`` after 1,081 s, with gcc at 7.5 GB on the initial block, which has grown with the
  CTRL-write runs. A second build with ``GLS_TB_GB=12`` was stopped unfinished after 16 minutes,
  when the working time ran out. A third try, with ``GLS_TB_GB=14``, was stopped before the
  testbench build, because the Verible formatting of the FIFO and the RAM models touched files that
  every part reads, so every part was being synthesized again, the fitter alone in about an hour. tb_tak_top runs diag_version only, which sends 12 events with roads
  and tracks and reads ID and SIZES. On the netlist, tb_tak_top leaves out the bound checkers and
  the coverage sampling inside the design (``TAK_GLS``), and Verilator runs it with two values, so X
  is seen only in the Icarus reset run. The reset step needs 9.4 GB in Icarus and runs only with
  ``GLS_PROCESS_GB=12``, above the default cap of 6 GB, so beside a large layout it stops on memory
  and fails. Both steps simulate the combinational cells as assigns of their library functions,
  which were checked against the library models with two values only. The reset step held rst_n low
  for one cycle, as Port reset allows, and took 701 s at 9.4 GB. A 16-cycle reset passed on the RTL
  but was not run on this netlist for lack of time. The part netlists came from ``make synth`` with
  the top synthesized again for the one-bank build. The netlist without flops, the unknown cell and
  the single X on m_track_tvalid were each planted on a copy (``dv/gls/plant.py``), once, and
  ``dv/gls/run.sh`` failed on each. The unknown cell was shown to stop the Verilator build only,
  because the reset step was not run on that copy.

Targets not met
---------------

* dv/mutants/table.tsv has 170 rows over every RTL and library file except the two wrappers of the
  register-file models, which only connect ports and take no operator. tak_top.v has only five lines
  that take an operator, where one row per 80 lines would give eight. Each row names the run that
  kills it. Of the 170 rows, 154 are killed by their named runs, 16 are proved equivalent
  (dv/mutants/equivalent) in ``make mutants-eqy``, and none is waived or survives. m167 is the same
  fault on the same line as m113. ``make mutants`` and ``make ci`` fail the mutant step when more
  than two enabled rows are waived, the limit of the Tacking-AM requirements (Verification and
  sign-off). One run of ``make ci`` over every row killed 140 rows. The other rows (m67, m82, m113,
  m150, m167 and m177 to m185) survived that run or were drawn after it, and were killed in ``make
  mutants`` runs of those rows alone (``MUTANT_IDS``). Five rows (m33, m38, m102, m109 and m113) had
  been applied to lines other than the ones they were drawn on, and were run again on their own
  lines, where m102 survived until tb_tak_ingress compared the expected tag with its model (below).
  The closing run of ``make ci`` ran the 131 rows of its share (below), with 115 killed, 16 proved
  equivalent and none waived, each row on its drawn line. m67 (tak_csr) is killed by the
  testbench's limit of 2,000 cycles on a register access, because the SPY_DATA read of
  diag_spy_reset gets no response. m87 left the table
  because its line is gone (the multipliers of the eight hit places are now instances of
  tak_fit_prod_hit), and m77 because it does not build.

  The requirements name eqy or mcy for the proofs, but only seven of the 16 rows are proved by eqy
  (m22, m28, m58, m100, m106, m141 and m142). m59, m64, m65 and m90 are proved by Yosys equiv
  scripts and m49, m50, m80, m139 and m140 by SymbiYosys miters, all in the same step.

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
  miters.

  The miters of m80, m49 and m50 put the product and a copy with the row applied side by side on the
  same inputs and close by k-induction (smtbmc, with yices for m80 and bitwuzla for m49 and m50).
  They hold at the sizes they are built at, which are smaller than the shipped ones. m80 resets the
  pointer of tak_fit_delay to all ones, which moves every word one slot down. We pair each mutant
  state with the product state whose pointer is one higher and whose words sit one slot up. Every
  power-up state of either copy has exactly one partner, and dv/mutants/eqy/m80.sby proves at depth
  2 that the pairing lasts and keeps the outputs equal, for the four delay lines of the fitter at
  their own depths and delays with a 2-bit word in the flop RAM (4 s of CPU). m49 and m50
  (tak_bank_stage) let the hits and inits in flight through a flush or reset, or send hits on every
  layer during it. They only change the match and kill flops of a context that no init has cleared
  since the flush, and a context is read only after the init of a header sent after the flush, which
  follows the same stages. dv/mutants/eqy/tak_bank_stage.sby proves that tak_bank and tak_penc (one
  bank of two patterns) give the same outputs from the same power-up state, at depth 4 with lemmas
  over the contexts cleared since the flush, the end markers in the tree and the readout sequence
  (about 15 s of CPU each with bitwuzla, against 110 s with yices). It assumes that after the port
  reset and after a flush every item on the SM stream other than a header follows a header, the rule
  that a_item_open of dv/check/tak_bank_chk.sv asserts in the unit and top-level testbenches.
  Without that assumption the miter of m49 fails at step 12, where the mutant sends a road and the
  product the trailer, because a trailer right after the reset marks context 0 done before any init
  has cleared its match flops. So no run that keeps the framing rule can kill these two rows.

  Each kind of proof was run once on a copy of the tree where the row had a change that is not
  equivalent instead of its own, and each failed. For eqy, m106.eqy (sat strategy) failed on a
  lead_max that takes the smaller lead, where its induction did not close within depth 5, and
  m22.eqy (sby strategy) failed on a mon_en_reg loaded with the inverted header bit, where it found
  the partitions not equivalent. The Yosys equiv scripts left unproven $equiv cells, so that
  equiv_status -assert failed, for tak_comb_gather.ys with taken[l] taking the larger of its two
  arms or with the suffix sums joined by an OR, for tak_fit_slot.ys with the rounded residual
  inverted or with the last residual left out of g_res, and for tak_comb_fetch.ys with
  walk_pend_a_reg loaded from the inverse of next_a. The miters failed in their base case, m80.sby
  with the read address of tak_fit_delay one higher, tak_bank_stage.sby with hit_reg loaded from
  the inverted hits and m140.sby with the write data of tak_ram_1p inverted. m139.sby shares its
  miter with m140.sby, and the other rows' proofs were not run on a changed copy.

  m59, m64, m65 and m90 stay on their Yosys equiv scripts, because eqy does not decide them within
  a CI budget. tak_comb_gather as one partition with the sby strategy (bitwuzla, depth 2) had not
  closed after 150 s, and its default partitioning gives 2,915 partitions of about a second each.
  The partitioning of tak_fit_slot alone took about three minutes. m59 with the sby strategy at
  depth 3 ended with the head_data partition unknown after 72 s of CPU.

  ``make mutants-eqy JOBS=2`` proves the 16 rows in 277 s of CPU and 243 s on two jobs, on a machine
  shared with other runs. The longest proof is m59 (67 s, 44 s of CPU) and the largest m58 (280 MB).
* apply.py used to take the line nearest to a row's number that read the row's old text, and 66 of
  the 170 numbers had gone stale as the RTL was edited. Five rows were therefore run on other lines
  than they were drawn on, all with the same text as the drawn line:

  .. list-table::
     :header-rows: 1

     * - Row
       - Drawn on
       - Run on before
       - Result on the drawn line
     * - m33
       - tak_penc.v:144, road push in S_ROADS
       - :158, trailer push
       - killed by tak_bank/small_bank, cycle watchdog
     * - m38
       - tak_spy.v:409, rd_valid_reg reset
       - :369, read_frozen_reg reset
       - killed by tak_spy/random
     * - m102
       - tak_ingress_event.v:492, expected tag update
       - :481, mode set update
       - killed by tak_ingress/tags, once the testbench compared the expected tag
     * - m109
       - tak_ingress_port.v:116, push up to the stop tag
       - :114, push while run is set
       - killed by tak_ingress/run_clear_lag
     * - m113
       - tak_penc.v:210, release_reg reset
       - :219, chk_release_reg reset
       - killed by tak_bank/flush_readout

  Each number is now the line drawn at the row's drawing commit, followed to today's tree with
  git blame --reverse and, separately, a walk over the diffs of every commit in between. Both gave
  the same line for the 166 rows whose line was never edited. m99 and m107 follow lines whose text
  was edited after the draw (the diff walk pairs the edited line), m86 a line that moved into
  tak_fit_prod_hit.v (git blame -C traces it) and m177 the guard of the coordinate copy, whose
  always block moved whole into the same file (followed by reading both versions). No drawn line
  is gone. apply.py now applies a row only at its number and fails when that line does not read
  the old text, and ``make mutants-check`` (part of ``make mutants`` and ``make ci``) checks every
  row that way in under a second.

  m38, m102 and m109 were run with ``make mutants``, MUTANT_IDS set to them and their test fields
  set to the folder, so that every run of the folder was tried until one killed the row. m113 was
  run on flush_readout, the run that kills m167. m33 stops the readout, so only the tak_bank
  watchdog of 400,000 cycles stops its runs. In the folder chain its first run, small_bank, hit the
  wall-clock limit of 283 s (ten times the run's recorded time) at -O0 on a loaded machine. Run by
  hand, the same binary reached the
  watchdog after 441 s of CPU in small_bank and after 542 s in flush_readout and reset_mid, and
  named alone, small_bank hit the 600 s limit of a named run. A named run now gets 1,200 s
  (MUTANT_TIMEOUT), and with that ``make mutants`` (MUTANT_IDS=m33) saw the watchdog kill m33 in
  small_bank after 485 s of CPU. m102 survived every run of tak_ingress, because it shows in
  STATUS[31:24] the tag that the next event would start with, one above the open event's tag, and no
  testbench read the expected tag while an event was open. tb_tak_ingress now compares the expected
  tag of the ingress with its model's tag of the open event in every cycle from the one after the
  header to the one before the trailer, and checks that it reads 0 once run clear has made the
  ingress forget it, also while a busy check-pattern holds back the start of waiting words. ``make
  mutants`` (MUTANT_IDS=m102) saw tak_ingress/tags kill m102, and each of the 22 runs of the folder
  fails on the mutant when run by hand. A copy of the testbench that printed every comparison with 0
  showed the mutant reading the waiting words' tag (182 in run_clear) instead of 0 in 37 of the 40
  held cycles of run_clear and 38 of run_clear_lag, while it read 0 at the points without waiting
  words. m102 no longer survives and dv/mutants/survivors lists no row. The other 14 killed rows on
  tak_ingress were run again with the new checks in ``make mutants``, and each is still killed by
  its named run.

  m167, drawn later by the quota draw, is the same fault on the same line as m113, because the
  stale number of m113 hid its line from the draw. Rows are only added, so both stay, and the table
  marks m167 as a duplicate. The 170 rows hold 169 distinct faults. draw.py now skips every line
  that a row stands on, and stops when a row does not read its old text at its number.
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
  was left unchanged. That link was made by hand, and no make target repeats it.
* In the ingress's own synthesis (``make synth SYNTH_TOP=tak_ingress``) the inputs flush_busy and
  dp_flush reach the newest-tag register of tak_ingress_newest through about 38 levels. Under the
  40% input budget that the SDC once gave them they missed by 207 and 122 ps, and run by 235 ps.
  Under today's 20%, and before the port judged words with the run registered beside them, the
  worst path had +102 ps (dp_flush, 39 levels) and run had +184 ps. Since that change run reaches
  only its register in each port, flush_busy and dp_flush have +271 and +269 ps, and the worst
  path is pend_tag[3] to pend_taken at -70 ps (12 levels). Paths from pend_tag to pend_taken go
  through the event start logic, which the change did not touch, had +138 ps at worst before, and
  are charged 40% of the period at each end, while inside tak_top they run from the pending-tag
  register of tak_csr back to tak_csr.
  Inside tak_top, run is the run register of tak_csr, and flush_busy and dp_flush are compares of
  its 2-bit flush state register. Register to register the ingress had +687 ps in an earlier
  synthesis, from OpenSTA run by hand on its netlist with the paths limited to flops, and no make target
  repeats that run. These
  figures move by about 100 ps from one synthesis to the next on nearly the same RTL.
* The ingress sends 8.00 hits per cycle within an event but spends three more cycles per event
  (the tlast pop, the trailer and the header), 7.64 hits per cycle overall on 64-hit events sent
  back to back (``make test-unit UNIT=tak_ingress``, run throughput). The 8 hits per cycle of the
  requirements are therefore met within an event only. The rate case is not affected, because its
  events are 900 cycles apart on average and the input FIFOs take up the difference. s_hit tready
  never went low in rate_one_layer and rate_two_layers (``make ci``). The throughput run fails
  only below 7.5 hits per cycle overall (``+throughput_min=7500``), so it guards the measured
  figure and not the target.
* Comb takes 2.017 cycles per rate-case road against a budget of 2, and 1.036 against 1 for
  single-combination roads, because headers and trailers take their own beats on the combination
  stream (``make test``, dv/unit/tak_comb rate runs).
* The fitter takes 1.999 combinations per cycle within an event against a budget of 2, on rate-case
  roads whose combinations all come two to a beat (``make test-unit UNIT=tak_fit``, run rate). So
  it holds cc_ready low in about one cycle in 2,000 while comb offers a beat, and the cause was not
  looked into. The requirements' one fitted candidate per cycle is met (1.878 overall), and so is
  the latency target of the rate case.
* Dedup takes 1.979 tracks per cycle against a budget of 2 on 40 events of about 485 tracks each,
  sent back to back (``make test-unit UNIT=tak_dedup``, run rate_long), which is about 2.5 cycles
  lost per event. The run fails only below 1.9 (``+min_rate=1900``). The rate case is not
  affected, and its latency target is met (``make ci``, rate_one_layer and rate_two_layers).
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
  registers. Timed in place by hand, with no make target, the netlist of that run linked in
  OpenSTA to eight copies of the timing model of tak_bank_slice (written from the slice run of
  the README), the loop from a bank head register through penc to head_take has +2,221 ps, and
  leaf_load reaches the load registers of the banks with +2,457 ps when the top of tak_bank is
  linked too. In the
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

Verification weaknesses
-----------------------

* The expected tag (STATUS[31:24]) is checked in tb_tak_ingress only, on the ingress output that
  drives it, and tb_tak_top still compares STATUS with the model only in its end checks, when no
  event is open. No run reads STATUS in the middle of an event, so the path through tak_csr is not
  checked then, and m102 was not run against tak_top. tb_tak_ingress compares the tag from the cycle
  after the header to the cycle before the trailer only. The next event often starts in the trailer
  cycle, and the output already shows its tag in that cycle, which is allowed, since the ingress has
  no open event then. Whether a STATUS read accepted in the cycle of a start returns the value
  before the update (Requests that meet) is not checked. Between events and while words wait after a
  port reset or a flush, the tag is not compared. It is compared with 0 at one point after run clear
  in run_clear, run_clear_lag and run_edge, and in the 40 cycles in which check-pattern holds back a
  start in run_clear and run_clear_lag.
* ``make mutants-check`` shows that each row reads its old text at its number, not that the number
  is still the drawn line. An edit that moves another line with the same text (a reset, a push)
  onto the number passes the check. dv/mutants/follow.py follows every number across committed
  edits with git blame --reverse and lists the rows whose line was edited or removed, but it is
  run by hand and not in CI.
* The testbench gives a counter clear and run to the model in the cycle in which the write response
  is raised, ahead of the hit words and m_track words of that cycle, and the flush of the same write
  after them. clear_at_drops sweeps the clear across a burst of idle drops on all eight lanes (36
  offsets, every second burst with gaps), and clear_at_ends across six end-event words that a held
  m_track lets go in consecutive cycles (14 offsets). After every round both read all 23 counters
  against the model, and check IDLE_DROPS, or EVENTS and FLAG_UPSTREAM, against a count of the words
  taken in or after the measured cycle of the clear. Both pass. The clear never changes run in these
  runs. run_stop_clear_at and run_start_clear_at change run and clear the counters in one write
  under traffic. The events around the clear hold only noise hits, so the road and track counters
  stay near 0 there. A clear with a flush under traffic is run by reset_first_flush_clear, in the
  first cycle after the port reset, and by half of the flushes of stress_cut_flush. No planted bug
  was run against clear_at_drops or clear_at_ends.
* The run_*_at runs log every word taken on the hit ports and the cycle of each CTRL response,
  and after each round check IDLE_DROPS against the joining rules applied to that log, besides all
  23 counters and every output word against the model. The traffic is built so that the event
  that takes the join drops never depends on when the block starts an event: run_start_at begins
  the next event in one cycle on every layer after all layers ended the one before, run_resume_at
  keeps the late layer's next event until the early layers' join drops are done, and
  run_flush_at flushes only while the first event is still open at the ingress, so nothing is on
  the outputs and the flush is predicted exactly. Restarts under running traffic with layers at
  different places in their events are therefore not run. The event that takes the join drops in
  run_resume_at still depends on when the block forgets the expected tag, which is why that run
  fails (Failing tests). random_run clears run (half of the
  writes with the counter clear) at random cycles under random traffic with output stalls, but
  sets it again only once the block is idle and the lanes are quiet. No planted bug was run
  against these runs.
* The closing ``.ci/run``, on a clean clone with an empty HOME, passed in 32 min 10 s of wall
  time on a machine of 8 cores and took 175.8 core-minutes of CPU (user plus system), over our
  budget of 150 core-minutes. Compilation took most of it: 3,743 s for the testbenches, of which
  the coverage build of the one-bank top-level testbench is the largest single compile (its
  initial block has grown with the CTRL-write and stress runs), and 3,052 s for the mutant builds.
  The runs took 1,495 s, the mutant runs 191 s, the proofs 800 s and the mutant proofs 292 s. The
  closing run before these runs and jobs were added took 48.2 core-minutes. CI was not run on a
  machine of two cores, where the same CPU time over two slots gives about an hour and a half,
  within CI's limit of 120 minutes but not within our budget. Splitting the top-level testbench's
  initial block, or moving more mutant folders out of CI's share, would bring it down, and
  neither was done.

* CI runs the one-bank build only. The full-build runs (dv/top/tak_top/runs.full) run in ``make
  test`` and ``make test-full``, which took 31.4 core-minutes of CPU on two slots in its last run,
  1,780 s of it for the build, and passed all nine runs. So in CI the readout of eight banks of 512
  is covered only by the bank unit test's run with eight banks of 32. Two of the three full-size
  random runs draw without +all_shapes, so there an event that may run with six layers keeps layers
  6 and 7 short. random_full_all_shapes draws every shape over 120 events, and its seed gives five
  timeout cuts, one of them on layer 6 and one whose late words come in the same cycles as the next
  event's first words. It passed in its last run, with 12.0 s of CPU.
* The bank unit test (dv/unit/tak_bank) measures the readout rate on one bank of 512, two banks of
  512 and eight banks of 32. Eight banks of 512 run only in the full-build top-level runs, which
  check the road order but do not measure the rate.
* The bank unit test cuts traffic with a one-cycle flush, as tak_csr gives it, or a reset of one
  to four cycles. Its cut points are a road or trailer taken on PE, tak_penc's take of a check road
  or its end of a check, and random cycles of the SM stream. The road checker of the formal harness
  (dv/check/tak_bank_road_chk.sv) is bound only at 64 patterns or fewer, so flush_eight (eight
  banks of 32) and the runs at 512 patterns are checked against the testbench's own list of
  expected items alone.
* ``make formal-fitsplit`` compares tak_fit_prod with the front end before its hit places became
  modules at 16 hits per buffer only, because the old front end has no other size, so the 2-hit
  store of the fitprodrest layout is compared with nothing. The constant store's macros are black
  boxes on both sides, whose inputs are compared and whose contents are not. The proof runs
  outside CI, because it needs the old tree from git.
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
* The model self-test (``make model-test``) compiles sw/tak_regs.h and compares it with
  rtl/tak_defs.vh only where tak_defs.vh defines the field. The fields of BUILD and STATUS, the
  read-back bits of COMMIT, CHECK_STATUS, the valid bit of CHECK_RESULT, the control and status
  fields of the spy, the field shifts of ID and the counter indices have no define there, so the
  check lists them as not compared.
* The formal harnesses also run in Verilator (``make formal``, tb_formal_sim) from random initial
  state with one fixed seed. That run first failed in the harnesses and checkers, never in the RTL:
  two reference registers held their proof's initial value only in the proof, two cleared checks
  read a register that starts random, one depth assumption applied during reset, the road count of
  the testbench included the cycle before reset, and on some seeds a header held after the last
  stimulus cycle broke an assumption. Each was fixed, and the run passes on seeds 1 to 40.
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
  first is never drawn, because cuts are at least two events apart. cut_order sends both orders,
  and stress_skew_cut draws cuts of queued events and second cuts (see below).
  Note that a model that forgot the cut on the older word would give the same counts and flags
  when the late words meet an 8-layer event, because the older word is counted and flagged
  TAG_BEHIND there too, so only the rounds of cut_order that pass a 6-layer event tell them apart.
* The random test stops the lanes between words before a flush and drops the events still queued
  after it, so that every layer resumes at one tag. It never draws a flush within two events of a
  cut. stress_cut_flush and the last step of timeout_cut do, and both flush while the late words of
  a cut wait for the next event. After a flush in traffic, m_mon words of an event discarded before
  it sent anything on m_track are checked for framing only, because their mode set is known only
  from an end-event word.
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
  the rest of the cut event and 30 more cycles. The model takes every CTRL write in the cycle of
  its write response, as Registers gives it, and other register writes at the write handshake.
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
* Every row of Requests that meet in the interface specification has a top-level run. STATUS is read
  in a cycle the block updates it only by meet_status_load, and only for STATUS[3]. Most other
  fields change at an event start, a commit taken, the end of a flush or a change of the datapath's
  idle state, which no port shows to the cycle. STATUS[5] is set in a given cycle after the freezing
  end-event word (Spy), but no run reads it there. STICKY is read at its update in diag_meet_read
  and CHECK_STATUS in diag_check_ovf_read. A COMMIT in the cycle the ingress applies the pending set
  is placed only by the offset sweep of mode_at_start, because no port shows the cycle an event
  starts. The runs that meet an end-event word (diag_meet_read, diag_meet_clear, diag_meet_sticky
  and diag_meet_release) hold m_track and let the word go in one chosen cycle, and judge each round
  by the cycles measured, a read by the cycle it was accepted and a write by the cycle of its
  response. Each of them must reach the cycle of the rule and the cycles on either side of it. The
  model takes register writes other than CTRL at the handshake, so these runs check the outcome
  themselves and clear STICKY and the counters at idle after each round to bring the model back in
  step.
* The reset testbench holds rst_n low for one cycle by default, as Port reset allows
  (``+reset_cycles=N`` changes it, and ``make gls`` takes the lengths from ``GLS_RESET_CYCLES``).
  Its traffic is still modest: 17 events in five bursts on three patterns, two untagged commits,
  one interrupt, one flush, one load offered with run set and one check-pattern run that fires two
  patterns. It never cuts a layer by the timeout, runs a 6-layer event, commits by tag or uses the
  spy. Its flush is written at one point, once the first m_track word of the cut burst has been
  taken, and on the RTL and the netlist it cut m_track inside a frame and m_mon between frames, so
  a closing word on m_mon has not been seen. Inside the flush window any prefix of the model's
  words is accepted, as Flush allows, so a port that stops early is not caught there. The counters,
  STICKY, COMMIT and ACT_MODE0 are compared with the model at three quiet points only. The check
  that s_load_tready stays low with run set allows 8 cycles after each CTRL write, and it has been
  seen to fail only with s_load_tready forced high from outside the design, not on a planted fault
  in the RTL.
* The stress runs (stress_big to stress_repeat in dv/top/tak_top/runs) keep eight active layers and
  never cut a layer by the timeout, flush or reset. Their skewed layers run with the timeout off
  (stress_skew) or at 4,000 cycles (stress_skew_seed2), which no layer reached. Expiry under skew is
  drawn by stress_skew_cut (below). Their watchdog fails a run after 20,000 cycles in which words
  are owed and no port transfers (400,000 in stress_combs, where duplicate removal keeps m_track
  quiet while 131,072 combinations are fitted). A sink holding a valid beat counts as progress, so a
  stall of the testbench's own making never trips it. The s_hit readiness check of the track runs is
  on in these runs, with its bound taken from the end-event words that have left.
* stress_skew_cut (seeds 251 and 252) sends the skewed events of stress_skew with the timeout at
  4,000 cycles. It holds one layer of every seventh event after 0 to all of its hits, so that only
  the timeout can end the event, and lets the held words go once STATUS[31:24] shows that the event
  has ended. About a third of these holds go on into the next event from its first word, which
  cuts the layer again before the late words of the first cut arrive, and every second hold slows
  both sinks to one beat in 20 cycles, so that the cut event waits behind older events still in
  flight. The run script's run of both seeds drew 23 held events each, 9 and 10 second cuts, and
  18 and 20 cuts behind older events. The point of each cut is exact, but the cycle of expiry is
  not checked, because the model has no cycles, so a timeout that expires some cycles late passes.
  With eight active layers the rule that a layer keeps the tag of its newest cut only cannot be
  seen at the ports. The late words of both cuts are dropped in the same event, those of one cut
  flagged TAG_BEHIND and those of the other not, which gives the same flags and counts whichever
  cut the layer remembers. It would show on layer 6 or 7 of a 6-layer event, where behind words go
  uncounted, and stress_skew_cut keeps eight layers.
* stress_cut_flush (seed 253) flushes 32 times within two events of a cut, with both sinks
  stalling at random: while the late words of the cut are held, right after they went into the
  next event, right after they went with no event behind the cut (so that their count waits for
  the next event started and the flush must discard it), and just before an event that is cut.
  Half of the flushes clear the counters in the same CTRL write, and every kind of flush meets
  both. Each round compares the outputs with the model, as a prefix around the flush, and reads all
  23 counters against the model. Whether the late words of the third kind had already left the
  input FIFO when the flush took effect is not seen at the ports, and both outcomes meet the
  specification.
* meet_status_load (seed 254) places a STATUS read, by forcing the master's arvalid, from 3 cycles
  before to 3 cycles after the header or the tlast of a load packet of 1 to 6 sectors is taken, and
  judges STATUS[3] by the cycles measured. It must reach the cycle of each change and the cycle
  after it.

The last three runs were tried against the deliberate test bugs below, each applied to a copy of
the tree and never to the product. The runs are written from the specification without reading
the RTL, so only the first bug changes the RTL, on the line that mutant row m158 quotes. The
others change the reference model or the testbench in the copy, so that it expects or sees what a
block with that fault would do. Such a bug shows that the stimulus reaches the case and that the
run compares its outcome, but it names no RTL line. The RTL and testbench bugs were built with
``dv/run_tests.sh --builds one dv/top/tak_top`` on the copy, its runs file cut down to the runs
named, and the model bugs were linked against the product's compiled testbench.

.. list-table:: Deliberate test bugs for the timeout, flush and STATUS runs
   :header-rows: 1
   :widths: 30 34 16 20

   * - Bug
     - Change in the copy
     - Run
     - Result
   * - the timeout expires at an eighth of TIMEOUT
     - RTL, tak_ingress_event, ``timer_reg >= timeout`` becomes ``timer_reg >= (timeout >> 3)``
     - stress_skew_cut, both seeds
     - fails in event 0, a skewed layer cut with TIMEOUT
   * - the layer keeps the tag of its oldest cut
     - model, close_layer leaves late_tag alone while late words are owed
     - stress_skew_cut, both seeds
     - passes, see the rule of the newest cut above
   * - no second cut while late words are owed
     - model, a layer that owes late words is not closed again
     - stress_skew_cut, both seeds
     - fails at the first second cut (DROPPED)
   * - the cut reaches the event queued behind the cut event
     - model, closing a layer also cuts it after 0 words in the next event
     - stress_skew_cut, both seeds
     - fails at the first event queued behind a cut event
   * - late words dropped while an event is current count in the next event
     - model, consume_active adds them to the pending late count
     - stress_skew_cut, both seeds, and stress_cut_flush
     - fails in all three (DROPPED)
   * - a flush keeps the pending late count
     - model, the flush leaves late_drops
     - stress_cut_flush
     - fails in round 2, the first flush with late words and no event behind
   * - a clear written with a flush is lost
     - model, a clear followed by a flush in the same cycle is taken back
     - stress_cut_flush
     - fails in round 1, the first flush with the clear (COUNTER0)
   * - a STATUS read returns STATUS[3] after the update of its own cycle
     - testbench, the read data of STATUS carries the packet state after that cycle's handshake
     - meet_status_load
     - fails in the 10 rounds read in the cycle of a header or a tlast
