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

The tests collect coverage themselves. `make test` builds every unit bench
and the harness of both builds once, with Verilator's line, branch and user
coverage and every bound checker (the cover checkers included), runs each
unit bench and top-level test once, and ends with the coverage check of
both builds. The check fails when a unit falls under 90 % of its lines or
branches, when an exclusion has no reason, when a cover bin of the test plan
is missed, or when a run left no data (`doc/test_plan.rst`, Coverage).

Each process of a CI proof is limited to 1,200 CPU seconds
(`FORMAL_CI_CPU`), and the proof to 3,600 s of wall time (`FORMAL_CI_TIME`).
The CPU limit is the one that matters, because the load of a shared machine
stretches wall time but not CPU time. The wall-clock limit only keeps a run
inside the 120 minutes of CI. A proof that reaches either limit fails.

Unit benches are built at -O0 without module inlining, except the scheduler
bench at -O1, so that a mutant recompiles only the changed module's output
groups and takes the other objects from the object cache. The mutant copies
use the benches' options, coverage included, for the same reason. A mutant
bench is run with `+stop_on_error`. The scheduler bench then ends at its
first error, because one error already kills the mutant, while `make test`
still runs it to the end and counts its errors. In the harness the verilated
design is built at -O1 (`SIM_RTL_OPT`) and the harness, the model and the
Verilator runtime at -O2 (`SIM_OPT`). Each build writes the cases of its own
test list before its harness is linked, and `make perf` writes those of the
long runs when it needs them. The make targets are listed below.

| Target                   | What it runs                                        |
|--------------------------|-----------------------------------------------------|
| `make lint`              | Verilator -Wall and slang on both builds            |
| `make test`              | unit and top-level tests of both builds with coverage, then the coverage check |
| `make elab`              | Yosys elaboration of both builds, no latch or loop  |
| `make mutants`           | the deliberate test bugs of `dv/mutants/mutants.tsv` and `dv/mutants/planted.tsv` |
| `make formal-ci`         | the proofs short enough for CI (`txb_session` task `prove_ci`, `sched_remap`) |
| `make formal`            | every proof with its covers (outside CI)            |
| `make perf`              | the long runs of `dv/tests/cases/tests_perf*.txt` (outside CI) |
| `make coverage`          | the same as `make test`; `make coverage-quote` and `make coverage-spread` run and check one build |
| `make coverage-units-quote` | the unit benches of one build, a lower bound of the merged figures; also `-spread` |
| `make model`             | Murphi models (outside CI)                          |
| `make synth`             | unit synthesis and timing on ASAP7, flop check between units (outside CI) |
| `make netlist-x`         | every unit netlist of both builds from X through reset in Icarus (outside CI) |
| `make netlist-top`       | `main_b` in the harness with unit netlists in place of their RTL (outside CI) |
| `make pnr UNIT=ut_time VARIANT=quote` | layout of one unit or part on ASAP7 (outside CI) |

`./build/quote/ut_sim --feed gen:burst16 --seed 11 --drop-b 0.001 --pcap-out
orders.pcap` runs the harness on generated traffic with every trigger slot
armed after `make test`, and `tshark -r orders.pcap -o ip.check_checksum:TRUE
-o tcp.check_checksum:TRUE` checks the orders' checksums.

The make commands of `.ci/run` were run on a clean clone of main with an
empty object cache (`make -j4 -k lint test elab mutants` beside
`make -j2 -k formal-ci`, with 4 jobs where `.ci/run` takes one per core),
while three layouts and the unit syntheses shared the machine's 8 cores. The
run passed, and its figures are listed below. Its wall time is that of a
loaded machine and says nothing of the 30-minute aim, while the CPU sum does
not grow with the load. On 2 cores the CPU sum gives about 46 minutes.

| Wall time      | Summed wall (s) | Summed CPU (s) | Jobs | Slowest CI proof                    | Result               |
|----------------|-----------------|----------------|------|-------------------------------------|----------------------|
| 33 min (1,954 s) | 7,648         | 5,470          | 265  | `sched_remap`, 112 s wall, 84 s CPU | 235 passed, 0 failed |

The shares by kind of job are listed below.

| Jobs (kind in `build/times.log`)                  | Jobs | CPU s |
|---------------------------------------------------|------|-------|
| mutants and the planted fault (`mutant`)          | 65   | 2,014 |
| top-level tests with coverage (`top`)             | 135  | 1,574 |
| unit bench and harness builds (`build`)           | 28   | 1,255 |
| unit bench runs with coverage (`run`)             | 26   | 314   |
| CI proofs (`formal-ci`)                           | 2    | 130   |
| elaboration, verilation, lint, cases, coverage check | 9 | 181   |

The ten mutant proofs take 892 of the mutants' CPU seconds, the largest
being M10 (264), M21 (202), M65 (129) and M08 (92). The largest other jobs
are the spread harness build (276 CPU s), the spread `line_rate` test (198)
and the quote harness build (148). A mutant bench is run with
`+stop_on_error` and rebuilds only the changed module's output groups from
the object cache, so most mutants take 15 to 50 CPU seconds.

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
| Reaction, long sweeps of 1.8 M cycles    | `reaction_sweep_full` (`make perf`) | 16 cycles, both builds (target 16) |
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

The long sweeps of `make perf` (`reaction_sweep_full`, quote 1,824,231
cycles and spread 1,875,278 cycles) pass their whole length in both builds.
The worst reaction of each path on an idle port is listed below.

| Path                                  | Quote | Spread |
|---------------------------------------|-------|--------|
| Instrument field                      | 16    | 16     |
| Field before the slot read            | 15    | 15     |
| Field after the slot read             | 15    | 15     |
| Leg read                              | none  | 16     |
| First packet after a bad frame        | 15    | 15     |
| First packet after a loss on its line | 15    | 15     |

Each run prints how many of its orders the model decided firmly and how many
it left free, and the counts of the two long sweeps are listed below. A free
order is checked when it is sent and accounted when it is not.

| Build  | Firm orders | Free orders sent | Free orders left unsent |
|--------|-------------|------------------|-------------------------|
| quote  | 3,835       | 14               | 89                      |
| spread | 7,267       | 14               | 165                     |

In the spread sweep 14 orders came from the copy whose deciding byte
arrived later, all of them copies that waited in a buffer while line A won,
the worst 145 cycles after the earlier byte. In the quote sweep there was
one, 13 cycles after it.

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

Coverage is collected by the CI test runs themselves (Build and test). A
point counts as hit when any run of the build hits it. The CI run listed
under Build and test merged 161 data files (13 unit benches and 80 top-level
tests in quote, 13 and 55 in spread), and every unit of both builds meets
the goal of 90 % of lines and branches. Every one of the 58 cover group bins
is hit in each build. The bins reached by unit benches alone are the four
below in quote and 17 in spread, among them the risk reasons other than the
band, kill, time-to-live, queue and frame reasons, the full and held rings,
line B's return and a loss ended by a full buffer or the hole timeout.

| Bin                                          | Reached in quote by |
|----------------------------------------------|---------------------|
| `cg_bank_switch` `cp_switch` at_packet_start | `tb_trg`            |
| `cg_ring` `cp_error_set` error               | `tb_host`           |
| `cg_ring` `cp_error_held` error              | `tb_host`           |
| `cg_verdict_stage` `cp_stage` grant          | `tb_txb`            |

The scheduler's bin for a `WEIGHT` write that waits for the next decision
(`cg_sched_state` `cp_weight_moved`) is hit by the scheduler bench and by
`weight_timing` in both builds. Line A declared dead and returned to service (`cp_dead_a`) is hit at
the top level by `ab_dead_line_a` alone, and a host frame granted and
waiting while orders bid on its port (`cp_host`) by `host_contention` alone.
Both tests check their outcome through the harness.

The table below gives the line and branch figures of each unit.

| Unit   | quote                       | spread                       |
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
(Coverage), together with the unit cases added for coverage. No point is
excluded any longer for a behaviour that the specification does not state.
The default of the feed event kind in ut_host is excluded but hit: each
top-level run hits it three times or not at all, whatever its feed events,
so the hits come from the seeded random initial state of the harness.

`dv/mutants/mutants.tsv` holds 64 deliberate test bugs, each applied to a
copy of the RTL and run against its unit test by `make mutants`, which first
checks that every row's line is still in the RTL and ends with the counts of
killed, proved and waived rows. 54 rows are killed. M08, M10, M17, M21,
M34, M36, M62, M65, M66 and M68 are proved equivalent to the RTL
(`dv/mutants/equivalent.txt`), with eqy or, for M65 and M66, with a
SymbiYosys miter, and every proof is rerun in CI. No row is waived. The
proofs, their boundaries and their run times are listed in
`doc/test_plan.rst` (Mutant equivalence proofs). `dv/mutants/planted.tsv`
holds one hand-written deliberate test bug, P01, a host read channel that
starts the next read two cycles after the previous one. `make mutants` runs
it like a row of the table, and it is killed by the host checker's read
spacing assertion in `make test-host`.

Four rows came back to the table after their lines had changed. M18 and
M23 had left when their lines were rewritten (the leg check lost its stale
term, and the scheduler's grant vector was renamed). Both carry their
original faults on the present lines and are killed. M21 had left when the
risk gate was rewritten and its stage 2 slot lost its reset, so its fault,
the slot at all ones when reset ends, is written on the line that now loads
that register. M66 had left with the load enable of the host buffer's parse
registers. The enable is back in `ut_txb_host`, so that the registers load
once a frame and hold while the next frame is written, and M66 stands on it
as drawn. Four rows stay out because their lines are gone: M09 (the
decoder's count over a Layout A header, which the arbiter now strips), M22
(the head valid of the scheduler's old queue), M25 (the reset value of the
transmit ready, now a constant) and M56 (the reset of the time unit's
adjustment stage, which went when an adjustment came to reach the clock in
the cycle it is presented). None of them was listed as a survivor when it
left, and M56 left as a proved row.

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
| ut_dec     | quote  | 85,121  | 12,493  | 11,127      | +383             | +1,168                    |
| ut_book    | quote  | 27,812  | 3,467   | 3,659       | +1,811           | +2,172                    |
| ut_trg     | quote  | 315,661 | 24,865  | 37,482      | +1,193           | +1,262                    |
| ut_risk    | quote  | 155,320 | 18,705  | 21,681      | +934             | +1,378                    |
| ut_sched   | quote  | 80,685  | 10,202  | 10,625      | +451             | +1,076                    |
| ut_txb     | quote  | 49,145  | 8,242   | 6,767       | +1,592           | +2,055                    |
| ut_host    | quote  | 198,802 | 32,640  | 27,438      | +1,005           | +1,005                    |
| ut_time    | quote  | 4,704   | 513     | 619         | +1,605           | +2,003                    |
| ut_host_rx | quote  | 6,485   | 969     | 848         | +1,781           | +2,323                    |
| ut_host_tx | quote  | 860     | 191     | 133         | +2,200           | +2,719                    |
| ut_rxmac   | spread | 1,893   | 189     | 257         | +1,781           | +2,041                    |
| ut_parse   | spread | 7,023   | 999     | 930         | +1,330           | +1,833                    |
| ut_arb     | spread | 73,852  | 11,976  | 9,883       | +702             | +1,027                    |
| ut_dec     | spread | 85,121  | 12,493  | 11,127      | +383             | +1,168                    |
| ut_book    | spread | 28,646  | 3,640   | 3,744       | +1,830           | +2,207                    |
| ut_trg     | spread | 328,170 | 26,345  | 39,183      | +1,198           | +1,329                    |
| ut_risk    | spread | 373,268 | 46,992  | 52,585      | +943             | +1,390                    |
| ut_sched   | spread | 183,196 | 20,452  | 23,786      | +285             | +851                      |
| ut_txb     | spread | 53,561  | 8,242   | 7,169       | +1,525           | +1,962                    |
| ut_host    | spread | 340,624 | 55,110  | 47,642      | +667             | +667                      |
| ut_time    | spread | 5,781   | 559     | 743         | +1,534           | +1,979                    |
| ut_host_rx | spread | 11,268  | 1,592   | 1,453       | +1,679           | +2,205                    |
| ut_host_tx | spread | 904     | 199     | 142         | +2,154           | +2,670                    |

One instance of each unit adds up to 1,007,363 cells and 125,451 flops in
quote and 1,493,307 cells and 188,788 flops in spread, and the block repeats
the per-port units. The spread ut_sched is the unit with the least margin
(+285 ps, from the stamp input into a queue's reject reason). The spread
ut_host met its earlier run by only +6 ps, on a path from a ring tail
register through the capture pick into the session hold flags. Its ring full
flags are now registers and the pick only selects between two precomputed
hold outcomes (Architecture, Session transmit rings), which gives +667 ps
with 32 more flops. Its worst path now runs from the capture pointer into a
ring's allocation register. The worst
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
runs over the whole list). The netlists of ut_txb after its last change,
and those of ut_host and ut_sched in both builds, ut_dec (quote) and ut_time
in both builds on the present RTL, were checked again the same way.

`make netlist-top` builds the harness with unit netlists in place of their
RTL and runs `main_b`. Each instance of a unit named in `GL_TOP_UNITS` takes
the netlist where its parameters equal those of the synthesis, keeps its RTL
otherwise, and the run prints which, so ut_txb's netlist of the first order
port (`PORT` 2) stands in `g_tx[2]` while the feed ports and the second order
port stay RTL. `SYN_WORK_<unit>` takes one unit's netlist from another
synthesis folder. Every quote unit has passed `main_b` as a netlist, in the
runs below, each with the worst reaction of 15 cycles that the RTL gives.
Peak memory is that of the largest process (Verilator), and the times are
wall times with a cold object cache on the shared machine.

| `GL_TOP_UNITS`                                   | Harness build | Peak memory | `main_b` |
|--------------------------------------------------|---------------|-------------|----------|
| ut_book                                          | 254 s         | 0.9 GB      | pass     |
| ut_txb (order port 2 only)                       | 313 s         | 1.3 GB      | pass     |
| ut_arb                                           | 334 s         | 1.8 GB      | pass     |
| ut_sched                                         | 246 s         | 1.3 GB      | pass     |
| ut_risk                                          | 685 s         | 2.2 GB      | pass     |
| ut_trg                                           | 952 s         | 5.4 GB      | pass     |
| ut_host                                          | 703 s         | 5.0 GB      | pass     |
| ut_arb ut_book ut_risk ut_sched ut_txb           | 673 s         | 6.5 GB      | pass     |
| ut_rxmac ut_parse ut_dec ut_time ut_host_rx ut_host_tx (default) | 262 s | 3.2 GB | pass |
| ut_sched, present RTL                            | 146 s         | 1.2 GB      | pass     |
| ut_host, present RTL                             | 467 s         | 5.1 GB      | pass     |

The netlists of ut_arb, ut_book, ut_risk, ut_trg and ut_txb are of the
present RTL. The ut_sched and ut_host netlists of the first eight runs were
synthesized before the scheduler's `WEIGHT` timing change and the ut_host
changes (event master hold path, refused reads), so both units and the
default list were run again on netlists of the present RTL (last three
rows). ut_trg and ut_host were
not run together, because their builds alone take 5.4 and 5.0 GB.

`make pnr UNIT=<unit or part> VARIANT=<build>` takes one unit or part through
the OpenROAD flow with the same `syn/config.mk` and `syn/ut_unit.sdc`. The
RAM wrappers are built from the platform's fakeram7 and fakeregfile macros,
with a register that holds the read data between reads as the wrapper does.
Port delays are taken from the clock arrival at one of the unit's own flops,
the reset is timed from placement on, and the clock is propagated after
clock tree synthesis. Every macro has its pins on one long edge, so the
macro halo is 10 um across that edge and 2 um along it, and hold is
repaired to +20 ps. The slack below (ps, worst and total negative) is after
detailed routing with extracted parasitics, at the slow (WC) and fast (BC)
corners. Each row is a layout that reached every net routed, no router
violation and no negative slack.

| Layout | Build and sizes | Setup WS / TNS, WC | Hold WS / TNS, WC | Setup WS / TNS, BC | Hold WS / TNS, BC |
|--------|-----------------|--------------------|-------------------|--------------------|-------------------|
| `ut_host_tx` | quote | +1,614.6 / 0.0 | +0.0 / 0.0 | +1,746.0 / 0.0 | +0.0 / 0.0 |
| `ut_rxmac` | quote | +1,666.7 / 0.0 | +8.6 / 0.0 | +2,243.2 / 0.0 | +4.9 / 0.0 |
| `ut_time` | quote | +1,626.4 / 0.0 | +17.1 / 0.0 | +2,084.3 / 0.0 | +3.9 / 0.0 |
| `ut_host_rx` | quote | +1,367.9 / 0.0 | +20.3 / 0.0 | +1,587.1 / 0.0 | +4.7 / 0.0 |
| `ut_parse` | quote | +1,001.5 / 0.0 | +10.1 / 0.0 | +1,817.7 / 0.0 | +1.9 / 0.0 |
| `ut_sched_arb` | spread, 16 strategies | +1,080.6 / 0.0 | +19.6 / 0.0 | +1,502.0 / 0.0 | +6.5 / 0.0 |
| `ut_sched_arb` | quote, 8 strategies | +1,284.5 / 0.0 | +5.6 / 0.0 | +1,596.3 / 0.0 | +1.3 / 0.0 |
| `ut_txb_patch` | quote | +996.1 / 0.0 | +36.6 / 0.0 | +1,475.2 / 0.0 | +18.1 / 0.0 |
| `ut_txb_xgmii` | quote (second run) | +1,412.6 / 0.0 | +44.9 / 0.0 | +1,663.9 / 0.0 | +19.3 / 0.0 |
| `ut_host_regs` | quote | +1,789.0 / 0.0 | +42.9 / 0.0 | +2,130.3 / 0.0 | +20.0 / 0.0 |
| `ut_dec` | quote, 8 types of 8 fields | +156.4 / 0.0 | +39.9 / 0.0 | +1,423.0 / 0.0 | +18.0 / 0.0 |
| `ut_host_evt_regs` | quote | +1,070.4 / 0.0 | +54.0 / 0.0 | +1,490.9 / 0.0 | +19.6 / 0.0 |

The router violations, areas, run times and peak memory of the same layouts
are listed below. Run times are wall times of the whole `make pnr` at two
threads on a machine shared with other work, except where noted. The first
six rows were run with a 2 um macro halo, the first eight with no hold
margin, and ut_rxmac and ut_host_tx while the port delays were still taken
from the ideal clock edge, which is the harder case for hold at the inputs.

| Layout | Build | Command | DRC | Cell area (um2) | Macro area (um2) | Utilisation (%) | Run time | Peak memory |
|--------|-------|---------|-----|-----------------|------------------|-----------------|----------|-------------|
| `ut_host_tx` | quote | `make pnr UNIT=ut_host_tx VARIANT=quote` | 0 | 11 | 0 | 33.4 | not recorded | not recorded |
| `ut_rxmac` | quote | `make pnr UNIT=ut_rxmac VARIANT=quote` | 0 | 320 | 0 | 47.4 | not recorded | not recorded |
| `ut_time` | quote | `make pnr UNIT=ut_time VARIANT=quote` | 0 | 685 | 562 | 43.0 | not recorded | not recorded |
| `ut_host_rx` | quote | `make pnr UNIT=ut_host_rx VARIANT=quote` | 0 | 1,312 | 4,494 | 41.3 | not recorded | not recorded |
| `ut_parse` | quote | `make pnr UNIT=ut_parse VARIANT=quote` | 0 | 974 | 0 | 41.6 | 72 min (3 threads) | 3.0 GB |
| `ut_sched_arb` | spread | `make pnr UNIT=ut_sched_arb VARIANT=spread` | 0 | 81 | 0 | 48.2 | 3 min | not recorded |
| `ut_sched_arb` | quote | `make pnr UNIT=ut_sched_arb VARIANT=quote` | 0 | 42 | 0 | 49.4 | 3 min | 1.1 GB |
| `ut_txb_patch` | quote | `make pnr UNIT=ut_txb_patch VARIANT=quote` | 0 | 497 | 0 | 42.8 | 25 min | 3.5 GB |
| `ut_txb_xgmii` | quote | `make pnr UNIT=ut_txb_xgmii VARIANT=quote` | 0 | 229 | 0 | 44.2 | 7 min | 2.5 GB |
| `ut_host_regs` | quote | `make pnr UNIT=ut_host_regs VARIANT=quote` | 0 | 617 | 0 | 49.0 | 12 min | 2.1 GB |
| `ut_dec` | quote | `make pnr UNIT=ut_dec VARIANT=quote` | 0 | 3,512 | 0 | 42.8 | 59 min | 8.2 GB |
| `ut_host_evt_regs` | quote | `make pnr UNIT=ut_host_evt_regs VARIANT=quote` | 0 | 1,843 | 0 | 48.0 | 31 min | 4.8 GB |

ut_host_tx, ut_rxmac (with ut_crc32), ut_time (with ut_time_hist and its
RAM), ut_host_rx (with ut_fifo, ut_rr_pick and its RAMs) and ut_parse (with
ut_csum and ut_fifo) are laid out whole. ut_sched_arb is the deficit round
robin of one order port of ut_sched, ut_txb_patch (with ut_csum) and
ut_txb_xgmii (with ut_crc32) are parts of ut_txb, and ut_host_regs and
ut_host_evt_regs are parts of ut_host. ut_dec at 8 types of 8 fields
(25,669 cells, against 85,121 at the builds' 32 types of 12 fields) is the
whole decoder, ut_dec_table and ut_dec_value included. The layouts that
missed are listed under Known issues. No layout covers
ut_arb, ut_book, ut_trg, ut_risk, the rest of ut_sched (its top, queues,
buckets and snoop), the rest of ut_txb (its top, session tables, verdict
unit and host buffer), the rest of ut_host, ut_rst_sync, ut_top or any
spread-only logic other than the spread scheduler's arbiter.

Each part has its setting in `syn/config.mk` and elaborates as a top. The
parts configured for the large units are one trigger way with its slot RAM
(`ut_trg_way_slot`, top in `syn/ut_trg_way_slot.v`), one risk gate with its
slot RAMs (`ut_risk_gate`), one arbiter line (`ut_arb_line`), the session
tables of the first order port (`ut_txb_session`), the host's sub-modules
`ut_host_cmd`, `ut_host_cnt` and `ut_host_limits`, ut_book
at 128 instruments (`INSTRS`, where the book and the leg mirror map to the
platform's 1R1W register-file macros) and ut_dec at 8 types of 8 fields
(`TYPE_COUNT`, `FIELD_COUNT`). ut_host_evt_stage (79,773 cells) has no part
small enough, and ut_arb, ut_trg and ut_risk have no parameter that brings
the whole unit under 40,000 cells.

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

- Layout (`make pnr`) covers only the units and parts listed in the layout
  tables, so the release figure of every net routed with no violation and
  no negative slack is not met for the block. The layouts that missed are
  listed below with their best figures. The runs were made on this
  machine's 23 GB beside other work.

  | Layout | Runs | Stage reached | Best figure |
  |--------|------|---------------|-------------|
  | `ut_risk_gate`, quote | 3 | routed, 0 violations | WC setup +546.7 ps, hold -2.5 ps (TNS -2.5); BC setup +1,554.5 ps, hold -1.0 ps (TNS -1.8); 102 min, 7.9 GB |
  | `ut_book`, quote, 128 instruments | 2 | detailed routing, second pass | 2,980 violations after the first pass (13,118 after the initial one), WC setup +1,158.4 ps after global routing |
  | `ut_host_limits`, quote | 1 | routed, 0 violations | WC setup +1,036.0 ps, hold +3.5 ps; BC hold -0.6 ps (TNS -0.6); 74 min, 6.1 GB |
  | `ut_trg_way_slot`, quote | 1 | macro placement | none |

  The last risk gate run took its clock tree and global routing from a run
  without the hold margin, and the ut_host_limits run had none either, so
  both miss hold by less than 3 ps. In the book the router's violations fell
  at every pass, so the 10,680 left after the first pass of its first run
  were not a placement fault. Its detailed router grew to 10.3 GB and was
  killed when the machine ran out of memory in its second pass, as was an
  earlier risk gate router at 6.2 GB. Two detailed routers of these sizes
  and a test build do not fit in 23 GB together. The macro placer of the
  trigger way ran for 40 minutes at about a tenth of a core under a load of
  28 without placing its six macros, and the run was stopped to give its
  slot to the book. ut_txb_xgmii missed hold by 1.4 ps on its first run and
  passed on its second, with the hold margin.
- The model is still lenient in places. When a strategy's first firing way
  is free and a later one is firm, the one model order is free, where the
  outcome is one firm order that is one of the two ways. In `risk_rejects`
  4 orders over their bound pass because a later identical order of a full
  queue fits it. A stale cause of the message's own feed that starts inside
  the range of cycles in which a deciding byte can be read makes the order
  free, so buffered packets read after a gap are not checked (5 orders in
  `ab_buffer_full`). A way whose deciding frame can be known bad when the
  way is selected is left free whenever the frame's last FCS byte comes no
  more than 12 cycles after the latest read of its deciding byte, because
  the specification gives no cycle for the selection. For leg reads the
  model knows a gap's cycle only to within 4 cycles of its own estimate and
  leaves leg reads free in that range. A free order left unsent returns its
  bucket token only when the harness decides that it was not sent, so
  orders the model decided in between see one token less.
- A way that rests on a `CLEAR` still queued in the model, with the feed left
  stale by a newer cause, fires nothing in the model, but no test reaches
  that case (its counter reads 0 in every run). The bound of 8 cycles within
  which the records of a stale cause are queued (Interface Specification,
  Book) is shown only by the tests passing.
- The harness matches an order frame only below the cycle up to which the
  model has handled every event, and never to a frame that starts after the
  first byte of a message still queued in the model. A packet held in an
  elastic buffer can still be read before the model's estimate of that
  read, so a frame waits unmatched there, and a wrong match needs an
  identical or a very short cut frame. When a whole frame fits both an
  optional order and a firm order of one strategy, the harness follows the
  port's later frames and passes the optional order over once the firm
  order's limit has passed with no frame. That limit leaves out throttle,
  ring-tail and soft-reset releases, where the frame can still go to the
  firm order too early.
- A good copy whose first message byte arrives while the other line's bad
  copy is still decoding or waiting for its verdict is read from the buffer,
  because the feed has one decoder and the first arrival wins. It waits up
  to 387 cycles in `make test-arb` (a 1,536-byte bad copy).
- The rule for a `WEIGHT` write against a scheduler decision is checked in
  the scheduler bench and by `weight_timing` at the top level. The rule for
  a packet cut short in the beat of its first message byte is checked in the
  arbiter bench and by `ab_cut_header` and `ab_cut_first_beat`. The model
  does not count `TRUNC`, so whether such a packet counts there is
  unchecked, and the decoder's handling of a delivered packet with no
  message bytes is tested in no bench.
- `arb_order` is bounded (BMC depth 13 at 16-word, 4-packet buffers). PDR at
  smaller buffers did not converge in 31 minutes, and k-induction at depth 14
  failed its induction step without helper invariants. `host_firewall` is
  bounded at depth 21.
- In `make -j8` the harness builds and the top-level tests start after most
  of the mutants, so on a free machine the top-level tests come last in a CI
  run.
