# ============================================================================
# txb_session_feed.eqy : mutant M68 against the original feed port tables
# ============================================================================
# Run from the mutant copy. @ROOT@ is the repository, filled in by the
# command. The unit is taken with PORT 0, a feed port, whose session read
# data is never selected, because a feed port refuses every session request.
# Both copies start from the state after reset.

[options]
splitnets on

[gold]
read_slang -I @ROOT@/rtl/include -I @ROOT@/rtl/include/quote --top ut_txb_session @ROOT@/rtl/ut_txb_session.v
prep -flatten -nordff -top ut_txb_session
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_txb_session
setundef -zero -init

[gate]
read_slang -I rtl/include -I rtl/include/quote --top ut_txb_session rtl/ut_txb_session.v
prep -flatten -nordff -top ut_txb_session
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_txb_session
setundef -zero -init

[strategy sat]
use sat
depth 5
