# Formal proofs

## 1. Design

The proofs run SymbiYosys on the RTL at reduced sizes. Each proof has its own
folder with its `.sby` file and a wrapper or property module. A proof at
reduced size takes its build counts from a `ut_build.vh` in its folder,
which replaces the one of `rtl/include`. Yosys reads the files through `read_slang`,
which takes immediate assertions and a clocked `assert property` of one
expression only, so every formal property is one Boolean expression over
helper registers that keep the history it needs.

Each property is written again as concurrent SVA in a bound checker
(`dv/checkers/ut_txb_prop.sv`, `ut_sched_prop.sv`, `ut_host_prop.sv` and
`ut_arb_prop.sv`), which every unit bench and the top-level harness compile,
so the full builds check the same rules in simulation.

## 2. Running

The make targets are listed below. Each proof prints one line,
`PASS formal-<name>` or `FAIL formal-<name>: <reason>`, and a time-out, an
undecided result or a missed cover fails.

| Target              | Runs                                                        |
|---------------------|-------------------------------------------------------------|
| `make formal`       | every proof with its covers                                 |
| `make formal-ci`    | the proofs that finish within a few minutes, without covers |
| `make formal-<name>`| one proof with its covers                                   |

`FORMAL_RTL` names the RTL tree to read (default `rtl`), so that a proof can
run on a copy of a committed tree, for example
`git archive HEAD rtl | tar -x -C build/formal/src` and
`make formal FORMAL_RTL=build/formal/src/rtl`. `FORMAL_TIME` limits each run
(1,800 s, and 600 s in `formal-ci`).

## 3. Proofs

The proofs and their methods are listed below. A proof by PDR holds at every
depth. A bounded proof holds for every input sequence up to its depth, and
section 4 gives the reason for each depth.

| Proof          | Unit     | Properties                                                     | Method         | Reductions                                   |
|----------------|----------|----------------------------------------------------------------|----------------|----------------------------------------------|
| `txb_session`  | ut_txb   | after an aborted frame `SND_NXT`, `CLORD` and `IPID` of every session of the port equal their values at the take; a host session write is applied whole and never falls inside a frame; one reservation at a time, one commit per frame, rollback only after a commit | PDR | quote counts, first order port (4 sessions) |
| `host_firewall`| ut_host  | with every write carrying one strategy ID (A) and no admin bit, every register of another strategy (V) reads its reset value in V's window and in the global window, V's configuration outputs keep their reset values, and every table command carries A without the admin bit | BMC, depth 18 | 2 strategies, 2 sessions |
| `sched_wait`   | ut_sched | a strategy that bids on its port without a break (order at the head, share bucket credit, session with throttle credit and no hold) is granted within 6 grants of the port; no grant goes to a strategy whose kill switch is set or was set while the order was queued; no grant goes to a held session | PDR | 2 strategies, 2 sessions, 1 order port |
| `sched_remap`  | ut_sched | the bounded wait of `sched_wait` with the session map free to move in any cycle | PDR | as `sched_wait` |
| `arb_order`    | ut_arb   | every packet delivered to the decoder whose frame verdict is good starts at or after the end of the last good packet, so good messages leave in increasing order and at most once; no second packet is delivered while one waits for its verdict | BMC, depth in section 4 | 2,048-byte elastic buffers, sequence numbers 0 to 15, counts 0 to 3 |

## 4. Environment and depths

The wrappers drive the inputs as listed below. Every input that is not
named is free in every cycle.

| Proof          | Constrained inputs                                                                   |
|----------------|--------------------------------------------------------------------------------------|
| `txb_session`  | reset in the first cycle only                                                        |
| `host_firewall`| A and V are any two IDs (V a strategy of the build), held from the first cycle; writes carry A without the admin bit; reads carry any user, one read at a time; event-master write responses only for bursts that have been sent; no record, reject, late fail, extra, leg miss or bank input names V, and no feed event arrives, because those reach V's counters and ring by design |
| `sched_wait`   | orders are passed only against a queue credit, as the risk gate does; weights and the session map are held from the first cycle |
| `sched_remap`  | as `sched_wait`, with the session map free                                           |
| `arb_order`    | frames of two beats or more with the payload from lane 2, tags counting frames on each line, one verdict per frame after its end and before the next frame of the line, Layout B header with sequence numbers 0 to 15 and counts 0 to 3 and every other byte 0, `NEXT_SEQ` written once after reset (0 to 15), stamps 0, `HOLE_TIMEOUT` 3, no `CLEAR` |

The depth of `host_firewall` covers every single way in which one write of
A could reach V: a register write followed by a read of V takes about 8
cycles, and a table command of A with its acknowledgement followed by a read
of V's staging registers about 12. It also reaches A programming its ring
and one record of A written and retired (cover `c_attacker_record`). A read
of V after such a record needs about 22 cycles, which this depth does not
cover, because each step past the fifteenth takes the solver several
minutes.

The depth of `arb_order` is the depth at which its covers are reached: a
first good packet on each line, a second good packet, a packet that starts
with a skip because the other line has delivered part of it, and a bad
verdict that rolls H back. A deeper run does not finish within the time
limit, because the solver time grows about fourfold with each cycle past the
ninth. Longer histories (more packets on a line, a gap on the hole timer, a
full buffer) are left to the Murphi model of the arbitration rules and to
the unit tests.

The bound of 6 grants in `sched_wait` is the lighter strategy's four visits
to a frame of credit plus the host frame, which takes one grant in four. It
was the smallest bound that held before the idle refill was added to the
scheduler (a bound of 5 failed), and the refill only shortens waits. The SVA
twin applies the same reasoning to the full builds, with 4(N-1) order grants
plus the host's share of one grant in three, which is 6 for 2 strategies, 38
for 8 and 80 for 16, and it restarts the count when a weight or the session
map changes.

## 5. Results

The results of `make formal` on the committed RTL are listed below, with the
run time of the proof task on a shared 8-core machine. The covers of every
proof are reached within its depth, and every cover run takes less than a
minute.

| Proof          | Result                | Run time |
|----------------|-----------------------|----------|
| `txb_session`  | PASS                  | 8 min    |
| `host_firewall`| PASS to depth 18      | 9 min    |
| `sched_wait`   | PASS                  | 14 min   |
| `sched_remap`  | PASS                  | 8 min    |
| `arb_order`    | PASS to depth 10      | 1 min    |

`make formal-ci` runs `txb_session` alone, which takes about 3 minutes on an
idle machine. The other proofs run in `make formal` only.
