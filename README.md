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
runs `make formal-ci` in a make of its own at normal priority and the other
targets beside it at a lower priority with one job per core, so that a
loaded machine slows the builds rather than the time-limited proofs.
Verilator 5, slang, Yosys with read_slang and SymbiYosys must be on the
path. Both builds are rules of one make, and every job writes one line to
`build/times.log` with its wall seconds and its CPU seconds (user and system
time of its processes). `.ci/run` ends with their sums and the line
`N passed, N failed`. Unit benches are built at -O0 without module inlining,
except the scheduler bench at -O1, so that a mutant recompiles only the
changed module's output groups. In the harness the verilated design is built
at -O1 (`SIM_RTL_OPT`) and the harness, the model and the Verilator runtime
at -O2 (`SIM_OPT`). Each build writes the cases of its own test list before
its harness is linked, and `make perf` writes those of the long runs when it
needs them.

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

A `.ci/run` on a clean clone of the present main took 31 minutes on this
machine's 8 cores (1,859 s in make, 203 passed, 0 failed) while a layout and
a unit synthesis shared the machine. Its 236 jobs add up to 11,121 s of wall
time and 8,140 s of CPU time, so a 2-core machine should need about 70
minutes (an estimate from the CPU sum, not a run). The target of 6,000 s is
not met (known issues). The slowest CI proof took 130 s (`sched_remap`),
`txb_session` in its CI task 79 s. The longest jobs are the two harness
builds, the spread host and trigger bench builds, the case generation of
each build and the eqy proofs of the equivalent mutants.

Since that run the harness design is built at -O1, the long runs' cases are
no longer written for CI, and the eqy proof of the feed port mutants (M36,
M62) proves the read data and the late fail tables as one partition each
rather than one per bit. The jobs that these changes touch were measured
again on the same machine, under the load of other builds, with the CPU
seconds of `times.log` or of the same command under `time`. The figures are
listed below with the make target of each job.

| Job (make target)                           | Before (CPU s)            | After (CPU s) |
|---------------------------------------------|---------------------------|---------------|
| `build/quote/ut_sim`                        | 671 (-O2)                 | 285           |
| `build/spread/ut_sim`                       | 1,351 (the run above)     | 523           |
| `build/quote/cases/.done`                   | 154                       | 14            |
| `build/spread/cases/.done`                  | about 120 (the run above) | 25            |
| `mutant-M62`                                | 172                       | 91            |
| `mutant-M36`                                | 176 (the run above)       | 150           |
| `top-quote-*`, 7 longest tests side by side | 149 (-O2)                 | 166           |
| `test-top-quote`, all 69 tests              | not measured at -O2       | 347           |
| `top-spread-line_rate`                      | 183 (the run above)       | 242           |
| `test-top-spread`, all 42 tests             | not measured at -O2       | 988           |

Every top-level test of both builds passed at -O1 except `reaction_sweep`
in spread, which is a known issue, and the worst reaction stayed at 16
cycles in both builds. From these figures a new run should sum to about
6,850 CPU seconds, about an hour on 2 cores. This is an estimate, not a
run, and it is still above the target.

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
`reaction_sweep` (quote seed 94 over its whole run of 193,770 cycles, which
passes, and spread seed 95, where block and model part at a leg read in
cycle 41,042, see known issues) and by the other top-level tests of the CI run.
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

The worst order of this path took 16 cycles in the quote build
(`reaction_sweep`). In the spread build every other test stays within 15
cycles, and the sweep parts from the model on a leg read (known issues).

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
| Leg term, own feed's byte deciding | as the instrument path | 15 (`sp_leg`), `reaction_sweep` parts from the model (known issues) |

The first packet after a bad frame or a lost packet on its line takes the
bypass as any other first arrival, so its stages are those of the
instrument path.

| Path                                   | Worst, quote | Worst, spread | Test                      |
|----------------------------------------|--------------|---------------|---------------------------|
| First packet after a bad frame         | 15           | 15            | `reaction_sweep`, `r6_*`, `ab_corrupt_seq` |
| First packet after a loss on its line  | 15           | 15            | `reaction_sweep`          |

The target does not cover an order that waits for one of the causes listed
in doc/interface.rst (Reaction): a packet held in an elastic buffer (ahead
of H for a hole, behind a decoded packet whose verdict is pending, or while
the decoder reads an earlier buffered packet), a port that sent a frame
within 4 cycles before the deciding byte, a session held by its full ring,
a throttle or a share bucket, and a soft reset. Each cause has a release
cycle, and the order's Start character must follow the latest release that
applies by at most 16 cycles plus 4 cycles and 38 for every frame that its
port sends ahead of it, plus the transmit PCS gap cycles. The harness
assigns every order over 16 cycles to the cause that explains most of its
wait, checks it against that bound and fails an order over every bound that
applies. The worst order of each class and its bound, from the top-level
tests of the CI lists, are listed below.

| Excluded class                              | Quote, worst / bound (test)            | Spread, worst / bound (test)        |
|---------------------------------------------|----------------------------------------|-------------------------------------|
| Held behind a pending verdict               | 573 / 619 (`line_rate`)                | 745 / 824 (`ab_random`)             |
| Held ahead of H for a hole                  | 28,115 / 29,010 (`ab_hole_wait`, timer off) | 2,040 / 2,145 (`held_cross_feed`) |
| Held while the decoder reads a buffer       | 800 / 869 (`line_rate`)                | 665 / 711 (`ab_random`)             |
| Port busy within 4 cycles                   | 441 / 679 (`host_contention`)          | 4,302 / 6,269 (`weighted_share`)    |
| Ring tail wait                              | 5,415 / 5,591 (`ring_session_full`)    | none late                           |
| Throttle or share bucket                    | 841 / 879 (`session_throttle`)         | 841 / 879 (`session_throttle`)      |
| Soft reset                                  | 6,411 / 6,620 (`s6_tag_reuse`)         | 1,400 / 1,457 (`soft_order_mid`)    |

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
| `sched_wait`   | PDR (unbounded) | 2 strategies, 2 sessions, 1 order port         | 14 min   | pass   |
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

`make coverage-units-quote` and `make coverage-units-spread` ran the unit
benches of each build with coverage (Verilator's line, branch and toggle
points, per unit) on the present RTL, with the unit cases added for coverage.
A point counts as hit when any run of the build hits it, so these figures
are a lower bound of the merged ones, and every unit of both builds meets the
goal of 90 % of lines and branches from its unit bench alone. The cover group
bins are printed but not checked by these targets, because several are
reached only by top-level tests. The last merged figures of the quote build
come from `make coverage-quote` on the RTL before the leg mirror serial and
the host changes listed below the synthesis table, where every one of the 57
bins was hit. Coverage is kept outside CI, because collecting it doubles the
run time of the tests.

The table below gives the line and branch figures of each unit.

| Unit   | quote, unit benches | spread, unit benches | quote, merged (earlier RTL) |
|--------|---------------------|----------------------|-----------------------------|
| arb    | 100 %, 100 %        | 100 %, 100 %         | 100 %, 98.8 %               |
| book   | 100 %, 100 %        | 100 %, 100 %         | 100 %, 100 %                |
| dec    | 100 %, 100 %        | 100 %, 100 %         | 100 %, 100 %                |
| host   | 100 %, 100 %        | 100 %, 100 %         | 100 %, 99.8 %               |
| parse  | 100 %, 100 %        | 100 %, 100 %         | 100 %, 100 %                |
| risk   | 100 %, 100 %        | 100 %, 100 %         | 100 %, 100 %                |
| rxmac  | 95.7 %, 100 %       | 95.7 %, 100 %        | 100 %, 100 %                |
| sched  | 100 %, 100 %        | 100 %, 100 %         | 100 %, 98.9 %               |
| shared | 100 %, 100 %        | 100 %, 100 %         | 100 %, 100 %                |
| time   | 100 %, 100 %        | 100 %, 100 %         | 100 %, 100 %                |
| trg    | 99.3 %, 99.0 %      | 100 %, 100 %         | 100 %, 99.5 %               |
| txb    | 100 %, 100 %        | 100 %, 100 %         | 100 %, 99.5 %               |

The exclusions, each with its reason, are listed in `doc/test_plan.rst`
(Coverage), together with the unit cases added for coverage. Three excluded
points, two in the arbiter and one in the scheduler, can only be reached by
a behaviour that the specification does not state (known issues).
`make coverage-spread` was stopped in its harness build, and
`make coverage-quote` was not run on the present RTL. The harness build
dominates these targets, not a test: Verilator writes 155 files for the
spread harness, of which 71 (72 MB of C++) are compiled at -O2, and on the
loaded machine, beside the unit bench runs, 5 of the 71 were done after 15
minutes.

`dv/mutants/mutants.tsv` holds 61 deliberate test bugs, each applied to a
copy of the RTL and run against its unit test by `make mutants`, which first
checks that every row's line is still in the RTL. M17, M34, M36, M56, M62
and M68 are proved equivalent with eqy (`dv/mutants/equivalent.txt`). M65,
the reset value of the scheduler's granted flags, is proved equivalent by a
SymbiYosys miter of the original and the mutated ut_sched (quote build)
from reset, in which every other register of the two copies is compared, by
k-induction at depth 2. No smaller module holds the flags, and eqy on the
whole ut_sched needs about 90 minutes, while this proof took 254 s in
`make mutants` (M65 alone, 237 CPU seconds). M08 and M10 are waived with
their reasons, and 52 rows are killed.

The synthesis figures below come from `make synth-<unit> SYN_BUILD=<build>`
at the slow corner before placement, at 3,103 ps. The memories are boxes
with the macros' timing, and the area is that of the standard cells alone.
Each row is one instance of the unit, on the present RTL: the rows whose
unit has not changed since its run keep that run's figures. The rows of
ut_rxmac, ut_parse and ut_sched are from the RTL before the frame start,
the port verdict and the session grant left these units from flops, which
adds one flop to ut_rxmac and ut_parse and 4 (quote) or 8 (spread) to
ut_sched. They are not repeated on the present RTL. Every run meets the clock with no negative
slack. The runs shared the machine with the
other work, so their times are not given.

| Unit       | Build  | Cells   | Flops   | Area (um2)  | Worst slack (ps) | Register to register (ps) |
|------------|--------|---------|---------|-------------|------------------|---------------------------|
| ut_rxmac   | quote  | 2,035   | 188     | 274         | +1,926           | +1,926                    |
| ut_parse   | quote  | 7,087   | 998     | 938         | +1,415           | +1,949                    |
| ut_arb     | quote  | 72,825  | 11,830  | 9,716       | +735             | +930                      |
| ut_dec     | quote  | 85,196  | 12,491  | 11,136      | +312             | +1,174                    |
| ut_book    | quote  | 26,429  | 3,467   | 3,542       | +1,840           | +2,180                    |
| ut_trg     | quote  | 315,824 | 24,808  | 37,501      | +1,272           | +1,441                    |
| ut_risk    | quote  | 155,320 | 18,705  | 21,681      | +934             | +1,378                    |
| ut_sched   | quote  | 80,501  | 10,150  | 10,602      | +486             | +1,205                    |
| ut_txb     | quote  | 50,593  | 8,242   | 6,874       | +1,561           | +2,016                    |
| ut_host    | quote  | 195,093 | 32,576  | 27,825      | +934             | +934                      |
| ut_time    | quote  | 4,030   | 577     | 570         | +1,635           | +1,998                    |
| ut_host_rx | quote  | 6,565   | 969     | 862         | +1,804           | +2,349                    |
| ut_host_tx | quote  | 860     | 191     | 133         | +2,200           | +2,719                    |
| ut_rxmac   | spread | 2,035   | 188     | 274         | +1,926           | +1,926                    |
| ut_parse   | spread | 7,087   | 998     | 938         | +1,415           | +1,949                    |
| ut_arb     | spread | 72,825  | 11,830  | 9,716       | +735             | +930                      |
| ut_dec     | spread | 85,196  | 12,491  | 11,136      | +312             | +1,174                    |
| ut_book    | spread | 28,344  | 3,639   | 3,762       | +1,825           | +2,244                    |
| ut_trg     | spread | 326,535 | 26,240  | 38,974      | +1,183           | +1,353                    |
| ut_risk    | spread | 373,268 | 46,992  | 52,585      | +943             | +1,390                    |
| ut_sched   | spread | 181,122 | 20,348  | 23,538      | +232             | +804                      |
| ut_txb     | spread | 53,426  | 8,242   | 7,188       | +1,596           | +2,082                    |
| ut_host    | spread | not run on the present RTL |  |        |                  |                           |
| ut_time    | spread | 5,025   | 623     | 686         | +1,680           | +1,994                    |
| ut_host_rx | spread | 11,268  | 1,592   | 1,453       | +1,679           | +2,205                    |
| ut_host_tx | spread | 904     | 199     | 143         | +2,154           | +2,670                    |

One instance of each quote unit adds up to 1,002,358 cells and 125,192
flops, and the block repeats the per-port units. The spread build has no such
total while its ut_host has not run on the present RTL. The spread ut_trg
finished for the first time, in 76 minutes, most of them in the mapping of
ut_trg_msg. Its worst path runs from
a message field into a way's fire flop; the leg mirror's serial compare is
one 16-bit equality between the mirror's read register and the reported
serial register of the leg feed's book.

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
flops are unchanged. The `ut_host` rows of the synthesis table are from the
RTL before this change and are not repeated here. The generic counts below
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
elaboration of `make synth-links`, which found 4 such inputs in quote (7
before) and 8 in spread (12 before), all listed. Since then the two way
counts of the spread build come from flops, which leaves 6 in spread. That
figure is not yet confirmed by a new elaboration. Its
timing part needs every unit's report in one work folder and was not run,
so the check fails in both builds while an input is not timed. The slack of
ut_sched.rel_ready_i is from the last complete run.

| Unit input               | Builds        | Driven from                            | Slack (ps)     | Status            |
|--------------------------|---------------|----------------------------------------|----------------|-------------------|
| ut_host.cfg_ack_i        | quote, spread | every unit's cfg_ack_o                 | not timed      | listed, not timed |
| ut_host.cfg_err_i        | quote, spread | every unit's cfg_err_o                 | not timed      | listed, not timed |
| ut_host.cfg_rdata_i      | quote, spread | every unit's cfg_rdata_o               | not timed      | listed, not timed |
| ut_sched.rel_ready_i     | quote, spread | ut_risk.rel_ready_o                    | +1,046 (quote) | listed            |
| ut_book.leg_rd_valid_i   | spread        | the other feed's ut_trg.leg_rd_valid_o | not timed      | listed, not timed |

`make netlist-x` starts each unit netlist from X in Icarus with the
platform's cell models and the RAM wrappers' RTL in place of the macro
boxes, releases reset and fails if a control output listed in
`syn/netlist_x.tsv` is unknown in reset or in the 8 cycles after. It was not
run on the present netlists. In its last run it passed
on the 14 netlists that existed (quote ut_rxmac, ut_parse, ut_dec, ut_time,
ut_host_rx, ut_host_tx, ut_txb, ut_arb, ut_sched, ut_risk and ut_book, spread
ut_rxmac, ut_parse and ut_dec) and fails as a whole while the others are
missing. `make netlist-top` builds the harness with the netlists of ut_rxmac,
ut_parse, ut_dec, ut_time, ut_host_rx and ut_host_tx (quote) in place of
their RTL, and `main_b` passes on it with a worst reaction of 16 cycles. The
other units stay RTL there, because their netlists are too large to build
in the harness on this machine.

`make pnr UNIT=<unit> VARIANT=<build>` takes one unit through the OpenROAD
flow with the same `syn/config.mk` and `syn/ut_unit.sdc`. The RAM wrappers
are built from the platform's fakeram7 and fakeregfile macros, with a
register that holds the read data between reads as the wrapper does. Port
delays are taken from the clock arrival at one of the unit's own flops, the
reset is timed from placement on, and the clock is propagated after clock
tree synthesis. The slack below (ps) is after detailed routing with
extracted parasitics, at the slow (WC) and fast (BC) corners.

| Unit       | Build | Setup WS WC | Setup TNS WC | Hold WS WC | Hold TNS WC | Setup WS BC | Setup TNS BC | Hold WS BC | Hold TNS BC |
|------------|-------|-------------|--------------|------------|-------------|-------------|--------------|------------|-------------|
| ut_host_tx | quote | +1,614.6    | 0.0          | +0.0       | 0.0         | +1,746.0    | 0.0          | +0.0       | 0.0         |
| ut_rxmac   | quote | +1,666.7    | 0.0          | +8.6       | 0.0         | +2,243.2    | 0.0          | +4.9       | 0.0         |
| ut_time    | quote | +1,626.4    | 0.0          | +17.1      | 0.0         | +2,084.3    | 0.0          | +3.9       | 0.0         |
| ut_host_rx | quote | +1,367.9    | 0.0          | +20.3      | 0.0         | +1,587.1    | 0.0          | +4.7       | 0.0         |
| ut_parse   | quote | +1,001.5    | 0.0          | +10.1      | 0.0         | +1,817.7    | 0.0          | +1.9       | 0.0         |

The area, utilisation, router violations and power of the same layouts are
listed below.

| Unit       | Build | Cell area (um2) | Macro area (um2) | Utilisation (%) | DRC | Power WC (mW) | Power BC (mW) |
|------------|-------|-----------------|------------------|-----------------|-----|---------------|---------------|
| ut_host_tx | quote | 11              | 0                | 33.4            | 0   | 0.01          | 0.02          |
| ut_rxmac   | quote | 320             | 0                | 47.4            | 0   | 0.94          | 1.57          |
| ut_time    | quote | 685             | 562              | 43.0            | 0   | 4.79          | 5.44          |
| ut_host_rx | quote | 1,312           | 4,494            | 41.3            | 0   | 32.11         | 33.42         |
| ut_parse   | quote | 974             | 0                | 41.6            | 0   | 1.66          | 2.66          |

ut_rxmac and ut_host_tx were laid out while the port delays were still
taken from the ideal clock edge, which is the harder case for hold at the
inputs. The ut_parse layout took 72 minutes at 3 threads, 62 of them in
detailed routing, with a peak of 3.0 GB. One layout is run at a time, and a
unit past 40,000 cells is laid out at reduced sizes or by parts. Each part
below has its setting in `syn/config.mk` and elaborates as a top, but none
has been laid out yet:

- ut_trg by one trigger way with its slot RAM (`make pnr UNIT=ut_trg_way_slot`,
  top in `syn/ut_trg_way_slot.v`) and ut_risk by one risk gate with its slot
  RAMs (`make pnr UNIT=ut_risk_gate`).
- ut_arb by one line (`ut_arb_line`), ut_sched by its arbiter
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

- `reaction_sweep` and `s1_leg_idle` (spread) fail because the block takes
  a bad leg frame into leg reads earlier than the rule of the Interface
  Specification (Book). A leg read whose instrument field is received in
  cycle R sees the leg feed stale from R = T - 1 and the leg frame's verdict
  from R = T - 2, where T is the cycle of the leg frame's Terminate. In
  `reaction_sweep` (seed 95) the feed 1 frame on port 2 whose Terminate is
  received in cycle 41,046 fails its FCS and had been decoded. Feed 0
  message 491, whose instrument field is received in cycle 41,042 (T - 4),
  meets the slots of strategies 8 and 12, whose leg entry was written by an
  earlier frame, so both orders must be sent. The block sends neither, and
  block and model part from there. In `s1_leg_idle` the model expects four
  orders read at T - 9, T - 7, T - 5 and T - 3 with a dependency on the bad
  leg frame, each dropped with reason 10, and the block counts three. Both
  cases fit a block that takes the stale state from R = T - 4. The model
  follows the stated rule, and the RTL is not changed here.
- `reaction_sweep_full` (`make perf`) fails in both builds. Each run below
  used the list's options, one test at a time. Quote runs its whole length
  (1,824,231 cycles), every sent order matches the model and the sequence
  invariant holds over 3,742 frames, but at the end strategies 0, 4 and 6
  count 1, 2 and 2 more reason 10 rejects than the model. This is not
  triaged. A likely cause is the exception of the Interface Specification
  (Triggers, Evaluation) for a way whose deciding frame is known bad when it
  is selected, which fires on a stale feed and is rejected with reason 10.
  The model fires nothing for a message read after its own frame's verdict.
  Spread was stopped by SIGTERM at cycle 940,614 of about 1.9 million, for
  lack of time. Its first mismatch is at cycle 111,536, where order port 0
  starts a strategy 3 frame and cuts it with an Error character. The model
  has no strategy 3 order that a bad verdict could cut there. The feed 0
  frame of messages 2,714 and 2,715, whose Terminate came in cycle 111,534,
  had failed its FCS, and the model fired only strategy 2 on it. From cycle
  149,781 the block also sends leg orders that the model does not fire.
  The worst reactions by path, up to the end of each run, are listed below.
  Every order on an idle port met 16 cycles in both runs. In spread, 4
  orders came from the copy whose byte arrived later, and the worst of them
  took 17 cycles from the earlier byte and 16 from the delivered one (cycle
  128,512).

  | Path                                  | Quote | Spread |
  |---------------------------------------|-------|--------|
  | Instrument field                      | 16    | 16     |
  | Field before the slot read            | 15    | 15     |
  | Field after the slot read             | 15    | 15     |
  | Leg read                              | none  | 16     |
  | First packet after a bad frame        | 15    | 15     |
  | First packet after a loss on its line | 15    | 15     |
- `reaction_sweep_early_cut` (quote, seed 204, and seed 202 of the plain
  sweep) fails in the harness, not in the block. A bad verdict that acts in
  the cycle after an order's Start character cuts the frame before byte 11,
  the byte of the source MAC address that names the strategy. The failing
  frames of both seeds carry no frame byte at all (Start at cycle 99,362 on
  order port 0 at seed 204). The harness gives such a frame to the first
  open order of the port, which can belong to another strategy, and then
  reports a good order cut with an Error character and a wrong `ABORTED`
  count. In `reaction_sweep_stale_reject` the session ring shows that such
  a frame belongs to the strategy whose order was decided 12 cycles before
  the Start.
- `reaction_sweep_stale_reject` (quote, seed 202) fails in the model. The
  feed turns stale at cycle 131,202 from the bad verdict of a decoded
  packet, and the host's `CLEAR` completes at cycle 132,123. In between,
  message 3,764 is decoded from line B's copy, whose FCS fails, and the
  block sends strategy 5's order, which the risk gate rejects with reason
  10. The specification (Triggers) makes that exception for every way whose
  deciding frame is known bad when it is selected, whatever made the feed
  stale, and the model fires no trigger there. The test enables the rings
  of strategies 5 and 6 and their sessions, which changes the random stream
  against the plain sweep.
- `ab_random_cross_feed` (spread, seed 201) fails in the harness. Orders
  that a `CLEAR` in flight leaves free are counted as queue-full rejects
  when a later order of the same strategy from the other feed is matched,
  so the harness expects 16 rejects on 12 strategies, and the block, which
  fired none of those orders, counts none.
- `ab_random_twin_orders` (spread, seed 202) has both feeds carry the same
  generated messages, so message 20,982 fires strategies 1 and 5 on feed 0
  at cycle 155,874 and on feed 1 at cycle 155,875 with identical orders.
  Feed 0's frame turns out bad, the block rejects its orders with reason
  10 and sends feed 1's, and the harness matches the two frames to feed 0's
  orders and loses track of 87 later frames. Strategy 5's order starts at
  cycle 155,892 on an idle port, 17 cycles after feed 1's deciding byte.
  The Reaction section does not exempt the cycle by which feed 1's order
  follows feed 0's when both feeds fire one strategy, so whether 17 cycles
  breaks the target is not settled.
- `reaction_sweep_optional_head` (spread, seed 203) fails in the harness.
  Line B's copy of the packet holding feed 1 message 143 fails its FCS, and
  the order of strategy 2 from line A's copy, read from the buffer, is left
  free by the model. The block fires no order for it. Every order of
  strategy 2 carries price 10,002 and quantity 3, and the harness gives the
  strategy's next frame (Start at cycle 32,155) to the free order, so every
  later frame of the strategy is matched one order early. The frames at
  cycles 32,404 and 34,689 start 15 cycles after the deciding bytes of
  messages 292 and 369, the orders that follow in the list, yet are reported
  with reactions of 292 and 2,300 cycles, and the last order is reported
  missing.
- `ab_random_held_order` (spread, seed 203) fails in the harness. Order
  port 2 starts strategy 10's order on message 23,299 of feed 0, read from
  line A's elastic buffer, at cycle 165,313 (price 9,974, quantity 11). That
  is 14 cycles before feed 1's copy of message 23,275 reaches the pins, so
  the decoder delivered feed 0's deciding byte first and the order is in
  turn. The harness expects feed 1's order on message 23,275 first, finds no
  open order for the frame and then for 216 later frames on all four order
  ports, and reports their model orders missing.
- The model is lenient in places. A stale cause of the message's own feed
  that starts inside the range of cycles in which a deciding byte can be
  read makes the order free, so buffered packets read after a gap are not
  checked (5 orders in `ab_buffer_full`). A new stale cause between a
  message and a CLEAR leaves the order free instead of ruling it out. When a
  strategy's first firing way is free and a later one is firm, the one model
  order is free. A free order that is not sent returns its exposure to the
  harness's books but not its bucket token, and when its verdict is bad it
  may be missing from the block's rejects. In `risk_rejects` 4 orders over
  their bound pass because a later identical order of a full queue fits it.
  For leg reads the model knows a gap's cycle only to within the spread of
  verdict arrival (4 cycles before and after its own estimate) and does not
  know when the records of the previous cause are queued, so it leaves leg
  reads free in that range and up to 8 cycles after the previous cause.
- The trigger unit looks up the verdict of a decoded frame by port and tag
  when the frame's first message reaches it (the deciding frame at the slot
  read, the leg frame when the leg feed reports it). The Start of the 256th
  later frame on the port takes that tag's entry, so a packet that waits in
  an elastic buffer until its port has started 256 more frames takes the
  later frame's state. This can be reached: a packet held ahead of H for a
  hole with `HOLE_TIMEOUT` above about 5,400 cycles, or 0, while its line
  receives 256 frames of other traffic, duplicates or runts. A good order
  then waits for the later frame's verdict and is rejected, dropped, aborted
  or late-failed when that frame is bad. A message carries only the 8-bit
  tag, so the trigger unit cannot tell the two frames apart. The arbiter
  knows whether a packet's verdict was known when it decided the packet,
  and such a packet is good, so a flag carried with the packet and with the
  leg frame report would remove the lookup for old packets.
- A good copy whose first message byte arrives while the other line's bad
  copy is still decoding or waiting for its verdict is read from the buffer,
  because the feed has one decoder and the first arrival wins. It waits up
  to 387 cycles in `make test-arb` (a 1,536-byte bad copy).
- The summed job time of a CI run is 8,140 CPU seconds against the target of
  6,000 (about 70 minutes on 2 cores). With the harness design at -O1, the
  long runs' cases left out of CI and the merged eqy partitions, a new run is
  estimated at about 6,850 CPU seconds, which is not yet measured by a clean
  run. The top-level tests (about 1,340 CPU seconds at -O1), the unit bench
  builds, the simulated mutants and the two harness builds (about 810) are
  the largest shares left.
- The spread ut_host has no synthesis run on the present RTL, so the spread
  build has no total. `make netlist-x` and the timing part of
  `make synth-links` were not run on the present RTL, so the flop check fails
  on inputs that are not timed.
- Layout was run for five quote units only. The parts of the large units
  listed under the layout tables, ut_dec and the spread build are not laid
  out. The layout of ut_book at 128 instruments (quote,
  `make pnr UNIT=ut_book VARIANT=quote`) was still in detailed routing, with
  10,680 router violations left after its first pass, when the work stopped.
- `arb_order` is bounded (BMC depth 13 at 16-word, 4-packet buffers). PDR at
  smaller buffers did not converge in 31 minutes, and k-induction at depth 14
  failed its induction step without helper invariants. `host_firewall` is
  bounded at depth 21.
- Coverage of the top-level runs is not measured on the present RTL in
  either build, so the cover group bins are not checked there. The unit
  benches alone meet the goal in every unit of both builds. The spread
  coverage harness compiles 72 MB of C++ at -O2, which did not finish on a
  loaded machine at two jobs.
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
