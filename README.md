# ussuri-t2t

A cut-through tick-to-trade engine for 10GBASE-R ports in Verilog-2005. It
decodes market data from A/B feed lines, keeps the top of book of 16,384
instruments per feed, evaluates armed triggers for isolated strategies,
checks risk and sends TCP order frames while the feed packet is still
arriving, all on one 322.265625 MHz clock.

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

Two builds come from one source, selected by `VARIANT` (`rtl/quote.f`,
`rtl/spread.f`). Their sizes are listed below.

| Build    | Feeds (A/B pairs) | Order ports | Strategies | Sessions | Cross-venue legs |
|----------|-------------------|-------------|------------|----------|------------------|
| `quote`  | 1                 | 2           | 8          | 8        | no               |
| `spread` | 2                 | 4           | 16         | 16       | yes              |

## Features

- XGMII-32 receive with in-flight CRC-32 and frame checks, Ethernet with one
  VLAN tag, IPv4 and UDP, and feed matching on group and port.
- A/B arbitration on sequence and count with elastic buffers and a bypass
  that adds no delay, committed on the frame verdict, with stale generations
  and dead lines.
- Programmable decoding of up to 32 types of 12 fields per feed, and top of book
  with forwarding at any message spacing and, in spread, a leg mirror.
- 4,096 banked trigger slots per feed, 8 ways per instrument in parallel,
  each way evaluated as soon as its own fields arrive.
- Fixed 3-cycle risk gates with every limit, 1,024 risk slots, token bucket
  and kill switch, with rejects logged in coalesced records.
- Weighted deficit round robin per order port with session throttles, share
  buckets, time-to-live and host frames at one grant in four.
- TCP order frames from templates with sequence reservation, patching and
  FCS, aborted and rolled back when the deciding or leg frame turns bad on
  the wire, or reported as late fails.
- AXI4-Lite registers behind the AxUSER firewall, host frame streams,
  counters, event and session rings on an AXI4 master, a nanosecond clock
  and reaction histograms.

## Results

The targets of the requirements and the sign-off figures are listed below,
each with the make target that measured it. The detail of every figure is in
the Sign-off Results.

| Target                                  | Required                             | Measured                                       | Make target |
|-----------------------------------------|--------------------------------------|------------------------------------------------|-------------|
| Reaction, idle session                  | at most 16 cycles                    | 15 cycles, both builds                         | `make test`, `make perf` |
| Line rate, 16-byte messages, every slot armed | no message lost                | none lost, both builds                         | `make test` (`line_rate`) |
| Fair share, 16 equal strategies, 100,000 slots | within 2 %                    | 0.00 %                                         | `make test-sched`, `make perf` |
| Weights 1 to 4, 100,000 slots           | within 3 %                           | 0.04 % (spread unit bench), 0.00 % top level   | `make test-sched`, `make perf` |
| Isolation, rise of a victim's worst reaction | one maximum order frame and the gap (test limit 39 cycles) | 37 cycles          | `make test` (`isolation`) |
| Proofs at small sizes                   | sequence rollback, bounded wait, no A/B loss or duplication | 3 unbounded proofs pass, `arb_order` (order, no duplication, no loss) and `host_firewall` bounded (depths 14 and 21) | `make formal` |
| Murphi models                           | pass                                 | 2 of 2                                         | `make model` |
| Coverage                                | 90 % of lines and branches per unit, every cover bin | lowest 97.0 % lines, 96.7 % branches, 58 of 58 bins | `make test` |
| Mutants                                 | 30 drawn, at most 2 waived           | 64 rows: 54 killed, 10 proved equivalent, none waived | `make mutants` |
| CI wall time                            | aim of 30 minutes                    | 22.0 minutes (1,319 s), `.ci/run` on a clean checkout, 8 cores shared with a layout | `.ci/run` |
| Synthesis at 3,103 ps, full size        | no negative slack                    | every unit meets, least +285 ps (spread ut_sched) | `make synth` |
| Netlist from X, top-level test          | control outputs known, test passes   | 26 of 26 netlists known, `main_b` passes with every quote unit | `make netlist-x`, `make netlist-top` |
| Layout, WC and BC corners               | every net routed, no violation, no negative slack | missed for the block: 16 layouts of 15 units or parts pass, ut_arb, ut_sched and ut_txb among them whole at reduced counts, 8 miss (best: ut_risk_gate hold -2.5 ps) | `make pnr` |

Layout runs unit by unit, and the units over 40,000 cells as parts or at
reduced sizes (Sign-off Results, Layout). The pipeline stages of each path
are listed below, as the cycle in which each unit's result is ready, with the
worst reaction measured on that path.

| Path                              | Stages (cycle)                                                       | Planned | Worst |
|-----------------------------------|----------------------------------------------------------------------|---------|-------|
| Instrument field                  | rxmac 1, parse 2, arb 3, dec 5, book and trg 8, trg 10, risk 13, sched 14, txb 15 | 15 | 15 |
| Field after the slot read         | rxmac to dec 5, trg 7, risk 10, sched 11, txb 12                     | 12      | 15    |
| Leg read (spread)                 | as the instrument field, leg mirror read in stage 7                  | 15      | 15    |
| First packet after a bad frame or a loss | as the instrument field                                       | 15      | 15    |

## Build and test

Verilator 5, slang, Yosys with read_slang and SymbiYosys must be on the path.
CI runs `bash .ci/run`, which installs tshark, zlib1g-dev, ccache and scapy,
runs `make formal-ci` beside `make lint test elab mutants` with one job per
core and ends with the line `N passed, N failed`. The make targets are listed
below.

| Target                        | What it runs                                                     |
|-------------------------------|------------------------------------------------------------------|
| `make lint`                   | Verilator -Wall and slang on both builds                         |
| `make test`                   | unit and top-level tests of both builds with coverage, then the coverage check |
| `make elab`                   | Yosys elaboration of both builds, no latch or loop               |
| `make mutants`                | the rows of `dv/mutants/mutants.tsv` and `dv/mutants/planted.tsv` |
| `make formal-ci`              | the proofs short enough for CI (`txb_session` task `prove_ci`, `sched_remap`) |
| `make formal`                 | every proof with its covers (outside CI)                         |
| `make perf`                   | the long runs of `dv/tests/cases/tests_perf*.txt` (outside CI)   |
| `make coverage`               | as `make test` (`make coverage-quote` and `make coverage-spread` run and check one build) |
| `make coverage-units-quote`   | the unit benches of one build (also `-spread`), a lower bound of the merged figures |
| `make model`                  | Murphi models (outside CI)                                       |
| `make synth`                  | unit synthesis and timing on ASAP7, flop check between units (outside CI) |
| `make netlist-x`              | every unit netlist of both builds from X through reset in Icarus (outside CI) |
| `make netlist-top`            | `main_b` in the harness with unit netlists in place of their RTL (outside CI) |
| `make pnr UNIT=ut_time VARIANT=quote` | layout of one unit or part on ASAP7 (outside CI)         |

After `make test`, `./build/quote/ut_sim --feed gen:burst16 --seed 11
--drop-b 0.001 --pcap-out orders.pcap` runs the harness on generated traffic
with every trigger slot armed, and `tshark -r orders.pcap -o
ip.check_checksum:TRUE -o tcp.check_checksum:TRUE` checks the orders'
checksums.

## Documents

| Document                 | Content                                             |
|--------------------------|-----------------------------------------------------|
| `doc/interface.rst`      | ports, registers, tables, layouts, behaviour        |
| `doc/architecture.rst`   | units, records, memories, reaction stages           |
| `doc/design_review.rst`  | review findings and the tests that cover them       |
| `doc/test_plan.rst`      | tests, cover points and formal proofs               |
| `doc/signoff.rst`        | measured results of tests, proofs, synthesis and layout |
| `sw/ut_regs.h`           | register header for software                        |

## Known issues

Each line is a failing test, a missed target, a feature not yet built or a
weakness found and not yet mended.

- Layout (`make pnr`) covers only the units and parts of the Sign-off Results
  (Layout), so every net routed with no violation and no negative slack is
  not met for the block. ut_book, ut_trg, ut_risk and most of ut_host are in
  no passing layout, nor is any spread-only logic but the scheduler's
  arbiter. The host's event master, with the record queues and park stores
  of its sessions, is in no passing layout either. ut_risk_gate and
  ut_host_limits miss hold by under 3 ps, and the detailed routers of
  ut_book, ut_trg_way_slot, ut_host_cmd, the reduced ut_risk and the event
  master's part (ut_host_evt at the reduced host's counts) were killed for
  lack of memory (7 to 18 GB each on a 23 GB machine), and the reduced
  ut_host's router had reached 21.8 GB in its first pass. Their best figures
  are listed there. The reduced ut_sched was
  laid out before the sent record took the order's feed.
- The model is still lenient in places. Where queues may overflow, a frame
  that fits several identical orders of one strategy goes to the first whose
  own bound it meets, so an earlier identical order sent late cannot be told
  from a later one sent in time (3 frames in `risk_rejects`). A stale cause of
  the message's own feed inside the range of cycles in which a deciding byte
  can be read makes the order free, so buffered packets read after a gap are
  not checked (5 orders in `ab_buffer_full`). A way whose deciding frame can
  be known bad when it is selected is left free when the frame's last FCS byte
  comes within 12 cycles of the latest read of its deciding byte, because the
  specification gives no cycle for the selection. Leg reads within 4 cycles
  of the model's estimate of a gap are left free. A free order left unsent
  returns its bucket token only when the harness decides it was not sent, so
  orders decided in between see one token less. Where the ways that one order
  could be would meet different risk outcomes, the model stops with an error
  (no test reaches this), and `UNKNOWN` and `AGE_COUNT` are not modelled (the
  model expects 0).
- The bound of 8 cycles within which the records of a stale cause are queued
  (Interface Specification, Book) is shown only by the tests passing.
- The harness matches an order frame only below the cycle up to which the
  model has handled every event, and never to a frame that starts after the
  first byte of a message still queued in the model. A packet held in an
  elastic buffer can be read before the model's estimate, so a frame waits
  unmatched there, and a wrong match needs an identical or a very short cut
  frame. When a frame fits both an optional and a firm order of one strategy,
  the optional one is passed over once the firm order's limit has passed, and
  that limit leaves out throttle, ring-tail and soft-reset releases.
- A good copy whose first message byte arrives while the other line's bad copy
  is still decoding or waiting for its verdict is read from the buffer,
  because the feed has one decoder. It waits up to 387 cycles in
  `make test-arb` (a 1,536-byte bad copy).
- `TRUNC` is compared with the model, but the model leaves open the count of
  a packet that ends on a message boundary or inside its header short of its
  C messages, which the block counts as the Interface Specification states
  (`ab_cut_header`, `ab_cut_first_beat` and `ab_empty_packet` read it). A
  packet that ends inside a two-byte length field (Layout B) stops the model
  with an error, and no test sends one.
- `arb_order` is bounded (BMC depth 14 at 4-word, 4-packet buffers with the
  decoder always ready), because PDR and k-induction did not converge on its
  order properties, and `host_firewall` is bounded at depth 21. No unbounded
  proof of no loss was attempted, and a decoded copy lost in a full buffer
  with a good verdict first appears at depth 16 (63 CPU minutes), so its
  reported range is checked only in simulation (`tb_arb`). A message once
  reported in a bad range counts as covered, so a later loss of its good copy
  is not flagged.
- The harness releases a session held by its full record queue when the
  address of the session's record four frames back appears on `m_axi_aw`,
  because it cannot see the capture. It does not count frames aborted before
  their Start, nor tell a record written again from a new one on a ring of
  four records or fewer, and no test reaches either case. In
  `ring_queue_bound` the first frame released after the memory stall starts
  before that address, so its bound cannot fail.
- Each strategy keeps one late-fail, one sent and one aborted record slot per
  order port. A record that waits longer than the strategy's next frame of its
  kind on that port is replaced and counted in `RING_DROP`, although the ring
  has room. These slots take the spread ut_host from 339,161 to 513,072
  cells (Sign-off Results, Synthesis).
- A decoded copy lost at a full buffer with a good verdict reports its whole
  range as a gap, messages already delivered included (Interface
  Specification, A/B arbitration).
- The model admits a held packet only when its buffer has room for the whole
  packet at its start, while the block admits it unless the buffer is full and
  loses it if the buffer fills. Every test agrees, but the model could expect
  a gap of cause 4 that the block does not give.
- The plain `rings` check of the older tests takes a sent record missing from
  a ring as a drop. Only the `exact` and `stale` checks of the ring record
  tests fail on one. No top-level test sends a strategy ring write error (the
  host bench does) or a leg read of a message whose instrument strobe left the
  decoder a cycle early.
- In `make -j8` the harness builds and the top-level tests start after most of
  the mutants, so on a free machine the top-level tests come last in a CI run.
