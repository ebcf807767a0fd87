// ============================================================================
// ut_risk_relq.v : release and host operation select of one gate
// ============================================================================

module ut_risk_relq (
    clk,
    rst_n,
    txb_valid_i,
    txb_i,
    sched_valid_i,
    sched_i,
    sched_ready_o,
    host_req_i,
    host_take_o,
    rel_valid_o,
    slot_o,
    qty_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // slots of one strategy, after the includes so that it defaults to the build's
  parameter SLOT_COUNT = UT_RISK_SLOTS / UT_STRATS;

  localparam SLOT_W = $clog2(SLOT_COUNT);
  localparam LANES_TXB = UT_ORDER_PORTS;
  localparam LANE_W = (LANES_TXB > 1) ? $clog2(LANES_TXB) : 1;
  localparam ENTRY_W = QTY_W + SLOT_W;
  localparam [LANE_W-1:0] LAST_LANE = LANES_TXB[LANE_W-1:0] - 1'b1;

  // Transmit lanes are served first and in turn, so a lane waits at most
  // UT_ORDER_PORTS cycles. Two entries cover any lane spacing from there up.
  localparam TXB_DEPTH = 2;

  input wire clk;
  input wire rst_n;
  input wire [LANES_TXB-1:0] txb_valid_i;
  input wire [LANES_TXB*REL_W-1:0] txb_i;
  input wire sched_valid_i;
  /* verilator lint_off UNUSEDSIGNAL */  // strategy and side are not needed here
  input wire [REL_W-1:0] sched_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire sched_ready_o;
  input wire host_req_i;
  output wire host_take_o;
  output wire rel_valid_o;
  output reg [SLOT_W-1:0] slot_o;
  output reg [QTY_W-1:0] qty_o;

  // --------------------------------------------------------------------------
  // Transmit lane queues
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // write readies are for the checker
  wire [LANES_TXB-1:0] rq_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANES_TXB-1:0] rq_rd_valid;
  wire [LANES_TXB*ENTRY_W-1:0] rq_rd_data;
  reg [LANES_TXB-1:0] rq_pop;

  genvar lane;
  generate
    for (lane = 0; lane < LANES_TXB; lane = lane + 1) begin : g_lane
      // strategy and side are not needed past the lane filter
      /* verilator lint_off UNUSEDSIGNAL */
      wire [REL_W-1:0] lane_rel = txb_i[lane*REL_W+:REL_W];
      /* verilator lint_on UNUSEDSIGNAL */

      /* verilator lint_off PINCONNECTEMPTY */  // level is not needed
      ut_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(TXB_DEPTH)
      ) u_fifo (
          .clk       (clk),
          .rst_n     (rst_n),
          .wr_valid_i(txb_valid_i[lane]),
          .wr_ready_o(rq_wr_ready[lane]),
          .wr_data_i ({lane_rel[REL_QTY_LSB+:QTY_W], lane_rel[REL_RSLOT_LSB+:SLOT_W]}),
          .rd_valid_o(rq_rd_valid[lane]),
          .rd_ready_i(rq_pop[lane]),
          .rd_data_o (rq_rd_data[lane*ENTRY_W+:ENTRY_W]),
          .level_o   ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Rotating transmit lane select
  // --------------------------------------------------------------------------
  reg [LANE_W-1:0] rq_ptr_q;
  wire [LANE_W-1:0] rq_sel;
  wire rq_found;

  ut_rr_pick #(
      .N(LANES_TXB),
      .W(LANE_W)
  ) u_pick (
      .req_i  (rq_rd_valid),
      .ptr_i  (rq_ptr_q),
      .pick_o (rq_sel),
      .found_o(rq_found)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ptr_q <= {LANE_W{1'b0}};
    end else if (rq_found) begin
      rq_ptr_q <= (rq_sel == LAST_LANE) ? {LANE_W{1'b0}} : rq_sel + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Lane priority: transmit queues, host, scheduler
  // --------------------------------------------------------------------------
  // The host holds one request at a time and the transmit lanes carry at most
  // one release per frame, so the scheduler lane keeps most of the cycles.
  assign host_take_o   = host_req_i && !rq_found;
  assign sched_ready_o = rst_n && !rq_found && !host_req_i;

  wire rq_sched_take = sched_valid_i && sched_ready_o;

  always @(*) begin
    rq_pop = {LANES_TXB{1'b0}};
    rq_pop[rq_sel] = rq_found;
    if (rq_found) begin
      slot_o = rq_rd_data[rq_sel*ENTRY_W+:SLOT_W];
      qty_o  = rq_rd_data[rq_sel*ENTRY_W+SLOT_W+:QTY_W];
    end else begin
      slot_o = sched_i[REL_RSLOT_LSB+:SLOT_W];
      qty_o  = sched_i[REL_QTY_LSB+:QTY_W];
    end
  end

  assign rel_valid_o = rq_found || rq_sched_take;

endmodule
