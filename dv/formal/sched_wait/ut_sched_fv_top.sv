// ============================================================================
// ut_sched_fv_top.sv : scheduler behind a risk gate that keeps credits
// ============================================================================

module ut_sched_fv_top (
    clk,
    pass_valid_i,
    pass_i,
    session_i,
    weight_i,
    ttl_i,
    share_rate_i,
    share_depth_i,
    sess_rate_i,
    sess_depth_i,
    sess_hold_i,
    kill_i,
    stamp_i,
    vd_valid_i,
    vd_i,
    host_req_i,
    host_on_session_i,
    host_retx_i,
    host_session_i,
    txb_ready_i,
    rel_ready_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam N = UT_STRATS;
  localparam O = UT_ORDER_PORTS;

  input wire clk;
  input wire [N-1:0] pass_valid_i;
  input wire [N*ORD_W-1:0] pass_i;
  input wire [N*SESSION_W-1:0] session_i;
  input wire [N*3-1:0] weight_i;
  input wire [N*16-1:0] ttl_i;
  input wire [N*32-1:0] share_rate_i;
  input wire [N*16-1:0] share_depth_i;
  input wire [UT_SESSIONS*32-1:0] sess_rate_i;
  input wire [UT_SESSIONS*16-1:0] sess_depth_i;
  input wire [UT_SESSIONS-1:0] sess_hold_i;
  input wire [N-1:0] kill_i;
  input wire [STAMP_W-1:0] stamp_i;
  input wire [UT_PORTS-1:0] vd_valid_i;
  input wire [UT_PORTS*VD_W-1:0] vd_i;
  input wire [O-1:0] host_req_i;
  input wire [O-1:0] host_on_session_i;
  input wire [O-1:0] host_retx_i;
  input wire [O*SESSION_W-1:0] host_session_i;
  input wire [O-1:0] txb_ready_i;
  input wire rel_ready_i;

  wire [O-1:0] gr_valid_o;
  wire [O*GR_W-1:0] gr_o;
  wire [N-1:0] rj_valid_o;
  wire [N*RJ_W-1:0] rj_o;
  wire rel_valid_o;
  wire [REL_W-1:0] rel_o;
  wire [N-1:0] sq_credit_o;

  // reset in the first cycle only
  reg fv_rst_n = 1'b0;

  always @(posedge clk) begin
    fv_rst_n <= 1'b1;
  end

  // ==========================================================================
  // Queue credits of the risk gate
  // ==========================================================================
  // An order is passed only against a credit, as the risk gate does, so no
  // order meets a full queue.
  reg [N*3-1:0] fv_credit_q;
  integer s;

  always @(posedge clk or negedge fv_rst_n) begin
    if (!fv_rst_n) begin
      fv_credit_q <= {N{3'd4}};
    end else begin
      for (s = 0; s < N; s = s + 1) begin
        fv_credit_q[s*3+:3] <= fv_credit_q[s*3+:3] + sq_credit_o[s] - pass_valid_i[s];
      end
    end
  end

  reg fv_credit_kept;

  always @(*) begin
    fv_credit_kept = 1'b1;
    for (s = 0; s < N; s = s + 1) begin
      if (pass_valid_i[s] && (fv_credit_q[s*3+:3] == 3'd0)) begin
        fv_credit_kept = 1'b0;
      end
    end
  end

  m_credit :
  assume property (@(posedge clk) fv_credit_kept);

  // ==========================================================================
  // Strategy configuration
  // ==========================================================================
  // Weights are programmed before traffic and then held. The session map is
  // held as well, except in the remap task, where it may move at any cycle.
  reg fv_started_q = 1'b0;
  reg [N*3-1:0] fv_weight_q;
  reg [N*SESSION_W-1:0] fv_session_q;

  always @(posedge clk) begin
    fv_started_q <= 1'b1;
    if (!fv_started_q) begin
      fv_weight_q  <= weight_i;
      fv_session_q <= session_i;
    end
  end

  m_weight_held :
  assume property (@(posedge clk) !fv_started_q || (weight_i == fv_weight_q));

`ifndef FV_REMAP
  m_session_held :
  assume property (@(posedge clk) !fv_started_q || (session_i == fv_session_q));
`endif

  // ==========================================================================
  // Scheduler
  // ==========================================================================
  ut_sched u_sched (
      .clk(clk),
      .rst_n(fv_rst_n),
      .pass_valid_i(pass_valid_i),
      .pass_i(pass_i),
      .session_i(session_i),
      .weight_i(weight_i),
      .ttl_i(ttl_i),
      .share_rate_i(share_rate_i),
      .share_depth_i(share_depth_i),
      .sess_rate_i(sess_rate_i),
      .sess_depth_i(sess_depth_i),
      .sess_hold_i(sess_hold_i),
      .kill_i(kill_i),
      .stamp_i(stamp_i),
      .vd_valid_i(vd_valid_i),
      .vd_i(vd_i),
      .host_req_i(host_req_i),
      .host_on_session_i(host_on_session_i),
      .host_retx_i(host_retx_i),
      .host_session_i(host_session_i),
      .txb_ready_i(txb_ready_i),
      .rel_ready_i(rel_ready_i),
      .gr_valid_o(gr_valid_o),
      .gr_o(gr_o),
      .rj_valid_o(rj_valid_o),
      .rj_o(rj_o),
      .rel_valid_o(rel_valid_o),
      .rel_o(rel_o),
      .sq_credit_o(sq_credit_o)
  );

endmodule
