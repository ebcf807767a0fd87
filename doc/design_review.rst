.. ===========================================================================
.. design_review.rst : review findings and the tests that cover them
.. ===========================================================================

=========================
ussuri-t2t Design Review
=========================

.. sectnum::

Plan review
===========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below came with a failing case, was
confirmed against the plan and fixed in it. The last column names the test or
run that covers the finding in this repository. Tests are named as printed by
``make test`` (top-level tests without a prefix, unit tests as ``test-<unit>``,
spread top-level tests from ``make VARIANT=spread test-top``). No finding is
open.

.. list-table:: Findings of the plan review
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - One field a cycle with no message identity: back-to-back 16-byte
       messages starting mid-beat priced message m with m+1's fields.
     - high
     - Per-message field records with a message ID, up to four fields a
       cycle.
     - ``r1_lane2``
   * - R2
     - A trigger on book values was evaluated before the ask of a 24-byte
       quote had arrived, seeing new bid with old ask.
     - high
     - Book values count as read only after the type's last book-role field.
     - ``r2_ask_late``, ``test-book``
   * - R3
     - The cross-venue pair was writable by any strategy that armed the
       instrument, so one desk changed another desk's leg.
     - high
     - Pair table admin only. Each slot names its expected leg, and a
       mismatched leg term is false and counted.
     - ``r3_firewall``, ``sp_leg``, ``test-trg``, ``test-host``
   * - R4
     - The bank switch at the decoder's packet start overtook the previous
       packet's last message in the trigger pipeline, and shadow writes could
       land in a bank being activated.
     - high
     - Bank bits sampled at packet start travel with each message, a
       switch-done status is kept and shadow writes are refused while
       pending.
     - ``bank_switch``, ``bank_switch_ebuf``, ``test-trg``
   * - R5
     - A host book write in a free cycle was overwritten by an in-flight
       message's write-back built from the old entry.
     - medium
     - Host book writes go through the merge pipeline with every role set.
     - ``r5_host_book``, ``test-book``
   * - R6
     - A bad verdict arriving while an order was in the risk stages let the
       order out unreported.
     - high
     - Verdict scoreboard consulted at every stage until the order
       completes.
     - ``r6_fcs_on_wire``, ``r6_fcs_late``, ``r6_fcs_late_kill``,
       ``r6_bad_queued``, ``rx_checks``, ``test-trg``, ``test-risk``,
       ``test-sched``, ``test-txb``
   * - R7
     - Sequence numbers reported only through strategy rings, which drop
       when full, so the host could not retransmit.
     - high
     - Per-session transmit ring that never drops. A full ring holds the
       session's grants.
     - ``ring_session_full``, ``ring_session_random``, ``test-host`` (rings
       of 2, 4 and 1,024 records with random tail writes, hold checked in
       every cycle)
   * - R8
     - A stale clear after gap G1 removed a newer, unread bad-frame cause.
     - high
     - Stale generation count. A clear must name the current generation.
     - ``ab_stale_gen``, ``test-arb``
   * - R9
     - A port soft reset ended an order with an Error character but did not
       roll back its sequence number.
     - high
     - A frame cut short by soft reset takes the abort path.
     - ``port_reset_order``, ``soft_order_mid``, ``test-txb``
   * - R10
     - Dead and gap decisions acted on headers before the verdict, so one bit
       error killed a line or moved H far ahead.
     - high
     - Arbiter state changes only on a good verdict, and held packets with a bad
       verdict are discarded.
     - ``ab_bad_decoded``, ``ab_held_bad``, ``ab_held_rollback``,
       ``test-arb``
   * - R11
     - One decide point per type made a trigger on early fields wait for a
       late field: 19 to 20 cycles for a 36-byte type.
     - high
     - Each way evaluates when its last field completes.
     - ``r11_long_type``, ``test-trg``
   * - R12
     - Weighted round robin with one frame per visit gave equal shares, and
       weight-scaled quanta made a weight-1 strategy wait four frames.
     - high
     - Quantum of weight times a quarter frame. An idle strategy keeps one
       maximum frame of credit.
     - ``test-sched`` (100,000 slots), ``fair_share`` and
       ``weighted_share`` (spread, 10,000 slots), ``isolation``
   * - R13
     - Every large memory was planned 1R1W, which the ASAP7 macros do not
       offer at that size.
     - high
     - 1R1W only for book, leg mirror, risk slots and FIFOs. The elastic
       buffers are one-port and double width, and both banks share one slot
       word.
     - memory table of the Sign-off Results (Memories), ``make pnr`` of
       ``ut_time`` and ``ut_host_rx`` with their macros behind the RAM
       wrappers. The book and leg mirror have no ASAP7 macro of their shape
       and are not laid out
   * - R14
     - Two messages of different layouts put their instrument fields a cycle
       apart, inside the previous write-back, and an update was lost.
     - high
     - The merge forwards from every update in flight, and reads may launch in
       any cycle.
     - ``r14_one_cycle``, ``sp_same_instr``, ``test-book``
   * - R15
     - Rejects on every message from every strategy exceed the event
       master, so most were never logged.
     - medium
     - Rejects of one strategy and reason are coalesced into counted
       records.
     - ``reject_coalesce``, ``test-host``

Second review
=============

A second reading of the plan against the requirements found the cases
below. They are settled in the specification and covered as listed.

.. list-table:: Findings of the second review
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A spread trigger on a good feed 0 message read a leg price that a bit
       error on feed 1 had corrupted, and kept reading it while feed 1 was
       stale.
     - high
     - Leg terms are false while the leg's feed is stale. Each leg mirror
       entry keeps the 16-bit serial of the frame that last wrote it, and an
       order that read an entry holding the serial of the leg feed's pending
       frame depends on that frame until its verdict is known good. An entry
       of a host write carries none.
     - ``s1_leg_bad``, ``s1_leg_idle`` (spread), ``test-trg`` and
       ``test-book`` (spread)
   * - S2
     - A host refresh from a snapshot at sequence 200 overwrote a feed
       update at 205 on the same instrument.
     - high
     - A host book write carries its snapshot sequence and is refused when
       the entry is newer. A force bit overrides.
     - ``s2_book_snapshot``, ``test-book``
   * - S3
     - Restoring a full frame of credit to an emptied queue let one strategy
       take 80% of a shared port against an equal one.
     - high
     - An idle strategy earns its normal quantum per round, capped at one
       maximum frame. Full credit comes back only after one maximum frame
       time with no grant and an empty queue.
     - ``s3_equal_share``, ``test-sched``
   * - S4
     - A bank switch stayed pending on a quiet feed, locking the strategy's
       tables on every feed.
     - high
     - A switch completes at once on a feed with no packet in progress.
     - ``sp_bank_quiet``, ``test-trg``
   * - S5
     - The band mid after the message needs fields that arrive after the
       reaction target for a long message.
     - high
     - The band uses the stored mid before the deciding message, with
       earlier messages forwarded.
     - ``s5_band_mid``, ``test-trg``
   * - S6
     - A throttled order could be dropped on the verdict of a later frame
       that reused its deciding frame's tag.
     - medium
     - An order keeps its own final verdict once known and stops consulting
       the scoreboard.
     - ``s6_tag_reuse``, ``test-trg``, ``test-sched``, ``test-txb``
   * - S7
     - A weight-4 strategy firing on every message delayed a weight-1
       strategy that had just sent by up to four frames, and the transmit
       unit raised ready two cycles late after every frame (a rise of 79
       cycles against 39).
     - high
     - Full credit after one idle maximum frame time, and ready raised two
       cycles before the gap ends so that the next frame is chosen when the
       wire frees.
     - ``isolation``, ``isolation_mixed``, ``test-sched``, ``test-txb``
       (both builds)
   * - S8
     - A line that lost a packet kept arriving first, and the bypass,
       chosen at the Start character on a predicted duplicate, read its
       first arrival from the buffer (19 cycles). The line that sent a bad
       frame stayed marked lagging after the rollback in the same way.
     - high
     - The arbiter decides each packet on its sequence and count fields
       and strips the header before the decoder, so no prediction is made.
     - ``test-arb`` (first-arrival cases), ``r6_fcs_on_wire``,
       ``r6_fcs_late``, ``r6_bad_queued``, ``ab_corrupt_seq``,
       ``reaction_sweep``
