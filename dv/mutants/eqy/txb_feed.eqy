# ============================================================================
# txb_feed.eqy : mutant M36 against the original feed port transmit unit
# ============================================================================
# Run from the mutant copy. @ROOT@ is the repository, filled in by the
# command. The unit is taken with PORT 0, a feed port, which takes only host
# frames, so the acknowledgement of its session outputs is never loaded into
# a frame. Both copies start from the state after reset and are optimized,
# so that the order-only paths of a feed port fall away. The frame's
# acknowledgement register and the first checksum stage it feeds are left
# unmatched so that PDR sees them in one partition.

[options]
splitnets on

[gold]
read_slang -I @ROOT@/rtl/include -I @ROOT@/rtl/include/quote --top ut_txb @ROOT@/rtl/ut_ram_1p.v @ROOT@/rtl/ut_ram_1r1w.v @ROOT@/rtl/ut_crc32.v @ROOT@/rtl/ut_csum.v @ROOT@/rtl/ut_txb_host.v @ROOT@/rtl/ut_txb_patch.v @ROOT@/rtl/ut_txb_session.v @ROOT@/rtl/ut_txb_vd.v @ROOT@/rtl/ut_txb_xgmii.v @ROOT@/rtl/ut_txb.v
prep -flatten -nordff -top ut_txb
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_txb
setundef -zero -init
opt -full
opt_dff -sat
opt_clean -purge

[gate]
read_slang -I rtl/include -I rtl/include/quote --top ut_txb rtl/ut_ram_1p.v rtl/ut_ram_1r1w.v rtl/ut_crc32.v rtl/ut_csum.v rtl/ut_txb_host.v rtl/ut_txb_patch.v rtl/ut_txb_session.v rtl/ut_txb_vd.v rtl/ut_txb_xgmii.v rtl/ut_txb.v
prep -flatten -nordff -top ut_txb
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_txb
setundef -zero -init
opt -full
opt_dff -sat
opt_clean -purge

[match *]
gold-nomatch *txb_frame_ack_q*
gate-nomatch *txb_frame_ack_q*
gold-nomatch *txb_field_sum_s1*
gate-nomatch *txb_field_sum_s1*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
xprop off
engine abc pdr
pin ut_txb.u_patch.txb_sum_left_s2.0
pin ut_txb.u_patch.txb_sum_right_s2.0
