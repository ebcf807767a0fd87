# ============================================================================
# txb_host.sby : mutant M66 against the original transmit unit
# ============================================================================
# Run from the mutant copy. @ROOT@ is the repository, filled in by the
# command. Each task is run with PORT 0, a feed port, and with PORT 2, the
# first order port of the quote build. Both copies start from the state after
# reset, with registers that have no reset at zero, and reset is left free.
#
# The parse registers of the host buffer (txb_host_patch_ip, txb_host_tcp and
# txb_host_payload_len) differ only while its ready is low, and ut_txb reads
# them only at a host take. The take tasks prove on the original that every
# host take finds the buffer ready. On a feed port the take needs ready. On
# an order port it needs a host grant, and a grant of host or retransmit
# kind is assumed to come only while host_req_o is high, which is assertion
# a_host_grant_requested of the transmit checker, checked in every top-level
# test where the scheduler drives the grants. PDR finds the invariant.
#
# The miter tasks compare both copies by k-induction at depth 2, with every
# register except the parse registers exposed and compared, and with the
# take property of the original assumed. Three invariants are asserted in
# each copy: the stream ready is the inverse of full, ready implies full, and
# while ready each parse register equals the parse of the buffer.
#
# The template RAM (ut_ram_1p_cut.v) and the late fail payload RAM
# (ut_ram_1r1w_cut.v) are cut. Their read data is an input shared by both
# copies and their requests are compared, masked by their enables, which is
# sound because both RAMs start equal. Eqy is not used because each of its
# partitions cuts the design at matched signals, which separates the take
# from the buffer ready and the sequencer state that the proof needs, and it
# takes no assumption on the grant input.

[tasks]
take_feed   take
take_order  take
miter_feed  miter
miter_order miter

[options]
mode prove
miter: depth 2

[engines]
take: abc pdr
miter: smtbmc bitwuzla

[script]
take_feed: read_slang -D FV_TAKE_ASSERT -G PORT=0 -I gold/include -I gold/include/quote --top ut_txb gold/ut_crc32.v gold/ut_csum.v gold/ut_txb_host.v gold/ut_txb_patch.v gold/ut_txb_session.v gold/ut_txb_vd.v gold/ut_txb_xgmii.v gold/ut_txb.v ut_ram_1p_cut.v ut_ram_1r1w_cut.v ut_txb_host_fv.sv
take_order: read_slang -D FV_TAKE_ASSERT -G PORT=2 -I gold/include -I gold/include/quote --top ut_txb gold/ut_crc32.v gold/ut_csum.v gold/ut_txb_host.v gold/ut_txb_patch.v gold/ut_txb_session.v gold/ut_txb_vd.v gold/ut_txb_xgmii.v gold/ut_txb.v ut_ram_1p_cut.v ut_ram_1r1w_cut.v ut_txb_host_fv.sv
miter_feed: read_slang -D FV_PARSE -D FV_TAKE_ASSUME -G PORT=0 -I gold/include -I gold/include/quote --top ut_txb gold/ut_crc32.v gold/ut_csum.v gold/ut_txb_host.v gold/ut_txb_patch.v gold/ut_txb_session.v gold/ut_txb_vd.v gold/ut_txb_xgmii.v gold/ut_txb.v ut_ram_1p_cut.v ut_ram_1r1w_cut.v ut_txb_host_fv.sv
miter_order: read_slang -D FV_PARSE -D FV_TAKE_ASSUME -G PORT=2 -I gold/include -I gold/include/quote --top ut_txb gold/ut_crc32.v gold/ut_csum.v gold/ut_txb_host.v gold/ut_txb_patch.v gold/ut_txb_session.v gold/ut_txb_vd.v gold/ut_txb_xgmii.v gold/ut_txb.v ut_ram_1p_cut.v ut_ram_1r1w_cut.v ut_txb_host_fv.sv
prep -flatten -top ut_txb
chformal -lower
memory_map
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_txb
setundef -zero -init
expose -input w:*.cut_rdata
miter: expose w:*.cut_* w:*.cut_rdata %d
miter: expose -dff w:* w:txb_host_patch_ip w:txb_host_tcp w:txb_host_payload_len %u %u %d
miter: rename ut_txb gold
miter: design -stash gold

miter_feed: read_slang -D FV_PARSE -G PORT=0 -I gate/include -I gate/include/quote --top ut_txb gate/ut_crc32.v gate/ut_csum.v gate/ut_txb_host.v gate/ut_txb_patch.v gate/ut_txb_session.v gate/ut_txb_vd.v gate/ut_txb_xgmii.v gate/ut_txb.v ut_ram_1p_cut.v ut_ram_1r1w_cut.v ut_txb_host_fv.sv
miter_order: read_slang -D FV_PARSE -G PORT=2 -I gate/include -I gate/include/quote --top ut_txb gate/ut_crc32.v gate/ut_csum.v gate/ut_txb_host.v gate/ut_txb_patch.v gate/ut_txb_session.v gate/ut_txb_vd.v gate/ut_txb_xgmii.v gate/ut_txb.v ut_ram_1p_cut.v ut_ram_1r1w_cut.v ut_txb_host_fv.sv
miter: prep -flatten -top ut_txb
miter: chformal -lower
miter: memory_map
miter: opt_clean -purge
miter: sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_txb
miter: setundef -zero -init
miter: expose -input w:*.cut_rdata
miter: expose w:*.cut_* w:*.cut_rdata %d
miter: expose -dff w:* w:txb_host_patch_ip w:txb_host_tcp w:txb_host_payload_len %u %u %d
miter: rename ut_txb gate
miter: design -stash gate

miter: design -copy-from gold -as gold gold
miter: design -copy-from gate -as gate gate
miter: miter -equiv -flatten -make_assert gold gate miter
miter: hierarchy -top miter

[files]
gold/ut_crc32.v       @ROOT@/rtl/ut_crc32.v
gold/ut_csum.v        @ROOT@/rtl/ut_csum.v
gold/ut_txb_host.v    @ROOT@/rtl/ut_txb_host.v
gold/ut_txb_patch.v   @ROOT@/rtl/ut_txb_patch.v
gold/ut_txb_session.v @ROOT@/rtl/ut_txb_session.v
gold/ut_txb_vd.v      @ROOT@/rtl/ut_txb_vd.v
gold/ut_txb_xgmii.v   @ROOT@/rtl/ut_txb_xgmii.v
gold/ut_txb.v         @ROOT@/rtl/ut_txb.v
gold/include          @ROOT@/rtl/include
miter: gate/ut_crc32.v       rtl/ut_crc32.v
miter: gate/ut_csum.v        rtl/ut_csum.v
miter: gate/ut_txb_host.v    rtl/ut_txb_host.v
miter: gate/ut_txb_patch.v   rtl/ut_txb_patch.v
miter: gate/ut_txb_session.v rtl/ut_txb_session.v
miter: gate/ut_txb_vd.v      rtl/ut_txb_vd.v
miter: gate/ut_txb_xgmii.v   rtl/ut_txb_xgmii.v
miter: gate/ut_txb.v         rtl/ut_txb.v
miter: gate/include          rtl/include
@ROOT@/dv/mutants/eqy/ut_ram_1p_cut.v
@ROOT@/dv/mutants/eqy/ut_ram_1r1w_cut.v
@ROOT@/dv/mutants/eqy/ut_txb_host_fv.sv
