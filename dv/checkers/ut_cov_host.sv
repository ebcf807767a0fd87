// ============================================================================
// ut_cov_host.sv : reject reason and event ring cover points
// ============================================================================

module ut_cov_host (
    clk,
    rst_n,
    risk_rj_valid_i,
    risk_rj_i,
    sched_rj_valid_i,
    sched_rj_i,
    evt_capture,
    evt_cap_ring,
    evt_cap_alloc,
    evt_cap_mask,
    evt_used,
    ring_enable_i,
    ring_error_i,
    ring_error_o,
    ring_full_o,
    sess_hold_o
);

`include "ut_build.vh"
`include "ut_defs.vh"

  localparam int S = UT_STRATS;
  localparam int K = UT_SESSIONS;
  localparam int RINGS = S + K;
  localparam int RING_IDX_W = $clog2(RINGS);
  localparam int RISK_LANES = S * UT_FEEDS;

  localparam int STAGE_RISK = 1;
  localparam int STAGE_QUEUE = 2;

  input logic clk;
  input logic rst_n;
  input logic [RISK_LANES-1:0] risk_rj_valid_i;
  input logic [RISK_LANES*RJ_W-1:0] risk_rj_i;
  input logic [S-1:0] sched_rj_valid_i;
  input logic [S*RJ_W-1:0] sched_rj_i;
  input logic evt_capture;
  input logic [RING_IDX_W-1:0] evt_cap_ring;
  input logic [16:0] evt_cap_alloc;
  input logic [15:0] evt_cap_mask;
  input logic [RINGS*16-1:0] evt_used;
  input logic [RINGS-1:0] ring_enable_i;
  input logic [RINGS-1:0] ring_error_i;
  input logic [RINGS-1:0] ring_error_o;
  input logic [RINGS-1:0] ring_full_o;
  input logic [K-1:0] sess_hold_o;

  // --------------------------------------------------------------------------
  // Rejects and the verdict stages seen in them
  // --------------------------------------------------------------------------
  covergroup cg_reject with function sample (logic [3:0] reason);
    cp_reason: coverpoint reason {
      bins max_qty = {RJ_MAX_QTY};
      bins notional = {RJ_NOTIONAL};
      bins band = {RJ_BAND};
      bins exposure = {RJ_EXPOSURE};
      bins position = {RJ_POSITION};
      bins bucket = {RJ_BUCKET};
      bins kill = {RJ_KILL};
      bins queue = {RJ_QUEUE};
      bins ttl = {RJ_TTL};
      bins frame_bad = {RJ_FRAME_BAD};
    }
  endgroup

  covergroup cg_verdict_stage with function sample (int stage);
    cp_stage: coverpoint stage {
      bins risk = {STAGE_RISK};
      bins queue = {STAGE_QUEUE};
    }
  endgroup

  cg_reject cov_reject = new;
  cg_verdict_stage cov_verdict_stage = new;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < RISK_LANES; lane++) begin
        if (risk_rj_valid_i[lane]) begin
          cov_reject.sample(risk_rj_i[lane*RJ_W+RJ_REASON_LSB+:4]);
          if (risk_rj_i[lane*RJ_W+RJ_REASON_LSB+:4] == RJ_FRAME_BAD) cov_verdict_stage.sample(STAGE_RISK);
        end
      end
      for (int lane = 0; lane < S; lane++) begin
        if (sched_rj_valid_i[lane]) begin
          cov_reject.sample(sched_rj_i[lane*RJ_W+RJ_REASON_LSB+:4]);
          if (sched_rj_i[lane*RJ_W+RJ_REASON_LSB+:4] == RJ_FRAME_BAD) cov_verdict_stage.sample(STAGE_QUEUE);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Ring states
  // --------------------------------------------------------------------------
  wire cov_cap_session = int'(evt_cap_ring) >= S;
  wire cov_cap_empty = evt_used[evt_cap_ring*16+:16] == 16'd0;
  wire cov_cap_wrap = (evt_cap_alloc[15:0] & evt_cap_mask) == evt_cap_mask;
  wire [RINGS-1:0] cov_full = ring_full_o & ring_enable_i;

  covergroup cg_ring @(posedge clk);
    cp_empty: coverpoint cov_cap_session iff (rst_n && evt_capture && cov_cap_empty) {
      bins strategy = {1'b0};
      bins session = {1'b1};
    }
    cp_wrap: coverpoint cov_cap_session iff (rst_n && evt_capture && cov_cap_wrap) {
      bins strategy = {1'b0};
      bins session = {1'b1};
    }
    cp_full_strategy: coverpoint (cov_full[S-1:0] != '0) iff (rst_n) {bins full = {1'b1};}
    cp_full_session: coverpoint (cov_full[RINGS-1:S] != '0) iff (rst_n) {bins full = {1'b1};}
    cp_error_set: coverpoint (ring_error_o != '0) iff (rst_n) {bins error = {1'b1};}
    cp_error_held: coverpoint (ring_error_i != '0) iff (rst_n) {bins error = {1'b1};}
    cp_session_hold: coverpoint (sess_hold_o != '0) iff (rst_n) {bins hold = {1'b1};}
  endgroup

  cg_ring cov_ring = new;

endmodule

bind ut_host_evt ut_cov_host ut_cov_host_i (.*);
