.. ===========================================================================
.. architecture.rst : units, records, memories and reaction stages
.. ===========================================================================

===============================
ussuri-t2t Architecture
===============================

.. sectnum::

Design
======

Eleven units and the two host stream units form one pipeline on one clock.
Every feed byte moves through
the receive units in the cycle after it arrives, the decision path is a fixed
pipeline, and only the scheduler's order queues can hold an order back. The
build (quote or spread) is selected by the include directory named in the
file list (``rtl/quote.f`` or ``rtl/spread.f``), which holds ``ut_build.vh``
with every count. The records between units, the table layouts and the
register map are localparams of ``rtl/include/ut_defs.vh``.

Units
=====

The units and their instances are listed below.

========= =============================== ====================================================
Unit      Instances                       Job
========= =============================== ====================================================
ut_rxmac  one per line port               XGMII-32 receive, preamble strip, CRC-32, verdict
ut_parse  one per line port               VLAN, IPv4, UDP, feed match, host diversion
ut_arb    one per feed                    A/B arbitration, elastic buffers with bypass,
                                          verdict commit, gaps, stale state, dead lines
ut_dec    one per feed                    message framing and field extraction
ut_book   one per feed                    top of book with forwarding, leg mirror (spread)
ut_trg    one per feed                    arm lists, 8-way evaluation, banked slots,
                                          frame verdict scoreboard
ut_risk   one, a gate per strategy        fixed 3-cycle limit checks, risk slots, bucket
ut_sched  one, an arbiter per order port  strategy queues, deficit round robin, throttles,
                                          time-to-live, host frame share
ut_txb    one per line port               template and host frames, sequence reservation
                                          and rollback, checksums, FCS, abort, late fail
ut_host   one                             AXI4-Lite, firewall, staging, configuration bus,
                                          counters, event master and rings
ut_time   one                             nanosecond clock, cycle stamp, histograms
========= =============================== ====================================================

The host frame streams have two units of their own beside ut_host, one
instance each. ut_host_rx stores the host-path frames of every port and
forwards them to ``m_axis`` after their verdicts, and ut_host_tx takes frames
from ``s_axis`` and hands each to the transmit unit of its port. The shared
blocks are ``ut_ram_1p``, ``ut_ram_1r1w``, ``ut_fifo``,
``ut_rst_sync``, ``ut_crc32`` (four bytes a cycle) and ``ut_csum``
(ones-complement sum of two 16-bit words).

Records between units
=====================

Every record is a packed vector with its fields at the ``_LSB`` positions of
``ut_defs.vh``. Its valid signal, and a ready signal where there is one,
travel beside it. The records are listed below.

============================ ========== ====================================== ==============
From, to                     Record     Content                                Flow control
============================ ========== ====================================== ==============
rxmac to parse               BT         4 bytes, lane enables, start, end, tag none
parse to arb                 BT         payload bytes of a feed frame          none
rxmac to parse, parse out    VD         frame tag and verdict                  none
arb to dec                   AD         message bytes, packet start and end,   valid, ready
                                        sequence number, count, skip count,    (ready low
                                        deciding port and tag, settled flag,   only after
                                        arrival stamp                          reset)
dec to book, trg             MH         message ID, type, sequence, frame,     none
                                        settled flag, age flag, packet start,
                                        stamp
dec to book, trg             IS         instrument strobe                      none
dec to book, trg             FL x 4     completed field with message ID,       none
                                        index, role, value, stamp, book-last
dec to book, trg             ME         message end and its status             none
book to trg                  BE         entry before (BR) and after (BM) the   none
                                        message
trg to risk                  ORD        order request                          one per
                                                                               strategy
risk to sched                ORD        passed order                           none
risk, sched to host          RJ         reject with reason                     none
sched to txb                 GR         one frame to send                      txb ready,
                                                                               held until
                                                                               taken
txb, sched to risk           REL        exposure release                       queued; valid,
                                                                               ready from
                                                                               sched
txb to host, time            STX        session transmit record                none
arb, txb to host             EV         gap, stale, dead and late-fail events  none
parse to every order holder  VD         verdict bus, registered once           none
sched to risk                credit     one pulse per freed queue entry        none
sched to host                grant      one pulse per frame granted on a       none
                                        session
host to txb                  stream     host frame of one port                 valid, ready
parse to host                BT         host-path frame bytes                  none
host to units                CFG        table operation                        request,
                                                                               acknowledge
============================ ========== ====================================== ==============

The decoder hands each message over in records of its own, tagged with a
3-bit message ID. Up to four fields complete in one cycle, and fields of two
messages never share a lane. A message ID is reused only after the message's
end record, so the book and the triggers keep per-message state indexed by
it.

The book and the arm lists take one instrument strobe a cycle, but one beat
can complete the instruments of the current message and the next. The
decoder therefore sends the current message's strobe from its first stage, a
cycle early, whenever that message's type came in an earlier beat and the
second stage sends no strobe in the same cycle. The first stage assembles the
value from the instrument's width, byte order and sign, which the type table
hands over with the instrument's end when the type byte arrives. Messages are
at least four bytes long, so n beats complete at most n + 1 instruments, and
the first of n + 1 always has its type in an earlier beat. Sending early
whenever the slot is free thus keeps every strobe on time, and the decoder
never stalls the arbiter. A stall would take the packet off the bypass and
add the buffer latency to the rest of it.

Frame verdicts reach the order holders as a bus of one verdict per port and
cycle, registered once at the top level. The trigger unit looks up the state
of the deciding frame in its scoreboard when it creates an order, and every
later holder (trigger stages, risk gates, scheduler queues, transmit unit)
compares the pending frames it holds with the bus in every cycle. An order
stops comparing once it knows its verdict, so a reused tag never reaches it.
A table of verdicts read at every stage would need a 256-entry read port per
holder, which the bus avoids.

The scoreboard entry of a tag is cleared by the next Start with that tag on
its port, which is the 256th later frame. A packet can wait in an elastic
buffer for longer than that, so every AD beat carries a settled flag, set
when its frame's verdict was known good before the beat left the arbiter.
The decoder copies the flag of the beat with the type byte into the MH
record, and the trigger unit keeps it with the message's port and tag. A
settled message is taken as known good in the register that holds the
scoreboard result, and its tag's entry is not read. Only a message that left
the arbiter before its frame's verdict is looked up, and it reaches the
trigger unit within about a hundred cycles of its frame's end, long before
its port can reuse the tag. The flag selects in front of that register,
which adds one gate after the lookup and no pipeline stage.

The arbiter sets the flag in three ways. A packet whose verdict was known
when it was decided has the flag in its action entry. A packet decided
before its verdict and queued behind earlier packets takes its verdict from
a one-bit queue beside the order queue, written when the verdict reaches the
arbiter and read at the grant. At most one decided packet waits for its
verdict, so that queue is in decision order. The packet at the output sets
the flag from the beat after its verdict arrives good.

A leg mirror entry holds its bid and ask price and the 16-bit serial of the
frame that last wrote it. Each book counts its decoded frames at the first
message of every packet and reports the serial, port and tag of its last
decoded frame, with the settled flag of its first message, to the other
feed's trigger unit. That unit takes a settled frame as good. For any other
frame it looks up the verdict in its scoreboard once, in the cycle the frame
is reported, and then takes it from the verdict bus, so a later frame with
the same port and tag cannot change it. An entry that holds the reported
serial depends on that frame, and any other entry depends on no frame. The serial compare is one 16-bit
equality between the leg mirror's read register and the reported serial
register of the other feed's book, and its result is registered in the
ways' context registers with the leg terms.

Every timestamp inside the block is a 16-bit cycle stamp. The event master
converts a stamp into nanoseconds when it writes a record, from the clock's
value and increment at that time, so that no 64-bit time travels with an
order. Because a stamp of 0 is a valid cycle, the session transmit record
carries a flag that the frame had a Start, and a frame without one gets a
transmit stamp of 0.

The configuration bus carries one request at a time from the host. The host
holds the request until the addressed unit acknowledges it for one cycle with
its error flag and read data. Every unit serves the bus only in cycles where
its datapath leaves the RAM port free.

A/B arbiter
===========

The arbiter decides each packet from its sequence number S and count C, in
the cycle after both header fields have arrived. It never commits the
decoder input to a line at the Start character. Two packets that start
close together on the two lines can be a first arrival and a duplicate in
either order (the line that lost a packet, for example, still leads with the
next one), and only S and C tell them apart. The layout puts both fields at
least four bytes ahead of the first message byte, so the decision is ready
by the cycle in which that byte reaches the arbiter.

Each line parses its own header, writes only beats that hold message bytes
or end the packet into its elastic buffer, and clears the byte enables of
header lanes. The decoder therefore does no header work, takes S and C from
the first beat and needs no cancel for a duplicate, which never reaches it.

A packet that holds H is bypassed when the decoder input is idle and ready,
the order queue of waiting packets is empty and its line has written no beat
of it. Its first message beat may arrive in the cycle of the decision and is
then loaded at once. The decoder takes a beat in every cycle, so a bypassed
packet passes whole with no added delay and the bypass has no way back into
the buffer. Any other packet that holds H is queued, in decision order,
and read from its buffer. One head is decided a cycle. Heads that hold H
are decided before duplicates and drops, so a duplicate on one line never
delays a first arrival on the other, and line A goes first between two
heads that hold H. Only drops are decided while a decoded packet waits for
its verdict.

For timing, the two lines' sequence compares run in parallel, and the
test that a line is quiet (reader at the packet start, nothing written)
runs beside them. The hold-first selection adds one select after the
compares, and no compare of two sequence numbers is placed after another.

A packet that has ended frees its buffer words when the reader passes its
end. Once the reader has reached the packet still arriving, its words are
freed as the reader takes them, or as they are written when the packet
passes on the bypass or is skipped, so a packet on the bypass never
outgrows the buffer. A packet is admitted only with room for ``PKT_WORDS``
words, which is the buffer-full rule and no limit on its length. A packet
that fills the last free word while it waits is lost. Its line writes that
beat as its end and drops the rest of the frame. A held copy then takes a
bad verdict in the line, and its own verdict only raises the line position.
A decoded copy keeps its own verdict, flagged as lost, so ``ut_arb``
reports its range with cause 4 on a good verdict and rolls it back on a bad
one.

The cases that stay on the bypass, and the ones that do not, are listed in
the A/B arbitration section of the interface specification. The arbiter
unit test covers every bypass case in both builds and checks that each
message beat of a first arrival leaves one cycle after it arrives.

The buffer depth, room kept at a packet start, packet and order queue
depths and dead distance are parameters of ``ut_arb`` (``EBUF_DEPTH``, ``PKT_WORDS``,
``PKT_DEPTH``, ``ORDER_DEPTH`` and ``DEAD_SHIFT``), which default to the
build's values, so that a layout can elaborate the arbiter with smaller
buffers and queues.

Memories
========

A memory is 1R1W only where a read and a write must happen in one cycle. The
memories per feed or port are listed below.

==================== =============================== ==============================
Memory               Geometry (full size)            Type
==================== =============================== ==============================
Elastic buffer       2 per feed, 1,024 x 126 bits    1P, two beats a word
Decoder type table   32 types x 12 fields per feed   registers
Book                 16,384 x 224 bits per feed      1R1W
Leg mirror (spread)  16,384 x 81 bits per feed       1R1W
Arm list             16,384 x 95 bits per feed       1P, datapath read priority
Trigger slots        8 ways x 512 x 572 bits         1P each, datapath read priority
Risk slots           4 x 1,024/S x 64 bits per       1R1W, a bank per write port
                     strategy                        and a copy per read port
Templates            16 KiB per order port           1P, transmit read priority
Host frame buffer    128 bytes per line port         registers
Host receive buffer  2 frames of 2 KiB per port      1R1W
Reaction histograms  32 bins x 32 bits per strategy  1R1W
Host counters        17S + 5P + 7F x 32 bits         1R1W, one flush a cycle
==================== =============================== ==============================

The decoder's type and field counts are parameters of ``ut_dec``
(``TYPE_COUNT`` and ``FIELD_COUNT``). They default to the 32 types and 12
fields of both builds, and every width of the decoder that depends on them is
derived from them. A layout can elaborate the decoder with fewer types or
fields. The register map keeps its addresses in that case, a ``TYPE`` index
from the reduced count up to 31 ends its command with ``ERROR`` as an index
out of range does, and the descriptors of the missing fields are ignored. The
MH type and the FL field index keep their widths, with the unused upper bits
zero.

The risk unit's strategy, slot and way counts are parameters of ``ut_risk``
(``STRAT_COUNT``, ``SLOT_COUNT`` and ``WAY_COUNT``) that default to the
build's, and a layout can elaborate it with fewer strategies, each of which
keeps an equal share of the slots.

The scheduler's strategy, order port, session and verdict port counts are
parameters of ``ut_sched`` (``STRAT_COUNT``, ``ORDER_PORT_COUNT``,
``SESSION_COUNT`` and ``PORT_COUNT``), which default to the build's counts and
can be reduced for a layout as long as every order port keeps two sessions or
more.

The transmit unit's session count and late-fail list depth are parameters of
``ut_txb`` (``SESSION_COUNT`` and ``FAIL_ENTRIES``), which default to the
build's sessions and 32 entries and can be reduced for a layout in the same
way.

The counts of the trigger unit are parameters of ``ut_trg`` in the same way
(``WAY_COUNT``, ``STRAT_COUNT``, ``ROW_COUNT``, ``INSTR_COUNT``,
``FIELD_COUNT``, ``TERM_COUNT``, ``ID_COUNT`` and ``TAG_COUNT``), which
default to the counts of the build, and a layout that reduces them gets a unit
that refuses configuration of the ways, rows and instruments left out, while
message identifiers and frame tags beyond the reduced counts share entries.

Host counters
=============

The strategy, port and feed counters are words of one 1R1W RAM. Each counter
also has a pending count in flip-flops, which takes its increments every
cycle. In every cycle one counter is flushed. Its pending count is taken and
restarted, its word is read, and in the next cycle the sum is written back.
A host read of a counter takes the flush of that cycle and returns the sum.
Otherwise a sweep flushes the counters in turn. A host read takes at most one
cycle in three, so each of the N counters is flushed within 3N/2 cycles
(489 in the spread build). Each pending count is sized for that many cycles
of its own counter's largest increment, so in the spread build a count that
takes 4 a cycle has 11 bits and ``RING_DROP``, at the 19 drops a cycle it can
take, has 14.
``EXTRA`` and ``LEG_MISS`` take up to 8 ways a cycle from each feed. Each
trigger unit sends its per-strategy way counts from flops, and the counter
block adds the feeds, so their pending counts are sized for 8 a cycle in the
quote build and 16 in the spread build. A flush of the word written in the
cycle before takes the written value, because the RAM returns the old word.
A counter not written since reset reads as 0, so the RAM needs no clearing
pass.

Event staging
=============

Each strategy stages the records for its ring and offers the event master one
candidate a cycle, its lowest live source in the order below. The candidate
is registered. The master takes it, or the staging drops it and counts it in
``RING_DROP`` when the strategy's ring is full or disabled, so a strategy's
ring never holds back another strategy's records. The lowest source is found
by a tree of pairs, five levels for the 28 sources of the spread build.

========================= ======================== ============================
Sources in order          Slots                    Replaced by
========================= ======================== ============================
Gap, stale, dead          one per feed and kind,   a newer event of the slot's
                          shared by strategies     feed and kind
Late-fail, sent, aborted  one per strategy, order  a newer record of the slot's
                          port and kind            kind, strategy and port
Rejects                   one per strategy and     none, a further reject adds
                          reason                   to the waiting record
========================= ======================== ============================

A feed slot keeps a pending bit per strategy, and a new event of the slot
drops the old one for every strategy whose copy is still unwritten. The
sent and aborted slots of one strategy and port carry a bit that marks the
older of the two, which is offered first, so these records reach the ring in
the order in which their frames ended or were aborted. The taken record is
picked by two mux trees, each strategy's order slot from its registered
source and then the taken strategy, as for the rejects.

A record can wait for as long as the event master serves session records
and other strategies, and that has no bound while orders flow. In that time
one strategy can end frames of both kinds on every order port it has used,
because a ``SESSION`` write moves the strategy while its queued orders keep
their port, and a late fail can follow on each port. A smaller store would
have to drop a record that no newer record of its own slot replaces, or hold
the transmit unit and so delay orders. The order slots therefore stay in
flip-flops, one of each kind per strategy and order port, with only the
fields of their records. Their sizes are listed below.

==================== ======= ============== ============== =================
Slot                 Bits    Quote flops    Spread flops   Fields
==================== ======= ============== ============== =================
Late-fail            96      1,536          6,144          message sequence,
                                                           both stamps, TCP
                                                           sequence
Sent                 197     3,152          12,608         as late-fail, and
                                                           client order ID,
                                                           session, price,
                                                           quantity, feed
Aborted              197     3,152          12,608         as sent
Valid and order      4       64             256
Total                        7,904          31,616
==================== ======= ============== ============== =================

The quote build has 16 strategy and port pairs and the spread build 64. Feed
slots keep no stamp, because no frame decides a gap, stale or dead event.

Reject staging
==============

Each strategy stages its waiting reject records in one slot per reason. The
slots stay in flip-flops, because every strategy can reject on each of its
lanes in the same cycle. The reasons that each lane can carry are listed
below, and a slot is wired only to the lanes of its reason, which removes
most of the lane selection. The host checker asserts that no lane carries
any other reason.

==================================== ================
Lane                                 Reasons
==================================== ================
Main risk lane                       1 to 8, 10
Early risk lane (spread build only)  8, 10
Scheduler                            7, 9, 10
==================================== ================

The rejects of one slot in one cycle are taken in lane order while the count
is below 65,535, so a record stops at exactly 65,535 and only the rejects
past it are dropped and counted.

The counts of the host unit are parameters of ``ut_host`` that default to
the build's values (``STRAT_COUNT``, ``SESSION_COUNT``, ``FEED_COUNT``,
``FEED_PORT_COUNT``, ``ORDER_PORT_COUNT``, the staged reasons
``REASON_COUNT`` and the event bursts in flight ``BURST_COUNT``), and a
layout that stages fewer reasons keeps the highest ones.

Session transmit rings
======================

Each session owes its ring one record from the scheduler's grant until the
event master captures the record. The hold is registered from the next
value of every count (grants, captures and the host's tail), so the scheduler
sees it in the first cycle in which it could grant the session again, and a
tail write releases it in the cycle of its write response. A record at the
head of its session's queue therefore always finds room in its ring, and a
full ring never delays another session.

The records of each session wait in a queue of four of their own, which the
capture takes round robin with the other session queues. A session is also
held while its queue and its granted frames without a record would fill the
queue, so a session whose records cannot leave holds only its own grants.

The ring full flags are registers as well, loaded from the next tail, size
and allocation values. The capture pick then only selects between two
precomputed hold outcomes, one for a record that stays queued and one for a
record that leaves and is written, which keeps the pick, the subtract and the
compare out of one cycle.

A record in flight lives in its burst entry, one of the four bursts the event
master can have outstanding. Each session has a park store as deep as the
bursts in flight, which holds for each record the session fields, the ring
slot and phase, and both stamps as converted, about 1,200 flip-flops per
session. An error response moves the record from its burst entry into its
session's park store and sets a keep flag for the session. While the flag is
set, every later response of the session is parked too, whatever its
response, so the head stops at the failed slot and no record of the session
retires out of order. The burst entry is freed at the response as for OKAY,
so a failed session never holds a burst entry or the capture of another
session. Only records in flight are parked, so a park store cannot overflow.

The keep flag clears once the host has cleared ``RING_STATUS`` bit 1 and none
of the session's records is in flight. The parked records are then written
again, oldest first, ahead of new records of every session, and pass through
the address stages again, so a base that the host corrected in the meantime
is used. A parked record leaves its store only when its rewrite returns OKAY.
A rewrite that fails sets the keep flag again, and after the next clear the
session restarts from its oldest unwritten record. The session captures no
new record while its park store holds one, so its ring is written in order.
When a ring is turned off, its parked records are discarded one per cycle
once none of the session's records is in flight, and each one steps the
ring's allocation pointer back. Records captured before an error can still
be in flight behind a parked one, and until they return they hold the
newest slots of the ring, so an earlier discard would hand their slots out
again.

Reaction stages
===============

Reaction is counted from the receive cycle carrying the deciding byte at the
XGMII pins to the transmit cycle carrying the Start character. The stages of
the worst path, where the instrument field is the deciding field, are listed
below. The column gives the cycle in which the result is visible at the next
unit.

===== ========= ===================================================== =======
Stage Unit      Work                                                  Cycle
===== ========= ===================================================== =======
0     pins      deciding byte on ``xgmii_rxd``                        0
1     rxmac     input register, control decode                        1
2     parse     offset tracking, match tag                            2
3     arb       bypass register                                       3
4     dec       lane compaction, message boundary, type lookup        4
5     dec       field match and value, field registered               5
6     book, trg book and arm-list reads                               6
7     book, trg slot and leg reads, entry before the message          7
8     book, trg merge, entry after the message, condition terms       8
9     trg       way select per strategy, price add                    9
10    trg       order request registered                              10
11-13 risk      notional multiply, limit checks, verdict              13
14    sched     grant                                                 14
15    txb       Start character in the output register                15
===== ========= ===================================================== =======

That is 15 cycles against the target of 16, leaving 1 for a transmit PCS gap.
The decoder takes two stages because message framing, type lookup and field
extraction in one stage missed the clock at the slow corner. An instrument
strobe sent early from stage 4 (Records between units) shortens the path to
14 cycles, and no strobe leaves after stage 5. A way whose
last field completes after the slot read is evaluated in the cycle the field
is visible at ``ut_trg``, so its path is stages 1 to 5 and then two trigger
stages, risk, scheduler and transmit, 12 cycles in all. The
figures measured by ``make test-top`` are given in the Sign-off Results
(Reaction).

Decisions taken on the plan
===========================

The points below settle behaviour that the plan left open or that the second
review of the plan found wrong.

* The price band uses the mid of the trigger instrument as the book held it
  before the deciding message, with every earlier message forwarded. The mid
  after the message needs every book field of the message, which for a long
  message arrives after the reaction target has passed.
* A host book write carries the sequence number of its snapshot and is
  refused when the stored entry is newer. A refresh of a stale feed can
  otherwise overwrite a newer market update.
* Each strategy sends the order of the first of its ways to fire on a
  message. Ways evaluate as soon as their own inputs complete, so waiting for
  a lower way that reads later fields would cost the early way its reaction.
* A pending bank switch completes at once on a feed with no packet in
  progress, so a quiet feed never locks a strategy's tables.
* The scheduler charges every order frame as one maximum frame. Its deficit
  accounting then needs no template length, and the fair-sharing targets,
  which count frames, hold for any mix of templates.
* The risk gate rejects an order for a full scheduler queue before it takes
  exposure, from credits that the scheduler returns per freed entry. A
  release for a rejected order, which could overflow under overload, is
  therefore never needed.
* A strategy idle for one maximum frame time (37 cycles since its last grant
  with its queue empty at some cycle in between) holds a full frame of
  credit. Credit earned per visit alone left a weight-1 strategy that had just
  sent behind up to four frames of a weight-4 strategy. Saturating strategies
  are never idle, so their weighted shares are unchanged.
* The transmit unit announces ready two cycles before its gap ends, so the
  registered grant is taken while the last gap word is on the pins and
  back-to-back frames keep the 12-byte minimum. A ready at the end of the gap
  cost two cycles per frame, which pushed an isolated strategy's wait past
  one frame and the gap.
* Credit visits follow the port of a strategy's next queued order, not its
  ``SESSION`` register, so orders queued before a ``SESSION`` write are not
  starved on their port.
