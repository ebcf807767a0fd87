// ============================================================================
// ut_risk_chk.sv : risk gate assertions
// ============================================================================

module ut_risk_chk (
    clk,
    rst_n,
    cfg_req_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    rel_valid_i,
    rel_i,
    rel_ready_o,
    pass_valid_o,
    pass_o,
    rj_valid_o,
    rj_o
);

`include "ut_build.vh"
`include "ut_defs.vh"

  localparam int SHARE = UT_RISK_SLOTS / UT_STRATS;
  localparam int RJ_LANES = UT_FEEDS;
  localparam int O = UT_ORDER_PORTS;

  input logic clk;
  input logic rst_n;
  input logic cfg_req_i;
  input logic cfg_ack_o;
  input logic cfg_err_o;
  input logic [CFG_DATA_W-1:0] cfg_rdata_o;
  input logic [O:0] rel_valid_i;
  input logic [(O+1)*REL_W-1:0] rel_i;
  input logic rel_ready_o;
  input logic [UT_STRATS-1:0] pass_valid_o;
  input logic [UT_STRATS*ORD_W-1:0] pass_o;
  input logic [UT_STRATS*RJ_LANES-1:0] rj_valid_o;
  input logic [UT_STRATS*RJ_LANES*RJ_W-1:0] rj_o;

  // --------------------------------------------------------------------------
  // Configuration answer
  // --------------------------------------------------------------------------
  a_ack_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack_o |-> $past(cfg_req_i));

  // --------------------------------------------------------------------------
  // Scheduler release lane: held until taken
  // --------------------------------------------------------------------------
  a_sched_rel_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid_i[O] && !rel_ready_o |=> rel_valid_i[O] && $stable(rel_i[O*REL_W+:REL_W]));

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rel_ready_o);

  // --------------------------------------------------------------------------
  // Strategy isolation
  // --------------------------------------------------------------------------
  for (genvar s = 0; s < UT_STRATS; s++) begin : g_strat
    a_pass_own_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        pass_valid_o[s] |-> (int'(pass_o[s*ORD_W+ORD_RSLOT_LSB+:RSLOT_W]) / SHARE == s) &&
                            (int'(pass_o[s*ORD_W+ORD_STRAT_LSB+:STRAT_W]) == s));

    for (genvar k = 0; k < RJ_LANES; k++) begin : g_lane
      a_reject_own_strategy :
      assert property (@(posedge clk) disable iff (!rst_n)
          rj_valid_o[k*UT_STRATS+s] |->
          int'(rj_o[(k*UT_STRATS+s)*RJ_W+RJ_STRAT_LSB+:STRAT_W]) == s);
    end
  end

endmodule

module ut_risk_gate_chk (
    clk,
    rst_n,
    max_exposure_i,
    sq_credit_i,
    rk_order_s0,
    rk_early_rj_s0,
    rk_host_take,
    rk_rel_take,
    rk_host_busy_q,
    rk_pass_s2,
    rk_reason_s2,
    rk_ord_now_s2,
    rk_exp_more,
    rk_level_q,
    rk_cap_q,
    rk_credit_q,
    rk_res_valid_q,
    rk_res_slot_q,
    host_done_o,
    pass_valid_o,
    pass_o,
    rj_valid_o
);

`include "ut_build.vh"
`include "ut_defs.vh"

  localparam int SHARE = UT_RISK_SLOTS / UT_STRATS;
  localparam int SLOT_W = $clog2(SHARE);
  localparam int RJ_LANES = UT_FEEDS;

  input logic clk;
  input logic rst_n;
  input logic [31:0] max_exposure_i;
  input logic sq_credit_i;
  input logic rk_order_s0;
  input logic rk_early_rj_s0;
  input logic rk_host_take;
  input logic rk_rel_take;
  input logic rk_host_busy_q;
  input logic rk_pass_s2;
  input logic [3:0] rk_reason_s2;
  input logic [ORD_W-1:0] rk_ord_now_s2;
  input logic [QTY_W-1:0] rk_exp_more;
  input logic [31:0] rk_level_q;
  input logic [31:0] rk_cap_q;
  input logic [2:0] rk_credit_q;
  input logic [3:0] rk_res_valid_q;
  input logic [4*SLOT_W-1:0] rk_res_slot_q;
  input logic host_done_o;
  input logic pass_valid_o;
  input logic [ORD_W-1:0] pass_o;
  input logic [RJ_LANES-1:0] rj_valid_o;

  // cycles since reset, so that $past never reaches into reset
  logic [1:0] chk_age_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_age_q <= '0;
    else if (chk_age_q != 2'd3) chk_age_q <= chk_age_q + 1'b1;
  end
  wire chk_settled = (chk_age_q == 2'd3);

  // --------------------------------------------------------------------------
  // Pipeline
  // --------------------------------------------------------------------------
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_settled |-> (pass_valid_o || rj_valid_o[0]) == $past(rk_order_s0, 3));

  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) !(pass_valid_o && rj_valid_o[0]));

  if (RJ_LANES > 1) begin : g_early
    a_early_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_settled |-> rj_valid_o[RJ_LANES-1] == $past(rk_early_rj_s0, 3));
  end

  a_one_maint :
  assert property (@(posedge clk) disable iff (!rst_n) !(rk_host_take && rk_rel_take));

  a_host_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) host_done_o |-> rk_host_busy_q);

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rk_res_valid_q[0] && rk_res_valid_q[1] &&
        rk_res_slot_q[0+:SLOT_W] == rk_res_slot_q[SLOT_W+:SLOT_W]));

  // --------------------------------------------------------------------------
  // Limits, credits and verdicts
  // --------------------------------------------------------------------------
  a_exposure_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rk_pass_s2 |-> rk_exp_more <= max_exposure_i);

  a_bucket_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_settled && pass_valid_o |-> $past(rk_level_q) >= 32'h0001_0000);

  a_bucket_capped :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_settled |-> rk_level_q <= $past(rk_cap_q));

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) rk_credit_q <= 3'd4);

  a_credit_for_pass :
  assert property (@(posedge clk) disable iff (!rst_n) rk_pass_s2 |-> rk_credit_q != 3'd0);

  a_credit_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_credit_i |-> rk_credit_q != 3'd4 || rk_pass_s2);

  a_bad_frame_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rk_ord_now_s2[ORD_VD_KNOWN] && rk_ord_now_s2[ORD_VD_BAD] |-> !rk_pass_s2);

  a_bad_reason_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rk_ord_now_s2[ORD_VD_KNOWN] && rk_ord_now_s2[ORD_VD_BAD] |-> rk_reason_s2 == RJ_FRAME_BAD);

  a_pass_not_bad :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid_o |-> !(pass_o[ORD_VD_KNOWN] && pass_o[ORD_VD_BAD]) &&
                       !(pass_o[ORD_LEG_DEP] && pass_o[ORD_LEG_KNOWN] && pass_o[ORD_LEG_BAD]));

endmodule

module ut_risk_relq_chk (
    clk,
    rst_n,
    txb_valid_i,
    rq_wr_ready,
    host_take_o,
    rel_valid_o
);

`include "ut_build.vh"
`include "ut_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [UT_ORDER_PORTS-1:0] txb_valid_i;
  input logic [UT_ORDER_PORTS-1:0] rq_wr_ready;
  input logic host_take_o;
  input logic rel_valid_o;

  a_release_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (txb_valid_i & ~rq_wr_ready) == '0);

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_take_o && rel_valid_o));

endmodule

bind ut_risk ut_risk_chk ut_risk_chk_i (.*);
bind ut_risk_gate ut_risk_gate_chk ut_risk_gate_chk_i (.*);
bind ut_risk_relq ut_risk_relq_chk ut_risk_relq_chk_i (.*);
