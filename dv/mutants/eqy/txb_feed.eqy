# ============================================================================
# txb_feed.eqy : feed port mutants against the original transmit unit
# ============================================================================
# Run from the mutant copy. @ROOT@ is the repository, filled in by the
# command. The unit is taken with PORT 0, a feed port, which takes only host
# frames. Those frames carry no acknowledgement, are never TCP frames and get
# no session record, so the session outputs of a feed port reach only the
# frame registers, the TCP checksum stages, which are never patched in, and a
# record whose valid stays low. The record is compared as its consumers read
# it, masked by its valid. Both copies start from the state after reset and
# are optimized, so that the order-only paths of a feed port fall away.
#
# The frame registers, the TCP checksum stages, the unmasked record and the
# flag of a recorded frame are left unmatched, so that each partition that
# reads them holds both copies with their reset values. On a feed port the
# optimizer merges the TCP patch flag into that flag. PDR takes the
# partitions whose proof needs the reset values.

[options]
splitnets on

[gold]
read_slang -I @ROOT@/rtl/include -I @ROOT@/rtl/include/quote --top ut_txb_feed_view @ROOT@/rtl/ut_ram_1p.v @ROOT@/rtl/ut_ram_1r1w.v @ROOT@/rtl/ut_crc32.v @ROOT@/rtl/ut_csum.v @ROOT@/rtl/ut_txb_host.v @ROOT@/rtl/ut_txb_patch.v @ROOT@/rtl/ut_txb_session.v @ROOT@/rtl/ut_txb_vd.v @ROOT@/rtl/ut_txb_xgmii.v @ROOT@/rtl/ut_txb.v @ROOT@/dv/mutants/eqy/ut_txb_feed_view.sv
prep -flatten -nordff -top ut_txb_feed_view
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_txb_feed_view
setundef -zero -init
opt -full
opt_dff -sat
opt_clean -purge

[gate]
read_slang -I rtl/include -I rtl/include/quote --top ut_txb_feed_view rtl/ut_ram_1p.v rtl/ut_ram_1r1w.v rtl/ut_crc32.v rtl/ut_csum.v rtl/ut_txb_host.v rtl/ut_txb_patch.v rtl/ut_txb_session.v rtl/ut_txb_vd.v rtl/ut_txb_xgmii.v rtl/ut_txb.v @ROOT@/dv/mutants/eqy/ut_txb_feed_view.sv
prep -flatten -nordff -top ut_txb_feed_view
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_txb_feed_view
setundef -zero -init
opt -full
opt_dff -sat
opt_clean -purge

[match *]
gold-nomatch *txb_frame_ack_q*
gate-nomatch *txb_frame_ack_q*
gold-nomatch *txb_frame_seq_q*
gate-nomatch *txb_frame_seq_q*
gold-nomatch *txb_frame_snd_q*
gate-nomatch *txb_frame_snd_q*
gold-nomatch *txb_field_sum_s1*
gate-nomatch *txb_field_sum_s1*
gold-nomatch *txb_sum_left_s2*
gate-nomatch *txb_sum_left_s2*
gold-nomatch *txb_sum_right_s2*
gate-nomatch *txb_sum_right_s2*
gold-nomatch *u_sum_total*
gate-nomatch *u_sum_total*
gold-nomatch *txb_sum_total*
gate-nomatch *txb_sum_total*
gold-nomatch *txb_tcp_sum_s3*
gate-nomatch *txb_tcp_sum_s3*
gold-nomatch *txb_patch_tcp_q*
gate-nomatch *txb_patch_tcp_q*
gold-nomatch *u_txb.stx_o*
gate-nomatch *u_txb.stx_o*
gold-nomatch *txb_frame_record_q*
gate-nomatch *txb_frame_record_q*

[partition *]
merge *stx_o* *stx_valid_o*
# The read data, the late fail record and the late fail tables are each
# proved as one partition rather than one per bit, because every partition
# costs a Yosys run of its own.
merge /(cfg_rdata_o|lf_o|u_txb\.u_vd\.lf_(known|leg_known|fail|leg)_q)\[0\]/ /\1\[[0-9]+\]/

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
xprop off
engine abc pdr
pin ut_txb_feed_view.stx_o.0
pin ut_txb_feed_view.u_txb.u_xgmii.txb_data_s1.0
pin ut_txb_feed_view.u_txb.u_xgmii.txb_data_s1.8
pin ut_txb_feed_view.u_txb.u_xgmii.txb_data_s1.16
pin ut_txb_feed_view.u_txb.u_xgmii.txb_data_s1.24
