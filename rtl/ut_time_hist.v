// ============================================================================
// ut_time_hist.v : per-strategy reaction histograms
// ============================================================================

module ut_time_hist (
    clk,
    rst_n,
    cfg_req_i,
    cfg_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    stx_valid_i,
    stx_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam BIN_W = $clog2(HIST_BINS);
  localparam SLOT_STRAT_W = $clog2(UT_STRATS);
  localparam ADDR_W = SLOT_STRAT_W + BIN_W;
  localparam DEPTH = UT_STRATS * HIST_BINS;
  localparam COUNT_W = 32;
  localparam INDEX_W = 16;
  localparam UNIT_W = 5;
  localparam TABLE_W = 4;

  // Both stamps are taken from the same cycle counter. The receive stamp is
  // taken at the arbiter input, two registers (rxmac, parse) after the pins,
  // and the transmit stamp with the Start character on the pins.
  localparam [STAMP_W-1:0] REACTION_OFFSET = 16'd2;

  localparam [STAMP_W-1:0] BIN_LAST = HIST_BINS - 1;
  localparam [INDEX_W-1:0] ADMIN_LIMIT = DEPTH;
  localparam [INDEX_W-1:0] STRAT_LIMIT = HIST_BINS;
  localparam [STRAT_W:0] STRATS = UT_STRATS;

  localparam OP_W = 2;
  localparam [OP_W-1:0] OP_COUNT = 2'd0;
  localparam [OP_W-1:0] OP_READ = 2'd1;
  localparam [OP_W-1:0] OP_WRITE = 2'd2;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire cfg_req_i;
  input wire [CFG_W-1:0] cfg_i;
  output reg cfg_ack_o;
  output reg cfg_err_o;
  output reg [CFG_DATA_W-1:0] cfg_rdata_o;
  input wire [UT_PORTS-1:0] stx_valid_i;
  input wire [UT_PORTS*STX_W-1:0] stx_i;

  // ==========================================================================
  // Record capture
  // ==========================================================================
  // Each port holds one counted record until the issue stage takes it. A port
  // sends at most one sent order per minimum frame (21 cycles), and the
  // lowest port waiting is taken every cycle, so the hold register is free
  // again long before the port's next order.
  reg [UT_PORTS-1:0] hist_pend_q;
  reg [UT_PORTS*ADDR_W-1:0] hist_pend_addr_q;
  reg [UT_PORTS-1:0] hist_grant;

  genvar port;
  generate
    for (port = 0; port < UT_PORTS; port = port + 1) begin : g_port
      wire [STX_W-1:0] hist_rec = stx_i[port*STX_W+:STX_W];
      wire hist_counted = stx_valid_i[port] && !hist_rec[STX_ABORT] &&
          (hist_rec[STX_KIND_LSB+:2] == KIND_ORDER);
      wire [STAMP_W-1:0] hist_reaction = hist_rec[STX_TXC_LSB+:STAMP_W] -
          hist_rec[STX_DEC_LSB+:STAMP_W] + REACTION_OFFSET;
      wire [BIN_W-1:0] hist_bin = (hist_reaction > BIN_LAST) ? BIN_LAST[BIN_W-1:0] :
          hist_reaction[BIN_W-1:0];
      wire [SLOT_STRAT_W-1:0] hist_strat = hist_rec[STX_STRAT_LSB+:SLOT_STRAT_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hist_pend_q[port] <= 1'b0;
        end else if (hist_counted) begin
          hist_pend_q[port] <= 1'b1;
        end else if (hist_grant[port]) begin
          hist_pend_q[port] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (hist_counted) begin
          hist_pend_addr_q[port*ADDR_W+:ADDR_W] <= {hist_strat, hist_bin};
        end
      end
    end
  endgenerate

  reg [ADDR_W-1:0] hist_grant_addr;
  integer p;
  always @(*) begin
    hist_grant = {UT_PORTS{1'b0}};
    hist_grant_addr = {ADDR_W{1'b0}};
    for (p = UT_PORTS - 1; p >= 0; p = p - 1) begin
      if (hist_pend_q[p]) begin
        hist_grant = {UT_PORTS{1'b0}};
        hist_grant[p] = 1'b1;
        hist_grant_addr = hist_pend_addr_q[p*ADDR_W+:ADDR_W];
      end
    end
  end

  wire hist_pend_any = |hist_pend_q;

  // ==========================================================================
  // Configuration requests
  // ==========================================================================
  wire [UNIT_W-1:0] hist_cfg_unit = cfg_i[CFG_UNIT_LSB+:UNIT_W];
  wire [TABLE_W-1:0] hist_cfg_table = cfg_i[CFG_TABLE_LSB+:TABLE_W];
  wire [INDEX_W-1:0] hist_cfg_index = cfg_i[CFG_INDEX_LSB+:INDEX_W];
  wire [STRAT_W-1:0] hist_cfg_strat = cfg_i[CFG_STRAT_LSB+:STRAT_W];
  wire hist_cfg_admin = cfg_i[CFG_ADMIN];

  reg hist_cfg_busy_q;
  reg hist_cfg_issued_q;
  reg [OP_W-1:0] hist_cfg_op_q;
  reg [ADDR_W-1:0] hist_cfg_addr_q;
  reg [COUNT_W-1:0] hist_cfg_data_q;

  wire hist_cfg_take = cfg_req_i && (hist_cfg_unit == CFG_UNIT_TIME) && !hist_cfg_busy_q &&
      !cfg_ack_o;

  // A strategy reaches its own bins only, so its index is the bin alone.
  wire hist_cfg_refuse = (hist_cfg_table != TBL_TIME_HIST) ||
      (hist_cfg_admin && (hist_cfg_index >= ADMIN_LIMIT)) ||
      (!hist_cfg_admin && (hist_cfg_index >= STRAT_LIMIT)) ||
      (!hist_cfg_admin && ({1'b0, hist_cfg_strat} >= STRATS));

  wire [ADDR_W-1:0] hist_cfg_addr = hist_cfg_admin ? hist_cfg_index[ADDR_W-1:0] :
      {hist_cfg_strat[SLOT_STRAT_W-1:0], hist_cfg_index[BIN_W-1:0]};

  // Records go first, so a configuration access waits for a cycle in which
  // no port holds a record.
  wire hist_cfg_issue = hist_cfg_busy_q && !hist_cfg_issued_q && !hist_pend_any;

  // ==========================================================================
  // Issue stage
  // ==========================================================================
  wire hist_issue = hist_pend_any || hist_cfg_issue;
  wire [ADDR_W-1:0] hist_issue_addr = hist_pend_any ? hist_grant_addr : hist_cfg_addr_q;
  wire [OP_W-1:0] hist_issue_op = hist_pend_any ? OP_COUNT : hist_cfg_op_q;

  reg hist_valid_s1;
  reg [OP_W-1:0] hist_op_s1;
  reg [ADDR_W-1:0] hist_addr_s1;
  reg hist_fwd_s1;

  wire hist_we;
  wire [COUNT_W-1:0] hist_wdata;
  reg [COUNT_W-1:0] hist_fwd_data_q;

  // The bin written in this cycle is read back stale, so the write is
  // forwarded to the next stage.
  wire hist_fwd = hist_we && (hist_addr_s1 == hist_issue_addr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_s1 <= 1'b0;
      hist_op_s1    <= OP_COUNT;
      hist_fwd_s1   <= 1'b0;
    end else begin
      hist_valid_s1 <= hist_issue;
      hist_op_s1    <= hist_issue_op;
      hist_fwd_s1   <= hist_issue && hist_fwd;
    end
  end

  always @(posedge clk) begin
    hist_addr_s1 <= hist_issue_addr;
    if (hist_we) begin
      hist_fwd_data_q <= hist_wdata;
    end
  end

  // ==========================================================================
  // Bin memory
  // ==========================================================================
  wire [COUNT_W-1:0] hist_rdata;

  ut_ram_1r1w #(
      .WIDTH (COUNT_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_bins (
      .clk    (clk),
      .re_i   (hist_issue),
      .raddr_i(hist_issue_addr),
      .rdata_o(hist_rdata),
      .we_i   (hist_we),
      .waddr_i(hist_addr_s1),
      .wdata_i(hist_wdata)
  );

  // ==========================================================================
  // Update stage
  // ==========================================================================
  wire [COUNT_W-1:0] hist_old = hist_fwd_s1 ? hist_fwd_data_q : hist_rdata;

  assign hist_we = hist_valid_s1 && (hist_op_s1 != OP_READ);
  assign hist_wdata = (hist_op_s1 == OP_WRITE) ? hist_cfg_data_q : (hist_old + 32'd1);

  wire hist_cfg_done = hist_valid_s1 && (hist_op_s1 != OP_COUNT);

  // ==========================================================================
  // Configuration answer
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_cfg_busy_q <= 1'b0;
      hist_cfg_issued_q <= 1'b0;
      cfg_ack_o <= 1'b0;
      cfg_err_o <= 1'b0;
      cfg_rdata_o <= {CFG_DATA_W{1'b0}};
    end else begin
      cfg_ack_o   <= 1'b0;
      cfg_err_o   <= 1'b0;
      cfg_rdata_o <= {CFG_DATA_W{1'b0}};
      if (hist_cfg_take && hist_cfg_refuse) begin
        cfg_ack_o <= 1'b1;
        cfg_err_o <= 1'b1;
      end else if (hist_cfg_take) begin
        hist_cfg_busy_q <= 1'b1;
      end
      if (hist_cfg_issue) begin
        hist_cfg_issued_q <= 1'b1;
      end
      if (hist_cfg_done) begin
        hist_cfg_busy_q <= 1'b0;
        hist_cfg_issued_q <= 1'b0;
        cfg_ack_o <= 1'b1;
        if (hist_op_s1 == OP_READ) begin
          cfg_rdata_o[COUNT_W-1:0] <= hist_old;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (hist_cfg_take) begin
      hist_cfg_op_q   <= cfg_i[CFG_WRITE] ? OP_WRITE : OP_READ;
      hist_cfg_addr_q <= hist_cfg_addr;
      hist_cfg_data_q <= cfg_i[CFG_DATA_LSB+:COUNT_W];
    end
  end

endmodule
