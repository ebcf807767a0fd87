# ============================================================================
# arb_order.sby : A/B arbiter delivers in order, at most once, losing none
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 14
cover: mode cover
cover: depth 14

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL ut_ram_1p.v ut_ram_1r1w.v ut_fifo.v ut_arb_ebuf.v ut_arb_feed.v ut_arb_line.v ut_arb.v ut_arb_fv_top.sv --top ut_arb_fv_top
prep -top ut_arb_fv_top

[files]
dv/formal/arb_order/ut_build.vh
rtl/include/ut_defs.vh
rtl/ut_ram_1p.v
rtl/ut_ram_1r1w.v
rtl/ut_fifo.v
rtl/ut_arb_ebuf.v
rtl/ut_arb_feed.v
rtl/ut_arb_line.v
rtl/ut_arb.v
dv/formal/arb_order/ut_arb_fv_top.sv
