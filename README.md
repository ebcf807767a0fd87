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
| `doc/test_plan.rst`      | tests and planned cases                             |
| `sw/ut_regs.h`           | register header for software                        |

## Build and test

The test command is `make lint test elab mutants`, which `.ci/run` calls with
three jobs after it installs the packages it needs (tshark, zlib1g-dev and
scapy). Verilator 5, slang and Yosys with read_slang must be on the path.

| Target                   | What it runs                                        |
|--------------------------|-----------------------------------------------------|
| `make lint`              | Verilator -Wall and slang on both builds            |
| `make test`              | unit tests of both builds and top-level tests of both builds |
| `make elab`              | Yosys elaboration of both builds, no latch or loop  |
| `make mutants`           | the deliberate test bugs of `dv/mutants/mutants.tsv` |
| `make test-top VARIANT=spread` | top-level tests of the spread build          |
| `make model`             | Murphi models (outside CI)                          |
| `make synth`             | unit synthesis and timing on ASAP7 (outside CI)     |

`./build/quote/ut_sim --feed gen:burst16 --seed 11 --drop-b 0.001 --pcap-out
orders.pcap` runs the harness on generated traffic with every trigger slot
armed after `make test`, and `tshark -r orders.pcap -o ip.check_checksum:TRUE
-o tcp.check_checksum:TRUE` checks the orders' checksums.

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
- A/B arbitration with elastic buffers and bypass, committed on the frame
  verdict: gaps on the other line, a dead line, the hole timeout or a full
  buffer; stale state with its generation and the host clear; dead lines
  and their return; rollback of H on a bad verdict after decode.
- Frame verdicts follow every order: a scoreboard in the trigger unit and a
  verdict bus snooped by the risk gates, scheduler queues and transmit
  units. A bad verdict rejects, drops, aborts on the wire with an Error
  character and rollback, or reports a late fail that can kill the strategy.
- Weighted deficit round robin per order port with a rotating tie-break,
  session throttles, share buckets, time-to-live, kill flush, host frames at
  one grant in four, queue credits at the risk gate.
- Host frame streams: frames of up to 128 bytes from `s_axis` with session
  sequence and identification patching, and every host-path frame of every
  port to `m_axis` after its verdict.
- AXI4 event master with per-strategy event rings (sent, rejected with
  coalescing, aborted, late fail, gap, stale, dead) and per-session transmit
  rings that hold the session's grants when full; per-port, per-feed and
  per-strategy counters; per-strategy reaction histograms.

## Results

Every figure below names the make target or test that measured it.

| Figure                                   | Target or test           | Measured        |
|------------------------------------------|--------------------------|-----------------|
| Reaction, worst order of the quote tests that pass | `make test-top`, every test | 16 cycles in `main_b` (target 16) |
| Reaction, first packet after a bad frame on its line | `r6_fcs_on_wire`, `r6_bad_queued`, `ab_corrupt_seq` (quote) | 14 cycles |
| Line rate, every slot armed, one-message packets up to the largest | `line_rate`, both builds | no message lost (quote: 31,170 messages, 1,848 orders) |
| Equal share, A firing once per frame time against a saturating B (S3) | `s3_equal_share` | 0.00 % (quote), 0.02 % (spread) |
| Fair share, 16 equal strategies, 100,000 slots | `make test-sched` (unit) | 0.00 % (target 2 %) |
| Weights 1 to 4, 100,000 slots            | `make test-sched` (unit) | 0.00 % (target 3 %) |
| Fair share at the top level, 16 equal strategies, 10,000 slots | `fair_share` (spread) | 0.00 % (target 2 %) |
| Weights 1 to 4 at the top level, 10,000 slots | `weighted_share` (spread) | 0.00 % (target 3 %) |
| Fair and weighted share at the top level, 100,000 slots | `fair_share_full`, `weighted_share_full` (`make perf`) | not run |
| Isolation, rise of a victim's worst reaction | `isolation` | 38 cycles (quote), 37 (spread), limit 39 |
| Isolation, victim of weight 1, 2 or 4 on the aggressor's session and another | `isolation_mixed` | 35 cycles (quote), 36 (spread), limit 39 |
| Session throttle and share bucket rates  | `session_throttle`, `share_bucket` | 0.00 % from the programmed rate |
| Rejects on every message, all accounted in coalesced records (R15) | `reject_coalesce` | 800 per strategy in 95 records |
| Murphi models                            | `make model`             | 2 of 2 pass (arb 3.8 M states, seq 0.36 M states) |

The reaction of each deciding path was measured by `reaction_sweep`, which
draws the A/B lag of every packet from -60 to +60 cycles, spoils the leading
copy of 3 % of the packets, loses and corrupts 2 % on each line and mixes
packets of one to twelve messages with the PCS gap cycles of both
directions. The worst order of each path is listed below, with the test run
that measured it.

| Path                                      | Quote (seed 94) | Spread (seed 95) |
|-------------------------------------------|-----------------|------------------|
| Instrument field deciding                 | 16 cycles       | 16 cycles        |
| Field before the slot read deciding       | 14 cycles       | 14 cycles        |
| Field after the slot read deciding        | 14 cycles       | 14 cycles        |
| Leg read (spread build)                   |                 | 16 cycles        |
| First packet after a loss on its line     | 15 cycles       | 15 cycles        |

The 16-cycle target covers an order that finds its session and port idle.
The harness leaves out an order whose packet waited in an elastic buffer,
which is a packet held ahead of H for a hole or behind the other line's copy
while that copy's verdict is pending, and an order whose port sent another
frame within 4 cycles before its deciding byte, or whose session waited for
a session ring tail write or a throttle. Every other order over 16 cycles
fails the test with its pattern. The sweep runs list orders that match no
model order after the block and the model disagree on a stale cause, so
these figures come from the orders checked before that point.

The synthesis figures below come from `make synth` at the slow corner
before placement, at 3,103 ps, with the memories as boxes. Every unit that
finished meets the clock. The decoder figure is from its own run of
`make synth-ut_dec` (quote) after it was split into two stages.

| Unit        | Build  | Cells   | Flops  | Worst slack (ps) | Register to register (ps) |
|-------------|--------|---------|--------|------------------|---------------------------|
| ut_rxmac    | both   | 2,035   | 188    | 1,927            | 1,927                     |
| ut_parse    | both   | 7,087   | 998    | 1,415            | 1,949                     |
| ut_arb      | both   | 54,255  | 8,732  | 622              | 622                       |
| ut_dec      | quote  | 86,909  | 12,556 | 382              | 1,028                     |
| ut_book     | quote  | 27,160  | 3,467  | 1,800            | 2,229                     |
| ut_trg_way  | quote  | 23,150  | 1,324  | 1,271            | 1,384                     |
| ut_trg_way  | spread | 23,327  | 1,354  | 1,202            | 1,307                     |
| ut_risk     | quote  | 151,640 | 18,681 | 779              | 1,497                     |
| ut_sched    | quote  | 73,899  | 10,094 | 867              | 1,429                     |
| ut_txb      | quote  | 48,508  | 8,177  | 1,639            | 2,091                     |
| ut_txb      | spread | 52,716  | 8,177  | 1,618            | 2,058                     |
| ut_time     | quote  | 4,030   | 577    | 1,635            | 1,998                     |
| ut_time     | spread | 5,025   | 623    | 1,680            | 1,994                     |
| ut_host_rx  | quote  | 6,565   | 969    | 1,804            | 2,349                     |
| ut_host_rx  | spread | 11,354  | 1,592  | 1,674            | 2,052                     |
| ut_host_tx  | quote  | 150     | 5      | 1,690            | 2,675                     |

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

## Known issues

Each line is a failing test, a missed target or a feature not yet built.

- `reaction_sweep` (both builds): the block takes one stale cause more than
  the model on random loss with a bad leading copy, so the host's clear
  naming the block's generation leaves the model stale, and later orders
  match no model order. The per-path figures above come from the orders
  checked before that point.
- `ab_random` on the spread build sends order frames from cycle 127,775
  that carry the model's price and quantity with another TCP sequence
  number. This is not triaged.
- `s1_leg_idle` (spread): an order cut on the wire for a bad leg frame
  shows a control character other than Terminate after its Error character,
  and the order of the last round, which read the value of a good leg frame,
  is rejected for the previous round's bad leg frame.
- The 100,000-slot share runs (`fair_share_full`, `weighted_share_full`) are
  in `make perf` and have not been run. The runs of the test lists count
  10,000 slots.
- Synthesis did not finish for ut_host (quote and spread), ut_sched and
  ut_risk (spread) or the whole ut_trg (only a way was measured); ut_dec was
  not rerun in the spread build. No layout has been run (`make pnr` is not
  defined), and the book and leg mirror have no ASAP7 macro of their shape.
- Not built: the coverage and formal targets.
- Mutants M17 (a default stamp in ut_trg_way), M34 (the reset value of the
  scheduler's rotating priority) and M36 (a feed port's constant
  acknowledgement) survive their unit tests. M17's equivalence proof fails
  on the rewritten way, and no proof was run for M34 and M36. Rows whose lines are gone
  (M18, M21, M22, M23 and M25) left the table.
- `rtl/ut_host_regs.v` holds about 785 lines, past the 600-line guide.
- The host unit test takes about 14 minutes (quote) and 27 minutes (spread)
  to build, and a CI run is well above the ten-minute aim.
