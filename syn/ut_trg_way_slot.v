// ============================================================================
// ut_trg_way_slot.v : one trigger way with its slot RAM, for layout
// ============================================================================

module ut_trg_way_slot (
    clk,
    rst_n,
    way_i,
    load_i,
    row_i,
    slot_en_i,
    slot_we_i,
    slot_addr_i,
    slot_wdata_i,
    msg_id_i,
    msg_type_i,
    msg_instr_i,
    msg_age_ok_i,
    msg_bank_i,
    msg_seq_i,
    msg_port_i,
    msg_tag_i,
    msg_mid_i,
    msg_stamp_i,
    msg_sof_i,
    msg_vd_known_i,
    msg_vd_bad_i,
    snap_valid_i,
    snap_value_i,
    snap_stamp_i,
    snap_bl_seen_i,
    snap_bl_stamp_i,
    pair_valid_i,
    pair_instr_i,
    leg_i,
    leg_stale_i,
    leg_dep_i,
    leg_port_i,
    leg_tag_i,
    leg_known_i,
    leg_bad_i,
    vd_valid_i,
    vd_i,
    fl_valid_i,
    fl_i,
    bm_valid_i,
    bm_i,
    me_seen_i,
    bl_seen_i,
    ctx_valid_o,
    ev_valid_o,
    ev_fire_o,
    ev_leg_miss_o,
    ev_id_o,
    ev_strat_o,
    ev_ord_o,
    ev_price_o,
    ev_offset_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam IDS = 1 << MSGID_W;
  localparam SLOT_RAM_W = 2 * SL_W;

  input wire clk;
  input wire rst_n;
  input wire [WAY_W-1:0] way_i;
  input wire load_i;
  input wire [ROW_W-1:0] row_i;
  input wire slot_en_i;
  input wire slot_we_i;
  input wire [ROW_W-1:0] slot_addr_i;
  input wire [SLOT_RAM_W-1:0] slot_wdata_i;
  input wire [MSGID_W-1:0] msg_id_i;
  input wire [TYPE_W-1:0] msg_type_i;
  input wire [INSTR_W-1:0] msg_instr_i;
  input wire msg_age_ok_i;
  input wire [UT_STRATS-1:0] msg_bank_i;
  input wire [SEQ_W-1:0] msg_seq_i;
  input wire [PORT_W-1:0] msg_port_i;
  input wire [TAG_W-1:0] msg_tag_i;
  input wire [PRICE_W-1:0] msg_mid_i;
  input wire [STAMP_W-1:0] msg_stamp_i;
  input wire [STAMP_W-1:0] msg_sof_i;
  input wire msg_vd_known_i;
  input wire msg_vd_bad_i;
  input wire [FIELDS-1:0] snap_valid_i;
  input wire [FIELDS*VALUE_W-1:0] snap_value_i;
  input wire [FIELDS*STAMP_W-1:0] snap_stamp_i;
  input wire snap_bl_seen_i;
  input wire [STAMP_W-1:0] snap_bl_stamp_i;
  input wire pair_valid_i;
  input wire [INSTR_W-1:0] pair_instr_i;
  input wire [LEG_W-1:0] leg_i;
  input wire leg_stale_i;
  input wire leg_dep_i;
  input wire [PORT_W-1:0] leg_port_i;
  input wire [TAG_W-1:0] leg_tag_i;
  input wire leg_known_i;
  input wire leg_bad_i;
  input wire [UT_PORTS-1:0] vd_valid_i;
  input wire [UT_PORTS*VD_W-1:0] vd_i;
  input wire [LANES-1:0] fl_valid_i;
  input wire [LANES*FL_W-1:0] fl_i;
  input wire bm_valid_i;
  input wire [BE_W-1:0] bm_i;
  input wire [IDS-1:0] me_seen_i;
  input wire [IDS-1:0] bl_seen_i;
  output wire ctx_valid_o;
  output wire ev_valid_o;
  output wire ev_fire_o;
  output wire ev_leg_miss_o;
  output wire [MSGID_W-1:0] ev_id_o;
  output wire [STRAT_W-1:0] ev_strat_o;
  output wire [ORD_W-1:0] ev_ord_o;
  output wire [PRICE_W-1:0] ev_price_o;
  output wire [PRICE_W-1:0] ev_offset_o;

  wire [SLOT_RAM_W-1:0] slot_rdata;

  // Slot RAM
  ut_ram_1p #(
      .WIDTH (SLOT_RAM_W),
      .DEPTH (UT_SLOT_ROWS),
      .ADDR_W(ROW_W)
  ) u_slot (
      .clk    (clk),
      .en_i   (slot_en_i),
      .we_i   (slot_we_i),
      .addr_i (slot_addr_i),
      .wdata_i(slot_wdata_i),
      .rdata_o(slot_rdata)
  );

  // Way
  ut_trg_way u_way (
      .clk            (clk),
      .rst_n          (rst_n),
      .way_i          (way_i),
      .load_i         (load_i),
      .row_i          (row_i),
      .slot_i         (slot_rdata),
      .msg_id_i       (msg_id_i),
      .msg_type_i     (msg_type_i),
      .msg_instr_i    (msg_instr_i),
      .msg_age_ok_i   (msg_age_ok_i),
      .msg_bank_i     (msg_bank_i),
      .msg_seq_i      (msg_seq_i),
      .msg_port_i     (msg_port_i),
      .msg_tag_i      (msg_tag_i),
      .msg_mid_i      (msg_mid_i),
      .msg_stamp_i    (msg_stamp_i),
      .msg_sof_i      (msg_sof_i),
      .msg_vd_known_i (msg_vd_known_i),
      .msg_vd_bad_i   (msg_vd_bad_i),
      .snap_valid_i   (snap_valid_i),
      .snap_value_i   (snap_value_i),
      .snap_stamp_i   (snap_stamp_i),
      .snap_bl_seen_i (snap_bl_seen_i),
      .snap_bl_stamp_i(snap_bl_stamp_i),
      .pair_valid_i   (pair_valid_i),
      .pair_instr_i   (pair_instr_i),
      .leg_i          (leg_i),
      .leg_stale_i    (leg_stale_i),
      .leg_dep_i      (leg_dep_i),
      .leg_port_i     (leg_port_i),
      .leg_tag_i      (leg_tag_i),
      .leg_known_i    (leg_known_i),
      .leg_bad_i      (leg_bad_i),
      .vd_valid_i     (vd_valid_i),
      .vd_i           (vd_i),
      .fl_valid_i     (fl_valid_i),
      .fl_i           (fl_i),
      .bm_valid_i     (bm_valid_i),
      .bm_i           (bm_i),
      .me_seen_i      (me_seen_i),
      .bl_seen_i      (bl_seen_i),
      .ctx_valid_o    (ctx_valid_o),
      .ev_valid_o     (ev_valid_o),
      .ev_fire_o      (ev_fire_o),
      .ev_leg_miss_o  (ev_leg_miss_o),
      .ev_id_o        (ev_id_o),
      .ev_strat_o     (ev_strat_o),
      .ev_ord_o       (ev_ord_o),
      .ev_price_o     (ev_price_o),
      .ev_offset_o    (ev_offset_o)
  );

endmodule
