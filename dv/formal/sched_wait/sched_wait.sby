# ============================================================================
# sched_wait.sby : scheduler bounded wait, kill, session hold and host grants
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL ut_sched_arb.v ut_sched_bucket.v ut_sched_queue.v ut_sched_snoop.v ut_sched.v ut_sched_wait_fv.sv ut_sched_fv_top.sv --top ut_sched_fv_top
prep -top ut_sched_fv_top

[files]
dv/formal/sched_wait/ut_build.vh
rtl/include/ut_defs.vh
rtl/ut_sched_arb.v
rtl/ut_sched_bucket.v
rtl/ut_sched_queue.v
rtl/ut_sched_snoop.v
rtl/ut_sched.v
dv/formal/sched_wait/ut_sched_wait_fv.sv
dv/formal/sched_wait/ut_sched_fv_top.sv
