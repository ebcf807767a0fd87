// ============================================================================
// ut_risk_relq.v : exposure release queues of one gate
// ============================================================================

module ut_risk_relq (
    clk,
    rst_n,
    rel_valid_i,
    rel_i,
    take_i,
    pending_o,
    urgent_o,
    slot_o,
    qty_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam SHARE = UT_RISK_SLOTS / UT_STRATS;
  localparam SLOT_W = $clog2(SHARE);
  localparam LANES_IN = UT_ORDER_PORTS + 1;
  localparam LANE_W = $clog2(LANES_IN);
  localparam ENTRY_W = QTY_W + SLOT_W;

  // Transmit lanes give at most one release per frame, the scheduler lane one
  // a cycle, so only the scheduler lane gets the deeper queue. A lane holding
  // two or more is urgent and is served ahead of orders.
  localparam TXB_DEPTH = 4;
  localparam SCHED_DEPTH = 8;
  localparam URGENT_LEVEL = 2;

  input wire clk;
  input wire rst_n;
  input wire [LANES_IN-1:0] rel_valid_i;
  input wire [LANES_IN*REL_W-1:0] rel_i;
  input wire take_i;
  output wire pending_o;
  output wire urgent_o;
  output reg [SLOT_W-1:0] slot_o;
  output reg [QTY_W-1:0] qty_o;

  // --------------------------------------------------------------------------
  // Lane queues
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // write readies are for the checker
  wire [LANES_IN-1:0] rq_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANES_IN-1:0] rq_rd_valid;
  wire [LANES_IN-1:0] rq_urgent;
  wire [LANES_IN*ENTRY_W-1:0] rq_rd_data;
  reg [LANES_IN-1:0] rq_pop;

  genvar lane;
  generate
    for (lane = 0; lane < LANES_IN; lane = lane + 1) begin : g_lane
      localparam DEPTH = (lane == UT_ORDER_PORTS) ? SCHED_DEPTH : TXB_DEPTH;
      localparam LEVEL_W = $clog2(DEPTH) + 1;
      localparam [LEVEL_W-1:0] URGENT = URGENT_LEVEL;

      // strategy and side are not needed past the lane filter
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  REL_W-1:0] lane_rel = rel_i[lane*REL_W+:REL_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [LEVEL_W-1:0] lane_level;

      ut_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(DEPTH)
      ) u_fifo (
          .clk       (clk),
          .rst_n     (rst_n),
          .wr_valid_i(rel_valid_i[lane]),
          .wr_ready_o(rq_wr_ready[lane]),
          .wr_data_i ({lane_rel[REL_QTY_LSB+:QTY_W], lane_rel[REL_RSLOT_LSB+:SLOT_W]}),
          .rd_valid_o(rq_rd_valid[lane]),
          .rd_ready_i(rq_pop[lane]),
          .rd_data_o (rq_rd_data[lane*ENTRY_W+:ENTRY_W]),
          .level_o   (lane_level)
      );

      assign rq_urgent[lane] = (lane_level >= URGENT);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Rotating lane select
  // --------------------------------------------------------------------------
  wire rq_any_urgent = |rq_urgent;
  wire [LANES_IN-1:0] rq_eligible = rq_any_urgent ? rq_urgent : rq_rd_valid;

  reg [LANE_W-1:0] rq_ptr_q;
  reg [LANE_W-1:0] rq_sel;
  reg rq_found;
  integer offset;
  integer index;

  always @(*) begin
    rq_sel   = rq_ptr_q;
    rq_found = 1'b0;
    for (offset = LANES_IN - 1; offset >= 0; offset = offset - 1) begin
      index = offset + {{(32 - LANE_W) {1'b0}}, rq_ptr_q};
      if (index >= LANES_IN) begin
        index = index - LANES_IN;
      end
      if (rq_eligible[index]) begin
        rq_sel   = index[LANE_W-1:0];
        rq_found = 1'b1;
      end
    end
  end

  always @(*) begin
    rq_pop = {LANES_IN{1'b0}};
    rq_pop[rq_sel] = take_i && rq_found;
    slot_o = rq_rd_data[rq_sel*ENTRY_W+:SLOT_W];
    qty_o = rq_rd_data[rq_sel*ENTRY_W+SLOT_W+:QTY_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ptr_q <= {LANE_W{1'b0}};
    end else if (take_i && rq_found) begin
      rq_ptr_q <= (rq_sel == LANES_IN - 1) ? {LANE_W{1'b0}} : rq_sel + 1'b1;
    end
  end

  assign pending_o = rq_found;
  assign urgent_o  = rq_any_urgent;

endmodule
