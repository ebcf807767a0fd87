# ============================================================================
# txb_session.sby : session reservation and rollback in ut_txb
# ============================================================================

[tasks]
prove    full
cover    full
prove_ci small

[options]
prove: mode prove
prove_ci: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
prove_ci: abc pdr
cover: smtbmc yices

[script]
full: read_slang -D FORMAL ut_ram_1p.v ut_ram_1r1w.v ut_crc32.v ut_csum.v ut_txb_host.v ut_txb_patch.v ut_txb_session.v ut_txb_vd.v ut_txb_xgmii.v ut_txb.v ut_txb_session_fv.sv ut_txb_fv_top.sv --top ut_txb_fv_top
small: read_slang -D FORMAL -D FV_TWO_SESSIONS ut_ram_1p.v ut_ram_1r1w.v ut_crc32.v ut_csum.v ut_txb_host.v ut_txb_patch.v ut_txb_session.v ut_txb_vd.v ut_txb_xgmii.v ut_txb.v ut_txb_session_fv.sv ut_txb_fv_top.sv --top ut_txb_fv_top
prep -top ut_txb_fv_top

[files]
# The CI task keeps two templates, because the template RAM of the quote
# build alone is 131,072 bits once mapped to flops for PDR.
full: rtl/include/quote/ut_build.vh
small: dv/formal/txb_session/ut_build.vh
rtl/include/ut_defs.vh
rtl/ut_ram_1p.v
rtl/ut_ram_1r1w.v
rtl/ut_crc32.v
rtl/ut_csum.v
rtl/ut_txb_host.v
rtl/ut_txb_patch.v
rtl/ut_txb_session.v
rtl/ut_txb_vd.v
rtl/ut_txb_xgmii.v
rtl/ut_txb.v
dv/formal/txb_session/ut_txb_session_fv.sv
dv/formal/txb_session/ut_txb_fv_top.sv
