Tacking-AM design
=================

Tacking-AM is a straight pipeline. An event enters on eight layer streams, its hits are mapped to
superstrips and broadcast into an associative memory of 4,096 patterns, the fired patterns are read
out in address order as roads, and every road is expanded into hit combinations that a fixed-point
fitter turns into tracks. Events never overtake each other, and inside an event nothing is
reordered. Two events can be in flight behind the ingress at once: while one is being read out and
fitted, the next one loads its hits. The port-level behaviour is specified in the interface
document (Tacking-AM interface), and this page explains how we build it.

::

   s_hit[0..7]
       |
   tak_ingress --IG--> tak_ssmap --SM--+--> tak_bank ==> tak_penc --PE--> tak_rw --RM--> tak_mon --> m_mon
    (8 FIFOs)                          |    (2 contexts)                    |
                                       +--> tak_hitbuf (2 pages)           RC
                                                 ^                          |
                                                 +------- reads -------- tak_comb
                                                                            | CH, CC
                                                                         tak_fit --FD--> tak_dedup --> m_track

   s_axil, s_load --> tak_csr (registers, counters, loading, check-pattern) --> irq
   tak_spy taps: layer words popped by the ingress, m_mon, m_track

Everything runs on one 360 MHz clock (2.78 ns) with a synchronous active-low reset. RAMs are
instantiated only through the library wrappers, which have one port or one read and one write port
and a registered read.

Framed streams
--------------

Between units an event is framed as a header item, its data items and a trailer item. Every stream
carries a 2-bit kind (data 0, header 1, trailer 2). The header holds the 64-bit event descriptor,
which is the event's tag, its mode generation, its context and the mode fields that later units
need (eight layers, threshold, required mask, don't-care widths, bitmap, recovery and monitor
enables, combination cap and hit-sharing threshold). Units take their mode from the descriptor and
never from the registers, so a mode change can only ever apply to a whole event.

The trailer is a 144-bit record with the event flags and the counts. Each unit ORs its own flags
into it and fills its own counts, and passes the other fields through.

.. list-table::
   :header-rows: 1

   * - Unit
     - Trailer fields it fills
   * - tak_ingress
     - flags PARITY, TAG_AHEAD, TAG_BAD, TAG_BEHIND, TIMEOUT, HIT_CAP, UPSTREAM, JOIN_DROP, count
       DROPPED
   * - tak_ssmap
     - flag SS_RANGE, counts HITS and OUT_SECTOR
   * - tak_penc
     - count ROADS_FIRED
   * - tak_rw
     - count ROADS_KEPT
   * - tak_comb
     - flags ROAD_HITS and COMB_CAP, counts ROADS_UNFIT and COMBS
   * - tak_fit
     - flag FIT_SAT
   * - tak_dedup
     - count TRACKS, and FLUSHED on a flushed end-event word

The streams are listed below. The first two have no ready signal, because the ingress start gate
(next section) guarantees that their receivers always have room.

.. list-table::
   :header-rows: 1
   :widths: 8 22 18 52

   * - Stream
     - From, to
     - Handshake
     - Data items
   * - IG
     - ingress to ssmap
     - valid only
     - eight hit lanes with a valid bit each, lane {module, coordinate}
   * - SM
     - ssmap to bank and hitbuf
     - valid only, same beat to both
     - eight lanes {superstrip, coordinate}, stored hits only
   * - PE
     - penc to rw
     - valid, ready
     - one road per item, {bitmap, road}, in ascending address
   * - RC
     - rw to comb
     - valid, ready
     - kept roads only, {layer words, bitmap, road}
   * - RM
     - rw to mon
     - valid, ready
     - every road, {dropped, bitmap, road}
   * - CH
     - comb to fit
     - valid, ready
     - a road's hits, up to eight per beat, with the road's sector, hit layers, class and flags
       on the first beat
   * - CC
     - comb to fit
     - valid, ready
     - up to two combinations per beat as hit selections, and the event framing
   * - FD
     - fit to dedup
     - two items per cycle, ready per item
     - track words, and the event framing

CH carries no framing. The fitter pairs the n-th road on CH with the n-th road on CC, and comb
sends a road on CH only when it has at least one combination.

Contexts and pages
------------------

The bank has two contexts of match flops and the hitbuf has two pages. We give event n (counting
from the port reset or the last flush) context n mod 2 and page n mod 2. The ingress starts an
event only when both are free, and that single check is what lets IG and SM run without ready.

A check-pattern run borrows the context that the next event would take and gives it back without
counting it, so the event numbering, and with it every context and page choice, is the same as if
the check had never run. The ingress does not start events while a check is busy, and it never sees
the check's release.

Two release pulses run against the data flow. ``ctx_release`` comes from penc when the event's
trailer leaves it, that is, when the context has been read out (possibly with no road at all).
``page_release`` comes from comb when fit accepts the event's trailer, so an event with no kept
roads still frees its page. Nothing else flows backwards apart from ready.

Mode sets
---------

tak_csr holds the shadow and pending sets and the generation counter. tak_ingress holds the active
set and applies the pending one when it starts an event that the commit names, then announces
this with ``pend_taken`` and the event's tag (``taken_tag``), so the csr can clear pending and
report which event took the commit in COMMIT. The active set is written into the header
of every event, so each unit sees the snapshot of its own event even while the next event runs
with another set. In practice the tag form of a commit is the one to use from software and from
the testbench, because it makes the boundary independent of how many events are queued.

Units
-----

tak_ingress
~~~~~~~~~~~

Each layer has a 512-word FIFO (tag, tlast, 32 data bits and the parity result) in a 1R1W RAM.
The write side decides whether an accepted word is pushed. It keeps the in-event bit, push mode
and, after run is cleared, the stop tag, so that the layers all stop at the same event boundary.
A word is judged in the cycle after the port takes it, with run as it was in the cycle it was taken,
which the port registers beside the word. A CTRL write that changes run therefore applies to the
words taken from the cycle in which it takes effect, and the stop at a boundary and the forgetting
of the expected tag see run a cycle late as well.
The expected tag is forgotten only when no port is in push mode, every input register and FIFO is
empty and no event is open, so the last words of a stop must first pass the FIFO and close their
event. For example, in run_resume_at the tag was still kept when run was set again 8 cycles after
the last word of the stop tag was taken, and forgotten from 9 cycles on.
The read side pops all active layers of the current event in parallel, one word per layer per
cycle, classifies each head tag, checks parity, applies the hit cap and runs the timeout counter.
It emits the header, then at most one hit per lane per cycle, then the trailer once every active
layer is finished.
Words of layers 6 and 7 in a 6-layer event are popped and dropped on the read side and never at the
port, so a later change to eight layers finds its words queued. When a 6-layer event ends before
layer 6 or 7 has sent its tlast, that layer keeps the event's tag, and the words of that tag that
come later are dropped without count. Several 6-layer events in a row can end that way, for
example when a layer skips events 10, 11 and 12 and sends their words afterwards, so the layer
keeps a range of tags (10 to 12 here) and not a single tag. The range grows by one tag per such
event and keeps the last 127, a tlast moves its start past that tag, and the tlast of the newest
tag ends it. A timeout cut is kept apart from the range, as one tag per layer whose late words are
counted. A cut on layer 6 or 7 clears the range, while a 6-layer event that ends with late words
of a cut still due leaves the cut in place and starts the range after it, so those late words are
still dropped and counted, without a flag. A late word or a leftover at the head never starts an
event, but any other word does, so a word behind the cut tag at the head of a closed layer starts
the next event as it would on any layer.

The timeout counter is compared with TIMEOUT every cycle, but the cut waits for a cycle in which no
unfinished layer holds a word. A word that reaches the head in the cycle the count runs out is
taken, and a layer that streams buffered words holds off the cut until it stops or pops its tlast.

Dropped words are counted in the current event. A late word of a layer closed by the timeout can
be dropped while no event is current, and it then goes into a carry that the next event takes over
when it starts. A drop in the start cycle itself goes straight into the new event, because the
carry has already been handed over in that cycle. A flush clears the carry.

A word still in a port's input register when a flush takes effect is not pushed, but a drop
already decided on it stands, judged with run as it was when the word was taken. So a word that
run clear drops in that cycle is counted in IDLE_DROPS like any other idle drop.

Every pop also goes to the spy, with the tag of the event that is current at the pop (the word's
own tag when none is, as for a late word popped between events) and a bit that marks the layer's
first pop in the current event. The spy needs both, because a layer can pop words of several tags
inside one event and can pop words with no tlast between two events.

The FIFO depth comes from the rate case below, where no layer held more than 325 words. A full
FIFO is the only reason for the ingress to lower tready in normal running.

tak_ssmap
~~~~~~~~~

A module table per layer (256 entries of 52 bits in RAM, valid bits in reset flops) turns each hit
into a superstrip with one subtract, one shift, one range compare and one add, pipelined at a fixed
latency. Out-of-sector hits and hits that fail the range check are removed from the lane here,
so the bank and the hitbuf see exactly the same stored hits on the same beat.

tak_bank
~~~~~~~~

Eight banks of 512 patterns in flops. Each pattern has its 144-bit word (not reset), an enable flop
(reset, and set when a nonzero pattern is written), and per context eight match flops and a kill
flop. The eight hit lanes, the context init and the end-of-event marker travel one registered
fan-out tree (top, bank, group), so the init always reaches a pattern before the event's first hit
and the end marker after its last. Each pattern has one ternary comparator per layer, fed by that
layer's lane. Each context keeps its own copy of the event's don't-care widths, threshold, required
mask and active layers, and the fire condition is evaluated from the match flops when the end
marker has passed. Pattern writes from the load port use the same tree, one pattern per cycle.

Every level of the tree is one register stage (tak_bank_stage), so no logic sits between a stage and
the next one apart from the write decode. The bank stage drives the 16 group stages of its bank and
the group stage drives the 32 patterns and the leaf encoder of its group. These stages cross a
bank or a group, so they need margin for wire delay that a figure before placement does not show.
With OpenSTA on the netlist of ``make synth SYNTH_TOP=tak_bank_group``, the worst
register-to-register path of a group has +1,480 ps before placement, from the group stage's
readout context to the bitmap of the leaf encoder. Every instance of tak_bank_group has the same
parameters and no base address, which the bank applies in its write decode and in its candidate
queue, so the group can be synthesized once and linked.

tak_penc
~~~~~~~~

The priority readout has three levels. A leaf encoder covers one group of 32 patterns and keeps
its lowest unread fired pattern in a register. When that road is taken, its kill flop is set and
the next candidate is computed with the taken pattern already masked, so at one road per cycle no
road is read twice and none is skipped.

Each bank (tak_bank_slice) keeps a queue of two candidates in registers beside its groups. Whenever
the second entry is free and one of its groups has a candidate, the bank moves the lowest group
candidate into the queue, which is the leaf's take. This refill does not look at penc at all, so
the loop from the leaf registers through the group pick and back into the leaves stays inside one
bank. penc takes the head of the lowest bank that has one, and that take only moves the queue. A
bank that holds one road refills in the same cycle as it is taken, so a single bank still
delivers one road per cycle.

The order rests on one property of the queue. penc pulses the leaf load in cycle t, each bank
registers it in t + 1, the leaves hold their candidates in t + 2 and the banks refill from them in
the same cycle. From t + 3 on, a bank's head is empty only when the bank has no road left
(``a_head_kept`` in the slice checker). penc therefore waits two fill cycles after the load and
then always finds the lowest unread road at the lowest valid head, and it sends the trailer once
every head is empty. For example, with roads 5 and 700 fired, bank 0 and bank 1 both show a head
in t + 3, road 5 leaves first, and road 700 follows in the next cycle.

The load is registered in every bank, so penc drives eight flops rather than 128 leaf encoders.
What still crosses the array in one cycle is the pick among the eight heads and its take back into
the queues.

.. list-table:: Readout of one context, for a leaf load in cycle t
   :header-rows: 1

   * - Cycle
     - Readout
   * - t
     - penc is in its prepare state, ``fire_valid`` is set and ``leaf_load`` is pulsed
   * - t + 1
     - the load register of every bank is set
   * - t + 2
     - every leaf holds its group's lowest fired road, and each bank moves its lowest one into
       its queue
   * - t + 3
     - penc takes the lowest valid head, one road per cycle from here on
   * - after the last road
     - all eight heads are empty and penc sends the trailer

The output is PE: header, the roads with their bitmaps, and the trailer with ROADS_FIRED. The two
fill cycles add to the readout time of every event. The interface gives no cycle count for the
readout, so they do not show at the ports.

tak_rw
~~~~~~

The road warrior needs each road's layer words, which the bank cannot give out at one road per
cycle, so we keep a second copy of the patterns in a 4096 x 144 RAM written together with the bank.
A road stays in a 64-entry window and is compared with its 63 neighbours on either side. Since the
rule is pairwise, a road's fate is final once 63 later roads have entered or the event has ended.
Every road goes to RM with its dropped bit, and the kept ones go to RC with their words. When
either output stalls, the whole road path stalls.

tak_mon
~~~~~~~

The monitor formatter turns RM into m_mon words. It uses the monitor and bitmap enables of the
descriptor and computes the error bit from the trailer flags as they leave rw (PARITY to SS_RANGE).
tlast of m_mon is reset together with tvalid, so every control output is known from the first
cycle after reset. tak_dedup does the same for m_track.

tak_hitbuf
~~~~~~~~~~

Each page stores up to 256 hits per layer (coordinate, superstrip and a next-but-one pointer). The
hit index is simply the hit's address. Hits of a layer are chained by key, the superstrip shifted
right by the event's don't-care width, into 512 buckets taken from the key's low nine bits. A
pattern layer word can only match hits of one key, so comb needs to walk one chain per layer.

A bucket head holds the two newest hit pointers of the bucket. Inserting hit h writes h's
next-but-one pointer from the old second pointer and makes (h, old first) the new head, which is a
read-modify-write of the head RAM every cycle, with a bypass for back-to-back hits into one bucket.
Each page has two copies of its hit store, written together, so a reader gets two hits per cycle:
the first two from the head, and then the two next-but-one pointers of those. Chains are newest
first, so the walk visits hits in descending hit index. Bucket valid bits are flops and are
cleared in one cycle at page release.

The last write of an event lands before the bank can report the event's first road, so comb never
reads a chain that is still being built.

tak_comb
~~~~~~~~

For each kept road comb reads the sector from the 4096 x 8 sector table and starts eight fetch
engines, one per layer, each with a small queue of road requests so that the layers run decoupled
and several roads are in flight. An engine reads the bucket head one road ahead and walks the chain
at two hits per cycle, keeping the hits whose superstrip matches the road's layer word by the
ternary rule. It then applies the per-layer limit of 8 and the road limit of 16 with the fill rule
(each fired layer keeps its first hit, the spare places go to layers 7 down to 0). Because the
odometer runs fastest on the highest layer, this keeps the first combinations of a trimmed road.

Comb classifies the road (full, majority or unfit), sends the hits once on CH and then the
combinations on CC, two per beat, in odometer order up to the cap. A combination is a selection of
one hit per layer, each field holding the hit index for the track word and the hit's position in
the road for the fitter. A road must take no more than max(ceil(hits / 8), ceil(combinations / 2))
cycles, and at least one.

tak_fit
~~~~~~~

The fit is linear in the coordinates, so a row sum of a combination is the sum of per-hit column
products, and a hit shared by many combinations needs its products only once. The fitter reads the
road's constant set in one cycle (256 sets of 1,536 bits in one RAM). The 64 multipliers form eight
hit slots of eight rows, so a road's products take ceil(hits / 8) cycles. They go into a
double-buffered product store of 16 hits, so the next road's products are formed while the current
road's combinations are summed. The stage ahead of the multipliers registers, for every row of a
slot, the row's constant of the hit's layer and a copy of the hit's coordinate. A copy then drives
only the two multipliers of its row, where one register per hit would drive sixteen through a long
buffer chain.

Two combination slots each add the selected column products into eight row accumulators per
cycle. A sum of eight 34-bit products always fits 37 bits, so the accumulators are 37 bits wide
and the corrected sums that follow are 42 bits. Since the products are exact, these sums equal a
direct 8 x 8 product bit for bit. From
there each slot is a fixed-latency pipeline that never stalls. It rounds the residual rows, restores
the missing coordinate of a majority combination, corrects every row by the restored coordinate
times its missing-layer constant, and rounds and saturates the parameters and the chi-square.
Recovery and chi-square take fifteen smaller multipliers per slot (three for d, one for t, eight
for the correction and three squares). Every multiplier is split over two stages: the partial
products are formed in one stage and added in the next, to keep each stage under 1.5 ns at the
slow corner. A partial product is at most 13 x 9 bits in the slot and 9 x 16 bits in the front
end, because a wider one was the deepest logic of the slot. For example, C[j][m] * s_j is formed as
four 9 x 9 products. The low x low one is unsigned and below 2^18, so it is simply placed under the
high x high one and the next stage adds three terms, not four. The same trick serves the
corrections (9 x 11 products) and the squares, where the cross product is taken once and doubled
by its shift. d * R_m is formed as six 13 x 9 products, summed per 13-bit chunk of d and then
across the chunks.

.. list-table:: Stages of a combination slot
   :header-rows: 1

   * - Stages
     - Work
   * - 3 to 5
     - row sums of the eight column products, one level of the adder tree per stage
   * - 6, 7
     - residual rows shifted, clamped, rounded with their offset and saturated
   * - 8 to 10
     - d: 9 x 9 partial products, the product per residual row, the sum of the three
   * - 11 to 13
     - t: 13 x 9 partial products, the sum per chunk of d, the sum of the chunks
   * - 14, 15
     - x_rest: shift by q_m and clamp, then round, negate and saturate
   * - 16 to 18
     - B: 9 x 11 partial products, C[r][m] * x_rest, then 16 A_r added
   * - 19, 20
     - residuals and parameters shifted, clamped, rounded with their offset and saturated
   * - 21 to 23
     - chi-square: 9 x 9 partial products, the squares, their sum

The track word is written into the track FIFO at stage 23.

Because the back end never stalls, every item that enters it (combinations, headers and trailers
alike) must hold a credit of the track FIFO at its output. The earlier combination of a cycle, or a
lone one, always takes slot 0, and the FIFO reads slot 0 before slot 1, so the combination order
survives odd counts and backpressure.

The track FIFO holds 64 entries of 258 bits (kind and track word) in two register-file banks of 32
entries. Entry n of the ring is kept in bank n[0], so the two items of a cycle, which are always
consecutive, fall into different banks, and each bank takes at most one write and one read per
cycle. Every item is written to its bank. A head register per bank holds a copy of the bank's oldest
item, and the item after it waits in a next register or in the bank's read data, because the bank
reads its third item in every cycle that the item exists. When the head pops, the second item moves
into the head register and the third becomes the second, so the FIFO shows its two oldest items in
the cycle after their write and pops two per cycle, as a flop array would. For example, with five
items held from entry 6 on, bank 0 holds entries 6, 8 and 10 and bank 1 holds entries 7 and 9. The
output shows entry 6 from the head register of bank 0 and entry 7 from that of bank 1. Bank 0 has
entry 8 in its next register or read data and reads entry 10, so a pop of two moves entries 8 and 9
into the head registers in one cycle.

The bank read has one cycle of latency, so an item written in the cycle before cannot be read yet.
While a bank holds fewer than three items, a written item goes straight from the write port into
the head or next register instead, and the bank is not read at the address being written. The
registers only copy bank entries, so the 64 credits match the 64 bank entries. A flush or reset
clears the pointers, the count and the flags that select the read data, and whatever is left in
the prefetch registers is never shown.

tak_dedup
~~~~~~~~~

Dedup takes up to two tracks per cycle from FD, in combination order, and compares each track with
its 31 neighbours on either side. As in rw the rule is pairwise, so a track's fate is final once 31
later tracks have arrived or the event has ended. Survivors go to an output FIFO and leave one per
cycle on m_track. After the event's last track it builds the end-event word from the trailer, with
TRACKS filled and the sticky field taken from the csr, and reports the accepted word to the csr on
``ee_valid`` and ``ee_trl`` for STICKY and the counters. TRACKS stops at 0xFFFF. An event can send
far more tracks than that (512 roads of 256 combinations give 131,072), and a count that wrapped
would report such an event as nearly empty.

tak_csr
~~~~~~~

The csr holds the AXI4-Lite registers, the counters, STICKY and ``irq``. A write is applied byte by
byte under its strobes, and a command bit only acts when its byte is strobed. Its load engine parses
s_load packets and drives the write ports of the bank and rw (patterns), ssmap (module tables), comb
(sector table) and fit (constant sets). Pattern writes are only issued while the datapath is idle,
and never to an address hole, so the bank needs no hole logic.

The idle drops of the ports reach the counters two cycles after the words were taken. The counts
still on their way when a counter clear takes effect belong to words taken before the clear, so
the csr discards the idle drops of the two cycles after a clear. Without that, words taken just
before the clear would survive it in IDLE_DROPS.

Check-pattern (tak_csr_check) reuses the match path instead of a second comparator. An accepted
start sends a private event straight into the bank input, three registered beats in a row:

* a header whose descriptor has the check bit set, the next event's context, eight layers,
  don't-care width 0, threshold = popcount(mask) and required = mask,
* one hit beat with the masked lanes valid and superstrip = check word bits [15:0],
* the trailer.

While the check is busy the bank input is switched from SM to these beats. SM is quiet then,
because a start needs an idle datapath and the ingress start gate holds every event back. penc
sees the check bit when it picks the context up. It sends no header, roads or trailer on PE, hands
the fired addresses to the csr at one per cycle on ``chk_valid`` and ``chk_road``, and at the end
pulses ``chk_release`` for the bank and ``chk_done`` for the csr. It then stays on the same context,
because the ingress has not moved on either. The csr registers each address once more before
counting it and writing it into the result FIFO, so neither the penc output nor the FIFO write
sits on the candidate path.

The result FIFO is the library flop FIFO (tak_fifo) with 256 entries of 12 bits, so a CHECK_RESULT
read sees the head at once and pops it. At 3,072 bits it would stay in flops behind a RAM wrapper
anyway. An address is written one cycle after penc gives it and can be read in the next cycle, and
penc gives the last address no later than ``chk_done``, so done is raised two cycles after
``chk_done``. A full build takes about 4,100 cycles for a check that fires every pattern.

SIZES is a constant made from the layer, sector and hit-buffer sizes in rtl/tak_defs.vh, so it
follows the build without a parameter of its own.

tak_spy
~~~~~~~

The spy keeps a circular buffer per tap (the words popped by the ingress on each layer, the m_mon
words and the m_track words) and freezes them all when the end-event word of a flagged event
leaves the block. Every tap word first goes through one register stage, so no datapath signal
drives a RAM enable or an event list directly, and the whole spy runs one cycle behind the ports.
The freeze is decoded on the port beat (tlast, type bit, and flags AND FREEZE_MASK) and delayed by
the same stage, as is ``spy_release``, so a release and a freezing word of one port cycle still
meet inside the spy, where the release wins.

An event begins in m_mon and m_track at the word after a tlast. A layer tap cannot use tlast,
because a lost tlast or a late word popped between events would put words in the wrong event. It
starts an event at the layer's first pop in a current event, or at a word popped with no event
current whose tag differs from the event tag of the word before. For example, with event 10
current on layer 3 the words tag 10, tag 10, tag 74 (dropped as a bad tag) and tag 10 with tlast
all carry event tag 10 and form one event. If the timeout then closes layer 3 of event 11 and its
tlast is popped before event 12 starts, that late word carries its own tag 11 and joins the event
11 words before it. Popped once event 12 is current, it belongs to event 12.

Each tap (tak_spy_tap) has its buffer in one tak_ram_1p. It is written while recording and read
only while frozen, so one port is enough, and the address comes from the write position or from
SPY_ADDR depending on the frozen flop alone. A tap also keeps the last 16 events that began in it
in a shift register, newest first, each with its tag, start position and a lapped bit. The lapped
bit is set when the tap writes the event's start position again, which is exactly the
depth-th write after the start, so we need no counter per event. Every cycle the failing tag is
compared with the 16 entries, the newest match is found by isolating the lowest set bit, and the
result (found, start, lapped) is registered in the tap. The top only picks one of ten registered
results for SPY_STATUS, so the search and the tap select never share a path.

.. list-table:: Spy timing, for a word accepted at a port in cycle t
   :header-rows: 1

   * - Cycle
     - Spy
   * - t + 1
     - the word is in the input stage, is written to its RAM and, if flagged, freezes
   * - t + 2
     - positions, event lists and the frozen flop hold the word, and the taps search
   * - t + 3
     - SPY_CTRL[9] and [31:16] count the word, and the search results are registered
   * - t + 4
     - ``frozen`` and the SPY_STATUS fields are set together

The csr sees the spy through the signals below. A SPY_DATA read is a pulse on ``rd_req`` with
SPY_ADDR and the tap select, and the csr completes the AXI4-Lite read when ``rd_valid`` comes.

.. list-table::
   :header-rows: 1

   * - Signal
     - Timing
   * - ``rd_req``, ``rd_pos``, ``rd_word``, ``tap_sel``
     - sampled in the read cycle r, in which the selected RAM is read if ``frozen`` was set in
       cycle r - 1
   * - ``rd_valid``, ``rd_data``
     - one-cycle pulse in cycle r + 2, data 0 when the read was refused
   * - ``spy_release``
     - one-cycle pulse, clears the status outputs in the next cycle and restarts the taps one
       cycle later
   * - ``frozen``, ``fail_tag``, ``sel_*``
     - registered, ``sel_*`` one cycle after a change of ``tap_sel``

The csr registers both pulses, so ``spy_release`` comes in the cycle in which it raises the write
response and ``rd_req`` one cycle after it takes the read. That is why a read looks at ``frozen``
of the cycle before: SPY_DATA then agrees with a STATUS read taken in the same cycle. A read uses
the RAM in the ``rd_req`` cycle itself, and the taps write again only two cycles after a release
pulse, so a read and a write never meet on the single port, even for a read that arrives in the
cycle after the release. The spy has no flush input.

The csr drives the spy's controls from SPY_CTRL and SPY_ADDR. A SPY_DATA read becomes a one-cycle
``rd_req`` in the cycle after the address handshake, and the csr holds arready low and completes the
read when ``rd_valid`` returns, a fixed few cycles later. Every other register is read as before.
The layer taps come straight from the pop of each layer FIFO, with the word, its tag and tlast, so
the FIFO keeps every bit of tdata. The m_mon and m_track taps see the beats accepted at the ports.
STATUS[5] shows the spy's frozen bit.

Flow control
------------

Backpressure runs from m_track through dedup and the track FIFO credits back to comb, from comb and
tak_mon through rw and penc to the bank context, and from there through the ingress start gate to
the input FIFOs. Nothing is dropped for lack of space anywhere. A data error never stops the flow:
bad words and hits are dropped and flagged, a late layer is closed by the timeout, and saturated
results are sent with their flags.

Flush
-----

A flush is a one-cycle pulse ``dp_flush`` from the csr to every unit. Each unit drops whatever it
holds of any event and returns to its idle state, keeping its tables and configuration. The
ingress empties its FIFOs and leaves push mode on every layer, and the event counter that picks
contexts and pages starts again at 0. The in-event bits on the write side are kept, so a layer that
was cut mid-event drops its words up to the tlast before it joins again.

tak_mon and tak_dedup keep their output stage. A beat already valid is held until accepted, and a
frame that has started is closed with a flushed end-event word. Each raises its flush-busy output
until that is done, and the csr reports the flush as busy until both are low and every unit is
idle.

Bank self-test
--------------

The bank self-test (Tacking-AM interface, section Bank self-test) is not built yet, and this
section is how we plan to build it. A new sub-unit of the csr, tak_csr_selftest, sits beside tak_csr_check and drives
the same path into the bank tree. Each check is the three-beat private event of check-pattern: a
header with the check bit set, eight layers, threshold 8, required 0xFF and don't-care width 0,
one hit beat carrying the eight superstrips of the copy word, and the trailer. The mux that
switches the bank input from SM to the check beats takes a third input, and since at most one of
the two engines can be busy, the fired addresses on ``chk_valid`` and ``chk_road`` go to whichever
one is. The ingress start gate holds events while either is busy.

The copy words come from the pattern copy RAM in tak_rw, which has a single port. Today it serves
the load engine's writes and the road reads of rw, and we add the zeroing walk and a read port for
the self-test (address in, registered word out). The start rules keep these apart, so the port mux
needs no arbitration, only an assertion that one requester at most is active. The walk runs only
after the port reset, while loads and starts are held and every pattern is disabled, so no road
reads the copy. Loads and the self-test run only while the datapath is idle, and each holds the
other off. The walk counter sits in rw beside the RAM, writes address 0 to N - 1 with zeros, one
per cycle, and tells the csr when it has ended, for STATUS[6] and the start and load gates.

Two checks are in flight at once, through the two contexts, as with events. The engine reads C(a)
ahead and keeps the superstrips of each check in flight in registers. It issues the check of the
next non-zero address into one context while penc reads out the previous check from the other,
and penc reads one context at a time, so readouts come back in issue order. Every fired address
other than a goes to the copy port in the cycle after it arrives, which keeps up with penc because
both move one address per cycle, and the read-ahead takes the port in the cycles that no fired
address needs. penc currently stays on its context after a check, because the ingress never
counted it. For a self-test check it will read the context named in the header and leave its
event pointer alone, so after a run, or an abort, the pointer names the context that the ingress
gives the next event.

The record FIFO is 16 entries of 26 bits in flops. A check writes its records as its readout goes
on, behind a commit pointer, and SELFTEST_RECORD reads see committed entries only. When the check
finishes, the commit pointer moves up, the error count adds the check's records and SELFTEST_ERR
is raised. On an abort the write pointer returns to the commit pointer, which discards the records
of unfinished checks. The first record that finds no room sets a lost bit that is committed with
its check, and no record is written after it. This is what keeps the records read a prefix of the
full list whatever software does.

A flush reaches the engine as ``dp_flush`` together with every other unit. A CTRL write that sets
run gives the engine its own abort pulse instead, and the engine applies the clears that
``dp_flush`` applies to the bank and penc (the readout and both contexts), so the rest of the
datapath sees nothing. Busy drops once the clear has reached every group, and the csr reports a
flush as busy until then. The interface allows 16 cycles for this.

The 16 cycles per checked address are a design budget and have not been measured. It rests on
the overlap above: the issue of a check and its way through the tree are hidden behind the
readout of the previous one, which takes penc's prepare and fill cycles, one road, the trailer and
the release. The first RTL will measure it in a top-level run.

Rate budget
-----------

The rate case is 400 kHz Poisson events (900 cycles apart on average), 64 hits per layer, 128
roads and 4 combinations per road, so 512 combinations per event. The target is an end-event word
within 6 us of the event's last input word at the 99th percentile, with ``s_hit_tready`` never low.

A fitter finishing one combination per cycle would be busy 57% of the time, and our planning queue
model of the rate case puts its 99th-percentile latency near 2,750 cycles (7.6 us), which misses
the target.
That is why the fitter has two combination slots. A rate-case road has 10 or 11 hits, so its
products take 2 cycles of the 64 multipliers and its 4 combinations take 2 cycles of the two
slots. The hit fetch also takes 2 cycles when one layer holds 4 of the road's hits, thanks to the
two-hit chain walk. At 256 to 300 cycles per event the same model gives 860 to 1,100 cycles at the
99th percentile, and no input FIFO above 325 words.

Every other stage must keep its rate without bubbles.

.. list-table::
   :header-rows: 1

   * - Stage
     - Sustained rate per cycle
   * - ingress, ssmap, bank, hitbuf
     - 8 hits
   * - penc, rw
     - 1 road
   * - comb, fitter slots
     - 2 combinations
   * - fit to dedup
     - 2 tracks
   * - m_track
     - 1 track

m_track sends one track per beat, so the rate case runs with a hit-sharing threshold of 6, which
removes the duplicate combinations of a road, and the rate test states that setting.

RAMs
----

Every RAM is instantiated through ``tak_ram_1p`` (one port) or ``tak_ram_1r1w`` (one read and one
write port), both with a registered read. An array of up to 4,096 bits stays in flops. A larger
one is tiled in width and depth from the ASAP7 macro of the right kind that gives the smallest
total area, and the wrapper picks it from WIDTH and DEPTH at elaboration. The single-port macros
have no write mask. The register files (one read and one write port) have one, so a narrow RAM is
folded into them: with 512 x 18 bits, for example, two words share one 36-bit line of a 128 x 64
register file, and a write sets only its own half.

.. list-table::
   :header-rows: 1

   * - RAM
     - Unit
     - Size
     - Wrapper
     - Macro and tiling
     - Macros
   * - input FIFOs
     - ingress
     - 8 x 512 x 42 bits (tlast, tag, a parity error bit and tdata)
     - 1R1W
     - fakeregfile_128x64, 4 deep
     - 32
   * - module tables
     - ssmap
     - 8 x 256 x 52 bits
     - 1R1W
     - fakeregfile_128x64, 2 deep
     - 16
   * - bucket heads
     - hitbuf
     - 8 layers x 2 pages x 512 x 18 bits (two pointers)
     - 1R1W
     - fakeregfile_128x64, 2 words a line, 2 deep
     - 32
   * - hit store
     - hitbuf
     - 8 layers x 2 pages x 2 copies x 256 x 41 bits
     - 1R1W
     - fakeregfile_128x64, 2 deep
     - 64
   * - pattern copy
     - rw
     - 4096 x 144 bits
     - 1P
     - fakeram7_2048x39, 2 deep and 4 wide
     - 8
   * - sector table
     - comb
     - 4096 x 8 bits
     - 1R1W
     - fakeregfile_128x64, 8 words a line, 4 deep
     - 4
   * - constant sets
     - fit
     - 256 x 1,536 bits as 24 RAMs of 256 x 64
     - 1P
     - fakeram_256x64
     - 24
   * - side delay
     - fit
     - 32 x 170 bits
     - 1R1W
     - fakeregfile_32x46, 4 wide
     - 4
   * - accumulator delays
     - fit
     - 2 slots x 16 x 296 bits
     - 1R1W
     - fakeregfile_32x46, 7 wide
     - 14
   * - track FIFO
     - fit
     - 2 x 32 x 258 bits
     - 1R1W
     - fakeregfile_32x46, 6 wide
     - 12
   * - track store
     - dedup
     - 2 x 32 x 256 bits
     - 1R1W
     - fakeregfile_32x46, 6 wide
     - 12
   * - check-pattern results
     - csr
     - 256 x 12 bits
     - tak_fifo
     - flops
     -
   * - spy buffers
     - spy
     - 8 x 256 x 41, 256 x 33 and 256 x 257 bits at the shipped depth
     - 1P
     - by the same rule
     -

The two short delay lines of the fitter (16 x 144 and 16 x 189 bits) stay in flops. The road
window of rw (64 x 144 bits, compared in parallel) is a register array in its unit, since no macro
offers those ports. The synthesis limit on inferred arrays (SYNTH_MEMORY_MAX_BITS in syn/config.mk)
is raised to 9,216 bits for it alone.

The pattern copy of rw is the one RAM on a single-port macro, because one port is enough: its
words are written by the load engine, which writes patterns only while the datapath is idle, and a
single port needs 8 large macros where a register file needs 96 small ones. The sector table, which is
loaded the same way, folds well into a register file and keeps its two ports. The constant store
of the fitter was a single-port RAM from the start and still reads a sector's whole set of 1,536
bits in one cycle, from all 24 macros at once.

The macros have Verilog models of our own in rtl/lib (one module per macro, named like the cell),
which the three file lists include, so every test simulates the same wrappers as the layout. The
four models are thin shells around one behavioural core, tak_macro_model, with a masked write port
and a read port. A single-port model drives both ports from its one address, with the mask all
ones, and writes when chip and write enable are set or reads when only chip enable is. The models
hold their output while not read and on a write, and a read of the word written in the same cycle
returns the old word. The liberty files give only timing, so these are our assumptions about the
fake macros, and the wrappers need nothing else from them. Synthesis reads
the wrappers with the macros as black boxes from their liberty and LEF files (``make synth``).

Functional coverage
-------------------

Beside line and branch coverage, the top-level testbench samples the cover points below
(dv/top/tak_top/tak_cov.svh). Most of them watch the block's ports. The event mode is taken from
the event start in the ingress, the commit from the COMMIT write in the csr, and the busy units
from their idle bits. ``make coverage`` runs them on the one-bank build and fails when a bin is
neither hit nor waived with a reason in dv/coverage_waivers.txt. No bin is waived.

.. list-table::
   :header-rows: 1
   :widths: 18 27 45 10

   * - Cover point
     - Sampled at
     - Bins
     - Count
   * - Event mode
     - every event start
     - 6 or 8 layers, the widest don't-care width (0, 1 or 2), bitmap on or off, recovery on or
       off, and the cross of these four (24 bins). Threshold 4 to 8, no, one or several required
       layers, hit-sharing threshold 0 to 8
     - 50
   * - End-event flags
     - every end-event word on m_track
     - each of the 16 flags set (parity to check overflow)
     - 16
   * - Combination cap
     - every end-event word of an event with fitted combinations
     - cap reached or not
     - 2
   * - Track
     - every track word on m_track
     - the missing layer of a 7-of-8 fit (0 to 7), and each saturation flag (five parameters,
       chi-square and the restored coordinate)
     - 15
   * - Commit
     - every COMMIT write
     - untagged or by tag, between events or while an event arrives, and their cross
     - 8
   * - Flush and port reset
     - the first cycle of each, once per unit busy then
     - the ten datapath units, flush or port reset, and their cross
     - 32
   * - Output stall
     - every cycle a valid beat waits for ready
     - on m_track a track word or an end-event word, on m_mon a road word or the last word
     - 4

That makes 127 bins.

Synthesis and layout
--------------------

The full-size block is too large to synthesize or time flat on our machines, because the 128 bank
groups alone are about 3.6 million cells. ``make synth`` therefore splits it into parts, listed in
syn/parts.mk. A part is synthesized once, as a design of its own, and is a black box in the design
above it:

.. list-table::
   :header-rows: 1

   * - part
     - instances
     - linked into
   * - tak_bank_group
     - 128, 16 per bank
     - tak_bank_slice
   * - tak_bank_slice
     - 8
     - tak_top (in tak_bank)
   * - tak_ingress_port
     - 8
     - tak_top (in tak_ingress)
   * - tak_hitbuf_layer
     - 8
     - tak_top (in tak_hitbuf)
   * - tak_comb_fetch
     - 8
     - tak_comb
   * - tak_comb, tak_dedup, tak_rw, tak_spy
     - 1 each
     - tak_top
   * - tak_fit
     - 1
     - tak_top

We link the repeated modules because the slang frontend with kept hierarchy gives every instance
its own copy of the module, and the top would otherwise synthesize each copy again. The fitter is
a part because of its size and its own 1.5 ns clock, everything else runs at 2,778 ps. Comb,
dedup, rw and spy are parts so that they are synthesized beside the top, which runs ABC on one
module after another. Every instance of a part uses the module's default parameters and has the
same ports, so one netlist serves them all and a part is picked by module name. The ten spy taps
are not a part and are synthesized one by one inside tak_spy, because the monitor and track taps
have other entry widths than the eight layer taps. The parts are synthesized side by side
(``SYNTH_JOBS``, four by default). ``SYNTH_FROM`` lets a run copy a
finished part from another work folder instead of synthesizing it again, which is meant for the
fitter, the longest part at about a quarter of an hour, when its sources have not changed.

OpenSTA then runs at the slow corner before placement, on data pins only, once per part, inner
parts first, and once for the top. A part's run first writes a timing model (a liberty cell with
setup and hold at its inputs and clock-to-output delays) and then reports only the paths between
its own registers and macros. The paths through its ports are timed in the run above it, where
the model sits in their real context instead of the 40% port budgets of syn/constraint.sdc. So
the bank stage into a slice is timed in the top's run, the slice's stage into the group stages in
the slice's run (with the group's model), and the patterns and leaf encoder in the group's run.
The readout loop through tak_penc into head_take closes in the top's run on the slice's model.
The flow reads the sources of a part again only when they change, so the Makefile removes a
part's first netlist when syn/parts.mk or syn/config.mk is newer.

Every synchronous reset or set ends in a gate of its own at the flop's D pin. Yosys infers a
register with a synchronous reset as a ``$_SDFF_`` cell (``$_SDFFE_`` or ``$_SDFFCE_`` with an
enable), and ASAP7 has no such flop, so dfflibmap would turn the reset into plain logic that ABC
then merges into the next-state function. That is the same function in silicon, but a simulation of
the netlist from X can hold a flop at X through reset. In the one-bank netlist, for example, the
next state of beat_reg[3] in tak_load under reset was the AND of an AO21 that passes beat_reg[3]
and an AO221 that passes its inverse, which is 0 for either value but X AND NOT X in the simulator.
We therefore give the flow syn/tak_reset_last.v as its latch map (LATCH_MAP_FILE), the one techmap
that runs after the generic synthesis and ahead of dfflibmap and ABC. It maps each of these cells
to a plain flop behind an AND (reset to 0) or an OR (set to 1) whose data input, the next state,
is kept as a net of its own (keep attribute). ABC maps the next-state logic apart and cannot fold
the reset into it, but it still maps the gate together with the reset side, so a reset or clear
that reaches hundreds of flops is buffered like any other net. The hold mux of an enable sits ahead
of the gate, so reset also wins over the hold path as in the RTL. For ``$_SDFFCE_``, whose enable
gates the reset, the gate takes the enable and reset together. The file maps the two latch types
of the platform map that it replaces as well. Every synthesis reads syn/config.mk, so ``make
synth``, ``make synth-fit``, ``make pnr`` and ``make gls`` all build their netlists this way.

A first version instantiated an AND2x2 or OR2x2 cell at each flop, out of ABC's reach. Its reset
nets were left unbuffered before placement, and the counter clear of tak_csr, one AOI21 driving
736 gates, gave -396 ps in the whole-design run of ``make synth``. The fitprodhit partition was
laid out with that version.

Yosys also infers a synchronous reset on a register that loads a constant under some condition
without a reset in the RTL, and those registers get the gate too. In tak_dedup, most of the gates
sit on the output word tdata_reg, because the end-event word that closes a flushed frame
(close_word) is zero in most of its bits.

``yosys -c syn/tak_reset_last_check.tcl`` proves with equiv_induct that the map keeps the function
of all 40 cell types it takes (8 ``$_SDFF_``, 16 ``$_SDFFE_`` and 16 ``$_SDFFCE_``), against the
Yosys models of those cells. With the first version of the map it failed as it should on two copies
with a planted error, one with the reset value inverted and one with the hold mux inputs swapped.

The synthesized netlist of the csrload partition was proved equivalent to its RTL from the zero
state by syn/netlist_check.tcl and ABC's dprove (239 s) with the first version of the map, pointed
at the synthesized netlist instead of the routed one. The README (Layouts) gives which partitions
were routed before the map came in.

syn/report.py prints, per unit of the top, the cells, the area, the worst slack in the top's run,
the worst slack inside the parts the unit contains and the worse of the two. It then gives the
worst slack per stage with generate indices folded (so the bank stage, the group stage, the
patterns and the leaf encoders each give one figure), the worst paths of every run, the worst
path of the design, every failing endpoint and every path across the pattern array under 700 ps.
Those are the paths of the slice and group runs and the paths of the top's run that start or end
in tak_bank, because the array stages need that margin for the wire delay a figure before
placement does not show. The script fails on a missing report or section.

Layout runs one partition at a time (``make pnr PART=<name>``), with the same syn/config.mk and
syn/constraint.sdc as synthesis and the chip clock of 2,778 ps for every partition. A unit of up to
about 60,000 cells after synthesis is laid out whole. A larger unit is laid out as its repeated
sub-unit and the rest, or at reduced parameters:

.. list-table::
   :header-rows: 1

   * - PART
     - top
     - contents
   * - pencmon
     - tak_part_pencmon
     - tak_penc and tak_mon side by side
   * - csrload
     - tak_part_csrload
     - tak_csr with check-pattern and tak_load, the spy signals as ports
   * - ingress
     - tak_ingress
     - the whole unit, 32 register-file macros
   * - spy
     - tak_spy
     - the whole unit, 14 macros
   * - ssmap
     - tak_ssmap
     - the whole unit, 16 macros
   * - dedup
     - tak_dedup
     - the whole unit, 12 macros
   * - fitfront
     - tak_fit_slot_front
     - stages 2 to 15 of one combination slot of the fitter, with the row-sum delay line
   * - fitback
     - tak_fit_slot_back
     - stages 16 to 23 of the same slot
   * - hitlayer
     - tak_hitbuf_layer
     - one layer of the hit buffer, 12 macros
   * - hitrest
     - tak_hitbuf_rest
     - tak_hitbuf with its eight layers cut out
   * - fetch
     - tak_comb_fetch
     - one fetch unit of the comb
   * - combrest
     - tak_comb_rest
     - tak_comb with its eight fetch units cut out
   * - slice
     - tak_bank_slice
     - bank stage, candidate queue and group pick, at two groups of two patterns
   * - group
     - tak_bank_group
     - 32 patterns, group stage and leaf encoder, the tile repeated 128 times
   * - rw
     - tak_rw
     - the road warrior at a window of 4 roads (64 in the product)
   * - fitprod
     - tak_fit_prod
     - the product front end, defined whole
   * - fitprodhit
     - tak_fit_prod_hit
     - one hit place of the product front end, eight of them in the product
   * - fitprodrest
     - tak_fit_prod_rest
     - tak_fit_prod with its hit places cut out, the product store at 2 of its 16 hits per buffer
   * - trkfifo
     - tak_fit_trkfifo
     - the track FIFO of the fitter, two banks of 32 x 258 in 12 register-file macros

The two wrappers (syn/tak_part_*.v) connect their units as tak_top does and bring every other
signal out as a port. ``make lint-syn`` lints them. syn/pnr_cut.tcl writes the rest of the hit
buffer and of the comb: Yosys reads the unit with its sub-units as black boxes and turns every
sub-unit instance into ports (its inputs become outputs of the rest and its outputs inputs), except
the clock. These two partitions are mostly wiring with thousands of port bits, so their die is
sized for the pins. The bank slice runs at ``BANK_PATTERNS=4`` and ``GROUP_PATTERNS=2``, which
keeps every stage of the slice, but its group pick chooses between two groups instead of sixteen.
The road warrior runs at ``WINDOW=4``, the fewest roads at which a new road meets three older ones
and the pointers and tags keep more than one bit. Its compare network and the OR and mux trees
behind it are much shallower than at 64, so its timing does not stand for the product's.
The product front end is cut by hit place. Each of its eight hit places (column select, row
copies of the coordinate, 16 partial products and the row sums) is an instance of
tak_fit_prod_hit, laid out once as fitprodhit. syn/pnr_cut.tcl cuts the hit places out of
tak_fit_prod as it does for the hit buffer and the comb, and the rest (fitprodrest) is laid out at
a product store of 2 hits per buffer (``SLOTS=2``, 16 in the product), because at full depth the
rest is 292,270 cells after synthesis, nearly all of it the store and its read ports.

A partition's ports are flops of its neighbours on the same clock tree, so syn/constraint.sdc
refers every input and output delay to the clock pin of one register of the partition
(``-reference_pin``, the middle register by name). While clocks are ideal that is the ideal edge.
Once the tree is built, a port launches and captures at the propagated arrival of that pin, at
each corner and each step, so it behaves like a register beside it. At the ideal edge every input
would look like a hold violation against the propagated clock at the capturing flops. For
example, the reference register of fitfront sees the clock at 130 ps at BC after routing, so an
input of fitfront launches 130 ps plus its external delay after the edge.

A single source latency on a virtual port clock, measured after clock tree synthesis, does not
work here. fitfront was laid out that way with the mean of the tree's minimum and maximum
latency, 251 ps. The routed tree measured 108 to 149 ps at BC and 177 to 242 ps at WC, because
the placement estimate at that step runs high and the tree at BC is about 60% of the tree at WC.
The outputs were left with -12 ps of hold at BC after the repair had put up to four hold buffers
on each of them.

Inputs and outputs carry 40% of the period as maximum delay, inputs 5% and outputs zero as
minimum delay. Macros are placed with a 2 um halo, and repair keeps a hold margin of 20 ps.
State machines are not recoded in a partition's synthesis, for the netlist check below.
syn/pnr_sta.tcl times the routed block at WC and BC on the extracted parasitics, and
syn/pnr_report.py prints cells, area, utilization, worst and total negative setup and hold slack
at both corners, the worst register-to-register path at WC, DRC count, run time and peak memory.
It fails on a missing or unparsed figure, an unrouted net, a router DRC violation or negative
slack. The register-to-register figure gives the data delay and the clock period that path needs
(period less slack). The 1.5 ns stage rule of the fitter is read off the period of the fitter
partitions (fitfront, fitback, fitprodhit, fitprodrest and trkfifo), and ``make synth-fit``
checks it before placement.

A whole combination slot (62,453 cells and 7 register-file macros in ``make synth-fit``) needs
more memory than a layout here has, so the layout cuts it in two at its stage 15 registers.
syn/pnr_split.tcl reads the RTL of tak_fit_slot into Yosys and grows the back half from the
slot's outputs, stage by stage, through logic and flops until it reaches x_rest_s15_reg,
rest_sat_s15_reg, the output of the row-sum delay line or a slot input. Yosys moves those cells
into tak_fit_slot_back and the rest into tak_fit_slot_front, and writes both to the work folder
(split/tak_fit_slot_split.v), where ``make pnr`` picks them up. The back half holds the
corrections, the final rounding and the chi-square, the front half the row sums, the delay line,
the residuals and the restoration.

``make netlist-check PART=<name>`` compares a routed partition with its RTL. Yosys builds a miter
of the RTL and of the netlist on the liberty functions of the cells, both from a zero state, and
ABC's ``dprove`` must prove it within 20 minutes. The RAM macros have no function in their liberty
files, so they are cut out on both sides. Every macro instance becomes ports of its partition,
named after the instance: its outputs are free inputs shared by the two sides, and its inputs are
outputs that must match. That proves the logic around the macros and every connection to a macro
pin, but not the macros themselves, their read latency or what a read returns after a write,
which rest on the simulation models in rtl/lib. For a fitter half, hitrest and combrest the
reference is what syn/pnr_split.tcl or syn/pnr_cut.tcl wrote, so the cut itself is not checked
against the unit. The zero state is only the same state on both sides when the netlist keeps the
register encoding of the RTL, which is why state machines are not recoded.

Where the proof fails or does not decide, ``make netlist-sim PART=<name>`` is the fallback. It
simulates the routed netlist (the ASAP7 cell models) beside its RTL in Icarus from an unknown
state, drives random inputs (a flush input about once in 64 cycles, the reset only for the first
16), and compares every output bit that the RTL gives as 0 or 1 on every cycle after reset. It
fails on any mismatch or when no bit was compared. A pass is a simulation result and not a proof.
