// ============================================================================
// ut_sched_wait_fv.sv : scheduler wait, kill, hold and host grant properties
// ============================================================================

module ut_sched_wait_fv #(
    parameter N = 2,
    parameter O = 1,
    parameter WAIT_GRANTS = 6
) (
    clk,
    rst_n,
    req,
    grant,
    grant_valid,
    host_grant,
    granted,
    release_pop,
    arrive,
    kill,
    hold,
    winner_session,
    host_on_session,
    host_session,
    host_req,
    host_retx,
    txb_ready,
    grant_out_valid,
    grant_out
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam WAIT_W = 4;

  input wire clk;
  input wire rst_n;
  input wire [O*N-1:0] req;
  input wire [O*N-1:0] grant;
  input wire [O-1:0] grant_valid;
  input wire [O-1:0] host_grant;
  input wire [N-1:0] granted;
  input wire [N-1:0] release_pop;
  input wire [N-1:0] arrive;
  input wire [N-1:0] kill;
  input wire [UT_SESSIONS-1:0] hold;
  input wire [O*SESSION_W-1:0] winner_session;
  input wire [O-1:0] host_on_session;
  input wire [O*SESSION_W-1:0] host_session;
  input wire [O-1:0] host_req;
  input wire [O-1:0] host_retx;
  input wire [O-1:0] txb_ready;
  input wire [O-1:0] grant_out_valid;
  input wire [O*GR_W-1:0] grant_out;

  integer s;
  integer p;

  // ==========================================================================
  // Bounded wait
  // ==========================================================================
  // Grants of the port to others are counted while a strategy bids for it
  // without a break. A bid needs an order at the head that may be sent,
  // share bucket credit and a session with throttle credit and no hold.
  reg [O*N*WAIT_W-1:0] fv_wait_q;
  reg fv_wait_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_wait_q <= {(O * N * WAIT_W) {1'b0}};
    end else begin
      for (p = 0; p < O; p = p + 1) begin
        for (s = 0; s < N; s = s + 1) begin
          if (!req[p*N+s] || grant[p*N+s]) begin
            fv_wait_q[(p*N+s)*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
          end else if ((grant_valid[p] || host_grant[p]) &&
                       (fv_wait_q[(p*N+s)*WAIT_W+:WAIT_W] != {WAIT_W{1'b1}})) begin
            fv_wait_q[(p*N+s)*WAIT_W+:WAIT_W] <= fv_wait_q[(p*N+s)*WAIT_W+:WAIT_W] + 1'b1;
          end
        end
      end
    end
  end

  always @(*) begin
    fv_wait_ok = 1'b1;
    for (p = 0; p < O; p = p + 1) begin
      for (s = 0; s < N; s = s + 1) begin
        if (fv_wait_q[(p*N+s)*WAIT_W+:WAIT_W] > WAIT_GRANTS) begin
          fv_wait_ok = 1'b0;
        end
      end
    end
  end

  a_bounded_wait :
  assert property (@(posedge clk) !rst_n || fv_wait_ok);

  // ==========================================================================
  // Killed strategies
  // ==========================================================================
  // Every order queued while the kill switch is set stays marked, so the
  // orders ahead of the first later arrival are counted as marked.
  reg [N*3-1:0] fv_count_q;
  reg [N*3-1:0] fv_marked_q;
  reg [N*3-1:0] fv_count_d;
  reg fv_kill_ok;

  always @(*) begin
    fv_kill_ok = 1'b1;
    for (s = 0; s < N; s = s + 1) begin
      fv_count_d[s*3+:3] = fv_count_q[s*3+:3] + arrive[s] - granted[s] - release_pop[s];
      if (granted[s] && (kill[s] || (fv_marked_q[s*3+:3] != 3'd0))) begin
        fv_kill_ok = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_count_q  <= {(N * 3) {1'b0}};
      fv_marked_q <= {(N * 3) {1'b0}};
    end else begin
      fv_count_q <= fv_count_d;
      for (s = 0; s < N; s = s + 1) begin
        if (kill[s]) begin
          fv_marked_q[s*3+:3] <= fv_count_d[s*3+:3];
        end else if ((granted[s] || release_pop[s]) && (fv_marked_q[s*3+:3] != 3'd0)) begin
          fv_marked_q[s*3+:3] <= fv_marked_q[s*3+:3] - 1'b1;
        end
      end
    end
  end

  a_no_grant_killed :
  assert property (@(posedge clk) !rst_n || fv_kill_ok);

  // ==========================================================================
  // Held sessions
  // ==========================================================================
  reg fv_hold_ok;

  always @(*) begin
    fv_hold_ok = 1'b1;
    for (p = 0; p < O; p = p + 1) begin
      if (grant_valid[p] && hold[winner_session[p*SESSION_W+:SESSION_W]]) begin
        fv_hold_ok = 1'b0;
      end
      if (host_grant[p] && host_on_session[p] && hold[host_session[p*SESSION_W+:SESSION_W]]) begin
        fv_hold_ok = 1'b0;
      end
    end
  end

  a_no_grant_held :
  assert property (@(posedge clk) !rst_n || fv_hold_ok);

  // ==========================================================================
  // Host grants asked for
  // ==========================================================================
  // A grant of host or retransmit kind comes from a cycle with no grant valid
  // and txb_ready_i and host_req_i high, or is one still waiting from the
  // cycle before, with its kind and session unchanged.
  //
  // On the transmit side this gives a_host_grant_requested. In the first
  // cycle of such a grant, host_req_o was high with no grant valid, so
  // a_host_request_held keeps it high. In each later cycle the grant waited
  // with ready_o low, so ut_txb took nothing, and host_req_o falls only in
  // the cycle after a host take.
  //
  // The remap task leaves the property out to keep its run time. The session
  // map is not in its cone, because a host grant takes host_session_i.
`ifndef FV_REMAP
  reg [O-1:0] fv_waiting_q;
  reg [O-1:0] fv_asked_q;
  reg [O*2-1:0] fv_kind_q;
  reg [O*SESSION_W-1:0] fv_session_q;
  reg fv_host_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_waiting_q <= {O{1'b0}};
      fv_asked_q   <= {O{1'b0}};
      fv_kind_q    <= {(O * 2) {1'b0}};
      fv_session_q <= {(O * SESSION_W) {1'b0}};
    end else begin
      for (p = 0; p < O; p = p + 1) begin
        fv_waiting_q[p] <= grant_out_valid[p] && !txb_ready[p];
        fv_asked_q[p]   <= !grant_out_valid[p] && txb_ready[p] && host_req[p];
        if (grant_out_valid[p]) begin
          fv_kind_q[p*2+:2]                    <= grant_out[p*GR_W+GR_KIND_LSB+:2];
          fv_session_q[p*SESSION_W+:SESSION_W] <= grant_out[p*GR_W+GR_SESSION_LSB+:SESSION_W];
        end else begin
          fv_kind_q[p*2+:2]                    <= host_retx[p] ? KIND_RETX : KIND_HOST;
          fv_session_q[p*SESSION_W+:SESSION_W] <= host_session[p*SESSION_W+:SESSION_W];
        end
      end
    end
  end

  always @(*) begin
    fv_host_ok = 1'b1;
    for (p = 0; p < O; p = p + 1) begin
      if (grant_out_valid[p] && (grant_out[p*GR_W+GR_KIND_LSB+:2] != KIND_ORDER) &&
          !((fv_waiting_q[p] || fv_asked_q[p]) &&
            (grant_out[p*GR_W+GR_KIND_LSB+:2] == fv_kind_q[p*2+:2]) &&
            (grant_out[p*GR_W+GR_SESSION_LSB+:SESSION_W] ==
             fv_session_q[p*SESSION_W+:SESSION_W]))) begin
        fv_host_ok = 1'b0;
      end
    end
  end

  a_host_grant_asked :
  assert property (@(posedge clk) !rst_n || fv_host_ok);

  c_host_grant_waiting :
  cover property (@(posedge clk) rst_n && grant_out_valid[0] && fv_waiting_q[0] &&
                  (grant_out[GR_KIND_LSB+:2] == KIND_RETX));
`endif

  // ==========================================================================
  // Reachability
  // ==========================================================================
  c_wait_bound :
  cover property (@(posedge clk) rst_n && (fv_wait_q[0+:WAIT_W] == WAIT_GRANTS));

  c_kill_marked :
  cover property (@(posedge clk) rst_n && release_pop[0] && (fv_marked_q[0+:3] != 3'd0));

endmodule

bind ut_sched ut_sched_wait_fv #(
    .N(N),
    .O(O)
) ut_sched_wait_fv_i (
    .clk            (clk),
    .rst_n          (rst_n),
    .req            (sc_req),
    .grant          (arb_grant),
    .grant_valid    (arb_grant_valid),
    .host_grant     (arb_host_grant),
    .granted        (sc_granted),
    .release_pop    (sc_release),
    .arrive         (pass_valid_i),
    .kill           (kill_i),
    .hold           (sess_hold_i),
    .winner_session (sc_winner_session),
    .host_on_session(host_on_session_i),
    .host_session   (host_session_i),
    .host_req       (host_req_i),
    .host_retx      (host_retx_i),
    .txb_ready      (txb_ready_i),
    .grant_out_valid(gr_valid_o),
    .grant_out      (gr_o)
);
