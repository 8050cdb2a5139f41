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
The stop tag is the newest tag pushed by any layer. A pushed tag moves it only when it lies 0 to
127 tags ahead, so the register is cleared with the expected tag, and a restart at an unrelated
tag starts without a stop tag. A layer that is out of push mode when run is cleared joins at its
next boundary to push its words up to the stop tag's tlast. Each port keeps a bit that says it has
passed the stop tag, because the tags of the words it drops afterwards come round to at or before
the stop tag after 128 events. The bit clears only when the stop tag moves, which
tak_ingress_newest signals with its moved output, so a run set that pushes nothing leaves a passed
layer passed. Only words taken while run is clear set it.
Each port also keeps the tag of the first word of its current event, so that a tlast whose own
tag is corrupted still ends the stop when its event began with the stop tag. The tag of the event
of the newest end-event word is kept too, taken only while run is set or a word has been pushed
since the last forgetting, and the read side finishes a layer at a stop with it. That finish is
registered, so a layer found ready in the cycle in which the timeout expires is left out of the
timeout's close and flags JOIN_DROP beside TIMEOUT.
A port leaves push mode when either tag of its last pushed tlast, its own or its event's first,
matches the stop tag, and the push decision for a word judged in that cycle uses the same two
compares. The first tag matters when the layer dropped an event's first word at an earlier stop
and pushed its tlast after run was set again. Both compares lie on the path from the newest tag
through the push back into the newest-tag register. They run in parallel, so the second one
costs an OR gate on that path.
The expected tag is forgotten only when no port is in push mode or leaving it at this boundary, no
FIFO holds a word or is being pushed, and no event is open, so the last words of a stop must first
pass the FIFO and close their event, while a word that is being dropped does not hold it back. For example, in run_resume_at the tag was still kept when run was set again 8 cycles after
the last word of the stop tag was taken, and forgotten from 9 cycles on.
The reference model drains a stop as soon as its last word is taken, so a set after that word
leaves it two outcomes. In run_resume_at it runs one instance that keeps the tag and one that
forgets it from that write, and the block's words and counters must follow one of them whole.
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

The monitor formatter turns RM into monitor words for tak_chain, which owns the m_mon port. It
uses the monitor and bitmap enables and the chain setting of the descriptor, and computes the error
bit from the trailer flags as they leave rw (PARITY to SS_RANGE). Every word gets its parity bit,
road words get the chip ID and bitmap-follows, and bitmap words get the event tag. An event whose
setting has the upstream enable or the downstream bit set always gets an end-event word, even with
its monitor enable clear. On a flush the formatter drops the word it holds, because its output is
internal now and the frame on the port is closed by tak_chain. tak_dedup resets tlast of m_track
together with tvalid, and tak_chain does the same for m_mon, so every control output is known from
the first cycle after reset.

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

The first address that finds the FIFO full sets ``dropping_reg``, and from then on no address of
that check is written, even after CHECK_RESULT reads have made room. Without it a slow reader
could find a gap in the ascending list, an address that was only counted followed by a later one
that was stored. The register clears at the next start and at a flush, and what software reads is
always a prefix of the result.

SIZES is a constant made from the layer, sector and hit-buffer sizes in rtl/tak_defs.vh, so it
follows the build without a parameter of its own.

tak_spy
~~~~~~~

The spy keeps a circular buffer per tap (the words popped by the ingress on each layer, the m_mon
words, the m_track words and the ``s_chain`` words) and freezes them all when the end-event word of
a flagged event leaves the block. On m_mon that is a merged end-event word whose chain fault bits
meet FREEZE_MASK[24:20]. Every tap word first goes through one register stage, so no datapath signal
drives a RAM enable or an event list directly, and the whole spy runs one cycle behind the ports.
The freeze is decoded on the port beat (tlast, type bit, and flags AND FREEZE_MASK) and delayed by
the same stage, as is ``spy_release``, so a release and a freezing word of one port cycle still
meet inside the spy, where the release wins.

An event begins in m_mon, ``s_chain`` and m_track at the word after a tlast, and every word of
those taps names its event, the bitmap words included. A layer tap cannot use tlast,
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
result (found, start, lapped) is registered in the tap. The top only picks one of eleven registered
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

tak_chain and tak_dedup keep their output stage. A beat already valid is held until accepted, and a
frame that has started is closed with a flushed end-event word. Each raises its flush-busy output
until that is done, and the csr reports the flush as busy until both are low and every unit is
idle. tak_chain also empties both of its queues and holds ``s_chain_tready`` low from the cycle of
the flush pulse.

Run and the flush reach the units as next values. tak_csr drives ``run_next``, ``dp_flush_next``
and ``flush_busy_next``, the values that its run register and flush state take at the next edge,
formed from its own flops only. Every unit registers them at its top into ``run_reg``,
``dp_flush_reg`` and ``flush_busy_reg`` (only those it uses), and so do the bank slices and groups,
which are laid out as partitions of their own, and the glue of tak_top. Each copy equals the
register in tak_csr in every cycle, so the units behave as if they took the register directly. We
do this for timing. Only tak_csr's next-value logic and the wire lie ahead of a unit's copy, and
the unit's own logic starts at its own flop. The ingress, for example, feeds run and the flush into
the newest-tag logic through about 40 levels, and the first ingress layout failed on them.

For ``flush_busy_next`` not to depend on the other units, the sequencer leaves FL_WAIT for FL_END
once tak_chain, tak_dedup and the self-test are no longer busy, and goes idle from there. A flush
is therefore busy (CTRL[1], STATUS[2]) for one cycle more than the units need.

Bank self-test
--------------

The bank self-test (Tacking-AM interface, section Bank self-test) is the first feature after
release 1.0, and it moves the ID to release 1.1. As in the interface, N is the built pattern count
and C(a) is the copy word at address a.

A new sub-unit of the csr, tak_csr_selftest, reads the copy words of the range from the pattern copy
in tak_rw and sends a check for each non-zero word into the bank, along the path that check-pattern
uses. penc returns the fired addresses of each check on ``chk_valid`` and ``chk_road``, and the
engine looks up every fired address other than the checked one in the copy. The errors go into a
record FIFO behind a commit pointer, so software sees the records of finished checks only. Two
checks are in flight at once, one per context, and penc reads them in the order they were issued, as
it does with events.

Operation
~~~~~~~~~

An accepted start sets busy, loads the range and takes ``next_ctx``, the context of the next event,
as the context of the first check. From then on three parts of the engine run side by side.

The read-ahead requests the copy words F, F + 1 and so on, at most one per cycle. A word is on the
RAM output in the cycle after its request. An all-zero word is skipped there, and a non-zero word
enters the check ring with its address and its eight superstrips. The ring has four entries: the
check being read out, a second issued check, and read-ahead checks waiting for a context. A request
is made only while the ring count plus the requests in flight is below 4, so a non-zero word always
finds its entry.

The issue side sends the oldest unissued check of the ring into the bank as three beats on
consecutive cycles, as tak_csr_check does: a header, one hit beat with the eight superstrips on all
lanes, and a trailer. The header has the check and self-test bits set, eight layers, threshold 8,
required 0xFF and don't-care width 0. Checks alternate between the two contexts, and a check is
issued only while fewer than two checks are waiting for or in their readout. penc frees a context
with ``chk_release`` when it has read it out, so this count is what keeps a context from being
loaded twice.

The fired stream goes through two stages. In stage 1 the engine registers the address from penc and
compares it with the checked address a, the head of the ring. Any other address b is read from the
copy in that cycle. In stage 2 the copy word is on the RAM output and the engine writes the records.
b gives a kind 2 record unless C(b) is non-zero with the superstrips of a. The kind 1 record for a
is placed with the first fired address above a, ahead of the record for that address, or with the
end of the readout when no such address came and a did not fire. The end of the readout
(``chk_done``) goes through the same two stages, and in stage 2 it commits the check.

For example, the check of a = 300 fires 120 and 400, neither of them a duplicate, and 300 does not
fire. 120 arrives first and is looked up. 400 arrives later. It is above 300, which has not come, so
its stage 1 entry carries the kind 1 flag as well as the lookup of 400. Stage 2 writes (kind 2, 300,
120) in one cycle and (kind 1, 300, 0) and (kind 2, 300, 400) together in a later cycle, and the end
of the readout commits all three.

A fired address needs the copy port in stage 1, and the read-ahead waits for a cycle in which no
fired address does. penc gives at most one address per cycle and is not stalled for a check, so the
lookups need no queue. The two stage registers are the whole of it.

The run ends when each address of the range has been skipped or committed. Busy clears and done is
set at the edge that commits the last check or skips the last zero word, so no cycle shows a
finished range with busy still set.

Ports of tak_csr_selftest
~~~~~~~~~~~~~~~~~~~~~~~~~

The engine holds the four self-test registers as well as the run. Keeping SELFTEST_CTRL and its
refused bit here, and not in tak_csr as the check-pattern registers are, keeps tak_csr under the
split limit of about 600 lines.

.. list-table::
   :header-rows: 1
   :widths: 22 6 7 65

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and port reset
   * - ``dp_flush``
     - in
     - 1
     - flush pulse, aborts a run
   * - ``run_set``
     - in
     - 1
     - a CTRL write that sets run takes effect in this cycle, aborts a run
   * - ``start_allow``
     - in
     - 1
     - run clear, STATUS[0] set, no load packet open and the copy walk ended, as judged by tak_csr
   * - ``next_ctx``
     - in
     - 1
     - context of the next event, from the ingress
   * - ``ctrl_write``
     - in
     - 1
     - a write to SELFTEST_CTRL (``write_fire`` and the address)
   * - ``write_data``, ``write_strobe``
     - in
     - 32, 4
     - ``w_data_reg`` and ``w_strb_reg`` of that write
   * - ``record_pop``
     - in
     - 1
     - a read of SELFTEST_RECORD is accepted
   * - ``ctrl_value``, ``status_value``, ``errors_value``, ``record_value``
     - out
     - 32 each
     - read values of SELFTEST_CTRL, SELFTEST_STATUS, SELFTEST_ERRORS and SELFTEST_RECORD
   * - ``busy``
     - out
     - 1
     - ``busy_reg``
   * - ``error_flag``
     - out
     - 1
     - a check with at least one record commits in this cycle, sets STICKY[19]
   * - ``clear``
     - out
     - 1
     - ``busy_reg && run_set``, clears the bank and penc at an abort by run
   * - ``copy_rd_en``, ``copy_rd_addr``
     - out
     - 1, 12
     - copy read in this cycle and its address
   * - ``copy_rd_data``
     - in
     - 144
     - RAM output, the word read in the cycle before
   * - ``tree_valid``, ``tree_kind``, ``tree_lane_valid``, ``tree_data``
     - out
     - 1, 2, 8, 256
     - check beats into the bank tree, registered
   * - ``road_valid``, ``road``, ``road_done``
     - in
     - 1, 12, 1
     - ``chk_valid``, ``chk_road`` and ``chk_done`` of penc

Parameters NUM_BANKS and BANK_PATTERNS give N. The range check and the copy walk assume that the
holes are the addresses at or above N, which holds when NUM_BANKS is 1 or BANK_PATTERNS is 512. Any
other build instantiates a module that does not exist (tak_selftest_needs_holes_at_top), which stops
elaboration, as the window check of tak_rw does.

State
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 8 8 50

   * - Register
     - Bits
     - Reset
     - Content
   * - ``first_reg``, ``count_reg``
     - 12, 13
     - 0
     - F and K fields of SELFTEST_CTRL
   * - ``busy_reg``, ``done_reg``, ``aborted_reg``, ``refused_reg``, ``lost_reg``
     - 1 each
     - 0
     - status bits. Pass is read as ``done_reg`` with ``errors_reg`` at 0
   * - ``errors_reg``
     - 16
     - 0
     - committed record count, saturating
   * - ``current_reg``
     - 13
     - 0
     - current address while not busy
   * - ``end_reg``
     - 13
     -
     - F + K of the run
   * - ``next_read_reg``
     - 13
     -
     - next address to request from the copy
   * - ``ahead1_valid_reg``, ``ahead1_addr_reg``
     - 1, 12
     - 0
     - read-ahead request, the RAM reads it in this cycle
   * - ``ahead2_valid_reg``, ``ahead2_addr_reg``
     - 1, 12
     - 0
     - read-ahead word on the RAM output
   * - ``check_addr_reg[0:3]``, ``check_ss_reg[0:3]``
     - 12, 128
     -
     - check ring, address and superstrips
   * - ``head_reg``, ``issue_reg``, ``tail_reg``
     - 3 each
     - 0
     - oldest unfinished check, next to issue, next free entry, modulo 8 (the low two bits index the
       ring)
   * - ``inflight_reg``
     - 2
     - 0
     - checks issued whose readout has not ended
   * - ``issue_ctx_reg``
     - 1
     -
     - context of the next check
   * - ``issue_state_reg``
     - 2
     - S_IDLE
     - S_IDLE, S_HIT, S_TRAILER, as in tak_csr_check
   * - ``out_valid_reg``, ``out_kind_reg``, ``out_lane_valid_reg``, ``out_data_reg``
     - 1, 2, 8, 256
     - valid 0
     - tree beat
   * - ``checked_done_reg``
     - 1
     - 0
     - a has fired in the current readout, or its kind 1 record is placed
   * - ``lookup1_reg``, ``missing1_reg``, ``end1_reg``, ``road1_reg``
     - 1, 1, 1, 12
     - 0
     - stage 1: copy lookup of a fired address, kind 1 flag, end of readout, fired address
   * - ``lookup2_reg``, ``missing2_reg``, ``end2_reg``, ``road2_reg``
     - 1, 1, 1, 12
     - 0
     - stage 2, the same
   * - ``record_reg[0:15]``
     - 26
     -
     - record FIFO, {kind, b, a}
   * - ``record_write_reg``, ``record_commit_reg``, ``record_read_reg``
     - 5 each
     - 0
     - record FIFO pointers, modulo 32
   * - ``keep_reg``
     - 1
     - 0
     - records of this run are still kept
   * - ``pending_count_reg``, ``pending_lost_reg``
     - 13, 1
     - 0
     - records of the check in stage 2, kept or not, and whether one found no room

Every cycle the engine works from these values (ring count is ``tail_reg - head_reg``, head is entry
``head_reg[1:0]``):

* ``abort = busy_reg && (dp_flush || run_set)``.
* Stage 0, on the penc outputs: ``own = road == check_addr_reg[head]``,
  ``above = road > check_addr_reg[head]``,
  ``missing0 = !checked_done_reg && ((road_valid && above) || road_done)`` and
  ``lookup0 = road_valid && !own``. ``checked_done_reg`` is set by ``road_valid && (own || above)``
  and cleared by ``road_done``.
* Stage 2, on the RAM output: ``zero = ~|copy_rd_data``,
  ``duplicate = !zero && (superstrips of copy_rd_data == check_ss_reg[head])``, a kind 1 record when
  ``missing2_reg``, a kind 2 record when ``lookup2_reg && !duplicate``, a commit when ``end2_reg``,
  a push into the ring when ``ahead2_valid_reg && !zero`` and a skip when
  ``ahead2_valid_reg && zero``.
* Read-ahead request: ``busy_reg && !abort && next_read_reg != end_reg && !lookup0`` and ring count
  plus ``ahead1_valid_reg`` plus ``ahead2_valid_reg`` below 4. It loads ``ahead1_*`` and advances
  ``next_read_reg``.
* Copy port: ``copy_rd_en = lookup1_reg || ahead1_valid_reg`` and
  ``copy_rd_addr = lookup1_reg ? road1_reg : ahead1_addr_reg``. Both are flops, so the path into
  tak_rw is a mux of registers.
* Issue, in S_IDLE: ``busy_reg && !abort && inflight_reg != 2 && issue_reg != tail_reg``. The header
  leaves in the next cycle, ``inflight_reg`` counts up and ``issue_ctx_reg`` toggles. S_HIT sends
  ``check_ss_reg[issue_reg]`` and advances ``issue_reg``. ``road_done`` counts ``inflight_reg``
  down.
* Finish: ``busy_reg && next_read_reg == end_reg && !ahead1_valid_reg`` and no push, with the ring
  empty after this cycle's commit.

The current address is combinational while busy: the address of the ring head when the ring holds a
check, otherwise ``ahead2_addr_reg``, ``ahead1_addr_reg`` or ``next_read_reg``, the first that is
valid. These are in ascending order, so the value never decreases. While idle, SELFTEST_STATUS shows
``current_reg``, which an accepted start sets to F, the end of a run to F + K, and an abort to the
first address left unresolved (see `Abort`_).

A start write (``ctrl_write`` with strobe 3 and data bit 31 set) is accepted when ``start_allow`` is
set, the merged count is not 0 and merged F plus merged K is at most N, computed in 14 bits. An
accepted start clears done, aborted, refused, the error count, lost and the FIFO pointers, sets busy
and ``keep_reg``, and loads ``end_reg``, ``next_read_reg``, ``current_reg`` and ``issue_ctx_reg``. A
refused one clears done and aborted and sets refused. Every write to SELFTEST_CTRL except a refused
start merges its strobed bytes into the F and K fields. If the run finishes at the same edge as a
refused start, done is set (see `Specification points`_).

Record FIFO
~~~~~~~~~~~

The FIFO is 16 entries of 26 bits in flops with three pointers. Records are written at
``record_write_reg``, reads see entries up to ``record_commit_reg`` only, and a commit moves the
commit pointer up to the write pointer. SELFTEST_RECORD returns ``record_reg[record_read_reg]`` with
bit 31 set while the read pointer differs from the commit pointer, and 0 otherwise.

Stage 2 has up to two records in a cycle, the kind 1 record first. The number of entries written and
not yet read, committed or not, is ``used = record_write_reg - record_read_reg``, taken from the
registers, so a pop in the same cycle makes no room. The first record is kept when ``keep_reg`` is
set and ``used`` is below 16. The second is kept when ``keep_reg`` is set, the first (if there is
one) was kept, and ``used`` plus the first is below 16. A record that is not kept clears
``keep_reg`` and sets ``pending_lost_reg``, so no later record of the run is kept, even after reads
have made room. Every record adds one to ``pending_count_reg``, kept or not.

A commit moves the commit pointer to the write pointer after this cycle's writes, adds
``pending_count_reg`` and this cycle's records to ``errors_reg`` with saturation at 0xFFFF, ORs
``pending_lost_reg`` and this cycle's lost record into ``lost_reg``, raises ``error_flag`` when the
check's record count is not 0, clears the pending state and advances ``head_reg``. An abort that
does not meet a commit sets the write pointer back to the commit pointer. This keeps the records
that software reads a prefix of the full list.

Bank path
~~~~~~~~~

The two engines share the check path. tak_csr muxes their beats onto its existing ``check_*``
outputs with ``selftest_busy``, and tak_top keeps one two-way mux in front of the bank with the new
csr output ``bank_held`` as its select. Each engine's beat registers are 0 while it is idle.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Bank input
     - Source
     - Select
   * - events
     - SM stream of tak_ssmap
     - ``bank_held`` low
   * - check-pattern beats
     - tak_csr_check, ``check_tree_*`` inside tak_csr
     - ``bank_held`` high, ``selftest_busy`` low
   * - self-test beats
     - tak_csr_selftest, ``selftest_tree_*`` inside tak_csr
     - ``bank_held`` and ``selftest_busy`` high

``bank_held`` is ``check_busy || selftest_busy``. It also holds the ingress start gate. The fired
stream needs no steering, because both engines see the same wires and only a busy one takes them.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - penc output
     - tak_csr_check takes it
     - tak_csr_selftest takes it
   * - ``chk_valid``, ``chk_road``
     - while ``busy_reg`` (``in_valid_reg``, unchanged)
     - while ``busy_reg`` and not aborting
   * - ``chk_done``
     - in S_WAIT (unchanged)
     - while ``busy_reg`` and not aborting
   * - ``chk_release``
     - goes to the bank only
     - goes to the bank only

Changes to existing files
~~~~~~~~~~~~~~~~~~~~~~~~~

Every line that a row of dv/mutants/table.tsv was drawn on keeps its text. Lines move in most of the
files below, so ``dv/mutants/follow.py --write`` must run on the commit that lands the RTL.

tak_rw
^^^^^^

* Parameters NUM_BANKS = 8 and BANK_PATTERNS = 512, with ``localparam PATTERNS``. The defaults are
  the full build because tak_rw is a linked part of ``make synth``, whose instance must use the
  defaults. tak_top passes the build's values. The holes guard of tak_csr_selftest is repeated here,
  since the walk relies on it too.
* Ports ``output wire walk_busy``, ``input wire copy_rd_en``,
  ``input wire [`TAK_ROAD_W-1:0] copy_rd_addr`` and
  ``output wire [`TAK_PATTERN_W-1:0] copy_rd_data``.
* The walk: ``walk_busy_reg`` (reset 1) and a 13-bit ``walk_addr_reg`` (reset 0), with
  ``walk_wr = walk_busy_reg && rst_n && walk_addr_reg != PATTERNS``. Out of reset, the counter
  counts up while it writes, and busy clears in the cycle the count has reached PATTERNS. That is
  one edge after the write of N - 1, so STATUS[6] clears N cycles after the first edge with
  ``rst_n`` high. Clearing busy with the last write would give N - 1, which the interface does not
  allow. The ``rst_n`` term keeps the RAM still during the reset, also from unknown flops.
* The RAM instance keeps the name ``u_pattern_ram``. Its connections become

  .. code-block:: verilog

     .en     (walk_wr || pat_wr_en || copy_rd_en || pat_rd_en),
     .wr     (walk_wr || pat_wr_en),
     .addr   (walk_wr ? walk_addr_reg[`TAK_ROAD_W-1:0] : pat_wr_en ? pat_wr_addr :
              copy_rd_en ? copy_rd_addr : in_data[`TAK_RI_ROAD]),
     .wr_data(walk_wr ? {`TAK_PATTERN_W{1'b0}} : pat_wr_data),

  with ``assign copy_rd_data = ram_rd_data`` and ``assign walk_busy = walk_busy_reg``. The comment
  above ``pat_rd_en`` says why one port is enough: the walk runs while loads and starts are held and
  no pattern is enabled, loads and the self-test need an idle datapath and hold each other off, and
  road reads happen only inside events.
* ``idle`` is unchanged. The walk does not hold events.

tak_penc
^^^^^^^^

Today check-pattern puts its check into ``next_ctx``, which equals penc's ``rd_ctx_reg`` while the
datapath is idle, so penc reads it with no change and does not move its pointer afterwards. A
self-test that kept to that one context would need nothing new in penc either. Each check would then
wait for the previous one to be read out and released, about 15 cycles of tree, settle and fill per
address plus the lookups, and the interface wants the checks to use the two contexts in turn
(Tacking-AM interface, section Bank self-test, Coverage). So penc must read a context that its event
pointer does not name. We do that with one flop on top of the pointer, which the checks toggle and
which returns to 0 as soon as the self-test is idle.

* Ports ``input wire selftest_busy`` and ``input wire selftest_clear``.
* ``reg flip_reg`` and ``wire read_ctx = rd_ctx_reg ^ flip_reg``. ``read_ctx`` replaces
  ``rd_ctx_reg`` in the ``desc`` and ``trl`` muxes, in both S_WAIT conditions, in the context bit of
  the three ``push_item`` values, in ``chk_release_reg``, in ``ctx_read`` and in the ``rd_ctx``
  output. ``flip_reg`` is 0 outside a self-test, so events see no change.
* The sequencer register block splits in two. ``state_reg``, ``fill_reg`` and ``count_reg`` reset on
  ``!rst_n || dp_flush || selftest_clear``. ``rd_ctx_reg`` keeps its reset on ``!rst_n || dp_flush``
  and its toggle on an event trailer, so an abort by run leaves it where the ingress expects it, and
  a flush sets both to 0.
* ``flip_reg`` resets on ``!rst_n || dp_flush || selftest_clear || !selftest_busy`` and toggles on
  ``send_trailer && check_event && desc[`TAK_D_SELFTEST]``.
* The check output block (``chk_valid_reg``, ``chk_release_reg``) resets on
  ``!rst_n || dp_flush || selftest_clear``.
* ``u_out`` and ``release_reg`` keep ``dp_flush`` alone. They hold event items only, which do not
  exist during a run, and mutant rows m113 and m167 sit on the reset line of ``release_reg``.

tak_bank
^^^^^^^^

* Port ``input wire selftest_clear`` and ``wire clear = dp_flush || selftest_clear``.
* ``clear`` replaces ``dp_flush`` in the resets of the context block, the top stage, the end marker
  copy and ``settle_reg``, and in the ``dp_flush`` connection of every ``tak_bank_slice``.
  ``top_wr_reg`` keeps its reset by ``rst_n`` alone.
* Nothing else. The bank keeps no event order, so a check in either context loads and reads out as
  an event does.

The clear is a separate port, and not ORed into ``dp_flush`` in tak_top, because the bank checker
and the formal reference restart the context order at a flush, and a run abort must not.

tak_csr
^^^^^^^

* Ports: ``output wire check_busy`` becomes ``output wire bank_held``, and the check engine's busy
  becomes an internal wire of the same name. New are ``output wire selftest_busy``,
  ``output wire selftest_clear``, ``input wire copy_walk_busy``, ``output wire copy_rd_en``,
  ``output wire [`TAK_ROAD_W-1:0] copy_rd_addr`` and
  ``input wire [`TAK_PATTERN_W-1:0] copy_rd_data``.
* ``reg run_set_reg``, reset 0, loaded every cycle with ``write_ctrl && w_data_reg[`TAK_CTRL_RUN]``
  in a block of its own, like ``spy_release_reg``. It is high in the cycle the write takes effect,
  the cycle in which ``dp_flush`` is high for a flush.
* ``wire status_idle = dp_idle && !flush_busy && !check_busy && !selftest_busy`` and
  ``wire start_allow = !run_reg && status_idle && !load_open && !copy_walk_busy``. ``check_allow``
  becomes ``start_allow``, and ``load_allow`` becomes
  ``!run_reg && status_idle && !copy_walk_busy``.
* The flush sequencer leaves FL_WAIT for FL_END on
  ``!mon_flush_busy && !trk_flush_busy && !selftest_busy``, and FL_END for FL_IDLE in the next
  cycle.
* ``sticky_set[`TAK_F_SELFTEST_ERR] = selftest_error``.
* STATUS takes ``selftest_busy`` as bit 7 and ``copy_walk_busy`` as bit 6 in place of the two zero
  bits, and ``status_idle`` as bit 0. ID reads 0x5441_4B11 through ``TAK_ID_VALUE``.
* Four read cases return the engine's values, and
  ``selftest_pop = read_fire && read_addr == `TAK_R_SELFTEST_RECORD``.
* The tak_csr_check instance drives ``check_tree_*`` wires, and ``check_valid``, ``check_kind``,
  ``check_lane_valid`` and ``check_data`` take the self-test beats while ``selftest_busy``.
  ``assign bank_held = check_busy || selftest_busy``.
* The instance ``u_selftest`` gets ``dp_flush``, ``run_set_reg``, ``start_allow``, ``next_ctx``,
  ``write_fire && write_addr == `TAK_R_SELFTEST_CTRL``, ``w_data_reg``, ``w_strb_reg``,
  ``selftest_pop``, the copy port and ``check_road_valid``, ``check_road`` and ``check_road_done``.
  It drives ``selftest_busy``, ``selftest_clear``, ``selftest_error``, the four read values and
  ``selftest_tree_*``.

tak_csr_check, tak_ingress_event
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Both descriptors gain ``assign descriptor[`TAK_D_SELFTEST] = 1'b0``, since bit 62 is no longer in
the spare range. tak_csr_check needs nothing else, because its start gate is ``check_allow`` in
tak_csr.

tak_ingress, tak_ingress_event
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The port ``check_busy`` is renamed ``bank_held``, and the start gate (``wire start`` in
tak_ingress_event) reads ``!bank_held``. The comment above the port says that check-pattern or the
self-test holds the bank. The ingress does not see a check, so its context and page bits and its
event number are untouched by a run.

tak_load
^^^^^^^^

No change. ``s_load_tready`` is ``allow && rst_n``, and ``allow`` is ``load_allow`` of tak_csr,
which gains the self-test and walk terms.

tak_top
^^^^^^^

* Wires ``bank_held``, ``selftest_busy``, ``selftest_clear``, ``copy_walk_busy``, ``copy_rd_en``,
  ``copy_rd_addr`` and ``copy_rd_data``. The ``check_busy`` wire goes away.
* ``u_csr`` connects the new ports, and ``.bank_held`` in place of ``.check_busy``.
* ``u_ingress`` connects ``.bank_held(bank_held)``.
* The four bank input muxes select on ``bank_held``. ``bank_release`` and ``dp_idle`` keep their
  lines.
* ``u_bank`` connects ``.selftest_clear``. ``u_penc`` connects ``.selftest_busy`` and
  ``.selftest_clear``.
* ``u_rw`` gets ``#(.NUM_BANKS(NUM_BANKS), .BANK_PATTERNS(BANK_PATTERNS))``, the copy port and
  ``.walk_busy(copy_walk_busy)``.

tak_defs.vh and sw/tak_regs.h
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - tak_defs.vh
     - sw/tak_regs.h
   * - ``TAK_D_SELFTEST 62``, ``TAK_D_SPARE_LSB 63``
     -
   * - ``TAK_F_SELFTEST_ERR 19``
     - ``TAK_FLAG_SELFTEST_ERR 19``, ``TAK_STICKY_MASK 0x000F1FFFu``, comment "sticky-only flags
       16..19"
   * - ``TAK_ID_VALUE 32'h5441_4B11``
     - ``TAK_ID_VALUE 0x54414B11u``
   * - ``TAK_R_SELFTEST_CTRL 12'h0E0`` to ``TAK_R_SELFTEST_RECORD 12'h0EC``
     - ``TAK_REG_SELFTEST_CTRL 0x0E0u``, ``_STATUS 0x0E4u``, ``_ERRORS 0x0E8u``, ``_RECORD 0x0ECu``
   * -
     - ``TAK_STATUS_COPY_WALK 0x40u``, ``TAK_STATUS_SELFTEST_BUSY 0x80u``
   * - ``TAK_STC_FIRST 11:0``, ``TAK_STC_COUNT 28:16``, ``TAK_STC_START 31``
     - ``TAK_SELFTEST_CTRL_FIRST_SHIFT``/``_MASK``, ``_COUNT_SHIFT``/``_MASK``, ``_START``
   * - ``TAK_STS_CURRENT 12:0``, ``TAK_STS_BUSY 16`` to ``TAK_STS_LOST 21``
     - ``TAK_SELFTEST_STATUS_CURRENT_MASK``, ``_BUSY``, ``_DONE``, ``_PASS``, ``_REFUSED``,
       ``_ABORTED``, ``_LOST``
   * - ``TAK_STE_COUNT 15:0``
     - ``TAK_SELFTEST_ERRORS_MASK``
   * - ``TAK_STR_A 11:0``, ``TAK_STR_B 23:12``, ``TAK_STR_KIND 25:24``, ``TAK_STR_VALID 31``
     - ``TAK_SELFTEST_RECORD_A_MASK``, ``_B_SHIFT``/``_MASK``, ``_KIND_SHIFT``/``_MASK``, ``_VALID``
   * - ``TAK_STK_MISSING 2'd1``, ``TAK_STK_EXTRA 2'd2``, ``TAK_ST_RECORDS 16``
     - ``TAK_SELFTEST_KIND_MISSING 1u``, ``TAK_SELFTEST_KIND_EXTRA 2u``,
       ``TAK_SELFTEST_RECORDS 16u``

The header comparison of ``make model-test`` (dv/model/tests/regs_check.py) fails on a header macro
that it neither compares nor lists as having no RTL definition. It gains the four offsets in its
register list, SELFTEST_ERR in its sticky list (which moves TAK_STICKY_MASK), and one comparison for
each self-test field above. The two STATUS bits fall under the ``STATUS_\w+`` pattern it already
leaves uncompared.

Other files
^^^^^^^^^^^

* rtl/tak_full.f, rtl/tak_one.f and rtl/tak_formal.f list rtl/tak_csr_selftest.v after
  rtl/tak_csr_check.v. Lint, elab and synthesis read these lists.
* syn/tak_part_csrload.v follows the tak_csr ports, and syn/tak_part_pencmon.v gains the two penc
  inputs. ``make lint-syn`` lints both.
* The instantiations in dv/formal/lib/tak_bank_penc_fv.sv and dv/unit/tak_bank/tb_tak_bank_env.sv
  tie the new bank and penc inputs to 0. dv/unit/tak_ingress/tb_tak_ingress.sv follows the rename.
  dv/unit/tak_rw/tb_tak_rw.sv connects an idle copy port, and its pattern writes must wait for
  ``walk_busy`` to fall (4,096 cycles at the defaults), or the walk overwrites them and the port
  assertion fires.
* dv/top/tak_top/files.f lists the two new checkers.
* The old ID and STICKY mask also sit in dv/model/tak_model.c, dv/top/tak_top/tak_tests_diag.svh
  (``ID_RELEASE`` and its release check), dv/gls/tb_reset_x.v (``ID_VALUE``, ``STICKY_ALL``, and
  anything it expects of s_load or check-pattern in the first N cycles after the reset), README.md
  and doc/release.rst. The model and the tests follow the interface, so they change with the
  self-test tests and not with the RTL.

Abort
~~~~~

A flush and an abort by run take the same path through the engine. Only the clear of the bank and
penc differs: a flush has ``dp_flush``, and a run write has ``selftest_clear``, which resets the
same registers of the bank and penc but leaves penc's event pointer alone. Cycle A is the cycle in
which the CTRL write takes effect, one cycle after its ``write_fire``.

.. list-table::
   :header-rows: 1
   :widths: 8 20 32 22 18

   * - Cycle
     - tak_csr
     - tak_csr_selftest
     - bank and penc
     - ingress
   * - A - 1
     - ``write_fire`` of the CTRL write
     - running
     - running
     - held by ``bank_held``
   * - A
     - FL_PULSE with ``dp_flush`` high, or ``run_reg`` and ``run_set_reg`` high
     - ``abort``. A check whose end is in stage 2 still commits and a zero word on the RAM output is
       still skipped. No request, issue or beat. ``clear`` is high for a run write
     - cleared at the end of the cycle: tree stages, context busy and done, settle, leaves,
       candidate queues, penc state and check outputs
     - held
   * - A + 1
     - FL_SETTLE. STATUS[7] reads 0
     - busy 0 and aborted 1, or done 1 if the range finished in A. Current address frozen, write
       pointer at the commit pointer, ring, stages and sequencer empty
     - idle. ``flip_reg`` 0. penc event pointer unchanged by a run write, 0 after a flush
     - may start an event after a run write
   * - A + 2
     - FL_WAIT until m_track and m_mon are closed, then FL_END for one cycle
     -
     -
     -

The self-test's part of an abort is one cycle, against the 16 that the interface allows. The current
address after an abort is the first of these that exists: the ring head after the commit of cycle A,
``ahead2_addr_reg`` if its word is not zero, ``ahead1_addr_reg``, ``next_read_reg``.

Both contexts end free. The bank's context busy and done bits are cleared in A, or were released by
the readouts when the range finished. The ingress did not mark them busy, because its context and
page bits are set by event starts alone, and its event number is untouched by a run write and
restarts at 0 with penc at a flush. Nothing writes the match and kill flops. They are cleared where
it matters: the init of the next header travels the tree ahead of that event's hits and clears its
context, and penc reads a context only after its end marker. So the flops a check leaves behind do
not reach a later event or check, which is also how check-pattern and a flush leave them today.

A run that finishes normally needs no clear. The last readout released its context, its end has
committed, penc waits in S_WAIT, and ``flip_reg`` returns to 0 in the cycle after busy drops, long
before the first event can reach the bank.

Cycle budget
~~~~~~~~~~~~

The loop that sets the rate is penc's readout, eight cycles plus one per fired address. The issue of
the next check and the copy lookups run in its shadow. Here check k fires only the checked address,
and cycle 0 is the cycle in which penc starts on its context X. Check k + 1 is already in context Y
and check k + 2 waits in the ring.

.. list-table::
   :header-rows: 1
   :widths: 8 32 32 28

   * - Cycle
     - penc
     - bank
     - tak_csr_selftest
   * - 0
     - S_WAIT on X, ``ctx_done[X]`` set, to S_PREP
     - settle restarts, the readout context changed
     -
   * - 1 to 3
     - S_PREP
     - settle counts 1 to 3
     -
   * - 4
     - ``fire_valid``, ``leaf_load``
     -
     -
   * - 5, 6
     - S_FILL
     - load register, then leaf candidates and queue refill
     -
   * - 7
     - S_ROADS, takes a
     - kill flop of a set
     -
   * - 8
     - no head left, trailer, ``ctx_read``, ``flip_reg`` toggles
     - ``ctx_done[X]`` cleared
     - stage 0: a
   * - 9
     - S_WAIT on Y, cycle 0 of check k + 1
     - ``chk_release`` frees X
     - stage 0: end. Stage 1: a is the checked address, no lookup
   * - 10
     -
     -
     - issue decision for k + 2 (one check in flight). Stage 1: end
   * - 11 to 13
     -
     - header, hit beat and trailer of k + 2 into X
     - stage 2: commit of k
   * - 17
     -
     - ``ctx_done[X]`` set for k + 2
     -
   * - 18
     - S_WAIT on X, cycle 0 of check k + 2
     -
     -

So a checked address costs 8 + f cycles, f being its fired addresses, which is 9 in a healthy bank
without duplicates. The issue of k + 2 reaches ``ctx_done`` one cycle before penc needs it. A
duplicate adds one S_ROADS cycle, and its lookup runs alongside in stage 1, so the interface's
budget of one extra cycle per fired address holds. A skipped address costs one request. Requests go
back to back while the ring holds at most one check and every other cycle while it holds two, and
between checks they are hidden behind the readout.

The measured figures match this. A clean run over the whole range takes 9.00 cycles per checked
address on the full build (36,881 cycles for 4,096 addresses, selftest_cycles_full in
``make test-selftest-full``) and 9.03 on one bank (selftest_cycles in ``make ci``), against the
budget of 16. A run over one address takes 23 cycles from the start write to the first status read
that shows done.

Checkers
~~~~~~~~

The new dv/check/tak_csr_selftest_chk.sv is bound to tak_csr_selftest.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Assertion
     - Property
   * - ``a_start_idle``
     - a start is accepted only while not busy
   * - ``a_tree_busy``, ``a_tree_frame``
     - beats only while busy, and header, hit beat with lanes 0xFF and trailer on consecutive cycles
       (disabled by an abort)
   * - ``a_header_ctx``
     - the headers of a run alternate contexts, the first being ``next_ctx`` at the start
   * - ``a_ring_bounds``
     - ``inflight_reg`` at most 2, ring count at most 4, issued checks at most the ring count
   * - ``a_port_one``
     - no lookup and read-ahead in the same cycle, and ``copy_rd_en`` only while busy
   * - ``a_roads_inflight``
     - while busy, ``road_valid`` and ``road_done`` come only with a check in flight. The stream is
       shared with check-pattern, so the property says nothing while the engine is idle
   * - ``a_roads_order``, ``a_roads_gap``
     - the roads of a readout ascend, and none comes in the two cycles after ``road_done``. The head
       of the ring then cannot change under a fired address in a stage
   * - ``a_resolve_once``
     - a 4,096-bit scoreboard: each skip and each commit names an address of the range that no
       earlier skip or commit of the run named
   * - ``a_done_complete``
     - when done rises, all addresses of the range have been skipped or committed, and the current
       address is F + K
   * - ``a_current_rises``
     - the current address never decreases during a run
   * - ``a_read_committed``
     - a pop only takes entries below the commit pointer, and read, commit and write pointers stay
       in order with at most 16 entries between read and write
   * - ``a_errors_commit``, ``a_lost_commit``, ``a_flag_commit``
     - the error count, lost and ``error_flag`` change only at a commit or an accepted start
   * - ``a_abort_discard``
     - an abort without a commit leaves the write pointer at the commit pointer and busy low in the
       next cycle
   * - ``a_idle_quiet``
     - while not busy, no record is written and nothing commits
   * - ``a_keep_prefix``
     - once ``keep_reg`` is clear, no record is kept until the next start

Elsewhere:

* dv/check/tak_top_chk.sv (new, bound to tak_top): ``a_selftest_free``, in the first cycle with
  ``selftest_busy`` low ``bank_idle`` and ``penc_idle`` are set, and ``a_bank_quiet``, no SM item
  while ``bank_held``.
* tak_penc_chk.sv: ``selftest_clear`` joins ``dp_flush`` in its disable and in the reset of its
  taken-road record. ``a_flip_idle`` (``flip_reg`` clear in the cycle after busy is low),
  ``a_clear_idle`` (after ``selftest_clear`` the state is S_WAIT with no check output) and
  ``a_read_ctx`` (``rd_ctx`` is ``rd_ctx_reg ^ flip_reg``).
* tak_bank_chk.sv: its ``open_reg`` also resets on ``selftest_clear``, ``a_ctx_order`` applies to
  headers without the self-test bit, and ``a_clear_free`` (no context busy after a clear).
* tak_rw_chk.sv: ``a_copy_one``, ``$onehot0({walk_wr, pat_wr_en, copy_rd_en, pat_rd_en})``.
* tak_csr_chk.sv: ``a_check_start`` gains the self-test and walk terms, ``a_load_held`` (no
  ``load_allow`` while a check or the self-test is busy or the walk runs), ``a_flush_end`` (a
  flush does not end while the self-test is busy) and ``a_roads_held`` (fired addresses only while
  ``bank_held``).
* tak_csr_check_chk.sv: its ``a_roads_busy`` moves to tak_csr_chk as ``a_roads_held``, and
  ``a_done_final`` no longer forbids roads after done, because the fired stream is shared with
  the self-test, whose busy the check engine does not see.
* tak_ingress_event_chk.sv: ``a_start_check`` becomes ``a_start_held``, no start while
  ``bank_held``.

Formal proof
~~~~~~~~~~~~

The proof is split where the existing proofs already cut the bank: the engine is proved against an
abstract readout, and the bank and penc are to be proved to give that readout. Both run in the
formal build (N = 16) with the narrowing of dv/formal/tak_bank/tak_bank_fv.sv, two superstrip bits
per layer and the don't-care bits, widened into 144-bit words as ``pat_wr_fields`` is there. Yosys
takes immediate assertions only, so the properties are immediate assertions in the harness, and
their concurrent form is in the checkers above.

The engine proof is dv/formal/tak_selftest with tak_selftest_fv.sv. Its harness holds:

* tak_csr_selftest with NUM_BANKS 1 and BANK_PATTERNS 16, and start writes with free data and
  strobes, judged by a free ``start_allow``,
* the copy as 16 narrowed words with the registered read of tak_ram_1p,
* the bank as the harness's record of what was written to it. A write (free, only while busy is
  low, as the load port guarantees) puts the same word into both, unless the free input
  ``upset_write`` is set. Then the bank word differs in one superstrip bit, or is zero while the
  copy word is not. Any number of addresses can be upset,
* an abstract readout in place of the tree, bank and penc, in the style of the ABSTRACT_GROUPS cut
  of tak_bank_fv.sv. It takes each check from its three beats (context and superstrips S), queues
  at most two, and reads out the oldest: each address whose bank word is enabled with superstrips
  S, once each and ascending, with free idle cycles, then ``road_done`` in a later cycle than the
  last road, and no road in the two cycles after it. ``dp_flush`` or ``clear`` empties it. While the
  engine is idle, the roads are free, as check-pattern's would be,
* free ``dp_flush`` and ``run_set`` pulses, and the reset assumption of the bank harnesses in the
  first cycle.

The copy and the bank record are not cleared by the port reset. They begin with free contents, as
if written before the first cycle, which saves the proof the steps of the writes. A chip reset
zeroes both, which is one of those contents.

It asserts, with a reference computed from the two arrays:

* no false record: a kind 1 record only when a did not fire, and a kind 2 record only for a road b
  other than a that the readout has given and that is not a duplicate in the copy,
* no missing record: each such road is owed one record, and at the commit nothing is owed and the
  kind 1 record was written exactly when a did not fire. This gives the reference count without a
  population count in the harness,
* order: the addresses that the records of a check concern ascend, and a check commits after its
  readout has ended and before the next readout begins,
* a bank that agrees with its copy gives no record: while no address is upset, no record is
  written, and a run in which no address was upset leaves the error count at 0, ``error_flag`` low
  and the FIFO empty,
* an upset is reported: the commit of the check of an upset address carries a kind 1 record for
  it and raises ``error_flag``, whether the upset changed a superstrip bit or cleared the enable,
* the checks are issued for the non-zero copy words of the range in ascending order, into
  alternating contexts from ``next_ctx``, with the header fields of a self-test check and the
  copy's superstrips on all lanes,
* each address of the range is skipped or committed once, done rises only with all of them and
  the current address at F + K, and after an abort the current address is the lowest address left,
* busy drops only with the abstract readout empty.

Yosys checks an assertion of a clocked block one step late, so the harness checks in the cycle for
the proof and at the clock edge in simulation, where the stimulus of the next cycle has not yet
arrived. tb_formal_sim runs the harness with random stimulus, the lemmas included.

The ``prove`` task closes the proof by k-induction at depth 1 (smtbmc bitwuzla) in about a minute
on one core. Its lemmas, under the define LEMMAS, are those of the plan: the ring entries are
non-zero copy words of ascending addresses inside the range with their superstrips, they and the
addresses resolved and read ahead cover the range below the next read, the issued entries match
the abstract queue and its contexts, the beats on the tree output match the issue sequencer, the
stage registers agree with the readout position and the records owed, the FIFO pointers are in
order, and the pending count is 0 exactly when the head check has no record. The superstrips are
tied to the physical ring entries and not to their places from the head. With yices, the step for
that lemma alone had not finished after 2 minutes in the latter form and took 23 s in the former.
We use bitwuzla because yices had not decided the whole step after 10 minutes.

.. list-table::
   :header-rows: 1
   :widths: 14 18 20 48

   * - Task
     - Target
     - Engine, depth
     - Result
   * - ``prove``
     - ``make formal``
     - smtbmc bitwuzla, k-induction 1
     - proved, 64 s on one core
   * - ``cover``
     - ``make formal``
     - smtbmc yices, 24
     - all scenes reached by step 17, in 14 s
   * - ``wired``
     - ``make formal-deep``
     - abc bmc3, 24 (steps 0 to 23)
     - bounded, one check only, see below

The cover task shows an abort that drops a queued check at step 7, both record kinds, both kinds of
upset reported and a first commit with the next check queued at step 11, a duplicate without a
record at step 14, and a clean run of two checks ending with done at step 17.

The wired task replaces the abstract readout with tak_bank_penc_fv, the real bank and penc at 16
patterns, with the engine's ``busy`` and ``clear`` on the new penc and bank inputs. The record is
cleared with the bank at the reset here, and pattern writes come a cycle after an idle datapath
with no beat, as in tak_bank_fv.sv. The abstract readout then follows the real roads, and the task
asserts that they keep its contract (each check's fired set in ascending order and in issue
order, the end in a later cycle than the last road, two quiet cycles after it, an idle bank and
penc in the cycle after ``selftest_clear``), together with the assertions on agreement and
upsets. A run over one upset address commits at step 22 at the earliest, so depth 24 checks one
whole check and no second one.

The unbounded bank side is not built yet. It extends tak_bank_fv.sv and tak_bank_fired_fv.sv: beside
``check_go`` a free ``selftest_go`` starts a self-test sequence of checks with free narrowed
superstrips into alternating contexts from ``next_ctx_reg``, at most two in flight,
``selftest_busy`` high meanwhile, and a free ``selftest_stop`` that pulses ``selftest_clear``.
tak_bank_road_chk replaces ``check_ctx_reg`` by a queue of two check contexts and asserts the
contract that the engine proof assumes: each readout gives the fired set of its check in
ascending order, readouts follow issue order, ``chk_done`` comes after the last road, two quiet
cycles follow it, and one cycle after ``selftest_clear`` the bank and penc are idle.
tak_bank_readout carries this unbounded, with its check lemmas (``check_fly``) turned into lemmas
over the two queue entries and ``flip_reg``, and tak_bank_fired extends the same way. The pattern
and leaf proofs need no change.

Specification points
~~~~~~~~~~~~~~~~~~~~

These sentences of the interface can be read more than one way, or cannot be met as written. We
build the reading given with each, and propose to put it into the interface.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Interface
     - Problem and our reading
   * - Bank self-test, Flush and run: "The current address is then the first discarded check if
       there was one, and otherwise the next address that had not been read."
     - The read-ahead can have read a non-zero word whose check is not issued yet. That address has
       been read, so the sentence would skip it, although the definition under Start and status (the
       lowest address neither checked to the end nor skipped) and the row "flush or run set while
       the self-test reads copy words" both name it. We follow the definition: after an abort the
       current address is the lowest address that has neither finished its check nor been found
       zero.
   * - Bank self-test, Flush and run: "both contexts are returned free, with their match and kill
       flops cleared."
     - We clear nothing in the flops. The next header's init clears its context before the first
       hit, and a context is read only after its end marker, so no event or check can see what a
       check left. This also answers the case of the design review in which the match flops of an
       unfinished check stay set for the next event. Writing the flops would cost an init beat per
       context and a release, about 4 cycles of the abort.
   * - Bank self-test, Flush and run: "A check that finishes in the cycle in which the abort takes
       effect is kept. When that was the last check of the range, the run ends with done and pass as
       usual"
     - Zero words after the last check may not have been read yet, when lookups or a full ring held
       the read-ahead back. We end with done only when the abort cycle resolves every address of the
       range, counting a zero word on the RAM output in that cycle. Otherwise the run is aborted
       with the current address at the first unread address.
   * - Bank self-test, Start and status: "Every start write changes the self-test registers as
       follows." (refused start clears done, pass and aborted)
     - A refused start can take effect at the edge that ends the run. The table does not give that
       meeting. The run's done and pass (or aborted) are set and refused is set too, the outcome the
       row "self-test start while check-pattern or the self-test is busy" gives for a start refused
       shortly before the end.
   * - Requests that meet: "CTRL write that sets run or starts a flush, in the cycle after an
       accepted start took effect"
     - The slave takes its next write no earlier than two cycles after a write takes effect, so this
       meeting cannot happen. The outcome given holds for the earliest CTRL write that can follow
       the start, and the row could say so.
   * - Bank self-test, Start and status, and Loading: no load packet open (STATUS[3]) at the start
     - A header accepted in the same cycle in which the start is judged leaves a packet open for the
       whole run, because STATUS[3] is judged before that cycle. Its data beats wait while busy, so
       no table is written, but the interface gives no outcome for it. Check-pattern meets the same
       case today.

Road chaining
-------------

tak_chain sits between tak_mon and the m_mon port and merges the chip's own monitor words with
those of the chip before it on ``s_chain``. Every chip of a chain sees the same events, so the
merge simply follows the local event sequence: the head of the local queue names the event t
being merged, and the merge forwards the packets of t from both sources and then one end-event
word. Nothing of the chain reaches m_track, so the fitter and its latency do not depend on the
upstream chip unless the local queue fills.

Structure
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - tak_chain
     - the two queues, the occupancy peaks and the unit's idle
   * - tak_chain_up
     - upstream write side: word check, packet pairing, frame and tag tracking, the write-side
       frame bit, the drop after a flush, idle drops and the drop count
   * - tak_chain_queue
     - a queue over ``tak_ram_1r1w`` with a small prefetch that shows its first two words, and
       commit and discard of the newest word
   * - tak_chain_merge
     - the per-event merge, the timeout, the lost mark, joining, the fault bits, the merged
       end-event word and the flush close
   * - tak_chain_out
     - a four-word buffer that takes a whole packet at a time, and the m_mon register

The upstream side checks each word as it arrives and writes only whole items into its queue. A
road word with bitmap-follows set is written at once but committed only with its bitmap word, so a
broken packet is discarded from the queue tail and never becomes visible to the merge. Each
queued word keeps a few flags beside it: the first word of a frame, a form fault seen in the
frame before it, and whether an end word was good. So a fault is charged to the frame that holds
it, and through it to the event that merges or drops that frame.

The local queue keeps the event's upstream enable in the parity bit of each word and recomputes
parity at the head. It is then 32 bits wide and takes half the register-file macros of a 33-bit
queue.

Pipeline
~~~~~~~~

A word reaches ``m_mon_tvalid`` five cycles after its handshake with empty queues: it is written
into the RAM in its handshake cycle, read in the next one, lands in the prefetch, is pushed by
the merge into the output buffer and is then loaded into the m_mon register. The queues issue
their RAM reads from registered counts, and the output buffer's room is registered, so
``m_mon_tready`` reaches no decision of the merge.

In every cycle the merge pushes one whole packet (one or two words) from one source, alternating
between the sources when both have one, or the merged end-event word. In the same cycle the other
source may do something that sends nothing: the local end-event word is taken, or an upstream
item is dropped, consumed or found to be a cut. With both sources full the merge forwards 0.998
words per cycle in the unit testbench. The cycle that is lost is the one in which the last end
word of an event is taken.

Timeout and lost
~~~~~~~~~~~~~~~~

The timeout counter starts in the cycle after the local end-event word is taken from the head. It
counts while the upstream queue holds no committed word, restarts on every word accepted on
``s_chain`` and when it fires, and does not count while the upstream is marked lost, because a
lost event closes at once anyway.

Queues
~~~~~~

We sized the two queues with a queue model of the rate case (dv/top/tak_pair/queue_sim.py). Every
chip of the chain sees the same Poisson events, sends the monitor words of an event at one word per
cycle once its roads start, and starts the roads of an event only after the fit of the event two
before it has ended (256 to 300 cycles per fit). The words of each chip reach the upstream queue of
the next chip two cycles after they leave it, and each merge sends one word per cycle, event by
event in local order. The queues have no limit in the model, so a cycle at the depth or above is a
cycle in which the road path would stall (local queue) or ``s_chain_tready`` would be low
(upstream queue). The model steps from one rate change to the next rather than cycle by cycle.
With ``--check`` it is compared with a cycle model that keeps packets whole, and the two agreed to
within two words on 2,000 events.

The figures below come from ``python3 dv/top/tak_pair/queue_sim.py`` with 300,000 events and seed
1, for the last chip of each chain with the upstream queue served first.

.. list-table:: Queue occupancy in words
   :header-rows: 1

   * - Chain
     - Last link
     - Local p99
     - Local max
     - Upstream p99
     - Upstream max
   * - two chips with bitmaps
     - 513 words per event, 57.3%
     - 993
     - 2,827
     - 815
     - 2,601
   * - four chips without bitmaps
     - 513 words per event, 57.3%
     - 516
     - 1,419
     - 894
     - 3,466
   * - three chips with bitmaps (outside the rule)
     - 769 words per event, 85.9%
     - 4,112
     - 11,051
     - 7,344
     - 21,393

The upstream queue carries as much of the backlog as the local one. While the merge works on event
t, the words of later events from both chips can only wait in their own queues, so the total
backlog is the same for every merge policy, and the policy only moves about one event's words
between the two queues (2,827 and 2,601 words at most with upstream first, 2,603 and 2,827 with
local first, 2,715 and 2,714 alternating). The merge alternates. A 512-word upstream queue, our
first choice, is full in 4.3% of the cycles of the two-chip case, so both queues hold 2,048 words.
Each is then full in at most 0.03% of the cycles of this run. The backlog falls off by about 500
words for every tenfold drop in probability, so at Poisson rates a depth only makes a full queue
rarer and never rules it out. Depths of 2,828 (local) and 3,467 (upstream) would have held every
backlog of this run. Three chips with bitmaps use 85.9% of the last link, and their queues are full
for long stretches, which is why the rule keeps a chain at or below 57% of the link.

Changes around the merge
~~~~~~~~~~~~~~~~~~~~~~~~

The descriptor grew to 72 bits to carry the chain setting (chip ID, upstream enable, downstream
bit). tak_csr_chain holds CHAIN, CHAIN_TIMEOUT, the active setting copied when a CTRL write sets
run, CHAIN_STATUS and CHAIN_LEVEL, and it counts the chain counters and sets STICKY[24:20] from the
m_mon handshake: a merged end-event word accepted on the port gives its fault bits, and an
accepted word that tak_chain marks as upstream counts in CHAIN_ROADS. The ingress passes the
active setting into every descriptor, and check-pattern and the self-test put 0 there.

tak_chain needs to know when no local event is left between the ingress and tak_mon, because only
then may a stopped chip drop its upstream words as idle. The top counts the events that the
ingress has started and tak_mon has not yet ended (up by the header on the ingress output, down by
the trailer that tak_mon takes, cleared by a flush), and adds the ingress's new ``events_idle``,
which is set when no event is open and no layer holds or pushes a word in its FIFO, and the idle of
tak_mon. We first used the idle outputs of the units, and the two-chip testbench showed why that
does not work. A stopped chip keeps accepting and dropping hit words, which the ingress's own idle
counts, and loads, check-pattern and the self-test keep the bank and penc busy without any event.
The downstream chip under traffic with run clear then counted 97 of 266 upstream words as dropped
by the merge instead of as idle drops.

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

That makes 127 bins. A commit counts as mid-event when an event is open on some hit port as the
testbench drives it. A 7-of-8 fit is a majority track whose bitmap holds seven layers, and
saturation is taken from the tracks sent, after duplicate removal.

Self-test cover points
~~~~~~~~~~~~~~~~~~~~~~

The top-level self-test runs count their own cover points and print each count at the end of the
log, as ``selftest cover: <point> <count>``. A point is counted from the model's view of every run
that the testbench judges, so a record counts only when the block gave the same one. These counts
are not bins of ``make coverage``, and no run fails on a point it misses. The table lists the
one-bank runs that reached each point with their seeds in the runs lists.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - One-bank runs that reach it
   * - run passed
     - every run
   * - run done with records
     - selftest_disabled, _events, _flush_sweep, _lost, _meets, _partial, _range_edges,
       _saturate, _upset_match, _upset_multiple, _upset_single
   * - kind 1 record
     - selftest_events, _flush_sweep, _lost, _meets, _partial, _range_edges, _upset_match,
       _upset_multiple, _upset_single
   * - kind 2 record
     - selftest_disabled, _events, _flush_sweep, _lost, _saturate, _upset_match, _upset_multiple
   * - duplicate fired without a record
     - every run but selftest_run_sweep
   * - zero word skipped
     - every run but selftest_lost and _run_sweep
   * - whole range, range of one address, range ending at N
     - selftest_cycles, _partial, _range_edges and _upset_match reach all three, and most runs
       the first and last
   * - record read while busy
     - selftest_lost, _partial, _upset_match, _upset_multiple, _upset_single
   * - record lost, error count saturated
     - selftest_lost and _saturate reach lost, and _saturate the saturation
   * - start refused
     - selftest_copy_walk (during the walk), _range_edges (count and range), _meets (while
       check-pattern or the self-test is busy)
   * - refused start beside the end of a run
     - selftest_meets
   * - start right after a load packet
     - selftest_after_load
   * - abort by flush, by run, by both in one write
     - selftest_flush_sweep and _contexts (flush), _run_sweep and _contexts (run),
       _meets (both)
   * - abort write after the range finished
     - selftest_flush_sweep
   * - port reset during a run
     - selftest_reset_mid
   * - match flop held
     - selftest_upset_match, _contexts

Refused starts that a run writes without the start task, in selftest_refused_after_pass and
selftest_reset_mid, are judged there but not counted.

Self-test engine bins
~~~~~~~~~~~~~~~~~~~~~

The unit testbench of the engine binds covergroups to every tak_csr_selftest instance
(dv/unit/tak_csr_selftest/tak_csr_selftest_cov.sv). Unlike the counts above, these are bins of
``make coverage``, which brings its bins to 175, and a bin that no run reaches fails it. Most of
them watch internal signals of the engine, so they show which parts of the read-ahead, the record
FIFO and the abort the unit runs drive. The unit runs reach all 48.

.. list-table::
   :header-rows: 1
   :widths: 20 25 45 10

   * - Covergroup
     - Sampled at
     - Bins
     - Count
   * - cg_selftest_start
     - every start write
     - accepted, refused with ``start_allow`` low, with K = 0 or with F + K above N, all four
       bytes strobed or fields merged, and a start refused at the edge that ends the run
     - 7
   * - cg_selftest_context
     - every accepted start
     - first check in context 0 or 1
     - 2
   * - cg_selftest_word
     - every copy word on the RAM output while busy
     - checked or skipped
     - 2
   * - cg_selftest_stage
     - every stage 2 cycle with a lookup or a kind 1 flag
     - duplicate, kind 1, kind 2, kind 1 and kind 2 in one cycle, kind 1 beside a duplicate
     - 5
   * - cg_selftest_fifo
     - every cycle with a record
     - kept, first record without room, second record without room, record after lost
     - 4
   * - cg_selftest_pop
     - every SELFTEST_RECORD read
     - while busy, after the run, on an empty FIFO
     - 3
   * - cg_selftest_saturate
     - every commit
     - SELFTEST_ERRORS saturated
     - 1
   * - cg_selftest_flow
     - every cycle while busy and not aborting
     - read-ahead held by a lookup or by the ring, two checks in flight, ring of four
     - 4
   * - cg_selftest_abort
     - every abort
     - flush or run, the phase (reading, ring waiting, check in flight, beats being sent,
       commit in the abort cycle, range finished in the abort cycle), and their cross
     - 20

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
at the synthesized netlist instead of the routed one. The release notes (Layouts) give which
partitions were routed before the map came in.

syn/report.py prints, per unit of the top, the cells, the area, the worst slack in the top's run,
the worst slack inside the parts the unit contains and the worse of the two. It then gives the
worst slack per stage with generate indices folded (so the bank stage, the group stage, the
patterns and the leaf encoders each give one figure), the worst paths of every run, the worst
path of the design, every failing endpoint and every path across the pattern array under 700 ps.
Those are the paths of the slice and group runs and the paths of the top's run that start or end
in tak_bank, because the array stages need that margin for the wire delay a figure before
placement does not show. The script fails on a missing report or section.

``make pnr`` lays out every partition of PNR_PARTS in the Makefile one at a time, and ``make pnr
PART=<name>`` one of them, with the same syn/config.mk and syn/constraint.sdc as synthesis and the
chip clock of 2,778 ps for every partition. PNR_PARTS is every partition below but fitprod, which
its hit place and its rest cover. A unit of up to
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
   * - chain
     - tak_chain
     - the whole unit, 16 register-file macros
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
   * - bankrest
     - tak_bank_rest
     - tak_bank with its eight slices cut out
   * - fitrest
     - tak_fit_rest
     - tak_fit with its product front end, both slots and the track FIFO cut out
   * - toprest
     - tak_top_rest
     - tak_top with its fourteen units cut out

The two wrappers (syn/tak_part_*.v) connect their units as tak_top does and bring every other
signal out as a port. ``make lint-syn`` lints them. syn/pnr_cut.tcl writes the rest of a unit (the
hit buffer, comb, product front end, bank, fitter or top): Yosys reads the unit with its sub-units as black boxes and turns every
sub-unit instance into ports (its inputs become outputs of the rest and its outputs inputs), except
the clock. syn/pnr_wires.py then takes out every output that is wired straight from an input
(5,159 bits of the fitter's rest and 6,231 of the top's), with the inputs that then drive nothing.
Such a wire joins two sub-units or ports of the unit, so it belongs with the wires between
partitions, and syn/pnr_stage.py reads it back from the cut as a path of no delay. The rests are
still mostly wiring with hundreds to thousands of port bits, so their die is sized for the pins, at
about 3.6 port bits per micron of core edge. The bank slice runs at ``BANK_PATTERNS=4`` and ``GROUP_PATTERNS=2``, which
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

The first layout of fitfront, with the delays on the ideal clock edge, stopped in clock tree
synthesis after 5,921 hold buffers with -128 ps of hold left. A single source latency on a virtual
port clock, measured after clock tree synthesis, does not work either. fitfront was laid out that
way with the mean of the tree's minimum and maximum latency, 251 ps. The routed tree measured 108
to 149 ps at BC and 177 to 242 ps at WC, because the placement estimate at that step runs high and
the tree at BC is about 60% of the tree at WC. The layout routed with -12 ps of hold at BC on 17
outputs, after the repair had put up to four hold buffers on each of them. The reference pin keeps
the spread of the tree between registers, about half of it at most for a port.

Inputs and outputs carry 40% of the period as maximum delay, inputs 5% and outputs zero as
minimum delay. Macros are placed with a 2 um halo. Sign-off asks for 20 ps of hold at BC, and
repair aims at 40 ps, because detailed routing takes some of the repaired margin away.
State machines are not recoded in a partition's synthesis, for the netlist check below.
syn/pnr_sta.tcl times the routed block at WC and BC on the extracted parasitics, and
syn/pnr_report.py prints cells, area, utilization, worst and total negative setup and hold slack
at both corners, the worst register-to-register path at WC, DRC count, run time and peak memory.
It fails on a missing, unparsed or repeated figure, an unrouted net, a router DRC violation,
negative slack, hold under the 20 ps margin at BC (reset paths included) and, for a fitter
partition, a stage of 1.5 ns or more over every path. The register-to-register figure gives the data delay and the clock period that path needs
(period less slack).

The fitter must keep each stage under 1.5 ns (FIT_PERIOD in the Makefile), and ``make synth-fit``
checks that before placement on the fitter whole. Its layout partitions are cut through pipeline
stages, so a register-to-register figure of a fitter partition leaves out every stage that
crosses one of its ports. For example, the first stage of fitback starts at x_rest_s15_reg and
rest_sat_s15_reg, which stay in fitfront, and the row sum of a hit place runs from f4_low_reg and
f4_high_reg of fitprodhit through its products port into the product store of fitprodrest.
syn/pnr_ports.tcl times each partition once more with every port at zero delay on the ideal clock
edge and writes the partition's own part of each stage that a port bit cuts:

.. list-table:: Port figures of a partition
   :header-rows: 1

   * - Figure
     - Path
   * - in
     - input port to the first register or macro pin, setup included
   * - out
     - clock pin of the last register or macro to an output port
   * - thru
     - input port straight through to an output port, with every input that reaches it

syn/pnr_stage.py adds the figures of the two sides of each cut, and the through delay of a rest
between them, along the connections of the fitter: fitrest with the product front end, the two
slot halves and trkfifo, and fitprodrest with its hit places. The stage figure of a fitter
partition is the worse of its register-to-register paths and every path through one of its ports.
``make pnr`` prints it from the routed runs and fails the rule at 1.5 ns or more. ``make pnr-stage
PART=<name>`` prints it from the floorplans of ``make pnr-floorplan``. Either fails when a
partition on the far side of a cut has no run at that step, and names the run it needs.

The sum assumes that the clock reaches the clk port of every partition at the same time, and the
driving cell and load of the SDC stand in for the cells on the far side of a port. No wire between
the partitions is in the sum. On the floorplans of fitprodhit and fitprodrest, linked by hand in
OpenSTA, the same stages came out 11 ps (products) and 47 ps (advance) below the sums. Paths through the ports of tak_fit itself, and
from rst_n, are shared with the units around the fitter and stay on the port budgets. fitprodrest
keeps two hit places at its reduced store, and those two stand for all eight.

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
register encoding of the RTL, which is why state machines are not recoded. On the synthesized
netlist of the bank group the check proved equivalence in 2 minutes, and a copy of that netlist
with one AND3 cell changed to an OR3 was found different in the fourth cycle.

Where the proof fails or does not decide, ``make netlist-sim PART=<name>`` is the fallback. It
simulates the routed netlist (the ASAP7 cell models) beside its RTL in Icarus from an unknown
state, drives random inputs (a flush input about once in 64 cycles, the reset only for the first
16), and compares every output bit that the RTL gives as 0 or 1 on every cycle after reset. It
fails on any mismatch or when no bit was compared. A pass is a simulation result and not a proof.
