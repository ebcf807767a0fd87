// ============================================================================
// ut_risk_gate.v : limit gate of one strategy
// ============================================================================

module ut_risk_gate #(
    parameter STRAT = 0
) (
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
    rel_valid_i,
    rel_i,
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
  // Constants
  // --------------------------------------------------------------------------
  localparam SHARE = UT_RISK_SLOTS / UT_STRATS;
  localparam SLOT_W = $clog2(SHARE);
  localparam LANES_IN = UT_ORDER_PORTS + 1;
  localparam SLOT_DATA_W = 64;
  localparam [STRAT_W-1:0] STRAT_ID = STRAT;

  localparam OP_W = 3;
  localparam [OP_W-1:0] OP_READ = {1'b0, RS_OP_READ};
  localparam [OP_W-1:0] OP_FILL = {1'b0, RS_OP_FILL};
  localparam [OP_W-1:0] OP_CANCEL = {1'b0, RS_OP_CANCEL};
  localparam [OP_W-1:0] OP_SET = {1'b0, RS_OP_SET};
  localparam [OP_W-1:0] OP_ORDER = 3'd4;

  localparam LEVEL_W = 32;
  localparam THR_W = 34;
  localparam [THR_W-1:0] ONE_ORDER = 34'h1_0000;

  localparam QUEUE_W = SEQ_W + QTY_W + PRICE_W;
  localparam QUEUE_DEPTH = 4;

  input wire clk;
  input wire rst_n;
  input wire [UT_FEEDS-1:0] ord_valid_i;
  input wire [UT_FEEDS*ORD_W-1:0] ord_i;
  input wire [31:0] max_qty_i;
  input wire [63:0] max_notional_i;
  input wire [31:0] band_i;
  input wire [31:0] max_exposure_i;
  input wire [31:0] max_position_i;
  input wire [31:0] bucket_rate_i;
  input wire [15:0] bucket_depth_i;
  input wire kill_i;
  input wire [LANES_IN-1:0] rel_valid_i;
  input wire [LANES_IN*REL_W-1:0] rel_i;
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
  output reg rj_valid_o;
  output reg [RJ_W-1:0] rj_o;

  // ==========================================================================
  // Order intake
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // only the reject fields are queued
  function automatic [QUEUE_W-1:0] queue_entry;
    input [ORD_W-1:0] ord;
    queue_entry = {ord[ORD_PRICE_LSB+:PRICE_W], ord[ORD_QTY_LSB+:QTY_W], ord[ORD_SEQ_LSB+:SEQ_W]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire rk_rel_pending;
  wire rk_rel_urgent;
  wire [SLOT_W-1:0] rk_rel_slot;
  wire [QTY_W-1:0] rk_rel_qty;

  // An urgent release takes the cycle even when an order is present, because
  // orders cannot wait and the release queues must never overflow.
  wire rk_steal = rk_rel_urgent;

  wire rk_order_s0;
  wire [ORD_W-1:0] rk_ord_s0;
  wire rk_queue_a;
  wire [QUEUE_W-1:0] rk_queue_a_data;
  /* verilator lint_off UNUSEDSIGNAL */  // no second feed in the quote build
  wire rk_queue_b;
  wire [QUEUE_W-1:0] rk_queue_b_data;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (UT_FEEDS > 1) begin : g_skid
      // Candidates in age order: the skid order, feed 0, feed 1. The first
      // enters, the next waits in the skid, any other is rejected.
      reg skid_valid_q;
      reg [ORD_W-1:0] skid_q;

      wire [ORD_W-1:0] feed0 = ord_i[0+:ORD_W];
      wire [ORD_W-1:0] feed1 = ord_i[ORD_W+:ORD_W];
      wire have0 = ord_valid_i[0];
      wire have1 = ord_valid_i[1];

      wire first_valid = skid_valid_q || have0 || have1;
      wire [ORD_W-1:0] first = skid_valid_q ? skid_q : (have0 ? feed0 : feed1);
      wire second_valid = skid_valid_q ? (have0 || have1) : (have0 && have1);
      wire [ORD_W-1:0] second = (skid_valid_q && have0) ? feed0 : feed1;
      wire third_valid = skid_valid_q && have0 && have1;

      wire skid_next_valid = rk_steal ? first_valid : second_valid;
      wire [ORD_W-1:0] skid_next = rk_steal ? first : second;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          skid_valid_q <= 1'b0;
        end else begin
          skid_valid_q <= skid_next_valid;
        end
      end

      always @(posedge clk) begin
        if (skid_next_valid) begin
          skid_q <= skid_next;
        end
      end

      assign rk_order_s0     = first_valid && !rk_steal;
      assign rk_ord_s0       = first;
      assign rk_queue_a      = rk_steal ? second_valid : third_valid;
      assign rk_queue_a_data = rk_steal ? queue_entry(second) : queue_entry(feed1);
      assign rk_queue_b      = rk_steal && third_valid;
      assign rk_queue_b_data = queue_entry(feed1);
    end else begin : g_direct
      assign rk_order_s0     = ord_valid_i[0] && !rk_steal;
      assign rk_ord_s0       = ord_i[0+:ORD_W];
      assign rk_queue_a      = ord_valid_i[0] && rk_steal;
      assign rk_queue_a_data = queue_entry(ord_i[0+:ORD_W]);
      assign rk_queue_b      = 1'b0;
      assign rk_queue_b_data = {QUEUE_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Release queues
  // ==========================================================================
  wire rk_rel_take = rk_rel_pending && (rk_steal || !rk_order_s0);

  ut_risk_relq u_relq (
      .clk        (clk),
      .rst_n      (rst_n),
      .rel_valid_i(rel_valid_i),
      .rel_i      (rel_i),
      .take_i     (rk_rel_take),
      .pending_o  (rk_rel_pending),
      .urgent_o   (rk_rel_urgent),
      .slot_o     (rk_rel_slot),
      .qty_o      (rk_rel_qty)
  );

  // ==========================================================================
  // Stage 0: operation select, slot read, early checks
  // ==========================================================================
  reg rk_host_busy_q;
  wire rk_host_take = host_req_i && !rk_host_busy_q && !rk_order_s0 && !rk_rel_pending;

  reg rk_valid_s0;
  reg [OP_W-1:0] rk_op_s0;
  reg [SLOT_W-1:0] rk_slot_s0;
  reg [QTY_W-1:0] rk_qty_s0;
  reg rk_side_s0;

  always @(*) begin
    rk_valid_s0 = 1'b1;
    rk_op_s0    = OP_ORDER;
    rk_slot_s0  = rk_ord_s0[ORD_RSLOT_LSB+:SLOT_W];
    rk_qty_s0   = rk_ord_s0[ORD_QTY_LSB+:QTY_W];
    rk_side_s0  = rk_ord_s0[ORD_SIDE];
    if (rk_order_s0) begin
      rk_op_s0 = OP_ORDER;
    end else if (rk_rel_take) begin
      rk_op_s0   = OP_CANCEL;
      rk_slot_s0 = rk_rel_slot;
      rk_qty_s0  = rk_rel_qty;
    end else if (rk_host_take) begin
      rk_op_s0   = {1'b0, host_op_i};
      rk_slot_s0 = host_slot_i;
      rk_qty_s0  = host_qty_i;
      rk_side_s0 = host_side_i;
    end else begin
      rk_valid_s0 = 1'b0;
    end
  end

  // order arithmetic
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

  // slot valid bits stand in for a reset of the slot RAM
  reg [SHARE-1:0] rk_slot_init_q;

  // --------------------------------------------------------------------------
  // Stage 1 registers
  // --------------------------------------------------------------------------
  reg rk_valid_s1;
  reg [OP_W-1:0] rk_op_s1;
  reg rk_host_s1;
  reg [SLOT_W-1:0] rk_slot_s1;
  reg [QTY_W-1:0] rk_qty_s1;
  reg rk_side_s1;
  reg [31:0] rk_pos_arg_s1;
  reg [ORD_W-1:0] rk_ord_s1;
  reg rk_init_s1;
  reg rk_kill_s1;
  reg rk_qty_bad_s1;
  reg rk_neg_s1;
  reg [PRICE_W-1:0] rk_mag_s1;
  reg signed [PRICE_W:0] rk_band_diff_s1;
  reg signed [THR_W-1:0] rk_exp_room_s1;
  reg signed [THR_W:0] rk_pos_minus_s1;
  reg signed [THR_W:0] rk_pos_plus_s1;
  reg signed [THR_W:0] rk_pos_back_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rk_valid_s1 <= 1'b0;
      rk_op_s1    <= OP_READ;
      rk_host_s1  <= 1'b0;
      rk_slot_s1  <= {SLOT_W{1'b0}};
    end else begin
      rk_valid_s1 <= rk_valid_s0;
      rk_op_s1    <= rk_op_s0;
      rk_host_s1  <= rk_host_take;
      rk_slot_s1  <= rk_slot_s0;
    end
  end

  always @(posedge clk) begin
    rk_qty_s1       <= rk_qty_s0;
    rk_side_s1      <= rk_side_s0;
    rk_pos_arg_s1   <= host_pos_i;
    rk_ord_s1       <= rk_ord_s0;
    rk_init_s1      <= rk_slot_init_q[rk_slot_s0];
    rk_kill_s1      <= kill_i;
    rk_qty_bad_s1   <= rk_qty_bad_s0;
    rk_neg_s1       <= rk_neg_s0;
    rk_mag_s1       <= rk_mag_s0;
    rk_band_diff_s1 <= rk_band_diff_s0;
    rk_exp_room_s1  <= rk_exp_room_s0;
    rk_pos_minus_s1 <= rk_pos_minus_s0;
    rk_pos_plus_s1  <= rk_pos_plus_s0;
    rk_pos_back_s1  <= rk_pos_back_s0;
  end

  // ==========================================================================
  // Slot memory and write-back
  // ==========================================================================
  wire [SLOT_DATA_W-1:0] rk_ram_rdata;
  reg rk_res_valid_q;
  reg [SLOT_W-1:0] rk_res_slot_q;
  reg [SLOT_DATA_W-1:0] rk_res_value_q;
  reg rk_res2_valid_q;
  reg [SLOT_W-1:0] rk_res2_slot_q;
  reg [SLOT_DATA_W-1:0] rk_res2_value_q;

  ut_ram_1r1w #(
      .WIDTH (SLOT_DATA_W),
      .DEPTH (SHARE),
      .ADDR_W(SLOT_W)
  ) u_slots (
      .clk    (clk),
      .re_i   (rk_valid_s0),
      .raddr_i(rk_slot_s0),
      .rdata_o(rk_ram_rdata),
      .we_i   (rk_res_valid_q),
      .waddr_i(rk_res_slot_q),
      .wdata_i(rk_res_value_q)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rk_slot_init_q <= {SHARE{1'b0}};
    end else if (rk_res_valid_q) begin
      rk_slot_init_q[rk_res_slot_q] <= 1'b1;
    end
  end

  // ==========================================================================
  // Stage 1: forwarding, partial products, band magnitude
  // ==========================================================================
  // The op two ahead is writing the RAM now and the op three ahead wrote it
  // in the read cycle, so neither is in the read data.
  wire rk_hit_res_s1 = rk_res_valid_q && (rk_res_slot_q == rk_slot_s1);
  wire rk_hit_res2_s1 = rk_res2_valid_q && (rk_res2_slot_q == rk_slot_s1);

  reg [SLOT_DATA_W-1:0] rk_base_s1;
  always @(*) begin
    if (rk_hit_res_s1) begin
      rk_base_s1 = rk_res_value_q;
    end else if (rk_hit_res2_s1) begin
      rk_base_s1 = rk_res2_value_q;
    end else if (rk_init_s1) begin
      rk_base_s1 = rk_ram_rdata;
    end else begin
      rk_base_s1 = {SLOT_DATA_W{1'b0}};
    end
  end

  wire [47:0] rk_prod_hi_s1 = rk_mag_s1[31:16] * rk_qty_s1;
  wire [47:0] rk_prod_lo_s1 = rk_mag_s1[15:0] * rk_qty_s1;
  wire [PRICE_W:0] rk_band_abs_s1 = rk_band_diff_s1[PRICE_W] ? -rk_band_diff_s1 : rk_band_diff_s1;
  wire signed [THR_W:0] rk_pos_hi_s1 = rk_side_s1 ? rk_pos_plus_s1 : rk_pos_minus_s1;
  wire signed [THR_W:0] rk_pos_lo_s1 = rk_side_s1 ? rk_pos_back_s1 : -rk_pos_plus_s1;

  // --------------------------------------------------------------------------
  // Stage 2 registers
  // --------------------------------------------------------------------------
  reg rk_valid_s2;
  reg [OP_W-1:0] rk_op_s2;
  reg rk_host_s2;
  reg [SLOT_W-1:0] rk_slot_s2;
  reg [QTY_W-1:0] rk_qty_s2;
  reg rk_side_s2;
  reg [31:0] rk_pos_arg_s2;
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rk_valid_s2 <= 1'b0;
      rk_op_s2    <= OP_READ;
      rk_host_s2  <= 1'b0;
      rk_slot_s2  <= {SLOT_W{1'b0}};
    end else begin
      rk_valid_s2 <= rk_valid_s1;
      rk_op_s2    <= rk_op_s1;
      rk_host_s2  <= rk_host_s1;
      rk_slot_s2  <= rk_slot_s1;
    end
  end

  always @(posedge clk) begin
    rk_qty_s2      <= rk_qty_s1;
    rk_side_s2     <= rk_side_s1;
    rk_pos_arg_s2  <= rk_pos_arg_s1;
    rk_ord_s2      <= rk_ord_s1;
    rk_base_s2     <= rk_base_s1;
    rk_kill_s2     <= rk_kill_s1;
    rk_qty_bad_s2  <= rk_qty_bad_s1;
    rk_neg_s2      <= rk_neg_s1;
    rk_prod_hi_s2  <= rk_prod_hi_s1;
    rk_prod_lo_s2  <= rk_prod_lo_s1;
    rk_band_abs_s2 <= rk_band_abs_s1;
    rk_exp_room_s2 <= rk_exp_room_s1;
    rk_pos_hi_s2   <= rk_pos_hi_s1;
    rk_pos_lo_s2   <= rk_pos_lo_s1;
  end

  // ==========================================================================
  // Stage 2: limit checks and slot update
  // ==========================================================================
  wire rk_hit_res_s2 = rk_res_valid_q && (rk_res_slot_q == rk_slot_s2);
  wire [SLOT_DATA_W-1:0] rk_value_s2 = rk_hit_res_s2 ? rk_res_value_q : rk_base_s2;
  wire [QTY_W-1:0] rk_exp_s2 = rk_value_s2[31:0];
  wire [31:0] rk_pos_s2 = rk_value_s2[63:32];
  wire rk_order_s2 = rk_valid_s2 && (rk_op_s2 == OP_ORDER);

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

  reg [3:0] rk_reason_s2;
  always @(*) begin
    if (rk_kill_s2) begin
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
    end else begin
      rk_reason_s2 = 4'd0;
    end
  end

  wire rk_pass_s2 = rk_order_s2 && (rk_reason_s2 == 4'd0);
  wire rk_reject_s2 = rk_order_s2 && (rk_reason_s2 != 4'd0);

  // slot update
  wire [QTY_W:0] rk_exp_less = {1'b0, rk_exp_s2} - {1'b0, rk_qty_s2};
  wire [QTY_W-1:0] rk_exp_floor = rk_exp_less[QTY_W] ? {QTY_W{1'b0}} : rk_exp_less[QTY_W-1:0];
  wire [QTY_W-1:0] rk_exp_more = rk_exp_s2 + rk_qty_s2;
  wire [31:0] rk_pos_fill = rk_side_s2 ? rk_pos_s2 - rk_qty_s2 : rk_pos_s2 + rk_qty_s2;

  reg [SLOT_DATA_W-1:0] rk_new_s2;
  always @(*) begin
    rk_new_s2 = rk_value_s2;
    case (rk_op_s2)
      OP_ORDER: begin
        if (rk_pass_s2) begin
          rk_new_s2[31:0] = rk_exp_more;
        end
      end
      OP_FILL: begin
        rk_new_s2 = {rk_pos_fill, rk_exp_floor};
      end
      OP_CANCEL: begin
        rk_new_s2[31:0] = rk_exp_floor;
      end
      OP_SET: begin
        rk_new_s2 = {rk_pos_arg_s2, rk_qty_s2};
      end
      default: begin
        rk_new_s2 = rk_value_s2;
      end
    endcase
  end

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
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rk_res_valid_q  <= 1'b0;
      rk_res_slot_q   <= {SLOT_W{1'b0}};
      rk_res2_valid_q <= 1'b0;
      rk_res2_slot_q  <= {SLOT_W{1'b0}};
    end else begin
      rk_res_valid_q  <= rk_valid_s2;
      rk_res_slot_q   <= rk_slot_s2;
      rk_res2_valid_q <= rk_res_valid_q;
      rk_res2_slot_q  <= rk_res_slot_q;
    end
  end

  always @(posedge clk) begin
    rk_res_value_q  <= rk_new_s2;
    rk_res2_value_q <= rk_res_value_q;
  end

  // ==========================================================================
  // Queue rejects
  // ==========================================================================
  // Queue rejects leave in cycles where the pipeline has no reject.
  /* verilator lint_off UNUSEDSIGNAL */  // write readies are for the checker
  wire rk_qa_ready;
  wire rk_qb_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rk_qa_valid;
  wire [QUEUE_W-1:0] rk_qa_data;
  wire rk_qb_valid;
  wire [QUEUE_W-1:0] rk_qb_data;
  wire rk_qa_pop = rk_qa_valid && !rk_reject_s2;

  ut_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue_a (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(rk_queue_a),
      .wr_ready_o(rk_qa_ready),
      .wr_data_i (rk_queue_a_data),
      .rd_valid_o(rk_qa_valid),
      .rd_ready_i(rk_qa_pop),
      .rd_data_o (rk_qa_data),
      /* verilator lint_off PINCONNECTEMPTY */  // level is not needed
      .level_o   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  generate
    if (UT_FEEDS > 1) begin : g_queue_b
      wire queue_b_pop = rk_qb_valid && !rk_qa_valid && !rk_reject_s2;

      ut_fifo #(
          .WIDTH(QUEUE_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue_b (
          .clk       (clk),
          .rst_n     (rst_n),
          .wr_valid_i(rk_queue_b),
          .wr_ready_o(rk_qb_ready),
          .wr_data_i (rk_queue_b_data),
          .rd_valid_o(rk_qb_valid),
          .rd_ready_i(queue_b_pop),
          .rd_data_o (rk_qb_data),
          /* verilator lint_off PINCONNECTEMPTY */  // level is not needed
          .level_o   ()
          /* verilator lint_on PINCONNECTEMPTY */
      );
    end else begin : g_no_queue_b
      assign rk_qb_ready = 1'b1;
      assign rk_qb_valid = 1'b0;
      assign rk_qb_data  = rk_queue_b_data;
    end
  endgenerate

  wire [QUEUE_W-1:0] rk_queue_out = rk_qa_valid ? rk_qa_data : rk_qb_data;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  wire [RSLOT_W-1:0] rk_global_slot = {STRAT_ID[RSLOT_W-SLOT_W-1:0], rk_slot_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_o   <= 1'b0;
      rj_valid_o     <= 1'b0;
      host_done_o    <= 1'b0;
      rk_host_busy_q <= 1'b0;
    end else begin
      pass_valid_o <= rk_pass_s2;
      rj_valid_o   <= rk_reject_s2 || rk_qa_valid || rk_qb_valid;
      host_done_o  <= rk_valid_s2 && rk_host_s2;
      if (rk_host_take) begin
        rk_host_busy_q <= 1'b1;
      end else if (host_done_o) begin
        rk_host_busy_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    pass_o <= rk_ord_s2;
    pass_o[ORD_RSLOT_LSB+:RSLOT_W] <= rk_global_slot;
    host_rdata_o <= rk_new_s2;
    rj_o[RJ_STRAT_LSB+:STRAT_W] <= STRAT_ID;
    if (rk_reject_s2) begin
      rj_o[RJ_REASON_LSB+:4]      <= rk_reason_s2;
      rj_o[RJ_SEQ_LSB+:SEQ_W]     <= rk_ord_s2[ORD_SEQ_LSB+:SEQ_W];
      rj_o[RJ_QTY_LSB+:QTY_W]     <= rk_ord_s2[ORD_QTY_LSB+:QTY_W];
      rj_o[RJ_PRICE_LSB+:PRICE_W] <= rk_ord_s2[ORD_PRICE_LSB+:PRICE_W];
    end else begin
      rj_o[RJ_REASON_LSB+:4]      <= RJ_QUEUE;
      rj_o[RJ_SEQ_LSB+:SEQ_W]     <= rk_queue_out[0+:SEQ_W];
      rj_o[RJ_QTY_LSB+:QTY_W]     <= rk_queue_out[SEQ_W+:QTY_W];
      rj_o[RJ_PRICE_LSB+:PRICE_W] <= rk_queue_out[SEQ_W+QTY_W+:PRICE_W];
    end
  end

endmodule
