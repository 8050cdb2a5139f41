Tacking-AM design review
========================

Before design work the plan was reviewed by working concrete cases through it: operations that
meet on the same state, full queues, errors and resets in mid-operation, and the rate budget
recomputed. Each row below is a case that broke the plan, with the fix now in the design and the
test or run that covers it. Rows 11 to 13 come from a second review of the fixed plan. Rows 14 to
23 come from a review of check-pattern, the spy buffers, byte strobes, the commit rule and loading,
after they were specified and built. A row without a covering test says so. Top-level runs are in
dv/top/tak_top.

.. list-table::
   :header-rows: 1
   :widths: 4 38 10 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Combinations went to fitter lane k mod 2 and were merged lane 0 first. A cycle with a single
       combination (an odd count, or one credit left while m_track stalls) swapped the next pair
       at dedup, which broke the order, the duplicate window, chi-square ties and event
       boundaries.
     - data corruption
     - The earlier combination of a cycle, or a lone one, always takes slot 0, and the track FIFO
       reads slot 0 first.
     - odd_combs, track_stall, a_positions (consecutive positions into dedup) in
       dv/check/tak_dedup_chk.sv, dv/unit/tak_dedup lone_items
   * - 2
     - Comb walked a chain at one hit per cycle after the head read and overlapped only the next
       road. A road with 4 hits on one layer took 5 cycles, an event about 640, the 99th
       percentile latency rose to about 15 us and the input FIFOs overflowed.
     - target miss
     - Two copies of the hit store and next-but-one pointers walk two hits per cycle, heads are
       read one road ahead, and per-layer fetch engines keep several roads in flight.
     - rate_one_layer, rate_two_layers, and the runs of the same names in dv/unit/tak_comb
   * - 3
     - The active mode set was copied from the shadow registers at the next event start. A shadow
       write between the commit and that start tore the set, and the event that took the commit
       depended on the queue depth, so the model could not predict it.
     - data corruption
     - COMMIT copies the shadow set atomically into a pending set that applies at a named tag or
       at the next event. STATUS shows it pending, and the end-event word carries the generation.
     - mode_tag, random (four seeds)
   * - 4
     - Only combinations needed a track FIFO credit. With the FIFO full under m_track
       backpressure, comb still sent a trailer and the next header, the FIFO overflowed, and an
       end-event word was lost or two events merged.
     - loss, hang
     - Every item entering the non-stalling fitter back end holds a credit, headers and trailers
       included.
     - track_stall, a_credit_conserved and a_fifo_no_overflow in dv/check/tak_fit_chk.sv,
       dv/unit/tak_dedup edge_stalls
   * - 5
     - A page was freed when comb had fetched the event's last road. An event with no kept road
       never freed its page, and the block hung two events later.
     - hang
     - The page is freed when fit accepts the event's trailer from comb.
     - noroad, dv/unit/tak_comb directed (events with no road)
   * - 6
     - After the port reset or a flush the ingress expected a fixed tag. Traffic resuming at tag
       200 was dropped as behind for 56 events, traffic at tag 60 made 60 empty events, and an
       event cut by a flush was processed half without a flag.
     - loss, phantom events
     - The expected tag comes from the first event started. A write-side in-event bit, cleared only
       by the port reset, makes a cut layer drop words to its tlast with JOIN_DROP, and layers join
       at an event boundary.
     - reset_mid, flush_mid, dv/unit/tak_ingress reset, flush and flush_b
   * - 7
     - The flush lowered tvalid on m_track and m_mon in mid-beat, which AXI4-Stream forbids
       outside reset, and left a frame open that the next event's words then joined.
     - data corruption
     - The flush does not reset the output stages. A valid beat is held until accepted, and an
       open frame is closed with an end-event word flagged FLUSHED.
     - flush_stalled, dv/unit/tak_dedup flush_slow, dv/unit/tak_mon flush_slow
   * - 8
     - In 6-layer mode the words of layers 6 and 7 were dropped at the port. After a commit to
       eight layers the queued events had no words there, each waited for the timeout and lost
       its hits.
     - loss, target miss
     - Nothing is dropped at the port. A 6-layer event pops and drops only the layer 6 and 7 words
       of its own tag and does not wait for them.
     - mode_6to8, dv/unit/tak_ingress six_to_eight
   * - 9
     - Two fitter lanes of 64 multipliers each broke the limit of 64 multipliers, and one lane at
       one combination per cycle missed the 6 us target (about 7.6 us).
     - target miss
     - One fitter forms each hit's column products once per road with the 64 multipliers, and two
       combination slots add them, two combinations per cycle, bit-identical to a direct product.
     - dv/unit/tak_fit (bit for bit against the model, accuracy against NumPy), rate_one_layer
   * - 10
     - The timeout started at the first tlast and counted every cycle. A layer with 240 buffered
       hits popped at one per cycle was cut by a 200-cycle timeout although no word was late.
     - loss
     - The timeout counts only cycles in which an unfinished active layer has an empty FIFO, and
       it expires only in a cycle in which no unfinished layer pops, so it never cuts a layer
       with words waiting.
     - timeout_busy, timeout_late, dv/unit/tak_ingress buffered, timeout_long and timeout_cut
   * - 11
     - A corrupted tag far ahead of the expected tag made its layer count as ahead for up to 127
       events and stalled that input.
     - loss, hang
     - A tag more than 4 ahead is bad. The word is dropped with TAG_BAD and the layer goes on.
     - tag_bad, dv/unit/tak_ingress tags
   * - 12
     - The 16-hit road limit did not say which hits stay. Fired layers could be left with no hit,
       and the model could not match the design.
     - data corruption
     - Each fired layer keeps its first hit, and the remaining places fill in odometer order,
       layer 7 first.
     - dv/unit/tak_comb directed (24-hit road with cap 4), the model self-test of road limits
   * - 13
     - Clearing run in mid-event dropped the rest of the open event. The event never ended, the
       datapath never went idle and loads hung.
     - hang
     - Run clear takes effect at a common event boundary. Every layer goes on pushing through the
       newest tag begun on any layer.
     - run_clear_mid, dv/unit/tak_ingress run_clear and run_clear_lag
   * - 14
     - A pattern packet was opened with run clear, run was set and events were sent, and run was
       cleared again while they were in flight. The open packet went on and wrote patterns into
       the bank and the single-port pattern copy of rw while roads were read from them.
     - data corruption
     - An open packet also waits for an idle datapath, so no table is written while an event is in
       flight.
     - diag_load_run
   * - 15
     - The strobe example wrote 0x0100 to the upper half of MODE0 and promised a combination cap of
       1, but that value sets the cap to 0 and the hit-sharing threshold to 1.
     - documentation
     - The example writes 0x0001 to the upper half.
     - diag_strobe (partial writes of MODE0)
   * - 16
     - The CTRL table said that every CTRL write writes run, while the strobe rule writes it only
       with byte 0 strobed.
     - documentation
     - Run is written by every CTRL write that strobes byte 0.
     - diag_strobe (partial writes of CTRL)
   * - 17
     - An untagged commit was taken by an event that a flush then discarded before its end-event
       word. The rule that the first end-event word with the new generation names the taking event
       pointed at a later event, against COMMIT[31:24].
     - undefined outcome
     - COMMIT[31:24] is the reference, and the end-event rule holds only without a flush in
       between.
     - diag_commit_flush
   * - 18
     - A CHECK_RESULT read in the cycle an address met a full result FIFO. Whether the pop made room
       was not said.
     - undefined outcome
     - A read in that cycle makes no room. The address is counted and sets CHECK_OVF.
     - diag_check_ovf_read
   * - 19
     - A check start two cycles after a pattern packet ended. STATUS[0] said idle, while the bank
       tree still carried the last pattern write and the start was refused.
     - documentation
     - STATUS[0] includes no pattern write in the bank tree.
     - diag_check_after_load, diag_check_tree_busy
   * - 20
     - After a stop, a late word of a layer closed by the timeout would have started an event that
       never ends, which blocks loads and checks until a flush.
     - hang (specification only, the design already ignored such words)
     - An event starts only on a word that is not a late word of a closed layer.
     - diag_stop_late
   * - 21
     - A SPY_DATA read in the cycle a SPY_ADDR or SPY_CTRL write took effect had no stated outcome.
     - undefined outcome
     - The read takes the address and tap of the cycle after it is accepted, and a write takes
       effect in the cycle in which its write response is raised.
     - diag_spy_read_meet
   * - 22
     - A layer tap names an event by the tag of the word after a tlast. After a dropped bad-tag or
       behind word without tlast, the failing event on that layer is named by the wrong tag and
       SPY_STATUS reports it missing on exactly the layer that failed.
     - loss of the diagnosis
     - Fixed. Every word of a layer tap belongs to the event that was current when the ingress
       popped it and is named by that event's tag, and an event begins where that event changes.
     - diag_spy_tagfault
   * - 23
     - After a stop whose tlast never arrives on one layer, that layer stays in push mode and the
       expected tag is never forgotten, so traffic resuming at an unrelated tag is dropped for up
       to about 250 events.
     - loss
     - Not fixed in the design. The specification tells software to flush before such a restart.
       Listed in doc/known_issues.rst.
     - diag_stop_lost_tlast

The readout was later changed so that no path closes a loop across the whole pattern array: each
bank keeps its two lowest unread roads in registers and refills them from its own leaf encoders,
and tak_penc picks among the eight registered bank heads after two fill cycles. That change was
reviewed in the same way, by working these cases through the RTL cycle by cycle: a bank whose head
is taken in the cycle it refills, a bank with one road left, a bank that runs dry while a higher
bank holds roads, an event with no road, a context swap, a check-pattern context, and a flush or
port reset during the fill cycles and during readout. No fault was found. The queue never shows
an empty head while its leaf encoders still hold a road, because it refills whenever its second
entry is free and without looking at the take. That property is asserted in
dv/check/tak_bank_slice_chk.sv. dv/unit/tak_bank (including a run with eight banks of 32
patterns) checks the order and measures the rate, and readout_order_full checks the order at full
size.

The other runs exercise normal operation and limits rather than a review case: smoke, random,
backpressure, hit_cap, holes, saturate and repeated_ss in dv/top/tak_top, and the unit tests in
dv/unit. Which of these runs pass today is in doc/known_issues.rst, where every failing run is
listed.

Bank self-test
--------------

The bank self-test, the first addition after release 1.0, was reviewed in the same way before any
design work, from its plan. Each row below is a case
that broke it, with the fix now in the interface specification (Tacking-AM interface, section
Bank self-test). The covering runs are top-level runs of dv/top/tak_top. On the one-bank build
they are in its runs list, which CI runs, and on the full build in runs.selftest.full
(``make test-selftest-full``).

.. list-table::
   :header-rows: 1
   :widths: 4 38 10 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 24
     - After the port reset the pattern enables are clear, but the pattern copy keeps whatever it
       held. Software loads 300 patterns and self-tests 512 addresses. The 212 addresses that were
       never loaded have non-zero copy words, they are checked, nothing fires, and 212 false
       records fill the FIFO and hide a real upset.
     - wrong result
     - After every port reset the copy is written with zeros over the built pattern count, one
       word per cycle. Loads, check-pattern and self-test starts wait for the walk (STATUS[6]).
     - selftest_port_reset_partial: a self-test over the whole built range after a port
       reset and a partial load, started from random RAM contents
   * - 25
     - A start at address 0 with a count of 4,096 in the one-bank build checks 3,584 addresses in
       the holes, where nothing can fire. That gives 3,584 false records, or wrapped copy
       addresses taken as duplicates.
     - wrong result
     - A start whose range ends past the built pattern count is refused, and so is a count of 0.
     - selftest_range_edges: starts that end at the built count, one past it and far
       past it, with a count of 0 and with the largest first address
   * - 26
     - A self-test ends with done and pass. Software reloads and starts again while a load packet
       is open. The start is refused and changes nothing, so done and pass still read as a pass
       for a bank that was never checked.
     - wrong result
     - Every start write clears done, pass and aborted, and a refused one sets refused.
     - selftest_refused_after_pass: a refused start after a passing run, with
       SELFTEST_STATUS read in the first cycle after the write takes effect
   * - 27
     - A flush while check 100 reads out of one context and check 101 waits in the other. The
       flush resets the readout, so the engine either records address 100 as not fired, or waits
       for a readout end that never comes and stays busy, which holds s_load and every event.
       The match flops of check 101 stay set for the next event.
     - hang, wrong result
     - On a flush the engine issues no further check, discards unfinished checks without records,
       and returns both contexts free. Only then does busy clear and aborted set, and the flush is
       not done before that. The match flops that a discarded check left set are cleared by the
       init of the next header in that context, ahead of its first hit.
     - selftest_flush_sweep: a flush swept over every cycle of a check's issue,
       readout and duplicate reads, with duplicates firing, and the events after it compared
       with the model
   * - 28
     - Software sets run 1,000 cycles into a full-build self-test. Events wait while it is busy,
       so the 512-word input FIFOs fill after about 8 events and ``s_hit_tready`` stays low for
       about 57,000 cycles, which breaks the targets of no input backpressure and 6 us.
     - target miss
     - A CTRL write that sets run aborts the self-test as a flush does, within 16 cycles.
     - selftest_run_sweep: run set at points swept across a self-test under rate-case
       traffic, with no backpressure and every event matching the model

Road chaining
-------------

Road chaining, the second addition, was reviewed in the same way from its plan, working chains of
two and three chips through it. Each row below is a case that broke the plan, with the fix now in
the interface specification (Tacking-AM interface, section Road chaining). The covering runs are
in dv/top/tak_pair, two one-bank chips in a chain, and in dv/top/tak_top, one chip with an
upstream driven by the testbench.

.. list-table::
   :header-rows: 1
   :widths: 4 38 10 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 29
     - Upstream event 7 is late and closed by the timeout. Its road words arrive afterwards, and a
       bitmap word carried no tag, so the merge could not place them ahead of their end-event
       word and they left inside merged event 8. A missing upstream event and a frame cut by an
       upstream port reset did the same.
     - misattribution
     - Every monitor word names its event (the bitmap word carries the tag), the tag rules act on
       whole packets, and a tag change without tlast ends a cut frame with chain error.
     - chain_tag_behind, chain_tag_missing, chain_tag_repeated and chain_tag_cut (one chip), chain_late and chain_upstream_reset (two chips), each checked word by word
   * - 30
     - Three chips with bitmaps at the rate case put 769 words of every event on the last link,
       85% of it, and about 12,300 cycles of backlog at the 99th percentile. Four chips exceed
       the link. The road path stalls and ``s_hit_tready`` drops.
     - target miss
     - The budget is two chips with bitmaps or four without, the specification gives the rule for
       longer chains, and both queues hold 2,048 words, sized by the queue model of the rate case.
     - chain_rate: two chips with bitmaps at the rate case, with the m_track latency, ``s_hit`` and ``s_chain`` tready and the queue peaks; the queue model of the rate case
   * - 31
     - The first chip has its monitor enable cleared between events and sends no end-event words.
       The next chip waits for every upstream event, forever with a timeout of 0. Its road path,
       contexts and input FIFOs fill and m_track stops.
     - hang
     - A chip with the upstream enable or the downstream bit set sends an end-event word for every
       event, whatever its monitor enable.
     - chain_mon_toggle: monitor and bitmap enables toggled between events on the first chip only
   * - 32
     - The upstream chip is held in reset. The next chip closes one event per timeout, which must
       be a few thousand cycles to spare a slow upstream, while events arrive every 900 cycles, so
       its queues fill and ``s_hit_tready`` drops.
     - target miss
     - The timeout counts idle cycles since the last upstream word. When it fires the upstream is
       marked lost, and later events close at once until the upstream rejoins by tag.
     - chain_upstream_reset: the first chip held in reset under rate-case traffic and released; chain_timeout_lost (one chip)
   * - 33
     - A flipped bitmap-follows bit made the merge forward a bitmap word as a road. A bad bitmap
       word after a road word that had already left could not be dropped with its packet. An
       end-event word with a flipped tag bit realigned the upstream to a far tag and lost or
       stalled 63 events.
     - data corruption, hang
     - A packet leaves only when it is whole and checked (parity, kinds, tags, bitmap presence),
       bad packets and orphan bitmap words are dropped, and a bad end word ends the upstream event
       in progress without its fields being used.
     - chain_parity_road, chain_parity_bitmap, chain_parity_end and chain_parity_follows (one chip), each with its merged stream
   * - 34
     - A flush between frames made the upstream side drop the whole next upstream event, with a
       false chain error.
     - minor
     - A write-side frame bit on ``s_chain``, cleared only by the port reset, limits the drop to a
       frame that the flush cut.
     - chain_flush (one chip) and chain_downstream_flush (two chips), between frames and mid-frame
   * - 35
     - Run set on the downstream chip before the upstream had sent its first events flagged them.
       Run cleared and set again while an event drained changed the upstream enable mid-frame.
     - minor
     - CHAIN is carried in each event's descriptor, and after run set or a flush missing and
       behind upstream events are not flagged until the first tag match.
     - chain_start_order: chips started in either order, and CHAIN rewritten between a stop and a restart with an event in flight
   * - 36
     - The count of a flushed upstream end-event word might not match the words received, which
       would give a false count error.
     - minor
     - None needed: the count is of words sent, flushed or not, and the check applies.
     - chain_upstream_flush (two chips) and chain_count (one chip)
   * - 37
     - A bad upstream word was dropped before any spy buffer saw it, so the failing event could
       not be diagnosed.
     - minor
     - A spy tap on ``s_chain`` records the words before the parity check.
     - chain_spy: a parity fault on ``s_chain`` frozen in tap 10 and read back
   * - 38
     - With run clear on the downstream chip, ``s_chain`` behaviour was not stated. Holding tready
       low would stall the running upstream chip.
     - minor
     - With run clear and no local event left, ``s_chain`` words are accepted, dropped and counted.
     - chain_downstream_stopped (two chips) and chain_stopped (one chip)
