Tacking-AM interface
====================

Tacking-AM receives the silicon hits of one event on eight layer streams, maps each hit to a
superstrip, and matches the superstrips against up to 4,096 stored patterns. Every pattern that
fires is a road. Duplicate roads are removed, every hit combination of a kept road is fitted with
linearized fixed-point sector constants, duplicate tracks are removed, and the tracks leave on
m_track followed by one end-event word per event. Roads are also reported on m_mon. Events leave
in the order they arrived, and nothing is reordered inside an event.

This page is the specification of everything seen at the ports and registers.

Clock, reset and builds
-----------------------

The block has one clock ``clk`` (360 MHz) and one reset ``rst_n``, synchronous and active low,
which resets the whole block. Its effect is described under `Port reset`_.

The pattern memory is sized by two parameters of ``tak_top``.

.. list-table::
   :header-rows: 1

   * - Build
     - NUM_BANKS
     - BANK_PATTERNS
     - BUILD register
   * - full
     - 8
     - 512
     - 0x0002_0008
   * - one bank
     - 1
     - 512
     - 0x0002_0001
   * - formal
     - 1
     - 16
     - 0x0000_1001

The road ID is always the 12-bit pattern address, address = bank * 512 + index. An address at or
above NUM_BANKS * BANK_PATTERNS is an address hole, and so is every address whose index is at or
above BANK_PATTERNS. In the formal build, for example, addresses 16 to 4095 are holes.

Ports
-----

All streams are AXI4-Stream and follow its handshake rules. Lane ``l`` of a vector port is the
stream of layer ``l``.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - port reset, synchronous, active low
   * - ``s_hit_tdata``
     - in
     - 256
     - layer ``l`` at [32l+31:32l]
   * - ``s_hit_tuser``
     - in
     - 64
     - event tag, layer ``l`` at [8l+7:8l]
   * - ``s_hit_tlast``
     - in
     - 8
     - marks the input end-event word
   * - ``s_hit_tvalid``
     - in
     - 8
     -
   * - ``s_hit_tready``
     - out
     - 8
     -
   * - ``m_track_tdata``
     - out
     - 256
     - track word or end-event word
   * - ``m_track_tlast``
     - out
     - 1
     - set on the end-event word
   * - ``m_track_tvalid``, ``m_track_tready``
     - out, in
     - 1
     -
   * - ``m_mon_tdata``
     - out
     - 32
     - monitor word
   * - ``m_mon_tlast``
     - out
     - 1
     - set on the monitor end-event word
   * - ``m_mon_tvalid``, ``m_mon_tready``
     - out, in
     - 1
     -
   * - ``s_chain_tdata``
     - in
     - 32
     - monitor word of the upstream chip, see `Road chaining`_
   * - ``s_chain_tlast``
     - in
     - 1
     - marks the upstream end-event word
   * - ``s_chain_tvalid``
     - in
     - 1
     -
   * - ``s_chain_tready``
     - out
     - 1
     -
   * - ``s_load_tdata``
     - in
     - 64
     - load packet beat
   * - ``s_load_tlast``, ``s_load_tvalid``
     - in
     - 1
     -
   * - ``s_load_tready``
     - out
     - 1
     -
   * - ``s_axil_awaddr``, ``s_axil_araddr``
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     -
   * - ``s_axil_wdata``
     - in
     - 32
     -
   * - ``s_axil_wstrb``
     - in
     - 4
     - byte strobes, see `Registers`_
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     -
   * - ``s_axil_bresp``
     - out
     - 2
     - always OKAY
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     -
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     -
   * - ``s_axil_rdata``
     - out
     - 32
     -
   * - ``s_axil_rresp``
     - out
     - 2
     - always OKAY
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     -
   * - ``irq``
     - out
     - 1
     - level interrupt

An unmapped address reads 0, and a write to it, or to a read-only register, is ignored. Every
access completes with OKAY. The AXI4-Lite slave takes at most one write per cycle.

Hit input
---------

Each layer sends every event, in tag order. An event on one layer is a run of hit words followed
by one input end-event word with tlast set, and an empty event is a lone end-event word. Every word
of an event carries the event's tag in tuser, and the tags of successive events are consecutive
modulo 256. Every word is covered by even parity: the XOR of all 32 bits of tdata must be 0.
tuser is not covered.

.. list-table:: Hit word (tlast = 0)
   :header-rows: 1

   * - Bits
     - Field
   * - [15:0]
     - coordinate, signed
   * - [23:16]
     - module ID
   * - [30:24]
     - reserved, ignored
   * - [31]
     - parity

.. list-table:: Input end-event word (tlast = 1)
   :header-rows: 1

   * - Bits
     - Field
   * - [7:0]
     - upstream flags
   * - [30:8]
     - reserved, ignored
   * - [31]
     - parity

The end-event word carries no hit. Nonzero upstream flags set UPSTREAM. An end-event word with bad
parity still ends the layer's event and sets PARITY, and its upstream flags are ignored. It is not
counted as a dropped word. A hit word with bad parity is dropped, counted and flagged PARITY.

Each layer has a 512-word input FIFO. ``s_hit_tready`` of a layer is low only while its FIFO is
full, while a flush is busy, or during the port reset. Words are never dropped at the port for lack
of space.

Active layers
~~~~~~~~~~~~~

An event with eight layers (MODE0[12] set) has active layers A = 0xFF. A 6-layer event has A = 0x3F,
and layers 6 and 7 are inactive. Only active layers take part in the tag rule, the hit cap,
matching, combinations and fits. For an inactive layer the ingress pops and drops, without count or
flag, the words of the current event up to and including their tlast, any word that is behind (d >=
128 below) and any word with a bad tag (d from 5 to 127). Words that are ahead stay queued, and the
event never waits for an inactive layer. Words of a 6-layer event's tag that reach the head of layer
6 or 7 after that event has ended are still dropped, up to their tlast, without count or flag.
Layers 6 and 7 each remember the 6-layer events that ended in a row without that layer's tlast, at
most the last 127. A tlast of one of them forgets it and the older ones, a word 1 to 127 tags after
the newest of them forgets them all, and so does a cut of the layer by the timeout, whose late words
follow `Timeout`_. The rule thus holds only for events less than 129 tags before the newest
remembered one. A word of an older one lies 1 to 127 tags after the newest modulo 256, so it forgets
them all, and every word of those events is then judged by the tag rule (bad or behind, counted and
flagged). For example, after 135 such events in a row, the first word of the oldest forgets all 127.
A 6-layer event that does not follow the remembered ones directly replaces them, and every
remembered event is forgotten with the expected tag (see `Joining, run and the expected tag`_). As
an example of the normal case, after the 6-layer events 10 and 11 end with nothing on layer 6, and
event 12 runs with eight layers, the late words of tags 10 and 11 on layer 6 are dropped silently,
while words of tag 9 are behind.

Event tags
~~~~~~~~~~

While the event with expected tag E is current, the word at the head of each unfinished active
layer's FIFO is classified by d = (tag - E) mod 256. The tag rule is applied before the parity
check, so parity is checked only for words of the current event. The head of a layer that has
finished the event waits for the next one, so a bad-tag word there is dropped and counted in the
next event.

.. list-table::
   :header-rows: 1

   * - d
     - Class
     - Action
   * - 0
     - current
     - the word belongs to the event
   * - 1 to 4
     - ahead
     - the word stays at the head and contributes no hit, the layer counts as finished, TAG_AHEAD.
       Hits that the layer delivered earlier in the event stay in it
   * - 5 to 127
     - bad tag
     - the word is popped, dropped and counted, TAG_BAD, and the layer goes on with its next word
   * - 128 to 255
     - behind
     - the word is popped, dropped and counted, TAG_BEHIND

For example, with E = 254 a head tag of 254 is current, tags 0 and 2 are ahead (d = 2 and 4),
tag 3 is bad (d = 5), and tags 253 and 126 are behind (d = 255 and 128). The limit of 4 keeps a
single corrupted tag from stalling a layer. It costs one dropped word.

A layer that was closed by the timeout drops its later words with the closed tag, up to and
including their tlast, without a flag (see `Timeout`_). This takes precedence over the behind
class.

Joining, run and the expected tag
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The port side of each layer keeps an in-event bit. It is cleared by the port reset, set by an
accepted word with tlast clear, and cleared by an accepted word with tlast set. A flush does not
change it.

An accepted word is pushed into the FIFO only while the layer is in push mode. Every layer leaves
push mode at the port reset and at a flush. A layer enters push mode, while run (CTRL[0]) is set and
no flush is busy, at an event boundary: with the next accepted word whose in-event bit is clear, and
that word is pushed. A word accepted while the layer is not in push mode is dropped:

* while run is set (a layer finishing an event that was cut), it sets JOIN_DROP on the next event
  started and is counted in that event's dropped words,
* while run is clear, it is counted in the IDLE_DROPS counter only.

Every accepted word is judged with run as it was in the cycle in which the word was accepted.
Clearing run takes effect at a common event boundary. When run goes from 1 to 0 the stop tag S is
the newest tag for which any layer has pushed a word since the port reset, the last flush or the
last time the expected tag was forgotten. A pushed tag becomes the newest when it lies 1 to 127 tags
after the newest so far, and of the tags pushed in one cycle the one furthest ahead of it counts.
The first push after those points measures from the tag of the lowest-numbered layer that pushes in
that cycle. The port side of each layer also keeps the tag of the first word of its current event,
and a flush does not change it either. The tlast of S is an end-event word with tag S, or one that
ends an event whose first word had tag S, so one corrupted tag on either word does not hide it.

A layer in push mode whose newest pushed word is the tlast of S leaves push mode when run is
cleared. Each of the two tags of a pushed tlast stops counting for this once the newest tag has
passed it (the tag lies before the newest, ``(tag - newest) mod 256`` of 128 or more), so a tlast
of an event 256 tags back is not taken for the tlast of S. Every other layer in push mode goes on pushing words whose tag is at or before S (``(tag -
S) mod 256`` is 0 or at least 128) up to and including the tlast of S, and then leaves push mode. A
tlast of S with a later tag is dropped and counted in IDLE_DROPS. Any other word with a later tag
that such a layer takes is dropped and counted in IDLE_DROPS only, not in the event and with no
flag, and the layer stays in push mode, so a corrupted tag costs one word.

A layer that is not in push mode when run is cleared, for example one that has sent nothing yet in
this run, enters push mode at its next event boundary if that word is at or before S and it has not
passed S. A layer passes S when it leaves push mode at the tlast of S, or when it takes the tlast of
S or a later word while run is clear. The passed state lasts, across run being set and cleared
again, until a push makes a newer tag the stop tag, a flush, or the forgetting of the expected tag.
A layer out of push mode thus takes a later word as the sign that it has passed S, so one corrupted
tag at its boundary loses its words of S, and the event ends as described below. Words with later
tags are dropped and counted in IDLE_DROPS, and so are the words of a layer that has passed S, even
when their tags come round to at or before S again. While no word has been pushed since the port
reset, the last flush or the last time the expected tag was forgotten, no layer pushes until run is
set again. If run is set again before a layer has reached the tlast of S, that layer stays in push
mode, and layers that have already left rejoin at their next event boundary. Events already pushed
are processed normally whether run is set or not.

While run is clear, no event waits for words of a layer that the port has already dropped. Each port
remembers the tag of the event that the newest end-event word it has taken ends, pushed or dropped:
the tag of that event's first word. It takes that tag only while run is set or a word has been
pushed since the port reset, the last flush or the last time the expected tag was forgotten, so idle
traffic after a stop leaves nothing behind. At the port reset, at a flush and when the expected tag
is forgotten it holds no tag. While E is known, where E is the tag of the open event or, between
events, the tag of the next one, the port takes no tag that lies before E (``(tag - E) mod 256`` of
128 or more), and it drops its tag in the cycle after one in which that tag lies before E. An
end-event word taken in that cycle replaces the tag instead. E moves one tag per event, so a tag is
dropped as soon as E passes it, and a port that takes 128 or more events after E while E is open
keeps a tag that reads as at or after E. A tag taken while E is not known counts, once E is known,
only if it lies 0 to 4 tags after E, the current and ahead classes of the tag rule, and is dropped
otherwise. A tag is read modulo 256 like any other, so one taken when it already lies 129 or more
tags before a known E, from a layer that far behind the others, reads as at or after E, as a word of
it would under the tag rule. An unfinished active layer of the current event E is finished, and the
event is flagged JOIN_DROP, in the cycle after one in which run is clear, the layer is not in push
mode, no word of it is in its FIFO or waiting to be judged, and it holds a tag that is at or after E
(``(tag - E) mod 256`` below 128). The layer contributes no further hits, and no word is counted for
it. Such a layer is never closed by the timeout. When the timeout expires in either of those two
cycles, the other unfinished layers are closed and the event is flagged TIMEOUT as well. For
example, a layer whose event T was cut by a flush drops the rest of T while run is set, the other
layers then push T, and run is cleared before that layer sends T+1. S is T, and the layer has taken
the tlast of T, so event T ends without it, with JOIN_DROP, and nothing waits for the timeout. If
run is set again first, the layer's next word is pushed and is ahead, and T ends with JOIN_DROP and
TAG_AHEAD, so TAG_AHEAD depends on when run is cleared.

After the port reset and after a flush the expected tag is taken from the first event started. It is
the head tag of the lowest-numbered active layer whose FIFO holds a word. From then on E is
incremented by one per event started. The expected tag is also forgotten, and taken again from the
next event started, once run is clear, no layer is in push mode or about to push, every FIFO is
empty and no event is open, so traffic may resume at any tag after a stop. The cut tags of the
timeout (see `Timeout`_) and the remembered 6-layer events of layers 6 and 7 (see `Active layers`_)
are forgotten with it, so words that arrive later with those tags are judged as new traffic. No
delay is given from an accepted word to that state, so when run is set again after the last word of
the stop tag S was accepted, E may be kept or forgotten. A layer that leaves push mode when run is
cleared counts as out of push mode from the first cycle of the clear, and a word that is being
dropped does not hold the forget back, so a clear of one cycle after the traffic has drained forgets
E. STATUS[31:24] shows E, the tag of the open event if there is one, and 0 while E is not known.

Note that a layer whose tlast of the stop tag S never arrives stays in push mode, even after the
timeout has closed event S, so E is not forgotten. Traffic that then resumes at an unrelated tag is
dropped as bad or behind until the tags come round. Software that restarts after such a stop should
flush first, which forgets E.

Event start and end
~~~~~~~~~~~~~~~~~~~

An event starts when no event is current, at least one active layer holds a word that is not a
late word of a layer closed by the timeout (see `Timeout`_), neither check-pattern nor the
self-test is busy, and the internal resources for the event are free (two events can be in flight
behind the ingress). The start does not depend on run. At the start the ingress applies a pending
mode set, if it is due (see `Modes`_). The active layers used to decide the start, and to take the
first tag after a reset or flush, are those of the set in force before that start.

A layer is finished for the event when it has popped the event's tlast, when it is ahead, when it
was closed by the timeout, or when it is finished at a stop because the port dropped its words
(see `Joining, run and the expected tag`_). The event ends when every active layer is finished.

Hit cap
~~~~~~~

The hits of each active layer with good parity are kept in arrival order up to the hit cap
(MODE1[24:16], values above 256 act as 256). Further hits are dropped, counted, and flagged
HIT_CAP. A hit cap of 0 keeps no hits.

Timeout
~~~~~~~

The timeout (TIMEOUT[15:0], 0 disables it) starts in the cycle after the first active layer pops
the event's tlast. From then on it counts the cycles in which at least one unfinished active layer
has no word waiting. It expires in the first cycle in which the count has reached TIMEOUT and no
unfinished active layer pops a word. Every unfinished active layer is then closed and the event is
flagged TIMEOUT. A layer with a word waiting pops it, so expiry never cuts buffered words: it can
only close layers that have nothing waiting. The late words of a closed layer with that tag are
dropped up to and including their tlast, or up to a word whose tag is 1 to 127 later, without a
flag. Each is counted in the dropped words of the event that is current when it is dropped, or of
the next event started when none is current. A 6-layer event that ends while late words of a cut
are still due on layer 6 or 7 does not change this. A layer keeps the tag of its newest cut only,
so when the timeout closes it again before the late words of the earlier cut arrive, those words
are behind words. Every cut tag is forgotten with the expected tag (see `Joining, run and the
expected tag`_).

Dropped words
~~~~~~~~~~~~~

The trailer count DROPPED of an event counts the words dropped for parity, bad tag, behind, hit cap,
joining and lateness. It saturates at 0xFFFF.

Modes
-----

The mode set is two 32-bit words. Software writes the shadow set (MODE0, MODE1). A write to COMMIT
copies both shadow words, as they stand before any write of that cycle, into the pending set,
increments the 8-bit generation counter (0 after reset, wrapping) and gives the pending set that
generation. COMMIT[8] (by tag) and COMMIT[7:0] (tag) say when the pending set applies. A commit
while one is pending replaces it, and the older set never applies.

When an event starts and a commit is pending, the ingress copies the pending set into the active
set if by tag is clear, or if the event's tag equals the commit's tag. A commit that arrives in the
same cycle as an event start applies to a later event. Every event runs with the active set taken
at its start, and its end-event word carries that set's generation. A by-tag commit whose tag has
just passed waits until the tag comes round again, 256 events later.

An untagged commit is taken by the first event that starts after the COMMIT write. The start of an
event depends on how many events are queued, so software and the testbench learn which event that
was from the registers: COMMIT[31:24] holds its tag once COMMIT[10] is set. Every event before it
runs with the older set and every event from it on with the new one, until the next commit is
taken. Without a flush in between, the first end-event word on m_track that carries the new
generation belongs to that event. A flush can discard the event that took the commit before its
end-event word is sent, and the active set survives the flush, so the first end-event word with
the new generation then belongs to a later event. A by-tag commit is taken exactly by the event
with its tag.

After the port reset the active set holds the reset values of MODE0 and MODE1 with generation 0,
and nothing is pending.

.. list-table:: MODE0 (reset 0x0010_9008)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [3:0]
     - threshold
     - matched active layers needed to fire, 0 acts as 1, above 8 never fires
   * - [11:4]
     - required
     - layers that must match, used as required & A
   * - [12]
     - eight layers
     - 1: layers 0 to 7 active, 0: layers 0 to 5 active
   * - [13]
     - bitmap enable
     - a bitmap word follows each road word on m_mon
   * - [14]
     - recovery enable
     - majority roads are fitted
   * - [15]
     - monitor enable
     - the event is reported on m_mon
   * - [23:16]
     - combination cap
     - combinations fitted per road, 0 means 256
   * - [27:24]
     - hit-sharing threshold
     - shared hits that make a track a duplicate, 0 disables removal
   * - [31:28]
     - reserved
     - read as 0

.. list-table:: MODE1 (reset 0x0100_0000)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - don't-care width
     - layer ``l`` at [2l+1:2l], 0 to 2, a value of 3 acts as 2
   * - [24:16]
     - hit cap
     - hits kept per layer and event
   * - [31:25]
     - reserved
     - read as 0

The reset set has threshold 8, no required layers, eight layers, monitor on, bitmap and recovery
off, combination cap 16, duplicate removal off, don't-care width 0 and hit cap 256.

Superstrip mapping
------------------

Each layer has a table of 256 module entries. Entry (l, m) is loaded at address l * 256 + m.

.. list-table:: Module-table entry (54 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - [15:0]
     - origin, signed
   * - [19:16]
     - shift, unsigned
   * - [35:20]
     - base, unsigned
   * - [51:36]
     - count, unsigned
   * - [52]
     - in sector
   * - [53]
     - valid

A kept hit with coordinate x on module m of layer l uses entry e = table[l][m]:

1. If e.valid is 0, the hit is dropped and flagged SS_RANGE.
2. If e.in_sector is 0, the hit is neither compared nor stored, and is counted in OUT_SECTOR
   without a flag.
3. off = x - origin, as a 17-bit signed value. If off < 0 or (off >> shift) >= count, the hit is
   dropped and flagged SS_RANGE.
4. Otherwise the superstrip is (base + (off >> shift)) mod 2^16, and the hit is stored and compared.

Stored hits are counted in HITS. The hit index of a stored hit is its position among the stored
hits of its layer in the event (0, 1, 2 and so on), so it is at most 255.

For example, an entry with origin -1000, shift 3, base 0x0400 and count 250 maps a hit at
x = -1000 to superstrip 0x0400 and x = 995 to 0x0400 + 249 = 0x04F9. A hit at x = 1000 gives
(2000 >> 3) = 250 and is dropped with SS_RANGE.

Pattern matching
----------------

A pattern is 144 bits, eight 18-bit layer words with layer ``l`` at [18l+17:18l].

.. list-table:: Pattern layer word
   :header-rows: 1

   * - Bits
     - Field
   * - [15:0]
     - superstrip ``ss``
   * - [17:16]
     - don't-care bits ``dc``

Layer l of a pattern matches a stored hit with superstrip h when ``((h ^ ss) & ~mask) == 0``, where
``mask = dc & ((1 << dcw_l) - 1)`` and dcw_l is the event's don't-care width for the layer. Only
superstrip bits 0 and 1 can be masked. For example, a layer word with ss = 0x1234 and dc = 0b10
matches hits 0x1234 and 0x1236 when dcw_l is 2, and only 0x1234 when dcw_l is 1 or 0. With
dc = 0b11 and dcw_l = 2 it matches 0x1234 to 0x1237.

A pattern whose 144 bits are all zero is disabled and never fires. After the port reset every
pattern is disabled until it is loaded. A pattern fires in an event when it is enabled, the number
of its active layers that matched a stored hit is at least max(threshold, 1), and every layer of
required & A matched. Its bitmap is the set of matched active layers. Note that a 6-layer event
fires nothing with a threshold of 7 or 8, so a change to six layers normally lowers the threshold
in the same commit.

Roads
-----

The roads of an event are the fired patterns, each exactly once, in ascending pattern address.
ROADS_FIRED counts them. Their position in this order (0, 1, 2 and so on) is used by the
road-warrior rule.

Road warrior
~~~~~~~~~~~~

The fired set of a road R is F(R) = {(l, word_l) : l in bitmap(R)}, with the full 18-bit layer
words. R is dropped when another road Q of the same event, with ``|pos(Q) - pos(R)| <= 63``, has

* F(R) a proper subset of F(Q), or
* F(R) equal to F(Q) and pos(Q) < pos(R).

The rule is pairwise, so a dropped road still drops others. ROADS_KEPT counts the roads kept.
For example, a road at address 10 with bitmap 0x7F is dropped by a road at address 20 with bitmap
0xFF whose words on layers 0 to 6 equal its own. Two roads with the same bitmap and words drop the
later one.

Monitor stream
~~~~~~~~~~~~~~

When the event's monitor enable is set, m_mon carries, for each road in order, a road word and, with
bitmap enable set, a bitmap word after it. A road word and its bitmap word form a packet, and a
packet is never split. The event closes with a monitor end-event word with tlast set. With monitor
enable clear the event sends nothing on m_mon, unless the chip is in a chain (see `Road
chaining`_). m_mon is lossless: when it stalls, the road path stalls behind it. Every word carries
even parity in bit 29, so the XOR of its 32 bits is 0, and every word names its event. Bits not
listed are 0.

.. list-table:: Monitor words
   :header-rows: 1

   * - Word
     - [31:30]
     - Fields
   * - road
     - 0
     - [11:0] road ID, [12] dropped by the road warrior, [20:13] event tag, [24:21] chip ID,
       [25] bitmap follows, [29] parity
   * - bitmap
     - 1
     - [7:0] bitmap, [20:13] event tag, [29] parity
   * - end-event
     - 2
     - [7:0] event tag, [20:8] number of road words sent, saturating at 0x1FFF, [21] flushed,
       [22] error, [23] chain error, [28:24] chain faults, [29] parity

The error bit is set when the event has any of the flags PARITY to SS_RANGE (bits 0 to 8). The
chip ID is CHAIN[3:0] as taken at the last run set, and bitmap follows is set exactly when a bitmap
word follows. On a chip on its own, bits [28:23] of the end-event word are 0. For example, road 0x2A5
of event 0x31 on chip 3, kept, with a bitmap word after it, is 0x2266_22A5. Without parity it is 0x0266_22A5, which has 11 bits set, so bit 29
is set.

Combinations
------------

The sector of a road is sector_table[road], an 8-bit entry of a 4,096-entry table. A road's hits on
one of its fired active layers are the stored hits of that layer that match the road's layer word
by the ternary rule above, in descending hit index order (newest first).

Per-road limits
~~~~~~~~~~~~~~~

A layer keeps n_l = min(matching hits, 8) hits. If the sum of n_l exceeds 16, each fired layer
keeps its first hit, and the remaining 16 - F places (F being the number of fired layers) go to the
layers in the order 7, 6 down to 0, each taking up to n_l - 1 further hits in its hit order. A
layer with more than 8 matching hits, or a sum above 16, sets ROAD_HITS.

For example, take a full 8-layer road with three matching hits on every layer (24 hits). Each layer
first keeps its newest hit (8 places). The remaining 8 places go to layers 7, 6, 5 and 4, two each,
so layers 4 to 7 keep three hits and layers 0 to 3 keep one. The road has 81 combinations, the same
as the first 81 of the untrimmed road.

Road class
~~~~~~~~~~

With F_act = bitmap & A, a road is

* full when F_act equals A,
* majority when it has exactly one active layer fewer than A, the missing layer m being that layer,
* unfit otherwise.

Majority roads are fitted only with recovery enable set. A majority road with recovery off, and
every unfit road, gives no combinations and is counted in ROADS_UNFIT. Such roads, and roads dropped
by the road warrior, set neither ROAD_HITS nor COMB_CAP.

Order and cap
~~~~~~~~~~~~~

The combinations of a road run in odometer order over its hit layers (the fired active layers),
the lowest layer slowest and the highest fastest, each digit running over the layer's kept hits in
their order. The first min(total, cap) combinations are fitted, and COMB_CAP is set on the event
when the total exceeds the cap. COMBS counts the fitted combinations.

For example, a full road of a 6-layer event has one hit on layers 0, 2, 3 and 5, hits with index 4
and 2 on layer 1, and hits 7, 5 and 1 on layer 4. Its six combinations, given as (layer 1,
layer 4), are (4,7), (4,5), (4,1), (2,7), (2,5), (2,1). With a cap of 4 the first four are fitted
and COMB_CAP is set.

Fit
---

Constant set
~~~~~~~~~~~~

Each of the 256 sectors has a constant set of 1,536 bits, loaded as 24 beats of 64 bits (beat i
holds bits [64i+63:64i]). Rows 0 to 2 are residual rows, and rows 3 to 7 give the parameters p0 to
p4.

.. list-table:: Constant-set layout
   :header-rows: 1

   * - Field
     - Type
     - Position
   * - C[r][l], row r 0..7, layer l 0..7
     - s18
     - bit 18 * (8r + l), bits [1151:0]
   * - e_r, row exponent
     - u5
     - bit 1152 + 5r
   * - O_r, row offset
     - s18
     - bit 1192 + 18r
   * - R_l, reciprocal mantissa
     - u18
     - bit 1336 + 18l
   * - q_l, reciprocal shift
     - u6
     - bit 1480 + 6l
   * - zero
     -
     - bits [1535:1528]

Arithmetic
~~~~~~~~~~

Three helpers are used:

* rhu(v, s) = floor((v + 2^(s-1)) / 2^s) for s > 0, and v for s = 0 (round half up),
* rne(v, s) = v / 2^s rounded to nearest with ties to even, and v for s = 0,
* satN(v) = v clamped to the N-bit signed range.

A combination has a coordinate x_l on each of its hit layers S (for a majority road S excludes m).
Every product and sum is exact.

1. A_r = sum over l in S of C[r][l] * x_l, for every row (fits 42 bits).
2. h_j = max(e_j - 6, 0) and s_j = sat18(rhu(A_j, h_j) + O_j) for j = 0..2.
3. Majority only: d = sum over j = 0..2 of C[j][m] * s_j (38 bits), t = d * R_m (56 bits) and
   x_rest = sat22(-rhu(t, q_m)), with 4 fractional bits. REST_SAT is set if sat22 clamps, and
   also if any sat18 of step 2 clamps, because the restoration then starts from a wrong residual.
   For a full road x_rest = 0.
4. B_r = A_r * 16 + C[r][m] * x_rest for a majority road, B_r = A_r * 16 for a full road.
5. s'_j = sat18(rhu(B_j, h_j + 4) + O_j), and chi2 = min(sum over j of s'_j^2, 2^24 - 1) with 12
   fractional bits. CHI2_SAT is set if the minimum clamps.
6. p_k = sat18(rne(B_(3+k), e_(3+k) + 4) + O_(3+k)) for k = 0..4. PSAT bit k is set if sat18
   clamps.
7. The restored coordinate is sat16(rne(x_rest, 4)) for a majority road and 0 for a full road.
   REST_SAT is also set if this sat16 clamps.

The event flag FIT_SAT is set when any fitted track of the event, before duplicate removal, has a
PSAT bit, CHI2_SAT or REST_SAT set. Constant generation should give the three residual rows one
exponent, so that step 3 gives the true chi-square minimizer, with
R_m * 2^-q_m close to 2^(e - 2) / sum over j of C[j][m]^2.

Worked fit
~~~~~~~~~~

Take a sector with residual rows C[0] = (1, -2, 1, 0, 0, 0, 0, 0), C[1] = (0, 0, 0, 1, -2, 1, 0, 0)
and C[2] = (0, 0, 0, 0, 0, 1, -2, 1), all with e = 6, and parameter rows C[3] = 32 on every layer and
C[4] = (-28, -20, -12, -4, 4, 12, 20, 28), both with e = 12. Rows 5 to 7 are zero, every offset is
0, and layer 5 has R = 2^17 and q = 14 (a factor of 8). A majority combination misses layer 5 and
has x = (100, 203, 298, 401, 502, -, 695, 803).

.. list-table::
   :header-rows: 1

   * - Step
     - Values
   * - 1
     - A = (-8, -603, -587, 96064, 26352, 0, 0, 0)
   * - 2
     - h = (0, 0, 0), s = (-8, -603, -587)
   * - 3
     - d = -1190, t = -155975680, x_rest = 9520 (595.0)
   * - 4
     - B = (-128, -128, 128, 1841664, 535872, 0, 0, 0)
   * - 5
     - s' = (-8, -8, 8), chi2 = 192
   * - 6
     - p = (28, 8, 0, 0, 0)
   * - 7
     - restored = 595

The restored coordinate is the mean of the values that rows 1 and 2 alone would give (603 and 587).

Tracks
------

Every fitted combination gives a track, and duplicate removal (below) decides which are sent. Bits
not listed are 0.

.. list-table:: Track word (m_track, tlast = 0)
   :header-rows: 1

   * - Bits
     - Field
   * - [11:0]
     - road ID
   * - [19:12]
     - sector
   * - [20+18k+17:20+18k]
     - parameter p_k, k = 0..4 (bits [109:20])
   * - [133:110]
     - chi2
   * - [141:134]
     - bitmap, the combination's hit layers
   * - [142+8l+7:142+8l]
     - hit index on layer l, 0 where the layer has no hit (bits [205:142])
   * - [221:206]
     - restored coordinate, 0 for a full road
   * - [224:222]
     - missing layer, 0 for a full road
   * - [225]
     - majority
   * - [233:226]
     - event tag
   * - [238:234]
     - PSAT, bit k for p_k
   * - [239]
     - CHI2_SAT
   * - [240]
     - REST_SAT
   * - [241]
     - ROAD_HITS of the road
   * - [242]
     - COMB_CAP of the road
   * - [255]
     - type, 0

Duplicate tracks
~~~~~~~~~~~~~~~~

The tracks of an event have positions 0, 1, 2 and so on in combination order, counted before any
removal. Two tracks share a hit on layer l when both bitmaps hold l and their hit indices on l are
equal. A restored coordinate never counts. Track T is removed when another track U of the same
event with ``|pos(U) - pos(T)| <= 31`` shares at least ``share`` hits with T (MODE0[27:24]) and

* chi2(U) < chi2(T), or
* chi2(U) = chi2(T) and pos(U) < pos(T).

The rule is pairwise, so a removed track still removes others. A share of 0 disables removal.
TRACKS counts the tracks sent.

End-event word
--------------

Every event closes on m_track with one end-event word (tlast set), after its last track. End-event
words leave in event order. The only events that give none are those discarded by a flush before
any of their words was sent on m_track.

.. list-table:: End-event word (m_track, tlast = 1)
   :header-rows: 1

   * - Bits
     - Field
   * - [7:0]
     - event tag
   * - [15:8]
     - generation of the event's mode set
   * - [47:16]
     - event flags
   * - [79:48]
     - sticky flags: STICKY as a read accepted in the cycle before the word is first offered on
       m_track would return it, with the flags of an end-event word accepted in that cycle, OR this
       event's flags
   * - [190:80]
     - trailer counts
   * - [255]
     - type, 1

.. list-table:: Trailer counts
   :header-rows: 1

   * - End-event bits
     - Count
     - Content
   * - [95:80]
     - DROPPED
     - dropped input words, saturating
   * - [107:96]
     - HITS
     - stored hits
   * - [119:108]
     - OUT_SECTOR
     - hits on modules outside the sector
   * - [132:120]
     - ROADS_FIRED
     - fired patterns
   * - [145:133]
     - ROADS_KEPT
     - roads kept by the road warrior
   * - [158:146]
     - ROADS_UNFIT
     - kept roads that gave no combinations
   * - [174:159]
     - COMBS
     - fitted combinations, saturating at 0xFFFF
   * - [190:175]
     - TRACKS
     - tracks sent, saturating at 0xFFFF

Flags
-----

A data error never stops the flow. The offending word or hit is dropped, or the result is sent with
its flag. Event flags go into the event's end-event word, into STICKY when that word is sent, and
into the flag counters. Flags 16 to 24 are sticky only.

.. list-table::
   :header-rows: 1
   :widths: 5 14 45 36

   * - Bit
     - Name
     - Set when
     - Action
   * - 0
     - PARITY
     - a word of the current event has bad parity
     - hit word dropped and counted, end-event word still ends the layer
   * - 1
     - TAG_AHEAD
     - an active layer is ahead
     - layer contributes no hits, word kept for a later event
   * - 2
     - TAG_BAD
     - a head tag is 5 to 127 ahead
     - word dropped and counted
   * - 3
     - TAG_BEHIND
     - a head tag is behind
     - word dropped and counted
   * - 4
     - TIMEOUT
     - a layer was closed by the timeout
     - late words with that tag dropped and counted
   * - 5
     - HIT_CAP
     - a layer exceeded the hit cap
     - further hits dropped and counted
   * - 6
     - UPSTREAM
     - an input end-event word has nonzero upstream flags
     - none
   * - 7
     - JOIN_DROP
     - words of a cut event were dropped while run was set, or a layer was finished while run was
       clear because its words of the event had been dropped at the port
     - words dropped and counted, a finished layer contributes no further hits
   * - 8
     - SS_RANGE
     - invalid module entry or coordinate outside the module
     - hit dropped
   * - 9
     - ROAD_HITS
     - a road reached its hit limit
     - hits trimmed, flag set on each track of the road
   * - 10
     - COMB_CAP
     - the combination cap cut a road
     - later combinations not fitted, flag set on each track of the road
   * - 11
     - FIT_SAT
     - a fitted result saturated
     - track sent with its saturation bits
   * - 12
     - FLUSHED
     - an end-event word closes a frame cut by a flush
     - see `Flush`_
   * - 16
     - LOAD_HOLE
     - a load entry falls into an address hole
     - entry dropped, packet goes on
   * - 17
     - LOAD_FORMAT
     - bad load target, or tlast not on the last beat
     - see `Loading`_
   * - 18
     - CHECK_OVF
     - the check-pattern result FIFO overflowed
     - further addresses only counted
   * - 19
     - SELFTEST_ERR
     - a self-test check found an error
     - see `Bank self-test`_
   * - 20 to 24
     - CHAIN_FORM, CHAIN_TAG, CHAIN_TIMEOUT, CHAIN_COUNT, CHAIN_LOST
     - the merge found the chain fault (see `Chain faults`_)
     - set when the merged end-event word of the event leaves m_mon

Registers
---------

Registers are 32 bits at byte offsets. Reserved bits read 0 and writes to them are ignored.

A write changes only the bytes whose ``s_axil_wstrb`` bit is set, and the other bytes of the
register keep their value. A command bit (CTRL flush and counter clear, CHECK_CTRL start,
SELFTEST_CTRL start, SPY_CTRL release) and a W1C bit of STICKY act only when their byte is strobed,
and a write with no strobe bit set changes nothing. Run is written by every CTRL write that strobes
byte 0. A write to COMMIT commits only when bytes 0 and 1 are both strobed, and is ignored
otherwise.

A write takes effect in the cycle in which its write response is raised (``s_axil_bvalid`` goes
high), which is two cycles after the later of its address and data beats is accepted when the
previous response has been taken. A read accepted in that cycle or later sees the new value, and a
read accepted before it sees the old one. For example, a
halfword write of 0x0001 to the upper half of MODE0 (wdata 0x0001_0000, wstrb 0b1100) sets the
combination cap to 1 and the hit-sharing threshold to 0, and leaves the threshold, required mask and
enables as they were.

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 14 48

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - 0x5441_4B12
     - [31:8] block code 0x54414B ("TAK"), [7:4] major release 1, [3:0] minor release 2
   * - 0x004
     - BUILD
     - RO
     - build
     - [7:0] NUM_BANKS, [23:8] BANK_PATTERNS
   * - 0x008
     - CTRL
     - RW
     - 0
     - control, below
   * - 0x00C
     - STATUS
     - RO
     -
     - status, below
   * - 0x010
     - STICKY
     - W1C
     - 0
     - flag bits 0 to 12 and 16 to 24
   * - 0x014
     - IRQ_MASK
     - RW
     - 0
     - flags that raise ``irq``, 32 bits
   * - 0x018
     - FREEZE_MASK
     - RW
     - 0
     - flags that freeze the spy buffers, 32 bits
   * - 0x01C
     - TIMEOUT
     - RW
     - 1024
     - [15:0] timeout in cycles, 0 disables
   * - 0x020
     - MODE0
     - RW
     - 0x0010_9008
     - shadow mode word 0
   * - 0x024
     - MODE1
     - RW
     - 0x0100_0000
     - shadow mode word 1
   * - 0x028
     - COMMIT
     - W, R
     - 0
     - commit, below
   * - 0x02C
     - SIZES
     - RO
     - build
     - [7:0] layers (8), [19:8] sectors (256), [31:20] hits kept per layer per event (256)
   * - 0x030
     - PEND_MODE0
     - RO
     - 0x0010_9008
     - last committed mode word 0
   * - 0x034
     - PEND_MODE1
     - RO
     - 0x0100_0000
     - last committed mode word 1
   * - 0x038
     - ACT_MODE0
     - RO
     - 0x0010_9008
     - active mode word 0
   * - 0x03C
     - ACT_MODE1
     - RO
     - 0x0100_0000
     - active mode word 1
   * - 0x040 to 0x04C
     - CHAIN, CHAIN_TIMEOUT, CHAIN_STATUS, CHAIN_LEVEL
     -
     -
     - see `Chain registers`_
   * - 0x080 + 4k
     - CHECK_WORDk, k = 0..7
     - RW
     - 0
     - [17:0] layer word for layer k
   * - 0x0A0
     - CHECK_CTRL
     - RW
     - 0
     - [7:0] layer mask, [8] start (write 1, reads 0)
   * - 0x0A4
     - CHECK_STATUS
     - RO
     - 0
     - [12:0] fired count, [16] busy, [17] done, [18] refused
   * - 0x0A8
     - CHECK_RESULT
     - RO, read pops
     - 0
     - [11:0] address, [31] valid
   * - 0x0C0
     - SPY_CTRL
     - RW
     - 0
     - spy control, see `Spy buffers`_
   * - 0x0C4
     - SPY_STATUS
     - RO
     - 0
     - spy status
   * - 0x0C8
     - SPY_ADDR
     - RW
     - 0
     - spy read address
   * - 0x0CC
     - SPY_DATA
     - RO
     - 
     - spy read data
   * - 0x0E0
     - SELFTEST_CTRL
     - RW
     - 0
     - [11:0] first address, [28:16] count, [31] start (write 1, reads 0)
   * - 0x0E4
     - SELFTEST_STATUS
     - RO
     - 0
     - [12:0] current address, [16] busy, [17] done, [18] pass, [19] refused, [20] aborted,
       [21] lost
   * - 0x0E8
     - SELFTEST_ERRORS
     - RO
     - 0
     - [15:0] error count, saturating
   * - 0x0EC
     - SELFTEST_RECORD
     - RO, read pops
     - 0
     - [11:0] a, [23:12] b, [25:24] kind, [31] valid
   * - 0x100 + 4k
     - COUNTERk, k = 0..30
     - RO
     - 0
     - counters, below

.. list-table:: CTRL
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [0]
     - run
     - hits are taken in (see `Joining, run and the expected tag`_)
   * - [1]
     - flush
     - write 1 starts a flush, reads 1 while it is busy
   * - [2]
     - counter clear
     - write 1 clears every counter, reads 0

Every CTRL write that strobes byte 0 also writes run, so a flush while running is started by
writing 0x3.

.. list-table:: STATUS
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - datapath idle: no event current or in flight (up to its merged end-event word leaving
       m_mon), every input FIFO empty, no pattern write in the bank tree, no flush, no
       check-pattern and no self-test busy
   * - [1]
     - commit pending
   * - [2]
     - flush busy
   * - [3]
     - load packet open
   * - [4]
     - check-pattern busy
   * - [5]
     - spy frozen
   * - [6]
     - copy walk busy, see `Copy walk`_
   * - [7]
     - self-test busy
   * - [15:8]
     - generation of the active mode set
   * - [23:16]
     - generation of the last commit
   * - [31:24]
     - expected tag E, 0 after the port reset

.. list-table:: COMMIT
   :header-rows: 1

   * - Bits
     - Write
     - Read
   * - [7:0]
     - tag
     - tag of the last commit
   * - [8]
     - by tag
     - by tag of the last commit
   * - [9]
     -
     - commit pending
   * - [10]
     -
     - the last commit has been taken
   * - [31:24]
     -
     - tag of the event that took the last commit, valid while [10] is set

PEND_MODE0 and PEND_MODE1 hold the last committed set after it has been applied, and the reset
values of MODE0 and MODE1 before the first commit.

Counters
~~~~~~~~

The counters are 32 bits and wrap. CTRL[2] clears them. Counters 0 to 8 and 10 to 22 are updated
when an end-event word is sent on m_track, including one that closes a flushed frame. Counters 1 to
8 add the trailer count of that word. IDLE_DROPS counts a dropped word as of the cycle in which its
port accepted it. A clear therefore removes the words accepted before the cycle in which it takes
effect (see `Registers`_) and keeps those accepted in that cycle or later. A read accepted three or
more cycles after a word was accepted sees it.

.. list-table::
   :header-rows: 1

   * - k
     - Offset
     - Name
     - Increment
   * - 0
     - 0x100
     - EVENTS
     - 1 per end-event word
   * - 1
     - 0x104
     - DROPPED
     - DROPPED
   * - 2
     - 0x108
     - HITS
     - HITS
   * - 3
     - 0x10C
     - OUT_SECTOR
     - OUT_SECTOR
   * - 4
     - 0x110
     - ROADS_FIRED
     - ROADS_FIRED
   * - 5
     - 0x114
     - ROADS_KEPT
     - ROADS_KEPT
   * - 6
     - 0x118
     - ROADS_UNFIT
     - ROADS_UNFIT
   * - 7
     - 0x11C
     - COMBS
     - COMBS
   * - 8
     - 0x120
     - TRACKS
     - TRACKS
   * - 9
     - 0x124
     - IDLE_DROPS
     - words dropped while run is clear
   * - 10 + f
     - 0x128 + 4f
     - FLAG_f, f = 0..12
     - 1 per end-event word with event flag f set
   * - 23
     - 0x15C
     - CHAIN_DROPPED
     - upstream words dropped by the merge, as they are dropped: words with a form fault, the
       words of behind frames including their end words, the words of a frame cut by a flush up
       to its tlast, and queued words when the upstream side turns idle. Words emptied by a flush
       are not counted.
   * - 24
     - 0x160
     - CHAIN_IDLE_DROPS
     - ``s_chain`` words dropped while the upstream side is idle, as they are accepted
   * - 25
     - 0x164
     - CHAIN_ROADS
     - upstream road words forwarded, as they are accepted on m_mon
   * - 26 + c
     - 0x168 + 4c
     - FLAG_CHAIN_c, c = 0..4
     - 1 per merged end-event word accepted on m_mon with chain fault bit 24 + c set

Loading
-------

Tables and patterns are loaded through s_load as packets: a header beat, then the data beats,
with tlast on the last beat. The address increments by one per entry, modulo 2^16.

.. list-table:: Load header
   :header-rows: 1

   * - Bits
     - Field
   * - [7:0]
     - target
   * - [15:8]
     - ignored
   * - [31:16]
     - start address
   * - [47:32]
     - entry count
   * - [63:48]
     - ignored

.. list-table:: Load targets
   :header-rows: 1

   * - Target
     - Table
     - Beats per entry
     - Entry format
     - Holes
   * - 0
     - patterns
     - 3
     - beat 0 pattern[63:0], beat 1 pattern[127:64], beat 2 [15:0] pattern[143:128]
     - see `Clock, reset and builds`_
   * - 1
     - module table
     - 1
     - [53:0] module-table entry
     - address >= 2048
   * - 2
     - sector table
     - 1
     - [7:0] sector
     - address >= 4096
   * - 3
     - constant sets
     - 24
     - beat i holds constant-set bits [64i+63:64i], address = sector
     - address >= 256

Unused data bits are ignored. A pattern write also sets the pattern's enable, which is clear when
the pattern is all zero. The sector table and the constant sets are not reset, so software must
load every sector and constant set that loaded patterns refer to before use.

An entry whose address is a hole is dropped and sets LOAD_HOLE, and the packet goes on. Format
errors set LOAD_FORMAT:

* an unknown target drops the beats up to and including tlast,
* tlast before the last beat keeps the complete entries and drops a partial pattern, module or
  sector entry. A constant set is written one beat at a time, so the beats of a partial set that
  arrived are written,
* a missing tlast on the last beat drops the further beats up to and including tlast.

A header with count 0 and tlast set is a valid empty packet.

``s_load_tready`` is high when run is clear, the datapath is idle (so no flush, check or self-test
is busy) and the copy walk has ended.
A packet is open from its accepted header to its accepted tlast (STATUS[3]). A pattern write passes
the bank tree in a few cycles, during which the datapath is not idle, so ``s_load_tready`` can drop
for a few cycles inside a pattern packet. An open packet therefore never writes a table while an
event is in flight.

Check-pattern
-------------

Check-pattern drives CHECK_WORD0 to CHECK_WORD7 through the pattern bank as a private event. Its
required and active layers are the CHECK_CTRL mask, its threshold is the popcount of the mask, and
its don't-care width is 0 on every layer, so a pattern fires when its superstrip equals the check
word's bits [15:0] on every masked layer. Bits [17:16] of a check word are stored but not compared.

Writing CHECK_CTRL[8] = 1 starts a check when run is clear, the datapath is idle, no load packet
is open, no check or self-test is busy and the copy walk has ended. The same write sets the layer
mask, and a CHECK_CTRL write without the start bit sets only the mask. A start is judged on the
state of the cycle before the write takes effect, which is the state that a STATUS read accepted in that cycle returns. The check uses
the mask and check words as they stand at the start. An accepted start empties the result FIFO, clears the fired count, done and refused, and
sets busy. The fired addresses go in ascending order into a 256-entry result FIFO, and the fired
count counts all of them. An address that finds the FIFO full is counted but not stored, and sets
CHECK_OVF. A CHECK_RESULT read in the same cycle does not make room for it. When the last address is known and every stored address can be read, busy clears and
done is set. The bank gives one address per cycle, so a check that fires all 4,096 patterns of the
full build is busy for a little over 4,096 cycles. A start that is not accepted sets refused and
changes nothing else. A read of CHECK_RESULT returns the oldest address with bit 31 set and pops it, or 0 when the
FIFO is empty. Events do not start while a check is busy. A mask of 0 fires no pattern.

The check runs in the pattern context that the next event would take, and it leaves both event
contexts free and the event sequence unchanged: the next event takes the context and hit-buffer
page it would have taken without the check, and starts from cleared match and kill flops. No road,
track, monitor word or end-event word leaves the ports for a check, and no counter moves.

A flush ends a check in progress. Busy clears, done stays clear, and the fired count and the result
FIFO keep what was read before the flush, which is a prefix of the full result. The port reset
returns check-pattern to its reset state: check words and mask 0, status 0 and the result FIFO
empty.

Bank self-test
--------------

The self-test checks the stored patterns against the pattern copy that the block keeps beside the
bank for the road warrior. Every pattern write goes to the bank and to the copy together, so a
pattern that disagrees with its copy word has been upset in one of the two, and software should
reload it. The self-test checks one stored pattern after another through the check-pattern path,
without software, and leaves the bank, the copy, the tables, the mode sets and the event sequence
as they were, so it can run between runs.

In this section N is the built pattern count, NUM_BANKS * BANK_PATTERNS (4,096 in the full build,
512 in the one-bank build and 16 in the formal build). C(a) is the copy word at address a, and
ss_l(a) is bits [15:0] of its layer word l. The self-test needs a build whose address holes are
exactly the addresses at or above N, which is true of every shipped build.

Operation
~~~~~~~~~

Software writes the first address F and the count K to SELFTEST_CTRL with the start bit set. For
every address a from F to F + K - 1, in ascending order, the self-test reads C(a). An all-zero C(a)
belongs to a disabled pattern, and a is skipped without a check. Otherwise the self-test runs a
check of a. This is a private event like a check-pattern run, with check word l equal to ss_l(a),
all eight layers active and required, threshold 8 and don't-care width 0 on every layer. A pattern
fires in it when it is enabled in the bank and its eight stored superstrips equal those of C(a).
The check of a has no error when

* a fires, and
* every other address b that fires is a duplicate of a, which means that C(b) is not all zero and
  ss_l(b) = ss_l(a) on all eight layers.

The don't-care bits of the bank and of the copy take no part. For every fired address b other
than a, the self-test reads C(b) to tell a duplicate from an error.

Each error gives one record.

.. list-table:: Record kinds
   :header-rows: 1

   * - Kind
     - Error
     - Field a
     - Field b
   * - 1
     - the checked address a did not fire
     - a
     - 0
   * - 2
     - an address b other than a fired and is not a duplicate of a
     - a
     - b

So a check gives at most one record of kind 1, and one record of kind 2 for every such b. The
records of one check are in ascending order of the address they concern, which is b for kind 2
and a for kind 1, and the checks follow one another in ascending a. For example, when the check
of a = 300 fires 120 and 400, neither of them a duplicate, and 300 does not fire, its records are
(kind 2, a 300, b 120), (kind 1, a 300, b 0) and (kind 2, a 300, b 400), in that order.

A check finishes when its readout has ended and the copy word of every address it fired has been
compared. Its records then become readable in the record FIFO, in order, and the error count adds
them. The FIFO holds 16 records in every build. This depth is fixed, so SIZES and BUILD do not
show it. A record for which the FIFO has no room is not kept and sets lost (SELFTEST_STATUS[21]),
and from then on no further record of the run is kept. Room is judged while the check runs, so
when software reads records during a run, how many are kept depends on timing. The records that
software reads are always the first ones in order. When software reads no record during the run,
the FIFO holds exactly the first min(count, 16) records at the end, and lost is set exactly when
the count is above 16. The error count (SELFTEST_ERRORS) counts every record, kept or not, and
stops at 0xFFFF.

A read of SELFTEST_RECORD pops the oldest kept record and returns it with bit 31 set, or returns 0
when the FIFO is empty. Reads are allowed while the self-test is busy, and see the records of
finished checks only.

When every address of the range has been checked or skipped, and the records of the last check
have been appended, busy clears and done is set in the same cycle. Pass is set with them when the
error count is 0. The current address then reads F + K.

Example
~~~~~~~

In the one-bank build, software starts a self-test with F = 100 and K = 4. C(100) has the
superstrips S, C(101) is all zero, C(102) has the same superstrips S with other don't-care bits,
and C(103) has the superstrips T. In the bank, one superstrip bit of pattern 103 has been upset,
and so has one bit of pattern 250, whose copy word differs from S on layer 5 only and which now
equals S in the bank.

* Address 100 is checked. Patterns 100, 102 and 250 fire. 102 is a duplicate, 250 is not.
* Address 101 is skipped.
* Address 102 is checked. Patterns 100, 102 and 250 fire, and 250 is again not a duplicate.
* Address 103 is checked, and nothing fires.

The records are (kind 2, a 100, b 250), (kind 2, a 102, b 250) and (kind 1, a 103, b 0), which
read as 0x820F_A064, 0x820F_A066 and 0x8100_0067. SELFTEST_ERRORS reads 3, and SELFTEST_STATUS
shows done, pass clear and current address 104. Pattern 250 itself is outside the range and was
not checked.

Start and status
~~~~~~~~~~~~~~~~

Writing SELFTEST_CTRL[31] = 1 starts the self-test when all of the following hold. As for
check-pattern, a start is judged on the state of the cycle before the write takes effect, which is
the state that a STATUS read accepted in that cycle returns.

* Run (CTRL[0]) is clear.
* The datapath is idle (STATUS[0]), which also means that no flush, check or self-test is busy.
* No load packet is open (STATUS[3]).
* The copy walk has ended (STATUS[6] clear, see `Copy walk`_).
* K is at least 1 and F + K is at most N.

F and K are those of the start write itself, the bytes it strobes together with the bytes it
leaves as they were. Every start write changes the self-test registers as follows.

.. list-table::
   :header-rows: 1

   * - Write
     - done, pass, aborted
     - refused
     - busy
     - error count, lost, records
     - current address
     - F and K fields
   * - accepted start
     - cleared
     - cleared
     - set
     - cleared, FIFO emptied
     - F
     - written
   * - refused start
     - cleared
     - set
     - unchanged
     - unchanged
     - unchanged
     - unchanged
   * - write without the start bit
     - unchanged
     - unchanged
     - unchanged
     - unchanged
     - unchanged
     - written

A refused start thus never leaves the done and pass of an earlier run to be read as the result of
this one. A start refused because the self-test is still busy can take effect in the cycle in which
the run ends. The run's done and pass (or aborted) are then set as usual, and refused is set as
well.

While the self-test is busy, the current address is the lowest address of the range that has
neither been checked to the end nor skipped. It never decreases. It reads F + K after done, and
after an abort it names the first address whose outcome is unknown, as below. Every record and
every count of a run concern addresses below the current address.

Flush and run
~~~~~~~~~~~~~

A flush, or a CTRL write that sets run (byte 0 strobed with bit 0 set), aborts a busy self-test in
the cycle in which the write takes effect. Run takes priority because events wait while the
self-test is busy, and the input FIFOs would fill long before a full-range run ends. From that
cycle on,

* no further check is issued and no further copy word is read,
* every check that has been issued and has not finished is discarded, with no record and no count,
* the records, the count and lost of the finished checks are kept,
* both contexts are returned free. Match and kill flops that a discarded check left set are
  cleared by the init of the next header that takes the context, ahead of its first hit, and a
  context is read out only after its end marker, so no later event or check sees them.

Then busy clears and aborted is set, while done and pass stay clear. This takes at most 16 cycles
from the cycle in which the abort takes effect. The current address is then the lowest address of
the range that has neither finished its check nor been skipped, as defined under
`Start and status`_. A non-zero copy word that was read but whose check was not issued counts as
not finished. The records and the count are exactly those of the addresses from F to the current
address minus 1.

A check that finishes in the cycle in which the abort takes effect is kept. When that cycle leaves
no address of the range unresolved, the run ends with done and pass as usual and aborted stays
clear. Zero words after the last check whose copy read had not yet been made leave the run
aborted, with the current address at the first of them, so either outcome can follow an abort in
the last cycles of a run.

A flush that aborts the self-test is not done (CTRL[1] and STATUS[2] read 1) until busy has
cleared, and everything else about it is as under `Flush`_. An abort by run flushes nothing. The
layers join as usual and the first event starts once busy has cleared. A flush or a run write while
the self-test is not busy changes none of its registers.

The rest of the block
~~~~~~~~~~~~~~~~~~~~~

The self-test sends nothing on m_track or m_mon and moves no counter. Words offered on s_hit while
run is clear are accepted, dropped and counted in IDLE_DROPS, as at any other time. While the
self-test is busy, events do not start, ``s_load_tready`` is low and a check-pattern start is
refused. The self-test does not write CHECK_WORD0 to CHECK_WORD7, CHECK_CTRL, CHECK_STATUS or the
result FIFO, and it changes no pattern, copy word, table, mode set or spy buffer. Its checks run
in the contexts that events would take and leave both free and cleared, so the next event takes
the context and hit-buffer page that it would have taken without the self-test, and starts from
cleared match and kill flops.

A check that gives at least one record sets SELFTEST_ERR (STICKY[19]) when it finishes, whether
its records are kept or not. Like the other sticky-only flags it then shows in the sticky field of
every end-event word until software clears it, and it raises ``irq`` when IRQ_MASK[19] is set.

Coverage
~~~~~~~~

A passing run shows, for every address of the range with a non-zero copy word, that the pattern is
enabled in the bank with the copy's eight superstrips, that the readout gives its address in its
own check, and that no other pattern fires with those superstrips unless it is a duplicate in the
copy. Checks use the two contexts in turn, beginning with the one the next event would take, so a
run covers the match and kill flops of each pattern in one context. A second run over the same
range covers the other context when exactly one event, and no flush, has run in between.

The self-test does not see

* the stored don't-care bits, because the checks compare with a width of 0,
* a layer comparator stuck at match, because the pattern still fires in its own check. It shows
  only in the check of another pattern that equals it on the seven other layers,
* the same upset in a copy word and in its pattern,
* an enable set by an upset at an address whose copy word is zero, unless the stored superstrips
  there equal those of a checked pattern,
* addresses outside the range.

Timing
~~~~~~

The design budget is 16 cycles per checked address on average, plus one cycle for the copy read
of every skipped address and of every fired address other than the checked one. For a full-build
run over all 4,096 addresses with no duplicates and no zero words this is 65,536 cycles, about
182 us at 360 MHz. These are budgets for the design and not measurements. Apart from the abort
limit above and the length of the copy walk, the specification sets no timing for the self-test.

Self-test registers
~~~~~~~~~~~~~~~~~~~

.. list-table:: SELFTEST_CTRL
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [11:0]
     - first address
     - F
   * - [28:16]
     - count
     - K, 1 to N
   * - [31]
     - start
     - write 1 to start, reads 0

.. list-table:: SELFTEST_STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [12:0]
     - current address
     - see `Start and status`_
   * - [16]
     - busy
     - a run is in progress
   * - [17]
     - done
     - the last run checked its whole range
   * - [18]
     - pass
     - done with an error count of 0
   * - [19]
     - refused
     - the last start write was refused
   * - [20]
     - aborted
     - the last run was ended by a flush or by run
   * - [21]
     - lost
     - a record of the last run was not kept

.. list-table:: SELFTEST_RECORD
   :header-rows: 1

   * - Bits
     - Field
   * - [11:0]
     - a, the checked address
   * - [23:12]
     - b, the fired address for kind 2, 0 for kind 1
   * - [25:24]
     - kind, 1 or 2
   * - [31]
     - valid, 0 when the FIFO was empty and the whole word is 0

SELFTEST_ERRORS holds the error count in bits [15:0].

Road chaining
-------------

Chips of a crate can be chained on their monitor streams. Every chip of a chain receives the same
hits and event tags, holds its own patterns and fits its own roads, and each chip takes the
monitor words of the chip before it on ``s_chain``, merges them event by event with its own, and
sends the result on m_mon. The last chip of a chain therefore delivers every road of the chain on
one stream, each road word naming the chip that found it. Only the monitor stream is chained, so
m_track, the fitter and the end-event word of m_track are the same as on a chip on its own, and a
fault on the chain never slows them.

For example, in a chain of two chips with IDs 1 and 2, chip 1 has CHAIN = 0x0201 (ID 1, downstream
set) and its m_mon drives ``s_chain`` of chip 2, which has CHAIN = 0x0102 (ID 2, upstream set).
For event 7 chip 2 sends the road words of both chips for tag 7, each packet whole and each chip's
packets in their own order, and then one end-event word with tag 7 whose count is the number of
road words of both chips.

Setting
~~~~~~~

CHAIN holds the chip ID, the upstream enable (this chip takes ``s_chain``) and the downstream bit
(this chip feeds another). CHAIN can be written at any time. A CTRL write that sets run while run
is clear copies CHAIN into the active setting (CHAIN_STATUS[9:0]), and every event that starts
after that write carries the active setting to the end of its merge. So a CHAIN write while
running changes nothing until run is cleared and set again. The port reset clears CHAIN and the
active setting.

Every local road word carries the chip ID of its event's setting, also with both enables clear.
With the upstream enable or the downstream bit set, the chip sends a monitor end-event word for
every event, also when the event's monitor enable is clear, because the next chip aligns on it.
The monitor enable then governs only the local road and bitmap words. With both clear, the chip
sends m_mon as a chip on its own (see `Monitor stream`_), and ``s_chain`` words are accepted,
dropped and counted in CHAIN_IDLE_DROPS.

Upstream items and frames
~~~~~~~~~~~~~~~~~~~~~~~~~

A word on ``s_chain`` is good when its parity is even (the XOR of its 32 bits is 0) and its kind
(bits [31:30]) is 0, 1 or 2. The upstream words are grouped into items:

* a packet is a good road word with bitmap-follows clear, or a good road word with bitmap-follows
  set followed by a good bitmap word with the same tag,
* an end word is any word with ``s_chain_tlast`` set. It is good when it is a good word of kind 2,
  and only the fields of a good end word are ever used.

Everything else is a form fault and is dropped: a bad word without tlast, a word of kind 2 without
tlast, a bitmap word that does not complete a packet, a road word with bitmap-follows set that is
not followed by a good bitmap word of its tag (the road word is dropped with the word that broke
the packet, unless that word has tlast, which then ends the frame as above). A packet is taken by
the merge only when it is whole, so a bad word never leaves and a packet is never split.

A frame is the items of one upstream event. It ends at an end word, or it is cut when a packet
arrives whose tag differs from the tag of the frame's earlier packets, and that packet begins the
next frame. The tag of a frame is the tag of its first packet, or of its end word when it has no
packet. A good end word whose tag differs from the tag of the frame's packets, or a bad end word,
ends the frame without giving its fields. A bad end word of a frame with no packet has no tag, so
it ends the upstream side of the event being merged. A cut frame has no end word.

Tags are compared modulo 256 against the tag t of the local event being merged: an upstream tag u
is equal, ahead when (u - t) mod 256 is 1 to 127, and behind when it is 128 to 255.

Merge
~~~~~

The merged stream follows the local event sequence. For the local event with tag t, the merge
forwards every local packet of t and every packet of the upstream frame with tag t, one word per
cycle. Each source keeps its own order and packets stay whole, and the interleaving of packets
between the two sources is free. When both sources have ended event t, one merged end-event word
leaves with tlast:

.. list-table:: Merged end-event word
   :header-rows: 1

   * - Bits
     - Field
   * - [7:0]
     - t
   * - [20:8]
     - road words forwarded from both sources for t, saturating at 0x1FFF
   * - [21]
     - flushed, local OR upstream
   * - [22]
     - error, local OR upstream
   * - [23]
     - chain error, upstream chain error OR any of bits [28:24]
   * - [28:24]
     - chain faults that this chip found in the event (see `Chain faults`_)

The upstream end word contributes its flushed, error and chain-error bits only when it is good and
ends the frame of tag t. The upstream side of t has ended when its frame of tag t ended, when it
was found missing, or when the timeout closed it.

A chip with the upstream enable clear in the event's setting merges nothing, and its merged
end-event word is the local one: local count, flushed and error, and bits [28:23] clear.

Chain faults
~~~~~~~~~~~~

Each fault kind sets its bit in the merged end-event word of the event being merged when it is
found, a sticky flag, and through IRQ_MASK and FREEZE_MASK the interrupt and the spy freeze. Chain
faults never go into the m_track end-event word, which can leave before the merge has seen the
upstream event, but the sticky flags show in its sticky field as every sticky flag does.

.. list-table::
   :header-rows: 1
   :widths: 8 8 16 68

   * - Bit
     - Sticky
     - Name
     - Found when
   * - 24
     - 20
     - CHAIN_FORM
     - an upstream word of the frame being merged, or of a frame dropped while t is merged, has a
       form fault (bad parity, bad kind, broken packet, bad end word)
   * - 25
     - 21
     - CHAIN_TAG
     - the upstream frame of t is missing (an item ahead of t arrives first), a frame behind t is
       dropped, the frame of t is cut, or its good end word has another tag
   * - 26
     - 22
     - CHAIN_TIMEOUT
     - the timeout closed the upstream side of t
   * - 27
     - 23
     - CHAIN_COUNT
     - the good end word of the frame of t has a count other than 0x1FFF that differs from the
       number of upstream road words forwarded for t
   * - 28
     - 24
     - CHAIN_LOST
     - t was closed at once because the upstream was marked lost

The count check compares with the road words that were forwarded, so a packet dropped for a form
fault gives CHAIN_COUNT as well. The count is of words sent, so a flushed upstream end word is
checked in the same way.

Tags, timeout and the lost upstream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame behind t is dropped whole, up to the end of the frame. A frame ahead of t means that the
upstream event t is missing: the upstream side of t ends, and the frame waits for its own local
event.

Once the local end-event word of t has reached the merge, a timeout counter runs in every cycle in
which the upstream side of t has not ended and the merge has no upstream item to take, and it
restarts at 0 whenever ``s_chain`` accepts a word. When the counter, counting the current cycle, reaches or passes
CHAIN_TIMEOUT (cycles, 0 disables it), the upstream side of t is closed with CHAIN_TIMEOUT and the upstream is marked lost
(CHAIN_STATUS[16]). While it is marked lost, a local event closes as soon as its local end-event
word reaches the merge with no upstream item of its tag to take, with CHAIN_LOST, so a lost
upstream costs nothing in rate. Behind frames are still dropped while the upstream is lost, without
CHAIN_TAG, since they are the late words of the events that were closed. The mark clears when the
merge meets an upstream item of tag t or ahead of it. An item of tag t is merged as usual, and an
item ahead of t closes t with CHAIN_LOST (not CHAIN_TAG) and waits for its own local event, which
then merges as usual.
Late words of a closed tag are behind, so they are dropped.

Joining
~~~~~~~

After a CTRL write that sets run, after a flush and after the port reset, the merge is joining
(CHAIN_STATUS[17] clear) until it takes an item of a frame whose tag equals that of the local event
being merged. While joining, CHAIN_TAG is never found, so frames behind t are dropped and missing upstream
events close without it. Form faults, timeouts and the lost state are flagged as usual.

The upstream side is idle while the local event at the merge has the upstream enable clear in its
setting, and while no local event is at the merge, in its local queue or in the datapath and either
run is clear or the active setting has the upstream enable clear. While it is idle, the upstream
queue is emptied and every word accepted on ``s_chain`` is dropped and counted in
CHAIN_IDLE_DROPS, so a stopped chip never stalls its upstream. Words that were already queued when
it became idle are dropped and counted in CHAIN_DROPPED. A write-side bit, cleared only by the port reset, records
whether an upstream frame is open on ``s_chain`` (a word without tlast has been accepted since the
last tlast). After a flush, the words up to and including the next tlast of a frame that was open
at the flush are dropped and counted in CHAIN_DROPPED without a flag, and the following frames are
joined as above. A local event is at the merge from the cycle its first word reaches the head of
the local queue until its merged end-event word has left the merge.

Flow control and capacity
~~~~~~~~~~~~~~~~~~~~~~~~~

``s_chain_tready`` is low while ``rst_n`` is low, while a flush is busy (STATUS[2]) from the cycle
in which it takes effect, and while the upstream queue is full, and high otherwise. The local monitor words wait in a local queue of 2,048
words in front of the merge, so a merge that waits for its upstream does not stall the road path
until that queue is full. Beyond that the road path stalls, as it does for a stalled m_mon sink,
and no word is ever lost. CHAIN_LEVEL reports the largest occupancy of both queues.

The last link of a chain carries one word per cycle at most. At the rate case (900 cycles between
events on average) the words of one event on the last link of a chain of n chips, n x (R x w + 1)
with R roads per chip and event and w = 2 with bitmaps or 1 without, must stay at or below 516,
which is 57% of the link. Within that budget the latency target holds and neither ``s_hit`` nor
``s_chain`` drops tready. The rate case has R = 128, so it allows a chain of two chips with
bitmaps or four without. A chain of eight chips without bitmaps needs R at most 63.

Flush, run and reset
~~~~~~~~~~~~~~~~~~~~

A flush empties both queues and resets the merge. A merged frame that has sent a word but not its
end-event word is closed on m_mon by an end-event word with tag t, the count of road words sent in
the frame, flushed set and every other field 0, as under `Flush`_. The flush clears the lost mark
and starts joining. Run cleared with an event in flight does not stop its merge.

The port reset empties both queues, clears the write-side bit, the lost mark and joining, and
returns CHAIN, CHAIN_TIMEOUT, the active setting and CHAIN_LEVEL to their reset values. After it,
run is clear, so a word accepted on ``s_chain`` in the first cycle after the reset is dropped and
counted in CHAIN_IDLE_DROPS.

Chain registers
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 10 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x040
     - CHAIN
     - RW
     - 0
     - [3:0] chip ID, [8] upstream enable, [9] downstream
   * - 0x044
     - CHAIN_TIMEOUT
     - RW
     - 4096
     - [19:0] timeout in cycles, 0 disables
   * - 0x048
     - CHAIN_STATUS
     - RO
     - 0
     - [9:0] active setting in the CHAIN layout, [16] upstream lost, [17] joined, [18] upstream
       frame open (the write-side bit)
   * - 0x04C
     - CHAIN_LEVEL
     - RO
     - 0
     - [15:0] largest local queue occupancy, [31:16] largest upstream queue occupancy, both since
       the port reset or the last counter clear

CHAIN_TIMEOUT is used as it stands in each cycle.

Spy buffers
-----------

The spy keeps one circular buffer per tap, with a depth set by a build parameter (256 entries in
every shipped build).

.. list-table::
   :header-rows: 1

   * - Tap
     - Source
     - Entry words (SPY_ADDR[19:16])
   * - 0 to 7
     - layer 0 to 7, every word popped by the ingress
     - 0: tdata, 1: [7:0] tag, [8] tlast
   * - 8
     - every word accepted on m_mon
     - 0: tdata, 1: [8] tlast
   * - 9
     - every word accepted on m_track
     - 0 to 7: tdata[32w+31:32w], 8: [8] tlast
   * - 10
     - every word accepted on ``s_chain``, before any check
     - 0: tdata, 1: [8] tlast

Every tap records from the port reset on, one entry per word, and all taps can record in the same
cycle, so the spy never stalls the datapath. An entry is written at the next write position, which
then advances by one modulo the depth, and the buffer has wrapped once the position has come back
to 0. The oldest entry of a wrapped buffer is at the next write position, and a buffer that has
not wrapped holds valid entries below that position only.

All buffers freeze together when the end-event word (tlast and type bit set) of the first event
with a flag in FREEZE_MASK is accepted on m_track. Bits 0 to 12 of FREEZE_MASK take effect, as they
stand in the cycle the word is accepted. That end-event word is the last entry of tap 9, and words
accepted on other taps in the same cycle are still recorded. Later words do not change a frozen
buffer. The event whose end-event word froze the buffers is the failing event.

The buffers also freeze when a merged end-event word is accepted on m_mon whose chain fault bits
[28:24] meet FREEZE_MASK[24:20] (bit 24 + c of the word against mask bit 20 + c). That word is
then the last entry of tap 8, and its event is the failing event. When m_track and m_mon freeze
the buffers in the same cycle, the m_track word names the failing event.

In a layer tap (0 to 7) every word belongs to the event that was current when the ingress popped
it, and it is named by that event's tag E, whatever the word's own tag. A word popped while no
event is current belongs to the event named by its own tag. An event begins at the first word of
the tap whose event differs from that of the word before, or at the first word recorded since the
port reset or a release. So the words of an event that were dropped as bad, behind or late, and
the words of an event whose tlast was lost, are found with that event. For example, with E = 10 on
layer 3, the words tag 10, tag 10, tag 74 (dropped as a bad tag) and tag 10 with tlast form one
event named 10 that begins at the first of them.

On m_mon, ``s_chain`` and m_track an event begins at a word that follows a word with tlast, or at
the first word recorded since the port reset or a release. It is named by the tag of that word:
bits [20:13] of a road or bitmap word and bits [7:0] of an end-event word on m_mon and ``s_chain``
(as received, whatever its parity), and the track or end-event tag on m_track. Each tap keeps the tags and start positions of the last 16 events
that began in it, so software can find the failing event.

SPY_STATUS[31:16] gives the start position of the newest kept event with the failing tag in the
selected tap. SPY_STATUS[1] is set when that start has already been overwritten, that is, when the
tap has written the depth or more entries after it (with a depth of 256, the first word survives
255 later words and the 256th overwrites it). SPY_STATUS[2] is set when no kept event of the
tap has the failing tag, for example on m_mon with the monitor disabled, or on a layer that has
begun 16 later events. SPY_STATUS[1] and [31:16] then read 0. For example, with a depth of 256, a
failing event whose first m_track word went to position 250 and which had 300 more words up to
and including its end-event word reads SPY_STATUS[31:16] = 250 with SPY_STATUS[1] set, and
SPY_CTRL[31:16] = (250 + 301) mod 256 = 39.

STATUS[5] and all of SPY_STATUS are set together in the fourth cycle after the freezing end-event
word was accepted, so a read in between still sees a recording spy. While the spy is not frozen,
SPY_STATUS reads 0. SPY_CTRL[9] and [31:16] count a word from the third cycle after it was
accepted, and a change of tap select reaches them and SPY_STATUS one cycle after SPY_CTRL[3:0]
changes.

Writing SPY_CTRL[8] = 1 releases the freeze, and restarts the buffers in the same way when the spy
is recording. The release takes effect in the cycle in which the write response is raised. Every tap
restarts at position 0 with wrapped clear and no kept events. The words accepted in that cycle are
not recorded, so the first word accepted after it goes to position 0. A read accepted up to and
including that cycle still sees the spy as it was, and a later read sees it released, with
STATUS[5], SPY_STATUS, SPY_CTRL[9] and [31:16] and SPY_DATA at 0. A release in the cycle in which a
freezing end-event word is accepted wins, and that event does not freeze the buffers. A flush does
not change the spy, so a frozen spy stays frozen and a recording spy records the words that close
flushed frames. The port reset returns the spy to recording from position 0 with nothing kept, and
RAM contents are undefined until written.

SPY_DATA returns the addressed word of the selected tap while the spy is frozen, and 0 while it is
recording. It also reads 0 for tap selects 11 to 15, for a position at or above the depth, for a
word that the entry does not have (word 2 of tap 0, for example), and for an entry that has not
been written since the port reset or the last release. Its read takes a few cycles longer than
other registers. A read of SPY_DATA returns the word exactly when a read of STATUS[5] accepted in
the same cycle would show the spy frozen.

.. list-table:: Spy registers
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - SPY_CTRL
     - [3:0]
     - tap select
   * - SPY_CTRL
     - [8]
     - release, write 1 to release the freeze and restart recording, reads 0
   * - SPY_CTRL
     - [9]
     - read only, the selected buffer has wrapped
   * - SPY_CTRL
     - [31:16]
     - read only, next write position of the selected buffer
   * - SPY_STATUS
     - [0]
     - frozen
   * - SPY_STATUS
     - [1]
     - failing event overwritten in the selected tap
   * - SPY_STATUS
     - [2]
     - failing event not found in the selected tap
   * - SPY_STATUS
     - [15:8]
     - tag of the failing event
   * - SPY_STATUS
     - [31:16]
     - position of the failing event's first word in the selected tap
   * - SPY_ADDR
     - [15:0]
     - entry position
   * - SPY_ADDR
     - [19:16]
     - word within the entry
   * - SPY_DATA
     - [31:0]
     - the addressed word of the selected tap

With tap select 11 to 15, SPY_CTRL[9] and [31:16] and SPY_STATUS[2:1] and [31:16] read 0, while
SPY_STATUS[0] and [15:8] still show the freeze.

Flush
-----

Writing CTRL[1] = 1 starts a flush. Every event in flight is discarded: the input FIFOs are
emptied, internal resources are freed and the pipelines are cleared. Configuration, mode sets
(including a pending commit), the generation counter, tables, STICKY and the counters are kept.
``s_hit_tready`` is low while the flush is busy.

The m_track and m_mon output stages are not reset. A valid beat is held until it is accepted. A
frame that has sent at least one word but not its end-event word is closed by an end-event word:

* on m_track, with the tag and generation of the cut event, flags FLUSHED only, counts 0 and the
  sticky field as usual,
* on m_mon, with the tag, the number of road words sent, flushed set and every other field 0
  but parity.

``s_chain_tready`` is low while the flush is busy, and the merge is reset as under `Flush, run and
reset`_.

STATUS[2] clears when both ports are closed and a self-test that the flush aborted has ended
(see `Flush and run`_). Afterwards the layers join again, the expected tag is taken from the next
event, and events restart as after the port reset.

The flush takes effect in the cycle in which the write response of the CTRL write is raised (see
`Registers`_), and ``s_hit_tready`` is low from that cycle on while the flush is busy. Words that
a layer in push mode accepted before that cycle are pushed and then emptied with the FIFOs, so they
are counted in no event. How far the pipelines have carried the events in flight by then is not
specified, so the point at which the output streams are cut is not either. On each port the words
accepted after the write are the next words that the events in flight would have sent, in order,
up to some point, followed by the closing word where that leaves a frame open. For
example, if m_track has sent two tracks of event 7 when the write is accepted, it may go on to send
the rest of event 7 and part of event 8 before its closing word (tag 8), or send the closing word
(tag 7) at once. Either port may be cut inside a different event from the other, and an event cut
before it sent anything on m_track gives no end-event word.

Late words of a layer closed by the timeout that were dropped while no event was current are
counted in the next event started (see `Timeout`_). A flush before that event starts clears that
count, and those words are then counted in no event.

Interrupt
---------

``irq`` is STICKY & IRQ_MASK nonzero, registered, so it rises and falls one cycle after the AND
changes (after an end-event word sets a flag, a W1C of STICKY or an IRQ_MASK write).

Port reset
----------

While ``rst_n`` is low, every ``s_`` port holds tready low, every ``m_`` port holds tvalid low, and the
AXI4-Lite slave holds awready, wready, arready, bvalid and rvalid low. Every register, counter,
mode set and generation returns to its reset value, pattern enables and module-table valid bits are
cleared, an open load packet is abandoned, and the spy, check-pattern and the self-test return to
their reset state. One clock edge with ``rst_n`` sampled low is enough for all of this. Every port
but s_load may accept a transfer at the first clock edge at which ``rst_n`` is sampled high, and
s_load waits for the copy walk below. From then on every tvalid, tready, tlast, AXI4-Lite valid
and ready and ``irq`` is 0 or 1 in every cycle, also when the block starts from unknown flop and
RAM contents.

Copy walk
~~~~~~~~~

The port reset clears the pattern enables but not the pattern copy, which is a RAM. So that the
bank and the copy agree from the port reset on, the block writes zeros over the copy after every
port reset, one address per cycle from 0 to N - 1 (N as under `Bank self-test`_), beginning at the
first clock edge at which ``rst_n`` is sampled high. STATUS[6] is set from the port reset on and
clears when the walk has ended, which is at least N and at most N + 4 cycles after that edge
(4,096 cycles in the full build and 512 in the one-bank build). While it is set,
``s_load_tready`` is low and every check-pattern and self-test start is refused. Events are not
held, because every pattern stays disabled until a load, so no road can fire. A flush does not
affect the walk, and a port reset during it starts it again from address 0. A pattern written with
all zeros is disabled in the bank and zero in the copy, so the two keep agreeing after the walk.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - shadow write in the cycle of a COMMIT write
     - cannot happen, the slave takes one write per cycle, and COMMIT copies the shadow words as
       they stand before that write
   * - COMMIT while a commit is pending
     - the new set replaces the pending one with a new generation, and the older set never
       applies
   * - COMMIT in the cycle the ingress applies the pending set
     - the ingress applies the older set, and the new one stays pending
   * - shadow writes during an event
     - only the shadow set changes, never the running event
   * - counter read in a cycle the counter is updated
     - the read returns the value before the update
   * - read of any other register in a cycle the block updates it (CHECK_STATUS, STATUS, STICKY)
     - the read returns the value before the update
   * - counter clear in a cycle a counter is updated
     - the clear wins, and the update is lost. A clear meets the update of an end-event word when
       it takes effect in the cycle after that word is sent, the first cycle in which a read sees
       the update.
   * - read and write of one register in one cycle
     - the read returns the value before the write
   * - SPY_DATA read accepted in the cycle a SPY_ADDR or SPY_CTRL write takes effect
     - the read takes the address and tap select of the cycle after it is accepted, so it
       returns the word at the new address
   * - CHECK_RESULT read in the cycle an address finds the result FIFO full
     - the address is counted, not stored, and sets CHECK_OVF, and the read pops the oldest
       address
   * - W1C write to STICKY in the cycle a flag is set
     - the new flag stays set (set wins, bit by bit). The W1C write meets a flag of an end-event
       word when it takes effect in the cycle after that word is sent, the first cycle in which a
       read sees the flag.
   * - load while run is set or the datapath is not idle
     - ``s_load_tready`` stays low until run is clear and the datapath idle, also inside a packet
       that has already started
   * - run set while a load packet is open
     - s_load stalls until run is clear and the datapath idle again, then the packet goes on
   * - check-pattern start while running, not idle, with a packet open, a check or self-test busy
       or the copy walk running
     - refused (CHECK_STATUS[18]), nothing else changes, not even the mask, and a self-test in
       progress goes on
   * - check word or mask write while a check is busy
     - stored, and the running check keeps the values of its start
   * - CHECK_RESULT read while a check is busy
     - returns and pops the oldest address stored so far, or 0
   * - load while check-pattern is busy
     - ``s_load_tready`` stays low until the check ends
   * - load packet beginning while the self-test is busy
     - the header is not accepted, because ``s_load_tready`` is low. The packet begins once busy
       has cleared and the conditions under `Loading`_ hold, so after an abort by run it waits
       until run is clear and the datapath idle again
   * - load packet beginning while the copy walk runs
     - the header is not accepted until STATUS[6] has cleared
   * - flush during a load
     - the load is not affected, and ``s_load_tready`` is low while the flush is busy
   * - flush write while a flush is busy
     - no further effect
   * - COMMIT during a flush
     - taken as usual, and the pending set survives the flush
   * - flush while check-pattern is busy
     - the check ends with done clear, see `Check-pattern`_
   * - spy release in the cycle a freeze is triggered
     - the release wins, and that event does not freeze the buffers
   * - self-test start in the cycle of a CTRL or COMMIT write
     - cannot happen, the slave takes one write per cycle. A start that takes effect after a CTRL
       write that set run or started a flush is judged on the state after that write and is
       refused. A COMMIT before or during the self-test is taken as usual and stays pending until
       an event starts, because the checks use no mode set.
   * - CTRL write that sets run or starts a flush, in the cycle after an accepted start took
       effect
     - the self-test is aborted before any check finishes, with no record and a count of 0
   * - flush or run set while the self-test reads copy words before its first check is issued
     - aborted with no record. The current address is the first address whose copy word was not
       yet found to be zero.
   * - flush or run set while a check is being issued into the bank
     - that check, and an earlier one still reading out, are discarded with no record. The current
       address is the oldest of them.
   * - flush or run set while a check reads out
     - the check is discarded, and the records it would have given are neither kept nor counted.
       A later check already issued into the other context is discarded too.
   * - flush or run set after a check has read out, while the copy words of the addresses it
       fired are read and compared
     - the check is discarded as above
   * - flush or run set in the cycle the last check of the range finishes
     - the check is kept, the run ends with done and pass as usual, and aborted stays clear
   * - flush or run set after done, or while no self-test has been started
     - no effect on the self-test registers
   * - flush and run set by one CTRL write (0x3)
     - one abort, and the flush goes on as under `Flush`_
   * - flush write while a flush is aborting the self-test
     - no further effect. The flush is done only when busy has cleared and the ports are closed.
   * - SELFTEST_RECORD read in the cycle a check finishes
     - the read returns the FIFO as it stood before that cycle, so 0 when it was empty, and the
       new records stay to be read. Otherwise it returns and pops the oldest record.
   * - SELFTEST_RECORD read in the cycle a record is judged to have no room
     - the pop does not make room for it, and the record is lost
   * - record with no room in the record FIFO (16 records)
     - the record is counted, not kept, and sets lost when its check finishes. Every later record
       of the same run is counted only, even when reads have made room.
   * - SELFTEST_RECORD read while the self-test is busy
     - returns and pops the oldest kept record of a finished check, or 0
   * - self-test start while the copy walk runs
     - refused (SELFTEST_STATUS[19]), and done, pass and aborted are cleared
   * - self-test start while check-pattern or the self-test is busy
     - refused, and the running check or self-test goes on. When a running self-test then ends,
       refused stays set beside its done and pass, which belong to the running self-test.
   * - self-test start with a count of 0 or a range that ends past N
     - refused
   * - SELFTEST_CTRL write without the start bit while the self-test is busy
     - the fields are written, and the running self-test keeps the range of its start
   * - W1C write to STICKY[19] in the cycle a check sets it
     - the flag stays set, as for every sticky flag
   * - CHAIN write in the cycle run is set
     - cannot happen, the slave takes one write per cycle. A CHAIN write that takes effect before
       the CTRL write that sets run is taken by it, and a later one waits for the next run set.
   * - CHAIN or CHAIN_TIMEOUT write while events are merged
     - CHAIN changes nothing until the next run set. A new CHAIN_TIMEOUT is used from the next
       cycle, so a value at or below the running count fires the timeout in the next cycle it
       counts.
   * - flush in the cycle a timeout fires
     - the flush wins. The timeout sets no fault and no lost mark, and an open merged frame is
       closed as flushed.
   * - ``s_chain`` word accepted in the cycle the timeout would fire
     - the word restarts the counter, and the timeout does not fire
   * - upstream end word and local end-event word reaching the merge in the same cycle
     - one merged end-event word, the same as in either order
   * - W1C write to a chain flag (STICKY[24:20]) in the cycle it is set
     - the flag stays set, as for every sticky flag
   * - CTRL write that sets run while an event waits in the merge for its upstream
     - the merge goes on and keeps the faults found so far, and joining starts for what follows
   * - ``s_chain`` word in the first cycle after the port reset
     - accepted, dropped and counted in CHAIN_IDLE_DROPS, because run is clear
   * - port reset during anything
     - everything returns to its reset value, an open load packet is abandoned, and the copy walk
       starts again from address 0
