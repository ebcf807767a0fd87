// ============================================================================
// ut_risk.v : per-strategy risk gates
// ============================================================================

module ut_risk (
    clk,
    rst_n,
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
    rel_valid_i,
    rel_i,
    rel_ready_o,
    cfg_req_i,
    cfg_i,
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

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  // Declared after the includes, so that the counts default to the build's.
  // A count may be reduced for layout, never raised, because the records keep
  // the widths of the build. The slot count is the total, and every strategy
  // owns an equal power-of-two share of it.
  parameter STRAT_COUNT = UT_STRATS;
  parameter SLOT_COUNT = UT_RISK_SLOTS;
  parameter WAY_COUNT = UT_WAYS;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam LANES_ORD = UT_FEEDS * WAY_COUNT;
  localparam LANES_REL = UT_ORDER_PORTS + 1;
  localparam SHARE = SLOT_COUNT / STRAT_COUNT;
  localparam SLOT_W = $clog2(SHARE);
  localparam GATE_W = STRAT_COUNT > 1 ? $clog2(STRAT_COUNT) : 1;
  localparam INDEX_W = CFG_STRAT_LSB - CFG_INDEX_LSB;
  localparam SLOT_DATA_W = 64;
  localparam [INDEX_W-1:0] INDEX_LIMIT = SLOT_COUNT[INDEX_W-1:0];
  localparam [STRAT_W:0] STRAT_LIMIT = STRAT_COUNT[STRAT_W:0];
  localparam RJ_LANES = UT_FEEDS;

  input wire clk;
  input wire rst_n;
  input wire [LANES_ORD-1:0] ord_valid_i;
  input wire [LANES_ORD*ORD_W-1:0] ord_i;
  input wire [STRAT_COUNT*32-1:0] max_qty_i;
  input wire [STRAT_COUNT*64-1:0] max_notional_i;
  input wire [STRAT_COUNT*32-1:0] band_i;
  input wire [STRAT_COUNT*32-1:0] max_exposure_i;
  input wire [STRAT_COUNT*32-1:0] max_position_i;
  input wire [STRAT_COUNT*32-1:0] bucket_rate_i;
  input wire [STRAT_COUNT*16-1:0] bucket_depth_i;
  input wire [STRAT_COUNT-1:0] kill_i;
  input wire [UT_PORTS-1:0] vd_valid_i;
  input wire [UT_PORTS*VD_W-1:0] vd_i;
  input wire [STRAT_COUNT-1:0] sq_credit_i;
  input wire [LANES_REL-1:0] rel_valid_i;
  input wire [LANES_REL*REL_W-1:0] rel_i;
  output wire rel_ready_o;
  input wire cfg_req_i;
  input wire [CFG_W-1:0] cfg_i;
  output reg cfg_ack_o;
  output reg cfg_err_o;
  output reg [CFG_DATA_W-1:0] cfg_rdata_o;
  output wire [STRAT_COUNT-1:0] pass_valid_o;
  output wire [STRAT_COUNT*ORD_W-1:0] pass_o;
  output wire [STRAT_COUNT*RJ_LANES-1:0] rj_valid_o;
  output wire [STRAT_COUNT*RJ_LANES*RJ_W-1:0] rj_o;

  // ==========================================================================
  // Configuration requests
  // ==========================================================================
  wire [4:0] rk_cfg_unit = cfg_i[CFG_UNIT_LSB+:5];
  wire [3:0] rk_cfg_table = cfg_i[CFG_TABLE_LSB+:4];
  wire [INDEX_W-1:0] rk_cfg_index = cfg_i[CFG_INDEX_LSB+:INDEX_W];
  wire [STRAT_W-1:0] rk_cfg_strat = cfg_i[CFG_STRAT_LSB+:STRAT_W];
  wire rk_cfg_admin = cfg_i[CFG_ADMIN];
  wire [CFG_DATA_W-1:0] rk_cfg_data = cfg_i[CFG_DATA_LSB+:CFG_DATA_W];
  wire [1:0] rk_cfg_op = cfg_i[CFG_WRITE] ? rk_cfg_data[RS_OP_LSB+:2] : RS_OP_READ;

  wire [STRAT_W-1:0] rk_cfg_gate = rk_cfg_admin ? rk_cfg_index[SLOT_W+:STRAT_W] : rk_cfg_strat;

  reg rk_cfg_busy_q;
  wire rk_cfg_take = cfg_req_i && (rk_cfg_unit == CFG_UNIT_RISK) && !rk_cfg_busy_q && !cfg_ack_o;

  // A strategy's index is relative and wraps within its own slots.
  wire rk_cfg_refuse = (rk_cfg_table != TBL_RISK_SLOT) ||
      (rk_cfg_admin && (rk_cfg_index >= INDEX_LIMIT)) ||
      (!rk_cfg_admin && ({1'b0, rk_cfg_strat} >= STRAT_LIMIT)) ||
      (!rk_cfg_admin && (rk_cfg_op == RS_OP_SET));

  reg [STRAT_W-1:0] rk_host_gate_q;
  reg [1:0] rk_host_op_q;
  reg [SLOT_W-1:0] rk_host_slot_q;
  reg [QTY_W-1:0] rk_host_qty_q;
  reg rk_host_side_q;
  reg [31:0] rk_host_pos_q;

  wire [STRAT_COUNT-1:0] rk_host_done;
  wire [STRAT_COUNT*SLOT_DATA_W-1:0] rk_host_rdata;
  reg [SLOT_DATA_W-1:0] rk_done_rdata;
  integer strat;

  always @(*) begin
    rk_done_rdata = {SLOT_DATA_W{1'b0}};
    for (strat = 0; strat < STRAT_COUNT; strat = strat + 1) begin
      if (rk_host_done[strat]) begin
        rk_done_rdata = rk_host_rdata[strat*SLOT_DATA_W+:SLOT_DATA_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rk_cfg_busy_q <= 1'b0;
      cfg_ack_o     <= 1'b0;
      cfg_err_o     <= 1'b0;
      cfg_rdata_o   <= {CFG_DATA_W{1'b0}};
    end else begin
      cfg_ack_o   <= 1'b0;
      cfg_err_o   <= 1'b0;
      cfg_rdata_o <= {CFG_DATA_W{1'b0}};
      if (rk_cfg_take && rk_cfg_refuse) begin
        cfg_ack_o <= 1'b1;
        cfg_err_o <= 1'b1;
      end else if (rk_cfg_take) begin
        rk_cfg_busy_q <= 1'b1;
      end else if (rk_cfg_busy_q && |rk_host_done) begin
        rk_cfg_busy_q <= 1'b0;
        cfg_ack_o <= 1'b1;
        cfg_rdata_o[RS_QTY_LSB+:QTY_W] <= rk_done_rdata[31:0];
        cfg_rdata_o[RS_POS_LSB+:32] <= rk_done_rdata[63:32];
      end
    end
  end

  always @(posedge clk) begin
    if (rk_cfg_take) begin
      rk_host_gate_q <= rk_cfg_gate;
      rk_host_op_q   <= rk_cfg_op;
      rk_host_slot_q <= rk_cfg_index[SLOT_W-1:0];
      rk_host_qty_q  <= rk_cfg_data[RS_QTY_LSB+:QTY_W];
      rk_host_side_q <= rk_cfg_data[RS_SIDE];
      rk_host_pos_q  <= rk_cfg_data[RS_POS_LSB+:32];
    end
  end

  // ==========================================================================
  // Scheduler release lane
  // ==========================================================================
  // The lane is ready when the gate it names can take it. A release naming no
  // strategy of this build is taken and dropped, so it cannot block the lane.
  wire [REL_W-1:0] rk_sched_rel = rel_i[UT_ORDER_PORTS*REL_W+:REL_W];
  wire [STRAT_W-1:0] rk_sched_strat = rk_sched_rel[REL_STRAT_LSB+:STRAT_W];
  wire [STRAT_COUNT-1:0] rk_sched_ready;

  assign rel_ready_o = ({1'b0, rk_sched_strat} >= STRAT_LIMIT) ? rst_n :
      rk_sched_ready[rk_sched_strat[GATE_W-1:0]];

  // ==========================================================================
  // Gates
  // ==========================================================================
  genvar gate;
  genvar lane;
  generate
    for (gate = 0; gate < STRAT_COUNT; gate = gate + 1) begin : g_gate
      localparam [STRAT_W-1:0] GATE_ID = gate;

      // transmit release lanes of this strategy
      wire [UT_ORDER_PORTS-1:0] gate_txb_valid;
      for (lane = 0; lane < UT_ORDER_PORTS; lane = lane + 1) begin : g_rel
        assign gate_txb_valid[lane] = rel_valid_i[lane] &&
            (rel_i[lane*REL_W+REL_STRAT_LSB+:STRAT_W] == GATE_ID);
      end

      wire gate_sched_valid = rel_valid_i[UT_ORDER_PORTS] && (rk_sched_strat == GATE_ID);
      wire [RJ_LANES-1:0] gate_rj_valid;
      wire [RJ_LANES*RJ_W-1:0] gate_rj;

      // The strategy is a port, so every gate is one module to synthesize.
      ut_risk_gate #(
          .SLOT_COUNT(SHARE),
          .WAY_COUNT (WAY_COUNT)
      ) u_gate (
          .clk           (clk),
          .rst_n         (rst_n),
          .strat_i       (GATE_ID),
          .ord_valid_i   (ord_valid_i),
          .ord_i         (ord_i),
          .max_qty_i     (max_qty_i[gate*32+:32]),
          .max_notional_i(max_notional_i[gate*64+:64]),
          .band_i        (band_i[gate*32+:32]),
          .max_exposure_i(max_exposure_i[gate*32+:32]),
          .max_position_i(max_position_i[gate*32+:32]),
          .bucket_rate_i (bucket_rate_i[gate*32+:32]),
          .bucket_depth_i(bucket_depth_i[gate*16+:16]),
          .kill_i        (kill_i[gate]),
          .vd_valid_i    (vd_valid_i),
          .vd_i          (vd_i),
          .sq_credit_i   (sq_credit_i[gate]),
          .txb_valid_i   (gate_txb_valid),
          .txb_i         (rel_i[0+:UT_ORDER_PORTS*REL_W]),
          .sched_valid_i (gate_sched_valid),
          .sched_i       (rk_sched_rel),
          .sched_ready_o (rk_sched_ready[gate]),
          .host_req_i    (rk_cfg_busy_q && (rk_host_gate_q == GATE_ID)),
          .host_op_i     (rk_host_op_q),
          .host_slot_i   (rk_host_slot_q),
          .host_qty_i    (rk_host_qty_q),
          .host_side_i   (rk_host_side_q),
          .host_pos_i    (rk_host_pos_q),
          .host_done_o   (rk_host_done[gate]),
          .host_rdata_o  (rk_host_rdata[gate*SLOT_DATA_W+:SLOT_DATA_W]),
          .pass_valid_o  (pass_valid_o[gate]),
          .pass_o        (pass_o[gate*ORD_W+:ORD_W]),
          .rj_valid_o    (gate_rj_valid),
          .rj_o          (gate_rj)
      );

      // reject lane k of every strategy sits in block k of the outputs
      for (lane = 0; lane < RJ_LANES; lane = lane + 1) begin : g_rj
        assign rj_valid_o[lane*STRAT_COUNT+gate] = gate_rj_valid[lane];
        assign rj_o[(lane*STRAT_COUNT+gate)*RJ_W+:RJ_W] = gate_rj[lane*RJ_W+:RJ_W];
      end
    end
  endgenerate

endmodule
