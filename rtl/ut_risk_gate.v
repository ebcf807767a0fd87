// ============================================================================
// ut_risk_gate.v : limit gate of one strategy
// ============================================================================

module ut_risk_gate (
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

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  // Declared after the includes, so that the counts default to the build's.
  // The slot count is this strategy's own share.
  parameter SLOT_COUNT = UT_RISK_SLOTS / UT_STRATS;
  parameter WAY_COUNT = UT_WAYS;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam SLOT_W = $clog2(SLOT_COUNT);
  localparam RJ_LANES = UT_FEEDS;
  localparam SLOT_DATA_W = 64;
  localparam LANES_ORD = UT_FEEDS * WAY_COUNT;

  localparam OP_W = 2;
  localparam [OP_W-1:0] OP_READ = RS_OP_READ;
  localparam [OP_W-1:0] OP_FILL = RS_OP_FILL;
  localparam [OP_W-1:0] OP_CANCEL = RS_OP_CANCEL;
  localparam [OP_W-1:0] OP_SET = RS_OP_SET;

  localparam LEVEL_W = 32;
  localparam THR_W = 34;
  localparam [THR_W-1:0] ONE_ORDER = 34'h1_0000;

  localparam RES_LANES = 2;
  localparam RES = 2 * RES_LANES;
  localparam RES_MAINT = 0;
  localparam RES_ORDER = 1;

  localparam CREDIT_W = 3;
  localparam [CREDIT_W-1:0] QUEUE_CREDITS = 3'd4;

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
  output reg host_done_o;
  output reg [SLOT_DATA_W-1:0] host_rdata_o;
  output reg pass_valid_o;
  output reg [ORD_W-1:0] pass_o;
  output reg [RJ_LANES-1:0] rj_valid_o;
  output reg [RJ_LANES*RJ_W-1:0] rj_o;

  // ==========================================================================
  // Frame verdicts
  // ==========================================================================
  // An unknown verdict is taken from the bus in whatever stage the order is,
  // and a known one is never taken again, because tags are reused.
  function automatic [ORD_W-1:0] snoop;
    input [ORD_W-1:0] ord;
    input [UT_PORTS-1:0] valid;
    input [UT_PORTS*VD_W-1:0] vd;
    integer port;
    reg [VD_W-1:0] verdict;
    begin
      snoop = ord;
      for (port = 0; port < UT_PORTS; port = port + 1) begin
        verdict = vd[port*VD_W+:VD_W];
        if (valid[port] && !ord[ORD_VD_KNOWN] &&
            (ord[ORD_PORT_LSB+:PORT_W] == port[PORT_W-1:0]) &&
            (ord[ORD_TAG_LSB+:TAG_W] == verdict[VD_TAG_LSB+:TAG_W])) begin
          snoop[ORD_VD_KNOWN] = 1'b1;
          snoop[ORD_VD_BAD]   = !verdict[VD_GOOD];
        end
        if (valid[port] && ord[ORD_LEG_DEP] && !ord[ORD_LEG_KNOWN] &&
            (ord[ORD_LEG_PORT_LSB+:PORT_W] == port[PORT_W-1:0]) &&
            (ord[ORD_LEG_TAG_LSB+:TAG_W] == verdict[VD_TAG_LSB+:TAG_W])) begin
          snoop[ORD_LEG_KNOWN] = 1'b1;
          snoop[ORD_LEG_BAD]   = !verdict[VD_GOOD];
        end
      end
    end
  endfunction

  function automatic frame_bad;
    input [ORD_W-1:0] ord;
    frame_bad = (ord[ORD_VD_KNOWN] && ord[ORD_VD_BAD]) ||
        (ord[ORD_LEG_DEP] && ord[ORD_LEG_KNOWN] && ord[ORD_LEG_BAD]);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // only the reported fields are read
  function automatic [RJ_W-1:0] reject_record;
    input [ORD_W-1:0] ord;
    input [3:0] reason;
    begin
      reject_record                        = {RJ_W{1'b0}};
      reject_record[RJ_STRAT_LSB+:STRAT_W] = ord[ORD_STRAT_LSB+:STRAT_W];
      reject_record[RJ_REASON_LSB+:4]      = reason;
      reject_record[RJ_SEQ_LSB+:SEQ_W]     = ord[ORD_SEQ_LSB+:SEQ_W];
      reject_record[RJ_QTY_LSB+:QTY_W]     = ord[ORD_QTY_LSB+:QTY_W];
      reject_record[RJ_PRICE_LSB+:PRICE_W] = ord[ORD_PRICE_LSB+:PRICE_W];
      reject_record[RJ_SOF_LSB+:STAMP_W]   = ord[ORD_SOF_LSB+:STAMP_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Order lanes of this strategy
  // ==========================================================================
  // The trigger unit sends at most one order per strategy and feed in a cycle,
  // so the lanes of one feed are ORed.
  wire [UT_FEEDS-1:0] rk_feed_valid;
  wire [UT_FEEDS*ORD_W-1:0] rk_feed_ord;

  genvar feed;
  generate
    for (feed = 0; feed < UT_FEEDS; feed = feed + 1) begin : g_feed
      reg feed_valid;
      reg [ORD_W-1:0] feed_ord;
      integer way;
      always @(*) begin
        feed_valid = 1'b0;
        feed_ord   = {ORD_W{1'b0}};
        for (way = 0; way < WAY_COUNT; way = way + 1) begin
          if (ord_valid_i[feed*WAY_COUNT+way] &&
              ord_i[(feed*WAY_COUNT+way)*ORD_W+ORD_STRAT_LSB+:STRAT_W] == strat_i) begin
            feed_valid = 1'b1;
            feed_ord   = feed_ord | ord_i[(feed*WAY_COUNT+way)*ORD_W+:ORD_W];
          end
        end
      end
      assign rk_feed_valid[feed] = feed_valid;
      assign rk_feed_ord[feed*ORD_W+:ORD_W] = feed_ord;
    end
  endgenerate

  // ==========================================================================
  // Order intake
  // ==========================================================================
  wire rk_order_s0;
  wire [ORD_W-1:0] rk_ord_s0;
  wire rk_early_rj_s0;
  wire [RJ_W-1:0] rk_early_rec_s0;

  generate
    if (UT_FEEDS > 1) begin : g_wait
      // Candidates in age order: the waiting order, feed 0, feed 1. The first
      // enters, the next waits a cycle, and a third is rejected as queue full.
      reg wait_valid_q;
      reg [ORD_W-1:0] wait_q;

      wire [ORD_W-1:0] held = snoop(wait_q, vd_valid_i, vd_i);
      wire [ORD_W-1:0] feed0 = snoop(rk_feed_ord[0+:ORD_W], vd_valid_i, vd_i);
      wire [ORD_W-1:0] feed1 = snoop(rk_feed_ord[ORD_W+:ORD_W], vd_valid_i, vd_i);
      wire have0 = rk_feed_valid[0];
      wire have1 = rk_feed_valid[1];

      wire first_valid = wait_valid_q || have0 || have1;
      wire [ORD_W-1:0] first = wait_valid_q ? held : (have0 ? feed0 : feed1);
      wire second_valid = wait_valid_q ? (have0 || have1) : (have0 && have1);
      wire [ORD_W-1:0] second = (wait_valid_q && have0) ? feed0 : feed1;
      wire third_valid = wait_valid_q && have0 && have1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_valid_q <= 1'b0;
        end else begin
          wait_valid_q <= second_valid;
        end
      end

      always @(posedge clk) begin
        if (second_valid) begin
          wait_q <= second;
        end
      end

      assign rk_order_s0     = first_valid;
      assign rk_ord_s0       = first;
      assign rk_early_rj_s0  = third_valid;
      assign rk_early_rec_s0 = reject_record(feed1, frame_bad(feed1) ? RJ_FRAME_BAD : RJ_QUEUE);
    end else begin : g_direct
      assign rk_order_s0     = rk_feed_valid[0];
      assign rk_ord_s0       = snoop(rk_feed_ord[0+:ORD_W], vd_valid_i, vd_i);
      assign rk_early_rj_s0  = 1'b0;
      assign rk_early_rec_s0 = {RJ_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Releases and host operations
  // ==========================================================================
  reg rk_host_busy_q;
  wire rk_host_take;
  wire rk_rel_take;
  wire [SLOT_W-1:0] rk_rel_slot;
  wire [QTY_W-1:0] rk_rel_qty;

  ut_risk_relq #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_relq (
      .clk          (clk),
      .rst_n        (rst_n),
      .txb_valid_i  (txb_valid_i),
      .txb_i        (txb_i),
      .sched_valid_i(sched_valid_i),
      .sched_i      (sched_i),
      .sched_ready_o(sched_ready_o),
      .host_req_i   (host_req_i && !rk_host_busy_q),
      .host_take_o  (rk_host_take),
      .rel_valid_o  (rk_rel_take),
      .slot_o       (rk_rel_slot),
      .qty_o        (rk_rel_qty)
  );

  // ==========================================================================
  // Stage 0: slot reads and early checks
  // ==========================================================================
  // Orders run in the order lane. Releases and host operations run beside
  // them in the maintenance lane, which applies after the order of its cycle.
  wire rk_maint_s0 = rk_rel_take || rk_host_take;
  wire [OP_W-1:0] rk_mop_s0 = rk_host_take ? host_op_i : OP_CANCEL;
  wire [SLOT_W-1:0] rk_mslot_s0 = rk_host_take ? host_slot_i : rk_rel_slot;
  wire [QTY_W-1:0] rk_mqty_s0 = rk_host_take ? host_qty_i : rk_rel_qty;

  wire [SLOT_W-1:0] rk_slot_s0 = rk_ord_s0[ORD_RSLOT_LSB+:SLOT_W];
  wire [QTY_W-1:0] rk_qty_s0 = rk_ord_s0[ORD_QTY_LSB+:QTY_W];
  wire [PRICE_W-1:0] rk_price_s0 = rk_ord_s0[ORD_PRICE_LSB+:PRICE_W];
  wire [PRICE_W-1:0] rk_mid_s0 = rk_ord_s0[ORD_MID_LSB+:PRICE_W];
  wire rk_qty_bad_s0 = (rk_qty_s0 == {QTY_W{1'b0}}) || (rk_qty_s0 > max_qty_i);

  // The magnitude is taken as one's complement here and the missing +1 is
  // added back as +qty in the notional sum, to keep the carry out of stage 0.
  wire rk_neg_s0 = rk_price_s0[PRICE_W-1];
  wire [PRICE_W-1:0] rk_mag_s0 = rk_neg_s0 ? ~rk_price_s0 : rk_price_s0;

  wire signed [PRICE_W:0] rk_band_diff_s0 = $signed(
      {rk_price_s0[PRICE_W-1], rk_price_s0}
  ) - $signed(
      {rk_mid_s0[PRICE_W-1], rk_mid_s0}
  );

  wire signed [THR_W-1:0] rk_exp_room_s0 = $signed(
      {2'b00, max_exposure_i}
  ) - $signed(
      {2'b00, rk_qty_s0}
  );
  wire signed [THR_W:0] rk_pos_minus_s0 = $signed(
      {3'b000, max_position_i}
  ) - $signed(
      {3'b000, rk_qty_s0}
  );
  wire signed [THR_W:0] rk_pos_plus_s0 = $signed(
      {3'b000, max_position_i}
  ) + $signed(
      {3'b000, rk_qty_s0}
  );
  wire signed [THR_W:0] rk_pos_back_s0 = $signed(
      {3'b000, rk_qty_s0}
  ) - $signed(
      {3'b000, max_position_i}
  );

  // --------------------------------------------------------------------------
  // Stage 1 registers
  // --------------------------------------------------------------------------
  reg rk_order_s1;
  reg [SLOT_W-1:0] rk_slot_s1;
  reg [QTY_W-1:0] rk_qty_s1;
  reg rk_side_s1;
  reg [ORD_W-1:0] rk_ord_s1;
  reg rk_kill_s1;
  reg rk_qty_bad_s1;
  reg rk_neg_s1;
  reg [PRICE_W-1:0] rk_mag_s1;
  reg signed [PRICE_W:0] rk_band_diff_s1;
  reg signed [THR_W-1:0] rk_exp_room_s1;
  reg signed [THR_W:0] rk_pos_minus_s1;
  reg signed [THR_W:0] rk_pos_plus_s1;
  reg signed [THR_W:0] rk_pos_back_s1;

  reg rk_maint_s1;
  reg rk_mhost_s1;
  reg [OP_W-1:0] rk_mop_s1;
  reg [SLOT_W-1:0] rk_mslot_s1;
  reg [QTY_W-1:0] rk_mqty_s1;
  reg rk_mside_s1;
  reg [31:0] rk_mpos_s1;

  reg rk_early_rj_s1;
  reg [RJ_W-1:0] rk_early_rec_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rk_order_s1    <= 1'b0;
      rk_maint_s1    <= 1'b0;
      rk_mhost_s1    <= 1'b0;
      rk_early_rj_s1 <= 1'b0;
    end else begin
      rk_order_s1    <= rk_order_s0;
      rk_maint_s1    <= rk_maint_s0;
      rk_mhost_s1    <= rk_host_take;
      rk_early_rj_s1 <= rk_early_rj_s0;
    end
  end

  always @(posedge clk) begin
    rk_slot_s1      <= rk_slot_s0;
    rk_qty_s1       <= rk_qty_s0;
    rk_side_s1      <= rk_ord_s0[ORD_SIDE];
    rk_ord_s1       <= rk_ord_s0;
    rk_kill_s1      <= kill_i;
    rk_qty_bad_s1   <= rk_qty_bad_s0;
    rk_neg_s1       <= rk_neg_s0;
    rk_mag_s1       <= rk_mag_s0;
    rk_band_diff_s1 <= rk_band_diff_s0;
    rk_exp_room_s1  <= rk_exp_room_s0;
    rk_pos_minus_s1 <= rk_pos_minus_s0;
    rk_pos_plus_s1  <= rk_pos_plus_s0;
    rk_pos_back_s1  <= rk_pos_back_s0;
    rk_mop_s1       <= rk_mop_s0;
    rk_mslot_s1     <= rk_mslot_s0;
    rk_mqty_s1      <= rk_mqty_s0;
    rk_mside_s1     <= host_side_i;
    rk_mpos_s1      <= host_pos_i;
    rk_early_rec_s1 <= rk_early_rec_s0;
  end

  // ==========================================================================
  // Slot store and results
  // ==========================================================================
  wire [SLOT_DATA_W-1:0] rk_ram_order;
  wire [SLOT_DATA_W-1:0] rk_ram_maint;

  // Results of the last two cycles, newest first and the maintenance lane
  // first within a cycle (entry 2*age+lane). One cycle never writes one slot
  // from both lanes.
  reg [RES-1:0] rk_res_valid_q;
  reg [RES*SLOT_W-1:0] rk_res_slot_q;
  reg [RES*SLOT_DATA_W-1:0] rk_res_value_q;

  ut_risk_slots #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .order_re_i   (rk_order_s0),
      .order_raddr_i(rk_slot_s0),
      .order_rdata_o(rk_ram_order),
      .maint_re_i   (rk_maint_s0),
      .maint_raddr_i(rk_mslot_s0),
      .maint_rdata_o(rk_ram_maint),
      .order_we_i   (rk_res_valid_q[RES_ORDER]),
      .order_waddr_i(rk_res_slot_q[RES_ORDER*SLOT_W+:SLOT_W]),
      .order_wdata_i(rk_res_value_q[RES_ORDER*SLOT_DATA_W+:SLOT_DATA_W]),
      .maint_we_i   (rk_res_valid_q[RES_MAINT]),
      .maint_waddr_i(rk_res_slot_q[RES_MAINT*SLOT_W+:SLOT_W]),
      .maint_wdata_i(rk_res_value_q[RES_MAINT*SLOT_DATA_W+:SLOT_DATA_W])
  );

  // The newest matching result of the first ENTRIES entries, else the base.
  function automatic [SLOT_DATA_W-1:0] forward;
    input [SLOT_W-1:0] slot;
    input [SLOT_DATA_W-1:0] base;
    input [RES-1:0] valid;
    input [RES*SLOT_W-1:0] slots;
    input [RES*SLOT_DATA_W-1:0] values;
    input integer entries;
    integer entry;
    begin
      forward = base;
      for (entry = RES - 1; entry >= 0; entry = entry - 1) begin
        if (entry < entries && valid[entry] && slots[entry*SLOT_W+:SLOT_W] == slot) begin
          forward = values[entry*SLOT_DATA_W+:SLOT_DATA_W];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Stage 1: forwarding, partial products, band magnitude
  // ==========================================================================
  // The results of one and two cycles back are being written or were written
  // in the read cycle, so neither is in the read data.
  wire [SLOT_DATA_W-1:0] rk_base_s1 = forward(
      rk_slot_s1, rk_ram_order, rk_res_valid_q, rk_res_slot_q, rk_res_value_q, RES
  );
  wire [SLOT_DATA_W-1:0] rk_mbase_s1 = forward(
      rk_mslot_s1, rk_ram_maint, rk_res_valid_q, rk_res_slot_q, rk_res_value_q, RES
  );

  wire [47:0] rk_prod_hi_s1 = rk_mag_s1[31:16] * rk_qty_s1;
  wire [47:0] rk_prod_lo_s1 = rk_mag_s1[15:0] * rk_qty_s1;
  wire [PRICE_W:0] rk_band_abs_s1 = rk_band_diff_s1[PRICE_W] ? -rk_band_diff_s1 : rk_band_diff_s1;
  wire signed [THR_W:0] rk_pos_hi_s1 = rk_side_s1 ? rk_pos_plus_s1 : rk_pos_minus_s1;
  wire signed [THR_W:0] rk_pos_lo_s1 = rk_side_s1 ? rk_pos_back_s1 : -rk_pos_plus_s1;

  // same-slot pair: the maintenance operation will see the order's result
  wire rk_pair_s1 = rk_order_s1 && rk_maint_s1 && (rk_slot_s1 == rk_mslot_s1);
  wire signed [QTY_W:0] rk_pair_diff_s1 = $signed({1'b0, rk_mqty_s1}) - $signed({1'b0, rk_qty_s1});

  // --------------------------------------------------------------------------
  // Stage 2 registers
  // --------------------------------------------------------------------------
  reg rk_order_s2;
  reg [SLOT_W-1:0] rk_slot_s2;
  reg [QTY_W-1:0] rk_qty_s2;
  reg [ORD_W-1:0] rk_ord_s2;
  reg [SLOT_DATA_W-1:0] rk_base_s2;
  reg rk_kill_s2;
  reg rk_qty_bad_s2;
  reg rk_neg_s2;
  reg [47:0] rk_prod_hi_s2;
  reg [47:0] rk_prod_lo_s2;
  reg [PRICE_W:0] rk_band_abs_s2;
  reg signed [THR_W-1:0] rk_exp_room_s2;
  reg signed [THR_W:0] rk_pos_hi_s2;
  reg signed [THR_W:0] rk_pos_lo_s2;

  reg rk_maint_s2;
  reg rk_mhost_s2;
  reg [OP_W-1:0] rk_mop_s2;
  reg [SLOT_W-1:0] rk_mslot_s2;
  reg [QTY_W-1:0] rk_mqty_s2;
  reg rk_mside_s2;
  reg [31:0] rk_mpos_s2;
  reg [SLOT_DATA_W-1:0] rk_mbase_s2;
  reg rk_pair_s2;
  reg signed [QTY_W:0] rk_pair_diff_s2;

  reg rk_early_rj_s2;
  reg [RJ_W-1:0] rk_early_rec_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rk_order_s2    <= 1'b0;
      rk_maint_s2    <= 1'b0;
      rk_mhost_s2    <= 1'b0;
      rk_pair_s2     <= 1'b0;
      rk_early_rj_s2 <= 1'b0;
    end else begin
      rk_order_s2    <= rk_order_s1;
      rk_maint_s2    <= rk_maint_s1;
      rk_mhost_s2    <= rk_mhost_s1;
      rk_pair_s2     <= rk_pair_s1;
      rk_early_rj_s2 <= rk_early_rj_s1;
    end
  end

  always @(posedge clk) begin
    rk_slot_s2      <= rk_slot_s1;
    rk_qty_s2       <= rk_qty_s1;
    rk_ord_s2       <= snoop(rk_ord_s1, vd_valid_i, vd_i);
    rk_base_s2      <= rk_base_s1;
    rk_kill_s2      <= rk_kill_s1;
    rk_qty_bad_s2   <= rk_qty_bad_s1;
    rk_neg_s2       <= rk_neg_s1;
    rk_prod_hi_s2   <= rk_prod_hi_s1;
    rk_prod_lo_s2   <= rk_prod_lo_s1;
    rk_band_abs_s2  <= rk_band_abs_s1;
    rk_exp_room_s2  <= rk_exp_room_s1;
    rk_pos_hi_s2    <= rk_pos_hi_s1;
    rk_pos_lo_s2    <= rk_pos_lo_s1;
    rk_mop_s2       <= rk_mop_s1;
    rk_mslot_s2     <= rk_mslot_s1;
    rk_mqty_s2      <= rk_mqty_s1;
    rk_mside_s2     <= rk_mside_s1;
    rk_mpos_s2      <= rk_mpos_s1;
    rk_mbase_s2     <= rk_mbase_s1;
    rk_pair_diff_s2 <= rk_pair_diff_s1;
    rk_early_rec_s2 <= rk_early_rec_s1;
  end

  // ==========================================================================
  // Stage 2: order checks
  // ==========================================================================
  wire [ORD_W-1:0] rk_ord_now_s2 = snoop(rk_ord_s2, vd_valid_i, vd_i);

  wire [SLOT_DATA_W-1:0] rk_value_s2 = forward(
      rk_slot_s2, rk_base_s2, rk_res_valid_q, rk_res_slot_q, rk_res_value_q, RES_LANES
  );
  wire [QTY_W-1:0] rk_exp_s2 = rk_value_s2[31:0];
  wire [31:0] rk_pos_s2 = rk_value_s2[63:32];

  // notional as a sign of limit minus product, one carry chain
  /* verilator lint_off UNUSEDSIGNAL */  // only the borrow is used
  wire [64:0] rk_notional_margin = {1'b0, max_notional_i} - {1'b0, rk_prod_hi_s2, 16'd0} -
      {17'd0, rk_prod_lo_s2} - {33'd0, rk_neg_s2 ? rk_qty_s2 : {QTY_W{1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */

  wire rk_notional_over = rk_notional_margin[64];
  wire rk_band_over = rk_band_abs_s2 > {1'b0, band_i};
  wire rk_exp_over = $signed({2'b00, rk_exp_s2}) > rk_exp_room_s2;
  wire signed [THR_W:0] rk_pos_wide = {{3{rk_pos_s2[31]}}, rk_pos_s2};
  wire rk_pos_over = (rk_pos_wide > rk_pos_hi_s2) || (rk_pos_wide < rk_pos_lo_s2);

  // token bucket, level in 1/65536 orders
  reg [LEVEL_W-1:0] rk_level_q;
  wire rk_bucket_empty = (rk_level_q[LEVEL_W-1:16] == 16'd0);

  // scheduler queue credits
  reg [CREDIT_W-1:0] rk_credit_q;
  wire rk_credit_none = (rk_credit_q == {CREDIT_W{1'b0}});

  reg [3:0] rk_reason_s2;
  always @(*) begin
    if (frame_bad(rk_ord_now_s2)) begin
      rk_reason_s2 = RJ_FRAME_BAD;
    end else if (rk_kill_s2) begin
      rk_reason_s2 = RJ_KILL;
    end else if (rk_qty_bad_s2) begin
      rk_reason_s2 = RJ_MAX_QTY;
    end else if (rk_notional_over) begin
      rk_reason_s2 = RJ_NOTIONAL;
    end else if (rk_band_over) begin
      rk_reason_s2 = RJ_BAND;
    end else if (rk_exp_over) begin
      rk_reason_s2 = RJ_EXPOSURE;
    end else if (rk_pos_over) begin
      rk_reason_s2 = RJ_POSITION;
    end else if (rk_bucket_empty) begin
      rk_reason_s2 = RJ_BUCKET;
    end else if (rk_credit_none) begin
      rk_reason_s2 = RJ_QUEUE;
    end else begin
      rk_reason_s2 = 4'd0;
    end
  end

  wire rk_pass_s2 = rk_order_s2 && (rk_reason_s2 == 4'd0);
  wire rk_reject_s2 = rk_order_s2 && (rk_reason_s2 != 4'd0);
  wire [QTY_W-1:0] rk_exp_more = rk_exp_s2 + rk_qty_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rk_credit_q <= QUEUE_CREDITS;
    end else begin
      rk_credit_q <= rk_credit_q - {{(CREDIT_W - 1) {1'b0}}, rk_pass_s2} +
          {{(CREDIT_W - 1) {1'b0}}, sq_credit_i};
    end
  end

  // ==========================================================================
  // Stage 2: maintenance operation
  // ==========================================================================
  // Both outcomes of a same-slot order are worked out in parallel and the
  // order's verdict picks one, to keep the chain to a single add.
  wire [SLOT_DATA_W-1:0] rk_mvalue_s2 = forward(
      rk_mslot_s2, rk_mbase_s2, rk_res_valid_q, rk_res_slot_q, rk_res_value_q, RES_LANES
  );
  wire [QTY_W-1:0] rk_mexp_s2 = rk_mvalue_s2[31:0];
  wire [31:0] rk_mpos_now_s2 = rk_mvalue_s2[63:32];

  wire [QTY_W:0] rk_mless = {1'b0, rk_mexp_s2} - {1'b0, rk_mqty_s2};
  wire [QTY_W-1:0] rk_mfloor = rk_mless[QTY_W] ? {QTY_W{1'b0}} : rk_mless[QTY_W-1:0];
  // after a passing order the exposure is exp + order qty - release qty
  /* verilator lint_off UNUSEDSIGNAL */  // the top bit only gives the sign
  wire signed [QTY_W+1:0] rk_mless_pair = $signed(
      {2'b00, rk_mexp_s2}
  ) - $signed(
      {rk_pair_diff_s2[QTY_W], rk_pair_diff_s2}
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QTY_W-1:0] rk_mfloor_pair = rk_mless_pair[QTY_W+1] ? {QTY_W{1'b0}} :
      rk_mless_pair[QTY_W-1:0];
  wire [31:0] rk_mpos_fill = rk_mside_s2 ? rk_mpos_now_s2 - rk_mqty_s2 :
      rk_mpos_now_s2 + rk_mqty_s2;

  reg [SLOT_DATA_W-1:0] rk_mnew_alone;
  reg [SLOT_DATA_W-1:0] rk_mnew_pair;
  always @(*) begin
    case (rk_mop_s2)
      OP_FILL: begin
        rk_mnew_alone = {rk_mpos_fill, rk_mfloor};
        rk_mnew_pair  = {rk_mpos_fill, rk_mfloor_pair};
      end
      OP_CANCEL: begin
        rk_mnew_alone = {rk_mpos_now_s2, rk_mfloor};
        rk_mnew_pair  = {rk_mpos_now_s2, rk_mfloor_pair};
      end
      OP_SET: begin
        rk_mnew_alone = {rk_mpos_s2, rk_mqty_s2};
        rk_mnew_pair  = {rk_mpos_s2, rk_mqty_s2};
      end
      default: begin
        rk_mnew_alone = rk_mvalue_s2;
        rk_mnew_pair  = {rk_mpos_now_s2, rk_exp_more};
      end
    endcase
  end

  wire rk_pair_pass_s2 = rk_pair_s2 && rk_pass_s2;
  wire [SLOT_DATA_W-1:0] rk_mnew_s2 = rk_pair_pass_s2 ? rk_mnew_pair : rk_mnew_alone;

  // ==========================================================================
  // Token bucket
  // ==========================================================================
  // Thresholds are registered from the limit registers, so the bucket uses
  // a new rate or depth one cycle after the registers change.
  reg [LEVEL_W-1:0] rk_cap_q;
  reg [LEVEL_W:0] rk_rate_q;
  reg signed [THR_W-1:0] rk_rate_take_q;
  reg signed [THR_W-1:0] rk_thr_keep_q;
  reg signed [THR_W-1:0] rk_thr_take_q;

  wire [LEVEL_W-1:0] rk_cap_d = {bucket_depth_i, 16'd0};
  wire signed [THR_W-1:0] rk_thr_keep_d = $signed(
      {2'b00, rk_cap_d}
  ) - $signed(
      {2'b00, bucket_rate_i}
  );
  wire signed [THR_W-1:0] rk_thr_take_d = $signed(
      {1'b0, {1'b0, bucket_depth_i} + 17'd1, 16'd0}
  ) - $signed(
      {2'b00, bucket_rate_i}
  );
  wire signed [THR_W-1:0] rk_rate_take_d = $signed({2'b00, bucket_rate_i}) - $signed(ONE_ORDER);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rk_cap_q       <= {LEVEL_W{1'b0}};
      rk_rate_q      <= {(LEVEL_W + 1) {1'b0}};
      rk_rate_take_q <= {THR_W{1'b0}};
      rk_thr_keep_q  <= {THR_W{1'b0}};
      rk_thr_take_q  <= {THR_W{1'b0}};
    end else begin
      rk_cap_q       <= rk_cap_d;
      rk_rate_q      <= {1'b0, bucket_rate_i};
      rk_rate_take_q <= rk_rate_take_d;
      rk_thr_keep_q  <= rk_thr_keep_d;
      rk_thr_take_q  <= rk_thr_take_d;
    end
  end

  wire signed [THR_W-1:0] rk_level_wide = $signed({2'b00, rk_level_q});
  // Unclamped sums stay below the cap, so their top bits are zero when used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEVEL_W:0] rk_level_keep = {1'b0, rk_level_q} + rk_rate_q;
  wire signed [THR_W-1:0] rk_level_take = rk_level_wide + rk_rate_take_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LEVEL_W-1:0] rk_next_keep = (rk_level_wide > rk_thr_keep_q) ? rk_cap_q :
      rk_level_keep[LEVEL_W-1:0];
  wire [LEVEL_W-1:0] rk_next_take = (rk_level_wide > rk_thr_take_q) ? rk_cap_q :
      rk_level_take[LEVEL_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rk_level_q <= {LEVEL_W{1'b0}};
    end else begin
      rk_level_q <= rk_pass_s2 ? rk_next_take : rk_next_keep;
    end
  end

  // ==========================================================================
  // Write-back and forwarding registers
  // ==========================================================================
  // A passing order whose slot is also in the maintenance lane is not
  // written, because the maintenance result already holds it.
  wire rk_owrite_s2 = rk_pass_s2 && !rk_pair_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rk_res_valid_q <= {RES{1'b0}};
      rk_res_slot_q  <= {(RES * SLOT_W) {1'b0}};
    end else begin
      rk_res_valid_q <= {rk_res_valid_q[0+:RES_LANES], rk_owrite_s2, rk_maint_s2};
      rk_res_slot_q  <= {rk_res_slot_q[0+:RES_LANES*SLOT_W], rk_slot_s2, rk_mslot_s2};
    end
  end

  always @(posedge clk) begin
    rk_res_value_q <= {
      rk_res_value_q[0+:RES_LANES*SLOT_DATA_W], rk_pos_s2, rk_exp_more, rk_mnew_s2
    };
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  wire [RSLOT_W-1:0] rk_global_slot = {strat_i[RSLOT_W-SLOT_W-1:0], rk_slot_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_o   <= 1'b0;
      rj_valid_o     <= {RJ_LANES{1'b0}};
      host_done_o    <= 1'b0;
      rk_host_busy_q <= 1'b0;
    end else begin
      pass_valid_o  <= rk_pass_s2;
      rj_valid_o[0] <= rk_reject_s2;
      if (RJ_LANES > 1) begin
        rj_valid_o[RJ_LANES-1] <= rk_early_rj_s2;
      end
      host_done_o <= rk_maint_s2 && rk_mhost_s2;
      if (rk_host_take) begin
        rk_host_busy_q <= 1'b1;
      end else if (host_done_o) begin
        rk_host_busy_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    pass_o                         <= rk_ord_now_s2;
    pass_o[ORD_RSLOT_LSB+:RSLOT_W] <= rk_global_slot;
    host_rdata_o                   <= rk_mnew_s2;
    rj_o[0+:RJ_W]                  <= reject_record(rk_ord_now_s2, rk_reason_s2);
    if (RJ_LANES > 1) begin
      rj_o[(RJ_LANES-1)*RJ_W+:RJ_W] <= rk_early_rec_s2;
    end
  end

endmodule
