# The rotating pointer of the original resets to all strategies ahead and the
# mutant's to none. Both pick the lowest requester at the first decision and
# both reload the pointer from its winner, so the grants never differ. The
# pointer and the logic it feeds are left unmatched so that PDR sees them in
# one partition. @ROOT@ is the repository, filled in by the command.

[options]
splitnets on

[gold]
read_slang --top ut_sched_arb @ROOT@/rtl/ut_sched_arb.v
prep -flatten -nordff -top ut_sched_arb
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_sched_arb
setundef -zero -init

[gate]
read_slang --top ut_sched_arb rtl/ut_sched_arb.v
prep -flatten -nordff -top ut_sched_arb
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_sched_arb
setundef -zero -init

[match *]
gold-nomatch *arb_*
gate-nomatch *arb_*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
xprop off
engine abc pdr
