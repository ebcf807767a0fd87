# ============================================================================
# trg_way.eqy : mutant M17 against the original trigger way
# ============================================================================
# Run from the mutant copy. @ROOT@ is the repository, filled in by the
# command. Both copies start from the state after reset, with registers that
# have no reset at zero. The book-last stamp, the flags that qualify it and
# the stamp tree above it are left unmatched, so that PDR sees them in one
# partition.

[options]
splitnets on

[gold]
read_slang -I @ROOT@/rtl/include -I @ROOT@/rtl/include/quote --top ut_trg_way @ROOT@/rtl/ut_trg_snoop.v @ROOT@/rtl/ut_trg_way.v
prep -flatten -nordff -top ut_trg_way
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_trg_way
setundef -zero -init

[gate]
read_slang -I rtl/include -I rtl/include/quote --top ut_trg_way rtl/ut_trg_snoop.v rtl/ut_trg_way.v
prep -flatten -nordff -top ut_trg_way
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_trg_way
setundef -zero -init

[match *]
gold-nomatch *trg_late_now*
gate-nomatch *trg_late_now*
gold-nomatch *trg_bl_lane_hit*
gate-nomatch *trg_bl_lane_hit*
gold-nomatch *trg_ctx_bl_stamp_q*
gate-nomatch *trg_ctx_bl_stamp_q*
gold-nomatch *trg_ctx_book_q*
gate-nomatch *trg_ctx_book_q*
gold-nomatch *trg_ctx_bl_ok_q*
gate-nomatch *trg_ctx_bl_ok_q*
gold-nomatch *trg_stamp_c*
gate-nomatch *trg_stamp_c*
gold-nomatch *trg_stamp_e*
gate-nomatch *trg_stamp_e*
gold-nomatch *trg_stamp_loaded*
gate-nomatch *trg_stamp_loaded*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
xprop off
engine abc pdr
pin ut_trg_way.trg_stamp.0
pin ut_trg_way.trg_ctx_late_stamp_q.0
