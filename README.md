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

The test command is `make lint test elab mutants`, which `.ci/run` calls after
it installs the packages it needs (tshark, zlib1g-dev and scapy). Verilator 5,
slang and Yosys with read_slang must be on the path. A run takes about half an
hour on 8 cores, above the ten-minute aim, mostly in the two Verilator builds
of the top level and the mutant builds.

| Target                   | What it runs                                        |
|--------------------------|-----------------------------------------------------|
| `make lint`              | Verilator -Wall and slang on both builds            |
| `make test`              | unit tests (quote) and top-level tests of both builds |
| `make elab`              | Yosys elaboration of both builds, no latch or loop  |
| `make mutants`           | the 30 deliberate test bugs of `dv/mutants/mutants.tsv` |
| `make test VARIANT=spread` | unit and top-level tests of the spread build      |
| `make model`             | Murphi models (outside CI)                          |
| `make synth`             | unit synthesis and timing on ASAP7 (outside CI)     |

`./build/quote/ut_sim --feed gen:burst16 --seed 11 --drop-b 0.001 --pcap-out
orders.pcap` runs the harness on generated traffic after `make test`, and
`tshark -r orders.pcap -o ip.check_checksum:TRUE -o tcp.check_checksum:TRUE`
checks the orders' checksums.

## Features that work now

- Quote build end to end: XGMII receive with CRC, runt, oversize and error
  checks; Ethernet with one VLAN tag, IPv4 and UDP with checksums; feed
  matching on group and port; A/B arbitration with elastic buffers, bypass,
  duplicate drop and skip; programmable decoding of two test layouts; top of
  book with forwarding at any message spacing; 8-way triggers with banked
  slots, early evaluation and one order per strategy per message; risk gates
  with every limit, token bucket and kill switch; round-robin scheduling; TCP
  order frames from templates with sequence reservation, patched fields,
  checksums and FCS; AXI4-Lite registers with the AxUSER firewall and table
  commands.
- The spread build lints, elaborates and runs its unit tests.
- Port soft reset ends an order on the wire with an Error character and
  rolls its sequence number back.

## Results

Every figure below names the make target that measured it.

| Figure                                   | Target                   | Measured        |
|------------------------------------------|--------------------------|-----------------|
| Reaction, worst order, quote tests       | `make test-top`          | 15 cycles (target 16) |
| Reaction, worst order, spread tests      | `make test-top VARIANT=spread` | 14 cycles (target 16) |
| Line rate, gen:burst16, every trigger armed | `make test-top` (burst16) | no message lost |
| Top-level tests, quote                   | `make test-top`          | 26 of 26 pass   |
| Top-level tests, spread                  | `make test-top VARIANT=spread` | 15 of 15 pass |
| Unit tests, quote                        | `make test`              | 12 of 12 pass   |
| Mutants                                  | `make mutants`           | 26 killed, 1 proved equivalent, 2 waived, 1 known survivor |
| Murphi models                            | `make model`             | 2 of 2 pass (arb 3.8 M states, seq 0.36 M states) |
| Worst setup slack at WC, 3,103 ps, before placement | `make synth`  | ut_dec -609 ps (fails), other units measured +681 ps or better, ut_trg not measured |

## Known issues

Each line is a failing test, a missed target or a feature not yet built.

- ut_dec misses the clock at the slow corner before placement, with a worst
  slack of -609 ps and -17 ps register to register (`make synth`). Message
  boundary, type lookup and field extraction share one stage. Splitting them
  costs one reaction cycle.
- ut_trg has no synthesis figure, because ABC did not finish in the time of
  the run. No layout has been run (`make pnr` is not defined), and the book
  and slot memories have no ASAP7 macro of their shape yet.
- ut_txb's `ready_o` depends on `soft_rst_i` without a register, so that a
  grant can be taken in the first cycle after a soft reset.
- Not built: the stale state, gaps, hole timeout, dead lines and the commit of
  arbiter state on the frame verdict. A packet lost on both lines leaves the
  feed waiting until the host writes `NEXT_SEQ`.
- Not built: the verdict scoreboard, the abort of an order on a late bad
  verdict and late-fail events. An order is sent whatever the later verdict of
  its deciding frame.
- Not built: weighted deficit round robin, session throttles, share buckets,
  host frame share, time-to-live and the kill flush of queued orders.
- Not built: event rings, session transmit rings, the AXI4 event master, both
  AXI4-Stream host frame paths, event timestamps and reaction histograms.
- Not built: the coverage and formal targets.
- ut_risk: a queued exposure release takes a gate cycle, and an order that
  arrives in that cycle is rejected as queue full. Under sustained overload
  the scheduler's release queue and the spread build's reject queues can
  overflow; this is asserted, not prevented.
- ut_txb: a rollback can overwrite a host write of `SND_NXT` or `CLORD` made to
  the same session during the aborted frame.
- ut_arb: the trailing-line bypass rule is a prediction, and a miss sends one
  packet through the elastic buffer at about 5 cycles more.
- Mutant M21 (a reset value in ut_risk_gate) survives its unit test. Its
  equivalence proof did not finish on the partition that holds the slot RAM.
- Unit tests run in CI for the quote build only. Their spread runs were made
  by hand.
- A CI run (`.ci/run`) took 28 minutes on 8 cores, against the ten-minute aim.
