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

Top-level tests
===============

The top-level tests of the quote build are listed in
``dv/tests/cases/tests.txt`` and those of the spread build in
``dv/tests/cases/tests_spread.txt``, one line each with the test's name and
its harness options. The scapy script ``dv/tests/cases/cases.py`` writes the
packets and the configuration of each test. A test that fails and is listed
with its reason in ``dv/tests/known_issues.txt`` is still run and is printed
as ``KNOWN``. Every top-level run checks the invariants of the requirements:
each order traces to one accepted message and one armed trigger that the
model confirms, and each session's frames carry contiguous sequence numbers.
Every order is checked on its own against its strategy's kill switch,
quantity and notional limits and token bucket, while the band, exposure and
position decisions are checked by matching the model's.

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
       FCS fails is dropped (S1).
     - ``s1_leg_bad``
   * - Stale generation
     - Two stale causes, and a clear naming the older generation is ignored
       (R8).
     - ``ab_lost_both``, ``ab_stale_gen``
   * - Verdict commit
     - A corrupt sequence field with a bad FCS changes neither H nor a line's
       dead state, a bad verdict after decode rolls H back, and held packets
       with bad verdicts are discarded (R10).
     - ``ab_corrupt_seq``, ``ab_bad_decoded``, ``ab_held_bad``,
       ``ab_held_rollback``
   * - Gap arbitration
     - B fills a gap that A later duplicates, hole timeout, a full buffer, a
       line 4,096 messages behind declared dead and its return, reordering,
       and random loss and bit errors on both lines.
     - ``ab_fill``, ``ab_hole_timeout``, ``ab_hole_wait``,
       ``ab_timer_rollback``, ``ab_buffer_full``, ``ab_dead_line``,
       ``ab_reorder``, ``ab_random``
   * - Deficit round robin
     - 16 equal strategies saturating one session over 100,000 slots, each
       within 2% of its share, and weights 1 to 4 within 3% (R12). Strategy
       A firing once per frame time against a saturating equal strategy B
       gets half the port (S3).
     - ``fair_share``, ``weighted_share``, ``s3_equal_share``
   * - Throttles and queue limits
     - Session throttle and share bucket rates, time-to-live and kill flush
       of queued orders.
     - ``session_throttle``, ``share_bucket``, ``ttl_flush``, ``kill_flush``
   * - Isolation
     - A strategy firing on every message raises another's worst reaction
       by at most one maximum order frame plus the inter-packet gap.
     - ``isolation``
   * - Host frames
     - Session frames patched with ``SND_NXT`` and ``IPID`` between orders,
       a retransmission, a non-IPv4 frame, a frame addressed by port, the
       128-byte limit, and host-path frames of every port on ``m_axis``.
     - ``host_tx``, ``host_tx_arp``, ``host_tx_port``, ``host_rx``
   * - Event and session rings
     - Ring wrap with the phase bit, a full ring and its drop count, gap and
       stale records, a full session ring holding its grants (R7), rejects
       on every message coalesced (R15), histogram totals and window
       isolation.
     - ``ring_wrap``, ``ring_full``, ``ring_gap``, ``ring_session_full``,
       ``reject_coalesce``, ``hist_totals``, ``window_isolation``
   * - Line rate
     - Every trigger slot armed (512 instruments times 8 ways), messages over
       armed and unarmed instruments, packets of one message up to the
       largest, both lines active with skew.
     - ``line_rate``
