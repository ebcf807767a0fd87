# ============================================================================
# dec_first_stamp.eqy : mutant M10 against the original decoder
# ============================================================================
# Run from the mutant copy. @ROOT@ is the repository, filled in by the
# command. The whole decoder is taken, with its type table. Both copies start
# from the state after reset, with registers that have no reset at zero.
#
# The first-byte stamp is left unmatched, and so is the message offset that
# qualifies it, because a cut at the offset would let it leave zero without
# the stamp load that goes with it. The selected first stamp stays matched.
# It is equal in both copies once the offset is non-zero, so the age check
# behind it is proved by SAT, and PDR proves only the partition that holds the
# stamp and the offset with their reset values.

[options]
splitnets on

[gold]
read_slang -I @ROOT@/rtl/include -I @ROOT@/rtl/include/quote --top ut_dec @ROOT@/rtl/ut_dec_table.v @ROOT@/rtl/ut_dec_value.v @ROOT@/rtl/ut_dec.v
prep -flatten -nordff -top ut_dec
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_dec
setundef -zero -init

[gate]
read_slang -I rtl/include -I rtl/include/quote --top ut_dec rtl/ut_dec_table.v rtl/ut_dec_value.v rtl/ut_dec.v
prep -flatten -nordff -top ut_dec
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_dec
setundef -zero -init

[match *]
gold-nomatch *dec_first_stamp_q*
gate-nomatch *dec_first_stamp_q*
gold-nomatch *dec_msg_off_q*
gate-nomatch *dec_msg_off_q*

[partition *]
# The bits of the lookup, offset and record vectors are proved as one
# partition each, because every partition costs a Yosys run of its own.
merge /(dec_lane_lowest|dec_boff|dec_mh_rec|dec_is_rec|u_table\.dec_match)\[0\]/ /\1\[[0-9]+\]/
merge /(dec_pos_off|u_table\.dec_(load_book_last|calc_instr|calc_end|calc_book))\[0\]/ /\1\[[0-9]+\]/

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
xprop off
engine abc pdr
pin ut_dec.dec_first_stamp.0
