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
    pass_valid_o,
    pass_o,
    rj_valid_o,
    rj_o
);

`include "ut_build.vh"
`include "ut_defs.vh"

  localparam int SHARE = UT_RISK_SLOTS / UT_STRATS;

  input logic clk;
  input logic rst_n;
  input logic cfg_req_i;
  input logic cfg_ack_o;
  input logic cfg_err_o;
  input logic [CFG_DATA_W-1:0] cfg_rdata_o;
  input logic [UT_STRATS-1:0] pass_valid_o;
  input logic [UT_STRATS*ORD_W-1:0] pass_o;
  input logic [UT_STRATS-1:0] rj_valid_o;
  input logic [UT_STRATS*RJ_W-1:0] rj_o;

  // --------------------------------------------------------------------------
  // Configuration answer
  // --------------------------------------------------------------------------
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack_o |=> !cfg_ack_o);

  a_ack_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack_o |-> $past(cfg_req_i));

  a_err_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_err_o |-> cfg_ack_o);

  a_rdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_ack_o |-> cfg_rdata_o == '0);

  // --------------------------------------------------------------------------
  // Strategy isolation
  // --------------------------------------------------------------------------
  for (genvar s = 0; s < UT_STRATS; s++) begin : g_strat
    a_pass_own_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        pass_valid_o[s] |-> (int'(pass_o[s*ORD_W+ORD_RSLOT_LSB+:RSLOT_W]) / SHARE == s) &&
                            (int'(pass_o[s*ORD_W+ORD_STRAT_LSB+:STRAT_W]) == s));

    a_reject_own_strategy :
    assert property (@(posedge clk) disable iff (!rst_n)
        rj_valid_o[s] |-> int'(rj_o[s*RJ_W+RJ_STRAT_LSB+:STRAT_W]) == s);
  end

endmodule

module ut_risk_gate_chk (
    clk,
    rst_n,
    max_exposure_i,
    rk_order_s0,
    rk_rel_take,
    rk_host_take,
    rk_host_busy_q,
    rk_queue_a,
    rk_qa_ready,
    rk_queue_b,
    rk_qb_ready,
    rk_pass_s2,
    rk_exp_more,
    rk_level_q,
    rk_cap_q,
    host_done_o,
    pass_valid_o,
    rj_valid_o,
    rj_o
);

`include "ut_build.vh"
`include "ut_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [31:0] max_exposure_i;
  input logic rk_order_s0;
  input logic rk_rel_take;
  input logic rk_host_take;
  input logic rk_host_busy_q;
  input logic rk_queue_a;
  input logic rk_qa_ready;
  input logic rk_queue_b;
  input logic rk_qb_ready;
  input logic rk_pass_s2;
  input logic [QTY_W-1:0] rk_exp_more;
  input logic [31:0] rk_level_q;
  input logic [31:0] rk_cap_q;
  input logic host_done_o;
  input logic pass_valid_o;
  input logic rj_valid_o;
  input logic [RJ_W-1:0] rj_o;

  // cycles since reset, so that $past never reaches into reset
  logic [1:0] chk_age_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_age_q <= '0;
    else if (chk_age_q != 2'd3) chk_age_q <= chk_age_q + 1'b1;
  end
  wire chk_settled = (chk_age_q == 2'd3);

  wire chk_verdict = pass_valid_o || (rj_valid_o && rj_o[RJ_REASON_LSB+:4] != RJ_QUEUE);

  // --------------------------------------------------------------------------
  // Pipeline
  // --------------------------------------------------------------------------
  a_one_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({rk_order_s0, rk_rel_take, rk_host_take}));

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_settled |-> chk_verdict == $past(rk_order_s0, 3));

  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pass_valid_o && rj_valid_o && rj_o[RJ_REASON_LSB+:4] != RJ_QUEUE));

  a_host_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) host_done_o |-> rk_host_busy_q);

  // --------------------------------------------------------------------------
  // Reject queues
  // --------------------------------------------------------------------------
  a_queue_a_room :
  assert property (@(posedge clk) disable iff (!rst_n) rk_queue_a |-> rk_qa_ready);

  a_queue_b_room :
  assert property (@(posedge clk) disable iff (!rst_n) rk_queue_b |-> rk_qb_ready);

  // --------------------------------------------------------------------------
  // Limits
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

endmodule

module ut_risk_relq_chk (
    clk,
    rst_n,
    rel_valid_i,
    rq_wr_ready,
    take_i,
    pending_o
);

`include "ut_build.vh"
`include "ut_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [UT_ORDER_PORTS:0] rel_valid_i;
  input logic [UT_ORDER_PORTS:0] rq_wr_ready;
  input logic take_i;
  input logic pending_o;

  a_release_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (rel_valid_i & ~rq_wr_ready) == '0);

  a_take_pending :
  assert property (@(posedge clk) disable iff (!rst_n) take_i |-> pending_o);

endmodule

bind ut_risk ut_risk_chk ut_risk_chk_i (.*);
bind ut_risk_gate ut_risk_gate_chk ut_risk_gate_chk_i (.*);
bind ut_risk_relq ut_risk_relq_chk ut_risk_relq_chk_i (.*);
