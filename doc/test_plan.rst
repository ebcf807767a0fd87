.. ===========================================================================
.. test_plan.rst : tests, cover points and planned cases
.. ===========================================================================

======================
ussuri-t2t Test Plan
======================

.. sectnum::

Environment
===========

Unit tests are SystemVerilog testbenches under ``dv/unit``, one per unit,
each with its own reference code. The top-level tests run the whole block in
a C++ Verilator harness (``dv/harness``) against the transaction-level model
(``dv/model``), which is written from the interface specification. Every run
starts from random initial state with assertions on, and a cycle watchdog
ends a hung run as a failure. ``make test`` runs the unit tests of every unit
in both builds and the top-level tests of both builds.

The ``ut_host`` testbench addresses the block through the software register
header (``sw/ut_regs.h``). A small DPI-C file compiled into the bench
includes the header and returns its offsets, masks and field macros by name,
so a wrong offset or field in the header fails ``make test-host``.

Top-level tests
===============

The top-level tests of the quote build are listed in
``dv/tests/cases/tests.txt`` and those of the spread build in
``dv/tests/cases/tests_spread.txt``, one line each with the test's name and
its harness options. The scapy script ``dv/tests/cases/cases.py`` writes the
packets and the configuration of each test. ``make test`` has it write the
tests of the two lists, and ``make perf`` the long runs of
``dv/tests/cases/tests_perf.txt`` and ``dv/tests/cases/tests_perf_spread.txt``.
A test that fails and is listed with its reason in
``dv/tests/known_issues.txt`` is still run and is printed as ``KNOWN``. Every top-level run checks the invariants of the requirements:
each order traces to one accepted message and one armed trigger that the
model confirms, and each session's frames carry contiguous sequence numbers.
The sequence check reads the wire alone. Every good order or host frame of a
session must carry the number that follows the previous good frame of the
session, and a frame cut with an Error character the number that the next
good frame reuses. A run fails at the first frame that breaks this, and also
when it checked no frame while the model passed orders. Every order is checked
on its own against its strategy's kill switch,
quantity and notional limits and token bucket, while the band, exposure and
position decisions are checked by matching the model's.

Where queues may overflow, a frame that fits several identical open orders
of one strategy goes to the first of them whose own bound (Interface
Specification, Reaction) it meets, and the orders before it count as
rejected for a full queue. Every sent order is checked against its own
bound. An order of a strategy that fired in several ways may be sent as any
way that the model cannot rule out, and ``EXTRA`` is compared as a range
until the frame shows which way was sent. Counters whose outcome the
specification leaves open are compared the same way.

Register map and register port
------------------------------

The cases below access the registers through the names of the register
header, so that a wrong offset or field in the header fails them. Each runs
in both builds and checks every read against the Register map section of
the Interface Specification.

.. list-table:: Register cases
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Case
   * - ``reg_map``
     - Every register of the global window and of the last strategy's window
       from reset: reset values, a pattern and its complement in every
       register (read-only and undefined bits unchanged, and no register
       written through another's offset), offsets without a register and
       instances the build lacks, write strobes, soft reset bits, refused
       accesses and ``FW_COUNT``, commands to units and tables the map does
       not list (``ERROR``, staging registers unchanged), the kill and bank
       switch status, full and write-one-to-clear ring status bits, and the
       clock's cycle count, rate, signed adjustments and latched high word.
   * - ``axil_read_pipeline``
     - Reads issued back to back with up to 16 outstanding, refused ones
       among them, each response in order with its value.
   * - ``axil_rready_hold``
     - As ``axil_read_pipeline``, with ``RREADY`` low in about four cycles of
       five, so that ``RVALID``, ``RDATA`` and ``RRESP`` must hold until taken.
   * - ``axil_mixed_rw``
     - Writes and reads of one window in the same cycles, a write and a read
       of one register placed from 3 cycles apart either way (old or new
       value, new once the read follows the write response), ``BREADY`` and
       ``RREADY`` low at random, and a second ``CMD`` write in the cycle
       after the first (refused while the first is busy, with ``CMD`` and
       ``CMD_STATUS`` showing which command ran).
   * - ``axil_counters_traffic``
     - Counters of a feed, two ports and a strategy read back to back under
       feed traffic, each never lower than its earlier read.

Cases of the frame verdicts, arbiter, scheduler and event rings
===============================================================

The cases below were written from the specification before the logic they
test, and each is now a top-level test. A test listed in
``dv/tests/known_issues.txt`` fails on the present RTL for the reason given
there.

.. list-table:: Cases and their tests
   :header-rows: 1
   :widths: 22 50 28

   * - Feature
     - Case
     - Tests
   * - Frame verdicts
     - A feed FCS failure during the order frame (Error character, sequence
       rolled back), after it (late fail, with and without kill on late
       fail), and while the order is queued (R6). An order that knows its
       good verdict keeps it when a later frame with the same tag is bad
       (S6).
     - ``r6_fcs_on_wire``, ``r6_fcs_late``, ``r6_fcs_late_kill``,
       ``r6_bad_queued``, ``s6_tag_reuse``
   * - Leg verdict
     - Spread build: a feed 0 trigger that read a leg of a feed 1 frame whose
       FCS fails is dropped (S1), also when it reads the leg after the leg
       feed delivered its last message and before the frame's verdict. A
       leg read sees a leg message's write from the cycle the specification
       gives, also while the writing frame is still arriving, and depends on
       that frame's verdict (``reaction_sweep``, spread). The leg read takes
       the leg feed's stale state and the leg frame's verdict in its read
       cycle, so reads placed across the end of a bad leg frame are sent with
       the dependency, rejected with reason 10 or not fired as the Book
       section gives.
     - ``s1_leg_bad``, ``s1_leg_idle``
   * - Stale generation
     - Two stale causes, and a clear naming the older generation is ignored
       (R8). A clear accepted while buffered packets of the stale feed are
       read: an order whose deciding byte can be read in the 8 cycles before
       the write is free, one read after it is sent and one read earlier is
       not. A clear accepted while packets of the stale feed pass at once,
       each firing strategy firing in two ways whose deciding bytes are 3
       cycles apart, so that the frame of either way is accepted where the
       first is free or the two may fire in either order, and no other
       frame is. A clear naming the generation before the current one,
       accepted among such packets, fires nothing, also for the ways that
       the model held back for it.
     - ``ab_lost_both``, ``ab_stale_gen``, ``stale_clear_held``,
       ``stale_clear_two_ways``, ``stale_clear_old`` (both builds)
   * - Verdict commit
     - A corrupt sequence field with a bad FCS changes neither H nor a line's
       dead state, a bad verdict after decode rolls H back, and held packets
       with bad verdicts are discarded (R10). Both copies of a packet fail,
       with the second copy 0 to 12 cycles behind. It is decided in the
       cycle after the rollback, so a copy whose verdict arrives by then is
       dropped as bad and a later one is a second bad range.
     - ``ab_corrupt_seq``, ``ab_bad_decoded``, ``ab_held_bad``,
       ``ab_held_rollback``, ``ab_both_bad`` (both builds)
   * - Packet cut short
     - A line A copy that holds H ends right after its sequence and count
       fields, inside the rest of its header, in the beat of its first
       message byte just before that byte, or with the first message's length
       and type bytes. H moves past its messages, none is delivered, no gap
       or stale record is written and line B's later copy counts as a
       duplicate. The model's H and the block's ``NEXT_SEQ``, ``MSG_COUNT``,
       ``DUP_COUNT``, ``GAP_COUNT`` and ``TRUNC`` are compared. A copy that
       ends after the first message's length field counts in ``TRUNC``,
       while the count of a copy that ends on a message boundary or inside
       its header is left open. Copies that carry their header and no
       message bytes, each right before a whole packet and one of them read
       from its elastic buffer, change no book entry and fire nothing
       (Layout A, and Layout B with Ethernet padding on feed 1 of the spread
       build).
     - ``ab_cut_header``, ``ab_cut_first_beat``, ``ab_empty_packet`` (both
       builds)
   * - Long packets
     - With ``MAX_LEN`` at 9,000 on both lines, packets of 1,480 to 4,000
       payload bytes hold beats and then one quote that ends the payload,
       line B 2,000 cycles behind line A, so every packet passes at once.
       Every message is decoded, ``TRUNC`` stays 0, every quote updates the
       book and fires, and line B's copies are duplicates. A 4,000-byte
       packet held ahead of H in an empty buffer is read from it whole once
       line B fills the hole. A held copy of 8,300 bytes fills its 8 KiB
       buffer before its end and is lost, and line B's copy passes at once,
       uncut.
     - ``tb_arb``, ``long_packet``, ``long_packet_held``,
       ``long_packet_lost`` (both builds)
   * - Gap arbitration
     - B fills a gap that A later duplicates, hole timeout, a full buffer, a
       line 4,096 messages behind declared dead and its return, reordering,
       and random loss and bit errors on both lines. Orders of one strategy
       from a packet read from an elastic buffer and from the other feed
       leave in the order the decoder delivers their deciding bytes. Both
       feeds of the spread build carry the same generated messages, so one
       strategy fires on both feeds within a cycle or two.
     - ``ab_fill``, ``ab_hole_timeout``, ``ab_hole_wait``,
       ``ab_timer_rollback``, ``ab_buffer_full``, ``ab_dead_line``,
       ``ab_dead_line_a`` (both builds), ``ab_reorder``, ``ab_random``,
       ``held_cross_feed`` (both builds), ``ab_random_cross_feed``,
       ``ab_random_twin_orders`` and ``ab_random_held_order`` (spread,
       ``ab_random`` at other seeds)
   * - Dead line records
     - Line B of feed 0 is silent while line A delivers 4,200 messages, and
       in the spread build line A of feed 1 then likewise. A packet lost on
       the live line is a gap of cause 2. Every ring gets one dead record
       per feed, with the feed in bit 8 of bytes 12..15 and the line in bit
       9, and gap and stale records of that feed with bit 9 clear.
     - ``tb_host``, ``dead_record_line`` (both builds)
   * - Deficit round robin
     - 16 equal strategies saturating one session over 100,000 slots, each
       within 2% of its share, and weights 1 to 4 within 3% (R12). Strategy
       A firing once per frame time against a saturating equal strategy B
       gets half the port (S3).
     - ``fair_share``, ``weighted_share`` (10,000 slots),
       ``fair_share_full``, ``weighted_share_full`` (100,000 slots, in
       ``make perf``, also with the 8 strategies of the quote build),
       ``s3_equal_share``
   * - Weight timing
     - Two strategies saturate one session whose port's PCS is always
       ready, one at weight 4 and one at weight 1. Pairs of ``WEIGHT``
       writes raise the second to 4 and return it to 1, with the raise
       answered a cycle before, in or a cycle after a decision cycle (two
       cycles before a Start), and then likewise the return. The grants of
       each placement match the model's deficit round robin, which credits
       each decision with the weights whose write response was first valid
       in an earlier cycle.
     - ``weight_timing`` (both builds)
   * - Throttles and queue limits
     - Session throttle and share bucket rates, time-to-live and kill flush
       of queued orders.
     - ``session_throttle``, ``share_bucket``, ``ttl_flush``, ``kill_flush``
   * - Isolation
     - A strategy firing on every message raises another's worst reaction
       by at most one maximum order frame plus the inter-packet gap, also
       for a victim of weight 1, 2 or 4 firing at random times on the
       aggressor's session or another session of the port.
     - ``isolation``, ``isolation_mixed``
   * - Host frames
     - Session frames patched with ``SND_NXT`` and ``IPID`` between orders,
       a retransmission, a non-IPv4 frame, a frame addressed by port, the
       128-byte limit, and host-path frames of every port on ``m_axis``.
       Host frames on a session where orders of four strategies wait, each
       granted within four grants of the port.
     - ``host_tx``, ``host_tx_arp``, ``host_tx_port``, ``host_rx``,
       ``host_contention`` (both builds)
   * - Event and session rings
     - Ring wrap with the phase bit, a full ring and its drop count, gap and
       stale records, a full session ring holding its grants (R7), rejects
       on every message coalesced (R15), histogram totals and window
       isolation. Random host tail writes on session rings of 4 and 1,024
       records with orders and host frames on both sessions. Sent records
       of orders decided on either feed, each with its own feed bit.
     - ``ring_wrap``, ``ring_full``, ``ring_gap``, ``ring_session_full``,
       ``ring_session_random``,
       ``reject_coalesce``, ``hist_totals``, ``window_isolation``,
       ``ring_feed_sent`` (spread)
   * - Ring records
     - The host memory answers SLVERR to the second record of a session ring.
       The session is held with ``RING_STATUS`` bit 1 set and ``RING_HEAD`` on
       the failed record, and after the host clears the error the record is
       written again to its own slot with the same bytes. When the error
       response comes 80 cycles late, the records issued behind the failed one
       are written again after it. While session 0's error is set, another
       session of its order port sends within the reaction target and its
       records are written, and so does a session of another order port
       while session 0's four records in flight are parked. Random write
       errors on two or three sessions at once leave every session without an
       error within the reaction target and every ring whole. While host
       memory takes no event write, a session sends at most eight frames and
       the other sessions of its port are not held by it, and a ring turned
       off while its session's records are parked discards them, releases the
       session and starts again from its head once set up again. An aborted
       order followed on its port by a sent order, and a sent order followed
       by an aborted one, each while the gap and stale records of a bad
       frame wait, and two strategies of one order port sending while feed
       1's records wait (spread). Every sent,
       aborted and late-fail record the block owes a ring with room is there,
       and ``RING_DROP`` counts only gap and stale records that a newer one of
       the feed may have replaced. Every field of every record is compared: the
       ring's own strategy in every kind, the late-fail record's TCP sequence
       number, the aborted record's price, quantity, client order ID and TCP
       sequence number, gap, stale and dead records with no stamp and a gap
       record with no count, stamps within four cycles of the clock at their
       Start characters and the two stamps of a record within a cycle of the
       distance between its Start characters, a transmit stamp of 0 in the
       session and aborted records of an order aborted before its Start, which
       the PCS reaches by holding the port for 4 cycles after each frame. Three
       stale causes before a ``CLEAR`` leave three stale records with
       generations 1, 2 and 3.
     - ``tb_host``, ``ring_session_error``, ``ring_session_error_behind``,
       ``ring_error_other_session``, ``ring_error_other_port``,
       ``ring_error_random``, ``ring_queue_bound``, ``ring_error_disabled``,
       ``ring_abort_then_sent``,
       ``ring_sent_then_abort``, ``ring_late_fail_fields``,
       ``ring_feed_fields``, ``ring_abort_early``, ``ring_stale_causes``
       (both builds), ``ring_two_strats_port`` (spread)
   * - Way counters
     - Three ways of one strategy fire on one message in one cycle, and two
       ways of another strategy have a pair mismatch in one cycle, so the
       trigger unit reports 2 extra ways and 2 leg misses for that cycle.
       One cycle in which several ways of one strategy are reported by
       every feed adds the sum of the feeds to ``EXTRA`` and ``LEG_MISS``.
     - ``tb_trg``, ``tb_host`` (both builds)
   * - Leg miss
     - A leg term on an instrument whose pair is not valid is false and
       counts no leg miss, nor does one whose pair equals the slot's
       ``LEG``. A valid pair that differs from ``LEG`` counts one in either
       build, and in the spread build the equal pair fires.
     - ``tb_trg``, ``leg_miss_unset`` (both builds)
   * - Reaction
     - Random A/B lag per packet with either line leading, a bad leading
       copy, loss and bad FCS on both lines, PCS gap cycles, packets of one
       to twelve messages, and a deciding path per strategy. Every order on
       an idle port and session meets 16 cycles, and the worst of each path
       is printed with its pattern. An order that waits for a cause the
       target leaves out (held behind a pending verdict, held ahead of H for
       a hole, held while the decoder reads a buffer, port busy within 4
       cycles, ring tail wait, throttle or share bucket, soft reset) must
       start within the bound of the specification's Reaction section for
       the causes that apply, and fails past all of them. A late order is
       counted in the class that explains most of its wait, and every test
       prints the worst of each class beside its bound. At other seeds a
       bad verdict cuts an order in the cycle after its Start character,
       and a copy with a bad FCS is decoded while the feed is stale from an
       earlier cause, with the rings of strategies 5 and 6 and their
       sessions enabled. In the spread build a free order from a buffered
       copy is followed by orders of the same strategy that are identical
       to it.
     - ``reaction_sweep`` (both builds), ``reaction_sweep_full`` (in
       ``make perf``), ``reaction_sweep_early_cut`` and
       ``reaction_sweep_stale_reject`` (quote), ``reaction_sweep_optional_head``
       (spread), the sweep at other seeds
   * - Reaction after a decoder stall
     - A layout whose messages X, Y and Z put the instrument fields of X and
       Y in one 32-bit word ahead of a firing X', against control packets
       with X' at the same offsets and no such word. The order port's PCS is
       always ready, or keeps its gap pattern so that a gap cycle falls at
       every offset from the deciding byte. Random packets of such messages
       at random spacing with either line leading, and back-to-back packets
       at line rate. Every order on an idle port meets 16 cycles, which
       leaves no exception for a decoder stall.
     - ``tb_dec``, ``tb_arb``, ``dec_stall_ready``, ``dec_stall_gaps``,
       ``dec_stall_random``, ``dec_stall_line_rate`` (both builds)
   * - Line rate
     - Every trigger slot armed (512 instruments times 8 ways), messages over
       armed and unarmed instruments, packets of one message up to the
       largest, both lines active with skew.
     - ``line_rate``

Formal proofs
=============

SymbiYosys proves the rules below at reduced sizes on the committed RTL.
``make formal`` runs every proof with its covers, ``make formal-ci`` runs
``txb_session`` and ``sched_remap`` without covers, and each prints
``PASS formal-<name>`` or ``FAIL formal-<name>: <reason>``. A time-out, an
undecided result or a missed cover fails. Each proof lives in its folder under ``dv/formal``, and each
property is written again as concurrent SVA in ``dv/checkers/ut_<unit>_prop.sv``,
which the unit benches and the harness compile. The proofs are listed below.

.. list-table:: Formal proofs
   :header-rows: 1
   :widths: 14 44 14 16 12

   * - Proof
     - Properties
     - Method
     - Reductions
     - Result
   * - ``txb_session``
     - After an aborted frame ``SND_NXT``, ``CLORD`` and ``IPID`` of every
       session of the port equal their values at the take. A host session
       write is applied whole and never falls inside a frame. One
       reservation at a time, one commit per frame, rollback only after a
       commit.
     - PDR
     - quote counts, first order port
     - PASS, 8 min
   * - ``host_firewall``
     - With every write carrying strategy ID A and no admin bit, every
       register of strategy V reads its reset value in V's window and in
       the global window, V's limits keep their reset values, every table
       command carries A without the admin bit, and no port's soft reset
       leaves its reset value.
     - BMC, depth 21
     - 2 strategies, 2 sessions
     - PASS, 20 min
   * - ``sched_wait``
     - A strategy that bids on its port without a break is granted within 6
       grants of the port. No grant goes to a strategy whose kill switch is
       set or was set while the order was queued, or to a held session. A
       host grant is decided only while the port's host request and ready
       are set, with the kind and session of that request, and is held
       unchanged until it is taken.
     - PDR
     - 2 strategies, 2 sessions, 1 order port
     - PASS, 3 min
   * - ``sched_remap``
     - The bounded wait of ``sched_wait`` with the session map free to move
       in every cycle.
     - PDR
     - as ``sched_wait``
     - PASS, 8 min
   * - ``arb_order``
     - Every delivered packet whose frame verdict is good starts at or after
       the end of the last good packet, so good messages leave in order and
       at most once. No packet is delivered while another waits for its
       verdict. Every message below committed H that a line carried in a
       good frame was delivered with a good verdict or lies in a reported
       gap or bad range (``a_no_loss``, ``a_committed_covered``).
     - BMC, depth 14
     - buffers of 4 words and 4 packets, 1-word packet room, sequence
       numbers 0 to 15 and 4,096 to 4,111, counts 0 to 3, decoder always
       ready
     - PASS, 9 min

In ``host_firewall`` no record, reject, late fail or feed event names V,
because those reach V's counters and ring by design, and reads of any user
observe the registers one at a time. A register write followed by a read of
V takes about 8 cycles and a table command with its acknowledgement about
12. A record of A's ring retires at step 17 and V reads its window after it
at step 18, so depth 21 checks the properties for two cycles past that read.
``PORT_RESET`` is loaded a cycle ahead of the other registers, from the
write that the AXI channels will complete in the next cycle, and a write of A
to it reaches that early decode at step 2. The soft reset property was seen
to fail when the early decode was given no firewall check.
In ``arb_order`` both lines send frames with a Layout B header and
one verdict per frame before the line's next frame, ``NEXT_SEQ`` is written
once, the decoder takes a beat in every cycle from the second cycle after
reset, as its ready flop does, and ``HOLE_TIMEOUT`` and ``CLEAR`` are free in
every cycle. Its covers reach the cases below by step 13, and depth 14 checks
every property in every step up to the last of them.

.. list-table:: Cases reached by ``arb_order``
   :header-rows: 1
   :widths: 60 20

   * - Case
     - Step
   * - Rollback that takes H back, packet that starts with a skip
     - 5
   * - Good packet after its verdict, rollback, gap on the hole timer
     - 6
   * - Full buffer and a gap that it causes, stale cleared by ``CLEAR``,
       a message due under the no-loss property
     - 7
   * - Dead line (a gap to 4,096 or more past its position)
     - 8
   * - Second good packet, a message of a good frame covered only by a gap,
       dead line returned by ``CLEAR``
     - 9
   * - Copy lost when it fills its buffer before its end
     - 13

The buffer sizes are set through the arbiter's ``PKT_WORDS``, ``PKT_DEPTH``
and ``ORDER_DEPTH`` parameters and the proof's own ``UT_EBUF_BYTES``. At the
shipped sizes a full buffer needs 32 packets on one line, about 97 cycles,
which is out of reach of BMC. Three attempts at an unbounded proof found
none, so the proof is bounded. They are listed below with their run times.

.. list-table:: Unbounded attempts on ``arb_order``
   :header-rows: 1
   :widths: 36 32 32

   * - Sizes
     - Method
     - Outcome
   * - as in the table above
     - abc PDR
     - still at frame 5 after 16 min
   * - buffers of 8 words and 2 packets, 4-word packet room, 4 order
       entries
     - abc PDR
     - still at frame 7 after 31 min
   * - as the row above
     - k-induction, smtbmc with yices, depth 14, no helper invariants
     - after 23 min the induction step fails on ``a_waiting_in_order``;
       its counterexample was not examined and no helper invariants were
       written

For the PDR run at 8-word buffers the design is mapped to gates and every
undefined constant, such as an index past the end of a vector, is made a
free input, because ``abc`` takes no undefined bits.

The scheduler proofs pass orders only against a queue credit
and hold the weights. The bound of 6 is four visits of the lightest weight
plus the host's grant, and it was the smallest bound that held (5 failed)
before the idle refill, which only shortens waits. The SVA twin uses 4(N-1)
order grants plus one host grant in three for the full builds, which is 38
for 8 strategies and 80 for 16.

Mutant equivalence proofs
=========================

A surviving mutant that no test can kill is proved equivalent to the RTL,
with eqy where its partitions finish and with a SymbiYosys miter where they
do not, from the mutant's copy against the committed tree. The command of
each proof is kept with the mutant in ``dv/mutants/equivalent.txt``, and its
configuration in ``dv/mutants/eqy``. Both copies start from the state after
reset, so that a changed reset value is checked against the state that the
reset really leaves, and registers and RAMs without reset start at zero in
both. ``make mutants`` reruns every proof in CI. Each process of a proof is
limited to 1,200 CPU seconds (``MUTANT_PROOF_CPU``), a proof stopped by the
limit fails, and its output is kept in ``build/mutants/<id>.proof.log``. No
row is waived. The proofs are listed below, with their times at two jobs.

.. list-table:: Mutant equivalence proofs
   :header-rows: 1
   :widths: 14 22 64

   * - Mutants
     - Proof
     - Boundary
   * - M36, M62
     - ``txb_feed.eqy``
     - ``ut_txb`` as a feed port, with ``stx_o`` compared under
       ``stx_valid_o`` as the host and the histogram read it. 867
       partitions, 5 of them by PDR, in 5 min at one job and 3 min at two
       for each mutant.
   * - M68
     - ``txb_session_feed.eqy``
     - ``ut_txb_session`` as a feed port.
   * - M34
     - ``sched_arb.eqy``
     - ``ut_sched_arb``.
   * - M17
     - ``trg_way.eqy``
     - the present trigger way.
   * - M08
     - ``arb_skip.eqy``
     - ``ut_arb`` (feed 0), with ``ad_o`` compared whole. The skip register
       and the output state with its decodes are left unmatched, because a
       cut at the state would let it leave idle without the skip load that
       goes with it. 735 partitions, 11 of them by PDR, about 2 min of CPU.
   * - M10
     - ``dec_first_stamp.eqy``
     - ``ut_dec`` whole, with its type table. The first stamp and the
       message offset are left unmatched, because the stamp is read only
       while the offset is non-zero, and the selected stamp is matched.
       624 partitions, 1 of them by PDR, about 7 min of CPU.
   * - M21
     - ``risk_slot.eqy``
     - ``ut_risk_gate`` through ``ut_risk_gate_view.sv``, which compares
       ``pass_o`` only under ``pass_valid_o``, as the scheduler's queues
       read it. The four slot RAMs are replaced by ``ut_ram_1r1w_cut.v``,
       whose read data is one input shared by both copies and whose read
       and write requests are compared under their enables. 1,043
       partitions, none by PDR, about 6 min of CPU.
   * - M66
     - ``txb_host.sby``
     - ``ut_txb`` with ``PORT`` 0 and 2 (a feed port and the first order
       port), SymbiYosys. Described below, 76 CPU seconds.
   * - M65
     - ``sched_granted.sby``
     - ``ut_sched``, SymbiYosys. Described below.

A partition whose proof needs a reset value is given to PDR, because the SAT
strategy starts from any state and reports such a partition as not
equivalent. Each proof was also run against a fault that is not equivalent
(a killed row of the same file, or a hand fault on the same register in a
scratch copy) and reported a difference there.

The RAM models of M21 and M66 are sound because two RAMs that start equal
and receive equal requests, each compared only while its enable is set,
return equal read data, also the data held between reads.

M65, the reset value of the scheduler's granted flags, is proved with
SymbiYosys rather than eqy (``sched_granted.sby``, quote build). Eqy on
``ut_sched`` from the reset state makes 11,019 one-bit partitions and proves
about two a second, about 90 minutes for a run, and partitions collected per
submodule fail the SAT strategy for the reason above. The proof is a miter of
the original and the mutated ``ut_sched``, both started from the state after
reset, that compares the outputs and every register but the granted flags,
by k-induction at depth 2 with reset left free. The flags are read only in
the first cycle after reset, where every bid also needs a share bucket's ok,
still 0, so one cycle later the two copies hold the same state. The same
proof fails at its base case when the flags are compared too, and gives no
proof on the killed mutant M57. On the spread build its induction step did
not finish in 20 minutes, so the row names the quote bench only.

M66 loosens the load of the host buffer's parse registers, which then also
follow the buffer while a frame is written. They differ between the copies
only while the buffer is not ready, and ``ut_txb`` reads them only at a host
take. Two PDR tasks prove on the original that every host take finds the
buffer ready: on a feed port by the take condition, on an order port under
the assumption that a host grant comes only while ``host_req_o`` is set,
which is ``a_host_grant_requested`` of the transmit checker. The assumption
follows from ``a_host_grant_asked`` of ``sched_wait``, by which the scheduler
decides a host grant only while the port's ``host_req_o`` and ``ready_o``
are set and holds it unchanged until it is taken, and from
``a_host_request_held`` of the transmit checker, by which the request stays
up until its grant is taken. ``sched_wait`` proves its property at reduced
sizes, and the two assertions hold in every unit and top-level test. Two
miter tasks
then compare every register but the parse registers by k-induction at depth
2, with that take property assumed, and assert in each copy that the stream
ready is the inverse of full, that ready implies full and that a ready
buffer's parse registers hold its parse. Eqy is not used because its
partitions separate the take from the buffer state that the proof needs.
The same configuration fails on the killed row M61, and without the grant
assumption a bounded run finds a difference at step 9, so the mutant is not
equivalent at the bare ``ut_txb`` boundary with free grants.

Planted faults
==============

Besides the drawn mutants, ``dv/mutants/planted.tsv`` holds faults written by
hand where a behaviour matters that no drawn row reaches. The table has the
columns of the drawn one and its own ids (P01 on), and ``make mutants``
applies each fault to a copy, runs its test and reports the planted faults in
a line of their own. A planted fault must be killed, and none is waived.

.. list-table:: Planted faults
   :header-rows: 1
   :widths: 8 46 46

   * - Fault
     - Change
     - Test that kills it
   * - P01
     - The register read channel (``ut_host_axil``) starts the next read in
       the cycle in which the previous response is taken, so two reads can
       be performed two cycles apart, below the three cycles for which the
       counters' pending counts are sized.
     - ``test-host``. Its overlapping read cases present each read address
       while the previous response is pending and take some responses in
       their first cycle, and ``a_read_spacing`` of the host checker fails.
   * - P02
     - The event master discards the parked records of a session ring
       turned off while later records of the session are still in flight,
       and steps the ring's allocation pointer back over them.
     - ``test-host``. Its cases that turn a session ring off and on again
       behind a failed record find a slot passed by ``RING_HEAD`` unwritten,
       and ``a_retire_slot`` of the event master checker fails.

The overlapping read cases of ``tb_host`` read plain registers of every
window, counters that count in every cycle, and the staging registers of one
window while writes to the same registers are in flight. RREADY is held low
for up to six cycles on two responses in three. A counter read must lie
between the model's counts when its address is presented and when its
response is taken. A read that meets a write of its register may return the
value before or after that write, because the Interface Specification
gives no order between a read and a write that meet on one register, and any
other value fails.

Coverage
========

The tests collect coverage themselves, and no build of a bench or harness is
made without it. ``make test``, and so CI, compiles every unit bench and the
harness of both builds with Verilator's line, branch and user coverage and
with the cover checkers ``dv/checkers/ut_cov_*.sv`` bound in. Toggle points
carry no goal and are not collected, because they add about 60 % to the C++
of the harness's design and slow each mutant of a unit bench by more than
half. Each unit bench and top-level test runs once and writes its own data
file under ``build/cov/data``. When every run of both builds has ended, the
coverage check (``dv/coverage.py``) reads exactly those files and merges the
data of each build. It prints the table of each build and one ``PASS`` or
``FAIL`` line per build (``coverage-quote``, ``coverage-spread``), with a
line for each reason to fail. The data that a failing test leaves still
count, and its own verdict fails the run. A run that leaves no data file,
for example one stopped by its time-out, fails the check. The mutant copies
of a bench are built with the same options, so that their unchanged objects
come from the object cache.

``make coverage`` is the same as ``make test``. ``make coverage-quote`` and
``make coverage-spread`` run the unit and top-level tests of one build and
check that build alone. A point counts as hit when any run of the build hit
it in any instance, so the unit and top-level runs add up. Points are
grouped into units by the RTL file name. The RAM, FIFO, reset, CRC, checksum
and round-robin wrappers and ``ut_top`` form the shared group.

``make coverage-units-quote`` and ``make coverage-units-spread`` run the unit
benches of one build alone, without the harness. Their line and branch
figures are a lower bound of the merged ones, because the top-level runs can
only add hits. The cover group bins are printed but not checked by them, and
an exclusion in a module that no bench elaborates (``ut_top``) is printed as
such.

Every unit must reach 90 % of its line points and 90 % of its branch points
in each build. The check fails
when a unit misses the goal or has no line or branch point, when a run
leaves no data, when a data line cannot be read, when a cover group bin is
missed without a waiver, and when an exclusion or waiver matches no point
or matches a point that was hit, unless the exclusion states what makes
such hits. Every exclusion and waiver carries its reason in
``dv/coverage.py``. The points that stay uncovered are written to
``uncovered_<build>_<unit>.txt`` in ``build/cov``. The measured figures and
the run they come from are given in the Sign-off Results (Coverage).

Exclusions
----------

A point is excluded where no run of the build can reach it, or where only a
behaviour that the specification does not state can reach it, because no test
could then check the outcome. No exclusion of the second kind is held at
present. The exclusions held in ``dv/coverage.py`` are listed below. An
exclusion that names a function covers every point of its body.

.. list-table:: Coverage exclusions
   :header-rows: 1
   :widths: 12 30 12 46

   * - Build
     - Line
     - Point
     - Reason
   * - quote
     - ``ut_risk_gate``, ``if (RJ_LANES > 1)``, twice
     - if
     - The early reject lane exists only with two feeds.
   * - quote
     - ``ut_top``, ``leg_stale`` of the other feed
     - cond_then
     - The quote build has no other feed for a leg.
   * - quote
     - ``ut_trg_way``, leg operand used
     - if
     - Leg operands are false in the quote build.
   * - quote
     - ``ut_trg_sel``, leg verdict of an order that depends on a leg
     - if
     - No order of the quote build depends on a leg.
   * - both
     - ``ut_arb_feed``, hole timer increment
     - else
     - The hole timer saturates after 2^32 cycles (13 s), beyond any run.
   * - spread
     - ``ut_risk``, ``rel_ready_o`` for an unknown strategy
     - cond_then
     - Every strategy number of a release names a strategy of the spread
       build.
   * - spread
     - ``ut_risk_gate``, ``if (RJ_LANES > 1)``, twice
     - else
     - The spread build has two feeds, so the early reject lane always
       exists.
   * - both
     - ``ut_host_cnt``, function ``most_per_cycle``
     - any
     - The function sizes the pending counts and runs only at elaboration.
   * - both
     - ``ut_host_evt_stage``, default of ``feed_kind``
     - case
     - The arbiter sends only gap, stale and dead records on the feed event
       path. Hits are accepted, because a top-level run hits the point three times
       or not at all, whatever its feed events, because the harness starts
       from a random initial state that depends on the seed.

Unit cases for coverage
-----------------------

The unit cases below were added to reach points that no other run reached.
Each runs in the bench of both builds and checks its outcome.

.. list-table:: Unit cases added for coverage
   :header-rows: 1
   :widths: 18 44 38

   * - Bench
     - Case
     - Check
   * - ``tb_trg``
     - Admin arm-list writes to instruments that the traffic never names,
       issued while a random batch runs, so that a write cycle meets a
       datapath read and waits (``ut_trg_cfg``, write state without grant).
     - The batch's orders match the reference, every entry reads back as
       written, and at least one write cycle waited.
   * - ``tb_host``
     - 66,000 rejects of one strategy and reason, one a cycle and then two a
       cycle (reason 7 or 10, which both lanes carry), behind an event
       master whose address channel is held (``ut_host_evt_stage``, reject
       dropped past a count of 65,535).
     - The records cover the first rejects in order with their first and
       last sequence numbers, and ``RING_DROP`` grows by exactly the
       rejects left over. One record holds exactly 65,535 rejects at one
       and at two a cycle. The receive stamp is not
       compared where the first reject's Start lies more than 65,536 cycles
       before the master resumes.
   * - ``tb_txb``
     - Soft reset on the wire of an ARP frame and of a UDP frame on a
       session (``ut_txb_session``, rollback without the IP
       identification or sequence patch).
     - Each frame ends with an Error character and an aborted record, and
       the session reads back ``SND_NXT``, ``CLORD`` and ``IPID`` as the
       model holds them.
   * - ``tb_arb``
     - Packets cut short after their header fields, with 6 to 10 bytes of
       the big-endian layout and 7 to 10 bytes of a layout with an 8-byte
       header, so that the last beat, holding none to two message bytes,
       arrives in the cycle of the decision (``ut_arb`` and
       ``ut_arb_line``, a bypass that finishes in its first beat). Two of
       them carry a bad verdict.
     - The cut packet leaves as one beat in the cycle after its last beat
       arrives, with the bytes that arrived, or from its buffer when it
       ends in the beat of its fields (6 bytes). H moves past all its
       messages, which are never delivered, the other line's whole copy is
       a duplicate, no gap is reported, and the next packet passes with no
       added delay. With a bad verdict the range is reported bad and the
       other line's copy is delivered.
   * - ``tb_sched``
     - ``WEIGHT`` writes in a quarter of 20,000 cycles to four strategies
       that saturate one port, at least 100 of them in a decision cycle and
       100 in the cycle after.
     - Every decision matches the visit-by-visit model with the weights of
       the cycle before the decision, and the checker asserts that every
       winner's credit covers its frame.

Cover groups
------------

The cover checkers sample the cases below. Every bin must be hit in each
build measured. The report also counts each bin over the top-level runs alone
and lists the bins that only a unit bench reached. A group in a checker that is bound to a unit with several
instances (an arbiter per feed or per order port) is sampled with
arguments from each instance's own block, so that every instance counts.

.. list-table:: Cover groups and the tests that reach them
   :header-rows: 1
   :widths: 18 22 36 24

   * - Group
     - Bins
     - Case
     - Reached by
   * - ``cg_ab_arrival``
     - ``cp_lead`` line_a, line_b
     - Each line delivers the first copy of a packet.
     - ``tb_arb``, ``ab_fill``, ``ab_dead_line_a``
   * -
     - ``cp_skew`` aligned (0 to 7 cycles), near (to 127), far (to 2,047),
       distant (2,048 or more)
     - Lag of the duplicate behind its first copy.
     - ``tb_arb``, ``ab_fill``, ``ab_reorder``
   * -
     - ``cp_loss`` passed, dead, timeout, full
     - Cause of each gap.
     - ``tb_arb``, ``ab_lost_both``, ``ab_hole_timeout``,
       ``ab_buffer_full``, ``ab_dead_line``
   * -
     - ``cp_dead_a``, ``cp_dead_b`` declared, returned
     - Each line declared dead and returning.
     - ``tb_arb``, ``ab_dead_line_a``, ``ab_dead_line``
   * -
     - ``cp_bad_first`` line_a, line_b
     - A bad verdict on the copy being decoded rolls H back.
     - ``tb_arb``, ``ab_held_rollback``, ``ab_timer_rollback``
   * -
     - ``cp_bad_copy`` line_a, line_b
     - A bad verdict on a copy that is not being decoded.
     - ``tb_arb``, ``ab_held_bad``, ``ab_random``
   * - ``cg_reject``
     - ``cp_reason``, one bin for each reject reason
     - Every reject reason reaches the event rings.
     - ``tb_host``, ``risk_rejects``, ``ttl_flush``, ``r6_bad_queued``
   * - ``cg_verdict_stage``
     - trigger, risk, queue, grant, on_wire, after_end
     - A bad feed verdict meets the order at each stage of its path.
     - ``tb_trg`` (trigger), ``tb_host`` (risk, queue), ``tb_txb`` (grant),
       ``r6_bad_queued``, ``r6_fcs_late``
   * - ``cg_ring``
     - ``cp_empty`` and ``cp_wrap`` strategy, session, and
       ``cp_full_strategy``, ``cp_full_session``, ``cp_error_set``,
       ``cp_error_held``, ``cp_session_hold``
     - Records into empty rings, ring wrap, full rings, ring write errors and
       a session held by its full ring.
     - ``tb_host`` (every bin, the write errors only there), ``ring_wrap``,
       ``ring_full``, ``ring_session_full``
   * - ``cg_sched_state``
     - ``cp_throttle_empty``, ``cp_share_empty``, ``cp_session_hold``,
       ``cp_kill``
     - A candidate waits for its session throttle, its share bucket or a
       held session, and a strategy is killed.
     - ``tb_sched``, ``session_throttle``, ``share_bucket``,
       ``ring_session_full``, ``kill_flush``
   * -
     - ``cp_deficit`` full_frame, one_round, two_rounds, three_rounds
     - Extra deficit rounds before the winner holds a frame of credit.
     - ``tb_sched``, ``main_a``, ``host_contention``
   * -
     - ``cp_weight_moved`` pending
     - A ``WEIGHT`` write changes a quantum in the cycle in which a
       decision takes its credit with the old one.
     - ``tb_sched``
   * -
     - ``cp_host`` contended_grant, contended_wait, and ``cp_host_alone``
       grant
     - A host frame granted or waiting while orders bid, and granted alone.
     - ``tb_sched``, ``host_contention``, ``host_tx_port``
   * - ``cg_bank_switch``
     - ``cp_switch`` at_packet_start, while_idle, and ``cp_deferred``
       in_packet
     - A bank switch at the first message of a packet or while idle, and a
       request held inside a packet.
     - ``tb_trg`` (every bin), ``bank_switch``, ``bank_switch_ebuf``
