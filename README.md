# ussuri-t2t

A cut-through tick-to-trade engine for 10GBASE-R ports in Verilog-2005. It
decodes market data from A/B feed lines, keeps the top of book of 16,384
instruments per feed, evaluates armed triggers for 8 (quote build) or 16
(spread build) isolated strategies, checks risk and sends TCP order frames,
all on one 322.265625 MHz clock.

```
 XGMII rx ──► ut_rxmac ──► ut_parse ──┬─► ut_arb ──► ut_dec ──┬─► ut_book ──┐
 (A and B)                            │   (A/B)                └─► ut_trg ◄──┘
                                      └─► ut_host_rx ──► m_axis       │
                                                                      ▼
 XGMII tx ◄── ut_txb ◄── ut_sched ◄── ut_risk ◄──────────────── order requests
                 ▲   ◄── ut_host_tx ◄── s_axis
 AXI4-Lite ──► ut_host ── configuration bus to every unit     ut_time
               └──► m_axi event and session rings
```

## Documents

| Document                 | Content                                             |
|--------------------------|-----------------------------------------------------|
| `doc/interface.rst`      | ports, registers, tables, layouts, behaviour        |
| `doc/architecture.rst`   | units, records, memories, reaction stages           |
| `doc/design_review.rst`  | review findings and the tests that cover them       |
| `doc/test_plan.rst`      | tests, cover points and formal proofs               |
| `sw/ut_regs.h`           | register header for software                        |

## Build and test

The test command is `make lint formal-ci test elab mutants`. `.ci/run`
installs the packages it needs (tshark, zlib1g-dev, ccache and scapy), then
starts `make formal-ci` in a make of its own and runs the other targets
beside it with one job per core, every job at normal priority. Verilator 5,
slang, Yosys with read_slang and SymbiYosys must be on the path. Both
builds are rules of one make, and every job writes one line to
`build/times.log` with its wall seconds and its CPU seconds (user and system
time of its processes). `.ci/run` ends with the longest jobs, the summed
wall and CPU seconds, the slowest CI proof and the line
`N passed, N failed`.

Each process of a CI proof is limited to 1,200 CPU seconds
(`FORMAL_CI_CPU`), and the proof to 3,600 s of wall time (`FORMAL_CI_TIME`).
The CPU limit is the one that matters, because the load of a shared machine
stretches wall time but not CPU time. The wall-clock limit only keeps a run
inside the 120 minutes of CI. A proof that reaches either limit fails.

Unit benches are built at -O0 without module inlining, except the scheduler
bench at -O1, so that a mutant recompiles only the changed module's output
groups and takes the other objects from the object cache. A mutant bench is
run with `+stop_on_error`. The scheduler bench then ends at its first error,
because one error already kills the mutant, while `make test` still runs it
to the end and counts its errors. In the harness the verilated design is
built at -O1 (`SIM_RTL_OPT`) and the harness, the model and the Verilator
runtime at -O2 (`SIM_OPT`). Each build writes the cases of its own test list
before its harness is linked, and `make perf` writes those of the long runs
when it needs them. The make targets are listed below.

| Target                   | What it runs                                        |
|--------------------------|-----------------------------------------------------|
| `make lint`              | Verilator -Wall and slang on both builds            |
| `make test`              | unit and top-level tests of both builds             |
| `make elab`              | Yosys elaboration of both builds, no latch or loop  |
| `make mutants`           | the deliberate test bugs of `dv/mutants/mutants.tsv` |
| `make formal-ci`         | the proofs short enough for CI (`txb_session` task `prove_ci`, `sched_remap`) |
| `make formal`            | every proof with its covers (outside CI)            |
| `make perf`              | the long runs of `dv/tests/cases/tests_perf*.txt` (outside CI) |
| `make coverage`          | unit and top-level tests of both builds with coverage, a table per unit and build (outside CI); `make coverage-quote` and `make coverage-spread` measure one build |
| `make coverage-units-quote` | the unit benches of one build with coverage, a lower bound of the merged figures (outside CI); also `-spread` |
| `make model`             | Murphi models (outside CI)                          |
| `make synth`             | unit synthesis and timing on ASAP7, flop check between units (outside CI) |
| `make netlist-x`         | every unit netlist of both builds from X through reset in Icarus (outside CI) |
| `make netlist-top`       | `main_b` in the harness with unit netlists in place of their RTL (outside CI) |
| `make pnr UNIT=ut_time VARIANT=quote` | layout of one unit on ASAP7 (outside CI) |

`./build/quote/ut_sim --feed gen:burst16 --seed 11 --drop-b 0.001 --pcap-out
orders.pcap` runs the harness on generated traffic with every trigger slot
armed after `make test`, and `tshark -r orders.pcap -o ip.check_checksum:TRUE
-o tcp.check_checksum:TRUE` checks the orders' checksums.

A `.ci/run` was made on a clean clone of main with an empty HOME and an
empty object cache, on this machine's 8 cores with no other work running.
It passed, and its figures are listed below.

| Wall time (`.ci/run`) | Summed wall (s) | Summed CPU (s) | Jobs | Slowest CI proof                     | Result               |
|-----------------------|-----------------|----------------|------|--------------------------------------|----------------------|
| 15 min (916 s in make) | 6,464          | 6,919          | 248  | `sched_remap`, 167 s wall, 143 s CPU | 219 passed, 0 failed |

The CPU sum is above the target of 6,000 s (known issues), so a 2-core
machine should need about 60 minutes, an estimate from the CPU sum. The
shares by kind of job are listed below.

| Jobs (kind in `build/times.log`)        | Jobs | CPU s |
|-----------------------------------------|------|-------|
| mutants (`mutant`)                      | 65   | 2,984 |
| unit bench and harness builds (`build`) | 28   | 1,622 |
| top-level tests (`top`)                 | 119  | 1,450 |
| unit bench runs (`run`)                 | 26   | 384   |
| CI proofs (`formal-ci`)                 | 2    | 205   |
| elaboration, verilation, lint, cases    | 8    | 272   |

The eleven mutant proofs take 1,533 of the mutants' CPU seconds, the
largest being M10 (422), M21 (346), M65 (231) and M08 (141). The largest
other jobs are the spread harness build (327 CPU s), the spread `line_rate`
test (197) and the quote harness build (163). A mutant bench is run with
`+stop_on_error` and rebuilds only the changed module's output groups from
the object cache, so most mutants take 15 to 40 CPU seconds.

## Features that work now

- Both builds end to end: XGMII receive with CRC, runt, oversize and error
  checks; Ethernet with one VLAN tag, IPv4 and UDP with checksums; feed
  matching on group and port; programmable decoding of two test layouts; top
  of book with forwarding at any message spacing; 8-way triggers with banked
  slots, early evaluation and one order per strategy per message; risk gates
  with every limit, token bucket and kill switch; TCP order frames from
  templates with sequence reservation, patched fields, IPv4 identification,
  checksums and FCS; AXI4-Lite registers with the AxUSER firewall and table
  commands.
- A/B arbitration decided on each packet's sequence and count fields, with
  the header stripped before the decoder, elastic buffers and bypass, and
  every decision committed on the frame verdict: gaps on the other line, a
  dead line, the hole timeout or a full buffer; stale state with its
  generation and the host clear; dead lines and their return; rollback of H
  on a bad verdict after decode.
- Frame verdicts follow every order, including the leg frame of a spread
  trigger: an order that read a leg mirror entry holding the 16-bit serial
  of the leg feed's pending frame depends on that frame. A scoreboard in
  the trigger unit and a verdict bus snooped by the risk gates, scheduler
  queues and transmit units carry the verdicts. A bad verdict rejects,
  drops, aborts on the wire with an Error character and rollback, or
  reports a late fail that can kill the strategy.
- Weighted deficit round robin per order port with a rotating tie-break and
  full credit for a strategy idle for one maximum frame time, session
  throttles, share buckets, time-to-live, kill flush, host frames at one
  grant in four, queue credits at the risk gate. The next frame of a port is
  chosen two cycles before the inter-packet gap ends.
- Host frame streams: frames of up to 128 bytes from `s_axis` with session
  sequence and identification patching, and every host-path frame of every
  port to `m_axis` after its verdict.
- AXI4 event master with per-strategy event rings (sent, rejected with
  coalescing, aborted, late fail, gap, stale, dead, each record that names
  an order with its deciding message's sequence number) and per-session
  transmit rings that hold the session's grants exactly while the ring is
  full; per-port, per-feed and per-strategy counters in one RAM; per-strategy
  reaction histograms.

## Results

Every figure below names the make target or test that measured it.

| Figure                                   | Target or test           | Measured        |
|------------------------------------------|--------------------------|-----------------|
| Reaction, worst order of the quote list  | `make test-top`, every test | 16 cycles in `reaction_sweep`, 15 in every other test (target 16) |
| Reaction, first packet after a bad frame on its line | `r6_fcs_on_wire`, `r6_fcs_late`, `r6_bad_queued`, `ab_corrupt_seq` | 14 cycles, both builds (target 16) |
| Line rate, every slot armed, one-message packets up to the largest | `line_rate`, both builds | no message lost (quote: 31,170 messages, 1,848 orders) |
| Equal share, A firing once per frame time against a saturating B (S3) | `s3_equal_share` | 0.00 % (quote and spread) |
| Fair share, 16 equal strategies, 100,000 slots | `make test-sched` (unit) | 0.00 % (target 2 %) |
| Weights 1 to 4, 100,000 slots            | `make test-sched` (unit) | 0.02 % quote, 0.04 % spread (target 3 %) |
| Fair share at the top level, 16 equal strategies, 10,000 slots | `fair_share` (spread) | 0.00 % (target 2 %) |
| Weights 1 to 4 at the top level, 10,000 slots | `weighted_share` (spread) | 0.00 % (target 3 %) |
| Fair share at the top level, 100,000 grants | `fair_share_full` (`make perf`) | 0.00 %, spread 16 strategies and quote 8 (target 2 %) |
| Weights 1 to 4 at the top level, 100,000 grants | `weighted_share_full` (`make perf`) | 0.00 %, spread 16 strategies and quote 8 (target 3 %) |
| Isolation, rise of a victim's worst reaction | `isolation` | 38 cycles (quote), 37 (spread), limit 39 |
| Isolation, victim of weight 1, 2 or 4 on the aggressor's session and another | `isolation_mixed` | 35 cycles (quote), 35 (spread), limit 39 |
| Victim's worst wait beyond its own frame, unit level | `make test-sched`, both builds | 37 cycles (limit 37) |
| Session throttle and share bucket rates  | `session_throttle`, `share_bucket` | 0.00 % from the programmed rate |
| Rejects on every message, all accounted in coalesced records (R15) | `reject_coalesce` | 800 per strategy in 95 records |
| Murphi models                            | `make model`             | 2 of 2 pass (arb 8.5 M states, seq 0.36 M states) |

### Reaction by path

Reaction is counted from the receive cycle of the deciding byte to the
transmit cycle of the Start character, on an idle session and port. The
stages of each path are given below with the worst order measured by
`reaction_sweep` (quote seed 94 over its whole run of 193,770 cycles and
spread seed 95 over its whole run of 208,395 cycles, both passing) and by
the other top-level tests of the CI run.
The sweep draws the A/B lag of every packet from -60 to +60 cycles, spoils
the leading copy of 3 % of the packets, loses and corrupts 2 % on each line
and mixes packets of one to twelve messages with PCS gap cycles in both
directions. The cycle column gives the planned stages of the architecture
without PCS gaps.

The count starts at the deciding byte of the copy that the arbiter
delivers, which the harness takes from the model. An order fails when a
good copy that was not refused completed its header before the delivered
copy (or in the same cycle on line A), so a wrong choice of copy cannot hide
a late order. In the quote sweep 2 orders came from the copy whose deciding
byte arrived later, the worst of them 32 cycles after the earlier byte.

The instrument field is the deciding field on the longest path.

| Stage | Unit      | Work                                              | Cycle |
|-------|-----------|---------------------------------------------------|-------|
| 1     | rxmac     | input register, control decode                    | 1     |
| 2     | parse     | offset tracking, match tag                        | 2     |
| 3     | arb       | bypass register                                   | 3     |
| 4-5   | dec       | lane compaction and type lookup, field registered | 5     |
| 6-8   | book, trg | book and arm-list reads, slot reads, merge, terms | 8     |
| 9-10  | trg       | way select, price add, order request registered   | 10    |
| 11-13 | risk      | notional multiply, limit checks, verdict          | 13    |
| 14    | sched     | grant                                             | 14    |
| 15    | txb       | Start character in the output register            | 15    |

The worst order of this path took 16 cycles in both builds
(`reaction_sweep`). In spread it is a leg read of strategy 9 on feed 0
message 49, whose deciding byte came in cycle 26,218, and every other test
stays within 15 cycles.

A field after the slot read (a late field) goes from the decoder straight to
the condition terms, so stages 6 to 8 shrink to one term stage.

| Stage | Unit  | Work                                        | Cycle |
|-------|-------|---------------------------------------------|-------|
| 1-5   | rxmac, parse, arb, dec | as above, field registered | 5     |
| 6-7   | trg   | condition terms, way select, request        | 7     |
| 8-10  | risk  | notional multiply, limit checks, verdict    | 10    |
| 11    | sched | grant                                       | 11    |
| 12    | txb   | Start character                             | 12    |

The worst order of this path took 15 cycles in both builds (`reaction_sweep`,
`ab_random`).

On the spread leg path the leg mirror is read in stage 7 beside the slot
rows, so the stages are those of the instrument path. A leg venue's update
is visible to a leg read from the later of two cycles after its last
book-role field and three after its instrument field, counted at the pins
(Interface Specification, Book). The figure below is that of orders with a leg
term whose own feed's byte decided.

| Path                             | Stages                 | Worst, spread |
|----------------------------------|------------------------|---------------|
| Leg term, own feed's byte deciding | as the instrument path | 16 (`reaction_sweep`, 136 orders), 15 (`sp_leg`) |

The first packet after a bad frame or a lost packet on its line takes the
bypass as any other first arrival, so its stages are those of the
instrument path.

| Path                                   | Worst, quote | Worst, spread | Test                      |
|----------------------------------------|--------------|---------------|---------------------------|
| First packet after a bad frame         | 15           | 15            | `reaction_sweep`, `r6_*`, `ab_corrupt_seq` |
| First packet after a loss on its line  | 15           | 15            | `reaction_sweep`          |

The target does not cover an order that waits for one of the causes listed
in the Interface Specification (Reaction, waits outside the target): a
packet held in an elastic buffer (ahead of H for a hole, behind a decoded
packet whose verdict is pending, while the decoder reads an earlier
buffered packet, or for another reason of A/B arbitration), a port that
sent a frame within 4 cycles before the deciding byte, a session held by
its full ring, a throttle or a share bucket, a soft reset, and in the
spread build a feed 1 order that waits a cycle behind its strategy's feed 0
order fired in the same cycle. Each cause has a release cycle, and the
order's Start character must follow the latest release that applies by at
most 16 cycles plus 4 cycles and 38 for every frame that its port sends
ahead of it, plus the transmit PCS gap cycles. The harness assigns every
order over 16 cycles to the cause that explains most of its wait, checks it
against that bound and fails an order over every bound that applies. The
worst order of each class and its bound are listed below with the
top-level test that measured it.

| Excluded class                              | Quote, worst / bound (test)            | Spread, worst / bound (test)        |
|---------------------------------------------|----------------------------------------|-------------------------------------|
| Held behind a pending verdict               | 573 / 619 (`line_rate`)                | 745 / 824 (`ab_random`)             |
| Held ahead of H for a hole                  | 28,115 / 29,010 (`ab_hole_wait`, timer off) | 2,040 / 2,145 (`held_cross_feed`) |
| Held while the decoder reads a buffer       | 800 / 869 (`line_rate`)                | 665 / 711 (`ab_random`)             |
| Held for another reason of A/B arbitration  | none late (every test but `line_rate`) | none late (every test but `line_rate`) |
| Port busy within 4 cycles                   | 441 / 679 (`host_contention`)          | 4,302 / 6,269 (`weighted_share`)    |
| Ring tail wait                              | 5,415 / 5,593 (`ring_session_full`)    | none late                           |
| Throttle or share bucket                    | 841 / 879 (`session_throttle`)         | 841 / 879 (`session_throttle`)      |
| Soft reset                                  | 6,411 / 6,620 (`s6_tag_reuse`)         | 1,400 / 1,457 (`soft_order_mid`)    |
| Feed 1 order behind its feed 0 order        | one feed only                          | 17 / 18 (`ab_random_twin_orders`)   |

A good copy held behind the other line's bad copy waits up to 387 cycles in
`make test-arb` (a 1,536-byte bad copy).

### Formal proofs, coverage and mutants

The proofs run by `make formal` are listed below, with the method and the
reduced sizes. Each property is also a concurrent assertion in
`dv/checkers/ut_<unit>_prop.sv`, which holds in the unit tests of both
builds. A bounded depth is the one at which the cases named in
`doc/test_plan.rst` are all reached.

| Proof          | Method          | Reductions                                    | Run time | Result |
|----------------|-----------------|-----------------------------------------------|----------|--------|
| `txb_session`  | PDR (unbounded) | quote counts, first order port                | 8 min    | pass   |
| `sched_wait`   | PDR (unbounded) | 2 strategies, 2 sessions, 1 order port         | 3 min    | pass   |
| `sched_remap`  | PDR (unbounded) | as `sched_wait`, session map free              | 8 min    | pass   |
| `host_firewall`| BMC, depth 21   | 2 strategies, 2 sessions                       | 20 min   | pass to depth 21 |
| `arb_order`    | BMC, depth 13   | buffers of 16 words and 4 packets, sequence 0 to 15 and 4,096 to 4,111, counts 0 to 3 | 37 min | pass to depth 13 |

`make formal-ci` runs `sched_remap` as above and `txb_session` as its task
`prove_ci`, with two templates and two sessions a port; `make formal` keeps
the full quote counts. `host_firewall` reaches a read of the victim's
window after a record of the other strategy's ring retires (steps 17 and
18), and it now also holds every port's soft reset at its reset value
against writes without the admin bit, including the early `PORT_RESET`
write decoded from the AXI channels. The covers of `arb_order` reach a
rollback of H at step 5, the hole timeout at step 8, a dead line at step 10
and a full buffer with the gap it causes at step 12. Two unbounded attempts
did not converge: PDR at 8-word buffers, 2 packets and 4 order entries was
still at frame 7 after 31 minutes, and k-induction at depth 14 failed its
induction step after 23 minutes without helper invariants. The run times
were taken on a loaded machine.

`make coverage-quote` and `make coverage-spread` build every unit bench and
the harness of one build again with Verilator's line, branch and user
coverage and the cover checkers, run the unit benches and the top-level
tests of the build's list, and merge their data. A point counts as hit when
any run of the build hits it. The unit benches also collect toggle points,
which carry no goal. The harness leaves them out, because they add about
60 % to the C++ of the design, and the harness is already the longest build
of these targets.

`make coverage-quote` ran on the present RTL with its 13 unit benches and
72 top-level tests (85 data files), and every unit meets the goal of 90 % of lines and
branches. Every one of its 57 cover group bins is hit. The top-level runs
alone hit 53 of them, and the four below are reached by unit benches only.

| Bin                                          | Reached by |
|----------------------------------------------|------------|
| `cg_bank_switch` `cp_switch` at_packet_start | `tb_trg`   |
| `cg_ring` `cp_error_set` error               | `tb_host`  |
| `cg_ring` `cp_error_held` error              | `tb_host`  |
| `cg_verdict_stage` `cp_stage` grant          | `tb_txb`   |

Line A declared dead and returned to service (`cp_dead_a`) is hit at the
top level by `ab_dead_line_a` alone, and a host frame granted and waiting
while orders bid on its port (`cp_host`) by `host_contention` alone
(4 grants and 217 waiting cycles). Both tests check their outcome through
the harness: the dead and gap records, the status and sequence registers
and the order counters in `ab_dead_line_a`, and the order grants that each
host frame waited for and the sent frame count in `host_contention`.

`make coverage-spread` ran on the present RTL with its 13 unit benches and
47 top-level tests (60 data files), and every unit meets the goal. Every
one of its cover group bins is hit. The top-level runs alone leave 17 bins
to the unit benches, among them the risk reasons other than the band, kill,
time-to-live, queue and frame reasons, the full and held rings, line B's
return and a loss ended by a full buffer or the hole timeout.
`ab_dead_line_a` hits `cp_dead_a` (declared and returned once) and
`host_contention` hits `cp_host` (4 grants and 219 waiting cycles), as in
the quote build.

The table below gives the line and branch figures of each unit.

| Unit   | quote, merged               | spread, merged               |
|--------|-----------------------------|------------------------------|
| arb    | 100 %, 100 %                | 100 %, 100 %                 |
| book   | 100 %, 100 %                | 100 %, 100 %                 |
| dec    | 100 %, 100 %                | 100 %, 100 %                 |
| host   | 96.8 %, 99.5 %              | 96.8 %, 99.5 %               |
| parse  | 100 %, 100 %                | 100 %, 100 %                 |
| risk   | 100 %, 100 %                | 100 %, 100 %                 |
| rxmac  | 100 %, 100 %                | 100 %, 100 %                 |
| sched  | 100 %, 100 %                | 100 %, 100 %                 |
| shared | 100 %, 100 %                | 100 %, 96.7 %                |
| time   | 100 %, 100 %                | 100 %, 100 %                 |
| trg    | 99.3 %, 98.5 %              | 100 %, 100 %                 |
| txb    | 100 %, 100 %                | 100 %, 100 %                 |

The exclusions, each with its reason, are listed in `doc/test_plan.rst`
(Coverage), together with the unit cases added for coverage. Three excluded
points, two in the arbiter and one in the scheduler, can only be reached by
a behaviour that the specification does not state (known issues). The
default of the feed event kind in ut_host is excluded but hit: each
top-level run hits it three times or not at all, whatever its feed events,
so the hits come from the seeded random initial state of the harness.

Coverage stays outside CI. Collecting it in the CI test runs would put the
coverage builds in place of the normal ones, and they cost about half as much
again as the normal builds and runs, against the limit of a quarter. The CPU
seconds of `times.log` are listed below. The quote figures were measured on
the RTL before the latest changes with the normal `make test-top-quote` and with
`make coverage-quote`. The coverage build of the quote harness was restarted
once, so its figure is the sum of two parts. The normal spread harness build
was not measured again, and its figure is the one listed under Build and
test. The coverage spread harness build does not count three harness
objects compiled before it was restarted.

| Job                                   | Normal (CPU s) | Coverage (CPU s) | Added   |
|---------------------------------------|----------------|------------------|---------|
| Quote harness build                   | 296            | about 427        | +44 %   |
| Quote top-level tests, 72 runs        | 363            | 564              | +55 %   |
| Quote harness build and tests         | 659            | about 991        | +50 %   |
| Spread harness build                  | 523            | at least 737     | +41 %   |

`dv/mutants/mutants.tsv` holds 65 deliberate test bugs, each applied to a
copy of the RTL and run against its unit test by `make mutants`, which first
checks that every row's line is still in the RTL and ends with the counts of
killed, proved and waived rows. 54 rows are killed. M08, M10, M17, M21,
M34, M36, M56, M62, M65, M66 and M68 are proved equivalent to the RTL
(`dv/mutants/equivalent.txt`), with eqy or, for M65 and M66, with a
SymbiYosys miter, and every proof is rerun in CI. No row is waived. The
proofs, their boundaries and their run times are listed in
`doc/test_plan.rst` (Mutant equivalence proofs).

Four rows came back to the table after their lines had changed. M18 and
M23 had left when their lines were rewritten (the leg check lost its stale
term, and the scheduler's grant vector was renamed). Both carry their
original faults on the present lines and are killed. M21 had left when the
risk gate was rewritten and its stage 2 slot lost its reset, so its fault,
the slot at all ones when reset ends, is written on the line that now loads
that register. M66 had left with the load enable of the host buffer's parse
registers. The enable is back in `ut_txb_host`, so that the registers load
once a frame and hold while the next frame is written, and M66 stands on it
as drawn. Three rows stay out because their lines are gone: M09 (the
decoder's count over a Layout A header, which the arbiter now strips), M22
(the head valid of the scheduler's old queue) and M25 (the reset value of
the transmit ready, now a constant). None of them was listed as a survivor
when it left.

The synthesis figures below come from `make synth-<unit> SYN_BUILD=<build>`
at the slow corner before placement, at 3,103 ps. The memories are boxes
with the macros' timing, and the area is that of the standard cells alone.
Each row is one instance of the unit, and every row was run on the present
RTL. Every run meets the clock with no negative slack. The runs shared the
machine with the other work, so their times are not given.

| Unit       | Build  | Cells   | Flops   | Area (um2)  | Worst slack (ps) | Register to register (ps) |
|------------|--------|---------|---------|-------------|------------------|---------------------------|
| ut_rxmac   | quote  | 1,893   | 189     | 257         | +1,781           | +2,041                    |
| ut_parse   | quote  | 7,023   | 999     | 930         | +1,330           | +1,833                    |
| ut_arb     | quote  | 73,852  | 11,976  | 9,883       | +702             | +1,027                    |
| ut_dec     | quote  | 84,950  | 12,493  | 11,114      | +385             | +1,199                    |
| ut_book    | quote  | 27,812  | 3,467   | 3,659       | +1,811           | +2,172                    |
| ut_trg     | quote  | 315,661 | 24,865  | 37,482      | +1,193           | +1,262                    |
| ut_risk    | quote  | 155,320 | 18,705  | 21,681      | +934             | +1,378                    |
| ut_sched   | quote  | 80,807  | 10,154  | 10,622      | +452             | +1,192                    |
| ut_txb     | quote  | 49,145  | 8,242   | 6,767       | +1,592           | +2,055                    |
| ut_host    | quote  | 196,997 | 32,624  | 27,323      | +870             | +870                      |
| ut_time    | quote  | 4,030   | 577     | 570         | +1,635           | +1,998                    |
| ut_host_rx | quote  | 6,485   | 969     | 848         | +1,781           | +2,323                    |
| ut_host_tx | quote  | 860     | 191     | 133         | +2,200           | +2,719                    |
| ut_rxmac   | spread | 1,893   | 189     | 257         | +1,781           | +2,041                    |
| ut_parse   | spread | 7,023   | 999     | 930         | +1,330           | +1,833                    |
| ut_arb     | spread | 73,852  | 11,976  | 9,883       | +702             | +1,027                    |
| ut_dec     | spread | 84,950  | 12,493  | 11,114      | +385             | +1,199                    |
| ut_book    | spread | 28,646  | 3,640   | 3,744       | +1,830           | +2,207                    |
| ut_trg     | spread | 328,170 | 26,345  | 39,183      | +1,198           | +1,329                    |
| ut_risk    | spread | 373,268 | 46,992  | 52,585      | +943             | +1,390                    |
| ut_sched   | spread | 181,525 | 20,356  | 23,488      | +260             | +920                      |
| ut_txb     | spread | 53,561  | 8,242   | 7,169       | +1,525           | +1,962                    |
| ut_host    | spread | 343,365 | 55,078  | 47,468      | +6               | +6                        |
| ut_time    | spread | 5,025   | 623     | 686         | +1,680           | +1,994                    |
| ut_host_rx | spread | 11,268  | 1,592   | 1,453       | +1,679           | +2,205                    |
| ut_host_tx | spread | 904     | 199     | 142         | +2,154           | +2,670                    |

One instance of each unit adds up to 1,004,835 cells and 125,451 flops in
quote and 1,493,450 cells and 188,724 flops in spread, and the block repeats
the per-port units. The spread ut_host is the unit with the least margin
(+6 ps, from a ring tail register into the session hold flags), and its run
took 43 minutes, 26 of them in the mapping of ut_host_evt_stage. The worst
path of the spread ut_trg runs from a message field into a way's order
register.

ut_sched is now mapped one sub-module at a time with one copy of its queue,
bucket and snoop, because the flat mapper ran for over 20 minutes on the
spread ut_sched without finishing. The shared copies cannot take
per-strategy constants, so part of its rise from 62,292 cells (flat, earlier
RTL) is the method.

ut_host was 279,927 cells and 33,981 flops before its event staging used
AND-OR selects and its session record queues were narrowed, and 198,868
cells and 33,718 flops after (`make synth-ut_host`, quote). Since then the
staged gap, late-fail and order records are packed as they arrive, the
burst entries drop the stamps that are now taken at capture, each pending
counter count is sized for its largest increment between two flushes, the
command snapshot is written in the bus layout and its held read drives the
configuration request, and the two stamp pipelines are one. With these changes `make synth-ut_host` gives 195,093 cells and 32,576 flops (quote).
The generic counts of the changed sub-modules before and after (quote,
Yosys `synth -flatten -noabc` and `stat`, one sub-module at a time, the
counter RAM boxed as in the flow) are listed below.

| Sub-module                           | Cells before | Cells after | Flops before | Flops after |
|--------------------------------------|--------------|-------------|--------------|-------------|
| ut_host_evt_stage                    | 77,451       | 77,105      | 14,158       | 13,985      |
| ut_host_evt_stamp (both stamps)      | 8,524        | 8,142       | 890          | 634         |
| ut_host_evt with staging and stamps  | 109,144      | 106,226     | 18,802       | 18,447      |
| ut_host_cmd with its snapshot        | 31,255       | 30,894      | 7,058        | 7,026       |
| ut_host_cnt                          | 15,705       | 12,233      | 2,210        | 1,675       |

The staged reject records (80 per-strategy, per-reason slots, 11,520 flops in
quote) stay in flops. In one cycle a strategy can reject on each of its
lanes, each with its own reason (the risk gate and the scheduler, and in the
spread build also the gate's early queue-full or frame reject), so 2 or 3
of its slots can be written at once, and every strategy can do so in the
same cycle. A bank per strategy (10 x 144 bits) is under 4,096 bits and
would need 2 or 3 write ports, and one shared RAM would need 16 or 48
writes a cycle. The staging data and the command snapshot are under 4,096
bits in quote and map to flops either way.

The logic around those flops is now smaller. Each reject slot is wired only
to the lanes that can carry its reason (Architecture, Reject staging), so
most slots select no lane at all, and the slot of the taken strategy is
picked by two binary mux trees, the reason from each strategy's registered
candidate and then the strategy, instead of an AND-OR over every slot. The
flops are unchanged, and the mapped quote ut_host (196,997 cells against
195,093 before) did not shrink, because the mapper had already reduced the
old selects. The generic counts below
come from plain Yosys on one sub-module at a time, with `<build>` set to
`quote` or `spread`:

```
TMPDIR=/tmp yosys -p "read_slang +incdir+rtl/include +incdir+rtl/include/<build> \
  rtl/ut_ram_1r1w.v rtl/ut_ram_1p.v rtl/ut_fifo.v rtl/ut_host_evt_stage.v \
  --top ut_host_evt_stage; synth -flatten -noabc -top ut_host_evt_stage; stat"
```

For `ut_host_evt` the files `rtl/ut_host_evt_stamp.v` and `rtl/ut_host_evt.v`
are added and the top is `ut_host_evt`.

| Sub-module        | Build  | Cells before | Cells after | Flops before | Flops after |
|-------------------|--------|--------------|-------------|--------------|-------------|
| ut_host_evt_stage | quote  | 77,105       | 46,597      | 13,985       | 13,985      |
| ut_host_evt_stage | spread | 180,099      | 103,166     | 28,034       | 28,034      |
| ut_host_evt       | quote  | 106,226      | 75,632      | 18,447       | 18,447      |
| ut_host_evt       | spread | 222,884      | 145,951     | 34,374       | 34,374      |
ut_dec, ut_trg, ut_risk and ut_host are mapped one sub-module at a time.
The front end elaborates one module per instance, so the risk gates and
trigger ways are pointed at one copy before mapping (`syn/canonicalize.tcl`).
This took the quote ut_risk run from 19 minutes to 3 and let the whole ut_trg
finish in 18 minutes.

`make synth` also traces every unit input of `ut_top` to its driver
(`syn/unit_links.py`). An input must come from a flop, a synchronous RAM
read, a constant or a block input. An input driven from logic is either
listed in `syn/unit_links.tsv` with its reason or fails. Each one is timed
from the port slack of the two units' own runs, with 20 % of the period left
for the wire and the glue, and is "not timed" while one of the two runs is
missing. The soft reset of every port now leaves ut_host from a flop and the
host transmit stream leaves ut_host_tx from a register with a skid entry, so
neither is listed any more. The configuration answers are registered inside
ut_host, behind the OR of every unit's registered acknowledge. A register
after that OR would delay the acknowledge by a cycle, and a unit that still
sees its request would serve it twice, so these three stay listed. The
receive verdict of each port to ut_host (`vd_bad_o` of ut_parse), the
session grant (`sess_grant_o` of ut_sched) and the frame start to ut_trg
(`rx_sof_o` of ut_rxmac) leave their units from flops, which are loaded a
cycle earlier from the terms that fed the old glue. Each reaches the
receiving unit in the same cycle as before, and bound assertions compare it
with the old term in every test. The ready of the release handshake
(ut_sched.rel_ready_i) depends on the strategy that ut_sched presents in
the same cycle, so a register would need a skid entry per risk gate. In the
spread build the leg read of each book is started from the other feed's
arm-list RAM output, which is valid in that cycle only. Each of these would
come from a flop only with a cycle of delay, so they stay listed. The
extra-fire and leg-miss counts of every feed now reach ut_host from the
trigger unit's flops and are added in the counter block.

The inputs not driven by a flop are listed below. The drivers come from the
elaboration of `make synth-links` on the present RTL, which finds 4 such
inputs in quote and 6 in spread, all listed, and each is timed from the
port slacks of the two units' runs above. The check passes in both builds
(20,526 input bits in quote and 42,427 in spread).

| Unit input               | Builds        | Driven from                            | Slack (ps), quote / spread |
|--------------------------|---------------|----------------------------------------|----------------------------|
| ut_host.cfg_ack_i        | quote, spread | every unit's cfg_ack_o                 | +2,140 / +2,146            |
| ut_host.cfg_err_i        | quote, spread | every unit's cfg_err_o                 | +2,287 / +2,296            |
| ut_host.cfg_rdata_i      | quote, spread | every unit's cfg_rdata_o               | +2,306 / +2,312            |
| ut_sched.rel_ready_i     | quote, spread | ut_risk.rel_ready_o                    | +1,046 / +1,002            |
| ut_book.leg_rd_valid_i   | spread        | the other feed's ut_trg.leg_rd_valid_o | - / +2,137 (each feed)     |

`make netlist-x` starts each unit netlist from X in Icarus with the
platform's cell models and the RAM wrappers' RTL in place of the macro
boxes, releases reset and fails if a control output listed in
`syn/netlist_x.tsv` is unknown in reset or in the 8 cycles after. Its
check passed on all 26 netlists of the table above, run one netlist at a
time (`make netlist-x-<build>-<unit>`, the same check that `make netlist-x`
runs over the whole list). The ut_txb netlists were checked again after
its last change.

`make netlist-top` builds the harness with the netlists of ut_rxmac,
ut_parse, ut_dec, ut_time, ut_host_rx and ut_host_tx (quote) in place of
their RTL, and `main_b` passes on it with a worst reaction of 15 cycles.
Those netlists are of the present RTL. The other units stay RTL there,
because their netlists are too large to build in the harness on this
machine.

`make pnr UNIT=<unit> VARIANT=<build>` takes one unit through the OpenROAD
flow with the same `syn/config.mk` and `syn/ut_unit.sdc`. The RAM wrappers
are built from the platform's fakeram7 and fakeregfile macros, with a
register that holds the read data between reads as the wrapper does. Port
delays are taken from the clock arrival at one of the unit's own flops, the
reset is timed from placement on, and the clock is propagated after clock
tree synthesis. The slack below (ps) is after detailed routing with
extracted parasitics, at the slow (WC) and fast (BC) corners.

| Unit         | Build  | Setup WS WC | Setup TNS WC | Hold WS WC | Hold TNS WC | Setup WS BC | Setup TNS BC | Hold WS BC | Hold TNS BC |
|--------------|--------|-------------|--------------|------------|-------------|-------------|--------------|------------|-------------|
| ut_host_tx   | quote  | +1,614.6    | 0.0          | +0.0       | 0.0         | +1,746.0    | 0.0          | +0.0       | 0.0         |
| ut_rxmac     | quote  | +1,666.7    | 0.0          | +8.6       | 0.0         | +2,243.2    | 0.0          | +4.9       | 0.0         |
| ut_time      | quote  | +1,626.4    | 0.0          | +17.1      | 0.0         | +2,084.3    | 0.0          | +3.9       | 0.0         |
| ut_host_rx   | quote  | +1,367.9    | 0.0          | +20.3      | 0.0         | +1,587.1    | 0.0          | +4.7       | 0.0         |
| ut_parse     | quote  | +1,001.5    | 0.0          | +10.1      | 0.0         | +1,817.7    | 0.0          | +1.9       | 0.0         |
| ut_sched_arb | spread | +1,080.6    | 0.0          | +19.6      | 0.0         | +1,502.0    | 0.0          | +6.5       | 0.0         |

The area, utilisation, router violations and power of the same layouts are
listed below.

| Unit         | Build  | Cell area (um2) | Macro area (um2) | Utilisation (%) | DRC | Power WC (mW) | Power BC (mW) |
|--------------|--------|-----------------|------------------|-----------------|-----|---------------|---------------|
| ut_host_tx   | quote  | 11              | 0                | 33.4            | 0   | 0.01          | 0.02          |
| ut_rxmac     | quote  | 320             | 0                | 47.4            | 0   | 0.94          | 1.57          |
| ut_time      | quote  | 685             | 562              | 43.0            | 0   | 4.79          | 5.44          |
| ut_host_rx   | quote  | 1,312           | 4,494            | 41.3            | 0   | 32.11         | 33.42         |
| ut_parse     | quote  | 974             | 0                | 41.6            | 0   | 1.66          | 2.66          |
| ut_sched_arb | spread | 81              | 0                | 48.2            | 0   | 0.06          | 0.10          |

ut_rxmac and ut_host_tx were laid out while the port delays were still
taken from the ideal clock edge, which is the harder case for hold at the
inputs. The ut_parse layout took 72 minutes at 3 threads, 62 of them in
detailed routing, with a peak of 3.0 GB. One layout is run at a time, and a
unit past 40,000 cells is laid out at reduced sizes or by parts. The spread
scheduler's arbiter (`make pnr UNIT=ut_sched_arb VARIANT=spread`, 16
strategies) took 3 minutes at 2 threads. Each part below has its setting in
`syn/config.mk` and elaborates as a top, but none has been laid out yet:

- ut_trg by one trigger way with its slot RAM (`make pnr UNIT=ut_trg_way_slot`,
  top in `syn/ut_trg_way_slot.v`) and ut_risk by one risk gate with its slot
  RAMs (`make pnr UNIT=ut_risk_gate`).
- ut_arb by one line (`ut_arb_line`), the quote scheduler's arbiter
  (`ut_sched_arb`), ut_txb by its session tables (`ut_txb_session`),
  `ut_txb_patch` and `ut_txb_xgmii`.
- ut_host by its sub-modules `ut_host_cmd`, `ut_host_cnt`, `ut_host_limits`,
  `ut_host_evt_regs` and `ut_host_regs`. ut_host_evt_stage (79,773 cells)
  has no part small enough.
- ut_book at 128 instruments (`INSTRS`), where the book and the leg mirror
  map to the platform's 1R1W register-file macros. At full size they have no
  macro of their shape.
- ut_dec is not laid out, because its type table alone (ut_dec_table) is
  71,995 cells and the type count is not a parameter.

The memories, their shapes and the ASAP7 macros that can hold them are
listed below (R13). The fakeram macros are one-port and the fakeregfile
macros 1R1W.

| Memory                  | Type | Shape (depth x bits) | Per build (quote, spread) | ASAP7 macro |
|-------------------------|------|----------------------|---------------------------|-------------|
| Elastic buffer          | 1P   | 1,024 x 126          | 2, 4                      | 4 fakeram7_256x256 |
| Book                    | 1R1W | 16,384 x 224         | 1, 2                      | none fits   |
| Leg mirror              | 1R1W | 16,384 x 81          | 0, 2                      | none fits   |
| Trigger slots           | 1P   | 512 x 572            | 8, 16                     | 6 fakeram7_256x256 |
| Arm list                | 1P   | 16,384 x 95          | 1, 2                      | 24 fakeram7_2048x39 |
| Templates               | 1P   | 512 x 256            | 2, 4                      | 2 fakeram7_256x256 |
| Host receive buffer     | 1R1W | 512 x 64             | 4, 8                      | 4 fakeregfile_128x64 |
| Risk slots (per bank)   | 1R1W | 128 x 64, 64 x 64    | 32, 64                    | 1 fakeregfile_128x64 or 64x64 |
| Reaction histograms     | 1R1W | 256 x 32, 512 x 32   | 1, 1                      | 2 or 4 fakeregfile_128x64 |
| Host counters           | 1R1W | 163 x 32, 326 x 32   | 1, 1                      | 2 or 3 fakeregfile_128x64 |

## Known issues

Each line is a failing test, a missed target, a feature not yet built or a
weakness found and not yet mended.

- `reaction_sweep_full` (`make perf`) fails in spread. Each run below used
  the list's options, one test at a time. Quote runs its whole length
  (1,824,231 cycles, 166 s) and passes. Every sent order matches the model,
  the sequence invariant holds and the reject counts agree. Spread also runs
  its whole length (1,875,278 cycles, 608 s), sends 7,065 orders, aborts
  118 and leaves 149 free orders unsent, and every order frame matches a
  model order. It fails only at the final counter reads: feed 0
  `DUP_COUNT` reads 11,039 where the model counts 11,040, and the model is
  wrong. At cycle 373,076 line A's bad duplicate (S 11,227) and line B's
  packet S 11,235, which holds H, reach their header fields in the same
  cycle. The Interface Specification (A/B arbitration) decides the packet
  that holds H first, so the block lets the duplicate wait, its bad verdict
  arrives at 373,122 while it waits, and it is dropped without a count. The
  model picks the earlier arrival with line A winning ties, decides the
  duplicate first and counts it. The model also decides more than one
  packet in a cycle, against the rule of one a cycle, which changed no count
  in this run. The model is not yet mended.
  The worst reactions by path, up to the end of each run, are listed below.
  Every order on an idle port met 16 cycles in both runs. In spread, 13
  orders came from the copy whose byte arrived later, and the worst of them
  took 17 cycles from the earlier byte.

  | Path                                  | Quote | Spread |
  |---------------------------------------|-------|--------|
  | Instrument field                      | 16    | 16     |
  | Field before the slot read            | 15    | 15     |
  | Field after the slot read             | 15    | 15     |
  | Leg read                              | none  | 16     |
  | First packet after a bad frame        | 15    | 15     |
  | First packet after a loss on its line | 15    | 15     |
- The harness matches an order frame only below the cycle up to which the
  model has handled every event, which covers the model's hold-back of a
  message while its feed or leg feed is stale. A packet held in an elastic
  buffer can still be read before the model's estimate of that read, so a
  frame waits unmatched there, and a wrong match needs an identical or a
  very short cut frame. When a whole frame fits both an optional order and
  a firm order of one strategy, the harness follows the port's later frames
  and passes the optional order over once the firm order's limit has passed
  with no frame. That limit leaves out throttle, ring-tail and soft-reset
  releases, where the frame can still go to the firm order too early.
- The model is lenient in places. A stale cause of the message's own feed
  that starts inside the range of cycles in which a deciding byte can be
  read makes the order free, so buffered packets read after a gap are not
  checked (5 orders in `ab_buffer_full`). A new stale cause between a
  message and a CLEAR leaves the order free instead of ruling it out. When a
  strategy's first firing way is free and a later one is firm, the one model
  order is free. A free order that is not sent returns its exposure to the
  harness's books but not its bucket token, and when its verdict is bad it
  may be missing from the block's rejects. A way whose deciding frame can be
  known bad when the way is selected fires on a stale feed (Interface
  Specification, Triggers, Evaluation). The specification gives no cycle
  for the selection, and a buffered byte may be read from its receive cycle
  on, so the model leaves such a way free whenever the frame's last FCS byte
  comes no more than 12 cycles after the latest read of its deciding byte. In `risk_rejects` 4 orders over
  their bound pass because a later identical order of a full queue fits it.
  For leg reads the model knows a gap's cycle only to within the spread of
  verdict arrival (4 cycles before and after its own estimate) and does not
  know when the records of the previous cause are queued, so it leaves leg
  reads free in that range and up to 8 cycles after the previous cause.
- A good copy whose first message byte arrives while the other line's bad
  copy is still decoding or waiting for its verdict is read from the buffer,
  because the feed has one decoder and the first arrival wins. It waits up
  to 387 cycles in `make test-arb` (a 1,536-byte bad copy).
- The summed job time of a CI run is 6,919 CPU seconds in the run listed
  under Build and test, against the target of 6,000. The mutants (2,984, of
  which the equivalence proofs take 1,533), the unit bench and harness
  builds (1,622) and the top-level tests (1,450) are the largest shares. A
  build without output groups was tried on the time bench and cost more (61
  CPU seconds against 51) with no gain for its mutants. Verilator rewrites
  every output file of a mutant, so only the object cache, which is already
  used, shares work between mutants.
- Layout was run for five quote units and the spread scheduler's arbiter
  only. The other parts of the large units listed under the layout tables,
  ut_dec and the rest of the spread build are not laid out. The layout of ut_book at 128 instruments (quote,
  `make pnr UNIT=ut_book VARIANT=quote`) was still in detailed routing, with
  10,680 router violations left after its first pass, when the work stopped.
  The layout of one risk gate with its slot RAMs (quote,
  `make pnr UNIT=ut_risk_gate VARIANT=quote`, its second run) placed at 42 %
  utilisation (4,175 um2 with the macros) and met setup at the slow corner
  after clock tree synthesis (+615 ps) and global routing (+583 ps). It was
  stopped in detailed routing, at 60 % of the first optimisation pass with
  2,838 router violations left (5,199 after the initial pass), so that the
  CI runs had the machine's cores.
- `arb_order` is bounded (BMC depth 13 at 16-word, 4-packet buffers). PDR at
  smaller buffers did not converge in 31 minutes, and k-induction at depth 14
  failed its induction step without helper invariants. `host_firewall` is
  bounded at depth 21.
- How a packet that ends in the beat of its first message byte moves H is
  not stated by the specification, so its two arbiter points are excluded
  from coverage unchecked.
- The specification does not state in which scheduler decision a `WEIGHT`
  write first counts. The RTL takes the winner's rounds from the old weight
  and its credit from the new one in that cycle, and clamps a credit below
  one frame to zero. That point is excluded from coverage unchecked.
- The host checker asserts that register reads, and the counter reads among
  them, start at least three cycles apart, and it holds in every unit and
  top-level test. No test sends a read address before the previous read's
  response, so the bound itself is not exercised: a copy whose read channel
  starts the next read while the response is being accepted (two cycles
  apart) still passes `make test-host`.
