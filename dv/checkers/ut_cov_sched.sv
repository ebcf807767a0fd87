// ============================================================================
// ut_cov_sched.sv : scheduler state cover points
// ============================================================================

module ut_cov_sched (
    clk,
    rst_n,
    sc_cand_ok,
    sc_cand_session,
    share_ok,
    sess_ok,
    sess_hold_i,
    kill_i,
    arb_decided,
    sc_charge_q,
    sc_quarters_d
);

`include "ut_build.vh"
`include "ut_defs.vh"

  localparam int N = UT_STRATS;

  input logic clk;
  input logic rst_n;
  input logic [N-1:0] sc_cand_ok;
  input logic [N*SESSION_W-1:0] sc_cand_session;
  input logic [N-1:0] share_ok;
  input logic [UT_SESSIONS-1:0] sess_ok;
  input logic [UT_SESSIONS-1:0] sess_hold_i;
  input logic [N-1:0] kill_i;
  input logic [UT_ORDER_PORTS-1:0] arb_decided;
  input logic [N*3-1:0] sc_charge_q;
  input logic [N*3-1:0] sc_quarters_d;

  // --------------------------------------------------------------------------
  // Candidates that wait
  // --------------------------------------------------------------------------
  logic cov_throttle_empty;
  logic cov_share_empty;
  logic cov_held;
  logic cov_killed;

  always_comb begin
    cov_throttle_empty = 1'b0;
    cov_share_empty = 1'b0;
    cov_held = 1'b0;
    cov_killed = 1'b0;
    for (int strat = 0; strat < N; strat++) begin
      if (sc_cand_ok[strat]) begin
        if (!sess_ok[sc_cand_session[strat*SESSION_W+:SESSION_W]]) cov_throttle_empty = 1'b1;
        if (sess_hold_i[sc_cand_session[strat*SESSION_W+:SESSION_W]]) cov_held = 1'b1;
        if (!share_ok[strat]) cov_share_empty = 1'b1;
      end
      if (kill_i[strat]) cov_killed = 1'b1;
    end
  end

  // a quantum that moved since the decision whose credit is taken now
  wire cov_weight_moved = (arb_decided != '0) && (sc_charge_q != sc_quarters_d);

  // --------------------------------------------------------------------------
  // Cover groups
  // --------------------------------------------------------------------------
  covergroup cg_sched_state @(posedge clk);
    cp_throttle_empty: coverpoint cov_throttle_empty iff (rst_n) {bins waits = {1'b1};}
    cp_share_empty: coverpoint cov_share_empty iff (rst_n) {bins waits = {1'b1};}
    cp_session_hold: coverpoint cov_held iff (rst_n) {bins waits = {1'b1};}
    cp_kill: coverpoint cov_killed iff (rst_n) {bins killed = {1'b1};}
    cp_weight_moved: coverpoint cov_weight_moved iff (rst_n) {bins pending = {1'b1};}
  endgroup

  cg_sched_state cov_sched_state = new;

endmodule

module ut_cov_sched_arb #(
    parameter N = 8
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req_i,
    input logic         host_valid_i,
    input logic         host_grant_o,
    input logic         decided_o,
    input logic [  1:0] extra_o
);

  // The group is sampled with arguments from the block below. A group that
  // names module signals itself reads them from one instance only, in the
  // present simulator release, whatever instance it belongs to.
  covergroup cg_sched_arb with function sample (
      logic decided, logic [1:0] extra, logic contended, logic alone, logic grant
  );
    // extra rounds mean that the winner held less than a frame of credit
    cp_deficit: coverpoint extra iff (decided) {
      bins full_frame = {2'd0};
      bins one_round = {2'd1};
      bins two_rounds = {2'd2};
      bins three_rounds = {2'd3};
    }
    cp_host: coverpoint grant iff (contended) {
      bins contended_grant = {1'b1};
      bins contended_wait = {1'b0};
    }
    cp_host_alone: coverpoint grant iff (alone) {bins grant = {1'b1};}
  endgroup

  cg_sched_arb cov_sched_arb = new;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cov_sched_arb.sample(decided_o, extra_o, host_valid_i && req_i != '0,
                           host_valid_i && req_i == '0, host_grant_o);
    end
  end

endmodule

bind ut_sched ut_cov_sched ut_cov_sched_i (.*);
bind ut_sched_arb ut_cov_sched_arb #(.N(N)) ut_cov_sched_arb_i (.*);
