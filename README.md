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
| `make formal-ci`         | the proofs short enough for CI (`txb_session`)      |
| `make formal`            | every proof with its covers (outside CI)            |
| `make perf`              | the long runs of `dv/tests/cases/tests_perf*.txt` (outside CI) |
| `make coverage`          | unit and top-level tests of both builds with coverage, a table per unit (outside CI) |
| `make model`             | Murphi models (outside CI)                          |
| `make synth`             | unit synthesis and timing on ASAP7, flop check between units (outside CI) |
| `make pnr UNIT=ut_time VARIANT=quote` | layout of one unit on ASAP7 (outside CI) |

`./build/quote/ut_sim --feed gen:burst16 --seed 11 --drop-b 0.001 --pcap-out
orders.pcap` runs the harness on generated traffic with every trigger slot
armed after `make test`, and `tshark -r orders.pcap -o ip.check_checksum:TRUE
-o tcp.check_checksum:TRUE` checks the orders' checksums.

A `.ci/run` on a clean clone took 19 minutes on this machine's 8 cores
(1,115 s in make, 187 passed, 0 failed). Its jobs add up to about 6,300 s of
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
  trigger after the leg decoder went idle: a scoreboard in the trigger unit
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
| Reaction, worst order of the quote list  | `make test-top`, every test | 16 cycles in `main_b` (target 16) |
| Reaction, first packet after a bad frame on its line | `r6_fcs_on_wire`, `r6_fcs_late`, `r6_bad_queued`, `ab_corrupt_seq` | 14 cycles, both builds (target 16) |
| Line rate, every slot armed, one-message packets up to the largest | `line_rate`, both builds | no message lost (quote: 31,170 messages, 1,848 orders) |
| Equal share, A firing once per frame time against a saturating B (S3) | `s3_equal_share` | 0.00 % (quote and spread) |
| Fair share, 16 equal strategies, 100,000 slots | `make test-sched` (unit) | 0.00 % (target 2 %) |
| Weights 1 to 4, 100,000 slots            | `make test-sched` (unit) | 0.02 % quote, 0.04 % spread (target 3 %) |
| Fair share at the top level, 16 equal strategies, 10,000 slots | `fair_share` (spread) | 0.00 % (target 2 %) |
| Weights 1 to 4 at the top level, 10,000 slots | `weighted_share` (spread) | 0.00 % (target 3 %) |
| Fair and weighted share at the top level, 100,000 slots | `fair_share_full`, `weighted_share_full` (`make perf`) | not measured (see known issues) |
| Isolation, rise of a victim's worst reaction | `isolation` | 38 cycles (quote), 37 (spread), limit 39 |
| Isolation, victim of weight 1, 2 or 4 on the aggressor's session and another | `isolation_mixed` | 35 cycles (quote), 36 (spread), limit 39 |
| Victim's worst wait beyond its own frame, unit level | `make test-sched`, both builds | 37 cycles (limit 37) |
| Session throttle and share bucket rates  | `session_throttle`, `share_bucket` | 0.00 % from the programmed rate |
| Rejects on every message, all accounted in coalesced records (R15) | `reject_coalesce` | 800 per strategy in 95 records |
| Murphi models                            | `make model`             | 2 of 2 pass (arb 3.8 M states, seq 0.36 M states), not rerun since the arbiter's header change |

### Reaction by path

Reaction is counted from the receive cycle of the deciding byte to the
transmit cycle of the Start character, on an idle session and port. The
stages of each path are given below with the worst order measured by
`reaction_sweep` (quote seed 94, spread seed 95). The sweep draws the A/B lag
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

The worst order of this path took 16 cycles in both builds.

A field after the slot read (a late field) goes from the decoder straight to
the condition terms, so stages 6 to 8 shrink to one term stage.

| Stage | Unit  | Work                                        | Cycle |
|-------|-------|---------------------------------------------|-------|
| 1-5   | rxmac, parse, arb, dec | as above, field registered | 5     |
| 6-7   | trg   | condition terms, way select, request        | 7     |
| 8-10  | risk  | notional multiply, limit checks, verdict    | 10    |
| 11    | sched | grant                                       | 11    |
| 12    | txb   | Start character                             | 12    |

The worst order of this path took 14 cycles in both builds.

On the spread leg path the leg mirror is read in stage 7 beside the slot
rows, so the stages are those of the instrument path. The specification does
not state in which cycle a leg venue's update becomes visible to the other
feed's triggers, so a leg venue's byte is not checked as the deciding byte,
and the figure is that of orders with a leg term whose own feed's byte
decided.

| Path                             | Stages                 | Worst, spread |
|----------------------------------|------------------------|---------------|
| Leg term, own feed's byte deciding | as the instrument path | 16 (`reaction_sweep`) |

The first packet after a bad frame or a lost packet on its line takes the
bypass as any other first arrival, so its stages are those of the
instrument path.

| Path                                   | Worst, quote | Worst, spread | Test                      |
|----------------------------------------|--------------|---------------|---------------------------|
| First packet after a bad frame         | 14           | 14            | `r6_*`, `ab_corrupt_seq`  |
| First packet after a loss on its line  | 15           | 15            | `reaction_sweep`          |

The target does not cover a packet held in an elastic buffer (ahead of H for
a hole, or behind the other line's copy while that copy's verdict is
pending), an order whose port sent a frame within 4 cycles before its
deciding byte, a session that waits for a ring tail write, a throttle or a
share bucket, or a soft reset. The harness leaves those orders out, taking
the held packets from the model, and fails any other order over 16 cycles
with its pattern. The sweep figures come from the orders checked before the
point where the block and the model disagree on a stale cause (see known
issues).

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
| `host_firewall`| BMC, depth 18   | 2 strategies, 2 sessions                       | 9 min    | pass to depth 18 |
| `arb_order`    | BMC, depth 10   | 2 KiB buffers, sequence 0 to 15, counts 0 to 3 | 1 min    | pass to depth 10 |

`make coverage` merged the unit and top-level runs of the quote build
(Verilator's line, branch and toggle points, per unit). Every unit meets the
goal of 90 % of lines and branches. The spread runs are part of the target
and were not measured.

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
contention.

`dv/mutants/mutants.tsv` holds 62 deliberate test bugs, each applied to a
copy of the RTL and run against its unit test by `make mutants`. M17, M34 and
M56 are proved equivalent with eqy (`dv/mutants/equivalent.txt`), M08 and
M10 are waived with their reasons, and the survivors listed under known
issues have no killing test.

The synthesis figures below come from `make synth` at the slow corner
before placement, at 3,103 ps. The memories are boxes with the macros'
timing, and the area is that of the standard cells alone. Each row is one
instance of the unit. The block total counts every instance of the build
(four or eight ut_rxmac, ut_parse and ut_txb, one or two ut_arb, ut_dec,
ut_book and ut_trg) and uses the order-port ut_txb for every port. A row
with "earlier RTL" in its area column gives the last run before the present
RTL, where the run on the present RTL did not finish. A partial total leaves
out every unit without a present figure. The ut_arb (quote) run predates the
arbiter's header change, and the ut_trg (quote) run predates a small change
of ut_trg_sel. Every unit that finished meets the clock.

| Unit       | Build  | Cells               | Flops   | Area (um2)  | Worst slack (ps) | Register to register (ps) |
|------------|--------|---------------------|---------|-------------|------------------|---------------------------|
| ut_rxmac   | quote  | 2,035               | 188     | 274         | +1,926           | +1,926                    |
| ut_parse   | quote  | 7,087               | 998     | 938         | +1,415           | +1,949                    |
| ut_arb     | quote  | 54,255              | 8,732   | 7,306       | +622             | +622                      |
| ut_dec     | quote  | 86,909              | 12,556  | earlier RTL | +382             | +1,028                    |
| ut_book    | quote  | 27,160              | 3,467   | earlier RTL | +1,800           | +2,229                    |
| ut_trg     | quote  | 313,599             | 24,806  | 37,292      | +1,196           | +1,400                    |
| ut_risk    | quote  | 153,688             | 18,705  | 21,594      | +1,076           | +1,512                    |
| ut_sched   | quote  | 62,292              | 8,146   | 8,330       | +953             | +1,484                    |
| ut_txb     | quote  | 50,394              | 8,242   | 6,875       | +1,606           | +2,065                    |
| ut_host    | quote  | 279,927             | 33,981  | 35,910      | +401             | +401                      |
| ut_time    | quote  | 4,030               | 577     | 570         | +1,635           | +1,998                    |
| ut_host_rx | quote  | 6,565               | 969     | earlier RTL | +1,804           | +2,349                    |
| ut_host_tx | quote  | 150                 | 5       | 14          | +1,690           | +2,675                    |
| total      | quote  | 1,106,005 (partial) | 132,664 | 143,364     |                  |                           |
| ut_rxmac   | spread | 2,035               | 188     | earlier RTL | +1,927           | +1,927                    |
| ut_parse   | spread | 7,087               | 998     | earlier RTL | +1,415           | +1,949                    |
| ut_arb     | spread | 54,255              | 8,732   | earlier RTL | +622             | +622                      |
| ut_dec     | spread | not finished        |         |             |                  |                           |
| ut_book    | spread | not finished        |         |             |                  |                           |
| ut_trg     | spread | not finished        |         |             |                  |                           |
| ut_risk    | spread | 370,548             | 46,992  | 52,910      | +1,068           | +1,485                    |
| ut_sched   | spread | not finished        |         |             |                  |                           |
| ut_txb     | spread | 52,716              | 8,177   | earlier RTL | +1,618           | +2,058                    |
| ut_host    | spread | not finished        |         |             |                  |                           |
| ut_time    | spread | 5,025               | 623     | earlier RTL | +1,680           | +1,994                    |
| ut_host_rx | spread | 11,354              | 1,592   | earlier RTL | +1,674           | +2,052                    |
| ut_host_tx | spread | not finished        |         |             |                  |                           |
| total      | spread | 370,548 (partial)   | 46,992  | 52,910      |                  |                           |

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
missing. The inputs not driven by a flop are listed below.

| Unit input            | Build | Driven from                             | Slack (ps) | Status            |
|-----------------------|-------|-----------------------------------------|------------|-------------------|
| ut_host.cfg_ack_i     | quote | every unit's cfg_ack_o                  | not timed  | listed, not timed |
| ut_host.cfg_err_i     | quote | every unit's cfg_err_o                  | not timed  | listed, not timed |
| ut_host.cfg_rdata_i   | quote | every unit's cfg_rdata_o                | not timed  | listed, not timed |
| ut_host.rx_bad_i      | quote | ut_parse.vd_o, ut_parse.vd_valid_o      | +1,928     | listed            |
| ut_host.sess_grant_i  | quote | ut_sched.sess_grant_o                   | +1,237     | listed            |
| ut_host_rx.soft_rst_i | quote | ut_host.port_soft_rst_o                 | not timed  | fails             |
| ut_parse.soft_rst_i   | quote | ut_host.port_soft_rst_o                 | +1,293     | fails             |
| ut_rxmac.soft_rst_i   | quote | ut_host.port_soft_rst_o                 | +1,502     | fails             |
| ut_sched.rel_ready_i  | quote | ut_risk.rel_ready_o                     | +1,189     | listed            |
| ut_trg.fr_sof_valid_i | quote | ut_rxmac.rx_beat_o, ut_rxmac.rx_valid_o | +1,960     | listed            |
| ut_txb.hs_data_i      | quote | ut_host_tx.hs_data_o                    | +1,719     | fails             |
| ut_txb.hs_keep_i      | quote | ut_host_tx.hs_keep_o                    | +1,418     | fails             |
| ut_txb.hs_last_i      | quote | ut_host_tx.hs_last_o                    | +1,613     | fails             |
| ut_txb.hs_user_i      | quote | ut_host_tx.hs_user_o                    | +1,768     | fails             |
| ut_txb.hs_valid_i     | quote | ut_host_tx.hs_valid_o                   | +1,380     | fails             |
| ut_txb.soft_rst_i     | quote | ut_host.port_soft_rst_o                 | +1,305     | fails             |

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

The area, utilisation, router violations and power of the same layouts are
listed below.

| Unit       | Build | Cell area (um2) | Macro area (um2) | Utilisation (%) | DRC | Power WC (mW) | Power BC (mW) |
|------------|-------|-----------------|------------------|-----------------|-----|---------------|---------------|
| ut_host_tx | quote | 11              | 0                | 33.4            | 0   | 0.01          | 0.02          |
| ut_rxmac   | quote | 320             | 0                | 47.4            | 0   | 0.94          | 1.57          |
| ut_time    | quote | 685             | 562              | 43.0            | 0   | 4.79          | 5.44          |
| ut_host_rx | quote | 1,312           | 4,494            | 41.3            | 0   | 32.11         | 33.42         |

ut_rxmac and ut_host_tx were laid out while the port delays were still
taken from the ideal clock edge, which is the harder case for hold at the
inputs. A layout past about 25,000 cells does not fit beside the team's other
work (60,000 cells take about 18 GB), so the large units are laid out by
parts or not at all:

- ut_trg (313,599 cells) is split to one trigger way with its slot RAM
  (`make pnr UNIT=ut_trg_way_slot`, top in `syn/ut_trg_way_slot.v`), and
  ut_risk (153,688 cells) to one risk gate with its slot RAMs
  (`make pnr UNIT=ut_risk_gate`). Neither layout has run yet.
- The ut_parse layout (quote) reached detailed routing and did not finish.
- ut_sched (spread) was still in synthesis and did not finish.
- ut_arb (54,255 cells), ut_txb (48,508), ut_dec, ut_sched and ut_host are
  not laid out.
- ut_book is not laid out, because the book (16,384 x 224 bits) and the leg
  mirror must be 1R1W and the platform has no dual-port macro of their shape.

The memories, their shapes and the ASAP7 macros that can hold them are
listed below (R13). The fakeram macros are one-port and the fakeregfile
macros 1R1W.

| Memory                  | Type | Shape (depth x bits) | Per build (quote, spread) | ASAP7 macro |
|-------------------------|------|----------------------|---------------------------|-------------|
| Elastic buffer          | 1P   | 1,024 x 126          | 2, 4                      | 4 fakeram7_256x256 |
| Book                    | 1R1W | 16,384 x 224         | 1, 2                      | none fits   |
| Leg mirror              | 1R1W | 16,384 x 64          | 0, 2                      | none fits   |
| Trigger slots           | 1P   | 512 x 572            | 8, 16                     | 6 fakeram7_256x256 |
| Arm list                | 1P   | 16,384 x 95          | 1, 2                      | 24 fakeram7_2048x39 |
| Templates               | 1P   | 512 x 256            | 2, 4                      | 2 fakeram7_256x256 |
| Host receive buffer     | 1R1W | 512 x 64             | 4, 8                      | 4 fakeregfile_128x64 |
| Risk slots (per bank)   | 1R1W | 128 x 64, 64 x 64    | 32, 64                    | 1 fakeregfile_128x64 or 64x64 |
| Reaction histograms     | 1R1W | 256 x 32, 512 x 32   | 1, 1                      | 2 or 4 fakeregfile_128x64 |
| Host counters           | 1R1W | 163 x 32, 326 x 32   | 1, 1                      | 2 or 3 fakeregfile_128x64 |

## Known issues

Each line is a failing test, a missed target or a feature not yet built.

- `reaction_sweep` (both builds): the block takes one stale cause more than
  the model on random loss with a bad leading copy, so the host's clear
  naming the block's generation leaves the model stale, and later orders
  match no model order. The per-path figures above come from the orders
  checked before that point.
- `ab_random` on the spread build sends order frames from cycle 127,775
  that carry the model's price and quantity with another TCP sequence
  number. The RTL before the arbiter change gives the same. This is not
  triaged.
- `s1_leg_idle` (spread): an order cut on the wire for a bad leg frame
  shows a control character other than Terminate after its Error character,
  and an order that read a leg entry written by a host book write after a
  bad leg frame is rejected for that frame, because the leg frame is the
  leg feed's last decoded frame, not the frame that wrote the entry read.
- The 100,000-slot share runs (`fair_share_full`, `weighted_share_full`) of
  `make perf` ran out of stimulus at 98,324 frames. Their packet count has
  been raised and they have not been run again. The test lists run 10,000
  slots.
- A good copy whose first message byte arrives while the other line's bad
  copy is still decoding or waiting for its verdict is read from the buffer,
  because sending it on the bypass could duplicate messages.
- Synthesis on the present RTL did not finish for the units marked in the
  synthesis table, and ut_arb, ut_dec, ut_book and ut_host_rx were not rerun
  after their last change. The flop check between units fails for the
  inputs marked "fails": the soft reset of every port
  (`ut_host.port_soft_rst_o` has a write bypass) and the host transmit
  stream (`ut_host_tx` passes `s_axis` through).
- Layout was not run for the units listed under the layout tables, and the
  book and leg mirror have no ASAP7 macro of their shape.
- Mutants M36, M62 and M68 (constants of a feed port's session state),
  M65 (the reset value of the scheduler's granted flags) and M66 (a host
  frame parse condition in ut_txb_host) survive their unit tests. Each
  fault is held to be unobservable, but none is proved equivalent (eqy on
  ut_txb does not prove M36).
- The proofs `host_firewall` and `arb_order` are bounded (depths 18 and 10);
  `host_firewall` does not reach a read of the victim's registers after the
  other strategy's ring record, and `arb_order` does not reach the hole
  timer or a full buffer. Only `txb_session` runs in CI.
- Coverage of the spread build was not measured, and two cover points are
  not hit (line A dead or returning, a host frame under contention).
- `dv/tests/cases/cases.py` still repeats set-up runs across tests. The
  `word_at` function and the write strobe and window decode are written
  again in `ut_host_regs.v`, `ut_host_limits.v` and `ut_host_evt_regs.v`,
  where one shared include would serve all three.
