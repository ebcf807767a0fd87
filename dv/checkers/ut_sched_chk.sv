// ============================================================================
// ut_sched_chk.sv : scheduler assertions
// ============================================================================

module ut_sched_chk (
    clk,
    rst_n,
    pass_valid_i,
    sess_hold_i,
    txb_ready_i,
    host_on_session_i,
    gr_valid_o,
    gr_o,
    arb_grant_valid,
    arb_host_grant,
    sess_grant_o,
    rj_valid_o,
    rj_o,
    rel_valid_o,
    rel_o,
    rel_ready_i,
    sq_credit_o,
    sc_short
);

`include "ut_build.vh"
`include "ut_defs.vh"

  localparam int SPP = UT_SESSIONS / UT_ORDER_PORTS;
  localparam int QUEUE_DEPTH = 4;

  input logic clk;
  input logic rst_n;
  input logic [UT_STRATS-1:0] pass_valid_i;
  input logic [UT_SESSIONS-1:0] sess_hold_i;
  input logic [UT_ORDER_PORTS-1:0] txb_ready_i;
  input logic [UT_ORDER_PORTS-1:0] host_on_session_i;
  input logic [UT_ORDER_PORTS-1:0] gr_valid_o;
  input logic [UT_ORDER_PORTS*GR_W-1:0] gr_o;
  input logic [UT_ORDER_PORTS-1:0] arb_grant_valid;
  input logic [UT_ORDER_PORTS-1:0] arb_host_grant;
  input logic [UT_SESSIONS-1:0] sess_grant_o;
  input logic [UT_STRATS-1:0] rj_valid_o;
  input logic [UT_STRATS*RJ_W-1:0] rj_o;
  input logic rel_valid_o;
  input logic [REL_W-1:0] rel_o;
  input logic rel_ready_i;
  input logic [UT_STRATS-1:0] sq_credit_o;
  input logic [UT_STRATS-1:0] sc_short;

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------
  logic [UT_SESSIONS-1:0] chk_hold_q;

  always_ff @(posedge clk) chk_hold_q <= sess_hold_i;

  // grants loaded in the last cycle, and those that count on their session
  logic [UT_ORDER_PORTS-1:0] gr_new_q;
  logic [UT_ORDER_PORTS-1:0] gr_on_session_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gr_new_q        <= '0;
      gr_on_session_q <= '0;
    end else begin
      gr_new_q        <= arb_grant_valid | arb_host_grant;
      gr_on_session_q <= arb_grant_valid | (arb_host_grant & host_on_session_i);
    end
  end

  // session grant flop against the grant registers
  logic [UT_SESSIONS-1:0] chk_sess_grant;

  always_comb begin
    chk_sess_grant = '0;
    for (int p = 0; p < UT_ORDER_PORTS; p++) begin
      for (int k = 0; k < UT_SESSIONS; k++) begin
        if (gr_new_q[p] && gr_on_session_q[p] &&
            int'(gr_o[p*GR_W+GR_SESSION_LSB+:SESSION_W]) == k) begin
          chk_sess_grant[k] = 1'b1;
        end
      end
    end
  end

  a_sess_grant_registered :
  assert property (@(posedge clk) disable iff (!rst_n) sess_grant_o == chk_sess_grant);

  for (genvar p = 0; p < UT_ORDER_PORTS; p++) begin : g_port
    wire [SESSION_W-1:0] chk_session = gr_o[p*GR_W+GR_SESSION_LSB+:SESSION_W];
    wire [1:0] chk_kind = gr_o[p*GR_W+GR_KIND_LSB+:2];
    logic chk_was_held;

    always_comb begin
      chk_was_held = 1'b0;
      for (int k = 0; k < UT_SESSIONS; k++) begin
        if (int'(chk_session) == k) chk_was_held = chk_hold_q[k];
      end
    end

    // a host frame off any session carries no session number
    a_grant_own_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        gr_new_q[p] && gr_on_session_q[p] |-> int'(chk_session) / SPP == p);

    a_grant_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        gr_valid_o[p] |-> chk_kind == KIND_ORDER || chk_kind == KIND_HOST || chk_kind == KIND_RETX);

    a_grant_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        gr_valid_o[p] && !txb_ready_i[p] |=> gr_valid_o[p]);

    // previous grant fields, kept by hand because $stable on these slices
    // compared against the wrong cycle in Verilator
    logic [SESSION_W+1:0] chk_fields_q;
    logic [SEQ_W-1:0] chk_seq_q;
    logic chk_waiting_q;

    always_ff @(posedge clk) begin
      chk_fields_q  <= {chk_kind, chk_session};
      chk_seq_q     <= gr_o[p*GR_W+GR_ORD_LSB+ORD_SEQ_LSB+:SEQ_W];
      chk_waiting_q <= gr_valid_o[p] && !txb_ready_i[p];
    end

    a_grant_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_waiting_q |-> {chk_kind, chk_session} == chk_fields_q &&
                          gr_o[p*GR_W+GR_ORD_LSB+ORD_SEQ_LSB+:SEQ_W] == chk_seq_q);

    a_grant_one_at_a_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        gr_new_q[p] |-> !$past(gr_valid_o[p]) && $past(txb_ready_i[p]));

    a_grant_not_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        gr_new_q[p] && gr_on_session_q[p] |-> !chk_was_held);
  end

  // one strategy never holds two new grants in one cycle
  logic chk_double;
  always_comb begin
    chk_double = 1'b0;
    for (int p = 0; p < UT_ORDER_PORTS; p++) begin
      for (int q = p + 1; q < UT_ORDER_PORTS; q++) begin
        if (gr_new_q[p] && gr_new_q[q] &&
            gr_o[p*GR_W+GR_KIND_LSB+:2] == KIND_ORDER && gr_o[q*GR_W+GR_KIND_LSB+:2] == KIND_ORDER &&
            gr_o[p*GR_W+ORD_STRAT_LSB+:STRAT_W] == gr_o[q*GR_W+ORD_STRAT_LSB+:STRAT_W]) begin
          chk_double = 1'b1;
        end
      end
    end
  end

  a_grant_single :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_double);

  // the credit of every winner covers its frame
  a_credit_covers_frame :
  assert property (@(posedge clk) disable iff (!rst_n) sc_short == '0);

  // --------------------------------------------------------------------------
  // Releases and rejects
  // --------------------------------------------------------------------------
  a_release_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid_o && !rel_ready_i |=> rel_valid_o && $stable(rel_o));

  for (genvar s = 0; s < UT_STRATS; s++) begin : g_strat
    wire [3:0] chk_reason = rj_o[s*RJ_W+RJ_REASON_LSB+:4];

    a_reject_after_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        rj_valid_o[s] |-> $past(rel_valid_o && rel_ready_i) &&
                          $past(rel_o[REL_STRAT_LSB+:STRAT_W]) == rj_o[s*RJ_W+RJ_STRAT_LSB+:STRAT_W]);

    a_reject_reason :
    assert property (@(posedge clk) disable iff (!rst_n)
        rj_valid_o[s] |-> chk_reason == RJ_KILL || chk_reason == RJ_TTL || chk_reason == RJ_FRAME_BAD);

    // The risk gate sends an order only against a credit, so the orders held
    // for a strategy never pass the queue depth.
    int chk_held;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chk_held <= 0;
      end else begin
        chk_held <= chk_held + int'(pass_valid_i[s]) - int'(sq_credit_o[s]);
      end
    end

    a_credit_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) chk_held >= 0 && chk_held <= QUEUE_DEPTH);
  end

endmodule

module ut_sched_queue_chk (
    input logic clk,
    input logic rst_n,
    input logic arrive_valid_i,
    input logic grant_i,
    input logic release_i,
    input logic q_empty,
    input logic q_pop,
    input logic head_drop_o,
    input logic [2:0] q_count_q
);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrive_valid_i && !(q_empty && grant_i) |-> q_count_q < 3'd4 || q_pop);

  a_release_of_drop :
  assert property (@(posedge clk) disable iff (!rst_n) release_i |-> head_drop_o && !grant_i);

  a_grant_not_drop :
  assert property (@(posedge clk) disable iff (!rst_n) grant_i |-> !head_drop_o);

endmodule

module ut_sched_arb_chk #(
    parameter N = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req_i,
    input logic enable_i,
    input logic [N-1:0] grant_o,
    input logic grant_valid_o,
    input logic host_grant_o
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(grant_o) && (grant_valid_o == (grant_o != '0)));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_o & ~req_i) == '0);

  a_grant_when_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_valid_o || host_grant_o) |-> enable_i);

  a_grant_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && req_i != '0 |-> grant_valid_o || host_grant_o);

  a_grant_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_valid_o && host_grant_o));

endmodule

bind ut_sched ut_sched_chk ut_sched_chk_i (.*);
bind ut_sched_queue ut_sched_queue_chk ut_sched_queue_chk_i (.*);
bind ut_sched_arb ut_sched_arb_chk #(.N(N)) ut_sched_arb_chk_i (.*);
