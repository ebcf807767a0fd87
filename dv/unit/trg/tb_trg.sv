// ============================================================================
// tb_trg.sv : ut_trg unit testbench
// ============================================================================

module tb_trg;

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam FEED = 0;
  localparam IDS = 1 << MSGID_W;
  localparam MAX_CYCLES = 100000;
  localparam HOST_TIMEOUT = 200;
  localparam NO_ANSWER_WAIT = 12;
  localparam ROWS_PER_STRAT = 8;
  localparam TEST_INSTRS = 12;
  localparam BANK_INSTR = TEST_INSTRS;
  localparam TYPE_COUNT = 5;
  localparam [15:0] STAMP_BASE = 16'hC000;
  localparam OTHER = UT_FEEDS > 1 ? 1 - FEED : FEED;
  localparam TAGS = 1 << TAG_W;
  localparam NEVER = MAX_CYCLES;
  localparam LEG_INSTR = 7;

  localparam [4:0] TRG_UNIT = CFG_UNIT_TRG + FEED;
  localparam ARM_PAIR_LSB = UT_WAYS * AR_WAY_W;
  localparam ARM_W = ARM_PAIR_LSB + PR_VALID + 1;

  // message types of the generated layout
  localparam [TYPE_W-1:0] T_QUOTE = 5'd0;
  localparam [TYPE_W-1:0] T_SUMMARY = 5'd1;
  localparam [TYPE_W-1:0] T_TRADE = 5'd2;
  localparam [TYPE_W-1:0] T_STATUS = 5'd3;
  localparam [TYPE_W-1:0] T_HEARTBEAT = 5'd4;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic mh_valid_i;
  logic [MH_W-1:0] mh_i;
  logic is_valid_i;
  logic [IS_W-1:0] is_i;
  logic [LANES-1:0] fl_valid_i;
  logic [LANES*FL_W-1:0] fl_i;
  logic me_valid_i;
  logic [ME_W-1:0] me_i;
  logic dec_idle_i;
  logic br_valid_i;
  logic [BE_W-1:0] br_i;
  logic bm_valid_i;
  logic [BE_W-1:0] bm_i;
  logic leg_rd_valid_o;
  logic [INSTR_W-1:0] leg_rd_instr_o;
  logic [LEG_W-1:0] leg_rd_data_i;
  logic leg_frame_new_i;
  logic [SERIAL_W-1:0] leg_frame_serial_i;
  logic [PORT_W-1:0] leg_frame_port_i;
  logic [TAG_W-1:0] leg_frame_tag_i;
  logic leg_frame_settled_i;
  logic leg_stale_i;
  logic stale_i;
  logic [UT_FEED_PORTS-1:0] fr_sof_valid_i;
  logic [UT_FEED_PORTS*TAG_W-1:0] fr_sof_tag_i;
  logic [UT_PORTS-1:0] vd_valid_i;
  logic [UT_PORTS*VD_W-1:0] vd_i;
  logic [UT_STRATS-1:0] bank_req_i;
  logic [UT_STRATS-1:0] bank_o;
  logic [UT_STRATS*ROW_W-1:0] row_base_i;
  logic [UT_STRATS*(ROW_W+1)-1:0] row_count_i;
  logic cfg_req_i;
  logic [CFG_W-1:0] cfg_i;
  logic cfg_ack_o;
  logic cfg_err_o;
  logic [CFG_DATA_W-1:0] cfg_rdata_o;
  logic [UT_WAYS-1:0] ord_valid_o;
  logic [UT_WAYS*ORD_W-1:0] ord_o;
  logic [UT_STRATS*WAY_CNT_W-1:0] extra_o;
  logic [UT_STRATS*WAY_CNT_W-1:0] leg_miss_o;

  ut_trg #(
      .FEED(FEED)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .mh_valid_i        (mh_valid_i),
      .mh_i              (mh_i),
      .is_valid_i        (is_valid_i),
      .is_i              (is_i),
      .fl_valid_i        (fl_valid_i),
      .fl_i              (fl_i),
      .me_valid_i        (me_valid_i),
      .me_i              (me_i),
      .dec_idle_i        (dec_idle_i),
      .br_valid_i        (br_valid_i),
      .br_i              (br_i),
      .bm_valid_i        (bm_valid_i),
      .bm_i              (bm_i),
      .leg_rd_valid_o    (leg_rd_valid_o),
      .leg_rd_instr_o    (leg_rd_instr_o),
      .leg_rd_data_i     (leg_rd_data_i),
      .leg_frame_new_i   (leg_frame_new_i),
      .leg_frame_serial_i(leg_frame_serial_i),
      .leg_frame_port_i  (leg_frame_port_i),
      .leg_frame_tag_i   (leg_frame_tag_i),
      .leg_frame_settled_i(leg_frame_settled_i),
      .leg_stale_i       (leg_stale_i),
      .stale_i           (stale_i),
      .fr_sof_valid_i    (fr_sof_valid_i),
      .fr_sof_tag_i      (fr_sof_tag_i),
      .vd_valid_i        (vd_valid_i),
      .vd_i              (vd_i),
      .bank_req_i        (bank_req_i),
      .bank_o            (bank_o),
      .row_base_i        (row_base_i),
      .row_count_i       (row_count_i),
      .cfg_req_i         (cfg_req_i),
      .cfg_i             (cfg_i),
      .cfg_ack_o         (cfg_ack_o),
      .cfg_err_o         (cfg_err_o),
      .cfg_rdata_o       (cfg_rdata_o),
      .ord_valid_o       (ord_valid_o),
      .ord_o             (ord_o),
      .extra_o           (extra_o),
      .leg_miss_o        (leg_miss_o)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Schedule of inputs and expected outputs, one entry per cycle
  // --------------------------------------------------------------------------
  bit s_active[MAX_CYCLES];
  bit s_mh_v[MAX_CYCLES];
  bit [MH_W-1:0] s_mh[MAX_CYCLES];
  bit s_is_v[MAX_CYCLES];
  bit [IS_W-1:0] s_is[MAX_CYCLES];
  bit [LANES-1:0] s_fl_v[MAX_CYCLES];
  bit [LANES*FL_W-1:0] s_fl[MAX_CYCLES];
  bit s_me_v[MAX_CYCLES];
  bit [ME_W-1:0] s_me[MAX_CYCLES];
  bit s_br_v[MAX_CYCLES];
  bit [BE_W-1:0] s_br[MAX_CYCLES];
  bit s_bm_v[MAX_CYCLES];
  bit [BE_W-1:0] s_bm[MAX_CYCLES];
  bit s_stale[MAX_CYCLES];
  bit s_leg_stale[MAX_CYCLES];
  bit [UT_FEED_PORTS-1:0] s_sof_v[MAX_CYCLES];
  bit [UT_FEED_PORTS*TAG_W-1:0] s_sof_tag[MAX_CYCLES];
  bit [UT_PORTS-1:0] s_vd_v[MAX_CYCLES];
  bit [UT_PORTS*VD_W-1:0] s_vd[MAX_CYCLES];
  bit s_leg_wr[MAX_CYCLES];
  // the leg feed's last decoded frame: its serial, port, tag and first cycle
  bit s_lf_new[MAX_CYCLES];
  bit [SERIAL_W-1:0] s_lf_serial[MAX_CYCLES];
  int s_lf_port[MAX_CYCLES];
  bit [TAG_W-1:0] s_lf_tag[MAX_CYCLES];
  bit s_lf_settled[MAX_CYCLES];
  int s_lf_n[MAX_CYCLES];
  bit [UT_STRATS-1:0] s_bank_req[MAX_CYCLES];
  int s_lanes[MAX_CYCLES];

  bit [UT_WAYS-1:0] e_ord_v[MAX_CYCLES];
  bit [ORD_W-1:0] e_ord[longint];

  // frames an expected order depends on, resolved when it leaves
  typedef struct {
    int port;
    bit [TAG_W-1:0] tag;
    int ref_c;
    bit settled;
    bit dep;
    int leg_port;
    bit [TAG_W-1:0] leg_tag;
    int leg_ref_c;
  } vq_t;
  vq_t e_vq[longint];
  bit [UT_STRATS*WAY_CNT_W-1:0] e_extra[MAX_CYCLES];
  bit [UT_STRATS*WAY_CNT_W-1:0] e_leg_miss[MAX_CYCLES];
  bit e_leg_rd_v[MAX_CYCLES];
  bit [INSTR_W-1:0] e_leg_rd_instr[MAX_CYCLES];
  bit e_bank_v[MAX_CYCLES];
  bit [UT_STRATS-1:0] e_bank[MAX_CYCLES];

  int now;
  bit [UT_STRATS-1:0] bank_req_now;

  // Leg mirror model: a write in cycle c is seen by reads after cycle c, as
  // the RAM returns the old word to a read in the cycle of the write. A write
  // of a message names its leg frame, a host write none (-1).
  typedef struct {
    int c;
    bit [LEG_W-1:0] d;
    int frame;
  } leg_write_t;

  bit [LEG_W-1:0] leg_init[TEST_INSTRS+1];
  leg_write_t leg_hist[int][$];

  // decoded frames of the leg feed, in order
  typedef struct {
    int port;
    bit [TAG_W-1:0] tag;
    bit [SERIAL_W-1:0] serial;
    int n;
  } leg_frame_t;

  leg_frame_t leg_frames[$];
  bit [SERIAL_W-1:0] lf_serial;
  int lf_port;
  bit [TAG_W-1:0] lf_tag;
  bit lf_settled;
  int lf_n = -1;
  int lf_vd_c = -1;

  // --------------------------------------------------------------------------
  // Reference tables
  // --------------------------------------------------------------------------
  bit [SL_W-1:0] ref_slot[UT_WAYS][UT_SLOT_ROWS][2];
  bit ref_slot_init[UT_WAYS][UT_SLOT_ROWS][2];
  bit [ARM_W-1:0] ref_arm[int];
  bit [ROW_W-1:0] row_base[UT_STRATS];
  bit [ROW_W:0] row_count[UT_STRATS];

  // --------------------------------------------------------------------------
  // Coverage of the scenarios
  // --------------------------------------------------------------------------
  int n_orders;
  int n_extra;
  int n_leg_miss;
  int n_early;
  int n_book_wait;
  int n_late_field;
  int n_stale_block;
  int n_missing;
  int n_cfg_err;
  int n_cfg_ok;
  int n_bank_old;
  int n_bank_new;
  int n_two_copy_live;
  int n_leg_used;
  int n_tie;
  int n_stale_mid;
  int n_stale_bad_fire;
  int n_leg_stale_block;
  int n_leg_stale_mid;
  int n_vd_known;
  int n_vd_bad;
  int n_vd_pending;
  int n_vd_reuse;
  int n_leg_dep;
  int n_leg_dep_bad;
  int n_leg_good;
  int n_leg_host;
  int n_leg_same;
  int n_leg_reuse;
  int n_leg_settled;
  int n_extra_multi;
  int n_leg_miss_multi;
  int n_settled_retaken;
  int n_leg_settled_retaken;
  int n_leg_bad_sent;
  int n_sweep_known[int];
  int n_sweep_pending[int];

  // --------------------------------------------------------------------------
  // Common functions
  // --------------------------------------------------------------------------
  function automatic bit [15:0] stamp_of(int cycle);
    return STAMP_BASE + 16'(cycle);
  endfunction

  function automatic bit owned(int strat, int row);
    return row >= row_base[strat] && row < int'(row_base[strat]) + int'(row_count[strat]);
  endfunction

  function automatic bit [63:0] small_value();
    int v;
    if ($urandom_range(0, 9) == 0) return {$urandom, $urandom};
    v = $urandom_range(0, 8);
    return 64'(longint'(v) - 4);
  endfunction

  function automatic bit [31:0] small_word();
    int v;
    if ($urandom_range(0, 7) == 0) return $urandom;
    v = $urandom_range(0, 8);
    return 32'(v - 4);
  endfunction

  function automatic bit [63:0] sext(bit [31:0] w);
    return {{32{w[31]}}, w};
  endfunction

  // later of two stamps in 16-bit serial order
  function automatic bit [15:0] latest(bit [15:0] a, bit [15:0] b);
    bit [15:0] d;
    d = a - b;
    return (d != 0 && !d[15]) ? a : b;
  endfunction

  // fields of each type: present, book role, first and last offset in cycles
  function automatic bit type_has(int t, int idx);
    case (t)
      T_QUOTE:   return idx <= 4;
      T_SUMMARY: return 1'b1;
      T_TRADE:   return idx <= 3;
      T_STATUS:  return idx <= 2;
      default:   return 1'b0;
    endcase
  endfunction

  function automatic bit type_book(int t, int idx);
    case (t)
      T_QUOTE:   return idx >= 1 && idx <= 4;
      T_SUMMARY: return idx >= 1 && idx <= 6;
      T_TRADE:   return idx >= 1 && idx <= 2;
      default:   return 1'b0;
    endcase
  endfunction

  function automatic int type_length(int t);
    case (t)
      T_QUOTE:   return $urandom_range(1, 4);
      T_SUMMARY: return $urandom_range(7, 9);
      T_TRADE:   return $urandom_range(1, 4);
      T_STATUS:  return $urandom_range(0, 2);
      default:   return $urandom_range(0, 1);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Slot copy contents
  // --------------------------------------------------------------------------
  function automatic bit [SL_W-1:0] make_copy(int owner, int t, int instr, int leg, bit armed,
                                              int all_true);
    bit [SL_W-1:0] c;
    bit [TM_OPD_W-1:0] opd;
    bit [TM_CMP_W-1:0] cmp;
    int r;
    c = '0;
    for (int i = 0; i < SL_W; i += 32) c[i+:32] = $urandom;
    c[SL_ARMED] = armed;
    c[SL_OWNER_LSB+:STRAT_W] = STRAT_W'(owner);
    c[SL_TYPE_LSB+:TYPE_W] = TYPE_W'(t);
    c[SL_INSTR_LSB+:INSTR_W] = INSTR_W'(instr);
    c[SL_LEG_LSB+:INSTR_W] = INSTR_W'(leg);
    for (int j = 0; j < TERMS; j++) begin
      r = $urandom_range(0, 99);
      if (all_true != 0 || r < 50) cmp = CMP_TRUE;
      else if (r < 52) cmp = CMP_FALSE;
      else cmp = TM_CMP_W'($urandom_range(1, 6));
      r = $urandom_range(0, 99);
      if (r < 45) begin
        do opd = TM_OPD_W'($urandom_range(0, FIELDS - 1)); while (!type_has(t, opd) && r > 2);
      end else if (r < 72) opd = TM_OPD_W'($urandom_range(16, 22));
      else if (r < 90) opd = TM_OPD_W'($urandom_range(24, 27));
      else if (r < 96) opd = OPD_ZERO;
      else opd = TM_OPD_W'($urandom_range(12, 15));
      c[SL_TERM_LSB+j*SL_TERM_W+TM_OPD_LSB+:TM_OPD_W] = opd;
      c[SL_TERM_LSB+j*SL_TERM_W+TM_CMP_LSB+:TM_CMP_W] = cmp;
      c[SL_TERM_LSB+j*SL_TERM_W+TM_THR_LSB+:TM_THR_W] = small_word();
    end
    r = $urandom_range(0, 99);
    if (all_true != 0) opd = OPD_ZERO;
    else if (r < 45) begin
      do opd = TM_OPD_W'($urandom_range(0, FIELDS - 1)); while (!type_has(t, opd));
    end else if (r < 78) opd = TM_OPD_W'($urandom_range(16, 21));
    else if (r < 95) opd = OPD_ZERO;
    else opd = OPD_SPREAD;
    c[SL_PSRC_LSB+:TM_OPD_W] = opd;
    return c;
  endfunction

  // --------------------------------------------------------------------------
  // Configuration bus
  // --------------------------------------------------------------------------
  function automatic bit [CFG_W-1:0] cfg_pack(bit [4:0] unit, bit write, bit [3:0] table_id,
                                              bit [15:0] index, bit [3:0] strat, bit admin,
                                              bit [CFG_DATA_W-1:0] data);
    bit [CFG_W-1:0] c;
    c = '0;
    c[CFG_WRITE] = write;
    c[CFG_TABLE_LSB+:4] = table_id;
    c[CFG_INDEX_LSB+:16] = index;
    c[CFG_STRAT_LSB+:STRAT_W] = strat;
    c[CFG_ADMIN] = admin;
    c[CFG_UNIT_LSB+:5] = unit;
    c[CFG_DATA_LSB+:CFG_DATA_W] = data;
    return c;
  endfunction

  bit cfg_busy;

  task automatic cfg_raw(input bit [CFG_W-1:0] request, output bit acked, output bit err,
                         output bit [CFG_DATA_W-1:0] rdata);
    int waited;
    acked = 0;
    err   = 0;
    rdata = '0;
    @(posedge clk);
    cfg_busy  <= 1'b1;
    cfg_req_i <= 1'b1;
    cfg_i     <= request;
    waited = 0;
    while (!acked && waited < HOST_TIMEOUT) begin
      @(negedge clk);
      if (cfg_ack_o) begin
        acked = 1;
        err   = cfg_err_o;
        rdata = cfg_rdata_o;
      end
      waited++;
    end
    @(posedge clk);
    cfg_req_i <= 1'b0;
    cfg_busy  <= 1'b0;
    @(negedge clk);
    if (cfg_ack_o) $fatal(1, "tb_trg: cfg_ack_o held longer than one cycle");
  endtask

  // reference answer of the slot, arm-list and pair tables
  function automatic void ref_cfg(bit write, bit [3:0] table_id, bit [15:0] index, int strat,
                                  bit admin, bit [CFG_DATA_W-1:0] data, bit [UT_STRATS-1:0] busy,
                                  output bit err, output bit [CFG_DATA_W-1:0] rdata,
                                  output bit known);
    int way;
    int row;
    int bank;
    int owner;
    int shadow;
    bit [ARM_W-1:0] arm;
    bit [AR_WAY_W-1:0] old_way;
    bit [AR_WAY_W-1:0] new_way;
    bit [SL_W-1:0] copy;
    err   = 0;
    rdata = '0;
    known = 1;
    if (!admin && strat >= UT_STRATS) begin
      err = 1;
      return;
    end
    case (table_id)
      TBL_TRG_SLOT: begin
        way  = index[ROW_W+:WAY_W];
        row  = index[ROW_W-1:0];
        bank = index[ROW_W+WAY_W];
        if (!admin && !owned(strat, row)) begin
          err = 1;
          return;
        end
        if (write) begin
          owner = admin ? int'(data[SL_OWNER_LSB+:STRAT_W]) : strat;
          if (owner >= UT_STRATS || busy[owner]) begin
            err = 1;
            return;
          end
          copy = data[SL_W-1:0];
          copy[SL_OWNER_LSB+:STRAT_W] = STRAT_W'(owner);
          shadow = !bank_req_now[owner];
          ref_slot[way][row][shadow] = copy;
          ref_slot_init[way][row][shadow] = 1;
        end else begin
          known = ref_slot_init[way][row][bank];
          rdata[SL_W-1:0] = ref_slot[way][row][bank];
        end
      end
      TBL_TRG_ARM, TBL_TRG_PAIR: begin
        if (index >= UT_INSTRS || (table_id == TBL_TRG_PAIR && !admin)) begin
          err = 1;
          return;
        end
        known = ref_arm.exists(index);
        arm   = known ? ref_arm[index] : '0;
        if (table_id == TBL_TRG_PAIR) begin
          if (write) begin
            arm[ARM_PAIR_LSB+:INSTR_W] = data[PR_INSTR_LSB+:INSTR_W];
            arm[ARM_PAIR_LSB+PR_VALID] = data[PR_VALID];
          end else begin
            rdata[PR_INSTR_LSB+:INSTR_W] = arm[ARM_PAIR_LSB+:INSTR_W];
            rdata[PR_VALID] = arm[ARM_PAIR_LSB+PR_VALID];
          end
        end else if (write) begin
          way = data[AW_WAY_LSB+:WAY_W];
          old_way = arm[way*AR_WAY_W+:AR_WAY_W];
          new_way = {data[AW_VALID], data[AW_ROW_LSB+:ROW_W]};
          if (!admin) begin
            if (old_way[AR_WAY_W-1] && !owned(strat, old_way[ROW_W-1:0])) err = 1;
            if (new_way[AR_WAY_W-1] && !owned(strat, new_way[ROW_W-1:0])) err = 1;
          end
          if (err) return;
          arm[way*AR_WAY_W+:AR_WAY_W] = new_way;
        end else begin
          for (int k = 0; k < UT_WAYS; k++) begin
            if (admin || owned(strat, arm[k*AR_WAY_W+:ROW_W])) begin
              rdata[k*AR_WAY_W+:AR_WAY_W] = arm[k*AR_WAY_W+:AR_WAY_W];
            end
          end
          if (admin) rdata[ARM_PAIR_LSB+:PR_VALID+1] = arm[ARM_PAIR_LSB+:PR_VALID+1];
        end
        if (write) ref_arm[index] = arm;
      end
      default: err = 1;
    endcase
  endfunction

  task automatic cfg_check(input bit write, input bit [3:0] table_id, input bit [15:0] index,
                           input int strat, input bit admin, input bit [CFG_DATA_W-1:0] data,
                           input bit [UT_STRATS-1:0] busy, input string what);
    bit acked;
    bit err;
    bit [CFG_DATA_W-1:0] rdata;
    bit exp_err;
    bit [CFG_DATA_W-1:0] exp_rdata;
    bit known;
    ref_cfg(write, table_id, index, strat, admin, data, busy, exp_err, exp_rdata, known);
    cfg_raw(cfg_pack(TRG_UNIT, write, table_id, index, STRAT_W'(strat), admin, data), acked, err,
            rdata);
    if (!acked) $fatal(1, "tb_trg: %s: no acknowledge", what);
    if (err != exp_err) $fatal(1, "tb_trg: %s: cfg_err_o %0d, expected %0d", what, err, exp_err);
    if (err && rdata != 0) $fatal(1, "tb_trg: %s: read data with a refusal", what);
    if (!write && !err && known && rdata != exp_rdata) begin
      $fatal(1, "tb_trg: %s: read data %h, expected %h", what, rdata, exp_rdata);
    end
    if (err) n_cfg_err++;
    else n_cfg_ok++;
  endtask

  task automatic slot_write(int way, int row, int strat, bit admin, bit [SL_W-1:0] copy,
                            bit [UT_STRATS-1:0] busy, string what);
    cfg_check(1, TBL_TRG_SLOT, 16'({way, row[ROW_W-1:0]}), strat, admin, CFG_DATA_W'(copy), busy,
              what);
  endtask

  task automatic arm_write(int instr, int way, bit valid, int row, int strat, bit admin,
                           string what);
    bit [CFG_DATA_W-1:0] d;
    d = '0;
    d[AW_VALID] = valid;
    d[AW_WAY_LSB+:WAY_W] = WAY_W'(way);
    d[AW_ROW_LSB+:ROW_W] = ROW_W'(row);
    cfg_check(1, TBL_TRG_ARM, 16'(instr), strat, admin, d, '0, what);
  endtask

  task automatic pair_write(int instr, bit valid, int pair, int strat, bit admin, string what);
    bit [CFG_DATA_W-1:0] d;
    d = '0;
    d[PR_VALID] = valid;
    d[PR_INSTR_LSB+:INSTR_W] = INSTR_W'(pair);
    cfg_check(1, TBL_TRG_PAIR, 16'(instr), strat, admin, d, '0, what);
  endtask

  task automatic idle_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // bank change on an idle feed, then check it took effect
  task automatic set_banks_idle(bit [UT_STRATS-1:0] banks);
    @(posedge clk);
    bank_req_now = banks;
    idle_cycles(3);
    @(negedge clk);
    if (bank_o !== banks) $fatal(1, "tb_trg: idle switch to %h, bank_o %h", banks, bank_o);
    idle_cycles(8);
  endtask

  // --------------------------------------------------------------------------
  // Frames and verdicts
  // --------------------------------------------------------------------------
  // Every Start and verdict put on the bus is kept per port and tag. An order
  // holds the first verdict of its frame that arrived before the cycle it
  // leaves, and its frame is the one whose Start came last before its header.
  typedef struct {
    int c;
    bit sof;
    bit good;
  } fev_t;

  fev_t fev[int][$];
  int reset_c = -1;
  int tag_next[UT_FEED_PORTS];
  int cur_port;
  bit [TAG_W-1:0] cur_tag;
  bit cur_settled;
  bit [STAMP_W-1:0] cur_sof;
  int cur_sof_c;

  function automatic int entry(int port, bit [TAG_W-1:0] tag);
    return port * TAGS + int'(tag);
  endfunction

  function automatic bit has_sof(int c, int port, bit [TAG_W-1:0] tag);
    return s_sof_v[c][port] && s_sof_tag[c][port*TAG_W+:TAG_W] == tag;
  endfunction

  function automatic bit has_vd(int c, int port, bit [TAG_W-1:0] tag);
    return s_vd_v[c][port] && s_vd[c][port*VD_W+VD_TAG_LSB+:TAG_W] == tag;
  endfunction

  // a Start in the first free cycle at or after c
  function automatic int put_sof(int port, bit [TAG_W-1:0] tag, int c);
    while (s_sof_v[c][port] || has_vd(c, port, tag)) c++;
    s_sof_v[c][port] = 1'b1;
    s_sof_tag[c][port*TAG_W+:TAG_W] = tag;
    fev[entry(port, tag)].push_back('{c, 1'b1, 1'b0});
    return c;
  endfunction

  function automatic int put_vd(int port, bit [TAG_W-1:0] tag, int c, bit good);
    while (s_vd_v[c][port] || (port < UT_FEED_PORTS && has_sof(c, port, tag))) c++;
    s_vd_v[c][port] = 1'b1;
    s_vd[c][port*VD_W+:VD_W] = {tag, good};
    if (port < UT_FEED_PORTS) fev[entry(port, tag)].push_back('{c, 1'b0, good});
    return c;
  endfunction

  // verdict {known, bad} of the frame started last at or before ref_c, as
  // seen by the end of cycle last_c
  function automatic bit [1:0] verdict_seen(int port, bit [TAG_W-1:0] tag, int ref_c, int last_c);
    int key;
    int sof_c;
    int vd_c;
    bit good;
    if (port >= UT_FEED_PORTS) return 2'b00;
    key = entry(port, tag);
    sof_c = reset_c;
    vd_c = NEVER;
    good = 1'b0;
    if (!fev.exists(key)) return 2'b00;
    foreach (fev[key][i]) begin
      if (fev[key][i].sof && fev[key][i].c <= ref_c && fev[key][i].c > sof_c) sof_c = fev[key][i].c;
    end
    foreach (fev[key][i]) begin
      if (!fev[key][i].sof && fev[key][i].c > sof_c && fev[key][i].c <= last_c &&
          fev[key][i].c < vd_c) begin
        vd_c = fev[key][i].c;
        good = fev[key][i].good;
      end
    end
    return vd_c == NEVER ? 2'b00 : {1'b1, !good};
  endfunction

  function automatic bit [ORD_W-1:0] with_verdicts(bit [ORD_W-1:0] ord, vq_t q, int leave);
    bit [1:0] v;
    // a settled frame is good whatever its port and tag show
    v = q.settled ? 2'b10 : verdict_seen(q.port, q.tag, q.ref_c, leave - 1);
    ord[ORD_VD_KNOWN] = v[1];
    ord[ORD_VD_BAD] = v[0];
    if (v[1]) n_vd_known++;
    else n_vd_pending++;
    if (v[0]) n_vd_bad++;
    if (q.dep) begin
      v = verdict_seen(q.leg_port, q.leg_tag, q.leg_ref_c, leave - 1);
      ord[ORD_LEG_DEP] = 1'b1;
      ord[ORD_LEG_PORT_LSB+:PORT_W] = PORT_W'(q.leg_port);
      ord[ORD_LEG_TAG_LSB+:TAG_W] = q.leg_tag;
      ord[ORD_LEG_KNOWN] = v[1];
      ord[ORD_LEG_BAD] = v[0];
      n_leg_dep++;
      if (v[0]) n_leg_dep_bad++;
    end
    return ord;
  endfunction

  // A new frame on one of the feed's own lines for the packet starting at c.
  // Its verdict comes before the packet, while its messages are evaluated,
  // or well after.
  function automatic void new_frame(int c, int first);
    int r;
    int v;
    cur_port = 2 * FEED + $urandom_range(0, 1);
    tag_next[cur_port] += $urandom_range(1, 3);
    cur_tag = TAG_W'(tag_next[cur_port]);
    cur_sof = STAMP_W'($urandom);
    cur_sof_c = put_sof(cur_port, cur_tag, c - $urandom_range(1, c - first < 40 ? c - first : 40));
    if (cur_sof_c >= c) $fatal(1, "tb_trg: no room for a Start before cycle %0d", c);
    r = $urandom_range(0, 99);
    if (r < 15) v = cur_sof_c + 1 + $urandom_range(0, c - cur_sof_c - 1);
    else if (r < 70) v = c + $urandom_range(0, 30);
    else v = c + 40 + $urandom_range(0, 200);
    void'(put_vd(cur_port, cur_tag, v, $urandom_range(0, 99) < 70));
    // the same tag on an order port is never taken
    if (UT_PORTS > UT_FEED_PORTS && $urandom_range(0, 3) == 0) begin
      void'(put_vd($urandom_range(UT_FEED_PORTS, UT_PORTS - 1), cur_tag, c + $urandom_range(0, 20),
                   1'b0));
    end
  endfunction

  // the next frame of a port, with its Start in cycle start
  function automatic void next_frame(int port, int start);
    cur_port = port;
    tag_next[cur_port]++;
    cur_tag = TAG_W'(tag_next[cur_port]);
    cur_sof = STAMP_W'($urandom);
    cur_sof_c = put_sof(cur_port, cur_tag, start);
  endfunction

  // --------------------------------------------------------------------------
  // Leg mirror entries
  // --------------------------------------------------------------------------
  function automatic bit [LEG_W-1:0] leg_word(bit [31:0] bid, bit [31:0] ask, int frame);
    bit [LEG_W-1:0] w;
    w = '0;
    w[LEG_BID+:32] = bid;
    w[LEG_ASK+:32] = ask;
    if (frame >= 0) begin
      w[LEG_FRAME] = 1'b1;
      w[LEG_SERIAL_LSB+:SERIAL_W] = leg_frames[frame].serial;
    end
    return w;
  endfunction

  // index of the last write of an instrument's entry before cycle r, or -1
  function automatic int leg_last(int instr, int r);
    int last_c;
    int k;
    k = -1;
    last_c = -1;
    if (!leg_hist.exists(instr)) return -1;
    foreach (leg_hist[instr][i]) begin
      if (leg_hist[instr][i].c < r && leg_hist[instr][i].c > last_c) begin
        last_c = leg_hist[instr][i].c;
        k = i;
      end
    end
    return k;
  endfunction

  // entry of an instrument as a read in cycle r returns it
  function automatic bit [LEG_W-1:0] leg_at(int instr, int r);
    int k;
    if (instr > TEST_INSTRS) instr = 0;
    k = leg_last(instr, r);
    return k < 0 ? leg_init[instr] : leg_hist[instr][k].d;
  endfunction

  // one write a cycle, in the first free cycle at or after c
  function automatic int put_leg_write(int c, int instr, bit [LEG_W-1:0] w, int frame);
    while (s_leg_wr[c]) c++;
    s_leg_wr[c] = 1'b1;
    leg_hist[instr].push_back('{c, w, frame});
    return c;
  endfunction

  // whether a later frame took the port and tag of the entry's frame by cycle r
  function automatic bit leg_reused(int instr, int r);
    int k;
    int f;
    int key;
    if (instr > TEST_INSTRS) instr = 0;
    k = leg_last(instr, r);
    if (k < 0 || leg_hist[instr][k].frame < 0) return 1'b0;
    f = leg_hist[instr][k].frame;
    key = entry(leg_frames[f].port, leg_frames[f].tag);
    if (!fev.exists(key)) return 1'b0;
    foreach (fev[key][i]) begin
      if (fev[key][i].sof && fev[key][i].c > leg_hist[instr][k].c && fev[key][i].c <= r) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The leg feed decodes a frame from cycle n, with its serial moved on by
  // step. The arbiter decides no packet before the verdict of the last
  // decoded one, so n is pushed past that verdict.
  function automatic int leg_decode(int port, bit [TAG_W-1:0] tag, int n, int step);
    if (n <= lf_vd_c) n = lf_vd_c + 1;
    if (n <= lf_n) n = lf_n + 1;
    if (n > batch_last - 20) $fatal(1, "tb_trg: leg frame decoded past the batch at %0d", n);
    lf_serial = lf_serial + SERIAL_W'(step);
    lf_port = port;
    lf_tag = tag;
    lf_settled = 1'b0;
    lf_n = n;
    lf_vd_c = NEVER;
    s_lf_new[n] = 1'b1;
    for (int c = n; c <= batch_last; c++) begin
      s_lf_serial[c] = lf_serial;
      s_lf_port[c] = lf_port;
      s_lf_tag[c] = lf_tag;
      s_lf_settled[c] = 1'b0;
      s_lf_n[c] = lf_n;
    end
    leg_frames.push_back('{port, tag, lf_serial, n});
    return leg_frames.size() - 1;
  endfunction

  // The last decoded leg frame was known good before the arbiter decided it.
  // Its verdict came before the decode, so a later frame may follow at once.
  function automatic void leg_settle(int frame);
    lf_settled = 1'b1;
    lf_vd_c = leg_frames[frame].n - 1;
    for (int c = leg_frames[frame].n; c <= batch_last; c++) s_lf_settled[c] = 1'b1;
  endfunction

  // the verdict of the last decoded leg frame, on the bus from cycle c
  function automatic int leg_decoded_verdict(int port, bit [TAG_W-1:0] tag, int c, bit good);
    c = put_vd(port, tag, c, good);
    lf_vd_c = c;
    return c;
  endfunction

  // Packets of the other feed in the spread build: their frames and the leg
  // entries their messages write. Host writes leave entries with no frame.
  function automatic void gen_leg_stream(int first, int last);
    int c;
    int n;
    int len;
    int port;
    bit [TAG_W-1:0] tag;
    int sof_c;
    int frame;
    if (UT_SPREAD == 0) return;
    c = first;
    while (c < last - 100) begin
      c += $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 20);
      len = $urandom_range(8, 40);
      port = 2 * OTHER + $urandom_range(0, 1);
      tag_next[port] += $urandom_range(1, 3);
      tag = TAG_W'(tag_next[port]);
      sof_c = put_sof(port, tag, c > first + 10 ? c - $urandom_range(1, 10) : first);
      n = c > sof_c ? c : sof_c + 1;
      if (n <= lf_vd_c) n = lf_vd_c + 1;
      if (n > last - 150) break;
      frame = leg_decode(port, tag, n, 1);
      // a third of the frames stay pending long after their last write
      void'(leg_decoded_verdict(port, tag, sof_c + 1 + ($urandom_range(0, 2) == 0 ?
                                $urandom_range(len + 20, len + 90) : $urandom_range(len / 2, len + 15)),
                                $urandom_range(0, 99) < 75));
      for (int x = n + 1; x < n + len - 5; x += $urandom_range(1, 5)) begin
        if ($urandom_range(0, 2) != 0) begin
          void'(put_leg_write(x + $urandom_range(2, 5), $urandom_range(0, TEST_INSTRS),
                              leg_word(small_word(), small_word(), frame), frame));
        end
        if ($urandom_range(0, 5) == 0) begin
          void'(put_leg_write(x + $urandom_range(0, 5), $urandom_range(0, TEST_INSTRS),
                              leg_word(small_word(), small_word(), -1), -1));
        end
      end
      c = n + len;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Player and monitor
  // --------------------------------------------------------------------------
  bit monitor_on;
  bit leg_rd_seen;
  bit [INSTR_W-1:0] leg_rd_instr_seen;

  always @(posedge clk) begin
    now = now + 1;
    if (now >= MAX_CYCLES) $fatal(1, "tb_trg: watchdog, cycle %0d", now);
    if (s_active[now]) begin
      mh_valid_i  <= s_mh_v[now];
      mh_i        <= s_mh[now];
      is_valid_i  <= s_is_v[now];
      is_i        <= s_is[now];
      fl_valid_i  <= s_fl_v[now];
      fl_i        <= s_fl[now];
      me_valid_i  <= s_me_v[now];
      me_i        <= s_me[now];
      br_valid_i  <= s_br_v[now];
      br_i        <= s_br[now];
      bm_valid_i  <= s_bm_v[now];
      bm_i        <= s_bm[now];
      stale_i     <= s_stale[now];
      leg_stale_i <= s_leg_stale[now];
      bank_req_i  <= s_bank_req[now];
      dec_idle_i  <= 1'b0;
      fr_sof_valid_i <= s_sof_v[now];
      fr_sof_tag_i <= s_sof_tag[now];
      vd_valid_i <= s_vd_v[now];
      vd_i <= s_vd[now];
      leg_frame_new_i <= s_lf_new[now];
      leg_frame_serial_i <= s_lf_serial[now];
      leg_frame_port_i <= PORT_W'(s_lf_port[now]);
      leg_frame_tag_i <= s_lf_tag[now];
      leg_frame_settled_i <= s_lf_settled[now];
    end else begin
      mh_valid_i  <= 1'b0;
      is_valid_i  <= 1'b0;
      fl_valid_i  <= '0;
      me_valid_i  <= 1'b0;
      br_valid_i  <= 1'b0;
      bm_valid_i  <= 1'b0;
      stale_i     <= 1'b0;
      leg_stale_i <= 1'b0;
      bank_req_i  <= bank_req_now;
      dec_idle_i  <= 1'b1;
      fr_sof_valid_i <= '0;
      vd_valid_i <= '0;
      leg_frame_new_i <= 1'b0;
    end
    leg_rd_data_i <= leg_rd_seen ? leg_at(int'(leg_rd_instr_seen), now - 1) :
        LEG_W'({$urandom, $urandom, $urandom});
  end

  always @(negedge clk) begin
    leg_rd_seen       = leg_rd_valid_o;
    leg_rd_instr_seen = leg_rd_instr_o;
    if (monitor_on) begin
      if (ord_valid_o !== e_ord_v[now]) begin
        $fatal(1, "tb_trg: cycle %0d ord_valid_o %b, expected %b", now, ord_valid_o, e_ord_v[now]);
      end
      for (int k = 0; k < UT_WAYS; k++) begin
        bit [ORD_W-1:0] expected;
        if (!ord_valid_o[k]) continue;
        expected = with_verdicts(e_ord[longint'(now)*UT_WAYS+k], e_vq[longint'(now)*UT_WAYS+k],
                                 now);
        if (ord_o[k*ORD_W+:ORD_W] !== expected) begin
          $fatal(1, "tb_trg: cycle %0d lane %0d order\n  got      %h\n  expected %h", now, k,
                 ord_o[k*ORD_W+:ORD_W], expected);
        end
      end
      if (extra_o !== e_extra[now]) begin
        $fatal(1, "tb_trg: cycle %0d extra_o %h, expected %h", now, extra_o, e_extra[now]);
      end
      if (leg_miss_o !== e_leg_miss[now]) begin
        $fatal(1, "tb_trg: cycle %0d leg_miss_o %h, expected %h", now, leg_miss_o, e_leg_miss[now]);
      end
      for (int s = 0; s < UT_STRATS; s++) begin
        if (e_extra[now][s*WAY_CNT_W+:WAY_CNT_W] > 1) n_extra_multi++;
        if (e_leg_miss[now][s*WAY_CNT_W+:WAY_CNT_W] > 1) n_leg_miss_multi++;
      end
      if (leg_rd_valid_o !== e_leg_rd_v[now] ||
          (leg_rd_valid_o && leg_rd_instr_o !== e_leg_rd_instr[now])) begin
        $fatal(1, "tb_trg: cycle %0d leg read %b %0d, expected %b %0d", now, leg_rd_valid_o,
               leg_rd_instr_o, e_leg_rd_v[now], e_leg_rd_instr[now]);
      end
      if (e_bank_v[now] && bank_o !== e_bank[now]) begin
        $fatal(1, "tb_trg: cycle %0d bank_o %h, expected %h", now, bank_o, e_bank[now]);
      end
    end
    if (cfg_ack_o && !cfg_busy) $fatal(1, "tb_trg: cycle %0d acknowledge without request", now);
  end

  // --------------------------------------------------------------------------
  // Message generator
  // --------------------------------------------------------------------------
  typedef struct {
    int mh_c;
    int is_c;
    int me_c;
    int bm_c;
    int bl_c;
    bit [MSGID_W-1:0] id;
    int t;
    bit [SEQ_W-1:0] seq;
    bit [PORT_W-1:0] port;
    bit [TAG_W-1:0] tag;
    bit settled;
    bit [STAMP_W-1:0] sof;
    bit age_ok;
    bit pkt_first;
    bit in_range;
    bit [INSTR_W-1:0] instr;
    bit is_bl;
    bit fld_v[FIELDS];
    bit [63:0] fld_val[FIELDS];
    int fld_c[FIELDS];
    bit [BK_W-1:0] br;
    bit [BK_W-1:0] bm;
    bit [UT_STRATS-1:0] bank;
  } msg_t;

  msg_t msgs[$];
  bit [MSGID_W-1:0] next_id;
  bit [SEQ_W-1:0] next_seq;
  int last_is_c;
  int last_me_c;
  bit [UT_STRATS-1:0] gen_bank;

  // knobs of one batch
  int knob_stale_pct;
  int knob_leg_stale_pct;
  int knob_missing_pct;
  int knob_age_bad_pct;
  int knob_range_bad_pct;
  int knob_bank_flip_pct;
  int knob_instr_pick;
  int force_cut = -1;

  function automatic int place_lane(int c);
    while (s_lanes[c] >= LANES) c++;
    return c;
  endfunction

  function automatic void put_field(int c, bit [MSGID_W-1:0] id, int idx, int role_book,
                                    bit [63:0] value, bit bl);
    bit [FL_W-1:0] f;
    int lane;
    lane = s_lanes[c];
    f = '0;
    f[FL_ID_LSB+:MSGID_W] = id;
    f[FL_IDX_LSB+:FIDX_W] = FIDX_W'(idx);
    f[FL_ROLE_LSB+:ROLE_W] = idx == 0 ? ROLE_INSTR : role_book != 0 ? ROLE_BID_PX : ROLE_NONE;
    f[FL_VALUE_LSB+:VALUE_W] = value;
    f[FL_STAMP_LSB+:STAMP_W] = stamp_of(c);
    f[FL_BOOK_LAST] = bl;
    s_fl[c][lane*FL_W+:FL_W] = f;
    s_fl_v[c][lane] = 1'b1;
    s_lanes[c]++;
  endfunction

  // one message from cycle start, returns it placed in the schedule
  function automatic msg_t gen_message(int start, bit pkt_first, int force_type, int force_instr);
    msg_t m;
    int len;
    int cut;
    int c;
    int bl_idx;
    int planned_bl;
    int order[$];
    bit [MH_W-1:0] mh;
    bit [IS_W-1:0] is_rec;
    m.t = force_type >= 0 ? force_type : $urandom_range(0, TYPE_COUNT - 1);
    m.mh_c = start;
    m.id = next_id;
    next_id++;
    m.seq = next_seq;
    next_seq++;
    m.port = PORT_W'(cur_port);
    m.tag = cur_tag;
    m.settled = cur_settled;
    m.sof = cur_sof;
    m.age_ok = $urandom_range(0, 99) >= knob_age_bad_pct;
    m.pkt_first = pkt_first;
    m.in_range = $urandom_range(0, 99) >= knob_range_bad_pct;
    m.instr = force_instr >= 0 ? INSTR_W'(force_instr) :
        INSTR_W'($urandom_range(0, knob_instr_pick - 1));
    if (!m.in_range) m.instr = INSTR_W'($urandom_range(TEST_INSTRS + 1, 200));
    m.is_bl = m.t == T_STATUS;
    m.is_c  = -1;
    m.bm_c  = -1;
    m.bl_c  = -1;
    for (int i = 0; i < 2 * BK_W / 64; i++) begin
      m.br[i*32+:32] = small_word();
      m.bm[i*32+:32] = small_word();
    end
    len = type_length(m.t);
    cut = $urandom_range(0, 99) < knob_missing_pct ? $urandom_range(0, len) : len + 100;
    if (force_cut >= 0) cut = force_cut;

    // MH
    if (pkt_first) gen_bank = s_bank_req[start];
    m.bank = gen_bank;
    mh = '0;
    mh[MH_ID_LSB+:MSGID_W] = m.id;
    mh[MH_TYPE_LSB+:TYPE_W] = TYPE_W'(m.t);
    mh[MH_SEQ_LSB+:SEQ_W] = m.seq;
    mh[MH_PORT_LSB+:PORT_W] = m.port;
    mh[MH_TAG_LSB+:TAG_W] = m.tag;
    mh[MH_SETTLED] = m.settled;
    mh[MH_AGE_OK] = m.age_ok;
    mh[MH_PKT_FIRST] = pkt_first;
    mh[MH_STAMP_LSB+:STAMP_W] = stamp_of(start);
    mh[MH_SOF_LSB+:STAMP_W] = m.sof;
    s_mh_v[start] = 1'b1;
    s_mh[start] = mh;

    // field cycles: instrument first on the summary type so early fields exist
    bl_idx = -1;
    planned_bl = 0;
    for (int idx = 0; idx < FIELDS; idx++) begin
      m.fld_v[idx] = 0;
      m.fld_c[idx] = -1;
      if (!type_has(m.t, idx)) continue;
      if (m.t == T_SUMMARY) begin
        if (idx == 0) c = start + $urandom_range(0, 1);
        else if (idx <= 3) c = start + $urandom_range(1, 2);
        else if (idx <= 6) c = start + $urandom_range(2, len);
        else c = start + $urandom_range(len - 2, len);
      end else begin
        c = start + $urandom_range(0, len);
      end
      if (idx == 0 && c <= last_is_c) c = last_is_c + 1;
      if (type_book(m.t, idx) && (bl_idx < 0 || c >= planned_bl)) begin
        bl_idx = idx;
        planned_bl = c;
      end
      if (c - start > cut) continue;
      m.fld_c[idx] = c;
      order.push_back(idx);
    end
    if (bl_idx >= 0 && m.fld_c[bl_idx] < 0) bl_idx = -1;
    order.shuffle();
    foreach (order[i]) begin
      c = place_lane(m.fld_c[order[i]]);
      while (order[i] == 0 && c <= last_is_c) c = place_lane(c + 1);
      m.fld_c[order[i]]   = c;
      m.fld_v[order[i]]   = 1;
      m.fld_val[order[i]] = order[i] == 0 ? 64'(m.instr) : small_value();
      s_lanes[c]++;
    end
    // undo the reservation, then write lanes in cycle order
    foreach (order[i]) s_lanes[m.fld_c[order[i]]]--;
    foreach (order[i]) begin
      put_field(m.fld_c[order[i]], m.id, order[i], type_book(m.t, order[i]), m.fld_val[order[i]],
                order[i] == bl_idx);
    end

    // IS
    if (m.fld_v[0]) begin
      m.is_c = m.fld_c[0];
      last_is_c = m.is_c;
      is_rec = '0;
      is_rec[IS_ID_LSB+:MSGID_W] = m.id;
      is_rec[IS_INSTR_LSB+:INSTR_W] = m.instr;
      is_rec[IS_IN_RANGE] = m.in_range;
      is_rec[IS_BOOK_LAST] = m.is_bl;
      is_rec[IS_STAMP_LSB+:STAMP_W] = stamp_of(m.is_c);
      s_is_v[m.is_c] = 1'b1;
      s_is[m.is_c] = is_rec;
    end

    // ME
    m.me_c = start + (cut < len ? cut : len);
    for (int idx = 0; idx < FIELDS; idx++)
    if (m.fld_v[idx] && m.fld_c[idx] > m.me_c) m.me_c = m.fld_c[idx];
    if (m.me_c <= last_me_c) m.me_c = last_me_c + 1;
    last_me_c = m.me_c;
    s_me_v[m.me_c] = 1'b1;
    s_me[m.me_c] = {cut >= len, m.id};

    // book records
    if (bl_idx >= 0) m.bl_c = m.fld_c[bl_idx];
    else if (m.is_bl && m.is_c >= 0) m.bl_c = m.is_c;
    if (m.is_c >= 0 && m.in_range) begin
      s_br_v[m.is_c+2] = 1'b1;
      s_br[m.is_c+2]   = {m.br, m.id};
      if (m.is_bl) m.bm = m.br;
      if (m.bl_c >= 0) begin
        m.bm_c = m.is_c + 3 > m.bl_c + 2 ? m.is_c + 3 : m.bl_c + 2;
        if (s_bm_v[m.bm_c]) $fatal(1, "tb_trg: two BM records in cycle %0d", m.bm_c);
        s_bm_v[m.bm_c] = 1'b1;
        s_bm[m.bm_c]   = {m.bm, m.id};
      end
      e_leg_rd_v[m.is_c+1] = UT_SPREAD != 0 && ref_arm[m.instr][ARM_PAIR_LSB+PR_VALID];
      e_leg_rd_instr[m.is_c+1] = ref_arm[m.instr][ARM_PAIR_LSB+:INSTR_W];
    end
    return m;
  endfunction

  // --------------------------------------------------------------------------
  // Reference evaluation of one message
  // --------------------------------------------------------------------------
  typedef struct {
    int x;
    int way;
    int strat;
    bit fire;
    bit leg_miss;
    bit leg_used;
    bit [ORD_W-1:0] ord;
    vq_t vq;
  } cand_t;

  function automatic bit [63:0] book_word(bit [BK_W-1:0] e, int w);
    return sext(e[w*32+:32]);
  endfunction

  function automatic void evaluate(msg_t m);
    cand_t cands[$];
    cand_t cd;
    bit [ARM_W-1:0] arm;
    bit [SL_W-1:0] c0;
    bit [SL_W-1:0] c1;
    bit [SL_W-1:0] cp;
    bit live0;
    bit live1;
    int row;
    int owner;
    bit leg_match;
    bit leg_mismatch;
    bit leg_ok;
    bit [LEG_W-1:0] leg;
    bit static_false;
    bit leg_miss;
    bit leg_used;
    int p6;
    bit [1:0] lv;
    bit need_book;
    bit missing;
    int last_c;
    bit [15:0] st;
    bit all_true;
    longint unsigned a;
    longint unsigned b;
    logic signed [65:0] d;
    bit [TM_OPD_W-1:0] opd;
    bit [TM_CMP_W-1:0] cmp;
    bit [31:0] thr;
    bit term;
    bit [31:0] price;
    int sent[int];
    int o;
    if (m.is_c < 0 || !m.in_range) return;
    arm = ref_arm[m.instr];
    leg = leg_at(int'(arm[ARM_PAIR_LSB+:INSTR_W]), m.is_c + 1);
    for (int k = 0; k < UT_WAYS; k++) begin
      if (!arm[k*AR_WAY_W+AR_WAY_W-1]) continue;
      row = arm[k*AR_WAY_W+:ROW_W];
      c0  = ref_slot[k][row][0];
      c1  = ref_slot[k][row][1];
      if (!ref_slot_init[k][row][0] || !ref_slot_init[k][row][1]) begin
        $fatal(1, "tb_trg: armed row %0d of way %0d not loaded", row, k);
      end
      owner = c0[SL_OWNER_LSB+:STRAT_W];
      live0 = owner < UT_STRATS && m.bank[owner] == 0;
      owner = c1[SL_OWNER_LSB+:STRAT_W];
      live1 = owner < UT_STRATS && m.bank[owner] == 1;
      if (live0 && live1) n_two_copy_live++;
      if (!live0 && !live1) continue;
      cp = live0 ? c0 : c1;
      owner = cp[SL_OWNER_LSB+:STRAT_W];
      if (!cp[SL_ARMED] || cp[SL_TYPE_LSB+:TYPE_W] != m.t || cp[SL_INSTR_LSB+:INSTR_W] != m.instr ||
          !m.age_ok) begin
        continue;
      end
      leg_match = arm[ARM_PAIR_LSB+PR_VALID] &&
          arm[ARM_PAIR_LSB+:INSTR_W] == cp[SL_LEG_LSB+:INSTR_W];
      leg_mismatch = arm[ARM_PAIR_LSB+PR_VALID] &&
          arm[ARM_PAIR_LSB+:INSTR_W] != cp[SL_LEG_LSB+:INSTR_W];
      leg_ok = UT_SPREAD != 0 && leg_match;

      // needs and static results
      static_false = 0;
      leg_miss = 0;
      leg_used = 0;
      need_book = 0;
      missing = 0;
      last_c = m.is_c + 3;
      st = stamp_of(m.is_c);
      all_true = 1;
      for (int j = 0; j <= TERMS; j++) begin
        bit needed;
        if (j < TERMS) begin
          opd = cp[SL_TERM_LSB+j*SL_TERM_W+TM_OPD_LSB+:TM_OPD_W];
          cmp = cp[SL_TERM_LSB+j*SL_TERM_W+TM_CMP_LSB+:TM_CMP_W];
          thr = cp[SL_TERM_LSB+j*SL_TERM_W+TM_THR_LSB+:TM_THR_W];
          if (cmp == CMP_TRUE) continue;
          if (cmp == CMP_FALSE) begin
            static_false = 1;
            continue;
          end
          if (opd >= 24 && opd <= 27 && leg_mismatch) leg_miss = 1;
          if (opd >= 24 && opd <= 27 && leg_ok) leg_used = 1;
          if (!(opd < FIELDS || (opd >= 16 && opd <= 22) || (opd >= 24 && opd <= 27) ||
                opd == OPD_ZERO) || (opd >= 24 && opd <= 27 && !leg_ok)) begin
            static_false = 1;
            continue;
          end
        end else begin
          opd = cp[SL_PSRC_LSB+:TM_OPD_W];
          if (!(opd < FIELDS || (opd >= 16 && opd <= 21) || opd == OPD_ZERO)) begin
            static_false = 1;
            continue;
          end
        end
        if (opd < FIELDS) begin
          if (!m.fld_v[opd]) missing = 1;
          else begin
            if (m.fld_c[opd] > last_c) last_c = m.fld_c[opd];
            st = latest(st, stamp_of(m.fld_c[opd]));
          end
        end
        if ((opd >= 16 && opd <= 22) || opd == OPD_EDGE_BUY || opd == OPD_EDGE_SELL) begin
          need_book = 1;
        end
      end
      if (static_false) begin
        cd.x = m.is_c + 3;
        cd.way = k;
        cd.strat = owner;
        cd.fire = 0;
        cd.leg_miss = leg_miss;
        cd.leg_used = 0;
        cands.push_back(cd);
        continue;
      end
      if (need_book) begin
        if (m.bm_c < 0) missing = 1;
        else begin
          if (m.bm_c > last_c) last_c = m.bm_c;
          st = latest(st, stamp_of(m.bl_c));
        end
      end
      if (missing) begin
        n_missing++;
        continue;
      end

      // terms
      for (int j = 0; j < TERMS; j++) begin
        opd = cp[SL_TERM_LSB+j*SL_TERM_W+TM_OPD_LSB+:TM_OPD_W];
        cmp = cp[SL_TERM_LSB+j*SL_TERM_W+TM_CMP_LSB+:TM_CMP_W];
        thr = cp[SL_TERM_LSB+j*SL_TERM_W+TM_THR_LSB+:TM_THR_W];
        if (cmp == CMP_TRUE) continue;
        b = 0;
        if (opd < FIELDS) a = m.fld_val[opd];
        else if (opd >= 16 && opd <= 21) a = book_word(m.bm, opd - 16);
        else if (opd == OPD_SPREAD) begin
          a = book_word(m.bm, BK_ASK_PX / 32);
          b = book_word(m.bm, BK_BID_PX / 32);
        end else if (opd == OPD_LEG_BID) a = sext(leg[LEG_BID+:32]);
        else if (opd == OPD_LEG_ASK) a = sext(leg[LEG_ASK+:32]);
        else if (opd == OPD_EDGE_BUY) begin
          a = sext(leg[LEG_BID+:32]);
          b = book_word(m.bm, BK_ASK_PX / 32);
        end else if (opd == OPD_EDGE_SELL) begin
          a = book_word(m.bm, BK_BID_PX / 32);
          b = sext(leg[LEG_ASK+:32]);
        end else a = 0;
        d = $signed({{2{a[63]}}, a}) - $signed({{2{b[63]}}, b}) - $signed({{34{thr[31]}}, thr});
        case (cmp)
          CMP_EQ:  term = d == 0;
          CMP_NE:  term = d != 0;
          CMP_LT:  term = d < 0;
          CMP_LE:  term = d <= 0;
          CMP_GT:  term = d > 0;
          default: term = d >= 0;
        endcase
        if (!term) all_true = 0;
        if (opd >= OPD_LEG_BID && opd <= OPD_EDGE_SELL) n_leg_used++;
      end

      // price
      opd = cp[SL_PSRC_LSB+:TM_OPD_W];
      if (opd < FIELDS) price = m.fld_val[opd][31:0];
      else if (opd >= 16 && opd <= 21) price = m.bm[(opd-16)*32+:32];
      else price = 0;
      price = price + cp[SL_POFF_LSB+:32];

      cd.x = last_c;
      cd.way = k;
      cd.strat = owner;
      cd.fire = all_true;
      cd.leg_miss = leg_miss;
      cd.leg_used = leg_used;
      cd.ord = '0;
      cd.ord[ORD_STRAT_LSB+:STRAT_W] = STRAT_W'(owner);
      cd.ord[ORD_WAY_LSB+:WAY_W] = WAY_W'(k);
      cd.ord[ORD_ROW_LSB+:ROW_W] = ROW_W'(row);
      cd.ord[ORD_TMPL_LSB+:TMPL_W] = cp[SL_TMPL_LSB+:TMPL_W];
      cd.ord[ORD_SIDE] = cp[SL_SIDE];
      cd.ord[ORD_PRICE_LSB+:PRICE_W] = price;
      cd.ord[ORD_QTY_LSB+:QTY_W] = cp[SL_QTY_LSB+:QTY_W];
      cd.ord[ORD_RSLOT_LSB+:RSLOT_W] = cp[SL_RSLOT_LSB+:RSLOT_W];
      cd.ord[ORD_FEED] = FEED[0];
      cd.ord[ORD_PORT_LSB+:PORT_W] = m.port;
      cd.ord[ORD_TAG_LSB+:TAG_W] = m.tag;
      cd.ord[ORD_MID_LSB+:PRICE_W] =
          32'((33'($signed(m.br[BK_BID_PX+:32])) + 33'($signed(m.br[BK_ASK_PX+:32]))) >> 1);
      cd.ord[ORD_INSTR_LSB+:INSTR_W] = m.instr;
      cd.ord[ORD_SEQ_LSB+:SEQ_W] = m.seq;
      cd.ord[ORD_STAMP_LSB+:STAMP_W] = st;
      cd.ord[ORD_SOF_LSB+:STAMP_W] = m.sof;
      cd.vq.port = m.port;
      cd.vq.tag = m.tag;
      cd.vq.ref_c = m.mh_c;
      cd.vq.settled = m.settled;
      // The entry depends on the leg feed's last decoded frame when that frame
      // wrote it, which the serial of the entry tells in stage 6. No
      // dependency is kept on that frame once it is known good by the read
      // cycle, nor on an earlier frame or a host write. A reset leaves no
      // frame pending.
      cd.vq.dep = 1'b0;
      cd.vq.leg_port = 0;
      cd.vq.leg_tag = '0;
      cd.vq.leg_ref_c = 0;
      p6 = m.is_c + 2;
      if (leg_used && leg[LEG_FRAME] && leg[LEG_SERIAL_LSB+:SERIAL_W] == s_lf_serial[p6] &&
          s_lf_n[p6] > reset_c) begin
        lv = s_lf_settled[p6] ? 2'b10 : verdict_seen(s_lf_port[p6], s_lf_tag[p6], s_lf_n[p6],
                                                      m.is_c + 1);
        cd.vq.dep = lv != 2'b10;
        if (cd.vq.dep) begin
          cd.vq.leg_port = s_lf_port[p6];
          cd.vq.leg_tag = s_lf_tag[p6];
          cd.vq.leg_ref_c = s_lf_n[p6];
        end
      end
      if (need_book && m.bm_c > m.is_c + 3) n_book_wait++;
      if (last_c > m.is_c + 3 && !(need_book && m.bm_c == last_c)) n_late_field++;
      cands.push_back(cd);
    end

    // one order per strategy: earliest, then lowest way
    cands.sort() with (item.x * UT_WAYS + item.way);
    foreach (cands[i]) begin
      cd = cands[i];
      if (cd.leg_miss) begin
        e_leg_miss[cd.x+2][cd.strat*WAY_CNT_W+:WAY_CNT_W] =
            e_leg_miss[cd.x+2][cd.strat*WAY_CNT_W+:WAY_CNT_W] + 1'b1;
        n_leg_miss++;
      end
      if (!cd.fire) continue;
      // an order of a frame known bad goes out while stale, for its reject
      if (s_stale[cd.x+1] && !m.settled &&
          verdict_seen(m.port, m.tag, m.mh_c, cd.x + 1) == 2'b11) begin
        n_stale_bad_fire++;
      end else if (s_stale[cd.x+1]) begin
        n_stale_block++;
        if (!s_stale[m.mh_c]) n_stale_mid++;
        continue;
      end
      // the leg feed's stale state is taken with the leg read
      if (cd.leg_used && s_leg_stale[m.is_c+1]) begin
        n_leg_stale_block++;
        if (!s_leg_stale[m.mh_c]) n_leg_stale_mid++;
        continue;
      end
      if (cd.leg_used) begin
        if (!leg[LEG_FRAME]) n_leg_host++;
        else if (!cd.vq.dep) n_leg_good++;
        else if (verdict_seen(cd.vq.leg_port, cd.vq.leg_tag, cd.vq.leg_ref_c, NEVER) == 2'b11) begin
          n_leg_bad_sent++;
        end
        if (leg[LEG_FRAME] && leg[LEG_SERIAL_LSB+:SERIAL_W] != s_lf_serial[m.is_c+2]) n_leg_settled++;
        if (s_leg_wr[m.is_c+1] && leg_at(int'(arm[ARM_PAIR_LSB+:INSTR_W]), m.is_c + 2) != leg) begin
          n_leg_same++;
        end
        if (leg_reused(int'(arm[ARM_PAIR_LSB+:INSTR_W]), m.is_c + 1)) n_leg_reuse++;
      end
      // every later firing way of the strategy counts, not one per cycle
      if (sent.exists(cd.strat)) begin
        e_extra[cd.x+2][cd.strat*WAY_CNT_W+:WAY_CNT_W] =
            e_extra[cd.x+2][cd.strat*WAY_CNT_W+:WAY_CNT_W] + 1'b1;
        if (sent[cd.strat] == cd.x) n_tie++;
        n_extra++;
        continue;
      end
      sent[cd.strat] = cd.x;
      e_ord_v[cd.x+2][cd.way] = 1;
      e_ord[longint'(cd.x+2)*UT_WAYS+cd.way] = cd.ord;
      e_vq[longint'(cd.x+2)*UT_WAYS+cd.way] = cd.vq;
      n_orders++;
      if (cd.x + 2 < m.me_c) n_early++;
      o = m.bank[cd.strat];
      if (cd.strat == 0 && m.instr == BANK_INSTR) begin
        if (o == 0) n_bank_old++;
        else n_bank_new++;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Batch of packets
  // --------------------------------------------------------------------------
  int batch_first;
  int batch_last;

  function automatic void clear_cycles(int first, int last);
    for (int c = first; c <= last; c++) begin
      s_active[c] = 1;
      s_mh_v[c] = 0;
      s_is_v[c] = 0;
      s_fl_v[c] = 0;
      s_fl[c] = '0;
      s_me_v[c] = 0;
      s_br_v[c] = 0;
      s_bm_v[c] = 0;
      s_lanes[c] = 0;
      s_stale[c] = 0;
      s_leg_stale[c] = 0;
      s_sof_v[c] = '0;
      s_sof_tag[c] = '0;
      s_vd_v[c] = '0;
      s_vd[c] = '0;
      s_leg_wr[c] = 0;
      s_lf_new[c] = 0;
      s_lf_serial[c] = lf_serial;
      s_lf_port[c] = lf_port;
      s_lf_tag[c] = lf_tag;
      s_lf_settled[c] = lf_settled;
      s_lf_n[c] = lf_n;
      s_bank_req[c] = bank_req_now;
      e_ord_v[c] = 0;
      e_extra[c] = 0;
      e_leg_miss[c] = 0;
      e_leg_rd_v[c] = 0;
      e_bank_v[c] = 0;
    end
  endfunction

  // random stale windows and bank requests over a range
  function automatic void random_levels(int first, int last);
    bit stale;
    bit leg_stale;
    bit [UT_STRATS-1:0] req;
    stale = 0;
    leg_stale = 0;
    req = bank_req_now;
    for (int c = first; c <= last; c++) begin
      if ($urandom_range(0, 999) < knob_stale_pct) stale = !stale;
      if ($urandom_range(0, 999) < knob_leg_stale_pct) leg_stale = !leg_stale;
      if ($urandom_range(0, 999) < knob_bank_flip_pct) req[$urandom_range(0, UT_STRATS-1)] ^= 1'b1;
      s_stale[c] = stale;
      s_leg_stale[c] = leg_stale;
      s_bank_req[c] = req;
    end
  endfunction

  // bank_o follows the request at each packet start inside a batch
  function automatic void expect_banks(int first, int last);
    bit [UT_STRATS-1:0] bank;
    bank = bank_req_now;
    for (int c = first; c <= last; c++) begin
      e_bank_v[c] = 1;
      e_bank[c]   = bank;
      if (s_mh_v[c] && s_mh[c][MH_PKT_FIRST]) bank = s_bank_req[c];
    end
  endfunction

  function automatic void gen_batch(int packets, int max_messages, int force_type, int force_instr);
    int   c;
    int   n;
    msg_t m;
    msgs.delete();
    batch_first = now + 10;
    batch_last  = batch_first + packets * max_messages * 14 + 40;
    clear_cycles(batch_first, batch_last);
    random_levels(batch_first + 5, batch_last - 20);
    for (int i = batch_last - 19; i <= batch_last; i++) s_bank_req[i] = s_bank_req[batch_last-20];
    c = batch_first + 5;
    last_is_c = 0;
    last_me_c = 0;
    gen_bank = bank_req_now;
    gen_leg_stream(batch_first, batch_last);
    for (int p = 0; p < packets; p++) begin
      n = $urandom_range(1, max_messages);
      new_frame(c, batch_first);
      for (int i = 0; i < n; i++) begin
        m = gen_message(c, i == 0, force_type, force_instr);
        msgs.push_back(m);
        c = (m.me_c > m.mh_c ? m.me_c : m.mh_c + 1) + ($urandom_range(0, 3) == 0 ? 1 : 0);
      end
      c = c + ($urandom_range(0, 2) == 0 ? $urandom_range(1, 3) : 0);
    end
    if (c > batch_last - 25) $fatal(1, "tb_trg: batch overflows its window");
    foreach (msgs[i]) evaluate(msgs[i]);
    expect_banks(batch_first, batch_last);
  endfunction

  // an empty directed batch of the given length, every message clean
  function automatic void open_directed(int length);
    msgs.delete();
    batch_first = now + 10;
    batch_last  = batch_first + length;
    clear_cycles(batch_first, batch_last);
    last_is_c = 0;
    last_me_c = 0;
    gen_bank = bank_req_now;
    knob_missing_pct = 0;
    knob_age_bad_pct = 0;
    knob_range_bad_pct = 0;
  endfunction

  task automatic run_batch();
    while (now < batch_last + 2) @(posedge clk);
    bank_req_now = s_bank_req[batch_last];
    for (int c = batch_first; c <= batch_last; c++) s_active[c] = 0;
    idle_cycles(4);
    @(negedge clk);
    if (bank_o !== bank_req_now)
      $fatal(1, "tb_trg: bank_o %h after the batch, expected %h", bank_o, bank_req_now);
  endtask

  // --------------------------------------------------------------------------
  // Table loading
  // --------------------------------------------------------------------------
  task automatic load_tables();
    int strat;
    int row;
    int t;
    int rows[$];
    bit [SL_W-1:0] copy;
    int instr;
    int leg;
    int pair_of[TEST_INSTRS];
    for (int i = 0; i < TEST_INSTRS; i++) pair_of[i] = $urandom_range(0, TEST_INSTRS - 1);

    // both copies of every strategy row, the shadow first
    for (int bank = 1; bank >= 0; bank--) begin
      set_banks_idle(bank ? '0 : '1);
      for (int k = 0; k < UT_WAYS; k++) begin
        for (int s = 0; s < UT_STRATS; s++) begin
          for (int r = 0; r < ROWS_PER_STRAT; r++) begin
            row = s * ROWS_PER_STRAT + r;
            strat = $urandom_range(0, 6) == 0 ? $urandom_range(0, UT_STRATS - 1) : s;
            t = $urandom_range(0, 3);
            instr = $urandom_range(0, TEST_INSTRS - 1);
            leg = $urandom_range(0, 3) != 0 ? pair_of[instr] : $urandom_range(0, TEST_INSTRS - 1);
            copy = make_copy(strat, t, instr, leg, $urandom_range(0, 9) != 0, 0);
            slot_write(k, row, 0, 1, copy, '0, "load slot");
          end
        end
      end
    end
    set_banks_idle('0);

    // arm lists and pairs
    for (int i = 0; i < TEST_INSTRS; i++) begin
      pair_write(i, $urandom_range(0, 9) < 8, pair_of[i], 0, 1, "load pair");
      for (int k = 0; k < UT_WAYS; k++) begin
        rows.delete();
        for (int r = 0; r < UT_STRATS * ROWS_PER_STRAT; r++) begin
          if (ref_slot[k][r][0][SL_INSTR_LSB+:INSTR_W] == i) rows.push_back(r);
        end
        if (rows.size() > 0 && $urandom_range(0, 4) != 0)
          row = rows[$urandom_range(0, rows.size()-1)];
        else row = $urandom_range(0, UT_STRATS * ROWS_PER_STRAT - 1);
        arm_write(i, k, $urandom_range(0, 9) < 7, row, 0, 1, "load arm");
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Directed: summary triggers on early and late fields, two ways per strategy
  // --------------------------------------------------------------------------
  task automatic load_early();
    bit [SL_W-1:0] copy;
    int strat;
    int row;
    for (int bank = 1; bank >= 0; bank--) begin
      set_banks_idle(bank ? '0 : '1);
      for (int i = 0; i < 3; i++) begin
        for (int k = 2; k < 6; k++) begin
          strat = k % 2;
          row = strat * ROWS_PER_STRAT + 5 + i;
          copy = make_copy(strat, T_SUMMARY, i, 0, 1, 1);
          copy[SL_TERM_LSB+TM_OPD_LSB+:TM_OPD_W] = TM_OPD_W'(k < 4 || i == 0 ? 1 : 9);
          copy[SL_TERM_LSB+TM_CMP_LSB+:TM_CMP_W] = CMP_GE;
          copy[SL_TERM_LSB+TM_THR_LSB+:TM_THR_W] = -32'sd1000;
          copy[SL_PSRC_LSB+:TM_OPD_W] = TM_OPD_W'(2);
          slot_write(k, row, 0, 1, copy, '0, "early slot");
        end
        // a cross-venue edge on way 6 for strategy 2
        copy = make_copy(2, T_SUMMARY, i, 7, 1, 1);
        copy[SL_TERM_LSB+TM_OPD_LSB+:TM_OPD_W] = OPD_EDGE_BUY;
        copy[SL_TERM_LSB+TM_CMP_LSB+:TM_CMP_W] = CMP_GE;
        copy[SL_TERM_LSB+TM_THR_LSB+:TM_THR_W] = 32'(i) - 32'd1;
        copy[SL_TERM_LSB+SL_TERM_W+TM_OPD_LSB+:TM_OPD_W] = OPD_LEG_ASK;
        copy[SL_TERM_LSB+SL_TERM_W+TM_CMP_LSB+:TM_CMP_W] = CMP_NE;
        copy[SL_TERM_LSB+SL_TERM_W+TM_THR_LSB+:TM_THR_W] = 32'd1;
        slot_write(6, 2 * ROWS_PER_STRAT + 5 + i, 0, 1, copy, '0, "early leg slot");
        // way 7 expects another leg than the pair, so its leg term counts a miss
        copy[SL_OWNER_LSB+:STRAT_W] = STRAT_W'(3);
        copy[SL_LEG_LSB+:INSTR_W]   = INSTR_W'(8);
        slot_write(7, 3 * ROWS_PER_STRAT + 5 + i, 0, 1, copy, '0, "early leg miss slot");
      end
    end
    set_banks_idle('0);
    for (int i = 0; i < 3; i++) begin
      pair_write(i, 1, 7, 0, 1, "early pair");
      arm_write(i, 6, 1, 2 * ROWS_PER_STRAT + 5 + i, 0, 1, "early leg arm");
      arm_write(i, 7, 1, 3 * ROWS_PER_STRAT + 5 + i, 0, 1, "early leg miss arm");
      for (int k = 2; k < 6; k++) begin
        arm_write(i, k, 1, (k % 2) * ROWS_PER_STRAT + 5 + i, 0, 1, "early arm");
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Directed: table write rules
  // --------------------------------------------------------------------------
  task automatic test_rules();
    bit [SL_W-1:0] copy;
    bit [CFG_DATA_W-1:0] d;
    bit acked;
    bit err;
    bit [CFG_DATA_W-1:0] rdata;
    int foreign;
    int own;
    foreign = 1 * ROWS_PER_STRAT + 2;
    own = 2 * ROWS_PER_STRAT + 3;

    // slot rows: strategy 2 against strategy 1's rows
    copy = make_copy(1, T_QUOTE, 3, 3, 1, 0);
    slot_write(4, foreign, 2, 0, copy, '0, "slot write to a foreign row");
    cfg_check(0, TBL_TRG_SLOT, 16'({3'd4, ROW_W'(foreign)}), 2, 0, '0, '0,
              "slot read of a foreign row");
    copy = make_copy(5, T_QUOTE, 3, 3, 1, 0);
    slot_write(4, own, 2, 0, copy, '0, "slot write to an own row");
    cfg_check(0, TBL_TRG_SLOT, 16'({1'b1, 3'd4, ROW_W'(own)}), 2, 0, '0, '0,
              "slot read of an own row, shadow copy");
    cfg_check(0, TBL_TRG_SLOT, 16'({1'b1, 3'd4, ROW_W'(own)}), 0, 1, '0, '0,
              "admin slot read, owner forced");
    if (ref_slot[4][own][1][SL_OWNER_LSB+:STRAT_W] != 2) $fatal(1, "tb_trg: owner not forced");
    copy = make_copy(1, T_QUOTE, 3, 3, 1, 0);
    slot_write(4, foreign, 0, 1, copy, '0, "admin slot write to any row");

    // arm list: strategy 2 and strategy 1 on instrument 5
    arm_write(5, 2, 1, own, 2, 0, "arm own row into a way");
    arm_write(5, 2, 1, foreign, 1, 0, "arm over a foreign way");
    arm_write(5, 2, 0, foreign, 1, 0, "free a foreign way");
    arm_write(5, 3, 0, own, 0, 1, "admin frees a way");
    arm_write(5, 3, 1, own, 1, 0, "arm a foreign row into a free way");
    arm_write(5, 3, 0, own, 1, 0, "clear a free way naming a foreign row");
    arm_write(5, 3, 1, foreign, 1, 0, "arm own row into a free way");
    cfg_check(0, TBL_TRG_ARM, 16'd5, 1, 0, '0, '0, "strategy arm read");
    cfg_check(0, TBL_TRG_ARM, 16'd5, 2, 0, '0, '0, "other strategy arm read");
    cfg_check(0, TBL_TRG_ARM, 16'd5, 0, 1, '0, '0, "admin arm read");
    arm_write(UT_INSTRS, 0, 1, own, 2, 0, "arm write past the instruments");
    cfg_check(0, TBL_TRG_ARM, 16'(UT_INSTRS), 0, 1, '0, '0, "arm read past the instruments");

    // pair: admin only
    pair_write(5, 1, 7, 2, 0, "pair write by a strategy");
    cfg_check(0, TBL_TRG_PAIR, 16'd5, 2, 0, '0, '0, "pair read by a strategy");
    pair_write(5, 1, 7, 0, 1, "pair write by the admin");
    cfg_check(0, TBL_TRG_PAIR, 16'd5, 0, 1, '0, '0, "pair read by the admin");

    // unknown table, strategy outside the build, other unit
    cfg_check(0, 4'd3, 16'd0, 0, 1, '0, '0, "unknown table");
    if (UT_STRATS < 16) cfg_check(0, TBL_TRG_ARM, 16'd1, UT_STRATS, 0, '0, '0, "unknown strategy");
    cfg_req_i <= 1'b1;
    cfg_i <= cfg_pack(TRG_UNIT + 5'd1, 0, TBL_TRG_ARM, 16'd0, 4'd0, 1, '0);
    cfg_busy <= 1'b1;
    repeat (NO_ANSWER_WAIT) begin
      @(negedge clk);
      if (cfg_ack_o || cfg_err_o || cfg_rdata_o != 0) $fatal(1, "tb_trg: answer for another unit");
    end
    @(posedge clk);
    cfg_req_i <= 1'b0;
    cfg_busy  <= 1'b0;
    idle_cycles(2);
  endtask

  // --------------------------------------------------------------------------
  // Directed: bank switch while another strategy fires
  // --------------------------------------------------------------------------
  task automatic test_bank_switch();
    bit [SL_W-1:0] copy;
    int row_a;
    int row_b;
    int p2_first;
    msg_t m;
    int c;
    row_a = 0 * ROWS_PER_STRAT + 1;
    row_b = 1 * ROWS_PER_STRAT + 1;
    // strategy 0 on way 0, bank 0 copy quantity 100, bank 1 copy quantity 200
    for (int bank = 1; bank >= 0; bank--) begin
      set_banks_idle(bank ? '0 : '1);
      copy = make_copy(0, T_TRADE, BANK_INSTR, 0, 1, 1);
      copy[SL_QTY_LSB+:QTY_W] = bank ? 200 : 100;
      slot_write(0, row_a, 0, 0, copy, '0, "bank test slot");
      copy = make_copy(1, T_TRADE, BANK_INSTR, 0, 1, 1);
      slot_write(1, row_b, 1, 0, copy, '0, "bank test slot");
    end
    set_banks_idle('0);
    pair_write(BANK_INSTR, 0, 0, 0, 1, "bank test pair");
    for (int k = 0; k < UT_WAYS; k++) arm_write(BANK_INSTR, k, 0, 0, 0, 1, "bank test arm clear");
    arm_write(BANK_INSTR, 0, 1, row_a, 0, 0, "bank test arm");
    arm_write(BANK_INSTR, 1, 1, row_b, 1, 0, "bank test arm");

    // two back-to-back packets of three trades, strategy 0 asks for bank 1 in the first
    open_directed(120);
    c = batch_first + 5;
    p2_first = 0;
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < 3; i++) begin
        if (p == 1 && i == 0) p2_first = c;
        m = gen_message(c, i == 0, T_TRADE, BANK_INSTR);
        msgs.push_back(m);
        // the second packet starts in the cycle the first one ends
        c = p == 0 && i == 2 ? (m.me_c > m.mh_c ? m.me_c : m.mh_c + 1) : m.me_c + 6;
        if (p == 0 && i == 0) begin
          for (int x = m.mh_c + 1; x <= batch_last; x++) s_bank_req[x][0] = 1'b1;
        end
      end
    end
    foreach (msgs[i]) evaluate(msgs[i]);
    expect_banks(batch_first, batch_last);
    fork
      run_batch();
      begin
        while (now < msgs[0].mh_c + 3) @(posedge clk);
        slot_write(0, row_a, 0, 0, copy, 1 << 0, "shadow write while the switch is pending");
        while (now < p2_first + 12) @(posedge clk);
        bank_req_now[0] = 1'b1;
        copy = make_copy(0, T_TRADE, BANK_INSTR, 0, 1, 1);
        slot_write(0, row_a, 0, 0, copy, '0, "shadow write after the switch");
      end
    join
    if (n_bank_old != 3 || n_bank_new != 3) begin
      $fatal(1, "tb_trg: bank test orders old %0d new %0d", n_bank_old, n_bank_new);
    end
    cfg_check(0, TBL_TRG_SLOT, 16'({1'b0, 3'd0, ROW_W'(row_a)}), 0, 1, '0, '0,
              "shadow copy after the switch");
    set_banks_idle('0);
  endtask

  // --------------------------------------------------------------------------
  // Directed: several ways of one strategy counted in one cycle
  // --------------------------------------------------------------------------
  // Ways 0 to 2 (strategy 4) and 3 to 4 (strategy 5) always fire, so one
  // message gives strategy 4 two extra ways in one cycle. Ways 5 and 6
  // (strategy 6) have a leg term whose leg differs from the pair, so both
  // count a leg miss in the same cycle.
  task automatic test_way_counts();
    localparam EXTRA_STRAT = 4;
    localparam LEG_STRAT = 6;
    bit [SL_W-1:0] copy;
    int row;
    int owner;
    int c;
    int extra_seen;
    int leg_seen;
    msg_t m;
    for (int bank = 1; bank >= 0; bank--) begin
      set_banks_idle(bank ? '0 : '1);
      for (int k = 0; k < 7; k++) begin
        owner = k < 3 ? EXTRA_STRAT : (k < 5 ? EXTRA_STRAT + 1 : LEG_STRAT);
        row = owner * ROWS_PER_STRAT + 6;
        copy = make_copy(owner, T_TRADE, BANK_INSTR, LEG_INSTR + 1, 1, 1);
        if (owner == LEG_STRAT) begin
          copy[SL_TERM_LSB+TM_OPD_LSB+:TM_OPD_W] = OPD_LEG_ASK;
          copy[SL_TERM_LSB+TM_CMP_LSB+:TM_CMP_W] = CMP_NE;
          copy[SL_TERM_LSB+TM_THR_LSB+:TM_THR_W] = 32'd1;
        end
        slot_write(k, row, 0, 1, copy, '0, "way count slot");
      end
    end
    set_banks_idle('0);
    pair_write(BANK_INSTR, 1, LEG_INSTR, 0, 1, "way count pair");
    for (int k = 0; k < UT_WAYS; k++) begin
      owner = k < 3 ? EXTRA_STRAT : (k < 5 ? EXTRA_STRAT + 1 : LEG_STRAT);
      arm_write(BANK_INSTR, k, k < 7, owner * ROWS_PER_STRAT + 6, 0, 1, "way count arm");
    end

    // two trades, one packet each
    open_directed(100);
    c = batch_first + 5;
    for (int p = 0; p < 2; p++) begin
      m = gen_message(c, 1, T_TRADE, BANK_INSTR);
      msgs.push_back(m);
      c = m.me_c + 8;
    end
    foreach (msgs[i]) evaluate(msgs[i]);
    expect_banks(batch_first, batch_last);
    extra_seen = 0;
    leg_seen = 0;
    for (int x = batch_first; x <= batch_last; x++) begin
      if (e_extra[x][EXTRA_STRAT*WAY_CNT_W+:WAY_CNT_W] == 2) extra_seen++;
      if (e_leg_miss[x][LEG_STRAT*WAY_CNT_W+:WAY_CNT_W] == 2) leg_seen++;
    end
    if (extra_seen != 2 || leg_seen != 2) begin
      $fatal(1, "tb_trg: way count case gives %0d cycles of 2 extra ways and %0d of 2 leg misses",
             extra_seen, leg_seen);
    end
    run_batch();
  endtask

  // --------------------------------------------------------------------------
  // Directed: a way left waiting by a truncated message must not fire when its
  // message identifier comes back
  // --------------------------------------------------------------------------
  task automatic test_identifier_reuse();
    msg_t m;
    int   c;
    open_directed(200);
    c = batch_first + 5;
    for (int i = 0; i < 2 * IDS + 1; i++) begin
      force_cut = i == 0 ? 4 : -1;
      m = gen_message(c, i == 0, T_SUMMARY, i == 0 ? 1 : BANK_INSTR);
      msgs.push_back(m);
      c = m.me_c + 1;
    end
    force_cut = -1;
    if (msgs[0].fld_v[9]) $fatal(1, "tb_trg: truncated message kept its late field");
    foreach (msgs[i]) evaluate(msgs[i]);
    expect_banks(batch_first, batch_last);
    run_batch();
  endtask

  // --------------------------------------------------------------------------
  // Directed: verdict arrival against the order's stages, tag reuse, stale
  // rising inside a packet
  // --------------------------------------------------------------------------
  task automatic test_verdicts();
    localparam SWEEP = 10;
    bit [SL_W-1:0] copy;
    int row_leg;
    msg_t m;
    int c;
    int step;
    int offset;
    int v;
    int leave;
    bit good;
    row_leg = 2 * ROWS_PER_STRAT + 1;

    // strategy 2 on way 2 reads a leg term that holds for every leg price
    for (int bank = 1; bank >= 0; bank--) begin
      set_banks_idle(bank ? '0 : '1);
      copy = make_copy(2, T_TRADE, BANK_INSTR, 7, 1, 1);
      copy[SL_TERM_LSB+TM_OPD_LSB+:TM_OPD_W] = OPD_LEG_BID;
      copy[SL_TERM_LSB+TM_CMP_LSB+:TM_CMP_W] = CMP_GE;
      copy[SL_TERM_LSB+TM_THR_LSB+:TM_THR_W] = 32'h8000_0000;
      slot_write(2, row_leg, 0, 1, copy, '0, "verdict test leg slot");
    end
    set_banks_idle('0);
    pair_write(BANK_INSTR, 1, 7, 0, 1, "verdict test pair");
    arm_write(BANK_INSTR, 2, 1, row_leg, 0, 1, "verdict test leg arm");

    open_directed(60 * SWEEP * 4 + 400);
    gen_leg_stream(batch_first, batch_last);
    c = batch_first + 20;
    for (step = 0; step < SWEEP * 4; step++) begin
      offset = step % SWEEP;
      next_frame(2 * FEED + step % 2, c - 12);
      m = gen_message(c, 1'b1, T_TRADE, BANK_INSTR);
      msgs.push_back(m);
      good = step % 3 != 0;

      // offset 0 lands before the header, 1 to 8 from stage 4 to the cycle
      // after the order leaves, 9 never
      if (offset == 0) v = m.mh_c - 1;
      else if (offset < SWEEP - 1) v = m.is_c + offset - 1;
      else v = NEVER;
      if (v != NEVER && put_vd(cur_port, cur_tag, v, good) != v) begin
        $fatal(1, "tb_trg: verdict moved off cycle %0d", v);
      end

      // a later frame reusing the tag, with the opposite verdict
      if (step / SWEEP == 1 && offset >= 1 && offset <= 3) begin
        void'(put_sof(cur_port, cur_tag, v + 1));
        void'(put_vd(cur_port, cur_tag, v + 2, !good));
        n_vd_reuse++;
      end

      // stale rising after the packet started
      if (step / SWEEP == 2) begin
        for (int x = m.mh_c + 1 + offset % 4; x < m.is_c + 8; x++) begin
          if (offset % 2 == 0) s_stale[x] = 1'b1;
          else s_leg_stale[x] = 1'b1;
        end
      end
      c = m.me_c + 14;
    end
    if (c > batch_last - 30) $fatal(1, "tb_trg: verdict test overflows its window");
    foreach (msgs[i]) evaluate(msgs[i]);

    // which side of the leaving cycle each verdict fell on
    foreach (msgs[i]) begin
      leave = -1;
      for (int x = msgs[i].is_c; x < msgs[i].is_c + 12; x++) begin
        if (e_ord_v[x][0] && leave < 0) leave = x;
      end
      if (leave < 0) continue;
      if (verdict_seen(msgs[i].port, msgs[i].tag, msgs[i].mh_c, leave - 1) != 0) begin
        n_sweep_known[i%SWEEP]++;
      end else begin
        n_sweep_pending[i%SWEEP]++;
      end
    end
    expect_banks(batch_first, batch_last);
    run_batch();
    for (int o = 0; o < SWEEP - 4; o++) begin
      if (n_sweep_known[o] == 0) $fatal(1, "tb_trg: no order saw a verdict at sweep step %0d", o);
    end
    for (int o = SWEEP - 4; o < SWEEP; o++) begin
      if (n_sweep_pending[o] == 0) $fatal(1, "tb_trg: sweep step %0d never left pending", o);
    end
  endtask

  // --------------------------------------------------------------------------
  // Directed: settled frames whose tag a later bad frame has taken
  // --------------------------------------------------------------------------
  // A settled packet can leave an elastic buffer after its port has started
  // 256 more frames. The Start and bad verdict of the frame that took its tag
  // are placed before the header, on both sides of the header, up to the
  // slot read, and across the read. The last case plays all 256 Starts, one
  // in five of those frames bad. Every order must leave with its frame known
  // good.
  task automatic test_settled();
    localparam CASES = 5;
    msg_t m[CASES];
    int c;
    int x;
    longint key;
    open_directed(CASES * 60 + 700);
    c = batch_first + 30;
    for (int k = 0; k < CASES - 1; k++) begin
      next_frame(2 * FEED + k % 2, c - 20);
      void'(put_vd(cur_port, cur_tag, c - 16, 1'b1));
      if (k == 0) begin
        void'(put_sof(cur_port, cur_tag, c - 8));
        void'(put_vd(cur_port, cur_tag, c - 4, 1'b0));
      end
      if (k == 1) void'(put_sof(cur_port, cur_tag, c - 8));
      cur_settled = 1'b1;
      m[k] = gen_message(c, 1'b1, T_TRADE, BANK_INSTR);
      cur_settled = 1'b0;
      msgs.push_back(m[k]);
      case (k)
        1: void'(put_vd(cur_port, cur_tag, m[k].is_c, 1'b0));
        2: begin
          void'(put_sof(cur_port, cur_tag, m[k].mh_c));
          void'(put_vd(cur_port, cur_tag, m[k].is_c + 1, 1'b0));
        end
        3: begin
          void'(put_sof(cur_port, cur_tag, m[k].is_c));
          void'(put_vd(cur_port, cur_tag, m[k].is_c + 3, 1'b0));
        end
        default: ;
      endcase
      c = m[k].me_c + 30;
    end

    // all 256 later frames of the port
    next_frame(2 * FEED, c);
    void'(put_vd(cur_port, cur_tag, c + 3, 1'b1));
    for (int f = 1; f <= 256; f++) begin
      tag_next[cur_port]++;
      c += 2;
      void'(put_sof(cur_port, TAG_W'(tag_next[cur_port]), c));
      if (f < 256) void'(put_vd(cur_port, TAG_W'(tag_next[cur_port]), c + 1, f % 5 != 0));
    end
    if (TAG_W'(tag_next[cur_port]) != cur_tag) $fatal(1, "tb_trg: 256 frames did not reuse the tag");
    cur_settled = 1'b1;
    m[CASES-1] = gen_message(c + 20, 1'b1, T_TRADE, BANK_INSTR);
    cur_settled = 1'b0;
    msgs.push_back(m[CASES-1]);
    void'(put_vd(cur_port, cur_tag, m[CASES-1].is_c + 1, 1'b0));
    c = m[CASES-1].me_c + 30;
    if (c > batch_last - 30) $fatal(1, "tb_trg: settled test overflows its window");
    foreach (msgs[i]) evaluate(msgs[i]);

    // every settled message sends an order, checked against the model as it leaves
    for (int k = 0; k < CASES; k++) begin
      x = -1;
      for (int y = m[k].is_c + 3; y < m[k].is_c + 24; y++) begin
        for (int w = 0; w < UT_WAYS; w++) begin
          key = longint'(y) * UT_WAYS + w;
          if (e_ord_v[y][w] && e_ord[key][ORD_SEQ_LSB+:SEQ_W] == m[k].seq && e_vq[key].settled) x = y;
        end
      end
      if (x < 0) $fatal(1, "tb_trg: settled case %0d sends no order", k);
      if (verdict_seen(m[k].port, m[k].tag, m[k].is_c + 1, NEVER) == 2'b11) n_settled_retaken++;
    end
    expect_banks(batch_first, batch_last);
    run_batch();
  endtask

  // --------------------------------------------------------------------------
  // Directed: the leg frame of each leg mirror entry
  // --------------------------------------------------------------------------
  // A leg frame starts at c and is decoded from two cycles later, its tag and
  // serial moved on by step from the port's and the feed's last frame.
  function automatic int leg_start(int port, int c, int step);
    bit [TAG_W-1:0] tag;
    tag_next[port] += step;
    tag = TAG_W'(tag_next[port]);
    if (put_sof(port, tag, c) != c) $fatal(1, "tb_trg: leg Start moved off cycle %0d", c);
    return leg_decode(port, tag, c + 2, step);
  endfunction

  function automatic void leg_verdict(int frame, int c, bit good);
    int v;
    if (frame == leg_frames.size() - 1) begin
      v = leg_decoded_verdict(leg_frames[frame].port, leg_frames[frame].tag, c, good);
    end else begin
      v = put_vd(leg_frames[frame].port, leg_frames[frame].tag, c, good);
    end
    if (v != c) $fatal(1, "tb_trg: leg verdict moved off cycle %0d", c);
  endfunction

  function automatic void leg_entry(int c, int instr, int frame);
    if (frame >= 0 && c < leg_frames[frame].n + 2) $fatal(1, "tb_trg: leg write before its frame");
    if (put_leg_write(c, instr, leg_word(small_word(), small_word(), frame), frame) != c) begin
      $fatal(1, "tb_trg: leg write moved off cycle %0d", c);
    end
  endfunction

  // a leg frame starting at c, entered at c + 4 and given its verdict at c + 6
  function automatic int entered_frame(int port, int c, bit good);
    int frame;
    frame = leg_start(port, c, 1);
    leg_entry(c + 4, LEG_INSTR, frame);
    leg_verdict(frame, c + 6, good);
    return frame;
  endfunction

  // a trade on the own feed, in a good frame, starting at c or after the last message
  function automatic msg_t leg_reader(int c);
    msg_t m;
    if (c <= last_me_c + 1) c = last_me_c + 2;
    next_frame(2 * FEED + $urandom_range(0, 1), c - 6);
    void'(put_vd(cur_port, cur_tag, c + 40, 1'b1));
    m = gen_message(c, 1'b1, T_TRADE, BANK_INSTR);
    msgs.push_back(m);
    return m;
  endfunction

  // The order of the leg slot for message m: sent or not, and for a leg
  // dependency its frame and the final verdict of that frame. An order with
  // no dependency cannot be rejected or aborted for a leg frame.
  task automatic expect_leg(string what, msg_t m, bit sent, bit dep, int frame, bit bad);
    int x;
    longint key;
    int port;
    bit [TAG_W-1:0] tag;
    x = -1;
    for (int c = m.is_c + 3; c < m.is_c + 24; c++) begin
      key = longint'(c) * UT_WAYS + 2;
      if (e_ord_v[c][2] && e_ord[key][ORD_SEQ_LSB+:SEQ_W] == m.seq) x = c;
    end
    if (sent != (x >= 0)) $fatal(1, "tb_trg: %s: order sent %0d, expected %0d", what, x >= 0, sent);
    if (x < 0) return;
    key = longint'(x) * UT_WAYS + 2;
    if (e_vq[key].dep != dep) $fatal(1, "tb_trg: %s: leg dependency %0d", what, e_vq[key].dep);
    if (!dep) return;
    port = leg_frames[frame].port;
    tag  = leg_frames[frame].tag;
    if (e_vq[key].leg_port != port || e_vq[key].leg_tag != tag ||
        verdict_seen(port, tag, e_vq[key].leg_ref_c, NEVER) != {1'b1, bad}) begin
      $fatal(1, "tb_trg: %s: leg frame %0d/%0d verdict %b, expected %0d/%0d bad %0d", what,
             e_vq[key].leg_port, e_vq[key].leg_tag,
             verdict_seen(port, tag, e_vq[key].leg_ref_c, NEVER), port, tag, bad);
    end
  endtask

  task automatic test_leg_entry();
    localparam SLOT = 100;
    localparam AGE_COUNT = 5;
    localparam int AGES[AGE_COUNT] = '{255, 256, 257, 70000, 65536};
    localparam SWEEP_COUNT = 10;
    msg_t m[16];
    msg_t aged[AGE_COUNT];
    msg_t swept[SWEEP_COUNT];
    int swept_frame[SWEEP_COUNT];
    int swept_vd[SWEEP_COUNT];
    int lp0;
    int lp1;
    int base;
    int r;
    int wf[3];
    int gf;
    int nf;
    int bf;
    int sf;
    int pf;
    int old_frame[AGE_COUNT];
    int new_frame[AGE_COUNT];
    int stale_end;
    int reuse;
    int settled_frame[2];
    if (UT_SPREAD == 0) return;
    reuse = n_leg_reuse;
    lp0 = 2 * OTHER;
    lp1 = 2 * OTHER + 1;
    open_directed(28 * SLOT + 80);

    // entry of a frame still pending at the read, then bad early, bad late, good
    base = batch_first + 20;
    for (int k = 0; k < 3; k++) begin
      wf[k] = leg_start(lp1, base + 6, 1);
      m[k] = leg_reader(base + 12);
      r = m[k].is_c + 1;
      leg_entry(r - 2, LEG_INSTR, wf[k]);
      leg_verdict(wf[k], k == 1 ? r + 40 : r + 2, k == 2);
      base += SLOT;
    end

    // entry of an older good frame while a newer leg frame is pending
    base += SLOT / 2;
    gf = entered_frame(lp0, base, 1'b1);
    nf = leg_start(lp1, base + 8, 1);
    leg_entry(base + 12, LEG_INSTR + 1, nf);
    m[3] = leg_reader(base + 16);
    leg_verdict(nf, m[3].is_c + 40, 1'b0);

    // Entry of a bad frame that is still the last decoded one: blocked while
    // stale, rejected when read after a CLEAR, free of any leg frame once a
    // host write replaced it.
    base += SLOT;
    bf = entered_frame(lp0, base, 1'b0);
    m[4] = leg_reader(base + 12);
    stale_end = m[4].me_c + 12;
    for (int c = base + 7; c < stale_end; c++) s_leg_stale[c] = 1'b1;
    m[5] = leg_reader(stale_end + 2);
    leg_entry(m[5].me_c + 4, LEG_INSTR, -1);
    m[6] = leg_reader(m[5].me_c + 8);

    // An entry of a bad frame counts as good once a later frame is decoded,
    // which is why the host rewrites such entries before its CLEAR.
    base += 2 * SLOT;
    sf = entered_frame(lp1, base, 1'b0);
    nf = leg_start(lp0, base + 10, 1);
    leg_verdict(nf, base + 14, 1'b1);
    m[11] = leg_reader(base + 20);

    // read in the cycle the entry is written
    base += SLOT;
    gf   = entered_frame(lp0, base, 1'b1);
    pf   = leg_start(lp1, base + 8, 1);
    m[7] = leg_reader(base + 12);
    leg_entry(m[7].is_c + 1, LEG_INSTR, pf);
    m[8] = leg_reader(m[7].me_c + 4);
    leg_verdict(pf, m[8].is_c + 40, 1'b0);

    // An entry written 255, 256, 257, 70,000 and 65,536 frames before the
    // pending frame of its port, read while that frame is pending and turning
    // bad behind the read. The port's tag repeats every 256 frames, the
    // serial only every 65,536.
    for (int k = 0; k < AGE_COUNT; k++) begin
      base += SLOT;
      old_frame[k] = entered_frame(lp0, base, 1'b1);
      new_frame[k] = leg_start(lp0, base + 10, AGES[k]);
      aged[k] = leg_reader(base + 18);
      leg_verdict(new_frame[k], aged[k].is_c + 3, 1'b0);
    end

    // The pending frame's verdict from one cycle before the read to three
    // after it, good and bad. Only a good verdict by the read cycle leaves
    // the order without a dependency.
    for (int k = 0; k < SWEEP_COUNT; k++) begin
      base += SLOT;
      swept_frame[k] = leg_start(lp1, base, 1);
      swept[k] = leg_reader(base + 12);
      r = swept[k].is_c + 1;
      leg_entry(r - 3, LEG_INSTR, swept_frame[k]);
      swept_vd[k] = r - 1 + k / 2;
      leg_verdict(swept_frame[k], swept_vd[k], k % 2 == 0);
    end
    // A settled leg frame whose tag a later frame took and turned bad, before
    // the decode and after it. The entry carries no dependency.
    for (int k = 0; k < 2; k++) begin
      base += SLOT;
      tag_next[lp0]++;
      if (put_sof(lp0, TAG_W'(tag_next[lp0]), base) != base ||
          put_vd(lp0, TAG_W'(tag_next[lp0]), base + 2, 1'b1) != base + 2 ||
          put_sof(lp0, TAG_W'(tag_next[lp0]), base + 6) != base + 6) begin
        $fatal(1, "tb_trg: settled leg frame moved off its cycles");
      end
      if (k == 0) void'(put_vd(lp0, TAG_W'(tag_next[lp0]), base + 8, 1'b0));
      settled_frame[k] = leg_decode(lp0, TAG_W'(tag_next[lp0]), base + 10, 1);
      leg_settle(settled_frame[k]);
      leg_entry(base + 14, LEG_INSTR, settled_frame[k]);
      m[12+k] = leg_reader(base + 20);
      if (k == 1) void'(put_vd(lp0, TAG_W'(tag_next[lp0]), m[12+k].is_c + 1, 1'b0));
      n_leg_settled_retaken++;
    end
    if (last_me_c > batch_last - 30) $fatal(1, "tb_trg: leg entry test overflows its window");

    foreach (msgs[i]) evaluate(msgs[i]);
    for (int k = 0; k < 3; k++) begin
      expect_leg($sformatf("pending leg frame %0d", k), m[k], 1, 1, wf[k], k < 2);
    end
    expect_leg("older good entry, newer frame pending", m[3], 1, 0, -1, 0);
    expect_leg("bad entry while stale", m[4], 0, 0, -1, 0);
    expect_leg("bad entry after a clear", m[5], 1, 1, bf, 1);
    expect_leg("host entry after a clear", m[6], 1, 0, -1, 0);
    expect_leg("bad entry of a settled frame", m[11], 1, 0, -1, 0);
    expect_leg("read in the write cycle", m[7], 1, 0, -1, 0);
    expect_leg("read after the write cycle", m[8], 1, 1, pf, 1);
    expect_leg("settled leg frame, tag taken and bad before the decode", m[12], 1, 0, -1, 0);
    expect_leg("settled leg frame, tag taken before the decode and bad after", m[13], 1, 0, -1, 0);
    for (int k = 0; k < AGE_COUNT; k++) begin
      expect_leg($sformatf("entry %0d frames old", AGES[k]), aged[k], 1,
                 AGES[k] % (1 << SERIAL_W) == 0, new_frame[k], 1);
    end
    for (int k = 0; k < SWEEP_COUNT; k++) begin
      expect_leg($sformatf("pending frame, verdict good %0d, %0d cycles after the read", k % 2 == 0,
                           swept_vd[k] - swept[k].is_c - 1), swept[k], 1,
                 k % 2 == 1 || swept_vd[k] > swept[k].is_c + 1, swept_frame[k], k % 2 == 1);
    end
    expect_banks(batch_first, batch_last);
    run_batch();
    if (n_leg_reuse - reuse < 2) $fatal(1, "tb_trg: no read of an entry whose tag was reused");
  endtask

  // --------------------------------------------------------------------------
  // Directed: the leg feed's stale state at the edges of the leg read cycle
  // --------------------------------------------------------------------------
  // The leg read of message m is made in cycle m.is_c + 1. Stale rises one
  // cycle before, in and after that cycle, falls in it and after it, and the
  // pending leg frame's verdict turns bad one cycle before, in and after it,
  // with stale rising in the next cycle as the arbiter raises it.
  task automatic test_leg_stale();
    localparam SLOT = 60;
    localparam EDGES = 3;
    msg_t rise[EDGES];
    msg_t fall[2];
    msg_t bad[EDGES];
    int bad_frame[EDGES];
    int base;
    int q;
    int blocked;
    if (UT_SPREAD == 0) return;
    blocked = n_leg_stale_block;
    open_directed(9 * SLOT + 80);
    base = batch_first + 20;

    // stale rising from q - 1, q and q + 1, held past the way's evaluation
    for (int k = 0; k < EDGES; k++) begin
      rise[k] = leg_reader(base);
      q = rise[k].is_c + 1;
      leg_entry(q - 2, LEG_INSTR, -1);
      for (int c = q - 1 + k; c < q + 12; c++) s_leg_stale[c] = 1'b1;
      base += SLOT;
    end

    // a CLEAR taking effect in the read cycle and in the cycle after it
    for (int k = 0; k < 2; k++) begin
      fall[k] = leg_reader(base);
      q = fall[k].is_c + 1;
      leg_entry(q - 2, LEG_INSTR, -1);
      for (int c = q - 12; c < q + k; c++) s_leg_stale[c] = 1'b1;
      base += SLOT;
    end

    // the entry's frame turns bad in q - 1, q and q + 1
    for (int k = 0; k < EDGES; k++) begin
      bad_frame[k] = leg_start(2 * OTHER + k % 2, base, 1);
      bad[k] = leg_reader(base + 12);
      q = bad[k].is_c + 1;
      leg_entry(q - 2, LEG_INSTR, bad_frame[k]);
      leg_verdict(bad_frame[k], q - 1 + k, 1'b0);
      for (int c = q + k; c < q + 14; c++) s_leg_stale[c] = 1'b1;
      base += SLOT;
    end
    if (last_me_c > batch_last - 30) $fatal(1, "tb_trg: leg stale test overflows its window");

    foreach (msgs[i]) evaluate(msgs[i]);
    expect_leg("leg stale from the cycle before the read", rise[0], 0, 0, -1, 0);
    expect_leg("leg stale from the read cycle", rise[1], 0, 0, -1, 0);
    expect_leg("leg stale from the cycle after the read", rise[2], 1, 0, -1, 0);
    expect_leg("leg stale cleared in the read cycle", fall[0], 1, 0, -1, 0);
    expect_leg("leg stale cleared after the read cycle", fall[1], 0, 0, -1, 0);
    expect_leg("leg frame bad before the read cycle", bad[0], 0, 0, -1, 0);
    expect_leg("leg frame bad in the read cycle", bad[1], 1, 1, bad_frame[1], 1);
    expect_leg("leg frame bad after the read cycle", bad[2], 1, 1, bad_frame[2], 1);
    expect_banks(batch_first, batch_last);
    run_batch();
    if (n_leg_stale_block - blocked != 4) begin
      $fatal(1, "tb_trg: leg stale test blocked %0d orders, expected 4", n_leg_stale_block - blocked);
    end
  endtask

  // --------------------------------------------------------------------------
  // Directed: table writes beside traffic
  // --------------------------------------------------------------------------
  // The writes go to instruments that the traffic never names, so the batch's
  // expected orders stay valid. A write whose cycle meets a datapath read must
  // wait in its write state and still land.
  localparam [2:0] CFG_ST_WRITE = 3'd5;
  int n_cfg_write_wait;

  always @(posedge clk) begin
    if (rst_n && dut.u_cfg.cfg_state_q == CFG_ST_WRITE && !dut.u_cfg.cfg_gnt) n_cfg_write_wait++;
  end

  task automatic test_cfg_traffic();
    int writes;
    int instr;
    knob_stale_pct = 0;
    knob_missing_pct = 5;
    knob_bank_flip_pct = 0;
    knob_instr_pick = TEST_INSTRS;
    n_cfg_write_wait = 0;

    // known contents first, because the RAM starts random
    for (int k = 0; k < 8; k++) begin
      for (int way = 0; way < UT_WAYS; way++) arm_write(UT_INSTRS - 1 - k, way, 0, 0, 0, 1, "arm clear");
      pair_write(UT_INSTRS - 1 - k, 0, 0, 0, 1, "pair clear");
    end

    gen_batch(30, 5, -1, -1);
    writes = 0;
    fork
      run_batch();
      begin
        while (now < batch_first + 5) @(posedge clk);
        while (now < batch_last - 40) begin
          instr = UT_INSTRS - 1 - (writes % 8);
          arm_write(instr, writes % UT_WAYS, 1, $urandom_range(0, (1 << ROW_W) - 1), 0, 1,
                    "admin arm write beside traffic");
          writes++;
        end
      end
    join

    for (int k = 0; k < 8; k++) begin
      cfg_check(0, TBL_TRG_ARM, 16'(UT_INSTRS - 1 - k), 0, 1, '0, '0,
                "arm read after writes beside traffic");
    end
    $display("tb_trg: arm writes beside traffic %0d, write cycles refused %0d", writes,
             n_cfg_write_wait);
    if (writes < 10 || n_cfg_write_wait < 1)
      $fatal(1, "tb_trg: no table write waited for the datapath");
  endtask

  // --------------------------------------------------------------------------
  // Directed: leg read offsets from the pins
  // --------------------------------------------------------------------------
  // Pin cycles are placed here as the top level places them. The leg read of
  // a message whose instrument field is received in cycle R is made in
  // R + 6, which is m.is_c + 1 here. The verdict of a frame ending in cycle T
  // is on the bus in T + 4 and the arbiter raises stale in T + 5. A CLEAR
  // whose response is first presented in cycle W lowers stale in W + 1.
  localparam PIN_READ = 6;
  localparam PIN_VERDICT = 4;
  localparam PIN_CLEAR = 1;

  // A reader at c whose leg read comes d cycles after the pin verdict of a
  // bad frame. Stale rises as the arbiter raises it and holds past the read.
  function automatic msg_t read_after_bad(int frame, int c, int d);
    msg_t m;
    int   q;
    int   v;
    m = leg_reader(c);
    q = m.is_c + 1;
    v = q - PIN_READ + PIN_VERDICT - d;
    leg_verdict(frame, v, 1'b0);
    for (int n = v + 1; n < q + 16 || n < v + 4; n++) s_leg_stale[n] = 1'b1;
    return m;
  endfunction

  task automatic test_leg_offsets();
    localparam SLOT = 70;
    localparam FIRST = -10;
    localparam LAST = 2;
    localparam STEPS = LAST - FIRST + 1;
    msg_t own[STEPS];
    msg_t other[STEPS];
    msg_t good[STEPS];
    msg_t cleared[STEPS];
    int own_frame[STEPS];
    int good_frame[STEPS];
    int frame;
    int base;
    int q;
    int d;
    int lp0;
    int lp1;
    if (UT_SPREAD == 0) return;
    lp0 = 2 * OTHER;
    lp1 = 2 * OTHER + 1;
    open_directed(4 * STEPS * SLOT + 80);
    base = batch_first + 20;

    for (int k = 0; k < STEPS; k++) begin
      d = FIRST + k;

      // entry of the bad frame, read at R = T + d
      own_frame[k] = leg_start(lp1, base, 1);
      leg_entry(base + 6, LEG_INSTR, own_frame[k]);
      own[k] = read_after_bad(own_frame[k], base + 24, d);
      base += SLOT;

      // entry of an earlier good frame while the bad frame is the last decoded
      void'(entered_frame(lp0, base, 1'b1));
      frame = leg_start(lp1, base + 8, 1);
      other[k] = read_after_bad(frame, base + 24, d);
      base += SLOT;

      // entry of the last decoded frame, whose verdict is good
      good_frame[k] = leg_start(lp0, base, 1);
      leg_entry(base + 6, LEG_INSTR, good_frame[k]);
      good[k] = leg_reader(base + 24);
      q = good[k].is_c + 1;
      leg_verdict(good_frame[k], q - PIN_READ + PIN_VERDICT - d, 1'b1);
      base += SLOT;

      // stale cleared by a CLEAR answered in W = R - d
      cleared[k] = leg_reader(base + 24);
      q = cleared[k].is_c + 1;
      leg_entry(q - 8, LEG_INSTR, -1);
      for (int c = q - 20; c < q - PIN_READ + PIN_CLEAR - d; c++) s_leg_stale[c] = 1'b1;
      base += SLOT;
    end
    if (last_me_c > batch_last - 30) $fatal(1, "tb_trg: leg offset test overflows its window");

    foreach (msgs[i]) evaluate(msgs[i]);
    for (int k = 0; k < STEPS; k++) begin
      d = FIRST + k;
      expect_leg($sformatf("entry of the bad frame read at R - T = %0d", d), own[k], d <= -2, d <= -2,
                 own_frame[k], 1);
      expect_leg($sformatf("entry of a good frame read at R - T = %0d of a bad frame", d), other[k],
                 d <= -2, 0, -1, 0);
      expect_leg($sformatf("entry of a good pending frame read at R - T = %0d", d), good[k], 1, d <= -3,
                 good_frame[k], 0);
      expect_leg($sformatf("read at R - W = %0d of a CLEAR", d), cleared[k], d >= -5, 0, -1, 0);
    end
    expect_banks(batch_first, batch_last);
    run_batch();
  endtask

  // --------------------------------------------------------------------------
  // Directed: reset in mid-traffic, then an access in the first cycle after it
  // --------------------------------------------------------------------------
  task automatic test_reset();
    int cut;
    bit err;
    bit [CFG_DATA_W-1:0] rdata;
    bit known;
    bit acked;
    int waited;
    knob_stale_pct = 0;
    knob_missing_pct = 5;
    knob_bank_flip_pct = 20;
    gen_batch(20, 5, -1, -1);
    cut = batch_first + (batch_last - batch_first) / 3;
    while (now < cut) @(posedge clk);
    monitor_on = 0;
    rst_n <= 1'b0;
    for (int c = cut + 1; c <= batch_last; c++) s_active[c] = 0;
    repeat (3) begin
      @(negedge clk);
      if (ord_valid_o != 0 || extra_o != 0 || leg_miss_o != 0 || cfg_ack_o || bank_o != 0) begin
        $fatal(1, "tb_trg: outputs active during reset");
      end
    end
    bank_req_now = s_bank_req[cut];
    ref_cfg(0, TBL_TRG_ARM, 16'd3, 0, 1, '0, '0, err, rdata, known);
    @(posedge clk);
    rst_n <= 1'b1;
    cfg_busy <= 1'b1;
    cfg_req_i <= 1'b1;
    cfg_i <= cfg_pack(TRG_UNIT, 0, TBL_TRG_ARM, 16'd3, 4'd0, 1, '0);
    acked  = 0;
    waited = 0;
    while (!acked && waited < HOST_TIMEOUT) begin
      @(negedge clk);
      if (cfg_ack_o) begin
        acked = 1;
        if (cfg_err_o || cfg_rdata_o != rdata)
          $fatal(1, "tb_trg: access after reset answered wrong");
      end
      waited++;
    end
    if (!acked) $fatal(1, "tb_trg: no answer to the access after reset");
    @(posedge clk);
    cfg_req_i <= 1'b0;
    cfg_busy  <= 1'b0;
    idle_cycles(4);
    @(negedge clk);
    if (bank_o !== bank_req_now) $fatal(1, "tb_trg: bank_o after reset %h", bank_o);
    for (int c = batch_first; c <= batch_last; c++) s_active[c] = 0;
    while (now < batch_last + 2) @(posedge clk);
    reset_c = batch_last;
    monitor_on = 1;

    // traffic after the reset is checked in full
    gen_batch(20, 5, -1, -1);
    run_batch();
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    now = 0;
    monitor_on = 0;
    cfg_busy = 0;
    rst_n = 1'b0;
    cfg_req_i = 1'b0;
    cfg_i = '0;
    bank_req_now = '0;
    next_id = 0;
    next_seq = 32'hFFFF_FFF0;
    for (int s = 0; s < UT_STRATS; s++) begin
      row_base[s] = ROW_W'(s * ROWS_PER_STRAT);
      row_count[s] = (ROW_W + 1)'(ROWS_PER_STRAT);
      row_base_i[s*ROW_W+:ROW_W] = row_base[s];
      row_count_i[s*(ROW_W+1)+:ROW_W+1] = row_count[s];
    end
    for (int i = 0; i <= TEST_INSTRS; i++) leg_init[i] = leg_word(small_word(), small_word(), -1);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    monitor_on = 1;

    load_tables();
    test_rules();
    load_early();

    // random traffic
    knob_instr_pick = TEST_INSTRS;
    for (int b = 0; b < 6; b++) begin
      knob_stale_pct = b == 0 ? 0 : 15;
      knob_leg_stale_pct = 20;
      knob_missing_pct = 6;
      knob_age_bad_pct = 5;
      knob_range_bad_pct = 4;
      knob_bank_flip_pct = b < 2 ? 0 : 30;
      gen_batch(40, 5, -1, -1);
      run_batch();
    end

    // long summaries on few instruments: early fields and several ways per strategy
    knob_instr_pick = 3;
    knob_stale_pct = 0;
    knob_bank_flip_pct = 0;
    knob_missing_pct = 12;
    gen_batch(30, 3, T_SUMMARY, -1);
    run_batch();

    test_bank_switch();
    test_verdicts();
    test_settled();
    test_leg_entry();
    test_leg_stale();
    test_leg_offsets();
    test_identifier_reuse();
    test_way_counts();
    test_cfg_traffic();
    test_reset();

    $display("tb_trg: orders %0d extra %0d leg_miss %0d early %0d book_wait %0d late_field %0d",
             n_orders, n_extra, n_leg_miss, n_early, n_book_wait, n_late_field);
    $display("tb_trg: stale_blocked %0d missing_field %0d cfg_ok %0d cfg_err %0d two_live %0d",
             n_stale_block, n_missing, n_cfg_ok, n_cfg_err, n_two_copy_live);
    $display("tb_trg: leg terms evaluated %0d, same-cycle ties %0d", n_leg_used, n_tie);
    $display("tb_trg: stale mid-packet %0d, leg stale blocked %0d (mid-packet %0d)", n_stale_mid,
             n_leg_stale_block, n_leg_stale_mid);
    $display("tb_trg: orders of a frame known bad sent while stale %0d", n_stale_bad_fire);
    $display("tb_trg: verdict known %0d bad %0d pending %0d reuse %0d", n_vd_known, n_vd_bad,
             n_vd_pending, n_vd_reuse);
    $display("tb_trg: leg dependent %0d (leg bad %0d), leg frame good %0d, host entry %0d",
             n_leg_dep, n_leg_dep_bad, n_leg_good, n_leg_host);
    $display("tb_trg: leg read in its write cycle %0d, reused leg tag %0d, bad leg frame sent %0d",
             n_leg_same, n_leg_reuse, n_leg_bad_sent);
    $display("tb_trg: leg entry of a settled frame %0d", n_leg_settled);
    $display("tb_trg: settled frame whose tag a bad frame took %0d, as a leg frame %0d",
             n_settled_retaken, n_leg_settled_retaken);
    if (n_settled_retaken < 5 || (UT_SPREAD != 0 && n_leg_settled_retaken < 2)) begin
      $fatal(1, "tb_trg: a settled frame scenario was not exercised");
    end
    if (n_stale_mid < 3 || n_vd_known < 20 || n_vd_bad < 5 || n_vd_pending < 20 ||
        n_stale_bad_fire < 3) begin
      $fatal(1, "tb_trg: a stale or verdict scenario was not exercised");
    end
    if (UT_SPREAD != 0 && (n_leg_stale_mid < 3 || n_leg_dep < 10 || n_leg_dep_bad < 2 ||
                           n_leg_good < 2 || n_leg_host < 2 || n_leg_same < 1 || n_leg_settled < 5 ||
                           n_leg_bad_sent < 1)) begin
      $fatal(1, "tb_trg: a leg scenario was not exercised");
    end
    if (n_tie < 3) $fatal(1, "tb_trg: no same-cycle tie between ways of a strategy");
    $display("tb_trg: cycles of a strategy with several extra ways %0d, several leg misses %0d",
             n_extra_multi, n_leg_miss_multi);
    if (n_extra_multi < 2 || n_leg_miss_multi < 2) begin
      $fatal(1, "tb_trg: no cycle counted several ways of one strategy");
    end
    if (UT_SPREAD != 0 && n_leg_used < 20) $fatal(1, "tb_trg: no leg term was evaluated");
    if (n_orders < 100 || n_extra < 5 || n_leg_miss < 5 || n_early < 5 || n_book_wait < 5 ||
        n_late_field < 5 || n_stale_block < 5 || n_missing < 5 || n_cfg_err < 10) begin
      $fatal(1, "tb_trg: a scenario was not exercised");
    end
    $display("PASS tb_trg");
    $finish;
  end

endmodule
