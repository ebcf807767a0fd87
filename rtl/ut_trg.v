// ============================================================================
// ut_trg.v : arm lists, trigger ways and order selection
// ============================================================================

module ut_trg (
    clk,
    rst_n,
    mh_valid_i,
    mh_i,
    is_valid_i,
    is_i,
    fl_valid_i,
    fl_i,
    me_valid_i,
    me_i,
    dec_idle_i,
    br_valid_i,
    br_i,
    bm_valid_i,
    bm_i,
    leg_rd_valid_o,
    leg_rd_instr_o,
    leg_rd_data_i,
    leg_frame_new_i,
    leg_frame_serial_i,
    leg_frame_port_i,
    leg_frame_tag_i,
    leg_frame_settled_i,
    leg_stale_i,
    stale_i,
    fr_sof_valid_i,
    fr_sof_tag_i,
    vd_valid_i,
    vd_i,
    bank_req_i,
    bank_o,
    row_base_i,
    row_count_i,
    cfg_req_i,
    cfg_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    ord_valid_o,
    ord_o,
    extra_o,
    leg_miss_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  // Declared after the includes, so that the counts default to the build's.
  // A count may be reduced for layout, never raised, because the records keep
  // the widths of the build.
  parameter FEED = 0;
  parameter WAY_COUNT = UT_WAYS;
  parameter STRAT_COUNT = UT_STRATS;
  parameter ROW_COUNT = UT_SLOT_ROWS;
  parameter INSTR_COUNT = UT_INSTRS;
  parameter FIELD_COUNT = FIELDS;
  parameter TERM_COUNT = TERMS;
  parameter ID_COUNT = 1 << MSGID_W;
  parameter TAG_COUNT = 1 << TAG_W;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam IDS = 1 << MSGID_W;
  localparam ROW_ADDR_W = $clog2(ROW_COUNT);
  localparam ARM_ADDR_W = $clog2(INSTR_COUNT);
  localparam ARM_PAIR_LSB = WAY_COUNT * AR_WAY_W;
  localparam ARM_PAIR_W = PR_VALID + 1;
  localparam ARM_W = ARM_PAIR_LSB + ARM_PAIR_W;
  localparam SLOT_RAM_W = 2 * SL_W;

  input wire clk;
  input wire rst_n;
  input wire mh_valid_i;
  input wire [MH_W-1:0] mh_i;
  input wire is_valid_i;
  input wire [IS_W-1:0] is_i;
  input wire [LANES-1:0] fl_valid_i;
  input wire [LANES*FL_W-1:0] fl_i;
  input wire me_valid_i;
  input wire [ME_W-1:0] me_i;
  input wire dec_idle_i;
  /* verilator lint_off UNUSEDSIGNAL */  // BR always lands in stage 6, only its prices are used
  input wire br_valid_i;
  input wire [BE_W-1:0] br_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire bm_valid_i;
  input wire [BE_W-1:0] bm_i;
  output wire leg_rd_valid_o;
  output wire [INSTR_W-1:0] leg_rd_instr_o;
  /* verilator lint_off UNUSEDSIGNAL */  // no leg mirror in the quote build
  input wire [LEG_W-1:0] leg_rd_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire leg_frame_new_i;
  input wire [SERIAL_W-1:0] leg_frame_serial_i;
  input wire [PORT_W-1:0] leg_frame_port_i;
  input wire [TAG_W-1:0] leg_frame_tag_i;
  input wire leg_frame_settled_i;
  input wire leg_stale_i;
  input wire stale_i;
  input wire [UT_FEED_PORTS-1:0] fr_sof_valid_i;
  input wire [UT_FEED_PORTS*TAG_W-1:0] fr_sof_tag_i;
  input wire [UT_PORTS-1:0] vd_valid_i;
  input wire [UT_PORTS*VD_W-1:0] vd_i;
  input wire [STRAT_COUNT-1:0] bank_req_i;
  output wire [STRAT_COUNT-1:0] bank_o;
  input wire [STRAT_COUNT*ROW_W-1:0] row_base_i;
  input wire [STRAT_COUNT*(ROW_W+1)-1:0] row_count_i;
  input wire cfg_req_i;
  input wire [CFG_W-1:0] cfg_i;
  output wire cfg_ack_o;
  output wire cfg_err_o;
  output wire [CFG_DATA_W-1:0] cfg_rdata_o;
  output wire [WAY_COUNT-1:0] ord_valid_o;
  output wire [WAY_COUNT*ORD_W-1:0] ord_o;
  output wire [STRAT_COUNT*WAY_CNT_W-1:0] extra_o;
  output wire [STRAT_COUNT*WAY_CNT_W-1:0] leg_miss_o;

  genvar way;

  // ---------------------------------------------------------------------------
  // Stage 4: arm-list read
  // ---------------------------------------------------------------------------
  wire trg_lookup = is_valid_i && is_i[IS_IN_RANGE];

  wire cfg_arm_req;
  wire cfg_arm_we;
  wire [INSTR_W-1:0] cfg_arm_addr;
  wire [ARM_W-1:0] cfg_arm_wdata;
  wire cfg_arm_gnt = !trg_lookup;
  wire [ARM_W-1:0] trg_arm_rdata;

  ut_ram_1p #(
      .WIDTH (ARM_W),
      .DEPTH (INSTR_COUNT),
      .ADDR_W(ARM_ADDR_W)
  ) u_arm (
      .clk    (clk),
      .en_i   (trg_lookup || cfg_arm_req),
      .we_i   (!trg_lookup && cfg_arm_we),
      .addr_i (trg_lookup ? is_i[IS_INSTR_LSB+:ARM_ADDR_W] : cfg_arm_addr[ARM_ADDR_W-1:0]),
      .wdata_i(cfg_arm_wdata),
      .rdata_o(trg_arm_rdata)
  );

  reg trg_valid_s5;
  reg [MSGID_W-1:0] trg_id_s5;
  reg [INSTR_W-1:0] trg_instr_s5;
  reg [STAMP_W-1:0] trg_stamp_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trg_valid_s5 <= 1'b0;
      trg_id_s5    <= {MSGID_W{1'b0}};
    end else begin
      trg_valid_s5 <= trg_lookup;
      trg_id_s5    <= is_i[IS_ID_LSB+:MSGID_W];
    end
  end

  always @(posedge clk) begin
    trg_instr_s5 <= is_i[IS_INSTR_LSB+:INSTR_W];
    trg_stamp_s5 <= is_i[IS_STAMP_LSB+:STAMP_W];
  end

  // ---------------------------------------------------------------------------
  // Stage 5: slot and leg reads
  // ---------------------------------------------------------------------------
  reg [WAY_COUNT-1:0] trg_arm_valid;
  wire trg_pair_valid = trg_arm_rdata[ARM_PAIR_LSB+PR_VALID];
  wire [INSTR_W-1:0] trg_pair_instr = trg_arm_rdata[ARM_PAIR_LSB+PR_INSTR_LSB+:INSTR_W];
  wire [WAY_COUNT-1:0] trg_slot_read = {WAY_COUNT{trg_valid_s5}} & trg_arm_valid;

  integer arm_way;

  reg [WAY_COUNT*ROW_W-1:0] trg_arm_row;

  always @* begin
    for (arm_way = 0; arm_way < WAY_COUNT; arm_way = arm_way + 1) begin
      trg_arm_valid[arm_way] = trg_arm_rdata[arm_way*AR_WAY_W+AR_WAY_W-1];
      trg_arm_row[arm_way*ROW_W+:ROW_W] = trg_arm_rdata[arm_way*AR_WAY_W+:ROW_W];
    end
  end

  // The leg read address comes straight from the arm-list RAM output, so the
  // leg mirror returns its data in stage 6 beside the slot rows.
  assign leg_rd_valid_o = (UT_SPREAD != 0) && trg_valid_s5 && trg_pair_valid;
  assign leg_rd_instr_o = trg_pair_instr;

  reg trg_valid_s6;
  reg [MSGID_W-1:0] trg_id_s6;
  reg [INSTR_W-1:0] trg_instr_s6;
  reg [STAMP_W-1:0] trg_stamp_s6;
  reg [WAY_COUNT-1:0] trg_arm_valid_s6;
  reg [WAY_COUNT*ROW_W-1:0] trg_row_s6;
  reg trg_pair_valid_s6;
  reg [INSTR_W-1:0] trg_pair_instr_s6;
  reg trg_leg_stale_s6;

  // Take the leg feed's stale state in the leg read cycle, with the entry and
  // the leg frame's verdict, so that a way waiting for a late field never
  // pairs an old entry with a later stale state.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trg_valid_s6     <= 1'b0;
      trg_id_s6        <= {MSGID_W{1'b0}};
      trg_arm_valid_s6 <= {WAY_COUNT{1'b0}};
      trg_leg_stale_s6 <= 1'b0;
    end else begin
      trg_valid_s6     <= trg_valid_s5;
      trg_id_s6        <= trg_id_s5;
      trg_arm_valid_s6 <= trg_slot_read;
      trg_leg_stale_s6 <= leg_stale_i;
    end
  end

  always @(posedge clk) begin
    trg_instr_s6      <= trg_instr_s5;
    trg_stamp_s6      <= trg_stamp_s5;
    trg_row_s6        <= trg_arm_row;
    trg_pair_valid_s6 <= trg_pair_valid;
    trg_pair_instr_s6 <= trg_pair_instr;
  end

  // ---------------------------------------------------------------------------
  // Slot tables
  // ---------------------------------------------------------------------------
  wire cfg_slot_req;
  wire [WAY_W-1:0] cfg_slot_way;
  wire cfg_slot_we;
  wire [ROW_W-1:0] cfg_slot_addr;
  wire [SLOT_RAM_W-1:0] cfg_slot_wdata;
  wire [WAY_COUNT*SLOT_RAM_W-1:0] trg_slot_rdata;
  wire cfg_slot_gnt = !trg_slot_read[cfg_slot_way];
  wire [SLOT_RAM_W-1:0] cfg_slot_rdata = trg_slot_rdata[cfg_slot_way*SLOT_RAM_W+:SLOT_RAM_W];

  generate
    for (way = 0; way < WAY_COUNT; way = way + 1) begin : g_slot
      wire cfg_here = cfg_slot_req && cfg_slot_way == way && !trg_slot_read[way];
      wire [ROW_ADDR_W-1:0] slot_addr = trg_slot_read[way] ?
          trg_arm_row[way*ROW_W+:ROW_ADDR_W] : cfg_slot_addr[ROW_ADDR_W-1:0];

      ut_ram_1p #(
          .WIDTH (SLOT_RAM_W),
          .DEPTH (ROW_COUNT),
          .ADDR_W(ROW_ADDR_W)
      ) u_slot (
          .clk    (clk),
          .en_i   (trg_slot_read[way] || cfg_here),
          .we_i   (cfg_here && cfg_slot_we),
          .addr_i (slot_addr),
          .wdata_i(cfg_slot_wdata),
          .rdata_o(trg_slot_rdata[way*SLOT_RAM_W+:SLOT_RAM_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Message records
  // ---------------------------------------------------------------------------
  wire trg_busy;
  wire trg_live;
  wire [STRAT_COUNT-1:0] trg_bank_busy;
  wire [TYPE_W-1:0] trg_type_s6;
  wire [SEQ_W-1:0] trg_seq_s6;
  wire [PORT_W-1:0] trg_port_s6;
  wire [TAG_W-1:0] trg_tag_s6;
  wire [PORT_W-1:0] trg_port_s5;
  wire [TAG_W-1:0] trg_tag_s5;
  wire trg_settled_s5;
  wire [STAMP_W-1:0] trg_sof_s6;
  wire trg_age_ok_s6;
  wire [STRAT_COUNT-1:0] trg_bank_s6;
  wire [FIELD_COUNT-1:0] trg_snap_valid_s6;
  wire [FIELD_COUNT*VALUE_W-1:0] trg_snap_value_s6;
  wire [FIELD_COUNT*STAMP_W-1:0] trg_snap_stamp_s6;
  wire trg_snap_bl_seen_s6;
  wire [STAMP_W-1:0] trg_snap_bl_stamp_s6;
  wire [IDS-1:0] trg_me_seen;
  wire [IDS-1:0] trg_bl_seen;

  ut_trg_msg #(
      .STRAT_COUNT(STRAT_COUNT),
      .FIELD_COUNT(FIELD_COUNT),
      .ID_COUNT   (ID_COUNT)
  ) u_msg (
      .clk            (clk),
      .rst_n          (rst_n),
      .mh_valid_i     (mh_valid_i),
      .mh_i           (mh_i),
      .is_valid_i     (is_valid_i),
      .is_i           (is_i),
      .fl_valid_i     (fl_valid_i),
      .fl_i           (fl_i),
      .me_valid_i     (me_valid_i),
      .me_i           (me_i),
      .dec_idle_i     (dec_idle_i),
      .busy_i         (trg_busy),
      .bank_req_i     (bank_req_i),
      .bank_o         (bank_o),
      .bank_busy_o    (trg_bank_busy),
      .live_o         (trg_live),
      .rd_id_i        (trg_id_s5),
      .cur_id_i       (trg_id_s6),
      .rd_port_o      (trg_port_s5),
      .rd_tag_o       (trg_tag_s5),
      .rd_settled_o   (trg_settled_s5),
      .info_type_o    (trg_type_s6),
      .info_seq_o     (trg_seq_s6),
      .info_port_o    (trg_port_s6),
      .info_tag_o     (trg_tag_s6),
      .info_age_ok_o  (trg_age_ok_s6),
      .info_bank_o    (trg_bank_s6),
      .info_sof_o     (trg_sof_s6),
      .snap_valid_o   (trg_snap_valid_s6),
      .snap_value_o   (trg_snap_value_s6),
      .snap_stamp_o   (trg_snap_stamp_s6),
      .snap_bl_seen_o (trg_snap_bl_seen_s6),
      .snap_bl_stamp_o(trg_snap_bl_stamp_s6),
      .me_seen_o      (trg_me_seen),
      .bl_seen_o      (trg_bl_seen)
  );

  // ---------------------------------------------------------------------------
  // Stage 6: leg entry
  // ---------------------------------------------------------------------------
  wire [LEG_W-1:0] trg_leg_s6;

  generate
    if (UT_SPREAD != 0) begin : g_leg
      assign trg_leg_s6 = leg_rd_data_i;
    end else begin : g_no_leg
      assign trg_leg_s6 = {LEG_W{1'b0}};
    end
  endgenerate

  wire trg_leg_frame_s6 = trg_leg_s6[LEG_FRAME];
  wire [SERIAL_W-1:0] trg_leg_serial_s6 = trg_leg_s6[LEG_SERIAL_LSB+:SERIAL_W];

  // ---------------------------------------------------------------------------
  // Stages 5 and 6: verdicts of the deciding and leg frames
  // ---------------------------------------------------------------------------
  wire trg_vsb_known_s6;
  wire trg_vsb_bad_s6;
  wire trg_vsb_leg_known_s6;
  wire trg_vsb_leg_bad_s6;
  wire trg_leg_hit_s6;
  wire trg_leg_hit_bad_s6;

  ut_trg_vsb #(
      .TAG_COUNT(TAG_COUNT)
  ) u_vsb (
      .clk           (clk),
      .rst_n         (rst_n),
      .fr_sof_valid_i(fr_sof_valid_i),
      .fr_sof_tag_i  (fr_sof_tag_i),
      .vd_valid_i    (vd_valid_i),
      .vd_i          (vd_i),
      .own_port_i    (trg_port_s5),
      .own_tag_i     (trg_tag_s5),
      .own_settled_i (trg_settled_s5),
      .leg_new_i     (leg_frame_new_i),
      .leg_port_i    (leg_frame_port_i),
      .leg_tag_i     (leg_frame_tag_i),
      .leg_settled_i (leg_frame_settled_i),
      .own_known_o   (trg_vsb_known_s6),
      .own_bad_o     (trg_vsb_bad_s6),
      .leg_known_o   (trg_vsb_leg_known_s6),
      .leg_bad_o     (trg_vsb_leg_bad_s6),
      .leg_hit_o     (trg_leg_hit_s6),
      .leg_hit_bad_o (trg_leg_hit_bad_s6)
  );

  wire trg_own_hit_s6;
  wire trg_own_hit_bad_s6;

  ut_trg_snoop u_own_snoop (
      .vd_valid_i(vd_valid_i),
      .vd_i      (vd_i),
      .port_i    (trg_port_s6),
      .tag_i     (trg_tag_s6),
      .hit_o     (trg_own_hit_s6),
      .bad_o     (trg_own_hit_bad_s6)
  );

  wire trg_vd_known_s6 = trg_vsb_known_s6 || trg_own_hit_s6;
  wire trg_vd_bad_s6 = trg_vsb_known_s6 ? trg_vsb_bad_s6 : trg_own_hit_bad_s6;

  // Only the leg feed's last decoded frame can still be pending, so an entry
  // of an earlier frame is settled and gives no dependency, and neither does
  // the pending frame once it is known good by the read cycle. A verdict
  // arriving now is still carried.
  wire trg_leg_pending_s6 = trg_leg_frame_s6 && trg_leg_serial_s6 == leg_frame_serial_i;
  wire trg_leg_dep_s6 = trg_leg_pending_s6 && !(trg_vsb_leg_known_s6 && !trg_vsb_leg_bad_s6);
  wire trg_leg_known_s6 = trg_vsb_leg_known_s6 || trg_leg_hit_s6;
  wire trg_leg_bad_s6 = trg_vsb_leg_known_s6 ? trg_vsb_leg_bad_s6 : trg_leg_hit_bad_s6;

  // ---------------------------------------------------------------------------
  // Stage 6: mid before the message
  // ---------------------------------------------------------------------------
  wire [BOOKVAL_W-1:0] trg_br_bid = br_i[BE_ENTRY_LSB+BK_BID_PX+:BOOKVAL_W];
  wire [BOOKVAL_W-1:0] trg_br_ask = br_i[BE_ENTRY_LSB+BK_ASK_PX+:BOOKVAL_W];
  /* verilator lint_off UNUSEDSIGNAL */  // bit 0 is shifted out
  wire [BOOKVAL_W:0] trg_mid_sum = {trg_br_bid[BOOKVAL_W-1], trg_br_bid} +
      {trg_br_ask[BOOKVAL_W-1], trg_br_ask};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PRICE_W-1:0] trg_mid_s6 = trg_mid_sum[BOOKVAL_W:1];

  // ---------------------------------------------------------------------------
  // Ways
  // ---------------------------------------------------------------------------
  wire [WAY_COUNT-1:0] trg_ctx_valid;
  wire [WAY_COUNT-1:0] trg_ev_valid_s8;
  wire [WAY_COUNT-1:0] trg_ev_fire_s8;
  wire [WAY_COUNT-1:0] trg_ev_leg_miss_s8;
  wire [WAY_COUNT*MSGID_W-1:0] trg_ev_id_s8;
  wire [WAY_COUNT*STRAT_W-1:0] trg_ev_strat_s8;
  wire [WAY_COUNT*ORD_W-1:0] trg_ev_ord_s8;
  wire [WAY_COUNT*PRICE_W-1:0] trg_ev_price_s8;
  wire [WAY_COUNT*PRICE_W-1:0] trg_ev_offset_s8;

  generate
    for (way = 0; way < WAY_COUNT; way = way + 1) begin : g_way
      // The way number is a port, so every way is one module to synthesize.
      localparam [WAY_W-1:0] WAY_ID = way;

      ut_trg_way #(
          .STRAT_COUNT(STRAT_COUNT),
          .FIELD_COUNT(FIELD_COUNT),
          .TERM_COUNT (TERM_COUNT)
      ) u_way (
          .clk            (clk),
          .rst_n          (rst_n),
          .way_i          (WAY_ID),
          .load_i         (trg_valid_s6 && trg_arm_valid_s6[way]),
          .row_i          (trg_row_s6[way*ROW_W+:ROW_W]),
          .slot_i         (trg_slot_rdata[way*SLOT_RAM_W+:SLOT_RAM_W]),
          .msg_id_i       (trg_id_s6),
          .msg_type_i     (trg_type_s6),
          .msg_instr_i    (trg_instr_s6),
          .msg_age_ok_i   (trg_age_ok_s6),
          .msg_bank_i     (trg_bank_s6),
          .msg_seq_i      (trg_seq_s6),
          .msg_port_i     (trg_port_s6),
          .msg_tag_i      (trg_tag_s6),
          .msg_mid_i      (trg_mid_s6),
          .msg_stamp_i    (trg_stamp_s6),
          .msg_sof_i      (trg_sof_s6),
          .msg_vd_known_i (trg_vd_known_s6),
          .msg_vd_bad_i   (trg_vd_bad_s6),
          .snap_valid_i   (trg_snap_valid_s6),
          .snap_value_i   (trg_snap_value_s6),
          .snap_stamp_i   (trg_snap_stamp_s6),
          .snap_bl_seen_i (trg_snap_bl_seen_s6),
          .snap_bl_stamp_i(trg_snap_bl_stamp_s6),
          .pair_valid_i   (trg_pair_valid_s6),
          .pair_instr_i   (trg_pair_instr_s6),
          .leg_i          (trg_leg_s6),
          .leg_stale_i    (trg_leg_stale_s6),
          .leg_dep_i      (trg_leg_dep_s6),
          .leg_port_i     (leg_frame_port_i),
          .leg_tag_i      (leg_frame_tag_i),
          .leg_known_i    (trg_leg_known_s6),
          .leg_bad_i      (trg_leg_bad_s6),
          .vd_valid_i     (vd_valid_i),
          .vd_i           (vd_i),
          .fl_valid_i     (fl_valid_i),
          .fl_i           (fl_i),
          .bm_valid_i     (bm_valid_i),
          .bm_i           (bm_i),
          .me_seen_i      (trg_me_seen),
          .bl_seen_i      (trg_bl_seen),
          .ctx_valid_o    (trg_ctx_valid[way]),
          .ev_valid_o     (trg_ev_valid_s8[way]),
          .ev_fire_o      (trg_ev_fire_s8[way]),
          .ev_leg_miss_o  (trg_ev_leg_miss_s8[way]),
          .ev_id_o        (trg_ev_id_s8[way*MSGID_W+:MSGID_W]),
          .ev_strat_o     (trg_ev_strat_s8[way*STRAT_W+:STRAT_W]),
          .ev_ord_o       (trg_ev_ord_s8[way*ORD_W+:ORD_W]),
          .ev_price_o     (trg_ev_price_s8[way*PRICE_W+:PRICE_W]),
          .ev_offset_o    (trg_ev_offset_s8[way*PRICE_W+:PRICE_W])
      );
    end
  endgenerate

  assign trg_busy = trg_live || trg_valid_s5 || trg_valid_s6 || |trg_ctx_valid || |trg_ev_valid_s8;

  // ---------------------------------------------------------------------------
  // Stage 8: order per strategy
  // ---------------------------------------------------------------------------
  ut_trg_sel #(
      .FEED       (FEED),
      .WAY_COUNT  (WAY_COUNT),
      .STRAT_COUNT(STRAT_COUNT)
  ) u_sel (
      .clk          (clk),
      .rst_n        (rst_n),
      .ev_valid_i   (trg_ev_valid_s8),
      .ev_fire_i    (trg_ev_fire_s8),
      .ev_leg_miss_i(trg_ev_leg_miss_s8),
      .ev_id_i      (trg_ev_id_s8),
      .ev_strat_i   (trg_ev_strat_s8),
      .ev_ord_i     (trg_ev_ord_s8),
      .ev_price_i   (trg_ev_price_s8),
      .ev_offset_i  (trg_ev_offset_s8),
      .stale_i      (stale_i),
      .vd_valid_i   (vd_valid_i),
      .vd_i         (vd_i),
      .mh_valid_i   (mh_valid_i),
      .mh_id_i      (mh_i[MH_ID_LSB+:MSGID_W]),
      .ord_valid_o  (ord_valid_o),
      .ord_o        (ord_o),
      .extra_o      (extra_o),
      .leg_miss_o   (leg_miss_o)
  );

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  ut_trg_cfg #(
      .FEED       (FEED),
      .WAY_COUNT  (WAY_COUNT),
      .STRAT_COUNT(STRAT_COUNT),
      .ROW_COUNT  (ROW_COUNT),
      .INSTR_COUNT(INSTR_COUNT)
  ) u_cfg (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_req_i   (cfg_req_i),
      .cfg_i       (cfg_i),
      .cfg_ack_o   (cfg_ack_o),
      .cfg_err_o   (cfg_err_o),
      .cfg_rdata_o (cfg_rdata_o),
      .row_base_i  (row_base_i),
      .row_count_i (row_count_i),
      .bank_req_i  (bank_req_i),
      .bank_busy_i (trg_bank_busy),
      .arm_req_o   (cfg_arm_req),
      .arm_we_o    (cfg_arm_we),
      .arm_addr_o  (cfg_arm_addr),
      .arm_wdata_o (cfg_arm_wdata),
      .arm_gnt_i   (cfg_arm_gnt),
      .arm_rdata_i (trg_arm_rdata),
      .slot_req_o  (cfg_slot_req),
      .slot_way_o  (cfg_slot_way),
      .slot_we_o   (cfg_slot_we),
      .slot_addr_o (cfg_slot_addr),
      .slot_wdata_o(cfg_slot_wdata),
      .slot_gnt_i  (cfg_slot_gnt),
      .slot_rdata_i(cfg_slot_rdata)
  );

endmodule
