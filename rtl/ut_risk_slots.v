// ============================================================================
// ut_risk_slots.v : two-read two-write risk slot store
// ============================================================================

module ut_risk_slots (
    clk,
    rst_n,
    order_re_i,
    order_raddr_i,
    order_rdata_o,
    maint_re_i,
    maint_raddr_i,
    maint_rdata_o,
    order_we_i,
    order_waddr_i,
    order_wdata_i,
    maint_we_i,
    maint_waddr_i,
    maint_wdata_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // slots of one strategy, after the includes so that it defaults to the build's
  parameter SLOT_COUNT = UT_RISK_SLOTS / UT_STRATS;

  localparam SLOT_W = $clog2(SLOT_COUNT);
  localparam DATA_W = 64;

  input wire clk;
  input wire rst_n;
  input wire order_re_i;
  input wire [SLOT_W-1:0] order_raddr_i;
  output wire [DATA_W-1:0] order_rdata_o;
  input wire maint_re_i;
  input wire [SLOT_W-1:0] maint_raddr_i;
  output wire [DATA_W-1:0] maint_rdata_o;
  input wire order_we_i;
  input wire [SLOT_W-1:0] order_waddr_i;
  input wire [DATA_W-1:0] order_wdata_i;
  input wire maint_we_i;
  input wire [SLOT_W-1:0] maint_waddr_i;
  input wire [DATA_W-1:0] maint_wdata_i;

  // ==========================================================================
  // Live value table
  // ==========================================================================
  // Each write port owns one bank with a copy per read port. The table names
  // the bank that last wrote a slot, and the init bits stand in for a reset
  // of the RAMs. The caller never writes one slot from both ports at once.
  reg [SLOT_COUNT-1:0] sl_live_q;
  reg [SLOT_COUNT-1:0] sl_init_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_live_q <= {SLOT_COUNT{1'b0}};
      sl_init_q <= {SLOT_COUNT{1'b0}};
    end else begin
      if (order_we_i) begin
        sl_live_q[order_waddr_i] <= 1'b0;
        sl_init_q[order_waddr_i] <= 1'b1;
      end
      if (maint_we_i) begin
        sl_live_q[maint_waddr_i] <= 1'b1;
        sl_init_q[maint_waddr_i] <= 1'b1;
      end
    end
  end

  reg sl_order_live_s1;
  reg sl_order_init_s1;
  reg sl_maint_live_s1;
  reg sl_maint_init_s1;

  always @(posedge clk) begin
    sl_order_live_s1 <= sl_live_q[order_raddr_i];
    sl_order_init_s1 <= sl_init_q[order_raddr_i];
    sl_maint_live_s1 <= sl_live_q[maint_raddr_i];
    sl_maint_init_s1 <= sl_init_q[maint_raddr_i];
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  wire [DATA_W-1:0] sl_order_bank0;
  wire [DATA_W-1:0] sl_order_bank1;
  wire [DATA_W-1:0] sl_maint_bank0;
  wire [DATA_W-1:0] sl_maint_bank1;

  ut_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (SLOT_COUNT),
      .ADDR_W(SLOT_W)
  ) u_order_bank0 (
      .clk    (clk),
      .re_i   (order_re_i),
      .raddr_i(order_raddr_i),
      .rdata_o(sl_order_bank0),
      .we_i   (order_we_i),
      .waddr_i(order_waddr_i),
      .wdata_i(order_wdata_i)
  );

  ut_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (SLOT_COUNT),
      .ADDR_W(SLOT_W)
  ) u_order_bank1 (
      .clk    (clk),
      .re_i   (order_re_i),
      .raddr_i(order_raddr_i),
      .rdata_o(sl_order_bank1),
      .we_i   (maint_we_i),
      .waddr_i(maint_waddr_i),
      .wdata_i(maint_wdata_i)
  );

  ut_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (SLOT_COUNT),
      .ADDR_W(SLOT_W)
  ) u_maint_bank0 (
      .clk    (clk),
      .re_i   (maint_re_i),
      .raddr_i(maint_raddr_i),
      .rdata_o(sl_maint_bank0),
      .we_i   (order_we_i),
      .waddr_i(order_waddr_i),
      .wdata_i(order_wdata_i)
  );

  ut_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (SLOT_COUNT),
      .ADDR_W(SLOT_W)
  ) u_maint_bank1 (
      .clk    (clk),
      .re_i   (maint_re_i),
      .raddr_i(maint_raddr_i),
      .rdata_o(sl_maint_bank1),
      .we_i   (maint_we_i),
      .waddr_i(maint_waddr_i),
      .wdata_i(maint_wdata_i)
  );

  // ==========================================================================
  // Read select
  // ==========================================================================
  assign order_rdata_o = !sl_order_init_s1 ? {DATA_W{1'b0}} :
      (sl_order_live_s1 ? sl_order_bank1 : sl_order_bank0);
  assign maint_rdata_o = !sl_maint_init_s1 ? {DATA_W{1'b0}} :
      (sl_maint_live_s1 ? sl_maint_bank1 : sl_maint_bank0);

endmodule
