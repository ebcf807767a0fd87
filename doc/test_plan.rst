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
and the top-level tests of the quote build.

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

Planned cases
=============

The cases below cover features that are not built in this release. Each
becomes a test in the release that builds the feature.

.. list-table:: Cases for features not yet built
   :header-rows: 1
   :widths: 20 80

   * - Feature
     - Case
   * - Verdict scoreboard
     - A feed FCS failure timed to each stage of the decision path, and
       during and after the order frame (R6). An order held in its queue for
       longer than 256 frames of its port keeps its good verdict when a later
       frame with the same tag is bad (S6).
   * - Leg verdict
     - Spread build: a corrupt leg price on feed 1 with a bad FCS; a feed 0
       trigger reading the leg in that window is dropped or aborted, and leg
       terms are false while feed 1 is stale (S1).
   * - Stale generation
     - Two stale causes, a clear naming the older generation is ignored
       (R8).
   * - Verdict commit
     - A corrupt sequence field with a bad FCS on each line changes neither
       H nor a line's dead state (R10).
   * - Deficit round robin
     - 16 equal strategies saturating one session over 100,000 slots, each
       within 2% of its share; weights 1 to 4, within 3% (R12). Strategy A
       firing once per frame time against a saturating equal strategy B gets
       50% of the port, not 80% (S3).
   * - Session rings
     - A strategy ring full while two strategies share a session; every
       frame sent appears in the session ring (R7).
   * - Reject coalescing
     - Every strategy rejecting on every message; the model's reject counts
       match the rings (R15).
   * - Gap arbitration
     - B fills a gap that A later duplicates; hole timeout; a line 4,096
       messages behind is declared dead.
   * - Late FCS
     - A feed FCS fails during the order frame (Error character, sequence
       rolled back) and separately after it (late-fail event).
