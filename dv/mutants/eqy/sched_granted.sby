# ============================================================================
# sched_granted.sby : mutant M65 against the original scheduler
# ============================================================================
# Run from the mutant copy. @ROOT@ is the repository, filled in by the
# command. Both copies of ut_sched start from the state after reset, with
# registers that have no reset at zero, and every register except the
# granted flags is exposed as an output of the miter. The flags differ only
# in the first cycle after a reset, when every share bucket is at level 0
# with its ok flag low, so no bid is made and a take changes nothing. The
# proof is k-induction at depth 2, because one cycle later the whole state
# of the two copies is equal again.

[options]
mode prove
depth 2
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -I gold/include -I gold/include/quote --top ut_sched gold/ut_sched.v gold/ut_sched_arb.v gold/ut_sched_bucket.v gold/ut_sched_queue.v gold/ut_sched_snoop.v
prep -flatten -top ut_sched
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_sched
setundef -zero -init
expose -dff w:* w:sc_granted_q %d
rename ut_sched gold
design -stash gold

read_slang -I gate/include -I gate/include/quote --top ut_sched gate/ut_sched.v gate/ut_sched_arb.v gate/ut_sched_bucket.v gate/ut_sched_queue.v gate/ut_sched_snoop.v
prep -flatten -top ut_sched
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_sched
setundef -zero -init
expose -dff w:* w:sc_granted_q %d
rename ut_sched gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[files]
gold/ut_sched.v        @ROOT@/rtl/ut_sched.v
gold/ut_sched_arb.v    @ROOT@/rtl/ut_sched_arb.v
gold/ut_sched_bucket.v @ROOT@/rtl/ut_sched_bucket.v
gold/ut_sched_queue.v  @ROOT@/rtl/ut_sched_queue.v
gold/ut_sched_snoop.v  @ROOT@/rtl/ut_sched_snoop.v
gold/include           @ROOT@/rtl/include
gate/ut_sched.v        rtl/ut_sched.v
gate/ut_sched_arb.v    rtl/ut_sched_arb.v
gate/ut_sched_bucket.v rtl/ut_sched_bucket.v
gate/ut_sched_queue.v  rtl/ut_sched_queue.v
gate/ut_sched_snoop.v  rtl/ut_sched_snoop.v
gate/include           rtl/include
