// ============================================================================
// ut_dec.v : programmable feed message decoder
// ============================================================================

module ut_dec (
    clk,
    rst_n,
    ad_valid_i,
    ad_ready_o,
    ad_i,
    stamp_i,
    age_limit_i,
    cfg_req_i,
    cfg_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    frame_o,
    idle_o,
    mh_valid_o,
    mh_o,
    is_valid_o,
    is_o,
    fl_valid_o,
    fl_o,
    me_valid_o,
    me_o,
    msg_o,
    unknown_o,
    trunc_o,
    age_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  // Declared after the includes, so that the counts default to the build's.
  // A count may be reduced for layout, never raised, because the records keep
  // the widths of the build.
  parameter FEED = 0;
  parameter TYPE_COUNT = TYPES;
  parameter FIELD_COUNT = FIELDS;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam SLOT_W = TYPE_COUNT > 1 ? $clog2(TYPE_COUNT) : 1;
  localparam FIELD_INDEX_W = FIELD_COUNT > 1 ? $clog2(FIELD_COUNT) : 1;
  localparam BYTE_W = 8;
  localparam END_W = 8;
  localparam OFF_W = 16;
  localparam CNT_W = 16;
  localparam POS_W = 3;
  localparam WM1_W = 3;
  localparam FORM_W = 5;
  localparam WINDOW_W = 64;
  localparam EXT_W = WINDOW_W + BT_DATA_W;
  localparam DESC_W = FIELD_COUNT * DT_FIELD_W;
  localparam ENDS_W = FIELD_COUNT * END_W;

  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_IDLE = 2'd0;
  localparam [KIND_W-1:0] KIND_MSG = 2'd2;
  localparam [KIND_W-1:0] KIND_DROP = 2'd3;

  localparam MIN_LEN_BITS = 2;
  localparam INSTR_BITS = $clog2(UT_INSTRS);

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire ad_valid_i;
  output wire ad_ready_o;
  input wire [AD_W-1:0] ad_i;
  input wire [STAMP_W-1:0] stamp_i;
  input wire [STAMP_W-1:0] age_limit_i;
  input wire cfg_req_i;
  input wire [CFG_W-1:0] cfg_i;
  output wire cfg_ack_o;
  output wire cfg_err_o;
  output wire [CFG_DATA_W-1:0] cfg_rdata_o;
  output wire [DF_W-1:0] frame_o;
  output reg idle_o;
  output reg mh_valid_o;
  output reg [MH_W-1:0] mh_o;
  output reg is_valid_o;
  output reg [IS_W-1:0] is_o;
  output reg [LANES-1:0] fl_valid_o;
  output reg [LANES*FL_W-1:0] fl_o;
  output reg me_valid_o;
  output reg [ME_W-1:0] me_o;
  output reg msg_o;
  output reg unknown_o;
  output reg trunc_o;
  output reg age_o;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg [KIND_W-1:0] dec_kind_q;
  reg [OFF_W-1:0] dec_msg_off_q;
  reg dec_len_known_q;
  reg [OFF_W-1:0] dec_len_q;
  reg dec_dlv_q;
  reg [MSGID_W-1:0] dec_id_q;
  reg [MSGID_W-1:0] dec_next_id_q;
  reg [CNT_W-1:0] dec_idx_q;
  reg [CNT_W-1:0] dec_next_idx_q;
  reg [CNT_W-1:0] dec_count_q;
  reg [SEQ_W-1:0] dec_seq_q;
  reg [STAMP_W-1:0] dec_first_stamp_q;
  reg dec_any_q;
  reg dec_more_q;
  reg [WINDOW_W-1:0] dec_hist_q;
  reg dec_ins_ok_q;
  reg [END_W-1:0] dec_ins_end_q;
  reg [FORM_W-1:0] dec_ins_form_q;
  reg dec_ins_book_q;

  // --------------------------------------------------------------------------
  // Layout tables
  // --------------------------------------------------------------------------
  wire [END_W-1:0] dec_len_end;
  wire [LANES*BYTE_W-1:0] dec_bytes;
  wire [LANES-1:0] dec_lane_hit;
  wire [LANES*SLOT_W-1:0] dec_lane_slot;
  wire [LANES*TYPE_COUNT-1:0] dec_lane_lowest;
  reg [LANES-1:0] dec_lookup_hit;
  reg [LANES*SLOT_W-1:0] dec_lookup_slot;
  reg [LANES*TYPE_COUNT-1:0] dec_lookup_lowest;
  reg [SLOT_W-1:0] dec_sel_slot;
  reg [TYPE_COUNT-1:0] dec_sel_onehot;
  wire [DESC_W-1:0] dec_new_desc;
  wire [ENDS_W-1:0] dec_new_end;
  wire [FIELD_COUNT-1:0] dec_new_book_last;
  wire [FIELD_COUNT-1:0] dec_new_instr;
  wire dec_new_has_book;
  wire dec_info_instr;
  wire [END_W-1:0] dec_info_instr_end;
  wire [FORM_W-1:0] dec_info_instr_form;
  wire dec_info_has_book;
  reg [TYPE_COUNT-1:0] dec_onehot_s1;

  ut_dec_table #(
      .FEED       (FEED),
      .TYPE_COUNT (TYPE_COUNT),
      .FIELD_COUNT(FIELD_COUNT)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_req_i        (cfg_req_i),
      .cfg_i            (cfg_i),
      .cfg_ack_o        (cfg_ack_o),
      .cfg_err_o        (cfg_err_o),
      .cfg_rdata_o      (cfg_rdata_o),
      .frame_o          (frame_o),
      .len_end_o        (dec_len_end),
      .lookup_byte_i    (ad_i[AD_DATA_LSB+:BT_DATA_W]),
      .lookup_hit_o     (dec_lane_hit),
      .lookup_slot_o    (dec_lane_slot),
      .lookup_lowest_o  (dec_lane_lowest),
      .row_select_i     (dec_onehot_s1),
      .row_desc_o       (dec_new_desc),
      .row_end_o        (dec_new_end),
      .row_book_last_o  (dec_new_book_last),
      .row_instr_o      (dec_new_instr),
      .row_has_book_o   (dec_new_has_book),
      .info_select_i    (dec_sel_onehot),
      .info_instr_o     (dec_info_instr),
      .info_instr_end_o (dec_info_instr_end),
      .info_instr_form_o(dec_info_instr_form),
      .info_has_book_o  (dec_info_has_book)
  );

  wire [WM1_W-1:0] dec_len_wm1 = frame_o[DF_LEN_WM1_LSB+:WM1_W];
  wire dec_len_big = frame_o[DF_LEN_BE];
  wire [END_W-1:0] dec_type_off = frame_o[DF_TYPE_OFF_LSB+:END_W];

  // --------------------------------------------------------------------------
  // Input beat
  // --------------------------------------------------------------------------
  wire dec_take = ad_valid_i && ad_ready_o;
  wire [BT_DATA_W-1:0] dec_in_data = ad_i[AD_DATA_LSB+:BT_DATA_W];
  wire [LANES-1:0] dec_in_be = ad_i[AD_BE_LSB+:LANES];
  wire dec_in_sop = ad_i[AD_SOP];
  wire dec_in_eop = ad_i[AD_EOP];
  wire [AD_SKIP_W-1:0] dec_in_skip = ad_i[AD_SKIP_LSB+:AD_SKIP_W];
  wire [PORT_W-1:0] dec_in_port = ad_i[AD_PORT_LSB+:PORT_W];
  wire [TAG_W-1:0] dec_in_tag = ad_i[AD_TAG_LSB+:TAG_W];
  wire dec_in_settled = ad_i[AD_SETTLED];
  wire [STAMP_W-1:0] dec_in_stamp = ad_i[AD_STAMP_LSB+:STAMP_W];
  wire [STAMP_W-1:0] dec_in_sof = ad_i[AD_SOF_LSB+:STAMP_W];
  wire [SEQ_W-1:0] dec_in_seq = ad_i[AD_SEQ_LSB+:SEQ_W];
  wire [CNT_W-1:0] dec_in_count = ad_i[AD_CNT_LSB+:CNT_W];

  // compact the valid lanes down to position 0
  reg [1:0] dec_first_lane;
  always @(*) begin
    casez (dec_in_be)
      4'b???1: dec_first_lane = 2'd0;
      4'b??10: dec_first_lane = 2'd1;
      4'b?100: dec_first_lane = 2'd2;
      default: dec_first_lane = 2'd3;
    endcase
  end

  wire [POS_W-1:0] dec_n = {2'b00, dec_in_be[0]} + {2'b00, dec_in_be[1]} +
      {2'b00, dec_in_be[2]} + {2'b00, dec_in_be[3]};
  assign dec_bytes = dec_in_data >> {dec_first_lane, 3'b000};

  reg [LANES-1:0] dec_pos_valid;
  integer i;
  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      dec_pos_valid[i] = (i < dec_n);
    end
  end

  // The code match runs on the raw lanes, in parallel with the compaction, and
  // only its result is moved to byte positions.
  reg [1:0] dec_lane;
  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      dec_lane = dec_first_lane + i[1:0];
      dec_lookup_hit[i] = dec_lane_hit[dec_lane];
      dec_lookup_slot[i*SLOT_W+:SLOT_W] = dec_lane_slot[dec_lane*SLOT_W+:SLOT_W];
      dec_lookup_lowest[i*TYPE_COUNT+:TYPE_COUNT] =
          dec_lane_lowest[dec_lane*TYPE_COUNT+:TYPE_COUNT];
    end
  end

  // last eight stream bytes ahead of this beat
  wire [EXT_W-1:0] dec_ext = {dec_bytes, dec_hist_q};

  // --------------------------------------------------------------------------
  // Current item at the start of the beat
  // --------------------------------------------------------------------------
  // The arbiter strips the packet header and hands over its sequence number
  // and count with the first beat. The message state returns to the start of
  // a message at every packet end, so the first beat needs no select beyond
  // the kind, the sequence number and the count.
  wire [KIND_W-1:0] dec_a_kind = dec_in_sop ? KIND_MSG : dec_kind_q;
  wire [CNT_W-1:0] dec_a_next_idx = dec_next_idx_q;
  wire dec_a_any = dec_any_q;
  wire dec_a_dlv_q = dec_dlv_q;
  wire dec_a_msg = (dec_a_kind == KIND_MSG);
  wire [SEQ_W-1:0] dec_a_seq = dec_in_sop ? dec_in_seq : dec_seq_q;
  wire [CNT_W-1:0] dec_count = dec_in_sop ? dec_in_count : dec_count_q;

  // --------------------------------------------------------------------------
  // Length field and type byte
  // --------------------------------------------------------------------------
  reg [LANES-1:0] dec_lena_done;
  reg [LANES-1:0] dec_a_type;
  reg [OFF_W-1:0] dec_moff[0:LANES-1];

  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      dec_moff[i] = dec_msg_off_q + i[OFF_W-1:0];
      dec_lena_done[i] = dec_a_msg && dec_pos_valid[i] && !dec_len_known_q &&
          (dec_moff[i] == {{OFF_W - END_W{1'b0}}, dec_len_end});
      dec_a_type[i] = dec_a_msg && dec_pos_valid[i] &&
          (dec_moff[i] == {{OFF_W - END_W{1'b0}}, dec_type_off});
    end
  end

  // The message length is assembled at every position in parallel with the
  // boundary search, and the cut below four bytes is decided per position,
  // so that neither waits for the position that holds the length.
  wire [LANES*OFF_W-1:0] dec_len_pos;
  reg [LANES-1:0] dec_len_short;
  reg [OFF_W-1:0] dec_lena;
  reg [OFF_W-1:0] dec_lenb;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_len
      ut_dec_value #(
          .OUT_W(OFF_W)
      ) u_len_value (
          .window_i(dec_ext[(g+1)*BYTE_W+:WINDOW_W]),
          .wm1_i   (dec_len_wm1),
          .big_i   (dec_len_big),
          .signed_i(1'b0),
          .value_o (dec_len_pos[g*OFF_W+:OFF_W])
      );
    end
  endgenerate

  always @(*) begin
    dec_lena = {OFF_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      dec_len_short[i] = (dec_len_pos[i*OFF_W+MIN_LEN_BITS+:OFF_W-MIN_LEN_BITS] == 0);
      if (dec_lena_done[i]) dec_lena = dec_lena | dec_len_pos[i*OFF_W+:OFF_W];
    end
  end

  wire dec_lena_here = |dec_lena_done;
  // lengths below four bytes cut the packet
  wire dec_trunc_a = |(dec_lena_done & dec_len_short);
  wire [OFF_W-1:0] dec_len_a = dec_len_known_q ? dec_len_q : dec_lena;

  // --------------------------------------------------------------------------
  // Message boundary
  // --------------------------------------------------------------------------
  reg [LANES-1:0] dec_a_end;
  reg [LANES-1:0] dec_end_pos;
  reg [LANES-1:0] dec_after_end;
  reg [LANES-1:0] dec_in_a;
  reg dec_seen_end;

  always @(*) begin
    dec_seen_end = 1'b0;
    for (i = 0; i < LANES; i = i + 1) begin
      dec_a_end[i] = dec_a_msg && dec_pos_valid[i] && (dec_len_known_q || dec_lena_here) &&
          !dec_trunc_a && ((dec_moff[i] + 16'd1) == dec_len_a);
      dec_end_pos[i] = dec_a_end[i];
      dec_after_end[i] = dec_pos_valid[i] && dec_seen_end;
      dec_in_a[i] = dec_pos_valid[i] && !dec_seen_end;
      dec_seen_end = dec_seen_end || dec_end_pos[i];
    end
  end

  wire dec_a_msg_end = |dec_a_end;
  wire dec_a_item_end = |dec_end_pos;
  // Whether another message follows is kept in a register, except in the
  // first beat, where message 0 is current and the count arrives with it.
  wire dec_next_ok = dec_in_sop ? (dec_in_count[CNT_W-1:1] != 0) : dec_more_q;

  // --------------------------------------------------------------------------
  // Next message within the beat
  // --------------------------------------------------------------------------
  reg [LANES-1:0] dec_in_b;
  reg [LANES-1:0] dec_b_type;
  reg [LANES-1:0] dec_lenb_done;
  reg [OFF_W-1:0] dec_boff[0:LANES-1];
  reg [POS_W-1:0] dec_b_count;

  always @(*) begin
    dec_b_count = {POS_W{1'b0}};
    dec_lenb = {OFF_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      dec_in_b[i] = dec_after_end[i] && dec_next_ok;
      dec_boff[i] = {{OFF_W - POS_W{1'b0}}, dec_b_count};
      dec_b_type[i] = dec_in_b[i] && (dec_boff[i] == {{OFF_W - END_W{1'b0}}, dec_type_off});
      dec_lenb_done[i] = dec_in_b[i] && (dec_boff[i] == {{OFF_W - END_W{1'b0}}, dec_len_end});
      if (dec_lenb_done[i]) dec_lenb = dec_lenb | dec_len_pos[i*OFF_W+:OFF_W];
      if (dec_in_b[i]) dec_b_count = dec_b_count + 3'd1;
    end
  end


  wire dec_b_exists = |dec_in_b;
  wire dec_lenb_here = |dec_lenb_done;
  wire dec_trunc_b = |(dec_lenb_done & dec_len_short);

  // --------------------------------------------------------------------------
  // Type lookup
  // --------------------------------------------------------------------------
  // One lookup per beat is enough because messages are at least four bytes
  // long and the layout keeps the type byte within the first four.
  wire [LANES-1:0] dec_type_pos = (dec_a_type & dec_in_a) | dec_b_type;
  wire dec_a_type_here = |(dec_a_type & dec_in_a);
  wire dec_b_type_here = |dec_b_type;
  wire dec_sel_hit = |(dec_type_pos & dec_lookup_hit);

  always @(*) begin
    dec_sel_slot   = {SLOT_W{1'b0}};
    dec_sel_onehot = {TYPE_COUNT{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      dec_sel_slot = dec_sel_slot | ({SLOT_W{dec_type_pos[i]}} & dec_lookup_slot[i*SLOT_W+:SLOT_W]);
      dec_sel_onehot = dec_sel_onehot |
          ({TYPE_COUNT{dec_type_pos[i]}} & dec_lookup_lowest[i*TYPE_COUNT+:TYPE_COUNT]);
    end
  end

  // --------------------------------------------------------------------------
  // Delivery decisions
  // --------------------------------------------------------------------------
  // A message cut short in the beat that holds its type byte is not delivered
  // at all, so that one beat never ends two messages.
  wire dec_a_cut = dec_trunc_a || (dec_in_eop && dec_a_msg && !dec_a_msg_end);
  wire dec_a_skip = (dec_idx_q < dec_in_skip);
  wire dec_a_mh = dec_a_type_here && dec_sel_hit && !dec_a_skip && !dec_a_cut;
  wire dec_a_unknown = dec_a_type_here && !dec_sel_hit && !dec_a_skip && !dec_a_cut;
  wire dec_a_dlv = dec_a_dlv_q || dec_a_mh;
  wire [MSGID_W-1:0] dec_a_id = dec_a_dlv_q ? dec_id_q : dec_next_id_q;
  wire dec_me_ok = dec_a_msg_end && dec_a_dlv;
  wire dec_me_bad = dec_a_dlv_q && dec_a_cut;

  wire dec_b_cut = dec_trunc_b || dec_in_eop;
  wire dec_b_skip = (dec_a_next_idx < dec_in_skip);
  wire dec_b_mh = dec_b_type_here && dec_sel_hit && !dec_b_skip && !dec_b_cut;
  wire dec_b_unknown = dec_b_type_here && !dec_sel_hit && !dec_b_skip && !dec_b_cut;

  wire dec_mh = dec_a_mh || dec_b_mh;
  wire dec_trunc = (dec_a_msg && dec_trunc_a) || (dec_b_exists && dec_trunc_b) ||
      (dec_in_eop && dec_a_msg && !(dec_a_item_end && !dec_next_ok));

  // --------------------------------------------------------------------------
  // Field lanes handed to stage 2
  // --------------------------------------------------------------------------
  reg [LANES-1:0] dec_cut_a;
  reg dec_seen_cut;
  reg [LANES-1:0] dec_fl_live;
  reg [LANES-1:0] dec_new_row;
  reg [LANES*OFF_W-1:0] dec_pos_off;
  reg [LANES*MSGID_W-1:0] dec_fl_id;

  always @(*) begin
    dec_seen_cut = 1'b0;
    for (i = 0; i < LANES; i = i + 1) begin
      dec_seen_cut = dec_seen_cut || (dec_trunc_a && dec_lena_done[i]);
      dec_cut_a[i] = dec_seen_cut;
      dec_new_row[i] = dec_in_b[i] || dec_a_type_here;
      dec_pos_off[i*OFF_W+:OFF_W] = dec_in_b[i] ? dec_boff[i] : dec_moff[i];
      dec_fl_live[i] = dec_in_b[i] ? dec_b_mh :
          (dec_in_a[i] && dec_a_msg && dec_a_dlv && !dec_cut_a[i]);
      dec_fl_id[i*MSGID_W+:MSGID_W] = dec_in_b[i] ? dec_next_id_q : dec_a_id;
    end
  end

  // --------------------------------------------------------------------------
  // Instrument strobe slots
  // --------------------------------------------------------------------------
  // One strobe leaves a cycle, but a beat can complete two instruments. The
  // current message's strobe is sent a cycle early from this stage whenever
  // its type came in an earlier beat and stage 2 sends none. With messages of
  // at least four bytes, n beats complete at most n + 1 instruments and the
  // first of them has its type in an earlier beat, so no strobe is ever late.
  wire dec_info_ok = dec_info_instr && (dec_info_instr_end >= dec_type_off);
  reg [LANES-1:0] dec_ins_at;
  reg dec_is_a_known;
  reg dec_is_a_new;
  always @(*) begin
    dec_is_a_known = 1'b0;
    dec_is_a_new   = 1'b0;
    for (i = 0; i < LANES; i = i + 1) begin
      dec_ins_at[i] = dec_pos_valid[i] && (dec_moff[i] == {{OFF_W - END_W{1'b0}}, dec_ins_end_q});
      if (dec_ins_at[i] && dec_in_a[i] && !dec_cut_a[i]) begin
        dec_is_a_known = 1'b1;
      end
      if (dec_in_a[i] && !dec_cut_a[i] &&
          (dec_moff[i] == {{OFF_W - END_W{1'b0}}, dec_info_instr_end})) begin
        dec_is_a_new = 1'b1;
      end
    end
  end

  wire dec_early_ok = dec_a_msg && dec_a_dlv_q && dec_ins_ok_q && dec_is_a_known;
  wire dec_slot_a = dec_a_mh && dec_info_ok && dec_is_a_new;
  wire dec_slot_b = dec_b_mh && dec_info_ok &&
      ({{END_W - POS_W{1'b0}}, dec_b_count} > dec_info_instr_end);

  reg dec_slot_s1;
  wire dec_early = dec_take && dec_early_ok && !dec_slot_s1;
  wire dec_slot_next = dec_take && ((dec_early_ok && !dec_early) || dec_slot_a || dec_slot_b);

  // The window is selected by position alone, so that the value does not
  // wait for the message end search.
  reg [WINDOW_W-1:0] dec_ins_window;
  always @(*) begin
    dec_ins_window = {WINDOW_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      dec_ins_window = dec_ins_window |
          ({WINDOW_W{dec_ins_at[i]}} & dec_ext[(i+1)*BYTE_W+:WINDOW_W]);
    end
  end

  wire [VALUE_W-1:0] dec_ins_value;
  ut_dec_value #(
      .OUT_W(VALUE_W)
  ) u_ins_value (
      .window_i(dec_ins_window),
      .wm1_i   (dec_ins_form_q[0+:WM1_W]),
      .big_i   (dec_ins_form_q[WM1_W]),
      .signed_i(dec_ins_form_q[WM1_W+1]),
      .value_o (dec_ins_value)
  );

  reg [IS_W-1:0] dec_early_rec;
  always @(*) begin
    dec_early_rec = {IS_W{1'b0}};
    dec_early_rec[IS_ID_LSB+:MSGID_W] = dec_id_q;
    dec_early_rec[IS_INSTR_LSB+:INSTR_W] = dec_ins_value[INSTR_W-1:0];
    dec_early_rec[IS_IN_RANGE] = (dec_ins_value[VALUE_W-1:INSTR_BITS] == 0);
    dec_early_rec[IS_BOOK_LAST] = !dec_ins_book_q;
    dec_early_rec[IS_STAMP_LSB+:STAMP_W] = dec_in_stamp;
  end

  // --------------------------------------------------------------------------
  // Message header record
  // --------------------------------------------------------------------------
  wire [SEQ_W-1:0] dec_b_seq = dec_a_seq + 32'd1;
  wire [STAMP_W-1:0] dec_first_stamp = (dec_a_mh && (dec_msg_off_q != 0)) ?
      dec_first_stamp_q : dec_in_stamp;
  wire [STAMP_W-1:0] dec_age = stamp_i - dec_first_stamp;
  wire dec_age_ok = (age_limit_i == 0) || (dec_age <= age_limit_i);

  reg [MH_W-1:0] dec_mh_rec;
  always @(*) begin
    dec_mh_rec = {MH_W{1'b0}};
    dec_mh_rec[MH_ID_LSB+:MSGID_W] = dec_next_id_q;
    dec_mh_rec[MH_TYPE_LSB+:SLOT_W] = dec_sel_slot;
    dec_mh_rec[MH_SEQ_LSB+:SEQ_W] = dec_a_mh ? dec_a_seq : dec_b_seq;
    dec_mh_rec[MH_PORT_LSB+:PORT_W] = dec_in_port;
    dec_mh_rec[MH_TAG_LSB+:TAG_W] = dec_in_tag;
    dec_mh_rec[MH_SETTLED] = dec_in_settled;
    dec_mh_rec[MH_AGE_OK] = dec_age_ok;
    dec_mh_rec[MH_PKT_FIRST] = !dec_a_any;
    dec_mh_rec[MH_STAMP_LSB+:STAMP_W] = dec_in_stamp;
    dec_mh_rec[MH_SOF_LSB+:STAMP_W] = dec_in_sof;
  end

  reg [ME_W-1:0] dec_me_rec;
  always @(*) begin
    dec_me_rec = {ME_W{1'b0}};
    dec_me_rec[ME_ID_LSB+:MSGID_W] = dec_a_id;
    dec_me_rec[ME_OK] = dec_me_ok;
  end

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  reg [KIND_W-1:0] dec_kind_next;
  always @(*) begin
    if (dec_in_eop) begin
      dec_kind_next = KIND_IDLE;
    end else if (!dec_a_msg) begin
      dec_kind_next = dec_a_kind;
    end else if ((dec_a_msg && dec_trunc_a) || (dec_b_exists && dec_trunc_b)) begin
      dec_kind_next = KIND_DROP;
    end else if (dec_a_item_end) begin
      dec_kind_next = dec_next_ok ? KIND_MSG : KIND_DROP;
    end else begin
      dec_kind_next = dec_a_kind;
    end
  end

  wire [CNT_W-1:0] dec_next_idx_upd = dec_a_item_end ? (dec_a_next_idx + 16'd1) : dec_a_next_idx;

  // Ready leaves a flop, low in reset and in the first cycle after it.
  reg dec_ready_q;
  assign ad_ready_o = dec_ready_q;

  // --------------------------------------------------------------------------
  // Control registers
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_kind_q <= KIND_IDLE;
      dec_msg_off_q <= {OFF_W{1'b0}};
      dec_len_known_q <= 1'b0;
      dec_len_q <= {OFF_W{1'b0}};
      dec_dlv_q <= 1'b0;
      dec_id_q <= {MSGID_W{1'b0}};
      dec_next_id_q <= {MSGID_W{1'b0}};
      dec_idx_q <= {CNT_W{1'b0}};
      dec_next_idx_q <= {{(CNT_W - 1) {1'b0}}, 1'b1};
      dec_count_q <= {CNT_W{1'b0}};
      dec_seq_q <= {SEQ_W{1'b0}};
      dec_first_stamp_q <= {STAMP_W{1'b0}};
      dec_any_q <= 1'b0;
      dec_more_q <= 1'b0;
      dec_ready_q <= 1'b0;
      dec_ins_ok_q <= 1'b0;
      dec_ins_end_q <= {END_W{1'b0}};
      dec_ins_form_q <= {FORM_W{1'b0}};
      dec_ins_book_q <= 1'b0;
      idle_o <= 1'b1;
    end else begin
      dec_ready_q <= 1'b1;
      if (dec_take && (dec_a_type_here || dec_b_type_here)) begin
        dec_ins_ok_q   <= dec_info_ok;
        dec_ins_end_q  <= dec_info_instr_end;
        dec_ins_form_q <= dec_info_instr_form;
        dec_ins_book_q <= dec_info_has_book;
      end
      if (dec_take) begin
        dec_kind_q <= dec_kind_next;
        dec_next_idx_q <= dec_next_idx_upd;
        dec_count_q <= dec_count;
        dec_more_q <= (dec_next_idx_upd < dec_count);
        dec_any_q <= dec_a_any || dec_mh;
        if (dec_mh) begin
          dec_id_q <= dec_next_id_q;
          dec_next_id_q <= dec_next_id_q + 3'd1;
        end
        if (dec_a_msg && dec_a_item_end) begin
          dec_idx_q <= dec_a_next_idx;
          dec_seq_q <= dec_b_seq;
          dec_msg_off_q <= {{OFF_W - POS_W{1'b0}}, dec_b_count};
          dec_len_known_q <= dec_lenb_here;
          dec_len_q <= dec_lenb;
          dec_dlv_q <= dec_b_mh;
          dec_first_stamp_q <= dec_in_stamp;
        end else if (dec_a_msg) begin
          dec_seq_q <= dec_a_seq;
          dec_msg_off_q <= dec_msg_off_q + {{OFF_W - POS_W{1'b0}}, dec_n};
          if (dec_lena_here) begin
            dec_len_known_q <= 1'b1;
            dec_len_q <= dec_lena;
          end
          dec_dlv_q <= dec_a_dlv;
          if ((dec_msg_off_q == 0) && (dec_n != 0)) begin
            dec_first_stamp_q <= dec_in_stamp;
          end
        end

        // start of a message for the next packet
        if (dec_in_eop) begin
          dec_msg_off_q <= {OFF_W{1'b0}};
          dec_len_known_q <= 1'b0;
          dec_dlv_q <= 1'b0;
          dec_idx_q <= {CNT_W{1'b0}};
          dec_next_idx_q <= {{(CNT_W - 1) {1'b0}}, 1'b1};
          dec_any_q <= 1'b0;
        end
      end
      // stage 2 still holds the beat taken now
      idle_o <= !dec_take && (dec_kind_q == KIND_IDLE);
    end
  end

  // --------------------------------------------------------------------------
  // Datapath registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (dec_take) begin
      dec_hist_q <= dec_ext[{1'b0, dec_n, 3'b000}+:WINDOW_W];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1 register
  // --------------------------------------------------------------------------
  reg dec_type_here_s1;
  reg [LANES-1:0] dec_fl_live_s1;
  reg dec_mh_valid_s1;
  reg dec_me_valid_s1;
  reg dec_msg_s1;
  reg dec_unknown_s1;
  reg dec_trunc_s1;
  reg dec_early_s1;
  reg [EXT_W-1:BYTE_W] dec_ext_s1;
  reg [LANES-1:0] dec_new_row_s1;
  reg [LANES-1:0] dec_in_b_s1;
  reg [LANES*OFF_W-1:0] dec_pos_off_s1;
  reg [LANES*MSGID_W-1:0] dec_fl_id_s1;
  reg [STAMP_W-1:0] dec_stamp_s1;
  reg [MH_W-1:0] dec_mh_s1;
  reg [ME_W-1:0] dec_me_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_type_here_s1 <= 1'b0;
      dec_fl_live_s1 <= {LANES{1'b0}};
      dec_mh_valid_s1 <= 1'b0;
      dec_me_valid_s1 <= 1'b0;
      dec_msg_s1 <= 1'b0;
      dec_unknown_s1 <= 1'b0;
      dec_trunc_s1 <= 1'b0;
      dec_early_s1 <= 1'b0;
      dec_slot_s1 <= 1'b0;
    end else begin
      dec_type_here_s1 <= dec_take && (dec_a_type_here || dec_b_type_here);
      dec_fl_live_s1 <= dec_take ? dec_fl_live : {LANES{1'b0}};
      dec_mh_valid_s1 <= dec_take && dec_mh;
      dec_me_valid_s1 <= dec_take && (dec_me_ok || dec_me_bad);
      dec_msg_s1 <= dec_take && dec_me_ok;
      dec_unknown_s1 <= dec_take && (dec_a_unknown || dec_b_unknown);
      dec_trunc_s1 <= dec_take && dec_trunc;
      dec_early_s1 <= dec_early;
      dec_slot_s1 <= dec_slot_next;
    end
  end

  always @(posedge clk) begin
    dec_onehot_s1 <= dec_sel_onehot;
    dec_ext_s1 <= dec_ext[EXT_W-1:BYTE_W];
    dec_new_row_s1 <= dec_new_row;
    dec_in_b_s1 <= dec_in_b;
    dec_pos_off_s1 <= dec_pos_off;
    dec_fl_id_s1 <= dec_fl_id;
    dec_stamp_s1 <= dec_in_stamp;
    dec_mh_s1 <= dec_mh_rec;
    dec_me_s1 <= dec_me_rec;
  end

  // --------------------------------------------------------------------------
  // Stage 2 row of the current type
  // --------------------------------------------------------------------------
  reg [DESC_W-1:0] dec_row_desc_q;
  reg [ENDS_W-1:0] dec_row_end_q;
  reg [FIELD_COUNT-1:0] dec_row_book_last_q;
  reg [FIELD_COUNT-1:0] dec_row_instr_q;
  reg dec_row_has_book_q;

  always @(posedge clk) begin
    if (dec_type_here_s1) begin
      dec_row_desc_q <= dec_new_desc;
      dec_row_end_q <= dec_new_end;
      dec_row_book_last_q <= dec_new_book_last;
      dec_row_instr_q <= dec_new_instr;
      dec_row_has_book_q <= dec_new_has_book;
    end
  end

  // --------------------------------------------------------------------------
  // Field match per position
  // --------------------------------------------------------------------------
  reg [DESC_W-1:0] dec_pos_desc;
  reg [ENDS_W-1:0] dec_pos_end;
  reg [FIELD_COUNT-1:0] dec_pos_book_last;
  reg [FIELD_COUNT-1:0] dec_pos_instr;
  reg dec_pos_has_book;
  reg [OFF_W-1:0] dec_off;
  reg [LANES-1:0] dec_fl_here;
  reg [LANES*FIELD_INDEX_W-1:0] dec_fl_idx;
  reg [LANES*DT_FIELD_W-1:0] dec_fl_fd;
  reg [LANES-1:0] dec_fl_book_last;
  reg [LANES-1:0] dec_fl_instr;
  reg [LANES-1:0] dec_fl_has_book;
  reg dec_fl_match;
  reg [DT_FIELD_W-1:0] dec_fd;
  integer k;

  always @(*) begin
    dec_fl_here = {LANES{1'b0}};
    dec_fl_idx = {LANES * FIELD_INDEX_W{1'b0}};
    dec_fl_fd = {LANES * DT_FIELD_W{1'b0}};
    dec_fl_book_last = {LANES{1'b0}};
    dec_fl_instr = {LANES{1'b0}};
    dec_fl_has_book = {LANES{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      if (dec_new_row_s1[i]) begin
        dec_pos_desc = dec_new_desc;
        dec_pos_end = dec_new_end;
        dec_pos_book_last = dec_new_book_last;
        dec_pos_instr = dec_new_instr;
        dec_pos_has_book = dec_new_has_book;
      end else begin
        dec_pos_desc = dec_row_desc_q;
        dec_pos_end = dec_row_end_q;
        dec_pos_book_last = dec_row_book_last_q;
        dec_pos_instr = dec_row_instr_q;
        dec_pos_has_book = dec_row_has_book_q;
      end
      dec_off = dec_pos_off_s1[i*OFF_W+:OFF_W];
      dec_fl_has_book[i] = dec_pos_has_book;
      // Fields of a type never overlap, so at most one matches and the
      // selection is a plain OR.
      for (k = 0; k < FIELD_COUNT; k = k + 1) begin
        dec_fd = dec_pos_desc[k*DT_FIELD_W+:DT_FIELD_W];
        dec_fl_match = dec_fd[FD_ENABLE] &&
            (dec_off == {{OFF_W - END_W{1'b0}}, dec_pos_end[k*END_W+:END_W]}) &&
            (dec_off >= {{OFF_W - END_W{1'b0}}, dec_type_off});
        dec_fl_here[i] = dec_fl_here[i] | (dec_fl_live_s1[i] && dec_fl_match);
        dec_fl_idx[i*FIELD_INDEX_W+:FIELD_INDEX_W] = dec_fl_idx[i*FIELD_INDEX_W+:FIELD_INDEX_W] |
            ({FIELD_INDEX_W{dec_fl_match}} & k[FIELD_INDEX_W-1:0]);
        dec_fl_fd[i*DT_FIELD_W+:DT_FIELD_W] = dec_fl_fd[i*DT_FIELD_W+:DT_FIELD_W] |
            ({DT_FIELD_W{dec_fl_match}} & dec_fd);
        dec_fl_book_last[i] = dec_fl_book_last[i] | (dec_fl_match & dec_pos_book_last[k]);
        dec_fl_instr[i] = dec_fl_instr[i] | (dec_fl_match & dec_pos_instr[k]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Field values
  // --------------------------------------------------------------------------
  wire [LANES*VALUE_W-1:0] dec_fl_value;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_value
      ut_dec_value #(
          .OUT_W(VALUE_W)
      ) u_value (
          .window_i(dec_ext_s1[(g+1)*BYTE_W+:WINDOW_W]),
          .wm1_i   (dec_fl_fd[g*DT_FIELD_W+FD_WM1_LSB+:WM1_W]),
          .big_i   (dec_fl_fd[g*DT_FIELD_W+FD_BE]),
          .signed_i(dec_fl_fd[g*DT_FIELD_W+FD_SIGNED]),
          .value_o (dec_fl_value[g*VALUE_W+:VALUE_W])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Field records and lane packing
  // --------------------------------------------------------------------------
  reg [FL_W-1:0] dec_rec;
  reg [LANES*FL_W-1:0] dec_fl_lanes;
  reg [LANES-1:0] dec_fl_lane_valid;
  reg [POS_W-1:0] dec_rank;

  always @(*) begin
    dec_fl_lanes = {LANES * FL_W{1'b0}};
    dec_fl_lane_valid = {LANES{1'b0}};
    dec_rank = {POS_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      dec_rec = {FL_W{1'b0}};
      dec_rec[FL_ID_LSB+:MSGID_W] = dec_fl_id_s1[i*MSGID_W+:MSGID_W];
      dec_rec[FL_IDX_LSB+:FIELD_INDEX_W] = dec_fl_idx[i*FIELD_INDEX_W+:FIELD_INDEX_W];
      dec_rec[FL_ROLE_LSB+:ROLE_W] = dec_fl_fd[i*DT_FIELD_W+FD_ROLE_LSB+:ROLE_W];
      dec_rec[FL_VALUE_LSB+:VALUE_W] = dec_fl_value[i*VALUE_W+:VALUE_W];
      dec_rec[FL_STAMP_LSB+:STAMP_W] = dec_stamp_s1;
      dec_rec[FL_BOOK_LAST] = dec_fl_book_last[i];
      if (dec_fl_here[i]) begin
        dec_fl_lanes[dec_rank*FL_W+:FL_W] = dec_rec;
        dec_fl_lane_valid[dec_rank[1:0]] = 1'b1;
        dec_rank = dec_rank + 3'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Instrument strobes
  // --------------------------------------------------------------------------
  reg [IS_W-1:0] dec_is_a;
  reg [IS_W-1:0] dec_is_b;
  reg dec_is_a_here;
  reg dec_is_b_here;
  reg [IS_W-1:0] dec_is_rec;
  reg [VALUE_W-1:0] dec_is_value;

  always @(*) begin
    dec_is_a = {IS_W{1'b0}};
    dec_is_b = {IS_W{1'b0}};
    dec_is_a_here = 1'b0;
    dec_is_b_here = 1'b0;
    for (i = 0; i < LANES; i = i + 1) begin
      dec_is_value = dec_fl_value[i*VALUE_W+:VALUE_W];
      dec_is_rec = {IS_W{1'b0}};
      dec_is_rec[IS_ID_LSB+:MSGID_W] = dec_fl_id_s1[i*MSGID_W+:MSGID_W];
      dec_is_rec[IS_INSTR_LSB+:INSTR_W] = dec_is_value[INSTR_W-1:0];
      // the instrument count is a power of two in every build
      dec_is_rec[IS_IN_RANGE] = (dec_is_value[VALUE_W-1:INSTR_BITS] == 0);
      dec_is_rec[IS_BOOK_LAST] = !dec_fl_has_book[i];
      dec_is_rec[IS_STAMP_LSB+:STAMP_W] = dec_stamp_s1;
      if (dec_fl_here[i] && dec_fl_instr[i]) begin
        if (dec_in_b_s1[i]) begin
          dec_is_b = dec_is_rec;
          dec_is_b_here = 1'b1;
        end else if (!dec_early_s1) begin
          dec_is_a = dec_is_rec;
          dec_is_a_here = 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output records
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mh_valid_o <= 1'b0;
      is_valid_o <= 1'b0;
      fl_valid_o <= {LANES{1'b0}};
      me_valid_o <= 1'b0;
      msg_o <= 1'b0;
      unknown_o <= 1'b0;
      trunc_o <= 1'b0;
      age_o <= 1'b0;
    end else begin
      mh_valid_o <= dec_mh_valid_s1;
      is_valid_o <= dec_early || dec_is_a_here || dec_is_b_here;
      fl_valid_o <= dec_fl_lane_valid;
      me_valid_o <= dec_me_valid_s1;
      msg_o <= dec_msg_s1;
      unknown_o <= dec_unknown_s1;
      trunc_o <= dec_trunc_s1;
      age_o <= dec_mh_valid_s1 && !dec_mh_s1[MH_AGE_OK];
    end
  end

  always @(posedge clk) begin
    mh_o <= dec_mh_s1;
    fl_o <= dec_fl_lanes;
    me_o <= dec_me_s1;
    if (dec_early) begin
      is_o <= dec_early_rec;
    end else begin
      is_o <= dec_is_a_here ? dec_is_a : dec_is_b;
    end
  end

endmodule
