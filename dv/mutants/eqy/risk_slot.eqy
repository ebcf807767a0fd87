# ============================================================================
# risk_slot.eqy : mutant M21 against the original risk gate
# ============================================================================
# Run from the mutant copy. @ROOT@ is the repository, filled in by the
# command. Both copies start from the state after reset, with registers that
# have no reset at zero, so the mutant's stage 2 slot starts at all ones.
# The gate is taken as ut_risk_gate_view, which compares pass_o only while
# pass_valid_o is set, as the scheduler reads it.
#
# The slot RAMs are the model in ut_ram_1r1w_cut.v. Its read data is an input
# shared by both copies, and every read and write request is compared as an
# output, masked by its enable. Equal requests on RAMs that start equal give
# equal read data, so the cut is sound and keeps the RAMs out of the proof.
#
# The stage 2 slot, the result slots and valids, the stage 2 order flag and
# the pass and write flags are left unmatched, and the partitions that read
# pass_valid_o or a RAM write enable are amended with its logic. Every
# partition that reads a slot then holds the reset that cleared its valid.

[options]
splitnets on

[gold]
read_slang -I @ROOT@/rtl/include -I @ROOT@/rtl/include/quote --top ut_risk_gate_view @ROOT@/rtl/ut_fifo.v @ROOT@/rtl/ut_rr_pick.v @ROOT@/rtl/ut_risk_relq.v @ROOT@/rtl/ut_risk_slots.v @ROOT@/rtl/ut_risk_gate.v @ROOT@/dv/mutants/eqy/ut_ram_1r1w_cut.v @ROOT@/dv/mutants/eqy/ut_risk_gate_view.sv
prep -flatten -nordff -top ut_risk_gate_view
expose -input w:*.cut_rdata
expose w:*.cut_re w:*.cut_raddr w:*.cut_we w:*.cut_waddr w:*.cut_wdata
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_risk_gate_view
setundef -zero -init

[gate]
read_slang -I rtl/include -I rtl/include/quote --top ut_risk_gate_view rtl/ut_fifo.v rtl/ut_rr_pick.v rtl/ut_risk_relq.v rtl/ut_risk_slots.v rtl/ut_risk_gate.v @ROOT@/dv/mutants/eqy/ut_ram_1r1w_cut.v @ROOT@/dv/mutants/eqy/ut_risk_gate_view.sv
prep -flatten -nordff -top ut_risk_gate_view
expose -input w:*.cut_rdata
expose w:*.cut_re w:*.cut_raddr w:*.cut_we w:*.cut_waddr w:*.cut_wdata
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 10 -n 3 -zinit -w ut_risk_gate_view
setundef -zero -init

[match *]
gold-nomatch *rk_slot_s2*
gate-nomatch *rk_slot_s2*
gold-nomatch *rk_res_slot_q*
gate-nomatch *rk_res_slot_q*
gold-nomatch *rk_res_valid_q*
gate-nomatch *rk_res_valid_q*
gold-nomatch *rk_order_s2*
gate-nomatch *rk_order_s2*
gold-nomatch *rk_pass_s2*
gate-nomatch *rk_pass_s2*
gold-nomatch *rk_owrite_s2*
gate-nomatch *rk_owrite_s2*
gold-nomatch *view_pass*
gate-nomatch *view_pass*
gold-nomatch u_gate.pass_o*
gate-nomatch u_gate.pass_o*

[partition *]
amend pass_valid_o
amend *.cut_we

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
xprop off
engine abc pdr
