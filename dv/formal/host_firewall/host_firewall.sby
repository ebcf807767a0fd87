# ============================================================================
# host_firewall.sby : strategy writes never reach another strategy
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 21
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL ut_ram_1p.v ut_ram_1r1w.v ut_fifo.v ut_host_axil.v ut_host_cmd.v ut_host_cnt.v ut_host_evt.v ut_host_evt_park.v ut_host_evt_regs.v ut_host_evt_stage.v ut_host_evt_stamp.v ut_host_limits.v ut_host_regs.v ut_host.v ut_rr_pick.v ut_host_fv_top.sv --top ut_host_fv_top
prep -top ut_host_fv_top

[files]
dv/formal/host_firewall/ut_build.vh
rtl/include/ut_defs.vh
rtl/include/ut_host_decode.vh
rtl/ut_ram_1p.v
rtl/ut_ram_1r1w.v
rtl/ut_fifo.v
rtl/ut_host_axil.v
rtl/ut_host_cmd.v
rtl/ut_host_cnt.v
rtl/ut_host_evt.v
rtl/ut_host_evt_park.v
rtl/ut_host_evt_regs.v
rtl/ut_host_evt_stage.v
rtl/ut_host_evt_stamp.v
rtl/ut_host_limits.v
rtl/ut_host_regs.v
rtl/ut_host.v
rtl/ut_rr_pick.v
dv/formal/host_firewall/ut_host_fv_top.sv
