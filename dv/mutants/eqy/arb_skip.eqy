# ============================================================================
# arb_skip.eqy : mutant M08 against the original line arbiter
# ============================================================================
# Run from the mutant copy. @ROOT@ is the repository, filled in by the
# command. Both copies of ut_arb (quote build, feed 0) start from the state
# after reset, with registers and RAMs that have no reset at zero. The output
# record ad_o is compared whole, valid or not, because the skip register
# reaches it only through a send in the live or buffer state.
#
# The skip register is left unmatched, and so are the output state and the
# decodes of it that gate a skip load or a send (idle, busy, live, send). Cut
# at the state, a partition would let the state leave idle without the load
# that goes with it. The RAMs and FIFO arrays are matched as cells, so their
# read data is shared and their addresses, write data and enables are proved
# equal, which is sound because both copies start with the same contents.
# PDR takes the partitions that hold the output state.

[options]
splitnets on

[gold]
read_slang -I @ROOT@/rtl/include -I @ROOT@/rtl/include/quote --top ut_arb @ROOT@/rtl/ut_fifo.v @ROOT@/rtl/ut_ram_1p.v @ROOT@/rtl/ut_arb_ebuf.v @ROOT@/rtl/ut_arb_feed.v @ROOT@/rtl/ut_arb_line.v @ROOT@/rtl/ut_arb.v
prep -flatten -nordff -top ut_arb
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_arb
setundef -zero -init

[gate]
read_slang -I rtl/include -I rtl/include/quote --top ut_arb rtl/ut_fifo.v rtl/ut_ram_1p.v rtl/ut_arb_ebuf.v rtl/ut_arb_feed.v rtl/ut_arb_line.v rtl/ut_arb.v
prep -flatten -nordff -top ut_arb
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_arb
setundef -zero -init

[match *]
gold-nomatch *ab_cur_skip_q*
gate-nomatch *ab_cur_skip_q*
gold-nomatch *ab_out_state_q*
gate-nomatch *ab_out_state_q*
gold-nomatch *ab_idle*
gate-nomatch *ab_idle*
gold-nomatch *ab_busy*
gate-nomatch *ab_busy*
gold-nomatch *ab_from_live*
gate-nomatch *ab_from_live*
gold-nomatch *ab_send*
gate-nomatch *ab_send*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
xprop off
engine abc pdr
