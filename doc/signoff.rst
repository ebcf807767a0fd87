.. ===========================================================================
.. signoff.rst : measured results of simulation, proofs and layout
.. ===========================================================================

===============================
ussuri-t2t Sign-off Results
===============================

.. sectnum::

Results by test
===============

Each figure of this chapter was measured by the make target or test named
with it, on the RTL or its netlists at the clock of 322.265625 MHz. The
results of the top-level and unit tests against the targets are listed
below.

========================================================== ===================================== ====================================================================
Figure                                                     Target or test                        Measured
========================================================== ===================================== ====================================================================
Reaction, worst order of the quote list                    ``make test-top``, every test         16 cycles in ``reaction_sweep``, 15 in every other test (target 16)
Reaction, long sweeps                                      ``reaction_sweep_full`` (make perf)   15 cycles, both builds (target 16)
Reaction, first packet after a bad frame on its line       ``r6_fcs_on_wire``, ``r6_fcs_late``,  14 cycles, both builds (target 16)
                                                           ``r6_bad_queued``, ``ab_corrupt_seq``
Line rate, every slot armed, one-message packets up to     ``line_rate``, both builds            no message lost (quote: 31,170 messages, 1,848 orders)
the largest
Equal share, A firing once per frame time against a        ``s3_equal_share``                    0.00 % (quote and spread)
saturating B (S3)
Fair share, 16 equal strategies, 100,000 slots             ``make test-sched`` (unit)            0.00 % (target 2 %)
Weights 1 to 4, 100,000 slots                              ``make test-sched`` (unit)            0.02 % quote, 0.04 % spread (target 3 %)
Fair share at the top level, 16 equal strategies,          ``fair_share`` (spread)               0.00 % (target 2 %)
10,000 slots
Weights 1 to 4 at the top level, 10,000 slots              ``weighted_share`` (spread)           0.00 % (target 3 %)
Fair share at the top level, 100,000 grants                ``fair_share_full`` (make perf)       0.00 %, spread 16 strategies and quote 8 (target 2 %)
Weights 1 to 4 at the top level, 100,000 grants            ``weighted_share_full`` (make perf)   0.00 %, spread 16 strategies and quote 8 (target 3 %)
Isolation, rise of a victim's worst reaction               ``isolation``                         37 cycles (quote), 37 (spread), limit 39
Isolation, victim of weight 1, 2 or 4 on the aggressor's   ``isolation_mixed``                   35 cycles (quote), 35 (spread), limit 39
session and another
Victim's worst wait beyond its own frame, unit level       ``make test-sched``, both builds      37 cycles (limit 37)
Session throttle and share bucket rates                    ``session_throttle``,                 0.00 % from the programmed rate
                                                           ``share_bucket``
Rejects on every message, all accounted in coalesced       ``reject_coalesce``                   800 per strategy in 95 records
records (R15)
Murphi models                                              ``make model``                        2 of 2 pass (arb 8.5 M states, seq 0.36 M states)
========================================================== ===================================== ====================================================================

Reaction
========

Worst reaction by path
----------------------

Reaction is counted from the receive cycle of the deciding byte to the
transmit cycle of the Start character, on an idle session and port. The worst
orders below were measured by ``reaction_sweep`` (quote seed 94 and spread
seed 95, each over its whole run and passing) and by the long sweeps of
``make perf``. The sweep draws
the A/B lag of every packet from -60 to +60 cycles, spoils the leading copy of
3 % of the packets, loses and corrupts 2 % on each line and mixes packets of
one to twelve messages with PCS gap cycles in both directions.

The count starts at the deciding byte of the copy that the arbiter delivers,
which the harness takes from the model. An order fails when a good copy that
was not refused completed its header before the delivered copy (or in the same
cycle on line A), so a wrong choice of copy cannot hide a late order. In
``reaction_sweep`` no order came from the copy whose deciding byte arrived
later.

The long sweeps of ``make perf`` (``reaction_sweep_full``, quote seed 96 and
spread seed 97 over 20,000,000 cycles at most) pass their whole length in
both builds. The worst reaction of each path on an idle port, over both
sweeps of each build, is listed below.

====================================== ====== ======
Path                                   Quote  Spread
====================================== ====== ======
Instrument field                       15     15
Field before the slot read             14     14
Field after the slot read              15     15
Leg read                               none   15
First packet after a bad frame         14     15
First packet after a loss on its line  14     15
====================================== ====== ======

Each run prints how many of its orders the model decided firmly and how many
it left free. A free order is checked when it is sent and accounted when it is
not. The counts of the two long sweeps are listed below.

======= ============ ================= ========================
Build   Firm orders  Free orders sent  Free orders left unsent
======= ============ ================= ========================
quote   3,811        7                 107
spread  7,263        13                168
======= ============ ================= ========================

In the spread sweep 12 orders came from the copy whose deciding byte arrived
later, the worst 145 cycles after the earlier byte. In the quote sweep there
were 5, the worst 15 cycles after it.

Pipeline stages
---------------

The instrument field is the deciding field on the longest path. Its stages
are listed below. The cycle column gives the planned stages of the
Architecture without PCS gaps.

====== ========== ================================================== ======
Stage  Unit       Work                                               Cycle
====== ========== ================================================== ======
1      rxmac      input register, control decode                     1
2      parse      offset tracking, match tag                         2
3      arb        bypass register                                    3
4-5    dec        lane compaction and type lookup, field registered  5
6-8    book, trg  book and arm-list reads, slot reads, merge, terms  8
9-10   trg        way select, price add, order request registered    10
11-13  risk       notional multiply, limit checks, verdict           13
14     sched      grant                                              14
15     txb        Start character in the output register             15
====== ========== ================================================== ======

The worst order of this path took 15 cycles in both builds
(``reaction_sweep`` and ``reaction_sweep_full``).

A field after the slot read (a late field) goes from the decoder straight to
the condition terms, so stages 6 to 8 shrink to one term stage. The stages of
this path are listed below.

====== ======================== ============================================ ======
Stage  Unit                     Work                                         Cycle
====== ======================== ============================================ ======
1-5    rxmac, parse, arb, dec   as above, field registered                   5
6-7    trg                      condition terms, way select, request         7
8-10   risk                     notional multiply, limit checks, verdict     10
11     sched                    grant                                        11
12     txb                      Start character                              12
====== ======================== ============================================ ======

The worst order of this path took 15 cycles in both builds
(``reaction_sweep``, ``ab_random``).

On the spread leg path the leg mirror is read in stage 7 beside the slot rows,
so the stages are those of the instrument path. A leg venue's update is
visible to a leg read from the later of two cycles after its last book-role
field and three after its instrument field, counted at the pins (Interface
Specification, Book). The worst reaction of orders with a leg term whose own
feed's byte decided is listed below.

=================================== ======================= ===================================================
Path                                Stages                  Worst, spread
=================================== ======================= ===================================================
Leg term, own feed's byte deciding  as the instrument path  15 (``reaction_sweep``, 136 orders, and ``sp_leg``)
=================================== ======================= ===================================================

The first packet after a bad frame or a lost packet on its line takes the
bypass as any other first arrival, so its stages are those of the instrument
path. Its worst reaction is listed below.

======================================= ============= ============== ==============================================
Path                                    Worst, quote  Worst, spread  Test
======================================= ============= ============== ==============================================
First packet after a bad frame          14            15             ``reaction_sweep``, ``r6_*``, ``ab_corrupt_seq``
First packet after a loss on its line   14            15             ``reaction_sweep``
======================================= ============= ============== ==============================================

Waits outside the target
------------------------

The target does not cover an order that waits for one of the causes listed in
the Interface Specification (Reaction, waits outside the target): a packet
held in an elastic buffer (ahead of H for a hole, behind a decoded packet
whose verdict is pending, while the decoder reads an earlier buffered packet,
or for another reason of A/B arbitration), a port that sent a frame within 4
cycles before the deciding byte, a session held by its full ring, a throttle
or a share bucket, a soft reset, and in the spread build a feed 1 order that
waits a cycle behind its strategy's feed 0 order fired in the same cycle.
Each cause has a release cycle, and the order's Start character must follow
the latest release that applies by at most 16 cycles plus 4 cycles and 38 for
every frame that its port sends ahead of it, plus the transmit PCS gap
cycles.

The harness assigns every order over 16 cycles to the cause that explains
most of its wait, checks it against that bound and fails an order over every
bound that applies. The worst order of each class and its bound are listed
below with the top-level test that measured it.

============================================ ============================================= ====================================
Excluded class                               Quote, worst / bound (test)                   Spread, worst / bound (test)
============================================ ============================================= ====================================
Held behind a pending verdict                573 / 619 (``line_rate``)                     745 / 824 (``ab_random``)
Held ahead of H for a hole                   28,115 / 29,010 (``ab_hole_wait``, timer off) 2,040 / 2,145 (``held_cross_feed``)
Held while the decoder reads a buffer        800 / 869 (``line_rate``)                     665 / 711 (``ab_random``)
Held for another reason of A/B arbitration   none late (every test but ``line_rate``)      none late (every test but ``line_rate``)
Port busy within 4 cycles                    441 / 679 (``host_contention``)               4,302 / 6,269 (``weighted_share``)
Ring tail wait                               5,415 / 5,593 (``ring_session_full``)         none late
Throttle or share bucket                     841 / 879 (``session_throttle``)              841 / 879 (``session_throttle``)
Soft reset                                   6,411 / 6,620 (``s6_tag_reuse``)              1,400 / 1,457 (``soft_order_mid``)
Feed 1 order behind its feed 0 order         one feed only                                 17 / 18 (``ab_random_twin_orders``)
============================================ ============================================= ====================================

A good copy held behind the other line's bad copy waits up to 387 cycles in
``make test-arb`` (a 1,536-byte bad copy).

Formal proofs
=============

Each property is also a concurrent assertion in
``dv/checkers/ut_<unit>_prop.sv``, which holds in the unit tests of both
builds. A bounded depth is the one at which the cases named in the Test Plan
(Formal proofs) are all reached. The proofs run by ``make formal`` are listed
below with the method and the reduced sizes.

=============== ================ ============================================ ========= ==================
Proof           Method           Reductions                                   Run time  Result
=============== ================ ============================================ ========= ==================
txb_session     PDR (unbounded)  quote counts, first order port               8 min     pass
sched_wait      PDR (unbounded)  2 strategies, 2 sessions, 1 order port       3 min     pass
sched_remap     PDR (unbounded)  as ``sched_wait``, session map free          8 min     pass
host_firewall   BMC, depth 21    2 strategies, 2 sessions                     4 min     pass to depth 21
arb_order       BMC, depth 14    buffers of 4 words and 4 packets, packets    9 min     pass to depth 14
                                 of one word, sequence 0 to 15 and 4,096 to
                                 4,111, counts 0 to 3, decoder always ready
=============== ================ ============================================ ========= ==================

``make formal-ci`` runs ``sched_remap`` as above and ``txb_session`` as its
task ``prove_ci``, with two templates and two sessions a port, while ``make
formal`` keeps the full quote counts. ``host_firewall`` reaches a read of the
victim's window after a record of the other strategy's ring retires (steps 17
and 18). It also holds every port's soft reset at its reset value against
writes without the admin bit, including the early ``PORT_RESET`` write
decoded from the AXI channels. ``arb_order`` proves order, at most one good
delivery of each message and no loss below committed H (``a_no_loss``,
``a_committed_covered``), with ``HOLE_TIMEOUT`` and ``CLEAR`` free in every
cycle. Its covers are all reached within the depth, the last a copy lost at
its full buffer at step 13. A decoded copy lost in a full buffer with a
good verdict first appears at step 15, so it is checked only by ``tb_arb``
with the bound checker. Against two planted faults in scratch copies (H moved
past a packet by an extra count, and a gap reported from the old H plus one)
the no-loss properties fail at steps 6 and 7, where the order properties
alone still pass. Two unbounded attempts on the order properties did not
converge. PDR at 8-word buffers, 2 packets and 4 order entries was still at
frame 7 after 31 minutes, and k-induction at depth 14 failed its induction
step after 23 minutes without helper invariants. The run times were taken on
a loaded machine.

Coverage
========

Coverage is collected by the CI test runs themselves (section 10). A point
counts as hit when any run of the build hits it. The CI run of section 10
merged 161 data files (13 unit benches and 80 top-level tests in quote, 13
and 55 in spread), and every unit of both builds meets the goal of 90 % of
lines and branches. Every one of the 58 cover group bins is hit in each
build. The bins reached by unit benches alone are four in quote and 17 in
spread, among them the risk reasons other than the band, kill, time-to-live,
queue and frame reasons, the full and held rings, line B's return and a loss
ended by a full buffer or the hole timeout. The four of quote are listed
below.

================================================== ====================
Bin                                                Reached in quote by
================================================== ====================
``cg_bank_switch`` ``cp_switch`` at_packet_start   ``tb_trg``
``cg_ring`` ``cp_error_set`` error                 ``tb_host``
``cg_ring`` ``cp_error_held`` error                ``tb_host``
``cg_verdict_stage`` ``cp_stage`` grant            ``tb_txb``
================================================== ====================

The scheduler's bin for a ``WEIGHT`` write that waits for the next decision
(``cg_sched_state`` ``cp_weight_moved``) is hit by the scheduler bench and by
``weight_timing`` in both builds. Line A declared dead and returned to service
(``cp_dead_a``) is hit at the top level by ``ab_dead_line_a`` alone, and a host
frame granted and waiting while orders bid on its port (``cp_host``) by
``host_contention`` alone. Both tests check their outcome through the harness.

The line and branch figures of each unit are listed below.

======== ==================== ====================
Unit     Quote                Spread
======== ==================== ====================
arb      100 %, 100 %         100 %, 100 %
book     100 %, 100 %         100 %, 100 %
dec      100 %, 100 %         100 %, 100 %
host     97.0 %, 99.6 %       97.0 %, 99.6 %
parse    100 %, 100 %         100 %, 100 %
risk     100 %, 100 %         100 %, 100 %
rxmac    100 %, 100 %         100 %, 100 %
sched    100 %, 100 %         100 %, 100 %
shared   100 %, 100 %         100 %, 96.7 %
time     100 %, 100 %         100 %, 100 %
trg      99.3 %, 98.0 %       100 %, 99.5 %
txb      100 %, 100 %         100 %, 100 %
======== ==================== ====================

The exclusions, each with its reason, and the unit cases added for coverage
are listed in the Test Plan (Coverage). No point is excluded for a behaviour
that the specification does not state. The default of the feed event kind in
ut_host is excluded but hit. Each top-level run hits it three times or not at
all, whatever its feed events, so the hits come from the seeded random initial
state of the harness.

Mutants
=======

``dv/mutants/mutants.tsv`` holds 64 deliberate test bugs, each applied to a
copy of the RTL and run against its unit test by ``make mutants``, which first
checks that every row's line is still in the RTL and ends with the counts of
killed, proved and waived rows. 54 rows are killed. M08, M10, M17, M21, M34,
M36, M62, M65, M66 and M68 are proved equivalent to the RTL
(``dv/mutants/equivalent.txt``), with eqy or, for M65 and M66, with a
SymbiYosys miter, and every proof is rerun in CI. No row is waived. The
proofs, their boundaries and their run times are listed in the Test Plan
(Mutant equivalence proofs). ``dv/mutants/planted.tsv`` holds two
hand-written deliberate test bugs. P01 is a host read channel that starts the
next read two cycles after the previous one, and P02 an event master that
discards the parked records of a turned-off session ring while later records
of the session are in flight. ``make mutants`` runs them like rows of the
table, and both are killed in ``make test-host``, P01 by the host checker's
read spacing assertion and P02 by the event master checker's retired-slot
assertion and the bench's ring checks.

Four rows came back to the table after their lines had changed. M18 and M23
had left when their lines were rewritten (the leg check lost its stale term,
and the scheduler's grant vector was renamed). Both carry their original
faults on the present lines and are killed. M21 had left when the risk gate
was rewritten and its stage 2 slot lost its reset, so its fault, the slot at
all ones when reset ends, is written on the line that now loads that
register. M66 had left with the load enable of the host buffer's parse
registers. The enable is back in ``ut_txb_host``, so that the registers load
once a frame and hold while the next frame is written, and M66 stands on it
as drawn.

Four rows stay out because their lines are gone: M09 (the decoder's count
over a Layout A header, which the arbiter now strips), M22 (the head valid of
the scheduler's old queue), M25 (the reset value of the transmit ready, now a
constant) and M56 (the reset of the time unit's adjustment stage, which went
when an adjustment came to reach the clock in the cycle it is presented).
None of them was listed as a survivor when it left, and M56 left as a proved
row.

Synthesis
=========

Unit figures
------------

The figures below come from ``make synth-<unit> SYN_BUILD=<build>`` at the
slow corner before placement, at 3,103 ps. The memories are boxes with the
macros' timing, and the area is that of the standard cells alone. Each row is
one instance of the unit, and every row was run on the present RTL. Every run
meets the clock with no negative slack. The runs shared the machine with the
other work, so their times are not given.

============ ======== ========= ======== ============ ================= ==========================
Unit         Build    Cells     Flops    Area (um2)   Worst slack (ps)  Register to register (ps)
============ ======== ========= ======== ============ ================= ==========================
ut_rxmac     quote    1,893     189      257          +1,781            +2,041
ut_parse     quote    7,023     999      930          +1,330            +1,833
ut_arb       quote    73,804    11,968   9,861        +836              +1,163
ut_dec       quote    86,626    12,629   11,312       +332              +1,151
ut_book      quote    27,812    3,467    3,659        +1,811            +2,172
ut_trg       quote    316,692   24,865   37,608       +1,213            +1,428
ut_risk      quote    155,320   18,705   21,681       +934              +1,378
ut_sched     quote    80,685    10,202   10,625       +451              +1,076
ut_txb       quote    49,172    8,246    6,759        +1,521            +2,009
ut_host      quote    311,570   53,964   43,647       +1,264            +1,264
ut_time      quote    4,704     513      619          +1,605            +2,003
ut_host_rx   quote    6,485     969      848          +1,781            +2,323
ut_host_tx   quote    860       191      133          +2,200            +2,719
ut_rxmac     spread   1,893     189      257          +1,781            +2,041
ut_parse     spread   7,023     999      930          +1,330            +1,833
ut_arb       spread   73,804    11,968   9,861        +836              +1,163
ut_dec       spread   86,626    12,629   11,312       +332              +1,151
ut_book      spread   28,646    3,640    3,744        +1,830            +2,207
ut_trg       spread   333,175   26,345   39,577       +1,236            +1,509
ut_risk      spread   373,268   46,992   52,585       +943              +1,390
ut_sched     spread   183,196   20,452   23,786       +285              +851
ut_txb       spread   54,896    8,246    7,278        +1,519            +2,008
ut_host      spread   660,855   113,676  92,140       +1,024            +1,024
ut_time      spread   5,781     559      743          +1,534            +1,979
ut_host_rx   spread   11,268    1,592    1,453        +1,679            +2,205
ut_host_tx   spread   904       199      142          +2,154            +2,670
============ ======== ========= ======== ============ ================= ==========================

One instance of each unit adds up to 1,122,646 cells and 146,907 flops in
quote and 1,821,335 cells and 247,486 flops in spread, and the block repeats
the per-port units. The spread ut_sched is the unit with the least margin
(+285 ps, from the stamp input into a queue's reject reason). The worst path
of the spread ut_trg runs from a message field into a way's order register.

The event staging of ut_host keeps a late-fail, a sent and an aborted
record slot for every strategy and order port (Architecture, Event staging),
which took the unit from 197,816 to 236,478 cells in quote and from 339,161
to 513,072 in spread. The event master's record queue and park store of
every session (Architecture, Session transmit rings) then took it to 311,570
cells and 53,964 flops in quote and to 660,855 cells and 113,676 flops in
spread. In both builds the worst path of ut_host runs from a host address
register into a session's hold.

ut_dec, ut_trg, ut_risk and ut_host are mapped one sub-module at a time. The
front end elaborates one module per instance, so the risk gates and trigger
ways are pointed at one copy before mapping (``syn/canonicalize.tcl``). This
took the quote ut_risk run from 19 minutes to 3 and let the whole ut_trg
finish in 18 minutes. ut_sched is also mapped one sub-module at a time, with
one copy of its queue, bucket and snoop, because the flat mapper ran for over
20 minutes on the spread ut_sched without finishing. The shared copies cannot
take per-strategy constants, so part of its rise from 62,292 cells (flat,
earlier RTL) is the method.

Host unit size
--------------

The event master and its staging hold most of the flops of ut_host. The staged reject
records (80 per-strategy, per-reason slots, 11,520 flops in quote) and the
late-fail, sent and aborted slots of every strategy and order port stay in
flops. In one cycle a strategy can reject on each of its lanes, each with its
own reason (the risk gate and the scheduler, and in the spread build also the
gate's early queue-full or frame reject), so 2 or 3 of its slots can be
written at once, and every strategy can do so in the same cycle. A bank per
strategy (10 x 144 bits) is under 4,096 bits and would need 2 or 3 write
ports, and one shared RAM would need 16 or 48 writes a cycle. The order
slots of one order port are written by one transmit record at a time, but a
strategy's slot can wait for as long as the event master serves other
records, so each strategy keeps its own. Each reject slot is wired only to
the lanes that can carry its reason (Architecture, Reject staging), and the
record of the taken strategy is picked by binary mux trees, first within each
strategy from its registered candidate and then across strategies.

The generic counts of the event master and its staging are listed below
(Yosys ``synth -flatten -noabc`` and ``stat``, one sub-module at a time),
taken with ``<build>`` set to ``quote`` or ``spread`` by the command below.

::

   TMPDIR=/tmp yosys -p "read_slang +incdir+rtl/include +incdir+rtl/include/<build> \
     rtl/ut_ram_1r1w.v rtl/ut_ram_1p.v rtl/ut_fifo.v rtl/ut_host_evt_stage.v \
     --top ut_host_evt_stage; synth -flatten -noabc -top ut_host_evt_stage; stat"

For ``ut_host_evt`` the files ``rtl/ut_rr_pick.v``,
``rtl/ut_host_evt_stamp.v``, ``rtl/ut_host_evt_park.v`` and
``rtl/ut_host_evt.v`` are added and the top is ``ut_host_evt``.

=================== ======== ======== ========
Sub-module          Build    Cells    Flops
=================== ======== ======== ========
ut_host_evt_stage   quote    62,180   21,155
ut_host_evt_stage   spread   168,044  58,310
ut_host_evt         quote    131,351  39,787
ut_host_evt         spread   285,772  92,972
=================== ======== ======== ========

The park stores of the sessions hold 9,544 of the event master's flops in
quote and 19,088 in spread (296 bits a record and four records a session,
with their pointers), and the record queues of the sessions about 6,000 and
12,000.

Links between units
-------------------

``make synth`` also traces every unit input of ``ut_top`` to its driver
(``syn/unit_links.py``). An input must come from a flop, a synchronous RAM
read, a constant or a block input. An input driven from logic is either
listed in ``syn/unit_links.tsv`` with its reason or fails. Each one is timed
from the port slack of the two units' own runs, with 20 % of the period left
for the wire and the glue, and is "not timed" while one of the two runs is
missing.

The soft reset of every port leaves ut_host from a flop, and the host
transmit stream leaves ut_host_tx from a register with a skid entry, so
neither is listed. The configuration answers are registered inside ut_host,
behind the OR of every unit's registered acknowledge. A register after that
OR would delay the acknowledge by a cycle, and a unit that still sees its
request would serve it twice, so these three stay listed. The receive verdict
of each port to ut_host (``vd_bad_o`` of ut_parse), the session grant
(``sess_grant_o`` of ut_sched) and the frame start to ut_trg (``rx_sof_o`` of
ut_rxmac) leave their units from flops, which are loaded a cycle earlier from
the terms that fed the old glue. Each reaches the receiving unit in the same
cycle as before, and bound assertions compare it with the old term in every
test. The ready of the release handshake (ut_sched.rel_ready_i) depends on
the strategy that ut_sched presents in the same cycle, so a register would
need a skid entry per risk gate. In the spread build the leg read of each
book is started from the other feed's arm-list RAM output, which is valid in
that cycle only. Each of these would come from a flop only with a cycle of
delay, so they stay listed. The extra-fire and leg-miss counts of every feed
reach ut_host from the trigger unit's flops and are added in the counter
block.

The drivers come from the elaboration of ``make synth-links`` on the present
RTL, which finds 4 inputs not driven by a flop in quote and 6 in spread, all
listed, and each is timed from the port slacks of the two units' runs above.
The check passes in both builds (20,526 input bits in quote and 42,427 in
spread). The inputs are listed below.

========================== ============== ======================================== ============================
Unit input                 Builds         Driven from                              Slack (ps), quote / spread
========================== ============== ======================================== ============================
ut_host.cfg_ack_i          quote, spread  every unit's cfg_ack_o                   +2,140 / +2,146
ut_host.cfg_err_i          quote, spread  every unit's cfg_err_o                   +2,287 / +2,296
ut_host.cfg_rdata_i        quote, spread  every unit's cfg_rdata_o                 +2,306 / +2,312
ut_sched.rel_ready_i       quote, spread  ut_risk.rel_ready_o                      +1,046 / +1,002
ut_book.leg_rd_valid_i     spread         the other feed's ut_trg.leg_rd_valid_o   \- / +2,137 (each feed)
========================== ============== ======================================== ============================

Memories
========

The memories, their shapes and the ASAP7 macros that can hold them are listed
below (R13). The fakeram macros are one-port and the fakeregfile macros 1R1W.

======================== ===== ===================== ========================== =================================
Memory                   Type  Shape (depth x bits)  Per build (quote, spread)  ASAP7 macro
======================== ===== ===================== ========================== =================================
Elastic buffer           1P    1,024 x 126           2, 4                       4 fakeram7_256x256
Book                     1R1W  16,384 x 224          1, 2                       none fits
Leg mirror               1R1W  16,384 x 81           0, 2                       none fits
Trigger slots            1P    512 x 572             8, 16                      6 fakeram7_256x256
Arm list                 1P    16,384 x 95           1, 2                       24 fakeram7_2048x39
Templates                1P    512 x 256             2, 4                       2 fakeram7_256x256
Host receive buffer      1R1W  512 x 64              4, 8                       4 fakeregfile_128x64
Risk slots (per bank)    1R1W  128 x 64, 64 x 64     32, 64                     1 fakeregfile_128x64 or 64x64
Reaction histograms      1R1W  256 x 32, 512 x 32    1, 1                       2 or 4 fakeregfile_128x64
Host counters            1R1W  163 x 32, 326 x 32    1, 1                       2 or 3 fakeregfile_128x64
======================== ===== ===================== ========================== =================================

Gate-level simulation
=====================

``make netlist-x`` starts each unit netlist from X in Icarus with the
platform's cell models and the RAM wrappers' RTL in place of the macro boxes,
releases reset and fails if a control output listed in ``syn/netlist_x.tsv``
is unknown in reset or in the 8 cycles after. Its check passed on all 26
netlists of the unit synthesis table, run one netlist at a time (``make
netlist-x-<build>-<unit>``, the same check that ``make netlist-x`` runs over
the whole list). The netlists of ut_arb, ut_dec, ut_trg, ut_txb, ut_time and
ut_host of both builds were synthesized from the present RTL and checked
again the same way. The RTL of the other units has not changed since their
netlists passed.

``make netlist-top`` builds the harness with unit netlists in place of their
RTL and runs ``main_b``. Each instance of a unit named in ``GL_TOP_UNITS``
takes the netlist where its parameters equal those of the synthesis, keeps
its RTL otherwise, and the run prints which, so ut_txb's netlist of the first
order port (``PORT`` 2) stands in ``g_tx[2]`` while the feed ports and the
second order port stay RTL. ``SYN_WORK_<unit>`` takes one unit's netlist from
another synthesis folder. Every quote unit has passed ``main_b`` as a
netlist, each with the worst reaction of 15 cycles that the RTL gives. Peak
memory is that of the largest process (Verilator), and the times are wall
times with a cold object cache on the shared machine. The runs are listed
below.

====================================================================== ============== ============ =======
``GL_TOP_UNITS``                                                       Harness build  Peak memory  main_b
====================================================================== ============== ============ =======
ut_book                                                                254 s          0.9 GB       pass
ut_txb (order port 2 only)                                             313 s          1.3 GB       pass
ut_arb                                                                 334 s          1.8 GB       pass
ut_sched                                                               246 s          1.3 GB       pass
ut_risk                                                                685 s          2.2 GB       pass
ut_trg                                                                 952 s          5.4 GB       pass
ut_host                                                                703 s          5.0 GB       pass
ut_arb ut_book ut_risk ut_sched ut_txb                                 673 s          6.5 GB       pass
ut_rxmac ut_parse ut_dec ut_time ut_host_rx ut_host_tx (default)       262 s          3.2 GB       pass
ut_sched, before the sent record's feed                                146 s          1.2 GB       pass
ut_host, before the sent record's feed                                 467 s          5.1 GB       pass
ut_sched ut_txb, after the sent record's feed                          402 s          not taken    pass
ut_host, before its event staging slots per strategy                   675 s          not taken    pass
ut_host, before its record queue and park store per session            485 s          5.9 GB       pass
ut_arb ut_dec ut_txb ut_time, present RTL                              459 s          5.2 GB       pass
ut_trg, present RTL                                                    502 s          5.4 GB       pass
ut_host, present RTL                                                   669 s          7.2 GB       pass
====================================================================== ============== ============ =======

The netlists of ut_book, ut_risk and ut_sched and of the default list's
ut_rxmac, ut_parse, ut_host_rx and ut_host_tx are of the present RTL. The
last three rows take the netlists of the present RTL of the other units, each
with the worst reaction of 15 cycles. ut_trg and ut_host were not
run together, because their builds alone take 5.4 and 7.2 GB.

Layout
======

Flow
----

``make pnr UNIT=<unit or part> VARIANT=<build>`` takes one unit or part
through the OpenROAD flow with the same ``syn/config.mk`` and
``syn/ut_unit.sdc``. The RAM wrappers are built from the platform's fakeram7
and fakeregfile macros, with a register that holds the read data between
reads as the wrapper does. Port delays are taken from the clock arrival at
one of the unit's own flops, the reset is timed from placement on, and the
clock is propagated after clock tree synthesis. Every macro has its pins on
one long edge, so the macro halo is 10 um across that edge and 2 um along it,
and hold is repaired to +20 ps.

Each part has its setting in ``syn/config.mk`` and elaborates as a top. The
parts configured for the large units are one trigger way with its slot RAM
(``ut_trg_way_slot``, top in ``syn/ut_trg_way_slot.v``), one risk gate with
its slot RAMs (``ut_risk_gate``), one arbiter line (``ut_arb_line``), the
session tables of the first order port (``ut_txb_session``) and the host's
sub-modules ``ut_host_cmd``, ``ut_host_cnt``, ``ut_host_limits``,
``ut_host_regs`` and ``ut_host_evt_regs``, each at full size. The host's
event master (``ut_host_evt`` with its staging, stamps and park stores) is
laid out as a part at the reduced host's counts below.

A part does not hold the logic of the unit top that instantiates it, so the
large units are also laid out whole at reduced counts. Each count is a
parameter that defaults to the build's value, and the full-size logic of both
builds was shown unchanged by a Yosys equivalence check of each unit before
and after the counts became parameters. The reduced settings are listed
below, with the Yosys cell counts of a generic synthesis against the full
size.

======== ================================================================= ===============================
Unit     Reduced counts (``VERILOG_TOP_PARAMS``)                           Generic cells, quote (full)
======== ================================================================= ===============================
ut_arb   256-word buffers, 64-word packets, 4 packets, 8 orders a line     19,509 (37,717)
ut_dec   8 types of 8 fields                                               25,209 (62,967)
ut_book  128 instruments                                                   not counted
ut_trg   2 ways, 2 strategies, 256 rows, 2,048 instruments, 2 fields,      29,526 (not counted)
         2 terms, 2 identifiers, 16 tags
ut_risk  2 strategies of 64 slots on 2 ways                                38,772 (185,356)
ut_sched 2 strategies, 4 sessions (8 in spread), 2 verdict ports (4)       15,593 (58,640)
ut_txb   first order port, 4 sessions (8 in spread), 8 late-fail entries   18,740 (30,035)
ut_host  2 strategies, 4 sessions, 2 reject reasons, 2 bursts              54,162 (152,491)
======== ================================================================= ===============================

The reduced units keep every kind of logic of their build (the spread leg
logic, the four order ports of the spread scheduler, the spread risk gate's
early rejects and the spread event staging among them), and their memories
map to the same macro kinds. A reduced unit is not simulated and exists only
to be laid out. The ut_host count predates the record queue and park store
of every session, and at its reduced counts the present ut_host takes 91,304
cells in the flow's own synthesis, 39,819 of them in the event master, which
laid out alone as a part takes 60,787.

Layouts that pass
-----------------

The slack below (ps, worst and total negative) is after detailed routing with
extracted parasitics, at the slow (WC) and fast (BC) corners. Each row is a
layout that reached every net routed, no router violation and no negative
slack.

======================  ============================  ====================  ===================  ====================  =================
Layout                  Build and sizes               Setup WS / TNS, WC    Hold WS / TNS, WC    Setup WS / TNS, BC    Hold WS / TNS, BC
======================  ============================  ====================  ===================  ====================  =================
``ut_host_tx``          quote                         +1,614.6 / 0.0        +0.0 / 0.0           +1,746.0 / 0.0        +0.0 / 0.0
``ut_rxmac``            quote                         +1,666.7 / 0.0        +8.6 / 0.0           +2,243.2 / 0.0        +4.9 / 0.0
``ut_host_rx``          quote                         +1,367.9 / 0.0        +20.3 / 0.0          +1,587.1 / 0.0        +4.7 / 0.0
``ut_parse``            quote                         +1,001.5 / 0.0        +10.1 / 0.0          +1,817.7 / 0.0        +1.9 / 0.0
``ut_sched_arb``        spread, 16 strategies         +1,080.6 / 0.0        +19.6 / 0.0          +1,502.0 / 0.0        +6.5 / 0.0
``ut_sched_arb``        quote, 8 strategies           +1,284.5 / 0.0        +5.6 / 0.0           +1,596.3 / 0.0        +1.3 / 0.0
``ut_txb_patch``        quote                         +996.1 / 0.0          +36.6 / 0.0          +1,475.2 / 0.0        +18.1 / 0.0
``ut_txb_xgmii``        quote (second run)            +1,412.6 / 0.0        +44.9 / 0.0          +1,663.9 / 0.0        +19.3 / 0.0
``ut_host_regs``        quote                         +1,789.0 / 0.0        +42.9 / 0.0          +2,130.3 / 0.0        +20.0 / 0.0
``ut_dec``              quote, 8 types of 8 fields    +125.9 / 0.0          +43.5 / 0.0          +1,405.7 / 0.0        +16.2 / 0.0
``ut_host_evt_regs``    quote                         +1,070.4 / 0.0        +54.0 / 0.0          +1,490.9 / 0.0        +19.6 / 0.0
``ut_txb_session``      quote                         +1,116.1 / 0.0        +44.4 / 0.0          +1,487.4 / 0.0        +17.0 / 0.0
``ut_sched``            quote, reduced                +220.2 / 0.0          +44.1 / 0.0          +1,420.8 / 0.0        +19.1 / 0.0
``ut_txb``              quote, reduced                +820.8 / 0.0          +60.8 / 0.0          +1,691.4 / 0.0        +6.9 / 0.0
``ut_arb``              quote, reduced                +340.7 / 0.0          +34.2 / 0.0          +1,532.3 / 0.0        +3.6 / 0.0
``ut_time``             quote                         +1,440.0 / 0.0        +32.4 / 0.0          +1,986.8 / 0.0        +17.2 / 0.0
======================  ============================  ====================  ===================  ====================  =================

The router violations, areas, run times and peak memory of the same layouts
are listed below. Run times are wall times of the whole ``make pnr`` at two
threads on a machine shared with other work, except where noted. ut_dec,
ut_txb and ut_arb ran their detailed routers one at a time, and their times
are the flow's own step times without the wait. The first five rows were run with a
2 um macro halo, the first seven with no hold margin,
and ut_rxmac and ut_host_tx while the port delays were still taken from the
ideal clock edge, which is the harder case for hold at the inputs.

======================  ========  ==================================================  =====  =================  ==================  =================  ====================  ============
Layout                  Build     Command                                             DRC    Cell area (um2)    Macro area (um2)    Utilisation (%)    Run time              Peak memory
======================  ========  ==================================================  =====  =================  ==================  =================  ====================  ============
``ut_host_tx``          quote     ``make pnr UNIT=ut_host_tx VARIANT=quote``          0      11                 0                   33.4               not recorded          not recorded
``ut_rxmac``            quote     ``make pnr UNIT=ut_rxmac VARIANT=quote``            0      320                0                   47.4               not recorded          not recorded
``ut_host_rx``          quote     ``make pnr UNIT=ut_host_rx VARIANT=quote``          0      1,312              4,494               41.3               not recorded          not recorded
``ut_parse``            quote     ``make pnr UNIT=ut_parse VARIANT=quote``            0      974                0                   41.6               72 min (3 threads)    3.0 GB
``ut_sched_arb``        spread    ``make pnr UNIT=ut_sched_arb VARIANT=spread``       0      81                 0                   48.2               3 min                 not recorded
``ut_sched_arb``        quote     ``make pnr UNIT=ut_sched_arb VARIANT=quote``        0      42                 0                   49.4               3 min                 1.1 GB
``ut_txb_patch``        quote     ``make pnr UNIT=ut_txb_patch VARIANT=quote``        0      497                0                   42.8               25 min                3.5 GB
``ut_txb_xgmii``        quote     ``make pnr UNIT=ut_txb_xgmii VARIANT=quote``        0      229                0                   44.2               7 min                 2.5 GB
``ut_host_regs``        quote     ``make pnr UNIT=ut_host_regs VARIANT=quote``        0      617                0                   49.0               12 min                2.1 GB
``ut_dec``              quote     ``make pnr UNIT=ut_dec VARIANT=quote``              0      3,554              0                   42.6               58 min                8.2 GB
``ut_host_evt_regs``    quote     ``make pnr UNIT=ut_host_evt_regs VARIANT=quote``    0      1,843              0                   48.0               31 min                4.8 GB
``ut_txb_session``      quote     ``make pnr UNIT=ut_txb_session VARIANT=quote``      0      861                0                   48.3               23 min                2.6 GB
``ut_sched``            quote     ``make pnr UNIT=ut_sched VARIANT=quote``            0      3,113              0                   42.6               60 min                7.1 GB
``ut_txb``              quote     ``make pnr UNIT=ut_txb VARIANT=quote``              0      4,680              5,586               41.7               90 min                12.5 GB
``ut_arb``              quote     ``make pnr UNIT=ut_arb VARIANT=quote``              0      3,989              5,586               41.0               65 min                10.4 GB
``ut_time``             quote     ``make pnr UNIT=ut_time VARIANT=quote``             0      769                562                 27.2               10 min                3.3 GB
======================  ========  ==================================================  =====  =================  ==================  =================  ====================  ============

ut_host_tx, ut_rxmac (with ut_crc32), ut_time (with ut_time_hist and its RAM),
ut_host_rx (with ut_fifo, ut_rr_pick and its RAMs) and ut_parse (with ut_csum
and ut_fifo) are laid out whole. ut_sched_arb is the deficit round robin of
one order port of ut_sched, ut_txb_patch (with ut_csum), ut_txb_xgmii (with
ut_crc32) and ut_txb_session are parts of ut_txb, and ut_host_regs and
ut_host_evt_regs are parts of ut_host. ut_dec at 8 types of 8 fields
(26,232 cells, against 86,626 at the builds' 32 types of 12 fields) is the
whole decoder, ut_dec_table and ut_dec_value included. The reduced ut_sched
(21,970 cells) is the whole scheduler, its top with ut_sched_queue,
ut_sched_bucket, ut_sched_snoop and ut_sched_arb. The reduced ut_txb of the
first order port (31,119 cells) is the whole transmit unit, its top with
ut_txb_session, ut_txb_patch, ut_txb_vd, ut_txb_host, ut_txb_xgmii, ut_csum,
ut_crc32 and its template RAM on two macros. The reduced ut_sched was laid
out on the RTL before the sent record took the order's feed, which keeps one
bit of each queued order in it. The cell counts
are those of the flow's synthesis. The reduced ut_arb (28,342 cells) is the
whole A/B arbiter, its top with ut_arb_feed, both ut_arb_line instances with
ut_arb_ebuf and their elastic buffers on one macro each, and ut_fifo.

The quote build's ut_rxmac, ut_parse, ut_arb, ut_dec, ut_sched, ut_txb,
ut_time, ut_host_rx and ut_host_tx are therefore routed with every module they hold.
No layout covers ut_book, ut_trg, ut_risk, the top and the other
sub-modules of ut_host (ut_host_axil, ut_host_cmd, ut_host_cnt,
ut_host_limits, ut_host_evt, ut_host_evt_stage and ut_host_evt_stamp),
ut_rst_sync, ut_top or any spread-only logic other than the spread
scheduler's arbiter.

Layouts that missed
-------------------

The layouts that missed are listed below with their best figures. The runs
were made on a machine of 23 GB beside other work.

=====================================  ======  ===============================  ===============================================================================================================
Layout                                 Runs    Stage reached                    Best figure
=====================================  ======  ===============================  ===============================================================================================================
``ut_risk_gate``, quote                3       routed, 0 violations             WC setup +546.7 ps, hold -2.5 ps (TNS -2.5); BC setup +1,554.5 ps, hold -1.0 ps (TNS -1.8); 102 min, 7.9 GB
``ut_book``, quote, 128 instruments    2       detailed routing, second pass    2,980 violations after the first pass (13,118 after the initial one), WC setup +1,158.4 ps after global routing
``ut_host_limits``, quote              1       routed, 0 violations             WC setup +1,036.0 ps, hold +3.5 ps; BC hold -0.6 ps (TNS -0.6); 74 min, 6.1 GB
``ut_trg_way_slot``, quote             2       detailed routing, first pass     router killed at 13.3 GB at 10 % of its first pass, WC setup +844.8 ps after global routing
``ut_host_cmd``, quote                 1       detailed routing, first pass     router killed at 10.9 GB with 6,037 violations at 60 % of its first pass
``ut_risk``, quote, reduced            1       detailed routing, first pass     router killed at 9.4 GB, WC setup +645.0 ps after global routing (36,769 cells)
``ut_host_evt``, quote, reduced        1       detailed routing, first pass     router killed at 17.7 GB at 70 % of its first pass with 5,404 violations, WC setup +846.9 ps after global routing (60,787 cells)
``ut_host``, quote, reduced            2       detailed routing, first pass     router at 21.8 GB of the machine's 23 GB at 30 % of its first pass with 4,888 violations when these figures were taken, WC setup +16.4 ps after global routing (91,304 cells)
=====================================  ======  ===============================  ===============================================================================================================

The last risk gate run took its clock tree and global routing from a run
without the hold margin, and the ut_host_limits run had none either, so both
miss hold by less than 3 ps. In the book the router's violations fell at every
pass, so the 10,680 left after the first pass of its first run were not a
placement fault. The book and the host command block now start at 30 %
utilisation (``syn/config.mk``), because their first passes left thousands of
M2 end-of-line and spacing violations, and neither has run since.

The detailed router takes 7 to 13 GB on every layout of over 20,000 cells,
whether or not it holds macros, and grows through its first pass. The book
router (10.3 GB), an earlier risk gate router (6.2 GB) and the trigger way,
host command block and reduced risk unit routers above were killed by the
kernel's out-of-memory killer while other routers, test builds or
equivalence runs shared the machine's 23 GB. Later layouts ran their detailed
routers one at a time, which is how the reduced ut_sched and ut_txb passed.
The trigger way's second run placed its six macros in minutes on a free
machine, where its first had stalled for 40 minutes under a load of 28.
ut_txb_xgmii missed hold by 1.4 ps on its first run and passed on its second,
with the hold margin. The reduced ut_trg was placed, but its router was still waiting
when these figures were taken. The reduced ut_host was placed once before
(63,326 cells) without reaching its router. Its second run, and the first
of the event master's part, were made on the present RTL with the record
queue and park store of every session. The part's router was killed by the
kernel's out-of-memory killer at 17.7 GB, and the reduced ut_host's router
had reached 21.8 GB in its first pass, beside the ``.ci/run`` figures
below, when these figures were taken.

Continuous integration
======================

Run
---

``.ci/run`` installs the packages it needs (tshark, zlib1g-dev, ccache and
scapy), then starts ``make formal-ci`` in a make of its own and runs ``make
lint test elab mutants`` beside it with one job per core, every job at normal
priority. Both builds are rules of one make, and every job writes one line to
``build/times.log`` with its wall seconds and its CPU seconds (user and system
time of its processes). ``.ci/run`` ends with the longest jobs, the summed
wall and CPU seconds, the slowest CI proof and the line ``N passed, N
failed``.

``make test`` builds every unit bench and the harness of both builds once,
with Verilator's line, branch and user coverage and every bound checker (the
cover checkers included), runs each unit bench and top-level test once, and
ends with the coverage check of both builds. The check fails when a unit falls
under 90 % of its lines or branches, when an exclusion has no reason, when a
cover bin of the Test Plan is missed, or when a run left no data.

Each process of a CI proof is limited to 1,200 CPU seconds
(``FORMAL_CI_CPU``), and the proof to 3,600 s of wall time
(``FORMAL_CI_TIME``). The CPU limit is the one that matters, because the load
of a shared machine stretches wall time but not CPU time. The wall-clock limit
only keeps a run inside the 120 minutes of CI. A proof that reaches either
limit fails.

Unit benches are built at -O0 without module inlining, except the scheduler
bench at -O1, so that a mutant recompiles only the changed module's output
groups and takes the other objects from the object cache. The mutant copies
use the benches' options, coverage included, for the same reason. A mutant
bench is run with ``+stop_on_error``. The scheduler bench then ends at its
first error, because one error already kills the mutant, while ``make test``
still runs it to the end and counts its errors. In the harness the verilated
design is built at -O1 (``SIM_RTL_OPT``) and the harness, the model and the
Verilator runtime at -O2 (``SIM_OPT``). Each build writes the cases of its own
test list before its harness is linked, and ``make perf`` writes those of the
long runs when it needs them.

Figures
-------

``.ci/run`` on a clean checkout passed in 1,319 s on a machine of 8 cores
that a layout's detailed router (two threads) shared. Its wall time says
little of the 30-minute aim on a free machine, while the CPU sum does not
grow with the load. On 2 cores the CPU sum gives about 65 minutes. The
figures are listed below.

================== ================ =============== ===== ====================================== =====================
Wall time          Summed wall (s)  Summed CPU (s)  Jobs  Slowest CI proof                       Result
================== ================ =============== ===== ====================================== =====================
22 min (1,319 s)   9,413            7,774           318   ``sched_remap``, 175 s wall, 109 s CPU  290 passed, 0 failed
================== ================ =============== ===== ====================================== =====================

The shares by kind of job are listed below.

==================================================== ===== ======
Jobs (kind in ``build/times.log``)                   Jobs  CPU s
==================================================== ===== ======
mutants and the planted faults (``mutant``)          66    3,093
top-level tests with coverage (``top``)              187   2,135
unit bench and harness builds (``build``)            28    1,649
unit bench runs with coverage (``run``)              26    469
CI proofs (``formal-ci``)                            2     159
elaboration, verilation, lint, cases, coverage check 9     268
==================================================== ===== ======

The ten mutant proofs take 1,067 of the mutants' CPU seconds, the largest being
M10 (320), M21 (229), M65 (161) and M08 (105). The largest other jobs are the
spread harness build (347 CPU s), the spread ``line_rate`` test (224) and the
quote harness build (189). A mutant bench rebuilds only the changed
module's output groups from the object cache, so most mutants take 10 to 90
CPU seconds.
