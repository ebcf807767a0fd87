// ============================================================================
// tb_dec.sv : message decoder unit testbench
// ============================================================================

module tb_dec;

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int MAX_CYCLES = 400000;
  localparam int PACKETS_PER_LAYOUT = 700;
  localparam int LAYOUT_A = 0;
  localparam int LAYOUT_B = 1;
  localparam int LAYOUT_C = 2;
  localparam int LAYOUT_D = 3;

  localparam int ST_IDLE = 0;
  localparam int ST_MSG = 2;
  localparam int ST_DROP = 3;

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic ad_valid_i = 1'b0;
  logic ad_ready_o;
  logic [AD_W-1:0] ad_i = '0;
  logic [STAMP_W-1:0] stamp_i = '0;
  logic [STAMP_W-1:0] age_limit_i = '0;
  logic cfg_req_i = 1'b0;
  logic [CFG_W-1:0] cfg_i = '0;
  logic cfg_ack_o;
  logic cfg_err_o;
  logic [CFG_DATA_W-1:0] cfg_rdata_o;
  logic [DF_W-1:0] frame_o;
  logic idle_o;
  logic mh_valid_o;
  logic [MH_W-1:0] mh_o;
  logic is_valid_o;
  logic [IS_W-1:0] is_o;
  logic [LANES-1:0] fl_valid_o;
  logic [LANES*FL_W-1:0] fl_o;
  logic me_valid_o;
  logic [ME_W-1:0] me_o;
  logic msg_o;
  logic unknown_o;
  logic trunc_o;
  logic age_o;

  ut_dec #(
      .FEED(0)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ad_valid_i (ad_valid_i),
      .ad_ready_o (ad_ready_o),
      .ad_i       (ad_i),
      .stamp_i    (stamp_i),
      .age_limit_i(age_limit_i),
      .cfg_req_i  (cfg_req_i),
      .cfg_i      (cfg_i),
      .cfg_ack_o  (cfg_ack_o),
      .cfg_err_o  (cfg_err_o),
      .cfg_rdata_o(cfg_rdata_o),
      .frame_o    (frame_o),
      .idle_o     (idle_o),
      .mh_valid_o (mh_valid_o),
      .mh_o       (mh_o),
      .is_valid_o (is_valid_o),
      .is_o       (is_o),
      .fl_valid_o (fl_valid_o),
      .fl_o       (fl_o),
      .me_valid_o (me_valid_o),
      .me_o       (me_o),
      .msg_o      (msg_o),
      .unknown_o  (unknown_o),
      .trunc_o    (trunc_o),
      .age_o      (age_o)
  );

  // --------------------------------------------------------------------------
  // Cycle count and watchdog
  // --------------------------------------------------------------------------
  int cycle = 0;
  always @(posedge clk) begin
    cycle   <= cycle + 1;
    stamp_i <= stamp_i + 16'd1;
    if (cycle > MAX_CYCLES) $fatal(1, "tb_dec: watchdog expired at cycle %0d", cycle);
  end

  // --------------------------------------------------------------------------
  // Layout under test (the testbench's own copy)
  // --------------------------------------------------------------------------
  int lay_id;
  int lay_hdr_len;
  int lay_seq_off, lay_seq_wm1, lay_seq_be;
  int lay_cnt_off, lay_cnt_wm1, lay_cnt_be;
  int lay_len_off, lay_len_wm1, lay_len_be;
  int lay_type_off;
  int ty_code[TYPES];
  bit ty_en[TYPES];
  int ty_len[TYPES];
  bit fd_en[TYPES][FIELDS];
  int fd_off[TYPES][FIELDS];
  int fd_wm1[TYPES][FIELDS];
  bit fd_be[TYPES][FIELDS];
  bit fd_sgn[TYPES][FIELDS];
  int fd_role[TYPES][FIELDS];

  function automatic void layout_clear();
    for (int t = 0; t < TYPES; t++) begin
      ty_code[t] = 0;
      ty_en[t]   = 0;
      ty_len[t]  = 0;
      for (int k = 0; k < FIELDS; k++) begin
        fd_en[t][k]   = 0;
        fd_off[t][k]  = 0;
        fd_wm1[t][k]  = 0;
        fd_be[t][k]   = 0;
        fd_sgn[t][k]  = 0;
        fd_role[t][k] = 0;
      end
    end
  endfunction

  function automatic void frame_set(int hdr_len, int seq_off, int seq_w, int seq_be, int cnt_off,
                                    int cnt_w, int cnt_be, int len_off, int len_w, int len_be,
                                    int type_off);
    lay_hdr_len  = hdr_len;
    lay_seq_off  = seq_off;
    lay_seq_wm1  = seq_w - 1;
    lay_seq_be   = seq_be;
    lay_cnt_off  = cnt_off;
    lay_cnt_wm1  = cnt_w - 1;
    lay_cnt_be   = cnt_be;
    lay_len_off  = len_off;
    lay_len_wm1  = len_w - 1;
    lay_len_be   = len_be;
    lay_type_off = type_off;
  endfunction

  function automatic void type_set(int slot, int code, int len, bit en = 1);
    ty_code[slot] = code;
    ty_en[slot]   = en;
    ty_len[slot]  = len;
  endfunction

  function automatic void field_set(int slot, int k, int off, int width, bit big, bit sgn, int role,
                                    bit en = 1);
    fd_en[slot][k]   = en;
    fd_off[slot][k]  = off;
    fd_wm1[slot][k]  = width - 1;
    fd_be[slot][k]   = big;
    fd_sgn[slot][k]  = sgn;
    fd_role[slot][k] = role;
  endfunction

  // Layout A: little-endian, 16-byte header
  function automatic void layout_a();
    layout_clear();
    lay_id = LAYOUT_A;
    frame_set(16, 4, 4, 0, 8, 2, 0, 0, 1, 0, 1);
    type_set(0, 8'h51, 16);
    field_set(0, 0, 2, 2, 0, 0, ROLE_INSTR);
    field_set(0, 1, 4, 4, 0, 1, ROLE_BID_PX);
    field_set(0, 2, 8, 2, 0, 0, ROLE_BID_SZ);
    field_set(0, 3, 10, 4, 0, 1, ROLE_ASK_PX);
    field_set(0, 4, 14, 2, 0, 0, ROLE_ASK_SZ);
    type_set(1, 8'h54, 16);
    field_set(1, 0, 2, 2, 0, 0, ROLE_INSTR);
    field_set(1, 1, 4, 4, 0, 1, ROLE_TRD_PX);
    field_set(1, 2, 8, 4, 0, 0, ROLE_TRD_SZ);
    field_set(1, 3, 12, 4, 0, 0, ROLE_NONE);
    type_set(2, 8'h44, 40);
    field_set(2, 0, 4, 4, 0, 0, ROLE_INSTR);
    field_set(2, 1, 8, 8, 0, 1, ROLE_BID_PX);
    field_set(2, 2, 16, 8, 0, 1, ROLE_ASK_PX);
    field_set(2, 3, 24, 4, 0, 0, ROLE_BID_SZ);
    field_set(2, 4, 28, 4, 0, 0, ROLE_ASK_SZ);
    field_set(2, 5, 32, 8, 0, 0, ROLE_NONE);
    type_set(3, 8'h48, 4);
  endfunction

  // Layout B: big-endian, 10-byte header
  function automatic void layout_b();
    layout_clear();
    lay_id = LAYOUT_B;
    frame_set(10, 0, 4, 1, 4, 2, 1, 0, 2, 1, 2);
    type_set(0, 8'h10, 16);
    field_set(0, 0, 3, 3, 1, 0, ROLE_INSTR);
    field_set(0, 1, 6, 4, 1, 1, ROLE_BID_PX);
    field_set(0, 2, 10, 4, 1, 1, ROLE_ASK_PX);
    field_set(0, 3, 14, 1, 1, 0, ROLE_BID_SZ);
    field_set(0, 4, 15, 1, 1, 0, ROLE_ASK_SZ);
    type_set(1, 8'h20, 16);
    field_set(1, 0, 3, 3, 1, 0, ROLE_INSTR);
    field_set(1, 1, 6, 4, 1, 1, ROLE_TRD_PX);
    field_set(1, 2, 10, 4, 1, 0, ROLE_TRD_SZ);
    field_set(1, 3, 14, 2, 1, 0, ROLE_NONE);
    type_set(2, 8'h30, 36);
    field_set(2, 0, 3, 3, 1, 0, ROLE_INSTR);
    field_set(2, 1, 6, 8, 1, 1, ROLE_BID_PX);
    field_set(2, 2, 14, 4, 1, 0, ROLE_BID_SZ);
    field_set(2, 3, 18, 8, 1, 1, ROLE_ASK_PX);
    field_set(2, 4, 26, 4, 1, 0, ROLE_ASK_SZ);
    field_set(2, 5, 30, 4, 1, 1, ROLE_TRD_PX);
    field_set(2, 6, 34, 2, 1, 0, ROLE_TRD_SZ);
    type_set(3, 8'h01, 4);
  endfunction

  // Layout C: short messages, type byte ahead of the length, mixed byte order,
  // a duplicate code, a disabled entry and a field past the message end
  function automatic void layout_c();
    layout_clear();
    lay_id = LAYOUT_C;
    frame_set(3, 1, 2, 1, 0, 1, 0, 1, 1, 1, 0);
    type_set(0, 8'h11, 4);
    field_set(0, 0, 2, 1, 0, 1, ROLE_NONE);
    field_set(0, 1, 3, 1, 0, 0, ROLE_INSTR);
    type_set(1, 8'h22, 4);
    field_set(1, 0, 2, 1, 0, 0, ROLE_INSTR);
    field_set(1, 1, 3, 1, 0, 1, ROLE_BID_PX);
    type_set(2, 8'h33, 20);
    field_set(2, 5, 0, 1, 0, 0, ROLE_NONE);
    field_set(2, 0, 2, 2, 1, 0, ROLE_INSTR);
    field_set(2, 11, 4, 8, 1, 1, ROLE_BID_PX);
    field_set(2, 3, 12, 8, 0, 1, ROLE_ASK_PX);
    type_set(3, 8'h44, 12);
    field_set(3, 2, 4, 4, 1, 0, ROLE_TRD_PX);
    field_set(3, 7, 8, 2, 0, 1, ROLE_TRD_SZ);
    field_set(3, 9, 10, 1, 0, 0, ROLE_NONE);
    field_set(3, 10, 30, 1, 0, 0, ROLE_NONE);
    field_set(3, 11, 5, 1, 0, 0, ROLE_NONE, 0);
    type_set(4, 8'h66, 8, 0);
    field_set(4, 0, 3, 1, 0, 0, ROLE_INSTR);
    type_set(5, 8'h22, 4);
    field_set(5, 0, 3, 1, 0, 0, ROLE_INSTR);
    type_set(6, 8'h77, 8);
    field_set(6, 0, 3, 1, 0, 0, ROLE_INSTR);
    field_set(6, 1, 5, 1, 0, 0, ROLE_INSTR);
    field_set(6, 2, 6, 2, 0, 1, ROLE_ASK_SZ);
    type_set(7, 8'h99, 8);
    field_set(7, 0, 2, 2, 1, 0, ROLE_INSTR);
    field_set(7, 1, 4, 1, 0, 0, ROLE_BID_SZ);
    field_set(7, 2, 5, 1, 0, 0, ROLE_ASK_SZ);
    field_set(7, 3, 6, 1, 0, 1, ROLE_NONE);
    field_set(7, 4, 7, 1, 0, 0, ROLE_TRD_SZ);
    type_set(31, 8'h88, 6);
    field_set(31, 4, 2, 3, 0, 0, ROLE_INSTR);
    field_set(31, 6, 5, 1, 0, 0, ROLE_BID_SZ);
  endfunction

  // Layout D: messages of 4 to 6 bytes whose instruments complete two to a
  // beat, one-byte length at 2 and type byte at 0
  function automatic void layout_d();
    layout_clear();
    lay_id = LAYOUT_D;
    frame_set(16, 4, 4, 0, 8, 2, 0, 2, 1, 0, 0);
    type_set(0, 8'h58, 6);
    field_set(0, 0, 3, 2, 0, 0, ROLE_BID_SZ);
    field_set(0, 1, 5, 1, 0, 0, ROLE_INSTR);
    type_set(1, 8'h59, 4);
    field_set(1, 0, 1, 1, 0, 0, ROLE_INSTR);
    field_set(1, 1, 3, 1, 0, 0, ROLE_ASK_SZ);
    type_set(2, 8'h5A, 5);
    field_set(2, 0, 4, 1, 0, 0, ROLE_INSTR);
    field_set(2, 1, 1, 1, 0, 0, ROLE_TRD_SZ);
    type_set(3, 8'h57, 4);
    field_set(3, 0, 3, 1, 0, 0, ROLE_INSTR);
  endfunction

  // contents after reset
  function automatic void layout_zero();
    layout_clear();
    lay_id = -1;
    frame_set(0, 0, 1, 0, 0, 1, 0, 0, 1, 0, 0);
  endfunction

  function automatic logic [CFG_DATA_W-1:0] frame_word();
    logic [CFG_DATA_W-1:0] w = '0;
    w[DF_HDR_LEN_LSB+:8] = lay_hdr_len[7:0];
    w[DF_SEQ_OFF_LSB+:8] = lay_seq_off[7:0];
    w[DF_SEQ_WM1_LSB+:3] = lay_seq_wm1[2:0];
    w[DF_SEQ_BE] = lay_seq_be[0];
    w[DF_CNT_OFF_LSB+:8] = lay_cnt_off[7:0];
    w[DF_CNT_WM1_LSB+:3] = lay_cnt_wm1[2:0];
    w[DF_CNT_BE] = lay_cnt_be[0];
    w[DF_LEN_OFF_LSB+:8] = lay_len_off[7:0];
    w[DF_LEN_WM1_LSB+:3] = lay_len_wm1[2:0];
    w[DF_LEN_BE] = lay_len_be[0];
    w[DF_TYPE_OFF_LSB+:8] = lay_type_off[7:0];
    return w;
  endfunction

  function automatic logic [CFG_DATA_W-1:0] type_word(int t);
    logic [CFG_DATA_W-1:0] w = '0;
    w[DT_CODE_LSB+:8] = ty_code[t][7:0];
    w[DT_ENABLE] = ty_en[t];
    for (int k = 0; k < FIELDS; k++) begin
      w[DT_FIELD_LSB+k*DT_FIELD_W+FD_OFF_LSB+:FD_OFF_W] = fd_off[t][k][FD_OFF_W-1:0];
      w[DT_FIELD_LSB+k*DT_FIELD_W+FD_WM1_LSB+:3] = fd_wm1[t][k][2:0];
      w[DT_FIELD_LSB+k*DT_FIELD_W+FD_BE] = fd_be[t][k];
      w[DT_FIELD_LSB+k*DT_FIELD_W+FD_SIGNED] = fd_sgn[t][k];
      w[DT_FIELD_LSB+k*DT_FIELD_W+FD_ROLE_LSB+:ROLE_W] = fd_role[t][k][ROLE_W-1:0];
      w[DT_FIELD_LSB+k*DT_FIELD_W+FD_ENABLE] = fd_en[t][k];
    end
    return w;
  endfunction

  // --------------------------------------------------------------------------
  // Configuration bus
  // --------------------------------------------------------------------------
  task automatic cfg_access(input bit write, input int table_id, input int index, input bit admin,
                            input int unit, input logic [CFG_DATA_W-1:0] data, output bit err,
                            output logic [CFG_DATA_W-1:0] rdata, output bit acked);
    int wait_cycles = 0;
    @(posedge clk);
    cfg_i <= '0;
    cfg_i[CFG_WRITE] <= write;
    cfg_i[CFG_TABLE_LSB+:4] <= table_id[3:0];
    cfg_i[CFG_INDEX_LSB+:16] <= index[15:0];
    cfg_i[CFG_STRAT_LSB+:STRAT_W] <= 4'd3;
    cfg_i[CFG_ADMIN] <= admin;
    cfg_i[CFG_UNIT_LSB+:5] <= unit[4:0];
    cfg_i[CFG_DATA_LSB+:CFG_DATA_W] <= data;
    cfg_req_i <= 1'b1;
    acked = 0;
    err   = 0;
    rdata = '0;
    while (!acked && wait_cycles < 20) begin
      @(posedge clk);
      wait_cycles++;
      if (cfg_ack_o) begin
        acked = 1;
        err   = cfg_err_o;
        rdata = cfg_rdata_o;
      end else if (cfg_err_o || cfg_rdata_o != '0) begin
        $fatal(1, "tb_dec: cfg error or read data without acknowledge");
      end
    end
    cfg_req_i <= 1'b0;
    @(posedge clk);
    if (cfg_ack_o) $fatal(1, "tb_dec: cfg acknowledge longer than one cycle");
  endtask

  task automatic cfg_expect(input bit write, input int table_id, input int index, input bit admin,
                            input logic [CFG_DATA_W-1:0] data, input bit exp_err,
                            input logic [CFG_DATA_W-1:0] exp_rdata);
    bit err;
    bit acked;
    logic [CFG_DATA_W-1:0] rdata;
    cfg_access(write, table_id, index, admin, CFG_UNIT_DEC, data, err, rdata, acked);
    if (!acked) $fatal(1, "tb_dec: cfg request table %0d index %0d not answered", table_id, index);
    if (err != exp_err)
      $fatal(
          1,
          "tb_dec: cfg table %0d index %0d error %0d, expected %0d",
          table_id,
          index,
          err,
          exp_err
      );
    if (!write && !exp_err && rdata != exp_rdata)
      $fatal(
          1,
          "tb_dec: cfg read table %0d index %0d returned %h, expected %h",
          table_id,
          index,
          rdata,
          exp_rdata
      );
  endtask

  task automatic program_layout();
    for (int t = 0; t < TYPES; t++) cfg_expect(1, TBL_DEC_TYPE, t, 1, type_word(t), 0, '0);
    cfg_expect(1, TBL_DEC_FRAME, 0, 1, frame_word(), 0, '0);
    for (int t = 0; t < TYPES; t++) cfg_expect(0, TBL_DEC_TYPE, t, 1, '0, 0, type_word(t));
    cfg_expect(0, TBL_DEC_FRAME, 0, 1, '0, 0, frame_word());
    if (frame_o !== frame_word() [DF_W-1:0]) $fatal(1, "tb_dec: frame_o differs from the layout");
  endtask

  task automatic cfg_refusals();
    bit err;
    bit acked;
    logic [CFG_DATA_W-1:0] rdata;
    // not admin
    cfg_expect(1, TBL_DEC_TYPE, 0, 0, '1, 1, '0);
    cfg_expect(0, TBL_DEC_FRAME, 0, 0, '0, 1, '0);
    // unknown table and out-of-range index
    cfg_expect(0, 2, 0, 1, '0, 1, '0);
    cfg_expect(1, TBL_DEC_FRAME, 1, 1, '1, 1, '0);
    cfg_expect(1, TBL_DEC_TYPE, TYPES, 1, '1, 1, '0);
    // another unit never answers
    cfg_access(1, TBL_DEC_FRAME, 0, 1, CFG_UNIT_DEC + 1, '1, err, rdata, acked);
    if (acked) $fatal(1, "tb_dec: decoder answered another unit's request");
    // refused writes changed nothing
    cfg_expect(0, TBL_DEC_FRAME, 0, 1, '0, 0, '0);
    cfg_expect(0, TBL_DEC_TYPE, 0, 1, '0, 0, '0);
  endtask

  // --------------------------------------------------------------------------
  // Reference decoder
  // --------------------------------------------------------------------------
  int m_state = ST_IDLE;
  byte unsigned m_msg[$];
  int m_msg_cycle[$];
  longint unsigned m_seq_start;
  int m_count;
  int m_next_idx;
  int m_idx;
  int m_len;
  bit m_len_known;
  int m_slot;
  bit m_dlv;
  bit m_type_beat;
  int m_id;
  int m_next_id = 0;
  bit m_any;
  bit m_any_before;
  int m_first_stamp;
  int m_serial = 0;

  // events of the beat being modelled
  bit bm_mh;
  int bm_mh_serial;
  logic [MH_W-1:0] bm_mh_rec;
  logic [FL_W-1:0] bm_fl[$];
  int bm_fl_serial[$];
  logic [IS_W-1:0] bm_is[$];
  int bm_is_serial[$];
  bit bm_is_early[$];
  bit bm_me;
  logic [ME_W-1:0] bm_me_rec;
  bit bm_msg;
  bit bm_unknown;
  int bm_unknown_serial;
  bit bm_trunc;

  // Expectations one and two cycles ahead. The records of a beat leave the
  // second stage two cycles after the beat is taken. An instrument strobe may
  // leave a cycle earlier, when its type byte came in an earlier beat and the
  // previous beat sends no strobe in that cycle. A strobe never leaves later.
  bit e1_mh, e1_is, e1_me, e1_msg, e1_unknown, e1_trunc, e1_stall;
  logic [MH_W-1:0] e1_mh_rec;
  logic [IS_W-1:0] e1_is_rec;
  logic [ME_W-1:0] e1_me_rec;
  logic [FL_W-1:0] e1_fl[$];
  bit e2_mh, e2_is, e2_me, e2_msg, e2_unknown, e2_trunc;
  logic [MH_W-1:0] e2_mh_rec;
  logic [IS_W-1:0] e2_is_rec;
  logic [ME_W-1:0] e2_me_rec;
  logic [FL_W-1:0] e2_fl[$];
  bit early_last;

  // coverage of what the run exercised
  int cov_mh, cov_fl, cov_is, cov_is_early, cov_is_pair, cov_is_chain, cov_me_ok, cov_me_bad, cov_unknown, cov_trunc;
  int cov_fl4, cov_split_beat, cov_skipped, cov_age_bad, cov_out_of_range, cov_signed_neg;
  int cov_settled, cov_settled_late;
  bit m_first_settled;
  int cov_gap_field, cov_range_edge;

  function automatic longint unsigned assemble(ref byte unsigned bytes[$], input int off,
                                               input int wm1, input bit big, input bit sgn);
    longint unsigned v = 0;
    for (int j = 0; j <= wm1; j++) begin
      if (big) v = (v << 8) | bytes[off+j];
      else v = v | (longint'(bytes[off+j]) << (8 * j));
    end
    if (sgn && wm1 < 7 && v[8*wm1+7]) v = v | (~64'd0 << (8 * (wm1 + 1)));
    return v;
  endfunction

  function automatic int lookup(int code);
    for (int t = 0; t < TYPES; t++) if (ty_en[t] && ty_code[t] == code) return t;
    return -1;
  endfunction

  function automatic int instr_field(int t);
    for (int k = 0; k < FIELDS; k++) if (fd_en[t][k] && fd_role[t][k] == ROLE_INSTR) return k;
    return -1;
  endfunction

  function automatic bit book_role(int t, int k);
    return fd_en[t][k] && fd_role[t][k] >= ROLE_BID_PX;
  endfunction

  function automatic bit has_book(int t);
    for (int k = 0; k < FIELDS; k++) if (book_role(t, k)) return 1;
    return 0;
  endfunction

  function automatic bit book_last(int t, int k);
    if (!book_role(t, k)) return 0;
    for (int j = 0; j < FIELDS; j++)
    if (book_role(t, j) && fd_off[t][j] + fd_wm1[t][j] > fd_off[t][k] + fd_wm1[t][k]) return 0;
    return 1;
  endfunction

  function automatic void next_message();
    if (m_next_idx < m_count) begin
      m_state = ST_MSG;
      m_idx   = m_next_idx;
      m_next_idx++;
      m_msg.delete();
      m_msg_cycle.delete();
      m_len_known = 0;
      m_dlv = 0;
      m_type_beat = 0;
      m_serial++;
    end else begin
      m_state = ST_DROP;
    end
  endfunction

  // A message cut short in the beat of its type byte is withdrawn whole.
  function automatic void cut_message();
    if (m_type_beat) begin
      if (bm_mh && bm_mh_serial == m_serial) begin
        bm_mh = 0;
        m_next_id = (m_next_id + 7) % 8;
        m_any = m_any_before;
      end
      for (int q = bm_fl.size() - 1; q >= 0; q--) begin
        if (bm_fl_serial[q] == m_serial) begin
          bm_fl.delete(q);
          bm_fl_serial.delete(q);
        end
      end
      for (int q = bm_is.size() - 1; q >= 0; q--) begin
        if (bm_is_serial[q] == m_serial) begin
          bm_is.delete(q);
          bm_is_serial.delete(q);
          bm_is_early.delete(q);
        end
      end
      if (bm_unknown && bm_unknown_serial == m_serial) bm_unknown = 0;
    end else if (m_dlv) begin
      bm_me = 1;
      bm_me_rec = '0;
      bm_me_rec[ME_ID_LSB+:MSGID_W] = m_id[MSGID_W-1:0];
      bm_me_rec[ME_OK] = 1'b0;
    end
    m_dlv = 0;
  endfunction

  function automatic void model_byte(byte unsigned x, logic [AD_W-1:0] beat);
    int o;
    int skip = int'(beat[AD_SKIP_LSB+:AD_SKIP_W]);
    int stamp = int'(beat[AD_STAMP_LSB+:STAMP_W]);
    case (m_state)
      ST_MSG: begin
        m_msg.push_back(x);
        m_msg_cycle.push_back(cycle);
        o = m_msg.size() - 1;
        if (o == 0) m_first_stamp = stamp;
        if (o == lay_len_off + lay_len_wm1) begin
          m_len = int'(assemble(m_msg, lay_len_off, lay_len_wm1, lay_len_be, 0));
          m_len_known = 1;
          if (m_len < 4) begin
            cut_message();
            bm_trunc = 1;
            m_state  = ST_DROP;
            return;
          end
        end
        if (o == lay_type_off) begin
          m_slot = lookup(int'(x));
          m_type_beat = 1;
          if (m_idx >= skip) begin
            if (m_slot >= 0) begin
              int age = (int'(stamp_i) - m_first_stamp) & 16'hFFFF;
              bm_mh = 1;
              bm_mh_serial = m_serial;
              bm_mh_rec = '0;
              bm_mh_rec[MH_ID_LSB+:MSGID_W] = m_next_id[MSGID_W-1:0];
              bm_mh_rec[MH_TYPE_LSB+:TYPE_W] = m_slot[TYPE_W-1:0];
              bm_mh_rec[MH_SEQ_LSB+:SEQ_W] = 32'(m_seq_start + longint'(m_idx));
              bm_mh_rec[MH_PORT_LSB+:PORT_W] = beat[AD_PORT_LSB+:PORT_W];
              bm_mh_rec[MH_TAG_LSB+:TAG_W] = beat[AD_TAG_LSB+:TAG_W];
              bm_mh_rec[MH_SETTLED] = beat[AD_SETTLED];
              if (beat[AD_SETTLED]) cov_settled++;
              if (beat[AD_SETTLED] && !m_first_settled) cov_settled_late++;
              bm_mh_rec[MH_AGE_OK] = (age_limit_i == 0) || (age <= int'(age_limit_i));
              bm_mh_rec[MH_PKT_FIRST] = !m_any;
              bm_mh_rec[MH_STAMP_LSB+:STAMP_W] = beat[AD_STAMP_LSB+:STAMP_W];
              bm_mh_rec[MH_SOF_LSB+:STAMP_W] = beat[AD_SOF_LSB+:STAMP_W];
              if (!bm_mh_rec[MH_AGE_OK]) cov_age_bad++;
              m_id = m_next_id;
              m_next_id = (m_next_id + 1) % 8;
              m_any_before = m_any;
              m_any = 1;
              m_dlv = 1;
            end else begin
              bm_unknown = 1;
              bm_unknown_serial = m_serial;
            end
          end else begin
            cov_skipped++;
          end
        end
        if (m_dlv) begin
          for (int k = 0; k < FIELDS; k++) begin
            if (fd_en[m_slot][k] && fd_off[m_slot][k] + fd_wm1[m_slot][k] == o) begin
              longint unsigned v = assemble(
                  m_msg, fd_off[m_slot][k], fd_wm1[m_slot][k], fd_be[m_slot][k], fd_sgn[m_slot][k]
              );
              logic [FL_W-1:0] f = '0;
              f[FL_ID_LSB+:MSGID_W] = m_id[MSGID_W-1:0];
              f[FL_IDX_LSB+:FIDX_W] = k[FIDX_W-1:0];
              f[FL_ROLE_LSB+:ROLE_W] = fd_role[m_slot][k][ROLE_W-1:0];
              f[FL_VALUE_LSB+:VALUE_W] = v;
              f[FL_STAMP_LSB+:STAMP_W] = beat[AD_STAMP_LSB+:STAMP_W];
              f[FL_BOOK_LAST] = book_last(m_slot, k);
              bm_fl.push_back(f);
              bm_fl_serial.push_back(m_serial);
              if (v[63]) cov_signed_neg++;
              for (int j = fd_off[m_slot][k]; j < o; j++)
              if (m_msg_cycle[j+1] - m_msg_cycle[j] > 1) begin
                cov_gap_field++;
                break;
              end
              if (k == instr_field(m_slot)) begin
                logic [IS_W-1:0] s = '0;
                s[IS_ID_LSB+:MSGID_W] = m_id[MSGID_W-1:0];
                s[IS_INSTR_LSB+:INSTR_W] = v[INSTR_W-1:0];
                s[IS_IN_RANGE] = (v < UT_INSTRS);
                s[IS_BOOK_LAST] = !has_book(m_slot);
                s[IS_STAMP_LSB+:STAMP_W] = beat[AD_STAMP_LSB+:STAMP_W];
                if (!s[IS_IN_RANGE]) cov_out_of_range++;
                if (v == UT_INSTRS) cov_range_edge++;
                bm_is.push_back(s);
                bm_is_serial.push_back(m_serial);
                // its type byte came in an earlier beat
                bm_is_early.push_back(!m_type_beat);
              end
            end
          end
        end
        if (m_len_known && o == m_len - 1) begin
          if (m_dlv) begin
            bm_me = 1;
            bm_me_rec = '0;
            bm_me_rec[ME_ID_LSB+:MSGID_W] = m_id[MSGID_W-1:0];
            bm_me_rec[ME_OK] = 1'b1;
            bm_msg = 1;
          end
          next_message();
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void model_beat(logic [AD_W-1:0] beat);
    logic [3:0] be = beat[AD_BE_LSB+:4];
    int first_serial;
    bm_mh = 0;
    bm_fl.delete();
    bm_fl_serial.delete();
    bm_is.delete();
    bm_is_serial.delete();
    bm_is_early.delete();
    bm_me = 0;
    bm_msg = 0;
    bm_unknown = 0;
    bm_trunc = 0;
    m_type_beat = 0;
    // the header arrives as the first beat's sequence and count
    if (beat[AD_SOP]) begin
      m_first_settled = beat[AD_SETTLED];
      m_next_idx = 0;
      m_count = int'(beat[AD_CNT_LSB+:AD_CNT_W]);
      m_seq_start = longint'(beat[AD_SEQ_LSB+:SEQ_W]);
      m_any = 0;
      m_dlv = 0;
      next_message();
    end
    first_serial = m_serial;
    for (int lane = 0; lane < 4; lane++)
    if (be[lane]) model_byte(beat[AD_DATA_LSB+8*lane+:8], beat);
    if (beat[AD_EOP]) begin
      if (m_state == ST_MSG) begin
        bm_trunc = 1;
        cut_message();
      end
      m_state = ST_IDLE;
    end
    if (m_serial != first_serial && bm_fl.size() > 0 && bm_fl_serial[0] != m_serial &&
        bm_fl_serial[bm_fl.size()-1] == m_serial)
      cov_split_beat++;
  endfunction

  function automatic void model_reset();
    m_state = ST_IDLE;
    m_next_id = 0;
    m_dlv = 0;
    e1_mh = 0;
    e1_is = 0;
    e1_me = 0;
    e1_msg = 0;
    e1_unknown = 0;
    e1_trunc = 0;
    e1_stall = 0;
    e1_fl.delete();
    e2_mh = 0;
    e2_is = 0;
    e2_me = 0;
    e2_msg = 0;
    e2_unknown = 0;
    e2_trunc = 0;
    e2_fl.delete();
    early_last = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus queue and checking
  // --------------------------------------------------------------------------
  logic [AD_W-1:0] beat_q[$];
  int gap_percent = 20;

  function automatic string fl_text(logic [FL_W-1:0] f);
    return $sformatf(
        "id %0d idx %0d role %0d value %h stamp %h last %0d",
        f[FL_ID_LSB+:MSGID_W],
        f[FL_IDX_LSB+:FIDX_W],
        f[FL_ROLE_LSB+:ROLE_W],
        f[FL_VALUE_LSB+:VALUE_W],
        f[FL_STAMP_LSB+:STAMP_W],
        f[FL_BOOK_LAST]
    );
  endfunction

  bit reset_seen = 0;
  always @(posedge clk) reset_seen <= !rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      // a beat may wait at the input so that it is offered in the first cycle after reset
      ad_valid_i <= (beat_q.size() != 0);
      ad_i <= beat_q[0];
      model_reset();
      // ready leaves a flop, so it is still low in the first cycle after reset
      e1_stall = 1;
      if (reset_seen && (ad_ready_o || mh_valid_o || is_valid_o || fl_valid_o != 0 || me_valid_o || msg_o ||
          unknown_o || trunc_o || age_o))
        $fatal(1, "tb_dec: output active in reset at cycle %0d", cycle);
    end else begin
      // outputs of the beat taken at the previous edge
      if (mh_valid_o !== e1_mh)
        $fatal(1, "tb_dec: cycle %0d mh_valid %0d, expected %0d", cycle, mh_valid_o, e1_mh);
      if (e1_mh && mh_o !== e1_mh_rec)
        $fatal(1, "tb_dec: cycle %0d MH %h, expected %h", cycle, mh_o, e1_mh_rec);
      if (age_o !== (e1_mh && !e1_mh_rec[MH_AGE_OK]))
        $fatal(
            1,
            "tb_dec: cycle %0d age %0d, expected %0d",
            cycle,
            age_o,
            e1_mh && !e1_mh_rec[MH_AGE_OK]
        );
      if (is_valid_o !== e1_is)
        $fatal(1, "tb_dec: cycle %0d is_valid %0d, expected %0d", cycle, is_valid_o, e1_is);
      if (e1_is && is_o !== e1_is_rec)
        $fatal(1, "tb_dec: cycle %0d IS %h, expected %h", cycle, is_o, e1_is_rec);
      for (int l = 0; l < LANES; l++) begin
        if (fl_valid_o[l] !== (l < e1_fl.size()))
          $fatal(
              1,
              "tb_dec: cycle %0d fl_valid %b, expected %0d lanes",
              cycle,
              fl_valid_o,
              e1_fl.size()
          );
        if (l < e1_fl.size() && fl_o[l*FL_W+:FL_W] !== e1_fl[l])
          $fatal(
              1,
              "tb_dec: cycle %0d lane %0d FL %s, expected %s",
              cycle,
              l,
              fl_text(
                  fl_o[l*FL_W+:FL_W]
              ),
              fl_text(
                  e1_fl[l]
              )
          );
      end
      if (me_valid_o !== e1_me)
        $fatal(1, "tb_dec: cycle %0d me_valid %0d, expected %0d", cycle, me_valid_o, e1_me);
      if (e1_me && me_o !== e1_me_rec)
        $fatal(1, "tb_dec: cycle %0d ME %h, expected %h", cycle, me_o, e1_me_rec);
      if (msg_o !== e1_msg || unknown_o !== e1_unknown || trunc_o !== e1_trunc)
        $fatal(
            1,
            "tb_dec: cycle %0d msg/unknown/trunc %0d%0d%0d, expected %0d%0d%0d",
            cycle,
            msg_o,
            unknown_o,
            trunc_o,
            e1_msg,
            e1_unknown,
            e1_trunc
        );
      if (ad_ready_o !== !e1_stall)
        $fatal(1, "tb_dec: cycle %0d ad_ready %0d, expected %0d", cycle, ad_ready_o, !e1_stall);

      // advance expectations
      e1_mh = e2_mh;
      e1_mh_rec = e2_mh_rec;
      e1_me = e2_me;
      e1_me_rec = e2_me_rec;
      e1_msg = e2_msg;
      e1_unknown = e2_unknown;
      e1_trunc = e2_trunc;
      e1_stall = 0;
      e1_fl = e2_fl;
      e1_is = e2_is;
      e1_is_rec = e2_is_rec;
      e2_mh = 0;
      e2_me = 0;
      e2_msg = 0;
      e2_unknown = 0;
      e2_trunc = 0;
      e2_fl.delete();
      e2_is = 0;

      // model the beat taken at this edge
      if (ad_valid_i && ad_ready_o) begin
        model_beat(ad_i);
        void'(beat_q.pop_front());
        e2_mh = bm_mh;
        e2_mh_rec = bm_mh_rec;
        e2_me = bm_me;
        e2_me_rec = bm_me_rec;
        e2_msg = bm_msg;
        e2_unknown = bm_unknown;
        e2_trunc = bm_trunc;
        foreach (bm_fl[q]) e2_fl.push_back(bm_fl[q]);
        if (bm_is.size() > 2) $fatal(1, "tb_dec: model produced more than two strobes in a beat");
        if (bm_is.size() == 2) cov_is_pair++;
        if (bm_is.size() >= 1 && bm_is_early[0] && !e1_is) begin
          e1_is = 1;
          e1_is_rec = bm_is[0];
          cov_is_early++;
          if (early_last) cov_is_chain++;
          early_last = 1;
          bm_is.pop_front();
        end else begin
          early_last = 0;
        end
        if (bm_is.size() > 1)
          $fatal(1, "tb_dec: cycle %0d two strobes for one slot, one would leave late", cycle);
        if (bm_is.size() == 1) begin
          e2_is = 1;
          e2_is_rec = bm_is[0];
        end
        cov_mh += bm_mh;
        cov_fl += bm_fl.size();
        cov_fl4 += (bm_fl.size() == 4);
        cov_is += bm_is_early.size();
        cov_me_ok += (bm_me && bm_me_rec[ME_OK]);
        cov_me_bad += (bm_me && !bm_me_rec[ME_OK]);
        cov_unknown += bm_unknown;
        cov_trunc += bm_trunc;
      end

      // drive the next beat, holding one that was not taken
      if (ad_valid_i && !ad_ready_o) begin
        ad_valid_i <= 1'b1;
      end else if (beat_q.size() != 0 && ($urandom_range(99) >= gap_percent)) begin
        ad_valid_i <= 1'b1;
        ad_i <= beat_q[0];
      end else begin
        ad_valid_i <= 1'b0;
      end
      if (!(ad_valid_i && ad_ready_o)) early_last = 0;
    end
  end

  // --------------------------------------------------------------------------
  // Packet generator
  // --------------------------------------------------------------------------
  function automatic void put_value(ref byte unsigned bytes[$], input int off, input int wm1,
                                    input bit big, input longint unsigned v);
    for (int j = 0; j <= wm1; j++) begin
      if (off + j < bytes.size()) begin
        if (big) bytes[off+j] = 8'(v >> (8 * (wm1 - j)));
        else bytes[off+j] = 8'(v >> (8 * j));
      end
    end
  endfunction

  function automatic int pick_slot();
    int slots[$];
    for (int t = 0; t < TYPES; t++) if (ty_en[t] && ty_len[t] > 0) slots.push_back(t);
    return slots[$urandom_range(slots.size()-1)];
  endfunction

  function automatic int unknown_code();
    int code;
    do code = $urandom_range(255); while (lookup(code) >= 0);
    return code;
  endfunction

  task automatic send_packet(int mode);
    byte unsigned pkt[$];
    byte unsigned msg[$];
    int n_msgs = $urandom_range(1, 12);
    int count = n_msgs;
    int skip;
    logic [SEQ_W-1:0] seq = SEQ_W'($urandom);
    int pos;
    int first;
    int beat_q_count = 0;
    int stamp_back;
    logic [PORT_W-1:0] port = PORT_W'($urandom_range(1));
    logic [TAG_W-1:0] tag = TAG_W'($urandom);
    logic [STAMP_W-1:0] sof = STAMP_W'($urandom);
    logic [AD_W-1:0] header = '0;
    logic [AD_W-1:0] beat;
    int settle_at;

    // header fields, which the arbiter sends beside the first beat
    if (mode == 1) count = n_msgs + $urandom_range(1, 3);
    if (mode == 2 && n_msgs > 1) count = $urandom_range(1, n_msgs - 1);

    // messages
    for (int m = 0; m < n_msgs; m++) begin
      int slot = pick_slot();
      int code = ty_code[slot];
      int len = ty_len[slot];
      int r = $urandom_range(99);
      int ins;
      if (r < 8) begin
        code = unknown_code();
        len  = $urandom_range(4, 24);
      end else if (r < 10 && lay_id == LAYOUT_C) begin
        code = 8'h66;
      end
      msg.delete();
      for (int j = 0; j < len; j++) msg.push_back(8'($urandom));
      if (code == ty_code[slot]) begin
        ins = instr_field(slot);
        if (ins >= 0 && $urandom_range(9) < 7)
          put_value(msg, fd_off[slot][ins], fd_wm1[slot][ins], fd_be[slot][ins],
                    longint'($urandom_range(UT_INSTRS - 1)));
        else if (ins >= 0 && fd_wm1[slot][ins] > 0 && $urandom_range(2) == 0)
          put_value(msg, fd_off[slot][ins], fd_wm1[slot][ins], fd_be[slot][ins],
                    longint'(UT_INSTRS - 1 + $urandom_range(1)));
      end
      if (mode == 3 && $urandom_range(n_msgs - 1) == 0) len = $urandom_range(3);
      put_value(msg, lay_len_off, lay_len_wm1, lay_len_be, longint'(len));
      msg[lay_type_off] = 8'(code);
      foreach (msg[j]) pkt.push_back(msg[j]);
    end
    if (mode == 2 || $urandom_range(9) == 0)
      for (int j = $urandom_range(1, 9); j > 0; j--) pkt.push_back(8'($urandom));
    if (mode == 4) begin
      int keep = $urandom_range(0, pkt.size() - 1);
      while (pkt.size() > keep) void'(pkt.pop_back());
    end

    // skip count, which the arbiter keeps below the message count
    skip = ($urandom_range(4) == 0) ? $urandom_range(count - 1) : 0;

    // fields that every beat of the packet carries
    header[AD_SKIP_LSB+:AD_SKIP_W] = 16'(skip);
    header[AD_SEQ_LSB+:SEQ_W] = seq;
    header[AD_CNT_LSB+:AD_CNT_W] = AD_CNT_W'(count);
    header[AD_PORT_LSB+:PORT_W] = port;
    header[AD_TAG_LSB+:TAG_W] = tag;
    header[AD_SOF_LSB+:STAMP_W] = sof;

    // The settled flag is set from the first beat, from a later beat (the
    // verdict came while the packet was read), or never.
    case ($urandom_range(2))
      0: settle_at = 0;
      1: settle_at = $urandom_range(1, pkt.size() / 4 + 1);
      default: settle_at = -1;
    endcase

    // beats: the header's last bytes may share the first beat, so the first
    // message byte is in any lane
    pos = 0;
    first = 1;
    stamp_back = $urandom_range(0, 3) == 0 ? $urandom_range(40) : $urandom_range(4);
    while (first || pos < pkt.size()) begin
      int lane0 = 0;
      int n = 4;
      if (first) begin
        lane0 = $urandom_range(3);
        n = 4 - lane0;
      end else if ($urandom_range(9) == 0) begin
        n = $urandom_range(1, 4);
        lane0 = $urandom_range(0, 4 - n);
      end
      if (n > pkt.size() - pos) n = pkt.size() - pos;
      beat = header;
      for (int j = 0; j < n; j++) begin
        beat[AD_DATA_LSB+8*(lane0+j)+:8] = pkt[pos+j];
        beat[AD_BE_LSB+lane0+j] = 1'b1;
      end
      for (int j = 0; j < 4; j++) if (!beat[AD_BE_LSB+j]) beat[AD_DATA_LSB+8*j+:8] = 8'($urandom);
      beat[AD_SOP] = first;
      pos += n;
      beat[AD_EOP] = (pos >= pkt.size());
      beat[AD_STAMP_LSB+:STAMP_W] = 16'(cycle + beat_q.size() - stamp_back);
      beat[AD_SETTLED] = settle_at >= 0 && beat_q_count >= settle_at;
      beat_q_count++;
      first = 0;
      if (beat[AD_EOP] && n > 0 && $urandom_range(4) == 0) begin
        beat[AD_EOP] = 1'b0;
        beat_q.push_back(beat);
        beat = header;
        beat[AD_EOP] = 1'b1;
        beat[AD_STAMP_LSB+:STAMP_W] = 16'(cycle + beat_q.size() - stamp_back);
        beat[AD_SETTLED] = settle_at >= 0;
      end
      beat_q.push_back(beat);
    end
  endtask

  // One packet of the given types of layout D, from lane 2 of its first beat
  // and with no gap cycle, as the arbiter passes it after a 16-byte header.
  task automatic send_types(input int slots[$]);
    byte unsigned pkt[$];
    logic [AD_W-1:0] header = '0;
    logic [AD_W-1:0] beat;
    int pos = 0;
    int lane0 = 2;
    foreach (slots[m]) begin
      byte unsigned msg[$];
      int t = slots[m];
      int ins = instr_field(t);
      for (int j = 0; j < ty_len[t]; j++) msg.push_back(8'($urandom));
      put_value(msg, fd_off[t][ins], fd_wm1[t][ins], fd_be[t][ins],
                longint'($urandom_range(UT_INSTRS - 1)));
      put_value(msg, lay_len_off, lay_len_wm1, lay_len_be, longint'(ty_len[t]));
      msg[lay_type_off] = 8'(ty_code[t]);
      foreach (msg[j]) pkt.push_back(msg[j]);
    end
    header[AD_SEQ_LSB+:SEQ_W] = SEQ_W'($urandom);
    header[AD_CNT_LSB+:AD_CNT_W] = AD_CNT_W'(slots.size());
    header[AD_SOF_LSB+:STAMP_W] = STAMP_W'($urandom);
    while (pos < pkt.size()) begin
      int n = 4 - lane0;
      if (n > pkt.size() - pos) n = pkt.size() - pos;
      beat = header;
      for (int j = 0; j < n; j++) begin
        beat[AD_DATA_LSB+8*(lane0+j)+:8] = pkt[pos+j];
        beat[AD_BE_LSB+lane0+j] = 1'b1;
      end
      beat[AD_SOP] = (pos == 0);
      pos += n;
      beat[AD_EOP] = (pos >= pkt.size());
      beat[AD_STAMP_LSB+:STAMP_W] = 16'(cycle + beat_q.size());
      beat_q.push_back(beat);
      lane0 = 0;
    end
  endtask

  // Runs of short messages whose instruments complete two to a beat. Every
  // strobe must leave no later than the other records of its beat, which
  // the checking above enforces cycle by cycle.
  task automatic instrument_runs();
    int pair_before = cov_is_pair;
    int chain_before = cov_is_chain;
    layout_d();
    program_layout();
    gap_percent = 0;
    // X and Y instruments in one word, after Z, and X' alone
    send_types('{2, 0, 1, 0});
    send_types('{2, 2, 2, 0});
    // three 4-byte messages, then the pair: every strobe of the run leaves early
    send_types('{3, 3, 3, 1, 1, 1, 1});
    // pairs in every second beat
    send_types('{0, 1, 0, 1, 0, 1, 0, 1});
    send_types('{3, 3, 3, 3, 3, 3, 1, 1, 1, 2, 1, 0, 1, 3, 1});
    drain();
    if (cov_is_pair - pair_before < 6 || cov_is_chain - chain_before < 4)
      $fatal(1, "tb_dec: instrument runs gave %0d pairs and %0d early chains",
             cov_is_pair - pair_before, cov_is_chain - chain_before);
    gap_percent = 15;
    run_packets(PACKETS_PER_LAYOUT / 2);
    drain();
  endtask

  task automatic run_packets(int packets);
    for (int p = 0; p < packets; p++) begin
      int mode = 0;
      int r = $urandom_range(99);
      if (r < 5) mode = 1;
      else if (r < 10) mode = 2;
      else if (r < 16) mode = 3;
      else if (r < 22) mode = 4;
      if ($urandom_range(19) == 0) age_limit_i <= 16'($urandom_range(1, 30));
      else if ($urandom_range(19) == 0) age_limit_i <= '0;
      send_packet(mode);
      while (beat_q.size() > 8) @(posedge clk);
    end
  endtask

  task automatic drain();
    while (beat_q.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    if (!idle_o) $fatal(1, "tb_dec: decoder not idle after the last packet");
  endtask

  // half the packets without gap cycles, half with the given share
  task automatic run_layout(int gap);
    program_layout();
    gap_percent = 0;
    run_packets(PACKETS_PER_LAYOUT / 2);
    gap_percent = gap;
    run_packets(PACKETS_PER_LAYOUT / 2);
    drain();
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    model_reset();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!idle_o) $fatal(1, "tb_dec: not idle after reset");

    cfg_refusals();

    instrument_runs();

    layout_a();
    run_layout(20);

    layout_b();
    run_layout(35);

    layout_c();
    program_layout();
    gap_percent = 10;
    run_packets(PACKETS_PER_LAYOUT);

    // reset in mid-packet, then traffic from the first cycle after it
    while (beat_q.size() < 6) run_packets(1);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    beat_q.delete();
    send_packet(0);
    layout_zero();
    repeat (2) @(posedge clk);
    // a table read and a beat in the first cycle after reset
    cfg_i <= '0;
    cfg_i[CFG_TABLE_LSB+:4] <= TBL_DEC_FRAME;
    cfg_i[CFG_ADMIN] <= 1'b1;
    cfg_i[CFG_UNIT_LSB+:5] <= CFG_UNIT_DEC;
    cfg_req_i <= 1'b1;
    rst_n <= 1'b1;
    @(posedge clk);
    while (!cfg_ack_o) @(posedge clk);
    if (cfg_err_o || cfg_rdata_o != '0) $fatal(1, "tb_dec: frame table not zero after reset");
    cfg_req_i <= 1'b0;
    drain();
    cfg_expect(0, TBL_DEC_TYPE, 0, 1, '0, 0, '0);
    layout_c();
    program_layout();
    run_packets(PACKETS_PER_LAYOUT / 2);
    drain();

    $display("tb_dec: mh %0d fl %0d four-lane %0d split %0d is %0d me %0d/%0d", cov_mh, cov_fl,
             cov_fl4, cov_split_beat, cov_is, cov_me_ok, cov_me_bad);
    $display("tb_dec: early strobes %0d, beats with two %0d, early after early %0d", cov_is_early,
             cov_is_pair, cov_is_chain);
    $display("tb_dec: unknown %0d trunc %0d skipped %0d age %0d range %0d negative %0d",
             cov_unknown, cov_trunc, cov_skipped, cov_age_bad, cov_out_of_range, cov_signed_neg);
    $display("tb_dec: fields with a gap cycle inside %0d, instrument at the range limit %0d",
             cov_gap_field, cov_range_edge);
    $display("tb_dec: settled messages %0d, of them after the flag rose in a packet %0d",
             cov_settled, cov_settled_late);
    if (cov_mh < 1000 || cov_fl < 4000 || cov_is < 800 || cov_is_pair < 5 || cov_is_chain < 20 ||
        cov_me_ok < 800 || cov_me_bad < 20 || cov_unknown < 50 || cov_trunc < 100 ||
        cov_skipped < 50 || cov_age_bad < 20 || cov_out_of_range < 50 || cov_fl4 < 5 ||
        cov_split_beat < 50 || cov_signed_neg < 100 || cov_gap_field < 100 || cov_range_edge < 20 ||
        cov_settled < 200 || cov_settled_late < 50 || cov_settled > cov_mh - 200)
      $fatal(1, "tb_dec: a case was not exercised");
    $display("PASS tb_dec cycles %0d", cycle);
    $finish;
  end

endmodule
