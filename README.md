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

The test command is `make lint formal-ci test elab mutants`, which `.ci/run`
calls with one make job per core after it installs the packages it needs
(tshark, zlib1g-dev, ccache and scapy). Verilator 5, slang, Yosys with
read_slang and SymbiYosys must be on the path. Both builds are rules of one
make, the longest jobs start first, and `build/times.log` records the time of
every build and run.

| Target                   | What it runs                                        |
|--------------------------|-----------------------------------------------------|
| `make lint`              | Verilator -Wall and slang on both builds            |
| `make test`              | unit and top-level tests of both builds             |
| `make elab`              | Yosys elaboration of both builds, no latch or loop  |
| `make mutants`           | the deliberate test bugs of `dv/mutants/mutants.tsv` |
| `make formal-ci`         | the proofs short enough for CI (`txb_session`, `sched_remap`) |
| `make formal`            | every proof with its covers (outside CI)            |
| `make perf`              | the long runs of `dv/tests/cases/tests_perf*.txt` (outside CI) |
| `make coverage`          | unit and top-level tests of both builds with coverage, a table per unit and build (outside CI); `make coverage-quote` and `make coverage-spread` measure one build |
| `make model`             | Murphi models (outside CI)                          |
| `make synth`             | unit synthesis and timing on ASAP7, flop check between units (outside CI) |
| `make netlist-x`         | every unit netlist of both builds from X through reset in Icarus (outside CI) |
| `make netlist-top`       | `main_b` in the harness with unit netlists in place of their RTL (outside CI) |
| `make pnr UNIT=ut_time VARIANT=quote` | layout of one unit on ASAP7 (outside CI) |

`./build/quote/ut_sim --feed gen:burst16 --seed 11 --drop-b 0.001 --pcap-out
orders.pcap` runs the harness on generated traffic with every trigger slot
armed after `make test`, and `tshark -r orders.pcap -o ip.check_checksum:TRUE
-o tcp.check_checksum:TRUE` checks the orders' checksums.

A `.ci/run` on a clean clone took 24 minutes on this machine's 8 cores
(1,358 s in make, 199 passed, 0 failed). Its jobs add up to about 7,100 s of
wall time, so a 2-core machine should need about an hour; that figure is an
estimate, not a run. The longest jobs are the two harness builds, the spread
host bench and the mutants of the scheduler and transmit units.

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
  trigger, which is the frame that last wrote the leg mirror entry read: a
  scoreboard in the trigger unit
  and a verdict bus snooped by the risk gates, scheduler queues and transmit
  units. A bad verdict rejects, drops, aborts on the wire with an Error
  character and rollback, or reports a late fail that can kill the strategy.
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
`reaction_sweep` (quote seed 94 over its whole run, spread seed 95 up to
cycle 41,816, where block and model part, see known issues) and by the other
top-level tests of the CI run. The sweep draws the A/B lag
of every packet from -60 to +60 cycles, spoils the leading copy of 3 % of the
packets, loses and corrupts 2 % on each line and mixes packets of one to
twelve messages with PCS gap cycles in both directions. The cycle column
gives the planned stages of the architecture without PCS gaps.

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

The worst order of this path took 16 cycles in both builds (`reaction_sweep`).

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
rows, so the stages are those of the instrument path. The specification does
not state in which cycle a leg venue's update becomes visible to the other
feed's triggers, so a leg venue's byte is not checked as the deciding byte,
and the figure is that of orders with a leg term whose own feed's byte
decided.

| Path                             | Stages                 | Worst, spread |
|----------------------------------|------------------------|---------------|
| Leg term, own feed's byte deciding | as the instrument path | 16 (`reaction_sweep`), 15 (`sp_leg`) |

The first packet after a bad frame or a lost packet on its line takes the
bypass as any other first arrival, so its stages are those of the
instrument path.

| Path                                   | Worst, quote | Worst, spread | Test                      |
|----------------------------------------|--------------|---------------|---------------------------|
| First packet after a bad frame         | 15           | 15            | `reaction_sweep`, `r6_*`, `ab_corrupt_seq` |
| First packet after a loss on its line  | 15           | 15            | `reaction_sweep`          |

The target does not cover a packet held in an elastic buffer (ahead of H
for a hole, behind the other line's copy while that copy's verdict is
pending, or while the decoder still reads an earlier buffered packet), an
order whose port sent a frame within 4 cycles before its deciding byte, a
session that waits for a ring tail write, a throttle or a share bucket, or a
soft reset. The held packets are excluded because each feed has one decoder
and the first arrival wins, so a packet cannot overtake the one being
decoded. The harness takes the held packets from the model, leaves those
orders out of the target and fails any other order over 16 cycles with its
pattern. Every test prints the worst reaction of each excluded class, and
the worst of the CI run (`make test`) are listed below. One order can fall
in several classes, so a long hole wait also shows as a held and a busy
order.

| Excluded class                              | Worst (cycles) | Test                              |
|---------------------------------------------|----------------|-----------------------------------|
| Held ahead of H for a hole (hole timer off) | 28,115         | `ab_hole_wait` (quote)            |
| Held ahead of H, random loss                | 5,117          | `reaction_sweep` (spread)         |
| Held while the decoder reads a buffered packet | 5,117       | `reaction_sweep` (spread)         |
| Held behind a pending verdict               | 902            | `ab_random` (spread)              |
| Port busy within 4 cycles                   | 20,616         | `reaction_sweep` (spread)         |
| Ring tail wait                              | 5,415          | `ring_session_full` (quote)       |
| Throttle or share bucket                    | 841            | `session_throttle` (both builds)  |
| Soft reset                                  | 6,411          | `s6_tag_reuse` (quote)            |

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
| `host_firewall`| BMC, depth 21   | 2 strategies, 2 sessions                       | 18 min   | pass to depth 21 |
| `arb_order`    | BMC, depth 13   | buffers of 16 words and 4 packets, sequence 0 to 15 and 4,096 to 4,111, counts 0 to 3 | 37 min | pass to depth 13 |

`host_firewall` reaches a read of the victim's window after a record of the
other strategy's ring retires (steps 17 and 18). The covers of `arb_order`
reach a rollback of H at step 5, the hole timeout at step 8, a dead line at
step 10 and a full buffer with the gap it causes at step 12. PDR on
`arb_order` at these sizes was still at frame 5 after 16 minutes, so the
proof is bounded. `make formal-ci` runs `txb_session` and `sched_remap`. The
run times were taken on a loaded machine.

`make coverage` merged the unit and top-level runs of the quote build
(Verilator's line, branch and toggle points, per unit) before the latest RTL
changes. Every unit meets the goal of 90 % of lines and branches. Coverage is
kept outside CI, because collecting it made a unit bench's build and run
take 25 % longer and the runs alone twice as long.

| Unit   | Lines   | Branches | Toggles |
|--------|---------|----------|---------|
| arb    | 100 %   | 98.2 %   | 99.7 %  |
| book   | 100 %   | 100 %    | 98.6 %  |
| dec    | 100 %   | 100 %    | 97.4 %  |
| host   | 99.5 %  | 99.5 %   | 92.7 %  |
| parse  | 100 %   | 98.1 %   | 100 %   |
| risk   | 100 %   | 97.9 %   | 98.2 %  |
| rxmac  | 100 %   | 100 %    | 99.7 %  |
| sched  | 100 %   | 98.9 %   | 98.3 %  |
| shared | 100 %   | 92.9 %   | 92.9 %  |
| time   | 100 %   | 100 %    | 100 %   |
| trg    | 100 %   | 98.0 %   | 96.5 %  |
| txb    | 100 %   | 99.5 %   | 95.3 %  |

Every cover group bin of `dv/checkers/ut_cov_*.sv` was hit except line A
declared dead or returning and a host frame granted or waiting under
contention, which the top-level tests `ab_dead_line_a` and `host_contention`
now drive (coverage not yet rerun). Of the spread build only the unit
benches of ut_host (99.4 % lines, 99.4 % branches), ut_risk (100 %, 97.2 %),
ut_txb (100 %, 99.5 %) and the shared modules (100 %, 100 %) were
measured.

`dv/mutants/mutants.tsv` holds 61 deliberate test bugs, each applied to a
copy of the RTL and run against its unit test by `make mutants`, which first
checks that every row's line is still in the RTL. M17, M34, M36, M56 and M68
are proved equivalent with eqy (`dv/mutants/equivalent.txt`), M08 and M10
are waived with their reasons, and the survivors listed under known issues
have no killing test. In the CI run 52 rows were killed.

The synthesis figures below come from `make synth-<unit> SYN_BUILD=<build>`
at the slow corner before placement, at 3,103 ps. The memories are boxes
with the macros' timing, and the area is that of the standard cells alone.
Each row is one instance of the unit. Every run that finished meets the
clock with no negative slack. A row marked "not finished" did not complete
on the present RTL: the runs shared the machine with the rest of the work,
and the spread ut_trg was stopped after 25 minutes of mapping ut_trg_msg. A
row marked "earlier RTL" gives the last run before a later change of the
unit (ut_risk: the release queue's lane select; ut_trg: the leg frame per
leg mirror entry; ut_host: the changes listed below the table). No block
total is given while rows are missing; the quote rows that finished add up
to 670,268 cells and 96,092 flops without ut_trg and ut_host.

| Unit       | Build  | Cells         | Flops   | Area (um2)  | Worst slack (ps) | Register to register (ps) |
|------------|--------|---------------|---------|-------------|------------------|---------------------------|
| ut_rxmac   | quote  | 2,035         | 188     | 274         | +1,926           | +1,926                    |
| ut_parse   | quote  | 7,087         | 998     | 938         | +1,415           | +1,949                    |
| ut_arb     | quote  | 72,825        | 11,830  | 9,716       | +735             | +930                      |
| ut_dec     | quote  | 85,196        | 12,491  | 11,136      | +312             | +1,174                    |
| ut_book    | quote  | 27,743        | 3,467   | 3,622       | +1,836           | +2,186                    |
| ut_trg     | quote  | 313,599 (earlier RTL) | 24,806 | 37,292 | +1,196          | +1,400                    |
| ut_risk    | quote  | 153,688 (earlier RTL) | 18,705 | 21,594 | +1,076          | +1,512                    |
| ut_sched   | quote  | 80,501        | 10,150  | 10,602      | +486             | +1,205                    |
| ut_txb     | quote  | 50,593        | 8,242   | 6,874       | +1,561           | +2,016                    |
| ut_host    | quote  | 199,400 (synthesis only, no timing) | 33,718 |  |                  |                           |
| ut_time    | quote  | 4,030         | 577     | 570         | +1,635           | +1,998                    |
| ut_host_rx | quote  | 6,565         | 969     | 862         | +1,804           | +2,349                    |
| ut_host_tx | quote  | 860           | 191     | 133         | +2,200           | +2,719                    |
| ut_rxmac   | spread | 2,035         | 188     | 274         | +1,926           | +1,926                    |
| ut_parse   | spread | 7,087         | 998     | 938         | +1,415           | +1,949                    |
| ut_dec     | spread | 85,196        | 12,491  | 11,136      | +312             | +1,174                    |
| ut_risk    | spread | 370,548 (earlier RTL) | 46,992 | 52,910 | +1,068          | +1,485                    |
| ut_arb, ut_book, ut_trg, ut_sched, ut_txb, ut_host, ut_time, ut_host_rx, ut_host_tx | spread | not finished | | | | |

ut_sched is now mapped one sub-module at a time with one copy of its queue,
bucket and snoop, because the flat mapper ran for over 20 minutes on the
spread ut_sched without finishing. The shared copies cannot take
per-strategy constants, so part of its rise from 62,292 cells (flat, earlier
RTL) is the method.

ut_host was 279,927 cells and 33,981 flops. Its event staging now selects
records and ring fields with AND-OR selects instead of wide shifters, and the
session record queues keep only the fields a session record uses. The cells
and flops of its sub-modules before and after (quote, `make synth-ut_host`,
mapping only) are listed below.

| Sub-module                  | Cells before | Cells after | Flops before | Flops after |
|-----------------------------|--------------|-------------|--------------|-------------|
| ut_host_evt_stage           | 153,736      | 79,773      | 14,007       | 14,126      |
| ut_host_evt, session queues | 33,368       | 30,881      | 4,394        | 4,010       |
| ut_host_cmd                 | 26,762       | 23,122      | 3,546        | 3,548       |
| command snapshot RAM (flops)| 15,480       | 15,480      | 3,510        | 3,510       |
| ut_host_limits              | 14,582       | 14,692      | 2,696        | 2,696       |
| ut_host_cnt                 | 12,246       | 12,486      | 2,210        | 2,210       |
| ut_host_evt_regs            | 11,838       | 11,002      | 1,968        | 1,968       |
| ut_host_evt_stamp (2)       | 7,687        | 7,672       | 890          | 890         |
| ut_host_regs                | 3,703        | 3,733       | 635          | 635         |
| ut_host and ut_host_axil    | 527          | 559         | 125          | 125         |
| total                       | 279,929      | 199,400     | 33,981       | 33,718      |

The staged reject records (80 per-strategy, per-reason slots, 11,520 flops in
quote) stay in flops, because up to one write per strategy and feed can land
in one cycle, which one RAM port cannot take. The staging data and the
command snapshot are under 4,096 bits in quote and map to flops either way.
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
ut_host, behind the OR of every unit's registered acknowledge. The quote
inputs not driven by a flop are listed below (`make synth-links` on the
present RTL). The spread build has 12 such inputs, all listed and none timed,
because most spread unit runs are missing. The check fails in both builds
while an input is not timed.

| Unit input            | Build | Driven from                             | Slack (ps) | Status            |
|-----------------------|-------|-----------------------------------------|------------|-------------------|
| ut_host.cfg_ack_i     | quote | every unit's cfg_ack_o                  | not timed  | listed, not timed |
| ut_host.cfg_err_i     | quote | every unit's cfg_err_o                  | not timed  | listed, not timed |
| ut_host.cfg_rdata_i   | quote | every unit's cfg_rdata_o                | not timed  | listed, not timed |
| ut_host.rx_bad_i      | quote | ut_parse.vd_o, ut_parse.vd_valid_o      | not timed  | listed, not timed |
| ut_host.sess_grant_i  | quote | ut_sched.sess_grant_o                   | not timed  | listed, not timed |
| ut_sched.rel_ready_i  | quote | ut_risk.rel_ready_o                     | +1,046     | listed            |
| ut_trg.fr_sof_valid_i | quote | ut_rxmac.rx_beat_o, ut_rxmac.rx_valid_o | not timed  | listed, not timed |

`make netlist-x` starts each unit netlist from X in Icarus with the
platform's cell models and the RAM wrappers' RTL in place of the macro
boxes, releases reset and fails if a control output listed in
`syn/netlist_x.tsv` is unknown in reset or in the 8 cycles after. It passes
on the 14 netlists that exist (quote ut_rxmac, ut_parse, ut_dec, ut_time,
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
| Leg mirror              | 1R1W | 16,384 x 76          | 0, 2                      | none fits   |
| Trigger slots           | 1P   | 512 x 572            | 8, 16                     | 6 fakeram7_256x256 |
| Arm list                | 1P   | 16,384 x 95          | 1, 2                      | 24 fakeram7_2048x39 |
| Templates               | 1P   | 512 x 256            | 2, 4                      | 2 fakeram7_256x256 |
| Host receive buffer     | 1R1W | 512 x 64             | 4, 8                      | 4 fakeregfile_128x64 |
| Risk slots (per bank)   | 1R1W | 128 x 64, 64 x 64    | 32, 64                    | 1 fakeregfile_128x64 or 64x64 |
| Reaction histograms     | 1R1W | 256 x 32, 512 x 32   | 1, 1                      | 2 or 4 fakeregfile_128x64 |
| Host counters           | 1R1W | 163 x 32, 326 x 32   | 1, 1                      | 2 or 3 fakeregfile_128x64 |

## Known issues

Each line is a failing test, a missed target or a feature not yet built.

- `reaction_sweep` (both builds). Quote runs its whole length (193,770
  cycles). The block sends no order for strategy 7's message 4,865 (deciding
  byte at cycle 166,602), which the model expects 168 cycles after a bad
  frame's gap (messages 4,836 to 4,847), so each later order of that session
  carries one sequence number less than the model's and matches no model
  order from cycle 168,315. This is not triaged further. Spread stops at
  cycle 41,816: the block sends no order for feed 0 message 491 (strategies 8
  and 12), whose leg entry the bad line A copy of a leg feed frame was
  writing while the instrument field arrived. The model takes the entry's
  previous frame, because it applies a leg frame's writes at the frame's end,
  and the specification does not state in which cycle a leg update becomes
  visible to the other feed's triggers. The block's reject of those orders
  was not confirmed from its records.
- A good copy whose first message byte arrives while the other line's bad
  copy is still decoding or waiting for its verdict is read from the buffer,
  because the feed has one decoder and the first arrival wins. It waits up
  to 387 cycles in `make test-arb` (a 1,536-byte bad copy).
- A leg mirror entry written 256 or more frames earlier on its port takes
  the verdict of the latest frame with the same port and tag, so its order
  can be rejected although its own frame was good (`test-trg`, spread).
- Synthesis did not finish on the present RTL for the rows marked in the
  synthesis table (most of the spread build, quote ut_trg and ut_host with
  timing), so there is no block total and the flop check still has inputs
  that are not timed. `make netlist-x` fails as a whole while those netlists
  are missing.
- Layout was run for five quote units only. The parts of the large units
  listed under the layout tables, ut_dec and the spread build are not laid
  out.
- Mutants M62 (the constant send sequence of a feed port, seen on `stx_o`
  only while `stx_valid_o` is low, so it is not equivalent at the unit's
  ports) and M65 (the reset value of the scheduler's granted flags, which
  acts only while every share bucket is empty; eqy did not finish in 30
  minutes) survive without a killing test or a proof.
- `arb_order` is bounded (BMC depth 13 at 16-word, 4-packet buffers), and
  PDR did not converge. `host_firewall` is bounded at depth 21. The early
  PORT_RESET write path of ut_host_axil is not in the firewall proof.
- Coverage of the spread build was measured only for the unit benches of
  ut_host, ut_risk and ut_txb, and the quote figures predate the latest RTL
  changes.
- The staged reject records of ut_host (11,520 flops in quote) stay in
  flops.
