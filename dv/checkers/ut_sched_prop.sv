// ============================================================================
// ut_sched_prop.sv : bounded wait, kill, session hold and host grant assertions
// ============================================================================

module ut_sched_prop #(
    parameter N = 2,
    parameter O = 1
) (
    clk,
    rst_n,
    sc_req,
    arb_grant,
    arb_grant_valid,
    arb_host_grant,
    sc_granted,
    sc_release,
    pass_valid_i,
    kill_i,
    sess_hold_i,
    sc_winner_session,
    host_on_session_i,
    host_session_i,
    weight_i,
    session_i,
    host_req_i,
    host_retx_i,
    txb_ready_i,
    gr_valid_o,
    gr_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // Four visits bring the lightest weight to a frame of credit, the rotating
  // pointer passes every other bidder once per visit, and the host takes one
  // grant in four. The formal proof gives exactly 6 for two strategies.
  localparam ORDER_GRANTS = 4 * (N - 1);
  localparam WAIT_GRANTS = ORDER_GRANTS + (ORDER_GRANTS + 2) / 3;
  localparam WAIT_W = 8;

  input logic clk;
  input logic rst_n;
  input logic [O*N-1:0] sc_req;
  input logic [O*N-1:0] arb_grant;
  input logic [O-1:0] arb_grant_valid;
  input logic [O-1:0] arb_host_grant;
  input logic [N-1:0] sc_granted;
  input logic [N-1:0] sc_release;
  input logic [N-1:0] pass_valid_i;
  input logic [N-1:0] kill_i;
  input logic [UT_SESSIONS-1:0] sess_hold_i;
  input logic [O*SESSION_W-1:0] sc_winner_session;
  input logic [O-1:0] host_on_session_i;
  input logic [O*SESSION_W-1:0] host_session_i;
  input logic [N*3-1:0] weight_i;
  input logic [N*SESSION_W-1:0] session_i;
  input logic [O-1:0] host_req_i;
  input logic [O-1:0] host_retx_i;
  input logic [O-1:0] txb_ready_i;
  input logic [O-1:0] gr_valid_o;
  input logic [O*GR_W-1:0] gr_o;

  // --------------------------------------------------------------------------
  // Bounded wait
  // --------------------------------------------------------------------------
  // The count restarts when a weight or the session map changes, because a
  // strategy moved to another port while its orders wait here gains no
  // credit here.
  logic [N*3-1:0] prop_weight_q;
  logic [N*SESSION_W-1:0] prop_session_q;

  always_ff @(posedge clk) begin
    prop_weight_q  <= weight_i;
    prop_session_q <= session_i;
  end

  wire prop_config_moved = (weight_i != prop_weight_q) || (session_i != prop_session_q);

  genvar p;
  genvar s;
  generate
    for (p = 0; p < O; p = p + 1) begin : g_port
      wire port_grant = arb_grant_valid[p] || arb_host_grant[p];

      a_grant_not_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          arb_grant_valid[p] |-> !sess_hold_i[sc_winner_session[p*SESSION_W+:SESSION_W]]);

      a_host_not_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          arb_host_grant[p] && host_on_session_i[p] |->
          !sess_hold_i[host_session_i[p*SESSION_W+:SESSION_W]]);

      for (s = 0; s < N; s = s + 1) begin : g_strat
        logic [WAIT_W-1:0] wait_q;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            wait_q <= '0;
          end else if (!sc_req[p*N+s] || arb_grant[p*N+s] || prop_config_moved) begin
            wait_q <= '0;
          end else if (port_grant && (wait_q != '1)) begin
            wait_q <= wait_q + 1'b1;
          end
        end

        a_bounded_wait :
        assert property (@(posedge clk) disable iff (!rst_n)
            sc_req[p*N+s] && port_grant && !arb_grant[p*N+s] |-> wait_q < WAIT_GRANTS);
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Host grants asked for
  // --------------------------------------------------------------------------
  // A host or retransmit grant is decided only while the port asks with no
  // grant pending, and then waits unchanged until taken.
  generate
    for (p = 0; p < O; p = p + 1) begin : g_host
      wire [1:0] kind = gr_o[p*GR_W+GR_KIND_LSB+:2];
      wire [SESSION_W-1:0] session = gr_o[p*GR_W+GR_SESSION_LSB+:SESSION_W];

      // Each $past takes the ports themselves, because Verilator 5.052 gave a
      // stale $past of a net declared in this scope right after a reset.
      a_host_grant_asked :
      assert property (@(posedge clk) disable iff (!rst_n)
          gr_valid_o[p] && (kind != KIND_ORDER) |->
          ($past(gr_valid_o[p] && !txb_ready_i[p]) &&
           $stable(gr_o[p*GR_W+GR_KIND_LSB+:2]) &&
           $stable(gr_o[p*GR_W+GR_SESSION_LSB+:SESSION_W])) ||
          ($past(!gr_valid_o[p] && txb_ready_i[p] && host_req_i[p]) &&
           (kind == $past(host_retx_i[p] ? KIND_RETX : KIND_HOST)) &&
           (session == $past(host_session_i[p*SESSION_W+:SESSION_W]))));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Killed strategies
  // --------------------------------------------------------------------------
  // Every order in the queue when the kill switch is set is marked, and the
  // marked orders are the oldest ones.
  generate
    for (s = 0; s < N; s = s + 1) begin : g_kill
      logic [2:0] count_q;
      logic [2:0] marked_q;
      wire [2:0] count_d = count_q + pass_valid_i[s] - sc_granted[s] - sc_release[s];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q  <= '0;
          marked_q <= '0;
        end else begin
          count_q <= count_d;
          if (kill_i[s]) begin
            marked_q <= count_d;
          end else if ((sc_granted[s] || sc_release[s]) && (marked_q != '0)) begin
            marked_q <= marked_q - 1'b1;
          end
        end
      end

      a_no_grant_killed :
      assert property (@(posedge clk) disable iff (!rst_n)
          sc_granted[s] |-> !kill_i[s] && (marked_q == '0));
    end
  endgenerate

endmodule

bind ut_sched ut_sched_prop #(
    .N(N),
    .O(O)
) ut_sched_prop_i (
    .clk              (clk),
    .rst_n            (rst_n),
    .sc_req           (sc_req),
    .arb_grant        (arb_grant),
    .arb_grant_valid  (arb_grant_valid),
    .arb_host_grant   (arb_host_grant),
    .sc_granted       (sc_granted),
    .sc_release       (sc_release),
    .pass_valid_i     (pass_valid_i),
    .kill_i           (kill_i),
    .sess_hold_i      (sess_hold_i),
    .sc_winner_session(sc_winner_session),
    .host_on_session_i(host_on_session_i),
    .host_session_i   (host_session_i),
    .weight_i         (weight_i),
    .session_i        (session_i),
    .host_req_i       (host_req_i),
    .host_retx_i      (host_retx_i),
    .txb_ready_i      (txb_ready_i),
    .gr_valid_o       (gr_valid_o),
    .gr_o             (gr_o)
);
