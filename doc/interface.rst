.. ===========================================================================
.. interface.rst : ports, registers, tables and behaviour at the edges
.. ===========================================================================

==================================
ussuri-t2t Interface Specification
==================================

.. sectnum::

Design
======

ussuri-t2t receives market data on 10GBASE-R feed lines, keeps the top of
book of every instrument, evaluates armed triggers on each message and sends
TCP order frames on order ports while the feed packet is still arriving.
Every port and the host interfaces run on one clock of 322.265625 MHz, the
32-bit rate of 10GBASE-R. The host runs the TCP stack of every order session,
while the block owns each session's send sequence number.

Two builds come from one source. Their counts are listed below.

============================== ========= ==========
Count                          quote     spread
============================== ========= ==========
Feeds (A/B line pairs)         1         2
Line ports (feed lines)        2         4
Order ports                    2         4
Line ports in total (P)        4         8
Strategies (S)                 8         16
Sessions                       8         16
Instruments per feed           16,384    16,384
Trigger slots per feed         4,096     4,096
Risk slots in total            1,024     1,024
Templates per order port       128       128
============================== ========= ==========

Line ports are numbered from 0. Feed f uses port 2f for its line A and port
2f+1 for its line B. Order port o is line port 2F+o, where F is the number of
feeds. Session k is carried by order port k/(sessions per order port), so
sessions 0 to 3 use order port 0 in the quote build. Feed ports transmit host
frames only. Order ports receive exchange traffic, which belongs to the host.

Ports
=====

Every signal is synchronous to ``clk``. Vectors of per-port signals hold port
p at bits ``[p*W +: W]``. The top-level ports are listed below.

=================== ===== ============ ==========================================
Signal              Dir   Width        Description
=================== ===== ============ ==========================================
clk                 in    1            322.265625 MHz clock
rst_n               in    1            asynchronous reset, active low
xgmii_rxd           in    32 P         receive data, lane 0 in bits 7:0
xgmii_rxc           in    4 P          receive control flag per lane
xgmii_rx_valid      in    P            PCS valid, low in a gap cycle
xgmii_txd           out   32 P         transmit data
xgmii_txc           out   4 P          transmit control flag per lane
xgmii_tx_ready      in    P            PCS ready, low in a gap cycle
s_axil_aw*          in    see below    AXI4-Lite write address with AWUSER
s_axil_w*           in    32 / 4       AXI4-Lite write data and strobes
s_axil_b*           out   2            AXI4-Lite write response
s_axil_ar*          in    see below    AXI4-Lite read address with ARUSER
s_axil_r*           out   32 / 2       AXI4-Lite read data and response
m_axi_aw*, w*, b*   mixed 128 data     AXI4 write master, event rings
m_axis_t*           out   64 data      AXI4-Stream, frames to the host
s_axis_t*           in    64 data      AXI4-Stream, frames from the host
=================== ===== ============ ==========================================

The AXI4-Lite slave uses ``awaddr`` and ``araddr`` of 21 bits and ``awuser``
and ``aruser`` of 5 bits. The AXI4 master has ``awid`` and ``bid`` of 4 bits,
``awaddr`` of 64 bits, ``awlen``, ``awsize``, ``awburst``, ``wdata`` of 128
bits, ``wstrb`` of 16 bits and ``wlast``. The host receive stream has
``m_axis_tdata`` of 64 bits, ``m_axis_tkeep`` of 8 bits, ``m_axis_tlast`` and
``m_axis_tuser`` of 8 bits. The host transmit stream has ``s_axis_tkeep`` of 8
bits, ``s_axis_tlast`` and ``s_axis_tuser`` of 16 bits. The stream sideband fields are listed below.

============== ======= ==========================================================
Signal         Bits    Field
============== ======= ==========================================================
s_axis_tuser   3:0     session
s_axis_tuser   4       the frame belongs to the session (patched, section 11.4)
s_axis_tuser   5       retransmission (sequence number not patched)
s_axis_tuser   10:8    line port, used when bit 4 is clear
m_axis_tuser   2:0     line port the frame was received on
m_axis_tuser   3       frame verdict, 1 good
============== ======= ==========================================================

The sideband of a stream frame is taken from its first beat. Every beat of a
frame on ``m_axis`` carries the same ``tuser``.

XGMII-32 conventions
--------------------

Lane 0 (bits 7:0) is the first byte on the wire. A set control flag marks the
lane as a control character: Idle 0x07, Start 0xFB, Terminate 0xFD and Error
0xFE. The Start character is always in lane 0 and is followed by six 0x55
bytes and the SFD 0xD5, so byte 0 of the frame (the destination MAC address)
is in lane 0 of the second word after the Start word. On receive, a cycle
with ``xgmii_rx_valid`` low carries nothing and is ignored. On transmit, a word
is taken by the PCS in a cycle with ``xgmii_tx_ready`` high. When it is low the
block presents the same word again in the next cycle, so a frame pauses but is
never broken. A 10GBASE-R PCS at this width gives one gap cycle in 33 in each
direction. Any pattern of ``xgmii_tx_ready`` and ``xgmii_rx_valid`` is
accepted. The rate targets assume the PCS pattern.

Clock and reset
===============

``rst_n`` is asserted asynchronously. Its release is synchronized inside the
block by two flip-flops, so the block leaves reset at the second rising edge
of ``clk`` at which ``rst_n`` is high. From that edge on every port accepts
transfers, so an AXI4-Lite address presented in the cycle that follows it is
accepted in that cycle. While reset is active no port accepts a transfer.
AXI ready outputs are low, ``s_axis_tready`` is low and XGMII receive data is
ignored. Transmit lanes carry Idle.

Reset clears every control register and every queue. Table memories (book,
arm lists, slots, templates, risk slots, reaction histograms) are not cleared and must be loaded by
the host before use. Reset clears the ``FRAME``, ``TYPE`` and ``SESSION``
tables. The registers return to the reset values of the register map.

Each line port has a soft reset bit in ``PORT_RESET``. While the bit is set,
the port's receive side ignores its input and its transmit side sends Idle.
A received frame in progress is ended with a bad verdict. A transmitted frame
in progress is ended at once with an Error character, the session's sequence
number and client order ID are rolled back, the session transmit record is
marked aborted and the order's exposure is released. The bit takes effect in
the cycle after its write is accepted. After the bit is cleared the port
accepts a Start character in any later cycle, and the scheduler may grant the
port again. The transmit unit takes a grant again from the second cycle after
the bit is cleared. A grant taken in the first cycle of a soft reset ends
before its Start character, with an aborted record. A soft reset changes no
register, table or other port.

Receive path
============

Frame checks
------------

Every received frame gets one verdict after its last byte. A frame is bad
when it is shorter than 64 bytes (destination MAC address to FCS), longer
than the port's ``MAX_LEN``, contains an Error character, has a wrong FCS, or
is cut off by a Start or Idle before its Terminate. The FCS is the Ethernet
CRC-32. A frame is also bad when its UDP checksum is non-zero and wrong, or its
IPv4 total length or UDP length does not fit the received bytes.

IPv4 and UDP
------------

A frame whose Ethernet type, after at most one 802.1Q tag (0x8100), is not
0x0800 goes to the host path. An IPv4 header must have version 4, IHL 5, the
MF flag clear, a fragment offset of 0 and a correct header checksum. An IPv4
frame that fails these checks is dropped before its payload and counted only
in ``RX_FRAMES`` (and ``RX_BAD`` when its frame is bad). It goes neither to a
feed nor to the host, and its verdict is that of its frame checks.

A frame on a feed line port is a feed frame when the port's match is enabled,
its IPv4 destination equals the port's ``GROUP`` and its UDP destination port
equals the port's ``UDP`` port. Matching uses header fields only, so it adds no
cycle to the payload. Every other frame, and every frame on an order port,
belongs to the host path (section 11.4). The UDP payload
of a feed frame (UDP length minus 8 bytes, without padding or FCS) is the
feed packet.

Feed packets and layouts
------------------------

A feed packet is a header followed by messages back to back. The header holds
the sequence number S of the packet's first message and the message count C.
Message i of the packet has sequence number S+i. Each message holds its own
length in bytes and a one-byte type code. The layout of the header and of each
message type is programmed into the decoder of each feed (section 15.2).

Two test layouts are defined by the project and used by the testbench. Layout
A is little-endian and Layout B big-endian. Their packet headers are listed
below.

======== ============ =================================== ==================
Layout   Header bytes Sequence / count                    Message framing
======== ============ =================================== ==================
A        16           u32 at 4 / u16 at 8                 length u8 at 0, type at 1
B        10           u32 at 0 / u16 at 4 (channel at 6)  length u16 at 0, type at 2
======== ============ =================================== ==================

The message types of Layout A are listed below. Offsets are from the first
byte of the message, and i is signed and u unsigned.

====== ======== ======= ==================================================================
Type   Name     Length  Fields (offset, width, role)
====== ======== ======= ==================================================================
0x51   quote    16      instrument u16 at 2, bid price i32 at 4, bid size u16 at 8,
                        ask price i32 at 10, ask size u16 at 14
0x54   trade    16      instrument u16 at 2, price i32 at 4 (trade price), size u32 at 8
                        (trade size), trade ID u32 at 12 (no role)
0x44   depth    40      instrument u32 at 4, bid price i64 at 8, ask price i64 at 16,
                        bid size u32 at 24, ask size u32 at 28, exchange time u64 at 32
                        (no role)
0x48   beat     4       none
====== ======== ======= ==================================================================

The message types of Layout B are listed below.

====== ======== ======= ==================================================================
Type   Name     Length  Fields (offset, width, role)
====== ======== ======= ==================================================================
0x10   quote    16      instrument u24 at 3, bid price i32 at 6, ask price i32 at 10,
                        bid size u8 at 14, ask size u8 at 15
0x20   trade    16      instrument u24 at 3, price i32 at 6, size u32 at 10,
                        flags u16 at 14 (no role)
0x30   summary  36      instrument u24 at 3, bid price i64 at 6, bid size u32 at 14,
                        ask price i64 at 18, ask size u32 at 26, last price i32 at 30,
                        last size u16 at 34
0x01   beat     4       none
====== ======== ======= ==================================================================

In every UDP payload the first byte is at frame offset 42 (46 with a VLAN
tag), which is lane 2 of a 32-bit word. Layout A messages therefore start in
lane 2 and Layout B messages in lane 0.

A/B arbitration
===============

Each feed keeps its next expected sequence number H (register ``NEXT_SEQ``,
reset 0, written by the host before traffic). Messages reach the decoder
strictly in sequence order and exactly once. Sequence numbers compare in
serial arithmetic modulo 2^32. The rules are listed below.

* A packet whose range S to S+C-1 holds H is decoded from message H-S on,
  and the messages below H are skipped. H becomes S+C as soon as the packet's
  header fields have arrived, so the copy on the other line, arriving later,
  is a duplicate. The first line to present a packet wins.
* A packet wholly below H (S+C <= H), or with C = 0, is a duplicate and is
  dropped.
* A packet with S > H is held in its line's elastic buffer until the other
  line delivers H. It is then decoded from its first new message, or dropped
  if it has become a duplicate.

A packet is decided in the cycle after its sequence and count fields have
arrived, which is no later than the cycle of its first message byte
(section 6). A line presents a packet when that decision is made. When
both lines present a packet in one cycle, a packet that holds H is decided
first, and line A wins between equals. The first line to present a packet is
therefore the one whose header fields complete first, whichever line started
first. A packet whose header fields are complete is decided by these rules
also when it ends before its C messages have arrived, in or before the beat
of its first message byte included. When it holds H, H moves to S+C, its
message bytes that arrived (possibly none) are delivered, and the messages it
lacks are neither delivered nor reported as a gap, so the other line's copy
is a duplicate. A packet that ends before its header fields are complete is
dropped and not counted as a duplicate. Neither is a packet whose bad verdict
reaches the arbiter no later than the cycle in which it is decided, which
includes a verdict in the cycle that ends the wait for another packet's
verdict. Such a packet is dropped as bad.

The decoder never receives header bytes. A decoded packet starts at the beat
that holds its first message byte (its last beat when it has none), and S
and C travel with it. Each line has
an elastic buffer of 8 KiB, which holds at most 32 packets. A packet that
holds H when it is decided passes with no added delay when the decoder input
is idle, no decided packet waits in a buffer, and none of its message bytes
has arrived yet. Every other packet that is delivered is read from its
buffer. A packet that starts while its buffer is full (section 5.1), or
starts on a dead line, is dropped. The arbiter sets no limit on the length of
a packet. A packet that passes with no added delay frees its buffer space
as it arrives, so it is never cut. A packet that waits in its buffer is lost
when the buffer fills before the packet has ended (section 5.1).

The paths taken by a packet that holds H are listed below.

=================================================== ===========================
Case                                                Path
=================================================== ===========================
Either line leads, by 0 cycles up to one packet     no added delay
Both copies start in the same cycle                 no added delay
PCS gaps in one copy's header                       no added delay, the copy
                                                    whose header completes
                                                    first
The line that lost a packet arrives first after it  no added delay
The lead changes line every packet                  no added delay
First packet after a bad verdict and its rollback   no added delay
Packet held ahead of H for a hole                   buffer
Decoder still reading an earlier packet, or a       buffer
decoded packet waiting for its verdict
Header fields ending less than four bytes ahead     buffer
of the first message byte
=================================================== ===========================

A write of ``NEXT_SEQ`` sets H and committed H, sets the position of every
line that is not dead to the written value and restarts the hole timer. A
decoded packet still waiting for its verdict then commits nothing, and its
good verdict only raises its line's position.

Gaps, stale state and dead lines
--------------------------------

A hole is open while a good packet past H is held and no line has delivered
H. It becomes a gap when the other line presents a good packet past H, when
the other line is dead, when the hole has been open for ``HOLE_TIMEOUT``
cycles, or when the holding line's buffer is full. At a gap H moves to the
lowest held packet, the range from the old H to the message before it is
reported in ``GAP_FIRST`` and ``GAP_LAST`` and as a gap event to every
strategy, ``GAP_COUNT`` is incremented and the feed becomes stale.
``HOLE_TIMEOUT`` must be non-zero, and 0 stops the timer, so that a hole waits
for the other line. When several causes hold at once the lowest cause number
is reported. A buffer is full when it holds 32 packets or has room for less
than a packet of 1,536 bytes. A gap is taken only while no decoded packet waits
for its verdict, no other packet is being decided and the event records of
the previous cause have been queued.

A copy that fills the last free word of its buffer is lost. Its line ends
the copy in that beat and drops the rest of its frame. Nothing counts the
loss itself, and what follows depends on the copy's state, as listed below.

=================================================== ===========================
Lost copy                                           Outcome
=================================================== ===========================
Not yet decided, or held past H                     dropped as a copy with a
                                                    bad verdict, and its own
                                                    good verdict raises the
                                                    line position
Decided as a duplicate or drop                      dropped, as decided
Decoded, bad verdict                                as any bad decoded packet
Decoded, good verdict                               H committed at S+C, and
                                                    the range from the old H
                                                    to S+C-1 reported as a
                                                    gap with cause 4
=================================================== ===========================

A lost copy that is not decoded leaves its messages to the other line's copy
or to a gap. A decoded copy delivers the message bytes written before it was
lost, and the decoder counts it as a cut packet (``TRUNC``) when they end
before its C messages. With a good verdict the messages it delivered stand,
the other line's copy is a duplicate, and the reported range contains every
message of the copy because the arbiter does not know which of them were
whole. The range is reported when the verdict arrives, which can be before
the decoder has read the copy.

Every cause of stale (a gap, a bad verdict of a decoded packet, or a decoded
copy lost with a good verdict) increments
the feed's 8-bit stale generation, which ``STATUS`` shows with the stale bit.
A write of ``CLEAR`` with bit 8 set names a generation in bits 7:0 and clears
stale only when that generation is the current one, so a cause that arrived
after the host read ``STATUS`` is never cleared unseen. A cause in the cycle
of a ``CLEAR`` wins, so stale stays set. A ``CLEAR`` that clears stale
reaches the triggers a few cycles after its write is accepted, so the outcome
for a message whose deciding byte is received, or read from an elastic
buffer, in the 8 cycles before that write is free, and its triggers may fire
or not. A later message is evaluated with stale clear. The deciding byte is
the last byte that the way reads, and the cycle in which a byte is read from
an elastic buffer is not specified beyond coming after the cycle it was
received. A message read from a buffer may therefore fire or not whenever
that read can fall in those 8 cycles. A way that does not fire there makes no
order, so it takes no exposure or bucket token and no reject counts it, also
when its frame turns out bad. While a feed is stale no trigger of
that feed fires, and a leg term of the other feed whose leg read falls in
that time is false (section 7). The book keeps updating.

A line whose position (the end of its last good packet) is 4,096 or more
messages behind committed H is dead. Its buffer is flushed, its packets are
dropped, ``STATUS`` shows it and a dead event goes to every strategy. A dead
line does not make the feed stale. A write of ``CLEAR`` with bit 16 (line A)
or bit 17 (line B) set returns the line to service with its position set to
committed H. The bit for a line that is not dead changes nothing. A packet
held in the buffer of a line that turns dead is dropped when it reaches the
head of its queue.

The commit of arbiter state on the frame verdict and the outcome of each
event follow the arbitration rules of section 13.1.

Decoder
=======

The decoder frames messages with its feed's programmed layout. A message is
delivered with its type, sequence number, the port and tag of the frame its
bytes came from, whether it is settled (section 11.3), and each of its
fields. A field is complete in the cycle its last byte reaches the decoder,
also when a PCS gap cycle falls inside it, and its record leaves the decoder
two cycles later. The decoder takes a beat in every cycle and never holds a
packet back.

The instrument field also launches the book and trigger reads, one message a
cycle. Its strobe leaves one cycle after the field is complete, a cycle ahead
of the field record, when the message's type byte reached the decoder in an
earlier cycle and no other strobe leaves in that cycle. Otherwise it leaves
with the field record. Because messages are at least four bytes long, this
rule never leaves a strobe later than its field record, also when one beat
completes the instruments of two messages.

Up to 32 message types can be programmed per feed. Each type has a code and
up to 12 fields, each with an offset, a width of 1 to 8 bytes, a byte order, a
sign flag and a role. Field values are sign- or zero-extended to 64 bits. The
roles are listed below.

==== =========== =========================================
Role Name        Use
==== =========== =========================================
0    none        trigger terms and price source only
1    instrument  book and arm-list index (0 to 16,383)
2    bid price   book best bid price
3    bid size    book best bid size
4    ask price   book best ask price
5    ask size    book best ask size
6    trade price book last trade price
7    trade size  book last trade size
==== =========== =========================================

Fields of one type must not overlap. When two enabled type entries have the
same code, the lower entry is used. A layout must also keep the rules below,
which the decoder relies on.

* The message length field and the type byte lie in the first four bytes of
  every message, and the sequence and count fields lie inside the header.
* The sequence and count fields end at least four bytes before the first
  message, because the arbiter decides the packet in the beat after them. A
  layout that breaks this rule is still decoded correctly, but every packet
  is read from its elastic buffer.
* A field that ends before the type byte is never delivered.
* Only the enabled instrument field of lowest index launches the book and
  trigger reads.

Unusual messages are handled as listed below.

=========================================== ======================================
Case                                        Action
=========================================== ======================================
Message index below the arbiter's skip      framed, not delivered
Type code not programmed                    skipped by its length, counted
Length below 4 or past the packet end       rest of the packet skipped, counted
Packet ends before its C messages           counted as a cut packet (``TRUNC``)
More bytes after C messages                 ignored
Instrument 16,384 or above                  no book update, no trigger, counted
Message bytes older than ``AGE_LIMIT``      book updated, no trigger fires
=========================================== ======================================

A message cut short by the packet end may already have updated the book or
fired a trigger from its earlier fields. Those actions stand. A message cut
short within the four bytes that hold its type is not delivered at all.

Book
====

Each feed keeps, per instrument, the best bid price and size, best ask price
and size, last trade price and size, and the sequence number of the entry's
last update, 32 bits each. Fields with a book role replace the entry's value
with their low 32 bits once the last book-role field of the message has
arrived, and the update sequence takes the message's sequence number. A type
with no book-role field changes nothing.

Every message sees the entry as left by every earlier message, whatever the
spacing of the messages. This holds at one message per cycle and across
layouts.

The host reads and writes entries through the ``BOOK`` table. A host write
carries the sequence number of the snapshot it was taken from in the entry's
update sequence. It is refused, and changes nothing, when the stored entry is
newer, that is when (stored minus written) taken as a signed 32-bit number is
positive. Setting the write's ``FORCE`` bit skips this check. Host writes are
ordered with messages in the order they reach the book.

In the spread build each feed also keeps a leg mirror of every instrument's
bid and ask price, which the other feed's triggers read. The mirror entry is
written with the book entry, also when the prices are unchanged, and holds
the bid and ask price after the update and the serial of the frame that wrote
it (section 8.2). A host write leaves the entry with no frame.

A leg update becomes visible to the other feed's leg reads as the book writes
it, without waiting for its frame's verdict. A leg read is made for a message
at its instrument field. In the rule below every cycle is the receive cycle
at the XGMII pins of the last byte of a field. Take a leg message whose last
book-role field is received in cycle B and whose instrument field is received
in cycle I, and let V be the later of B + 2 and I + 3. The read for a message
of the other feed whose instrument field is received in cycle R returns the
entry as listed below.

=================== ==========================================================
Reading message     Leg read returns
=================== ==========================================================
R at or after V     the entry after the update
R = V - 1           the entry before the update, because the read is made in
                    the cycle the entry is written
R before V - 1      the entry before the update
=================== ==========================================================

The same rule holds when either packet was read from an elastic buffer, with
each field counted from the cycle its last byte reaches the decoder, less the
fixed delay from the pins to the decoder of a packet that passes with no
added delay. An instrument whose strobe leaves the decoder a cycle early
(section 6) counts one cycle earlier. There is no
forwarding into leg reads, so an update that has not reached V leaves the
entry as the previous update wrote it, together with that update's frame.

A read of an entry that a frame still in flight is writing therefore returns
the updates of that frame that have reached V, and the order then depends on
that frame (section 8.2). An update of that frame that has not reached V is
not seen, and the order depends on the frame of the update it read.

The leg read of a message whose instrument field is received in cycle R,
counted as above, is made in cycle R + 6. The read returns the entry as it
stood before that cycle, the stale state of the leg feed in that cycle and
the verdict of the leg frame (section 8.2) as known in that cycle, and the
way is evaluated on these three values however late its own fields arrive.
A leg term is false when the leg feed is stale in the read cycle. A stale
cause or a ``CLEAR`` of the leg feed after the read cycle does not change the
result, so an order whose leg frame turns bad after the read is sent and
then meets that frame's verdict (section 11.3).

The stale state of the leg feed changes for leg reads as listed below. T is
the receive cycle of the character that ends the leg frame on its line
(normally its Terminate, or the first cycle of a soft reset of the port that
cuts the frame), and W is the cycle in which the response to the ``CLEAR``
write is first presented on ``s_axil_bvalid``. The arbiter sets stale one
cycle after a bad verdict reaches the triggers and clears it in cycle W + 1,
so a read made in the cycle in which the verdict arrives (R = T - 2) takes
the bad verdict while the leg feed is not yet stale.

========================================= ====================================
Event on the leg feed                     Leg reads that see it
========================================= ====================================
Bad verdict of a decoded packet           the verdict from R = T - 2, the stale
                                          state from R = T - 1
``CLEAR`` that clears stale               R = W - 5 and later
Gap                                       every read in a cycle after the one
                                          in which the gap is taken
========================================= ====================================

The outcome for a way with a leg term, whose other terms hold, when its leg
frame turns out bad is listed below. An entry of another frame is one last
written by an earlier frame or by a host write.

============ =================================== ===========================
Reading R    Entry of the bad frame              Entry of another frame
============ =================================== ===========================
T - 3 or     sent with a leg dependency, and the sent
earlier      verdict acts where it meets the
             order
T - 2        rejected with reason 10             sent
T - 1 or     does not fire until the ``CLEAR``   does not fire until the
later                                            ``CLEAR``
============ =================================== ===========================

The cycle in which a gap is taken is fixed only within the waits of section
5.1 (a decoded packet waiting for its verdict, a packet being decided, and
the records of the previous cause not yet queued). The outcome of a way with
a leg term is therefore free, fired or not, when its read cycle comes after
the first cycle in which the gap's cause holds and no later than the cycle
in which the last of those waits ends. The records of a cause are queued
within 8 cycles of it, so the wait for them ends no later than 8 cycles
after the previous cause of the leg feed.

Triggers
========

Arm lists and slots
-------------------

Each feed has 4,096 trigger slots, as 8 ways of 512 rows, and an arm list of 8
ways per instrument. Way k of an instrument's arm list names a row of way k's
slots. A slot row holds two copies, one per bank. Rows are owned by
strategies in ranges set by the admin (``ROW_BASE`` and ``ROW_COUNT``), the
same rows in every way. The arm list of each instrument also holds a pair
instrument on the other feed, which only the admin writes.

The fields of a slot copy are listed below. Bit positions are those of the
``SLOT`` table (section 15.4).

============ ======= ===========================================================
Field        Bits    Meaning
============ ======= ===========================================================
ARMED        0       slot armed
OWNER        4:1     owner strategy
TYPE         9:5     message type entry the slot fires on
INSTR        23:10   instrument the slot fires on
LEG          37:24   expected pair instrument for leg terms
SIDE         38      0 buy, 1 sell
TERM0..3     199:40  four terms of 40 bits at 40+40t
TEMPLATE     206:200 order template on the strategy's order port
PSRC         211:207 price source operand
POFF         243:212 signed price offset
QTY          275:244 order quantity
RSLOT        285:276 risk slot, relative to the strategy's share
============ ======= ===========================================================

A term holds an operand (bits 4:0), a comparison (bits 7:5) and a signed
32-bit threshold (bits 39:8). The operands are listed below.

======= ================================================================
Operand Value
======= ================================================================
0..11   message field of that index, as decoded (64 bits)
16      bid price after the message
17      bid size after the message
18      ask price after the message
19      ask size after the message
20      last trade price after the message
21      last trade size after the message
22      ask price minus bid price after the message
24      leg bid price (spread build)
25      leg ask price (spread build)
26      leg bid price minus own ask price after the message
27      own bid price after the message minus leg ask price
31      zero
======= ================================================================

Book values are 32-bit and sign-extended. The comparisons are 0 always true,
1 equal, 2 not equal, 3 less, 4 less or equal, 5 greater, 6 greater or equal
and 7 never, all signed on 64 bits against the sign-extended threshold. A term
with comparison 0 is true and one with 7 false whatever its operand, and it
reads no field and counts no leg miss. A term with another comparison and any
other operand code is false.

Evaluation
----------

A way hits when the arm-list way is valid and the slot copy of the owner's
bank is armed and names the message's type entry and instrument. The bank is
the one the owner had active on this feed when the message's packet started.
A way fires when all four terms are true. A way reads its instrument field,
the operands of its terms with comparisons 1 to 6 and its price source. A
field that the way reads must have arrived before the message ended,
otherwise the way does not fire. A leg term is false in the quote build, when
the pair is not set, when the pair differs from the slot's ``LEG`` (counted as
a leg miss for the owner), and when the other feed is stale in the cycle of
the leg read (section 7). A way with such a pair mismatch adds one to the
owner's ``LEG_MISS`` in either build, however many of its terms read the leg.

Each way is evaluated once per message, as soon as every input it reads is
complete. Book values count as complete when the message's last book-role
field has arrived. A trigger on early fields therefore fires before a long
message ends.

Each strategy sends at most one order per message. The first of its ways to
fire sends the order, and among ways firing in the same cycle the lowest way.
A way fires once its slot row has been read, so between two ways of one
strategy whose deciding bytes are received no more than 3 cycles apart,
either way can send the order.

Every later firing way of that strategy for that message is counted in
``EXTRA``. Both counters count ways, not cycles. Three ways of one strategy
that fire on one message in the same cycle add 2 to ``EXTRA``, and in the
spread build the counts of the two feeds in one cycle add up. No trigger of
a feed fires while the feed is stale, for a message that is too old, or for an instrument out of range. The one exception is a
way whose deciding frame is already known bad when the way is selected. Its
order is sent while the feed is stale and is rejected with reason 10 in the
risk gate. A bad verdict of a decoded packet makes the feed stale in the
cycle after the verdict reaches the trigger unit, and a way selected in the
cycle of the verdict takes the verdict itself, so every order of a bad frame
is counted as a reject or an abort and none is lost unseen.

An order takes the template, side, quantity and risk slot of the slot. Its
price is the low 32 bits of the price source operand plus the signed offset.
Operands 0 to 21 and 31 are valid price sources, and a way with any other
price source never fires.

In the spread build an order whose way read a leg term also depends on the
leg frame, which is the frame whose message last wrote the leg mirror entry
that the trigger read (section 7). Every message that updates a book entry
writes its leg mirror entry and so becomes the entry's leg frame. Each feed
numbers its decoded frames with a 16-bit serial that advances at the first
delivered message of every packet, and a leg mirror entry keeps the serial of
its leg frame. An entry last written by a host book write has no leg frame.

Because the arbiter decides no packet while a decoded packet waits for its
verdict, only the leg feed's last decoded frame can have a verdict that is
still unknown. For a read, that frame is the frame of the last message
delivered by the leg feed's decoder whose type byte is received no later than
one cycle after the reading message's instrument field, counted as in section
7. A reset sets the serial to 0 and leaves no frame pending. An entry that
holds that frame's serial gives the order a leg dependency (``ORD_LEG_DEP``
set, with that frame's port and tag) unless that frame's verdict is known
good in the cycle after the instrument strobe, when the leg mirror is read. A
leg frame verdict that is known bad by then rejects the order with reason 10.
A leg frame whose first delivered message is settled (section 11.3) is known
good, so its entries give no leg dependency. The verdict of any other leg
frame is its own, never that of a later frame with the same port and tag. An
entry with no leg frame, or with the serial of an earlier frame, carries no
leg dependency and counts as good. An entry written by an earlier bad frame is not read in normal operation, because the leg feed
is stale from that frame's verdict and its leg terms are false.

The serial repeats every 65,536 decoded frames of the leg feed. An entry last
written a whole multiple of 65,536 frames before the leg feed's last decoded
frame is therefore taken as that frame's, and its order is rejected or
aborted if that frame is pending and turns bad, although the entry's own frame
was good. This is the only alias. An order is never sent on a leg frame
verdict that is known bad. As for the feed's own book, the host must rewrite,
before its ``CLEAR``, every entry that a bad frame may have written. An entry
left as a bad frame wrote it is rejected with reason 10 while that frame is
the leg feed's last decoded frame, and counts as good once a later frame has
been decoded.

Banks
-----

A strategy writes slot copies into its shadow bank, which is the bank it has
not requested, and then requests a switch through ``SWITCH``. Each feed
switches the strategy at its next packet start, or at once when the feed has
no packet in progress. ``STATUS.PENDING`` is set from the request until every
feed has switched. Slot writes that name the strategy as owner, the admin's
included, are refused while the switch is pending and for four cycles after it
completes, so that messages of the previous packet finish reading their slot
rows. A new switch request is ignored while one is pending or while the
window's own ``SLOT`` write is in flight, because that write was checked
against the current bank.

Risk
====

Every order passes the risk gate of its strategy, which decides in exactly 3
cycles. The checks are made in the order listed below, and a rejected order
reports the first failing check. A rejected order takes no exposure, no
bucket token and no queue credit.

====== ============ ===============================================================
Reason Name         Rejected when
====== ============ ===============================================================
10     frame        the deciding frame, or the leg frame of a trigger that read a
                    leg, is known bad by the decision cycle (section 11.3)
7      kill         ``KILL`` is set
1      quantity     quantity is 0 or above ``MAX_QTY``
2      notional     abs(price) times quantity is above ``NOTIONAL`` (64 bits)
3      band         abs(price minus mid) is above ``BAND``
4      exposure     slot exposure plus quantity is above ``MAX_EXPOSURE``
5      position     abs(position plus quantity) for a buy, abs(position minus
                    quantity) for a sell, is above ``MAX_POSITION``
6      bucket       the order token bucket holds less than one order
8      queue        the strategy holds no queue credit (section 10)
====== ============ ===============================================================

The mid is (bid price + ask price)/2, rounded towards minus infinity, of the
trigger instrument as the book held it before the deciding message, with
every earlier message applied. Every limit resets to 0, so an unprogrammed
strategy rejects every order.

The risk slots of strategy s are s*(1024/S) to s*(1024/S)+1024/S-1. A slot
number in a trigger or in a strategy's command is taken modulo 1024/S within
the strategy's own share. Each slot holds the outstanding exposure (unsigned
quantity) and the net position (signed quantity). A passing order adds its
quantity to the exposure. The host applies fills (exposure minus quantity,
position plus or minus quantity by side) and cancels (exposure minus
quantity) through the ``RISK_SLOT`` table. Exposure never goes below 0. Orders
that are dropped or aborted after passing release their exposure.

Releases and host operations on the risk slots run beside the orders. Each
gate takes at most one order and one release or host operation per cycle.
When both name one slot, the order is applied first and the other operation
sees its result, so a host read returns the slot after that order. Releases
from the order ports are always taken. A gate holds two releases per order
port and serves them first, in turn. A scheduler release is taken in a cycle
in which its gate serves no order port release and no host operation, and
the scheduler holds it until then.

The order token bucket of a strategy holds a level in 1/65536 orders. Each
cycle it adds ``BUCKET_RATE`` up to ``BUCKET_DEPTH`` orders. A passing order
takes one order. The level resets to 0. A ``BUCKET_DEPTH`` written below the
level clips the level at once.

Scheduling
==========

A passing order enters its strategy's queue of 4 orders, with the session the
strategy maps to at that time (``SESSION``). Orders of one strategy enter
its queue in the order the decoder delivers their deciding bytes, so an order
from a packet read from an elastic buffer may follow an order of the other
feed whose deciding byte reached the pins later. The risk gate holds one credit
per free entry of each strategy's queue, 4 after reset. A passing order takes
one. The scheduler returns one each time an order leaves the queue, granted
or dropped, also an order granted in the cycle it arrives. An order that
finds no credit is rejected with reason 8. Each order port grants
one frame at a time among the strategies whose next order is for one of its
sessions, round robin with a rotating pointer that also breaks ties among
orders arriving in the same cycle. An order that finds its port idle and no
other order waiting for the port is granted in the cycle it arrives.

Each order port runs deficit round robin over its strategies, one frame per
visit. A strategy is visited by the port that its next queued order waits for,
and by the port of its ``SESSION`` while its queue is empty, so a ``SESSION``
write never strands queued orders. Each strategy's credit grows by its quantum
(``WEIGHT`` times 32 bytes, a quarter of a 128-byte maximum order frame) at
each visit of the port's pointer, also while its queue is empty, and never
beyond one maximum frame while the queue is empty. A ``WEIGHT`` of 0 counts as
1 and above 4 as 4. Every order frame counts as one maximum frame, so shares
are shares of frames. A strategy sends when its credit covers a frame, which
the credit then loses. An emptied queue therefore never regains a full frame
of credit at once, and two equal strategies share a port equally whatever
their firing pattern.

A decision credits every visit it makes with one weight per strategy. A
``WEIGHT`` write counts in every decision made after the cycle in which its
write response is first valid, and an earlier decision uses the old weight
for all of its visits, the winner's included.

A strategy that has been idle for one maximum frame time holds a full frame
of credit in a decision cycle. It is idle when its last grant was decided at
least 37 cycles earlier (the 148 bytes of a maximum order frame with
preamble, FCS and gap), or not since reset, and its queue has been empty in
at least one cycle since that grant. A strategy that keeps an order queued
from one grant to the next is never idle, so saturating strategies keep
their weighted shares.

Each session has a throttle, a token bucket for the exchange's message-rate
allowance, and each strategy a share bucket carved from its session's rate.
Both hold a level in 1/65536 frames, which grows by the rate each cycle up to
the depth. A frame needs one frame in its session's bucket and, for an order,
one in its strategy's share bucket, and takes one from each when granted. A
host frame on a session, a retransmission included, also takes a frame from
the session's throttle, because the exchange counts every message. A depth of
0 turns the bucket off. While its depth is 0 a bucket's level is 0, so it
starts empty. A strategy waiting on its share bucket never holds the port for
another. A strategy's credit never exceeds one maximum frame.

The age of an order is the cycle stamp minus the order's stamp, modulo
65,536. The order's stamp is the cycle in which its deciding byte enters the
arbiter, which is 2 cycles after that byte is received at the pins, also when
its packet is read from an elastic buffer. An order whose age is above its
strategy's ``TTL`` (0 turns the check off) is never granted, so it is granted
no later than ``TTL`` + 2 cycles after its deciding byte at the pins. It is
dropped with reason 9 and its exposure released, also when it arrives at an
empty queue. An order waiting in its queue is checked against ``TTL`` as it
stands in each cycle. An order queued while its strategy's kill switch is
set, or arriving while it is set, is dropped with reason 7 and its exposure
released, even if the switch clears before the order reaches the head. When
several causes meet an order in one cycle, reason 10 comes before 7 and 7
before 9.

A grant is held until the transmit unit takes it in a cycle with its ready
high, and a grant is decided only for a port that is ready and holds no
grant. The transmit unit raises ready two cycles before the gap after a frame
ends, the last cycle from which the next Start can follow the gap at once,
and the next frame is chosen in that cycle from every order and host frame
present then. While a grant waits, its order keeps taking the verdicts of its
frames.

These rules bound the effect of one strategy on another. An order of an idle
strategy that finds its port busy is granted when the frame on the wire ends,
or one frame later when that frame is its own strategy's or another order
wins the pointer in that cycle. A strategy that fires on every message
therefore raises the wait of an idle strategy's order by at most one maximum
order frame and the gap (37 cycles), plus the PCS ready gaps in that time,
whatever the weights and sessions.

Host frames queued for an order port (section 11.4) take part in the port's
arbitration. When orders and a host frame are waiting, the host frame is
granted at least once in every four grants of the port. A session whose
transmit ring has no room (section 12.2) gets no grant until it has.

The release and reject paths never lose a record. A dropped order stays at
the head of its queue until its release is taken, and its reject record
follows in the next cycle. The strategies share one release lane, served
round robin. An order that would find its queue full is rejected by the risk
gate before it takes exposure.

Order frames
============

Templates
---------

Each order port holds 128 templates of 128 bytes. A template holds the frame
without FCS in bytes 0 to 123 and four descriptor bytes, as listed below.

========== ===================================================================
Byte       Content
========== ===================================================================
0..123     Ethernet, IPv4 and TCP headers and payload, no VLAN tag
124        frame length without FCS, 60 to 124
125        offset of the price (32-bit big-endian)
126        offset of the quantity (32-bit big-endian)
127        offset of the client order ID (32-bit big-endian)
========== ===================================================================

The IPv4 identification field (bytes 18 and 19) is taken as zero. The IPv4
header checksum field (bytes 24 and 25) holds the header's partial sum, the
ones-complement sum, not inverted, of the header with the identification and
checksum taken as zero. The three offsets are even
and at or after byte 54. The TCP checksum field (bytes 50 and 51) holds the
template's partial sum: the ones-complement sum, not inverted, of the TCP
pseudo header, TCP header and payload, with the sequence, acknowledgement,
window, price, quantity, client order ID and checksum fields taken as zero.

Patching
--------

When the frame's Start character is sent, the session's send sequence number
is reserved. The fields patched into the frame are listed below.

================== ======== ===============================================
Field              Offset   Value
================== ======== ===============================================
IPv4 ident         18       session ``IPID``, which then advances by 1
IPv4 checksum      24       ones complement of the partial sum plus ``IPID``
TCP sequence       38       session ``SND_NXT``, which then advances by the
                            TCP payload length (frame length minus 54)
TCP acknowledgment 42       session ``ACK``
TCP window         48       session ``WINDOW`` (16 bits)
TCP checksum       50       ones complement of the partial sum plus every
                            patched 16-bit word
price              byte 125 order price
quantity           byte 126 order quantity
client order ID    byte 127 session ``CLORD``, which then advances by 1
================== ======== ===============================================

The FCS is appended, and at least 12 bytes of Terminate and Idle separate the
frame from the next Start. A grant that waits for the port starts right
after those 12 bytes, so back-to-back maximum order frames start 37 cycles
apart when the PCS is always ready. Every frame sent on a session produces a
session transmit record (session, sequence number, payload length, strategy,
price, quantity, client order ID, the deciding message's sequence number,
aborted flag, stamps), which goes to the session's ring (section 12.2). A host
frame's record carries zero in the order fields and the message sequence.

Frame verdicts
--------------

Each order carries the port and tag of its deciding frame and, when its
trigger read a leg, those of its leg frame (section 8.2).
The order takes the verdict of each frame as soon as the verdict is known and
keeps it in its own record, so a later frame that reuses the tag (after 256
frames) never changes it. A bad verdict of either frame acts on the order
wherever it is, as listed below.

======================================= =============================================
Where the order is                      Outcome of a bad verdict
======================================= =============================================
trigger or risk gate                    rejected with reason 10, no exposure taken
scheduler queue                         dropped with reason 10, exposure released
granted, before its Start character     not sent, exposure released, aborted session
                                        record (``ABORTED``, not a reject)
on the wire                             ended with an Error character, ``SND_NXT``,
                                        ``CLORD`` and ``IPID`` rolled back, aborted
                                        session record, exposure released
sent                                    late-fail event, ``LATE_FAIL`` incremented,
                                        and ``KILL`` bit 0 set when ``KILL`` bit 1 is
======================================= =============================================

A message is settled when the verdict of its frame had reached the arbiter,
good, before the beat that carries the message's type byte left the arbiter.
A packet read from its elastic buffer after its frame's verdict is therefore
settled from its first message, however long it waited and whenever it was
decided, and a packet whose verdict arrives while it is being read is settled
from the next beat on. A settled message counts its frame as known good,
both as a deciding frame and as a leg frame, and its frame's verdict is never
taken by port and tag. A settled deciding frame gives the order
``ORD_VD_KNOWN`` set and ``ORD_VD_BAD`` clear, and a settled leg frame gives
no leg dependency.

The verdict of a frame that is not settled is taken by port and tag when the
message reaches the trigger unit (at the slot read for a deciding frame, and
when the leg feed reports the frame for a leg frame), and from the verdict
bus after that. Such a message left the arbiter before its frame's verdict,
and it reaches the trigger unit a bounded time later, because the decoder
never stalls and the instrument field ends within the first 135 bytes of the
message. A port cannot start 256 frames in that time,
so the tag has not been reused and the verdict is the frame's own.

An order frame is cut at a word boundary. The word after the last word
sent carries Error in lane 0, Terminate in lane 1 and Idle in lanes 2 and 3,
whichever lane the frame's last data or FCS byte would have taken, and the
next Start follows at least 12 bytes of Terminate and Idle counted from lane
1 of that word. A frame whose Terminate has been placed in the output
register is never cut. The receiver sees a frame with an Error character and
discards it.

The stale state that a frame's own bad verdict sets does not stop the
triggers of that frame's messages, so every trigger that fires on a decoded
message creates an order, and that order ends in one row of the table when
the frame turns out bad.

In the risk gate an order takes a verdict in any cycle from its arrival to its
decision cycle, and a verdict in the cycle a passing order leaves the gate is
taken by the scheduler. A verdict reaches every order holder within 8 cycles
of the frame's last FCS byte at the pins, and acts on a granted order from the
next cycle. An order frame has ended when its Terminate word is placed in the
output register, and a bad verdict that acts in that cycle or later is a late
fail. A late-fail event carries the strategy, the message sequence number, the
TCP sequence number sent and both stamps. Entries that fail on one verdict are
reported one per cycle.

A frame on the wire is never cut for any other reason than a bad verdict or
a soft reset of its port. Each order port keeps the sent orders whose verdict
is still pending, up to 32, and grants nothing while that list is full.

Host frames
-----------

The host transmit stream carries frames of up to 128 bytes without FCS. Each
line port holds one host frame. A frame waits on ``s_axis`` (``tready`` low)
while its port's buffer is full. The stream passes a register of two beats
ahead of the ports, so ``tready`` falls once two beats wait there. A longer
frame is taken whole, dropped and
counted in the port's ``TX_REFUSED``. On a feed port a host frame is sent as
soon as the port is idle. On an order port it is granted by the scheduler.

A frame with ``tuser`` bit 4 set belongs to the session in bits 3:0 and goes
out on the session's port. When it is an IPv4 frame without VLAN tag, the
block patches the session's ``IPID`` into it and updates its header checksum
incrementally. When it is also TCP, the block patches ``SND_NXT`` into the
sequence field, advances ``SND_NXT`` by the payload length and updates the TCP
checksum incrementally, unless bit 5 marks a retransmission, which keeps its
own sequence number. Every frame on a session writes a session transmit
record. Other frames pass unpatched.

A host frame shorter than 60 bytes is padded with zeros to 60 bytes. The TCP
fields are patched only when the IPv4 header length is 5 words and the frame
holds at least 54 bytes. A TCP frame that fails either condition keeps its TCP
fields and is recorded as a non-TCP frame. The payload length is the IPv4
total length minus 20 minus four times the TCP data offset. An IPv4 frame on a
session that is not TCP gets its identification patched and writes a record
with payload length 0 and the current ``SND_NXT``. A retransmission's record
carries its own sequence number. A granted host frame that is aborted, before
its Start character or on the wire, is consumed and its record is marked
aborted. An abort on the wire returns ``IPID`` to the value the frame
reserved, also for a retransmission. A frame is accepted while its port is in
soft reset and waits until the bit is cleared.

All host-path traffic of every line port goes to ``m_axis``. A frame carries
the received bytes from the destination MAC address to the end of the FCS, 8
bytes a beat with byte 0 in bits 7:0, and ``tkeep`` marks the bytes of the
last beat. A frame without bytes is sent as one beat with ``tkeep`` 0. Each
port stores up to two frames of at most 2,048 bytes. A buffer is free again
from the cycle in which its frame's last beat enters the output queue of four
beats ahead of ``m_axis``. A frame is forwarded
whole once it has ended and its verdict is known, with the port and the
verdict in ``tuser``. The frames of one port leave in the order they arrived,
and ports are served round robin, one frame at a time. A frame that finds
both buffers of its port taken at its first byte, or grows past 2,048 bytes,
is dropped whole and counted in ``RX_DROP``. The host receive path never
stalls a port or the feed path. A soft reset of a port discards its stored
frames and the frame it is receiving, without counting them. The frame
already being sent on ``m_axis`` is completed.

Events, counters and time
=========================

Strategy event rings
--------------------

Each strategy has an event ring in host memory, which it programs in its own
window: the base address (64-byte aligned), the size in records (a power of
two from 2 to 65,536) and the enable bit in ``RING_STATUS``. The block writes
records at ``RING_HEAD`` and advances it, and the host advances ``RING_TAIL``
past the records it has read. The ring is full when head minus tail equals
the size. Head and tail count records modulo 65,536. Each record is 64 bytes,
written as one burst of four 128-bit beats (``awlen`` 3, ``awsize`` 4, INCR)
at base plus 64 times (head modulo size). Bit 0 of each record is its phase,
which is 1 on the first pass through the ring and flips on every wrap, so the
host can find new records without reading ``RING_HEAD``.

The record kinds are listed below. Gap, stale and dead events go to every
strategy.

====== ========== ==========================================================
Kind   Name       Written when
====== ========== ==========================================================
1      sent       an order frame ended on the wire
2      rejected   orders of one reason were rejected (count, first and last
                  message sequence)
3      aborted    a granted order was not sent, or was ended with an Error
                  character
4      gap        a gap or a bad range was reported (first and last sequence)
5      stale      a cause made the feed stale or kept it stale (generation in
                  the count field)
6      late-fail  a sent order's deciding frame turned out bad
8      dead       a line became dead
====== ========== ==========================================================

The record layout is listed below. Fields that a kind does not use are 0.

======= ========= ==============================================================
Bytes   Bits      Field
======= ========= ==============================================================
0..3    0         phase
0..3    7:4       kind
0..3    11:8      reason (reject reason, or gap cause)
0..3    15:12     strategy (the ring's own in every kind)
0..3    31:16     count (rejects, or stale generation)
4..7              message sequence, or first sequence of a range
8..11             last message sequence of coalesced rejects, or of a range
12..15  3:0       session
12..15  8         feed (gap, stale and dead events, and the deciding message of
                  a sent or aborted order)
12..15  9         line of a dead event, 1 for line B
16..23            receive stamp, nanoseconds (sent, rejected, aborted, late-fail)
24..31            transmit stamp, nanoseconds (sent, aborted on the wire,
                  late-fail)
32..35            order price
36..39            order quantity
40..43            client order ID
44..47            TCP sequence number
48..63            zero
======= ========= ==============================================================

The gap causes are 1 the other line passed the hole, 2 the other line is
dead, 3 hole timeout, 4 buffer full (also a decoded copy lost at a full
buffer) and 5 a bad verdict after decode. Every stale cause writes a gap
record and, in the next cycle, a stale record with the same cause and the
generation after it, also when the feed is already stale. A gap record
carries no generation, so its count field is 0. A dead record carries cause 6,
the line and committed H at the moment the line turned dead.

Rejects of one strategy with one reason are coalesced. While a record of
that reason waits to be written, a further reject adds to its count and sets
its last sequence, so every rejected order is accounted for at any firing
rate. The first reject of a record gives its receive stamp, price and
quantity. A reject that would carry the count past 65,535 is dropped and
counted in ``RING_DROP``. A record that finds its ring full or disabled is
dropped and counted. An unwritten gap, stale or dead record is dropped and
counted when a newer one of the same kind from the same feed replaces it,
and an unwritten sent, aborted or late-fail record when a newer one of the
same kind, the same strategy and the same order port replaces it. No other
record is replaced. A strategy's sent and aborted records of one order port
are written in the order in which their frames ended or were aborted.
``RING_HEAD`` advances when a record's write response returns.
An error response clears bit 0 of ``RING_STATUS``, sets bit 1 and counts the
record as dropped. Bit 2 reads 1 while the ring is full. A ``RING_SIZE`` of 0
counts as 1 and one above 16 as 16, and a ring of 65,536 records holds at
most 65,535. Sent, aborted and late-fail records carry the sequence number
of the order's deciding message. An aborted record carries the price,
quantity, client order ID and TCP sequence number that its frame carried or
would have carried. A
strategy's full, slow or disabled ring never delays another strategy's
records, a session record or any order.

Session transmit rings
----------------------

Every frame sent on a session writes a 64-byte record to the session's ring,
which the admin programs in the session registers as for a strategy ring.
Its layout is listed below.

======= ========= ==============================================================
Bytes   Bits      Field
======= ========= ==============================================================
0..3    0         phase
0..3    5:4       kind of frame (0 order, 1 host frame, 2 retransmission)
0..3    8         aborted
0..3    15:12     strategy
0..3    31:16     TCP payload length
4..7              TCP sequence number
8..11             client order ID
12..15  3:0       session
16..23            transmit stamp, nanoseconds (0 for a frame aborted before its
                  Start)
24..31            receive stamp of the deciding frame, nanoseconds
32..35            order price
36..39            order quantity
40..63            zero
======= ========= ==============================================================

A session ring never drops. The session owes its ring one record from each
grant until the record is written, and it gets no grant while the records it
owes plus those the host has not freed (head minus tail) reach the ring's
size, so the ring fills exactly. A write of ``RING_TAIL`` that frees space
releases the session from the cycle in which its write response is given,
and other sessions are never held by it. The records of each session wait in
a queue of four for the event master, which takes from the session queues
round robin. A session is held while its queue and its granted frames
without a record would fill the queue, so a session with an enabled ring
sends at most eight frames while host memory accepts no event write (four
queued and four in flight).

A write error sets ``RING_STATUS`` bit 1 and holds the session until the
host clears it, and the ring stays enabled. Only the session of the failed
record is held, and the records of every other session are still written.
``RING_HEAD`` of a session ring advances only past records written with OKAY.
A record whose write gets an error response, and every record of the session
issued behind it, is written again to its own slot with the same contents
after the host has cleared the error. These records are written again oldest
first and ahead of every new session record, and the session's new records
wait until all of them have been written. A record written again that gets
an error response is treated in the same way. At most four session records
are in flight in all, and a session has at most four records waiting to be
written again. Records of a session whose ring is disabled are discarded,
and the session is not held. Records waiting to be written again are
discarded once none of the session's records is in flight, and if the ring
is enabled again before then, they are written again to their own slots
after the host has cleared the error. The event master uses ``awid`` 0, serves session records first, then strategy
records round robin, with at most four bursts outstanding. Records of one
ring are written in order.

Stamps and histograms
---------------------

A write of ``TIME_ADJUST_HI`` moves the clock by the signed 64-bit value of
the two adjustment registers. A ``TIME_NOW_LO`` read whose address is
accepted after the write response sees the adjusted clock.

The receive stamp is the clock's value at the Start character of the
deciding frame, and the transmit stamp its value in the first cycle in which
the order frame's Start character is on ``xgmii_txd``. The block keeps the receive time as a 16-bit cycle count and
converts it when the record is written, so the stamp is exact when the record
is written within 65,536 cycles of the Start and no ``TIME_ADJUST`` or
``TIME_INCR`` write fell in between. A stamp is converted to now minus
floor(((cycle now minus stamp) mod 65,536) times ``TIME_INCR`` / 2^24), with
both values taken in the same cycle.

Each strategy has a reaction histogram of 32 bins, read and written through
the ``HIST`` table. Bin b (0 to 30) counts the sent orders with a reaction of
b cycles, as defined in section 17, and bin 31 those of 31 cycles or more.
Only order frames that were not aborted count. Bins are 32-bit and wrap. A
write sets the bin to ``DATA0``, so the host clears a bin by writing 0.

Model-checked rules
===================

The A/B arbitration and the session send sequence are checked as Murphi
models (``dv/murphi/arb.m`` and ``dv/murphi/seq.m``) with rumur, at the
smallest sizes at which requests collide. ``make model`` runs both outside CI
and prints ``PASS model-arb`` and ``PASS model-seq``. The rules below are the
ones the models fix, and the arbiter and the transmit unit follow them.

Arbitration rules
-----------------

The arbiter decides one packet a cycle, in a cycle after the packet's
sequence and count fields have arrived. A packet whose range holds H is
decided ahead of a duplicate, and line A goes first when both lines hold H.
A packet whose range holds H is decoded at once and H moves to S+C, but H, the line
positions and the dead and gap decisions are committed only by a good frame
verdict. While a decoded packet waits for its verdict, no other packet is
decided and the other line's packets wait in its elastic buffer. A waiting
packet can be decided in the cycle in which a good verdict arrives. A bad
verdict takes that cycle for the rollback, so the first decision after it is
made in the next cycle. A rollback
therefore never has a later decision on top of it, and the other line's copy
of a bad packet is still held to repair it. The outcome of each event is
listed below.

=============================================== ==============================================
Event                                           Outcome
=============================================== ==============================================
Good verdict of a decoded packet                H committed, line position raised to S+C, dead
                                                rule applied
Bad verdict of a decoded packet                 H returns to its value before the packet, the
                                                range from that value to S+C-1 is reported as
                                                bad, stale set, generation incremented
Duplicate (S+C <= H)                            dropped when decided, a good verdict still
                                                raises the line position and a bad verdict
                                                changes nothing
Held packet (S > H) with a good verdict         stays held, line position raised to S+C
Held packet (S > H) with a bad verdict          discarded, no gap and no position change
Held packet when the other line's packet        stays held, and the hole rules apply again
holding H turns out bad                         from the old H
Packet at a full buffer or on a dead line, or   dropped, and a good verdict raises the
a held copy that outgrows its buffer            position of a line that is not dead
Decoded copy that outgrows its buffer           good verdict: H committed, the range from H
                                                before the packet to S+C-1 reported with
                                                cause 4, stale set, generation incremented.
                                                Bad verdict: as any bad decoded packet
Hole with a good held packet                    gap on the hole timer, on a good held packet
                                                past H on the other line, when the other line
                                                is dead, or when the buffer is full
Gap                                             H moves to the lowest good held packet, the
                                                range below it is reported, stale set,
                                                generation incremented, dead rule applied
Committed H at least N past a line's position   line dead and its buffer flushed, its packets
                                                dropped until the host clears it, stale not
                                                set
Host clears a dead line                         line position set to committed H
``CLEAR`` naming generation g                   stale cleared only if g is the current
                                                generation
=============================================== ==============================================

A held packet with its verdict still pending never causes a gap, so a
corrupt sequence field cannot move H. Each line has at most one packet
waiting for its verdict, because the verdict reaches the arbiter a few cycles
after the frame's last byte and the next count field on that line comes at
least 16 cycles after it. The buffers are served in arrival order. A packet
that arrives behind a later packet of its own line is decided after it, and
is dropped as a duplicate if a gap has passed it.

The hole timer starts when a good held packet past H is at the head of a
buffer and no decoded packet waits for its verdict. It restarts when committed
H moves, so a rollback, which leaves committed H where it was, does not
restart it. The model lets the timer expire at any moment in that window,
which covers every value of ``HOLE_TIMEOUT``. With a timer that never expires
the model deadlocks, because a hole that opens after the last packet of a burst stays
open until the other line sends again. ``HOLE_TIMEOUT`` must therefore be
programmed to a non-zero value.

In the arbiter a good verdict raises the position of a line that is not dead
for every packet with a whole header, whether it was decoded, held, a
duplicate or dropped at a full buffer. The model raises a held packet's
position only when the packet is served, which only delays dead decisions.
The hole timer counts the cycles in which a good held packet past H waits at
the head of a buffer. It holds its count while a decoded packet waits for its
verdict, returns to 0 when no such packet is at a head, and restarts when
committed H moves or ``NEXT_SEQ`` is written. The gap is taken when the count
reaches ``HOLE_TIMEOUT``.

Session sequence rules
----------------------

Orders, new host frames and host retransmissions are granted one frame at a
time per order port, so at most one reservation of a session is open. Any
waiting requester may win a grant, which covers the round robin and the host
share. The outcome of each event is listed below.

=============================================== ==============================================
Event                                           Outcome
=============================================== ==============================================
Start character of an order                     sends ``SND_NXT`` and ``CLORD``, which advance
                                                by the payload length and by 1
Start character of a new host frame             sends ``SND_NXT``, which advances by the
                                                payload length, ``CLORD`` unchanged
Start character of a retransmission             sends the host's own sequence number,
                                                ``SND_NXT`` and ``CLORD`` unchanged
Frame ends                                      record with its sequence number, length and
                                                client order ID
Bad verdict or soft reset after the grant and   frame not sent, nothing reserved, aborted
before the Start character                      record with the values it would have carried
Bad verdict (order) or soft reset (any frame)   Error character, ``SND_NXT`` and ``CLORD``
on the wire                                     back to the values the frame reserved, aborted
                                                record (a retransmission rolls nothing back)
Bad verdict while the order is queued           order dropped, no record
Bad verdict after the frame has ended           late-fail event, no change to the session
Retransmission and new frame both waiting       either goes first, and the good frames carry
                                                the same sequence numbers in both orders
Record queue of the session full                grants of the session held, no record dropped
Host write of ``SND_NXT`` while a frame of the  waits until the frame has ended or been
port is granted or on the wire                  aborted, so a rollback never overwrites it
=============================================== ==============================================

Every granted frame produces exactly one session transmit record, aborted or
not, so the host can account for each frame it queued. The model assumes that
the host rewrites ``SND_NXT`` only after it has read every record of the
session.

Checked properties
------------------

The arbitration model checks the properties below in every reachable state.

* No message is delivered twice with a good verdict, and good deliveries are
  in sequence order.
* Every message below committed H is delivered with a good verdict or
  reported in a gap or a bad range.
* Every message decoded from a frame whose verdict is bad is reported in a
  bad range.
* Committed H never passes the highest sequence number either line has sent.
* Stale stays set until the host has read the newest generation.
* The arbiter can always make progress, or it is idle with nothing pending.

The sequence model checks the properties below in every reachable state.

* Good frames (orders and new host frames) carry contiguous sequence numbers,
  so no number is used twice, and good orders carry contiguous client order
  IDs.
* Between frames ``SND_NXT`` equals the end of the last good frame, and on
  the wire it equals the reserved value plus the payload length.
* A retransmission stays below ``SND_NXT`` and does not advance it.
* No session transmit record is dropped, the good records show the host no
  hole, and an aborted record carries the sequence number the next frame
  will reuse.
* The port can always make progress, or it is idle with nothing pending.

Copies of the models with one rule broken fail these checks, for example a
stale clear that ignores the generation, a gap without its report, a gap
taken on a held packet whose verdict is pending, a retransmission that rolls
``SND_NXT`` back on abort, and a grant that ignores a full record queue.

Sizes and results
-----------------

The stimulus and sizes of each model are listed below. Verdicts, the hole
timer, soft resets and the host act at any time.

======= ======================================================================
Model   Stimulus and sizes
======= ======================================================================
arb     5 messages on each line, packed by each line into packets of 1 or 2
        messages, with 2 packets per buffer and N = 4. A run has up to 2
        faults, each a lost packet, a late packet (any range the line has
        sent, standing for a duplicate or a packet reordered on its line), a
        bad verdict, or a bad verdict with the sequence field replaced by any
        value.
seq     3 orders of 2 strategies, 2 new host frames, 1 retransmission of the
        last good frame the host has read, 2 bad verdicts, 1 soft reset and 1
        host write of ``SND_NXT``, with payload lengths of 1 or 2 units and a
        record queue of 1.
======= ======================================================================

The arbitration model leaves out sequence and generation wrap (an 8-bit
generation can be cleared by mistake after 256 unread causes), beats and the
skip count, a copy lost after its decision, a corrupt count field, host writes of ``NEXT_SEQ``, the age limit and the second feed of
the spread build. A loss, a frame verdict or a host read that would fall
between a header and its decision is taken before the header instead, which
reaches the same states with fewer orders. The sequence model leaves out the
other sessions of the port, the acknowledgement, window and checksum, byte
lengths and sequence wrap, exposure releases and events, and scheduler
weights, throttles and time-to-live.

The results of the two models with rumur 2025.02.02 on one thread are listed
below. ``make model`` runs them on two threads.

======= ============ ============= ======================
Model   States       Rules fired   Run time
======= ============ ============= ======================
arb     8,517,517    22,797,183    583 s (247 s of CPU)
seq     360,705      1,389,890     9 s (3 s of CPU)
======= ============ ============= ======================

Register map
============

Windows and firewall
--------------------

The AXI4-Lite address space is divided into windows of 64 KiB. Window 0
(addresses 0x00000 to 0x0FFFF) is the global window, and window 1+s is the
window of strategy s. ``AxUSER[3:0]`` carries the requesting strategy's ID and
``AxUSER[4]`` the admin bit. The rules are listed below.

================================ ========================================
Access                           Outcome
================================ ========================================
global window, admin bit set     performed
global window, admin bit clear   refused
strategy window s, ID = s        performed (the admin bit is not needed)
strategy window s, ID not s      refused (also with the admin bit set)
window beyond the last strategy  refused
================================ ========================================

A refused access gets the SLVERR response, changes nothing, returns 0 on a
read and increments ``FW_COUNT``. A performed access to an offset without a
register gets OKAY, reads 0 and writes nothing. Writes honour ``wstrb``.

Global window
-------------

The registers of the global window are listed below. Counters are 32-bit and
wrap, except ``FW_COUNT``, which saturates. A read returns every event up to
the cycle before the read is performed. The fastest counters are ``EXTRA``
and ``LEG_MISS`` of a strategy, which advance by at most 8 a cycle for each
feed. They wrap no sooner than 1.6 s in the quote build and 0.83 s in the
spread build, so software that reads each counter at least every 0.8 s and
adds the difference modulo 2^32 keeps an exact wider count.

============ ======================== ===== ============ ==============================================
Offset       Name                     Type  Reset        Fields
============ ======================== ===== ============ ==============================================
0x0000       ID                       RO    0x55540001   block identifier
0x0004       BUILD                    RO    build        3:0 feeds, 7:4 order ports, 12:8 strategies,
                                                         17:13 sessions, 18 spread
0x0008       PORT_RESET               RW    0            bit p soft reset of line port p
0x000C       FW_COUNT                 RO    0            refused accesses
0x0100+4i    DATA0..DATA9             RW    0            staging data, DATA0 holds bits 31:0
0x0140       INDEX                    RW    0            15:0 table index
0x0144       CMD                      RW    0            3:0 table, 8:4 unit, 12 write
0x0148       CMD_STATUS               RO    0            0 busy, 1 error, 2 done
0x0400+32p   port p MAX_LEN           RW    1522         15:0 maximum frame length
0x0404+32p   port p GROUP             RW    0            IPv4 multicast group of the feed line
0x0408+32p   port p UDP               RW    0            15:0 UDP port, 16 match enable
0x040C+32p   port p RX_FRAMES         RO    0            frames received, good or bad
0x0410+32p   port p RX_BAD            RO    0            frames with a bad verdict
0x0414+32p   port p TX_FRAMES         RO    0            frames sent whole
0x0418+32p   port p RX_DROP           RO    0            host-path frames dropped
0x041C+32p   port p TX_REFUSED        RO    0            host frames over 128 bytes
0x0800+64f   feed f STATUS            RO    0            0 stale, 15:8 stale generation, 16 line A
                                                         dead, 17 line B dead
0x0804+64f   feed f CLEAR             WO    0            7:0 generation, 8 clear stale, 16 line A
                                                         back in service, 17 line B
0x0808+64f   feed f NEXT_SEQ          RW    0            next expected sequence number H
0x080C+64f   feed f HOLE_TIMEOUT      RW    0            31:0 cycles, 0 stops the timer
0x0810+64f   feed f AGE_LIMIT         RW    0            15:0 cycles, 0 disables
0x0814+64f   feed f OOR_COUNT         RO    0            instruments out of range
0x0818+64f   feed f MSG_COUNT         RO    0            messages delivered, also from a packet
                                                         that a bad verdict later rolls back
0x081C+64f   feed f DUP_COUNT         RO    0            duplicate packets dropped
0x0820+64f   feed f GAP_COUNT         RO    0            gaps and bad ranges reported
0x0824+64f   feed f UNKNOWN           RO    0            messages of a type not programmed
0x0828+64f   feed f TRUNC             RO    0            packets cut short by a bad length
0x082C+64f   feed f AGE_COUNT         RO    0            messages too old to fire
0x0830+64f   feed f GAP_FIRST         RO    0            first sequence of the last reported range
0x0834+64f   feed f GAP_LAST          RO    0            last sequence of the last reported range
0x1000+64s   strat s SESSION          RW    s            3:0 session
0x1004+64s   strat s WEIGHT           RW    1            2:0 weight, 1 to 4
0x1008+64s   strat s ROW_BASE         RW    s*512/S      8:0 first slot row owned
0x100C+64s   strat s ROW_COUNT        RW    512/S        9:0 number of slot rows owned
0x1010+64s   strat s MAX_QTY          RW    0            maximum quantity
0x1014+64s   strat s NOTIONAL_LO      RW    0            maximum notional, bits 31:0
0x1018+64s   strat s NOTIONAL_HI      RW    0            maximum notional, bits 63:32
0x101C+64s   strat s BAND             RW    0            price band around the mid
0x1020+64s   strat s MAX_EXPOSURE     RW    0            maximum exposure per risk slot
0x1024+64s   strat s MAX_POSITION     RW    0            maximum absolute position per slot
0x1028+64s   strat s BUCKET_RATE      RW    0            31:0 1/65536 orders per cycle
0x102C+64s   strat s BUCKET_DEPTH     RW    0            15:0 orders
0x1030+64s   strat s KILL             RW    0            0 kill switch (also set by a late fail
                                                         when bit 1 is set), 1 kill on late fail
0x1034+64s   strat s TTL              RW    0            15:0 time-to-live in cycles, 0 off
0x1038+64s   strat s SHARE_RATE       RW    0            31:0 1/65536 frames per cycle
0x103C+64s   strat s SHARE_DEPTH      RW    0            15:0 frames, 0 turns the bucket off
0x2000+32k   sess k RATE              RW    0            31:0 1/65536 frames per cycle
0x2004+32k   sess k DEPTH             RW    0            15:0 frames, 0 turns the throttle off
0x2008+32k   sess k RING_LO           RW    0            ring base, bits 31:0 (bits 5:0 read 0)
0x200C+32k   sess k RING_HI           RW    0            ring base, bits 63:32
0x2010+32k   sess k RING_SIZE         RW    0            4:0 log2 of the size in records, 1 to 16
0x2014+32k   sess k RING_HEAD         RO    0            15:0 next record the block writes
0x2018+32k   sess k RING_TAIL         RW    0            15:0 next record the host reads
0x201C+32k   sess k RING_STATUS       RW    0            0 enable, 1 write error (write 1 to clear), 2 full
0x3000       TIME_NOW_LO              RO    0            nanoseconds, bits 31:0, a read latches 63:32
0x3004       TIME_NOW_HI              RO    0            latched bits 63:32
0x3008       TIME_INCR                RW    0x031A6032   nanoseconds per cycle, 8.24 fixed point
0x300C       TIME_ADJUST_LO           RW    0            signed adjustment, bits 31:0
0x3010       TIME_ADJUST_HI           RW    0            bits 63:32, a write applies the adjustment
0x3014       TIME_CYCLE               RO    0            15:0 free-running cycle count
============ ======================== ===== ============ ==============================================

Strategy window
---------------

The registers of strategy window s are listed below. Only strategy s reaches
them.

============ ============== ===== ====== ==========================================
Offset       Name           Type  Reset  Fields
============ ============== ===== ====== ==========================================
0x0000       STATUS         RO    0      0 requested bank, 1 switch pending, 2 killed
0x0004       SWITCH         WO    0      0 write 1 to request a bank switch
0x0020       RING_LO        RW    0      event ring base, bits 31:0 (bits 5:0 read 0)
0x0024       RING_HI        RW    0      event ring base, bits 63:32
0x0028       RING_SIZE      RW    0      4:0 log2 of the size in records, 1 to 16
0x002C       RING_HEAD      RO    0      15:0 next record the block writes
0x0030       RING_TAIL      RW    0      15:0 next record the host reads
0x0034       RING_STATUS    RW    0      0 enable, 1 write error (write 1 to clear), 2 full
0x0100+4i    DATA0..DATA9   RW    0      staging data
0x0140       INDEX          RW    0      15:0 table index
0x0144       CMD            RW    0      3:0 table, 8:4 unit, 12 write
0x0148       CMD_STATUS     RO    0      0 busy, 1 error, 2 done
0x0200       ORDERS         RO    0      order frames sent whole, late-failed ones too
0x0204       REJECTS        RO    0      orders rejected or dropped (reasons 1 to 10)
0x0208       EXTRA          RO    0      firing ways beyond the first per message
0x020C       LEG_MISS       RO    0      ways with a leg term false for a pair mismatch
0x0210       ABORTED        RO    0      granted orders not sent or ended with an Error
0x0214       LATE_FAIL      RO    0      sent orders whose deciding frame was bad
0x0218       RING_DROP      RO    0      event records dropped
0x0240+4r    REASON1..10    RO    0      rejects of reason r (r = 1 to 10)
============ ============== ===== ====== ==========================================

Tables
======

Command protocol
----------------

Tables are read and written through the staging registers of a window, so
that no window uses another's staging state. The host writes ``DATA0`` to
``DATA9`` (320 bits) and ``INDEX``, then writes ``CMD`` with the table, the
unit and the write bit. The command copies the staging registers when it
starts, sets ``BUSY`` and clears ``DONE`` and ``ERROR``. When it ends, ``BUSY``
clears, ``DONE`` is set and ``ERROR`` tells whether it was refused. A refused
command changes nothing. After a read, ``DATA0`` to ``DATA9`` hold the result.
A write to ``CMD`` while the window's command is busy gets SLVERR and changes
nothing. A read of ``CMD`` returns the last command written. Commands of several windows are served one at a time in round-robin
order.

The units and their numbers are listed below, where f is a feed and p a line
port.

======= ============= ===============================================
Unit    Number        Tables
======= ============= ===============================================
DEC     0+f           0 FRAME, 1 TYPE
BOOK    2+f           0 BOOK
TRG     4+f           0 SLOT, 1 ARM, 2 PAIR
RISK    8             0 RISK_SLOT
TIME    10            0 HIST
TXB     16+p          0 TEMPLATE, 1 SESSION (order ports only)
======= ============= ===============================================

A strategy window may use only ``SLOT`` and ``ARM`` of each feed,
``RISK_SLOT`` and ``HIST``. The ``HIST`` index is the bin (0 to 31) for a
strategy and 32s plus the bin for the admin, and the count is in ``DATA0``. Every other table, a unit that does not exist in the build, an
index out of range or a table the unit does not have ends the command with
``ERROR``. A ``SLOT`` write that names a strategy as owner, the admin's
included, also ends with ``ERROR`` while that strategy's bank switch is
pending (section 8.3).

Decoder tables
--------------

The ``FRAME`` table (index 0) holds the packet layout of the feed, as listed
below. Widths are given minus one.

======= ==================================================
Bits    Field
======= ==================================================
7:0     header length in bytes
15:8    sequence field offset
18:16   sequence field width minus one
19      sequence field big-endian
27:20   count field offset
30:28   count field width minus one (0 or 1)
31      count field big-endian
39:32   message length field offset
42:40   message length field width minus one (0 or 1)
43      message length field big-endian
51:44   message type field offset (one byte)
======= ==================================================

A sequence field narrower than 4 bytes is zero-extended and must not wrap. A
wider one keeps its low 32 bits.

The ``TYPE`` table (index 0 to 31) holds one message type. Bits 7:0 are the
type code and bit 8 enables the entry. Field k (0 to 11) is described by
bits 16+16k to 31+16k, as listed below.

======= ==================================================
Bits    Field
======= ==================================================
6:0     offset within the message
9:7     width in bytes minus one
10      big-endian
11      signed
14:12   role
15      enable
======= ==================================================

Both tables are admin only.

Book table
----------

The ``BOOK`` table (index = instrument, admin only) holds the entry in bits
223:0: bid price 31:0, bid size 63:32, ask price 95:64, ask size 127:96,
last trade price 159:128, last trade size 191:160 and update sequence 223:192.
On a write, bit 224 is ``FORCE``. A refused write ends with ``ERROR``.

Trigger tables
--------------

The ``SLOT`` table index holds the row in bits 8:0, the way in bits 11:9 and,
for a read, the bank in bit 12. Bits 15:13 are ignored. A write stores bits
285:0 (section 8.1) into the shadow bank of the row's owner. A strategy may
write and read only rows in its own range, and the owner field of its writes
is forced to its own ID. The admin may write any row and gives the owner in
the data.

The ``ARM`` table index is the instrument. A write sets one way: bit 0 valid,
bits 3:1 way, bits 12:4 row. A strategy may write a way that is free or names
a row in its own range, and may set it only to a row in its own range. A read
returns way k in bits 10k+9 to 10k (bit 10k+9 valid, bits 10k+8 to 10k the
row) and the pair in bits 94:80 (bit 94 valid, bits 93:80 instrument). For a
strategy, ways naming rows outside its range and the pair read as 0.

The ``PAIR`` table (index = instrument, admin only) holds the pair instrument
in bits 13:0 and its valid bit in bit 14.

Risk table
----------

The ``RISK_SLOT`` table index is the slot, relative to the share for a
strategy and global for the admin. Bits 33:32 give the operation, as listed
below. The quantity is in bits 31:0 and the side in bit 34.

== ======== ============================================================
Op Name     Action
== ======== ============================================================
0  read     returns exposure in bits 31:0 and position in bits 95:64
1  fill     exposure minus quantity, position plus (buy) or minus (sell)
2  cancel   exposure minus quantity
3  set      admin only, exposure from bits 31:0, position from 95:64
== ======== ============================================================

Transmit tables
---------------

The ``TEMPLATE`` table index is template*4+chunk, and bits 255:0 hold template
bytes 32*chunk to 32*chunk+31, byte 0 in bits 7:0. The ``SESSION`` table index
is the session number. It holds ``SND_NXT`` in bits 31:0, ``ACK`` in 63:32,
``WINDOW`` in 79:64, ``CLORD`` in 127:96 and ``IPID`` in 159:144. On a write,
bits 132:128 select which of the five fields are written, in that order. A
write of ``SND_NXT``, ``CLORD`` or ``IPID`` while a frame of the port is
granted or on the wire waits until the frame has ended or been aborted, so a
rollback never overwrites it. A write accepted in the few cycles before a
frame's Start takes effect before or after that frame, in a free order, and
the frame carries wholly the old or wholly the new values. Both tables are
admin only and must be addressed to the order port that carries the session.

Requests that meet
==================

The outcome wherever two requests can meet on one resource is listed below.

====================================================== ==============================================
Requests                                               Outcome
====================================================== ==============================================
Two messages update one instrument, at any spacing     applied in message order, each sees all earlier
Host book write and a message on one instrument        applied in the order they reach the book. The
                                                       host write waits for a cycle with no message
                                                       and is refused if the entry is newer
Leg update and a leg read of that entry (spread)       the read sees the update when its instrument
                                                       field is received at V or later (section 7),
                                                       and the entry before it otherwise
Leg read and a stale cause or ``CLEAR`` of the leg     the read takes the leg feed's stale state and
feed (spread)                                          leg frame verdict of its own cycle, R + 6
                                                       (section 7). The outcome is free only where a
                                                       gap's cycle is open
Order and host fill, cancel or release on one risk     applied one after the other, orders first in a
slot                                                   cycle, and each sees the other's result
Two strategies on one session                          one frame at a time, round robin. Sequence
                                                       numbers follow the order of the frames
Orders of two strategies reach an idle port in one     the rotating pointer picks one, and the other
cycle                                                  is granted for the first Start after that frame
``SESSION`` write while orders are queued              queued orders keep their session and port, and
                                                       the next arrival takes the new session
Two ways of one strategy fire on one message           first in time, then lowest way, the rest counted,
                                                       and free between ways whose deciding bytes are
                                                       received at most 3 cycles apart (Evaluation)
Bank switch and a firing trigger                       the message uses the banks sampled at its
                                                       packet's start
Both lines present a packet in one cycle               a packet that holds H first, line A first
                                                       between equals
Two feeds fire one strategy in one cycle (spread)      feed 0's order first, feed 1's a cycle later.
                                                       A third order finding the wait register full
                                                       is rejected as queue full, or with reason 10
                                                       when its frame is known bad. The wait register
                                                       is full when both feeds fired the strategy in
                                                       the previous cycle, or when it was full then
                                                       and either feed fired
Two strategies write one arm-list way                  the first command served wins, the second finds
                                                       the way taken and is refused
Commands of two windows                                one at a time, round robin, in a free order
Configuration write and a message reading the entry    the message sees the entry wholly before or
                                                       wholly after the write, in a free order
Histogram write and a sent order on one bin            applied one after the other, in a free order
Register write and a read of the same register         a read whose address is accepted after the
                                                       write response returns the written value. One
                                                       accepted earlier returns either value, in a
                                                       free order
``WEIGHT`` write and a scheduler decision              the decision uses the weight answered before
                                                       its cycle (Scheduling)
====================================================== ==============================================

Reaction
========

Reaction is counted from the receive cycle carrying the last byte that the
firing trigger depends on at the XGMII pins to the transmit cycle carrying
the order's Start character, on an idle session and port. The target is at
most 16 cycles, also when the instrument field is the deciding field. The
byte counted is that of the copy the arbiter delivers, which need not be the
copy whose byte was received first when PCS gaps fall differently on the two
lines.

Waits outside the target
------------------------

An order that waits for one of the causes below is outside the target, but
its wait is still bounded. Each cause ends in a known cycle, its release.
The order's Start character follows the latest release that applies by at
most 16 cycles, plus 4 cycles and 38 cycles for every frame that its port
has on the wire at that release or sends ahead of it, plus every cycle of
the order's wait in which ``xgmii_tx_ready`` of its port is low. The 38
cycles are the longest frame an order port sends (a 128-byte host frame
with preamble and FCS) and the 12-byte gap. The release of each cause is
listed below.

=========================================== ==================================================
Cause                                       Release
=========================================== ==================================================
Packet held ahead of H for a hole           the cycle the decoder reads the deciding byte,
                                            after the hole is filled or becomes a gap, which
                                            is at most ``HOLE_TIMEOUT`` cycles after it
                                            opened when the timer runs
Packet held behind a decoded packet whose   the cycle the decoder reads the deciding byte,
verdict is pending                          after that verdict, which comes at most 8 cycles
                                            after the pending frame's last FCS byte
Packet held while the decoder reads an      the cycle the decoder reads the deciding byte,
earlier packet from a buffer                after it has read the earlier packet
Packet read from its buffer for another     the cycle the decoder reads the deciding byte
reason of section 5 (header fields close
to the first message byte)
Port sent a frame that ended less than 4    the deciding byte, with the frames ahead counted
cycles before the deciding byte, or is      as above
sending one
Session held by its full transmit ring      the response of the ``RING_TAIL`` write that
                                            frees room in the ring
Session throttle or strategy share bucket   the cycle in which both hold one frame, at their
                                            programmed rates after the frames they last gave
Port soft reset                             the second cycle after ``PORT_RESET`` clears
Order queued behind its own strategy's      the cycle it reaches the head of its queue
earlier orders
Session held by its full record queue       the cycle the event master takes a record of the
(section 12.2)                              session
Port's list of 32 pending orders full       the verdicts of the oldest pending order's frames
(section 11.3)
Order of feed 1 whose strategy fired on     the cycle after the deciding byte (spread, the
feed 0 in the same cycle                    wait register of section 16)
=========================================== ==================================================

The decoder reads a held packet from its elastic buffer no slower than four
bytes a cycle from its release, after the packets ahead of it. A hole opens
at the good verdict of the held packet past H, and a gap is taken under the
rules of section 5.1, so a packet behind several holes waits for each in
turn.

Errors
======

Every error case has one action, as listed below.

=============================================== ==============================================
Case                                            Action
=============================================== ==============================================
Runt, oversize, Error character, bad FCS, bad   bad verdict, counted (``RX_BAD``), orders of
UDP checksum or length                          the frame dropped, aborted or late-failed
IPv4 checksum, options or fragment              frame dropped before the payload
Duplicate packet                                dropped, counted (``DUP_COUNT``)
Gap, bad verdict after decode                   feed stale, gap and stale events (``GAP_COUNT``)
Packet waiting in a full buffer                 copy lost, a decoded copy's range reported
                                                with cause 4 (``GAP_COUNT``)
Line 4,096 messages behind                      line dead, dead event
Unknown type, bad length                        message or rest of packet skipped (``UNKNOWN``,
                                                ``TRUNC``)
Instrument out of range                         no update, no trigger (``OOR_COUNT``)
Risk limit, bucket, kill                        order rejected, reject event
Queue full                                      order rejected by the gate, reject event
Time-to-live, kill or bad verdict while queued  order dropped, exposure released, reject event
Firewall violation                              SLVERR, no change (``FW_COUNT``)
Port soft reset during an order                 Error character, sequence rolled back, aborted
Host frame over 128 bytes                       dropped, counted (``TX_REFUSED``)
Host receive buffers full, or frame over 2 KiB  frame dropped whole, counted (``RX_DROP``)
Strategy ring full or write error               record dropped, counted (``RING_DROP``)
Session ring full or write error                session grants held, nothing dropped
``CLEAR`` naming an old generation              ignored
=============================================== ==============================================
