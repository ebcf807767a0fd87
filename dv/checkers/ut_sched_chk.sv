// ============================================================================
// ut_sched_chk.sv : scheduler assertions
// ============================================================================

module ut_sched_chk (
    clk,
    rst_n,
    pass_valid_i,
    pass_i,
    txb_ready_i,
    gr_valid_o,
    gr_o,
    rj_valid_o,
    rj_o,
    sc_full,
    sc_rel_ready
);

`include "ut_build.vh"
`include "ut_defs.vh"

  localparam int SPP = UT_SESSIONS / UT_ORDER_PORTS;

  input logic clk;
  input logic rst_n;
  input logic [UT_STRATS-1:0] pass_valid_i;
  input logic [UT_STRATS*ORD_W-1:0] pass_i;
  input logic [UT_ORDER_PORTS-1:0] txb_ready_i;
  input logic [UT_ORDER_PORTS-1:0] gr_valid_o;
  input logic [UT_ORDER_PORTS*GR_W-1:0] gr_o;
  input logic [UT_STRATS-1:0] rj_valid_o;
  input logic [UT_STRATS*RJ_W-1:0] rj_o;
  input logic [UT_STRATS-1:0] sc_full;
  input logic [UT_STRATS-1:0] sc_rel_ready;

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < UT_ORDER_PORTS; p++) begin : g_port
    a_grant_ready_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        gr_valid_o[p] |-> $past(txb_ready_i[p]) && !$past(gr_valid_o[p]));

    a_grant_own_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        gr_valid_o[p] |-> int'(gr_o[p*GR_W+GR_SESSION_LSB+:SESSION_W]) / SPP == p);

    a_grant_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        gr_valid_o[p] |-> gr_o[p*GR_W+GR_KIND_LSB+:2] == KIND_ORDER);
  end

  // one strategy never holds two grants in one cycle
  logic chk_double;
  always_comb begin
    chk_double = 1'b0;
    for (int p = 0; p < UT_ORDER_PORTS; p++) begin
      for (int q = p + 1; q < UT_ORDER_PORTS; q++) begin
        if (gr_valid_o[p] && gr_valid_o[q] &&
            gr_o[p*GR_W+ORD_STRAT_LSB+:STRAT_W] == gr_o[q*GR_W+ORD_STRAT_LSB+:STRAT_W]) begin
          chk_double = 1'b1;
        end
      end
    end
  end

  a_grant_single :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_double);

  // --------------------------------------------------------------------------
  // Refusals and releases
  // --------------------------------------------------------------------------
  for (genvar s = 0; s < UT_STRATS; s++) begin : g_strat
    a_reject_follows_pass :
    assert property (@(posedge clk) disable iff (!rst_n)
        rj_valid_o[s] |-> $past(pass_valid_i[s]) &&
                          rj_o[s*RJ_W+RJ_REASON_LSB+:4] == RJ_QUEUE &&
                          rj_o[s*RJ_W+RJ_SEQ_LSB+:SEQ_W] == $past(pass_i[s*ORD_W+ORD_SEQ_LSB+:SEQ_W]));
  end

  a_release_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (sc_full & ~sc_rel_ready) == '0);

endmodule

module ut_sched_arb_chk #(
    parameter N = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req_i,
    input logic enable_i,
    input logic [N-1:0] grant_o,
    input logic grant_valid_o
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(grant_o) && (grant_valid_o == (grant_o != '0)));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_o & ~req_i) == '0);

  a_grant_when_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid_o == (enable_i && req_i != '0));

endmodule

bind ut_sched ut_sched_chk ut_sched_chk_i (.*);
bind ut_sched_arb ut_sched_arb_chk #(.N(N)) ut_sched_arb_chk_i (.*);
