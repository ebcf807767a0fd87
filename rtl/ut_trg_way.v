// ============================================================================
// ut_trg_way.v : one trigger way, operand capture and terms
// ============================================================================

module ut_trg_way (
    clk,
    rst_n,
    way_i,
    load_i,
    row_i,
    slot_i,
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

  // Parameters
  parameter STRAT_COUNT = UT_STRATS;
  parameter FIELD_COUNT = FIELDS;
  parameter TERM_COUNT = TERMS;

  localparam IDS = 1 << MSGID_W;
  localparam FIELD_INDEX_W = FIELD_COUNT > 1 ? $clog2(FIELD_COUNT) : 1;
  localparam [TM_OPD_W-1:0] OPD_FIELDS = FIELD_COUNT[TM_OPD_W-1:0];
  localparam OPDS = TERM_COUNT + 1;
  localparam PRICE_OPD = TERM_COUNT;
  localparam KNOWN_STAMP_W = STAMP_W + 1;
  localparam WORD_W = 3;
  localparam DIFF_W = VALUE_W + 2;
  localparam integer WORD_BID_PX = BK_BID_PX / BOOKVAL_W;
  localparam integer WORD_ASK_PX = BK_ASK_PX / BOOKVAL_W;

  input wire clk;
  input wire rst_n;
  input wire [WAY_W-1:0] way_i;
  input wire load_i;
  input wire [ROW_W-1:0] row_i;
  input wire [2*SL_W-1:0] slot_i;
  input wire [MSGID_W-1:0] msg_id_i;
  input wire [TYPE_W-1:0] msg_type_i;
  input wire [INSTR_W-1:0] msg_instr_i;
  input wire msg_age_ok_i;
  input wire [STRAT_COUNT-1:0] msg_bank_i;
  input wire [SEQ_W-1:0] msg_seq_i;
  input wire [PORT_W-1:0] msg_port_i;
  input wire [TAG_W-1:0] msg_tag_i;
  input wire [PRICE_W-1:0] msg_mid_i;
  input wire [STAMP_W-1:0] msg_stamp_i;
  input wire [STAMP_W-1:0] msg_sof_i;
  input wire msg_vd_known_i;
  input wire msg_vd_bad_i;
  input wire [FIELD_COUNT-1:0] snap_valid_i;
  input wire [FIELD_COUNT*VALUE_W-1:0] snap_value_i;
  input wire [FIELD_COUNT*STAMP_W-1:0] snap_stamp_i;
  input wire snap_bl_seen_i;
  input wire [STAMP_W-1:0] snap_bl_stamp_i;
  input wire pair_valid_i;
  input wire [INSTR_W-1:0] pair_instr_i;
  /* verilator lint_off UNUSEDSIGNAL */  // the entry's frame arrives decoded on the leg_* ports
  input wire [LEG_W-1:0] leg_i;
  /* verilator lint_on UNUSEDSIGNAL */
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
  output reg ev_valid_o;
  output reg ev_fire_o;
  output reg ev_leg_miss_o;
  output reg [MSGID_W-1:0] ev_id_o;
  output reg [STRAT_W-1:0] ev_strat_o;
  output reg [ORD_W-1:0] ev_ord_o;
  output reg [PRICE_W-1:0] ev_price_o;
  output reg [PRICE_W-1:0] ev_offset_o;

  integer j;
  integer lane;

  // ---------------------------------------------------------------------------
  // Operand codes
  // ---------------------------------------------------------------------------
  function automatic opd_field;
    input [TM_OPD_W-1:0] opd;
    opd_field = opd < OPD_FIELDS;
  endfunction

  function automatic opd_book;
    input [TM_OPD_W-1:0] opd;
    opd_book = (opd >= OPD_BID_PX && opd <= OPD_SPREAD) || opd == OPD_EDGE_SELL;
  endfunction

  function automatic opd_leg;
    input [TM_OPD_W-1:0] opd;
    opd_leg = opd >= OPD_LEG_BID && opd <= OPD_EDGE_SELL;
  endfunction

  function automatic opd_known;
    input [TM_OPD_W-1:0] opd;
    opd_known = opd_field(opd) || opd_book(opd) || opd_leg(opd) || opd == OPD_ZERO;
  endfunction

  function automatic price_known;
    input [TM_OPD_W-1:0] opd;
    price_known = opd_field(opd) || (opd >= OPD_BID_PX && opd <= OPD_TRD_SZ) || opd == OPD_ZERO;
  endfunction

  // book word (32-bit index into BK_*) of the first operand
  function automatic [WORD_W-1:0] opd_word;
    input [TM_OPD_W-1:0] opd;
    begin
      if (opd == OPD_SPREAD) begin
        opd_word = WORD_ASK_PX[WORD_W-1:0];
      end else if (opd == OPD_EDGE_SELL) begin
        opd_word = WORD_BID_PX[WORD_W-1:0];
      end else begin
        opd_word = opd[WORD_W-1:0] - OPD_BID_PX[WORD_W-1:0];
      end
    end
  endfunction

  function automatic sub_book;
    input [TM_OPD_W-1:0] opd;
    sub_book = opd == OPD_SPREAD || opd == OPD_EDGE_BUY;
  endfunction

  // ask word for the buy edge, bid word for the spread
  function automatic sub_ask;
    input [TM_OPD_W-1:0] opd;
    sub_ask = opd == OPD_EDGE_BUY;
  endfunction

  function automatic [1:0] owner_bank;
    input [STRAT_COUNT-1:0] bank;
    input [STRAT_W-1:0] owner;
    integer i;
    begin
      owner_bank = 2'b00;
      for (i = 0; i < STRAT_COUNT; i = i + 1) begin
        if (owner == i[STRAT_W-1:0]) begin
          owner_bank = {1'b1, bank[i]};
        end
      end
    end
  endfunction

  // later of two arrival stamps, in 16-bit serial order
  function automatic [STAMP_W:0] later;
    input [STAMP_W:0] a;
    input [STAMP_W:0] b;
    reg [STAMP_W-1:0] diff;
    begin
      diff = a[STAMP_W-1:0] - b[STAMP_W-1:0];
      if (!a[STAMP_W]) begin
        later = b;
      end else if (!b[STAMP_W]) begin
        later = a;
      end else if (!diff[STAMP_W-1] && diff != {STAMP_W{1'b0}}) begin
        later = a;
      end else begin
        later = b;
      end
    end
  endfunction

  // results that satisfy a comparison, as {less, equal, greater}
  function automatic [2:0] cmp_mask;
    input [TM_CMP_W-1:0] cmp;
    begin
      case (cmp)
        CMP_TRUE: cmp_mask = 3'b111;
        CMP_EQ:   cmp_mask = 3'b010;
        CMP_NE:   cmp_mask = 3'b101;
        CMP_LT:   cmp_mask = 3'b100;
        CMP_LE:   cmp_mask = 3'b110;
        CMP_GT:   cmp_mask = 3'b001;
        CMP_GE:   cmp_mask = 3'b011;
        default:  cmp_mask = 3'b000;
      endcase
    end
  endfunction

  function automatic [VALUE_W-1:0] sext32;
    input [BOOKVAL_W-1:0] value;
    sext32 = {{(VALUE_W - BOOKVAL_W) {value[BOOKVAL_W-1]}}, value};
  endfunction

  // ---------------------------------------------------------------------------
  // Bank copy and hit
  // ---------------------------------------------------------------------------
  // A copy is live when its own owner has that bank active. A row that changed
  // owner can have both copies live, and then the bank 0 copy is used.
  wire [SL_W-1:0] trg_copy0 = slot_i[0+:SL_W];
  wire [SL_W-1:0] trg_copy1 = slot_i[SL_W+:SL_W];
  wire [1:0] trg_bank0 = owner_bank(msg_bank_i, trg_copy0[SL_OWNER_LSB+:STRAT_W]);
  wire [1:0] trg_bank1 = owner_bank(msg_bank_i, trg_copy1[SL_OWNER_LSB+:STRAT_W]);
  wire trg_live0 = trg_bank0 == 2'b10;
  wire trg_live1 = trg_bank1 == 2'b11;
  wire [SL_W-1:0] trg_copy = trg_live0 ? trg_copy0 : trg_copy1;

  wire trg_hit = load_i && (trg_live0 || trg_live1) && trg_copy[SL_ARMED] &&
      trg_copy[SL_TYPE_LSB+:TYPE_W] == msg_type_i &&
      trg_copy[SL_INSTR_LSB+:INSTR_W] == msg_instr_i && msg_age_ok_i;

  wire trg_leg_same = pair_instr_i == trg_copy[SL_LEG_LSB+:INSTR_W];
  wire trg_leg_match = pair_valid_i && trg_leg_same;
  wire trg_leg_mismatch = pair_valid_i && !trg_leg_same;
  wire trg_leg_ok = (UT_SPREAD != 0) && trg_leg_match;

  wire [VALUE_W-1:0] trg_leg_bid = sext32(leg_i[LEG_BID+:BOOKVAL_W]);
  wire [VALUE_W-1:0] trg_leg_ask = sext32(leg_i[LEG_ASK+:BOOKVAL_W]);

  // ---------------------------------------------------------------------------
  // Operand decode at load
  // ---------------------------------------------------------------------------
  reg [TM_OPD_W-1:0] trg_opd[0:OPDS-1];
  reg [TM_CMP_W-1:0] trg_cmp[0:OPDS-1];
  reg [OPDS-1:0] trg_ld_need;
  reg [OPDS-1:0] trg_ld_a_ok;
  reg [VALUE_W-1:0] trg_ld_a_value[0:OPDS-1];
  reg [OPDS-1:0] trg_ld_b_ok;
  reg [VALUE_W-1:0] trg_ld_b_value[0:OPDS-1];
  reg [OPDS-1:0] trg_ld_stamp_ok;
  reg [STAMP_W-1:0] trg_ld_stamp[0:OPDS-1];
  reg trg_ld_nofire;
  reg trg_ld_leg_miss;
  reg trg_ld_leg_used;
  reg trg_ld_book;

  always @* begin
    trg_ld_nofire   = !price_known(trg_copy[SL_PSRC_LSB+:TM_OPD_W]);
    trg_ld_leg_miss = 1'b0;
    trg_ld_leg_used = 1'b0;
    trg_ld_book     = 1'b0;
    for (j = 0; j < OPDS; j = j + 1) begin
      if (j == PRICE_OPD) begin
        trg_opd[j]     = trg_copy[SL_PSRC_LSB+:TM_OPD_W];
        trg_cmp[j]     = CMP_TRUE;
        trg_ld_need[j] = price_known(trg_opd[j]);
      end else begin
        trg_opd[j] = trg_copy[SL_TERM_LSB+j*SL_TERM_W+TM_OPD_LSB+:TM_OPD_W];
        trg_cmp[j] = trg_copy[SL_TERM_LSB+j*SL_TERM_W+TM_CMP_LSB+:TM_CMP_W];
        trg_ld_need[j] = trg_cmp[j] != CMP_TRUE && trg_cmp[j] != CMP_FALSE &&
            opd_known(trg_opd[j]) && !(opd_leg(trg_opd[j]) && !trg_leg_ok);
        if (trg_cmp[j] == CMP_FALSE) begin
          trg_ld_nofire = 1'b1;
        end
        if (trg_cmp[j] != CMP_TRUE && trg_cmp[j] != CMP_FALSE) begin
          if (!opd_known(trg_opd[j]) || (opd_leg(trg_opd[j]) && !trg_leg_ok)) begin
            trg_ld_nofire = 1'b1;
          end
          if (opd_leg(trg_opd[j]) && trg_leg_mismatch) begin
            trg_ld_leg_miss = 1'b1;
          end
          if (opd_leg(trg_opd[j]) && trg_leg_ok) begin
            trg_ld_leg_used = 1'b1;
          end
        end
      end

      // first operand
      if (opd_field(trg_opd[j])) begin
        trg_ld_a_ok[j]     = snap_valid_i[trg_opd[j][FIELD_INDEX_W-1:0]];
        trg_ld_a_value[j]  = snap_value_i[trg_opd[j][FIELD_INDEX_W-1:0]*VALUE_W+:VALUE_W];
        trg_ld_stamp_ok[j] = trg_ld_need[j] && snap_valid_i[trg_opd[j][FIELD_INDEX_W-1:0]];
        trg_ld_stamp[j]    = snap_stamp_i[trg_opd[j][FIELD_INDEX_W-1:0]*STAMP_W+:STAMP_W];
      end else begin
        trg_ld_a_ok[j] = !opd_book(trg_opd[j]);
        trg_ld_a_value[j]  = trg_opd[j] == OPD_LEG_ASK ? trg_leg_ask :
            (trg_opd[j] == OPD_LEG_BID || trg_opd[j] == OPD_EDGE_BUY) ? trg_leg_bid :
            {VALUE_W{1'b0}};
        trg_ld_stamp_ok[j] = 1'b0;
        trg_ld_stamp[j] = {STAMP_W{1'b0}};
      end

      // second operand, subtracted
      trg_ld_b_ok[j] = !sub_book(trg_opd[j]);
      trg_ld_b_value[j] = trg_opd[j] == OPD_EDGE_SELL ? trg_leg_ask : {VALUE_W{1'b0}};

      if (trg_ld_need[j] && (opd_book(trg_opd[j]) || sub_book(trg_opd[j]))) begin
        trg_ld_book = 1'b1;
      end
    end

    // a way that cannot fire is evaluated at once
    if (trg_ld_nofire) begin
      trg_ld_need = {OPDS{1'b0}};
      trg_ld_book = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Context
  // ---------------------------------------------------------------------------
  reg trg_ctx_valid_q;
  reg [MSGID_W-1:0] trg_ctx_id_q;
  reg [OPDS-1:0] trg_ctx_need_q;
  reg [OPDS-1:0] trg_ctx_a_ok_q;
  reg [OPDS-1:0] trg_ctx_b_ok_q;
  reg [OPDS-1:0] trg_ctx_stamp_ok_q;
  reg trg_ctx_nofire_q;
  reg trg_ctx_leg_miss_q;
  reg trg_ctx_leg_used_q;
  reg trg_ctx_leg_stale_q;
  reg trg_ctx_leg_dep_q;
  reg trg_ctx_vd_known_q;
  reg trg_ctx_vd_bad_q;
  reg trg_ctx_leg_known_q;
  reg trg_ctx_leg_bad_q;
  reg [PORT_W-1:0] trg_ctx_leg_port_q;
  reg [TAG_W-1:0] trg_ctx_leg_tag_q;
  reg [STAMP_W-1:0] trg_ctx_sof_q;
  reg trg_ctx_book_q;
  reg trg_ctx_bl_ok_q;
  reg trg_ctx_late_q;
  reg [VALUE_W-1:0] trg_ctx_a_value_q[0:OPDS-1];
  reg [VALUE_W-1:0] trg_ctx_b_value_q[0:OPDS-1];
  reg [STAMP_W-1:0] trg_ctx_stamp_q[0:OPDS-1];
  reg [TM_OPD_W-1:0] trg_ctx_opd_q[0:OPDS-1];
  reg [2:0] trg_ctx_mask_q[0:OPDS-1];
  reg [TM_THR_W-1:0] trg_ctx_thr_q[0:OPDS-1];
  reg [STAMP_W-1:0] trg_ctx_is_stamp_q;
  reg [STAMP_W-1:0] trg_ctx_bl_stamp_q;
  reg [STAMP_W-1:0] trg_ctx_late_stamp_q;
  reg [STRAT_W-1:0] trg_ctx_owner_q;
  reg [TMPL_W-1:0] trg_ctx_tmpl_q;
  reg trg_ctx_side_q;
  reg [QTY_W-1:0] trg_ctx_qty_q;
  reg [RSLOT_W-1:0] trg_ctx_rslot_q;
  reg [PRICE_W-1:0] trg_ctx_offset_q;
  reg [ROW_W-1:0] trg_ctx_row_q;
  reg [SEQ_W-1:0] trg_ctx_seq_q;
  reg [PORT_W-1:0] trg_ctx_port_q;
  reg [TAG_W-1:0] trg_ctx_tag_q;
  reg [PRICE_W-1:0] trg_ctx_mid_q;
  reg [INSTR_W-1:0] trg_ctx_instr_q;

  // ---------------------------------------------------------------------------
  // Arrivals after load
  // ---------------------------------------------------------------------------
  wire trg_bm_hit = bm_valid_i && bm_i[BE_ID_LSB+:MSGID_W] == trg_ctx_id_q;
  wire [BK_W-1:0] trg_bm_entry = bm_i[BE_ENTRY_LSB+:BK_W];

  reg [OPDS-1:0] trg_lane_hit;
  reg [VALUE_W-1:0] trg_lane_value[0:OPDS-1];
  reg trg_bl_lane_hit;
  reg trg_late_now;
  reg [STAMP_W-1:0] trg_late_now_stamp;

  always @* begin
    trg_bl_lane_hit    = 1'b0;
    trg_late_now       = 1'b0;
    trg_late_now_stamp = {STAMP_W{1'b0}};
    for (j = 0; j < OPDS; j = j + 1) begin
      trg_lane_hit[j]   = 1'b0;
      trg_lane_value[j] = {VALUE_W{1'b0}};
      // A field reaches one lane only, so the lanes are ORed.
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (fl_valid_i[lane] && fl_i[lane*FL_W+FL_ID_LSB+:MSGID_W] == trg_ctx_id_q && opd_field(
                trg_ctx_opd_q[j]
            ) && fl_i[lane*FL_W+FL_IDX_LSB+:FIDX_W] == trg_ctx_opd_q[j][FIDX_W-1:0]) begin
          trg_lane_hit[j]   = 1'b1;
          trg_lane_value[j] = trg_lane_value[j] | fl_i[lane*FL_W+FL_VALUE_LSB+:VALUE_W];
          if (trg_ctx_need_q[j] && !trg_ctx_a_ok_q[j]) begin
            trg_late_now       = 1'b1;
            trg_late_now_stamp = fl_i[lane*FL_W+FL_STAMP_LSB+:STAMP_W];
          end
        end
      end
    end
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      if (fl_valid_i[lane] && fl_i[lane*FL_W+FL_BOOK_LAST] &&
          fl_i[lane*FL_W+FL_ID_LSB+:MSGID_W] == trg_ctx_id_q) begin
        trg_bl_lane_hit = 1'b1;
        if (trg_ctx_book_q && !trg_ctx_bl_ok_q) begin
          trg_late_now       = 1'b1;
          trg_late_now_stamp = fl_i[lane*FL_W+FL_STAMP_LSB+:STAMP_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Effective operands and readiness
  // ---------------------------------------------------------------------------
  reg [VALUE_W-1:0] trg_a[0:OPDS-1];
  reg [VALUE_W-1:0] trg_b[0:OPDS-1];
  reg [OPDS-1:0] trg_a_now_ok;
  reg [OPDS-1:0] trg_b_now_ok;
  reg trg_ready;
  reg trg_dead;
  reg [WORD_W-1:0] trg_word;

  always @* begin
    trg_ready = trg_ctx_valid_q;
    trg_dead  = 1'b0;
    for (j = 0; j < OPDS; j = j + 1) begin
      trg_word = opd_word(trg_ctx_opd_q[j]);
      if (trg_ctx_a_ok_q[j]) begin
        trg_a[j] = trg_ctx_a_value_q[j];
        trg_a_now_ok[j] = 1'b1;
      end else if (opd_book(trg_ctx_opd_q[j])) begin
        trg_a[j] = sext32(trg_bm_entry[trg_word*BOOKVAL_W+:BOOKVAL_W]);
        trg_a_now_ok[j] = trg_bm_hit;
      end else begin
        trg_a[j] = trg_lane_value[j];
        trg_a_now_ok[j] = trg_lane_hit[j];
      end
      if (trg_ctx_b_ok_q[j]) begin
        trg_b[j] = trg_ctx_b_value_q[j];
        trg_b_now_ok[j] = 1'b1;
      end else begin
        trg_b[j] = sub_ask(trg_ctx_opd_q[j]) ? sext32(trg_bm_entry[BK_ASK_PX+:BOOKVAL_W]) :
            sext32(trg_bm_entry[BK_BID_PX+:BOOKVAL_W]);
        trg_b_now_ok[j] = trg_bm_hit;
      end
      if (trg_ctx_need_q[j] && !(trg_a_now_ok[j] && trg_b_now_ok[j])) begin
        trg_ready = 1'b0;
      end
      if (trg_ctx_need_q[j] && opd_field(trg_ctx_opd_q[j]) && !trg_ctx_a_ok_q[j]) begin
        trg_dead = 1'b1;
      end
    end
    if (trg_ctx_book_q && !bl_seen_i[trg_ctx_id_q]) begin
      trg_dead = 1'b1;
    end
    trg_dead = trg_dead && trg_ctx_valid_q && me_seen_i[trg_ctx_id_q] && !trg_ready;
  end

  // ---------------------------------------------------------------------------
  // Terms
  // ---------------------------------------------------------------------------
  // a - b - thr is reduced carry-save to s + c + 1, so one adder gives the
  // sign, and the result is zero exactly when c is the complement of s.
  reg [TERM_COUNT-1:0] trg_term;
  reg [DIFF_W-1:0] trg_x;
  reg [DIFF_W-1:0] trg_y;
  reg [DIFF_W-1:0] trg_z;
  reg [DIFF_W-1:0] trg_sum;
  reg [DIFF_W-1:0] trg_carry;
  reg [DIFF_W:0] trg_total;
  reg trg_negative;
  reg trg_zero;

  always @* begin
    for (j = 0; j < TERM_COUNT; j = j + 1) begin
      trg_x = {{2{trg_a[j][VALUE_W-1]}}, trg_a[j]};
      trg_y = ~{{2{trg_b[j][VALUE_W-1]}}, trg_b[j]};
      trg_z = ~{{(DIFF_W - TM_THR_W) {trg_ctx_thr_q[j][TM_THR_W-1]}}, trg_ctx_thr_q[j]};
      trg_sum = trg_x ^ trg_y ^ trg_z;
      trg_carry = {
        (trg_x[DIFF_W-2:0] & trg_y[DIFF_W-2:0]) | (trg_x[DIFF_W-2:0] & trg_z[DIFF_W-2:0]) |
                   (trg_y[DIFF_W-2:0] & trg_z[DIFF_W-2:0]),
        1'b1
      };
      trg_total = {trg_sum, 1'b1} + {trg_carry, 1'b1};
      trg_negative = trg_total[DIFF_W];
      trg_zero = &(trg_sum ^ trg_carry);
      trg_term[j] = (trg_negative && trg_ctx_mask_q[j][2]) || (trg_zero && trg_ctx_mask_q[j][1]) ||
          (!trg_negative && !trg_zero && trg_ctx_mask_q[j][0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Order stamp
  // ---------------------------------------------------------------------------
  // A term that is not built gives no stamp.
  reg [TERMS*KNOWN_STAMP_W-1:0] trg_term_stamp;

  always @* begin
    trg_term_stamp = {(TERMS * KNOWN_STAMP_W) {1'b0}};
    for (j = 0; j < TERM_COUNT; j = j + 1) begin
      trg_term_stamp[j*KNOWN_STAMP_W+:KNOWN_STAMP_W] = {trg_ctx_stamp_ok_q[j], trg_ctx_stamp_q[j]};
    end
  end

  wire [STAMP_W:0] trg_stamp_a = later(
      trg_term_stamp[0*KNOWN_STAMP_W+:KNOWN_STAMP_W], trg_term_stamp[1*KNOWN_STAMP_W+:KNOWN_STAMP_W]
  );
  wire [STAMP_W:0] trg_stamp_b = later(
      trg_term_stamp[2*KNOWN_STAMP_W+:KNOWN_STAMP_W], trg_term_stamp[3*KNOWN_STAMP_W+:KNOWN_STAMP_W]
  );
  wire [STAMP_W:0] trg_stamp_c = later(
      {
        trg_ctx_stamp_ok_q[PRICE_OPD], trg_ctx_stamp_q[PRICE_OPD]
      },
      {
        trg_ctx_book_q && trg_ctx_bl_ok_q, trg_ctx_bl_stamp_q
      }
  );
  wire [STAMP_W:0] trg_stamp_d = later({1'b1, trg_ctx_is_stamp_q}, trg_stamp_a);
  wire [STAMP_W:0] trg_stamp_e = later(trg_stamp_b, trg_stamp_c);
  /* verilator lint_off UNUSEDSIGNAL */  // always valid, the IS stamp is in the tree
  wire [STAMP_W:0] trg_stamp_loaded = later(trg_stamp_d, trg_stamp_e);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STAMP_W-1:0] trg_stamp = trg_late_now ? trg_late_now_stamp :
      trg_ctx_late_q ? trg_ctx_late_stamp_q : trg_stamp_loaded[STAMP_W-1:0];

  // ---------------------------------------------------------------------------
  // Frame verdicts
  // ---------------------------------------------------------------------------
  wire trg_own_hit;
  wire trg_own_hit_bad;
  wire trg_leg_hit;
  wire trg_leg_hit_bad;

  ut_trg_snoop u_own_snoop (
      .vd_valid_i(vd_valid_i),
      .vd_i      (vd_i),
      .port_i    (trg_ctx_port_q),
      .tag_i     (trg_ctx_tag_q),
      .hit_o     (trg_own_hit),
      .bad_o     (trg_own_hit_bad)
  );

  ut_trg_snoop u_leg_snoop (
      .vd_valid_i(vd_valid_i),
      .vd_i      (vd_i),
      .port_i    (trg_ctx_leg_port_q),
      .tag_i     (trg_ctx_leg_tag_q),
      .hit_o     (trg_leg_hit),
      .bad_o     (trg_leg_hit_bad)
  );

  // a known verdict is kept, so a later frame reusing the tag cannot change it
  wire trg_vd_known = trg_ctx_vd_known_q || trg_own_hit;
  wire trg_vd_bad = trg_ctx_vd_known_q ? trg_ctx_vd_bad_q : trg_own_hit_bad;
  wire trg_leg_known = trg_ctx_leg_dep_q && (trg_ctx_leg_known_q || trg_leg_hit);
  wire trg_leg_bad = trg_ctx_leg_dep_q &&
      (trg_ctx_leg_known_q ? trg_ctx_leg_bad_q : trg_leg_hit_bad);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trg_ctx_vd_known_q  <= 1'b0;
      trg_ctx_vd_bad_q    <= 1'b0;
      trg_ctx_leg_dep_q   <= 1'b0;
      trg_ctx_leg_known_q <= 1'b0;
      trg_ctx_leg_bad_q   <= 1'b0;
      trg_ctx_leg_port_q  <= {PORT_W{1'b0}};
      trg_ctx_leg_tag_q   <= {TAG_W{1'b0}};
    end else if (load_i) begin
      trg_ctx_vd_known_q  <= msg_vd_known_i;
      trg_ctx_vd_bad_q    <= msg_vd_bad_i;
      trg_ctx_leg_dep_q   <= trg_ld_leg_used && leg_dep_i;
      trg_ctx_leg_known_q <= leg_known_i;
      trg_ctx_leg_bad_q   <= leg_bad_i;
      trg_ctx_leg_port_q  <= leg_port_i;
      trg_ctx_leg_tag_q   <= leg_tag_i;
    end else begin
      trg_ctx_vd_known_q  <= trg_vd_known;
      trg_ctx_vd_bad_q    <= trg_vd_bad;
      trg_ctx_leg_known_q <= trg_leg_known;
      trg_ctx_leg_bad_q   <= trg_leg_bad;
    end
  end

  // ---------------------------------------------------------------------------
  // Context update
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trg_ctx_valid_q <= 1'b0;
      trg_ctx_id_q    <= {MSGID_W{1'b0}};
      trg_ctx_need_q  <= {OPDS{1'b0}};
      trg_ctx_a_ok_q  <= {OPDS{1'b0}};
      trg_ctx_b_ok_q  <= {OPDS{1'b0}};
      trg_ctx_book_q  <= 1'b0;
      trg_ctx_bl_ok_q <= 1'b0;
      trg_ctx_late_q  <= 1'b0;
    end else if (load_i) begin
      trg_ctx_valid_q <= trg_hit;
      trg_ctx_id_q    <= msg_id_i;
      trg_ctx_need_q  <= trg_ld_need;
      trg_ctx_a_ok_q  <= trg_ld_a_ok;
      trg_ctx_b_ok_q  <= trg_ld_b_ok;
      trg_ctx_book_q  <= trg_ld_book;
      trg_ctx_bl_ok_q <= snap_bl_seen_i;
      trg_ctx_late_q  <= 1'b0;
    end else begin
      if (trg_ready || trg_dead) begin
        trg_ctx_valid_q <= 1'b0;
      end
      trg_ctx_a_ok_q <= trg_ctx_a_ok_q | trg_a_now_ok;
      trg_ctx_b_ok_q <= trg_ctx_b_ok_q | trg_b_now_ok;
      if (trg_bl_lane_hit) begin
        trg_ctx_bl_ok_q <= 1'b1;
      end
      if (trg_late_now) begin
        trg_ctx_late_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load_i) begin
      for (j = 0; j < OPDS; j = j + 1) begin
        trg_ctx_a_value_q[j] <= trg_ld_a_value[j];
        trg_ctx_b_value_q[j] <= trg_ld_b_value[j];
        trg_ctx_stamp_q[j] <= trg_ld_stamp[j];
        trg_ctx_opd_q[j] <= trg_opd[j];
        trg_ctx_mask_q[j] <= cmp_mask(trg_cmp[j]);
        trg_ctx_thr_q[j]     <= j == PRICE_OPD ? {TM_THR_W{1'b0}} :
            trg_copy[SL_TERM_LSB+j*SL_TERM_W+TM_THR_LSB+:TM_THR_W];
      end
      trg_ctx_stamp_ok_q  <= trg_ld_stamp_ok;
      trg_ctx_nofire_q    <= trg_ld_nofire;
      trg_ctx_leg_miss_q  <= trg_ld_leg_miss;
      trg_ctx_leg_used_q  <= trg_ld_leg_used;
      trg_ctx_leg_stale_q <= leg_stale_i;
      trg_ctx_sof_q       <= msg_sof_i;
      trg_ctx_is_stamp_q  <= msg_stamp_i;
      trg_ctx_bl_stamp_q  <= snap_bl_stamp_i;
      trg_ctx_owner_q     <= trg_copy[SL_OWNER_LSB+:STRAT_W];
      trg_ctx_tmpl_q      <= trg_copy[SL_TMPL_LSB+:TMPL_W];
      trg_ctx_side_q      <= trg_copy[SL_SIDE];
      trg_ctx_qty_q       <= trg_copy[SL_QTY_LSB+:QTY_W];
      trg_ctx_rslot_q     <= trg_copy[SL_RSLOT_LSB+:RSLOT_W];
      trg_ctx_offset_q    <= trg_copy[SL_POFF_LSB+:PRICE_W];
      trg_ctx_row_q       <= row_i;
      trg_ctx_seq_q       <= msg_seq_i;
      trg_ctx_port_q      <= msg_port_i;
      trg_ctx_tag_q       <= msg_tag_i;
      trg_ctx_mid_q       <= msg_mid_i;
      trg_ctx_instr_q     <= msg_instr_i;
    end else begin
      for (j = 0; j < OPDS; j = j + 1) begin
        if (!trg_ctx_a_ok_q[j]) begin
          trg_ctx_a_value_q[j] <= trg_a[j];
        end
        if (!trg_ctx_b_ok_q[j]) begin
          trg_ctx_b_value_q[j] <= trg_b[j];
        end
      end
      if (trg_bl_lane_hit && !trg_ctx_bl_ok_q) begin
        trg_ctx_bl_stamp_q <= trg_late_now_stamp;
      end
      if (trg_late_now) begin
        trg_ctx_late_stamp_q <= trg_late_now_stamp;
      end
    end
  end

  assign ctx_valid_o = trg_ctx_valid_q;

  // ---------------------------------------------------------------------------
  // Evaluation register
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_o    <= 1'b0;
      ev_fire_o     <= 1'b0;
      ev_leg_miss_o <= 1'b0;
    end else begin
      ev_valid_o <= trg_ready;
      ev_fire_o <= trg_ready && !trg_ctx_nofire_q && !(trg_ctx_leg_used_q && trg_ctx_leg_stale_q) &&
          &trg_term;
      ev_leg_miss_o <= trg_ready && trg_ctx_leg_miss_q;
    end
  end

  // The record is taken every cycle and read only with ev_valid_o, which
  // keeps the ready decision off the enables of its flops.
  always @(posedge clk) begin
    ev_id_o                          <= trg_ctx_id_q;
    ev_strat_o                       <= trg_ctx_owner_q;
    ev_price_o                       <= trg_a[PRICE_OPD][PRICE_W-1:0];
    ev_offset_o                      <= trg_ctx_offset_q;
    ev_ord_o                         <= {ORD_W{1'b0}};
    ev_ord_o[ORD_STRAT_LSB+:STRAT_W] <= trg_ctx_owner_q;
    ev_ord_o[ORD_WAY_LSB+:WAY_W]     <= way_i;
    ev_ord_o[ORD_ROW_LSB+:ROW_W]     <= trg_ctx_row_q;
    ev_ord_o[ORD_TMPL_LSB+:TMPL_W]   <= trg_ctx_tmpl_q;
    ev_ord_o[ORD_SIDE]               <= trg_ctx_side_q;
    ev_ord_o[ORD_QTY_LSB+:QTY_W]     <= trg_ctx_qty_q;
    ev_ord_o[ORD_RSLOT_LSB+:RSLOT_W] <= trg_ctx_rslot_q;
    ev_ord_o[ORD_PORT_LSB+:PORT_W]   <= trg_ctx_port_q;
    ev_ord_o[ORD_TAG_LSB+:TAG_W]     <= trg_ctx_tag_q;
    ev_ord_o[ORD_MID_LSB+:PRICE_W]   <= trg_ctx_mid_q;
    ev_ord_o[ORD_INSTR_LSB+:INSTR_W] <= trg_ctx_instr_q;
    ev_ord_o[ORD_SEQ_LSB+:SEQ_W]     <= trg_ctx_seq_q;
    ev_ord_o[ORD_STAMP_LSB+:STAMP_W] <= trg_stamp;
    ev_ord_o[ORD_VD_KNOWN]           <= trg_vd_known;
    ev_ord_o[ORD_VD_BAD]             <= trg_vd_bad;
    ev_ord_o[ORD_LEG_DEP]            <= trg_ctx_leg_dep_q;
    ev_ord_o[ORD_LEG_KNOWN]          <= trg_leg_known;
    ev_ord_o[ORD_LEG_BAD]            <= trg_leg_bad;
    ev_ord_o[ORD_SOF_LSB+:STAMP_W]   <= trg_ctx_sof_q;
    if (trg_ctx_leg_dep_q) begin
      ev_ord_o[ORD_LEG_PORT_LSB+:PORT_W] <= trg_ctx_leg_port_q;
      ev_ord_o[ORD_LEG_TAG_LSB+:TAG_W]   <= trg_ctx_leg_tag_q;
    end
  end

endmodule
