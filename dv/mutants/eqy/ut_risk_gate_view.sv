// ============================================================================
// ut_risk_gate_view.sv : risk gate as its consumers read it
// ============================================================================

module ut_risk_gate_view (
    clk,
    rst_n,
    strat_i,
    ord_valid_i,
    ord_i,
    max_qty_i,
    max_notional_i,
    band_i,
    max_exposure_i,
    max_position_i,
    bucket_rate_i,
    bucket_depth_i,
    kill_i,
    vd_valid_i,
    vd_i,
    sq_credit_i,
    txb_valid_i,
    txb_i,
    sched_valid_i,
    sched_i,
    sched_ready_o,
    host_req_i,
    host_op_i,
    host_slot_i,
    host_qty_i,
    host_side_i,
    host_pos_i,
    host_done_o,
    host_rdata_o,
    pass_valid_o,
    pass_o,
    rj_valid_o,
    rj_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam SLOT_W = $clog2(UT_RISK_SLOTS / UT_STRATS);
  localparam LANES_ORD = UT_FEEDS * UT_WAYS;
  localparam RJ_LANES = UT_FEEDS;

  input wire clk;
  input wire rst_n;
  input wire [STRAT_W-1:0] strat_i;
  input wire [LANES_ORD-1:0] ord_valid_i;
  input wire [LANES_ORD*ORD_W-1:0] ord_i;
  input wire [31:0] max_qty_i;
  input wire [63:0] max_notional_i;
  input wire [31:0] band_i;
  input wire [31:0] max_exposure_i;
  input wire [31:0] max_position_i;
  input wire [31:0] bucket_rate_i;
  input wire [15:0] bucket_depth_i;
  input wire kill_i;
  input wire [UT_PORTS-1:0] vd_valid_i;
  input wire [UT_PORTS*VD_W-1:0] vd_i;
  input wire sq_credit_i;
  input wire [UT_ORDER_PORTS-1:0] txb_valid_i;
  input wire [UT_ORDER_PORTS*REL_W-1:0] txb_i;
  input wire sched_valid_i;
  input wire [REL_W-1:0] sched_i;
  output wire sched_ready_o;
  input wire host_req_i;
  input wire [1:0] host_op_i;
  input wire [SLOT_W-1:0] host_slot_i;
  input wire [QTY_W-1:0] host_qty_i;
  input wire host_side_i;
  input wire [31:0] host_pos_i;
  output wire host_done_o;
  output wire [63:0] host_rdata_o;
  output wire pass_valid_o;
  output wire [ORD_W-1:0] pass_o;
  output wire [RJ_LANES-1:0] rj_valid_o;
  output wire [RJ_LANES*RJ_W-1:0] rj_o;

  wire [ORD_W-1:0] view_pass;

  ut_risk_gate u_gate (
      .*,
      .pass_o(view_pass)
  );

  // The scheduler reads a passed order only while its valid is set.
  assign pass_o = pass_valid_o ? view_pass : {ORD_W{1'b0}};

endmodule
