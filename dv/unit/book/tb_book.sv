// ============================================================================
// tb_book.sv : ut_book unit testbench
// ============================================================================

// INSTRS above 0 runs the book at a reduced instrument count.
module tb_book #(
    parameter INSTRS = 0
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam FEED = 0;
  localparam BOOK_INSTRS = INSTRS > 0 ? INSTRS : UT_INSTRS;
  localparam IDS = 1 << MSGID_W;
  localparam BOOK_FIELDS = 6;
  localparam MAX_CYCLES = 200000;
  localparam WATCHDOG = MAX_CYCLES - 10;
  localparam HOST_TIMEOUT = 400;
  localparam NO_ANSWER_WAIT = 12;
  localparam HOT_INSTRS = 4;
  localparam WARM_INSTRS = 40;

  localparam int BOOK_UNIT = int'(CFG_UNIT_BOOK) + FEED;
  localparam BOOK_FORCE = BK_W;
  localparam int BOOK_TABLE = int'(TBL_BOOK_ENTRY);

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
  logic cfg_req_i;
  logic [CFG_W-1:0] cfg_i;
  logic cfg_ack_o;
  logic cfg_err_o;
  logic [CFG_DATA_W-1:0] cfg_rdata_o;
  logic br_valid_o;
  logic [BE_W-1:0] br_o;
  logic bm_valid_o;
  logic [BE_W-1:0] bm_o;
  logic leg_rd_valid_i;
  logic [INSTR_W-1:0] leg_rd_instr_i;
  logic [LEG_W-1:0] leg_rd_data_o;
  logic leg_frame_new_o;
  logic [SERIAL_W-1:0] leg_frame_serial_o;
  logic [PORT_W-1:0] leg_frame_port_o;
  logic [TAG_W-1:0] leg_frame_tag_o;
  logic leg_frame_settled_o;
  logic oor_o;
  logic refused_o;

  ut_book #(
      .FEED  (FEED),
      .INSTRS(INSTRS)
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
      .cfg_req_i         (cfg_req_i),
      .cfg_i             (cfg_i),
      .cfg_ack_o         (cfg_ack_o),
      .cfg_err_o         (cfg_err_o),
      .cfg_rdata_o       (cfg_rdata_o),
      .br_valid_o        (br_valid_o),
      .br_o              (br_o),
      .bm_valid_o        (bm_valid_o),
      .bm_o              (bm_o),
      .leg_rd_valid_i    (leg_rd_valid_i),
      .leg_rd_instr_i    (leg_rd_instr_i),
      .leg_rd_data_o     (leg_rd_data_o),
      .leg_frame_new_o   (leg_frame_new_o),
      .leg_frame_serial_o(leg_frame_serial_o),
      .leg_frame_port_o  (leg_frame_port_o),
      .leg_frame_tag_o   (leg_frame_tag_o),
      .leg_frame_settled_o(leg_frame_settled_o),
      .oor_o             (oor_o),
      .refused_o         (refused_o)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // watchdog on the clock itself, in case the stimulus loop stops stepping
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "tb_book: clock watchdog expired");
  end

  // --------------------------------------------------------------------------
  // Message schedule
  // --------------------------------------------------------------------------
  typedef struct {
    int id;
    int instr;
    bit has_is;
    bit in_range;
    int is_cycle;
    logic [SEQ_W-1:0] seq;
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0] tag;
    bit settled;
    bit pkt_first;
    logic [SERIAL_W-1:0] serial;
    logic [BOOK_FIELDS-1:0] mask;
    logic [BOOK_FIELDS*BOOKVAL_W-1:0] value;
    bit merges;
    int merge_cycle;
  } msg_t;

  msg_t msgs[$];

  logic sch_mh_valid[MAX_CYCLES];
  logic [MH_W-1:0] sch_mh[MAX_CYCLES];
  logic sch_is_valid[MAX_CYCLES];
  logic [IS_W-1:0] sch_is[MAX_CYCLES];
  logic [LANES-1:0] sch_fl_valid[MAX_CYCLES];
  logic [LANES*FL_W-1:0] sch_fl[MAX_CYCLES];
  logic sch_me_valid[MAX_CYCLES];
  logic [ME_W-1:0] sch_me[MAX_CYCLES];
  int sch_is_msg[MAX_CYCLES];
  int sch_merge_msg[MAX_CYCLES];
  int sch_mh_msg[MAX_CYCLES];

  int cycle;
  int next_id;
  logic [SEQ_W-1:0] next_seq;
  int last_is_cycle;
  int errors;

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  logic [BK_W-1:0] model[int];
  int known[$];
  int hot[$];

  typedef struct {
    int commit;
    int instr;
    logic [LEG_W-1:0] data;
  } leg_write_t;

  leg_write_t leg_pending[$];
  logic [LEG_W-1:0] leg_model[int];

  // last decoded frame as the book reports it
  logic [SERIAL_W-1:0] frame_serial;
  logic [PORT_W-1:0] frame_port;
  logic [TAG_W-1:0] frame_tag;
  bit frame_settled;
  logic [PORT_W-1:0] gen_port;
  logic [TAG_W-1:0] gen_tag;
  bit gen_settled;
  bit gen_all_first;

  typedef enum int {
    HO_NONE,
    HO_READ,
    HO_WRITE,
    HO_ERROR,
    HO_OTHER_UNIT
  } host_kind_e;

  host_kind_e host_kind;
  localparam HOST_IDLE = 0;
  localparam HOST_WAIT = 1;
  localparam HOST_ACKED = 2;

  int host_state;
  int host_start;
  int host_index;
  logic [BK_W-1:0] host_entry;
  bit host_force;
  bit host_random;  // random accesses enabled
  int host_queue[$];  // instruments to load with forced writes

  // coverage counters
  int count_br;
  int count_bm;
  int count_bm_write;
  int count_oor;
  int count_host_read;
  int count_host_write;
  int count_refused;
  int count_forced_old;
  int count_host_err;
  int count_no_answer;
  int count_leg;
  int count_leg_frame;
  int count_leg_host;
  int count_leg_same;
  int count_frames;
  int count_settled_frames;
  int count_serial_wrap;
  int count_spacing[5];
  int count_bl_after;
  int count_bl_before;
  int count_fwd_host;
  int count_reset_first;
  int last_merge_cycle[int];

  // A message write carries its frame serial, a host write none.
  function automatic void leg_write(int merge_cycle, int instr, logic [BK_W-1:0] entry, bit frame,
                                    logic [SERIAL_W-1:0] serial);
    leg_write_t write;
    write.commit = merge_cycle + 2;
    write.instr  = instr;
    write.data   = '0;
    write.data[LEG_BID+:PRICE_W] = entry[BK_BID_PX+:PRICE_W];
    write.data[LEG_ASK+:PRICE_W] = entry[BK_ASK_PX+:PRICE_W];
    if (frame) begin
      write.data[LEG_FRAME] = 1'b1;
      write.data[LEG_SERIAL_LSB+:SERIAL_W] = serial;
    end
    leg_pending.push_back(write);
  endfunction

  function automatic void fail(string what);
    $display("ERROR cycle %0d: %s", cycle, what);
    errors++;
    if (errors > 10) $fatal(1, "tb_book: too many errors");
  endfunction

  function automatic bit newer(logic [SEQ_W-1:0] stored, logic [SEQ_W-1:0] written);
    logic [SEQ_W-1:0] diff;
    diff = stored - written;
    return !diff[SEQ_W-1] && diff != 0;
  endfunction

  function automatic logic [BE_W-1:0] be_record(int id, logic [BK_W-1:0] entry);
    logic [BE_W-1:0] rec;
    rec = '0;
    rec[BE_ID_LSB+:MSGID_W] = id[MSGID_W-1:0];
    rec[BE_ENTRY_LSB+:BK_W] = entry;
    return rec;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic logic [BK_W-1:0] rand_entry(logic [SEQ_W-1:0] seq);
    logic [BK_W-1:0] entry;
    for (int k = 0; k < BK_W / 32; k++) entry[k*32+:32] = $urandom;
    entry[BK_SEQ+:SEQ_W] = seq;
    return entry;
  endfunction

  function automatic bit is_known(int instr);
    foreach (known[k]) if (known[k] == instr) return 1;
    return 0;
  endfunction

  function automatic bit queued(int instr);
    foreach (host_queue[k]) if (host_queue[k] == instr) return 1;
    return 0;
  endfunction

  function automatic void forget(int instr);
    for (int k = known.size() - 1; k >= 0; k--) if (known[k] == instr) known.delete(k);
    for (int k = hot.size() - 1; k >= 0; k--) if (hot[k] == instr) hot.delete(k);
  endfunction

  function automatic int pick_instr(int hot_percent);
    if (hot.size() > 0 && rand_range(0, 99) < hot_percent) return hot[$urandom%hot.size()];
    return known[$urandom%known.size()];
  endfunction

  // --------------------------------------------------------------------------
  // Schedule building
  // --------------------------------------------------------------------------
  function automatic void clear_schedule(int from);
    for (int c = from; c < MAX_CYCLES; c++) begin
      sch_mh_valid[c]  = 1'b0;
      sch_mh[c]        = '0;
      sch_is_valid[c]  = 1'b0;
      sch_is[c]        = '0;
      sch_fl_valid[c]  = '0;
      sch_fl[c]        = '0;
      sch_me_valid[c]  = 1'b0;
      sch_me[c]        = '0;
      sch_is_msg[c]    = -1;
      sch_merge_msg[c] = -1;
      sch_mh_msg[c]    = -1;
    end
  endfunction

  int reserved[int];

  function automatic bit has_room(int c);
    int used;
    used = $countones(sch_fl_valid[c]);
    if (reserved.exists(c)) used += reserved[c];
    return used < LANES;
  endfunction

  function automatic void reserve(int c);
    if (reserved.exists(c)) reserved[c]++;
    else reserved[c] = 1;
  endfunction

  function automatic void put_field(int c, int id, int index, logic [ROLE_W-1:0] role,
                                    logic [VALUE_W-1:0] value, bit book_last);
    int lane;
    logic [FL_W-1:0] rec;
    lane = -1;
    for (int k = LANES - 1; k >= 0; k--) if (!sch_fl_valid[c][k]) lane = k;
    if (lane < 0) $fatal(1, "tb_book: no free lane at cycle %0d", c);
    rec = '0;
    rec[FL_ID_LSB+:MSGID_W] = id[MSGID_W-1:0];
    rec[FL_IDX_LSB+:FIDX_W] = index[FIDX_W-1:0];
    rec[FL_ROLE_LSB+:ROLE_W] = role;
    rec[FL_VALUE_LSB+:VALUE_W] = value;
    rec[FL_STAMP_LSB+:STAMP_W] = c[STAMP_W-1:0];
    rec[FL_BOOK_LAST] = book_last;
    sch_fl_valid[c][lane] = 1'b1;
    sch_fl[c][lane*FL_W+:FL_W] = rec;
  endfunction

  // Finds a cycle in [lo, hi] with a free lane, starting at a random point,
  // or else the first one after hi.
  function automatic int lane_cycle(int lo, int hi);
    int start;
    int c;
    start = rand_range(lo, hi);
    for (int k = 0; k <= hi - lo; k++) begin
      c = lo + (start - lo + k) % (hi - lo + 1);
      if (has_room(c)) return c;
    end
    c = hi + 1;
    while (!has_room(c)) c++;
    return c;
  endfunction

  // One message from t_start to t_start + span. The instrument completes at
  // offset is_offset (pushed later if another strobe holds that cycle), and
  // book fields complete within [book_lo, book_hi]. A message cut short
  // ends at offset cut with ME_OK low, and nothing after that is delivered.
  // Returns the ME cycle.
  function automatic int add_msg(int t_start, int span, bit has_is, int is_offset, bit in_range,
                                 int instr, logic [BOOK_FIELDS-1:0] mask, int book_lo, int book_hi,
                                 int cut);
    msg_t msg;
    int t_end;
    int field_cycle[BOOK_FIELDS];
    int none_cycle;
    int last_field;
    int book_last_cycle;
    logic [MH_W-1:0] mh;
    logic [IS_W-1:0] is_rec;
    logic [VALUE_W-1:0] value;

    reserved.delete();
    t_end = t_start + span;
    msg.id = next_id;
    next_id = (next_id + 1) % IDS;
    msg.instr = instr;
    msg.in_range = in_range;
    msg.seq = next_seq;
    next_seq = next_seq + 1;
    // a third of the messages start a frame
    msg.pkt_first = gen_all_first || rand_range(0, 2) == 0;
    if (msg.pkt_first) begin
      gen_port = PORT_W'(rand_range(0, UT_FEED_PORTS - 1));
      gen_tag  = TAG_W'($urandom);
      gen_settled = rand_range(0, 1) == 0;
    end
    msg.port = gen_port;
    msg.tag = gen_tag;
    msg.settled = gen_settled;
    msg.serial = '0;
    msg.mask = mask;
    msg.value = '0;
    msg.merges = 0;
    msg.merge_cycle = -1;

    // instrument strobe, one per cycle and in stream order
    msg.is_cycle = t_start + is_offset;
    if (msg.is_cycle <= last_is_cycle) msg.is_cycle = last_is_cycle + 1;
    while (!has_room(msg.is_cycle)) msg.is_cycle++;
    if (has_is) begin
      reserve(msg.is_cycle);
      if (msg.is_cycle > t_end) t_end = msg.is_cycle;
    end

    // book field cycles, the last one carrying FL_BOOK_LAST
    last_field = -1;
    for (int f = 0; f < BOOK_FIELDS; f++) begin
      field_cycle[f] = -1;
      if (mask[f]) begin
        field_cycle[f] = lane_cycle(t_start + book_lo, t_start + book_hi);
        reserve(field_cycle[f]);
        if (field_cycle[f] > t_end) t_end = field_cycle[f];
        if (last_field < 0 || field_cycle[f] >= field_cycle[last_field]) last_field = f;
      end
    end
    none_cycle = -1;
    if (rand_range(0, 3) == 0) begin
      none_cycle = lane_cycle(t_start, t_end);
      if (none_cycle > t_end) none_cycle = -1;
    end

    if (cut >= 0 && t_start + cut < t_end) t_end = t_start + cut;
    msg.has_is = has_is && msg.is_cycle <= t_end;

    // MH at the type byte
    mh = '0;
    mh[MH_ID_LSB+:MSGID_W] = msg.id[MSGID_W-1:0];
    mh[MH_SEQ_LSB+:SEQ_W] = msg.seq;
    mh[MH_PORT_LSB+:PORT_W] = msg.port;
    mh[MH_TAG_LSB+:TAG_W] = msg.tag;
    mh[MH_SETTLED] = msg.settled;
    mh[MH_PKT_FIRST] = msg.pkt_first;
    mh[MH_STAMP_LSB+:STAMP_W] = t_start[STAMP_W-1:0];
    if (sch_mh_valid[t_start]) $fatal(1, "tb_book: two MH in cycle %0d", t_start);
    sch_mh_valid[t_start] = 1'b1;
    sch_mh[t_start] = mh;
    sch_mh_msg[t_start] = msgs.size();

    // instrument strobe and its field lane
    if (msg.has_is) begin
      is_rec = '0;
      is_rec[IS_ID_LSB+:MSGID_W] = msg.id[MSGID_W-1:0];
      is_rec[IS_INSTR_LSB+:INSTR_W] = instr[INSTR_W-1:0];
      is_rec[IS_IN_RANGE] = in_range;
      is_rec[IS_BOOK_LAST] = (mask == 0);
      is_rec[IS_STAMP_LSB+:STAMP_W] = msg.is_cycle[STAMP_W-1:0];
      sch_is_valid[msg.is_cycle] = 1'b1;
      sch_is[msg.is_cycle] = is_rec;
      sch_is_msg[msg.is_cycle] = msgs.size();
      last_is_cycle = msg.is_cycle;
      value = in_range ? VALUE_W'(instr) : VALUE_W'(UT_INSTRS + instr);
      put_field(msg.is_cycle, msg.id, 0, ROLE_INSTR, value, 1'b0);
    end

    // book fields up to the end
    book_last_cycle = -1;
    for (int f = 0; f < BOOK_FIELDS; f++) begin
      if (field_cycle[f] >= 0 && field_cycle[f] <= t_end) begin
        value = {$urandom, $urandom};
        msg.value[f*BOOKVAL_W+:BOOKVAL_W] = value[BOOKVAL_W-1:0];
        put_field(field_cycle[f], msg.id, f + 1, ROLE_BID_PX + f[ROLE_W-1:0], value,
                  f == last_field);
        if (f == last_field) book_last_cycle = field_cycle[f];
      end
    end
    if (none_cycle >= 0 && none_cycle <= t_end)
      put_field(none_cycle, msg.id, 9, ROLE_NONE, {$urandom, $urandom}, 1'b0);

    // ME
    if (sch_me_valid[t_end])
      $fatal(
          1,
          "tb_book: two ME in cycle %0d start %0d span %0d is %0d",
          t_end,
          t_start,
          span,
          msg.is_cycle
      );
    sch_me_valid[t_end] = 1'b1;
    sch_me[t_end][ME_ID_LSB+:MSGID_W] = msg.id[MSGID_W-1:0];
    sch_me[t_end][ME_OK] = (cut < 0);

    // expected merge
    if (msg.has_is && in_range) begin
      if (mask == 0) book_last_cycle = msg.is_cycle;
      if (book_last_cycle >= 0) begin
        msg.merges = 1;
        msg.merge_cycle = (msg.is_cycle + 2 > book_last_cycle + 1) ? msg.is_cycle + 2 :
            book_last_cycle + 1;
        if (sch_merge_msg[msg.merge_cycle] >= 0)
          $fatal(1, "tb_book: stream gives two merges in cycle %0d", msg.merge_cycle);
        sch_merge_msg[msg.merge_cycle] = msgs.size();
        if (mask != 0 && book_last_cycle > msg.is_cycle) count_bl_after++;
        if (mask != 0 && book_last_cycle < msg.is_cycle) count_bl_before++;
      end
    end
    msgs.push_back(msg);
    return t_end;
  endfunction

  // One-message frames with no instrument, one a cycle, to move the frame
  // serial on. Returns the cycle of the last event.
  function automatic int gen_frames(int t, int count);
    gen_all_first = 1;
    for (int k = 0; k < count; k++) void'(add_msg(t + k, 0, 0, 0, 1, 0, '0, 0, 0, -1));
    gen_all_first = 0;
    return t + count - 1;
  endfunction

  // Random traffic. Returns the cycle of the last event.
  function automatic int gen_random(int t, int count, int hot_percent, int max_span, int max_gap);
    int span;
    int t_end;
    int instr;
    bit in_range;
    bit has_is;
    logic [BOOK_FIELDS-1:0] mask;
    int cut;
    for (int m = 0; m < count; m++) begin
      span = rand_range(1, max_span);
      has_is = rand_range(0, 19) != 0;
      in_range = rand_range(0, 11) != 0;
      instr = in_range ? pick_instr(hot_percent) : rand_range(0, UT_INSTRS - 1);
      mask = rand_range(0, 5) == 0 ? '0 : BOOK_FIELDS'($urandom);
      cut = rand_range(0, 15) == 0 ? rand_range(1, span) : -1;
      t_end = add_msg(t, span, has_is, rand_range(0, span), in_range, instr, mask, 0, span, cut);
      t = t_end + (rand_range(0, 2) == 0 ? rand_range(0, max_gap) : 0);
    end
    return t;
  endfunction

  // One instrument, strobes exactly `spacing` cycles apart, book fields
  // before, with or after the strobe, alternating layouts.
  function automatic int gen_spacing(int t, int spacing, int placement, int count);
    int instr;
    int t_end;
    int is_offset;
    int lo;
    int hi;
    logic [BOOK_FIELDS-1:0] mask;
    instr = hot[0];
    for (int m = 0; m < count; m++) begin
      mask = (m % 2 == 0) ? 6'b000111 : 6'b101001;
      case (placement)
        0: begin
          is_offset = spacing;
          lo = 0;
          hi = spacing - 1;
        end
        1: begin
          is_offset = 0;
          lo = 1;
          hi = spacing;
        end
        default: begin
          is_offset = spacing / 2;
          lo = 0;
          hi = spacing;
        end
      endcase
      t_end = add_msg(t, spacing, 1, is_offset, 1, instr, mask, lo, hi, -1);
      t = t_end;
    end
    return t;
  endfunction

  // --------------------------------------------------------------------------
  // Host driver
  // --------------------------------------------------------------------------
  function automatic logic [CFG_W-1:0] cfg_record(int write, int table_id, int index, int admin,
                                                  int unit, logic [CFG_DATA_W-1:0] data);
    logic [CFG_W-1:0] rec;
    rec = '0;
    rec[CFG_WRITE] = write[0];
    rec[CFG_TABLE_LSB+:4] = table_id[3:0];
    rec[CFG_INDEX_LSB+:16] = index[15:0];
    rec[CFG_STRAT_LSB+:STRAT_W] = STRAT_W'($urandom);
    rec[CFG_ADMIN] = admin[0];
    rec[CFG_UNIT_LSB+:5] = unit[4:0];
    rec[CFG_DATA_LSB+:CFG_DATA_W] = data;
    return rec;
  endfunction

  function automatic void host_begin_write(int index, logic [BK_W-1:0] entry, bit force_it);
    logic [CFG_DATA_W-1:0] data;
    data = '0;
    data[BK_W-1:0] = entry;
    data[BOOK_FORCE] = force_it;
    host_kind = HO_WRITE;
    host_index = index;
    host_entry = entry;
    host_force = force_it;
    cfg_i = cfg_record(1, BOOK_TABLE, index, 1, BOOK_UNIT, data);
  endfunction

  function automatic void host_begin_random();
    int choice;
    int fault;
    int index;
    logic [SEQ_W-1:0] seq;
    logic [CFG_DATA_W-1:0] data;
    choice = rand_range(0, 99);
    index  = pick_instr(60);
    data   = '0;
    for (int k = 0; k < CFG_DATA_W / 32; k++) data[k*32+:32] = $urandom;
    if (choice < 30) begin
      host_kind = HO_READ;
      host_index = index;
      cfg_i = cfg_record(0, BOOK_TABLE, index, 1, BOOK_UNIT, data);
    end else if (choice < 75) begin
      seq = model[index][BK_SEQ+:SEQ_W] + SEQ_W'(rand_range(-3, 3));
      host_begin_write(index, rand_entry(seq), rand_range(0, 3) == 0);
    end else if (choice < 92) begin
      host_kind = HO_ERROR;
      fault = rand_range(0, 3);
      case (fault)
        0: cfg_i = cfg_record(rand_range(0, 1), BOOK_TABLE, index, 0, BOOK_UNIT, data);
        1:
        cfg_i = cfg_record(rand_range(0, 1), BOOK_TABLE, rand_range(BOOK_INSTRS, 65535), 1, BOOK_UNIT,
                           data);
        2: cfg_i = cfg_record(rand_range(0, 1), rand_range(1, 15), index, 1, BOOK_UNIT, data);
        default: cfg_i = cfg_record(1, BOOK_TABLE, index, 0, BOOK_UNIT, data);
      endcase
    end else begin
      host_kind = HO_OTHER_UNIT;
      cfg_i = cfg_record(rand_range(0, 1), BOOK_TABLE, index, 1,
                         (BOOK_UNIT + rand_range(1, 31)) % 32, data);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Cycle loop
  // --------------------------------------------------------------------------
  bit leg_rd_pending;
  int leg_rd_instr_q;
  bit in_reset;

  task automatic check_cycle();
    int s;
    int m;
    bit host_merge;
    bit refuse;
    logic [BK_W-1:0] entry;
    logic [BE_W-1:0] expect_rec;
    int is_msg;

    s = cycle - 1;

    if (in_reset) begin
      if (br_valid_o || bm_valid_o || cfg_ack_o || oor_o || refused_o || leg_frame_new_o)
        fail("output active in reset");
      frame_serial = '0;
      frame_port = '0;
      frame_tag = '0;
      frame_settled = 1'b0;
      return;
    end

    // Frame serial. The message takes the serial of its frame when its MH is
    // sampled, and the book reports the last frame a cycle later.
    m = (s >= 0) ? sch_mh_msg[s] : -1;
    if (m >= 0 && msgs[m].pkt_first) begin
      frame_serial++;
      frame_port = msgs[m].port;
      frame_tag = msgs[m].tag;
      frame_settled = msgs[m].settled;
      count_frames++;
      if (UT_SPREAD != 0 && msgs[m].settled) count_settled_frames++;
      if (frame_serial == 0) count_serial_wrap++;
    end
    if (m >= 0) msgs[m].serial = frame_serial;
    if (UT_SPREAD == 0) begin
      if (leg_frame_new_o !== 1'b0 || leg_frame_serial_o !== '0 || leg_frame_port_o !== '0 ||
          leg_frame_tag_o !== '0 || leg_frame_settled_o !== 1'b0)
        fail("leg frame outputs in the quote build");
    end else if (leg_frame_new_o !== (m >= 0 && msgs[m].pkt_first) ||
                 leg_frame_serial_o !== frame_serial || leg_frame_port_o !== frame_port ||
                 leg_frame_tag_o !== frame_tag || leg_frame_settled_o !== frame_settled) begin
      fail($sformatf("leg frame: got %b %0d %0d/%0d settled %b expected %b %0d %0d/%0d settled %b",
                     leg_frame_new_o, leg_frame_serial_o, leg_frame_port_o, leg_frame_tag_o,
                     leg_frame_settled_o, m >= 0 && msgs[m].pkt_first, frame_serial, frame_port,
                     frame_tag, frame_settled));
    end

    // host write that merged in the previous cycle
    host_merge = cfg_ack_o && host_state == HOST_WAIT && host_kind == HO_WRITE;
    m = (s >= 0) ? sch_merge_msg[s] : -1;
    if (host_merge && m >= 0) fail("host write merged in a message merge cycle");

    // message merge
    if (m >= 0) begin
      entry = model[msgs[m].instr];
      for (int f = 0; f < BOOK_FIELDS; f++)
      if (msgs[m].mask[f]) entry[f*BOOKVAL_W+:BOOKVAL_W] = msgs[m].value[f*BOOKVAL_W+:BOOKVAL_W];
      if (msgs[m].mask != 0) begin
        entry[BK_SEQ+:SEQ_W] = msgs[m].seq;
        model[msgs[m].instr] = entry;
        leg_write(s, msgs[m].instr, entry, 1'b1, msgs[m].serial);
        count_bm_write++;
        if (last_merge_cycle.exists(msgs[m].instr) && s - last_merge_cycle[msgs[m].instr] <= 4)
          count_spacing[s-last_merge_cycle[msgs[m].instr]]++;
        last_merge_cycle[msgs[m].instr] = s;
      end
      expect_rec = be_record(msgs[m].id, entry);
      if (!bm_valid_o) fail($sformatf("BM missing for message %0d", m));
      else if (bm_o !== expect_rec)
        fail($sformatf(
             "BM of message %0d instr %0d: got %h expected %h", m, msgs[m].instr, bm_o, expect_rec
             ));
      count_bm++;
    end else if (bm_valid_o) begin
      fail("unexpected BM");
    end

    // host write merge and its sequence check
    if (host_merge) begin
      refuse = !host_force && newer(model[host_index][BK_SEQ+:SEQ_W], host_entry[BK_SEQ+:SEQ_W]);
      if (cfg_err_o !== refuse || refused_o !== refuse)
        fail($sformatf(
             "host write to %0d: err %b refused %b, expected %b",
             host_index,
             cfg_err_o,
             refused_o,
             refuse
             ));
      if (cfg_rdata_o !== '0) fail("read data on a write acknowledge");
      if (!refuse) begin
        if (host_force && newer(model[host_index][BK_SEQ+:SEQ_W], host_entry[BK_SEQ+:SEQ_W]))
          count_forced_old++;
        model[host_index] = host_entry;
        leg_write(s, host_index, host_entry, 1'b0, '0);
        if (last_merge_cycle.exists(host_index) && s - last_merge_cycle[host_index] <= 2)
          count_fwd_host++;
        last_merge_cycle[host_index] = s;
        if (!is_known(host_index)) known.push_back(host_index);
      end else begin
        count_refused++;
      end
      count_host_write++;
    end else if (refused_o) begin
      fail("refused_o without a refused write");
    end

    // entry before the message
    is_msg = (s >= 1) ? sch_is_msg[s-1] : -1;
    if (is_msg >= 0 && msgs[is_msg].in_range) begin
      expect_rec = be_record(msgs[is_msg].id, model[msgs[is_msg].instr]);
      if (!br_valid_o) fail($sformatf("BR missing for message %0d", is_msg));
      else if (br_o !== expect_rec)
        fail($sformatf(
             "BR of message %0d instr %0d: got %h expected %h",
             is_msg,
             msgs[is_msg].instr,
             br_o,
             expect_rec
             ));
      count_br++;
    end else if (br_valid_o) begin
      fail("unexpected BR");
    end

    // out of range
    is_msg = (s >= 0) ? sch_is_msg[s] : -1;
    if (oor_o !== (is_msg >= 0 && !msgs[is_msg].in_range)) fail("oor_o mismatch");
    if (oor_o) count_oor++;

    // host read and refused accesses
    if (cfg_ack_o) begin
      if (host_state != HOST_WAIT) fail("acknowledge with no request");
      else if (host_kind == HO_READ) begin
        if (cfg_err_o || refused_o) fail("host read refused");
        if (cfg_rdata_o !== {{(CFG_DATA_W - BK_W) {1'b0}}, model[host_index]})
          fail($sformatf(
               "host read of %0d: got %h expected %h",
               host_index,
               cfg_rdata_o[BK_W-1:0],
               model[host_index]
               ));
        count_host_read++;
      end else if (host_kind == HO_ERROR) begin
        if (!cfg_err_o || refused_o || cfg_rdata_o !== '0) fail("bad request not refused");
        count_host_err++;
      end else if (host_kind == HO_OTHER_UNIT) begin
        fail("answer to another unit's request");
      end
    end else if (cfg_err_o || cfg_rdata_o !== '0) begin
      fail("cfg_err_o or cfg_rdata_o without acknowledge");
    end

    // Leg mirror. A write that reaches the RAM in the read's own cycle is not
    // seen by that read.
    if (UT_SPREAD != 0 && leg_rd_pending) begin
      foreach (leg_pending[i]) begin
        if (leg_pending[i].commit == s + 1 && leg_pending[i].instr == leg_rd_instr_q &&
            leg_model.exists(leg_rd_instr_q) && leg_pending[i].data != leg_model[leg_rd_instr_q])
          count_leg_same++;
      end
    end
    while (leg_pending.size() > 0 && leg_pending[0].commit <= s) begin
      leg_model[leg_pending[0].instr] = leg_pending[0].data;
      void'(leg_pending.pop_front());
    end
    if (UT_SPREAD == 0) begin
      if (leg_rd_data_o !== '0) fail("leg data in the quote build");
    end else if (leg_rd_pending && leg_model.exists(leg_rd_instr_q)) begin
      if (leg_rd_data_o !== leg_model[leg_rd_instr_q])
        fail($sformatf(
             "leg of %0d: got %h expected %h",
             leg_rd_instr_q,
             leg_rd_data_o,
             leg_model[leg_rd_instr_q]
             ));
      count_leg++;
      if (leg_rd_data_o[LEG_FRAME]) count_leg_frame++;
      else count_leg_host++;
    end
  endtask

  task automatic drive_cycle();
    // message records
    mh_valid_i     = sch_mh_valid[cycle];
    mh_i           = sch_mh[cycle];
    is_valid_i     = sch_is_valid[cycle];
    is_i           = sch_is[cycle];
    fl_valid_i     = sch_fl_valid[cycle];
    fl_i           = sch_fl[cycle];
    me_valid_i     = sch_me_valid[cycle];
    me_i           = sch_me[cycle];

    // leg reads of loaded entries
    leg_rd_valid_i = rand_range(0, 1) == 1 && known.size() > 0;
    leg_rd_instr_i = leg_rd_valid_i ? INSTR_W'(pick_instr(50)) : INSTR_W'($urandom);
    leg_rd_pending = leg_rd_valid_i;
    leg_rd_instr_q = int'(leg_rd_instr_i);

    // host requests
    case (host_state)
      HOST_IDLE: begin
        if (host_queue.size() > 0) begin
          host_begin_write(host_queue.pop_front(), '0, 1'b1);
          host_entry = rand_entry(next_seq - SEQ_W'(rand_range(0, 100)));
          cfg_i[CFG_DATA_LSB+:BK_W] = host_entry;
          cfg_req_i = 1'b1;
          host_state = HOST_WAIT;
          host_start = cycle;
        end else if (host_random && rand_range(0, 3) == 0) begin
          host_begin_random();
          cfg_req_i  = 1'b1;
          host_state = HOST_WAIT;
          host_start = cycle;
        end
      end
      HOST_WAIT: begin
        if (cfg_ack_o) begin
          host_state = HOST_ACKED;
        end else if (host_kind == HO_OTHER_UNIT && cycle - host_start > NO_ANSWER_WAIT) begin
          cfg_req_i  = 1'b0;
          host_state = HOST_IDLE;
          count_no_answer++;
        end else if (cycle - host_start > HOST_TIMEOUT) begin
          fail("host access never acknowledged");
          $fatal(1, "tb_book: hung host access");
        end
      end
      default: begin
        cfg_req_i = 1'b0;
        cfg_i = '0;
        host_state = HOST_IDLE;
      end
    endcase
  endtask

  task automatic step();
    @(negedge clk);
    if (cycle >= WATCHDOG) $fatal(1, "tb_book: watchdog at cycle %0d", cycle);
    check_cycle();
    drive_cycle();
    cycle++;
  endtask

  task automatic run_until(int last);
    while (cycle <= last + 6 || host_state != HOST_IDLE || host_queue.size() > 0) step();
  endtask

  // Asserts reset in the middle of the cycle just driven, holds it, and
  // releases it with a strobe and a host read in the first cycle after.
  task automatic reset_mid_traffic(int hold);
    int asserted;
    asserted = cycle - 1;

    // The write of a merge in the cycle before reset never reaches the RAM.
    if (sch_merge_msg[asserted-1] >= 0 && msgs[sch_merge_msg[asserted-1]].mask != 0)
      forget(msgs[sch_merge_msg[asserted-1]].instr);
    if (host_state == HOST_ACKED && host_kind == HO_WRITE && !refused_o) forget(host_index);
    for (int k = leg_pending.size() - 1; k >= 0; k--)
      if (leg_pending[k].commit > asserted) leg_pending.delete(k);

    rst_n = 1'b0;
    in_reset = 1;
    clear_schedule(cycle);
    mh_valid_i = 1'b0;
    is_valid_i = 1'b0;
    fl_valid_i = '0;
    me_valid_i = 1'b0;
    cfg_req_i = 1'b0;
    cfg_i = '0;
    leg_rd_valid_i = 1'b0;
    host_state = HOST_IDLE;
    host_queue.delete();
    for (int k = 0; k < hold; k++) begin
      @(negedge clk);
      check_cycle();
      cycle++;
    end
    @(negedge clk);
    in_reset = 0;
    rst_n = 1'b1;
    next_id = 0;
    last_is_cycle = cycle - 1;
    count_reset_first++;

    // first cycle after reset
    void'(add_msg(cycle, 1, 1, 0, 1, pick_instr(100), 6'b000011, 0, 1, -1));
    host_kind = HO_READ;
    host_index = pick_instr(50);
    cfg_i = cfg_record(0, BOOK_TABLE, host_index, 1, BOOK_UNIT, '0);
    cfg_req_i = 1'b1;
    host_state = HOST_WAIT;
    host_start = cycle;
    drive_cycle();
    cycle++;
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  int seed;
  int t;
  int instr;

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors = 0;
    cycle = 0;
    next_id = 0;
    next_seq = $urandom;
    last_is_cycle = -1;
    host_state = HOST_IDLE;
    host_random = 0;
    in_reset = 0;
    leg_rd_pending = 0;
    frame_serial = '0;
    frame_port = '0;
    frame_tag = '0;
    frame_settled = 1'b0;
    gen_port = '0;
    gen_tag = '0;
    gen_settled = 1'b0;
    gen_all_first = 0;
    clear_schedule(0);

    rst_n = 1'b0;
    mh_valid_i = 1'b0;
    mh_i = '0;
    is_valid_i = 1'b0;
    is_i = '0;
    fl_valid_i = '0;
    fl_i = '0;
    me_valid_i = 1'b0;
    me_i = '0;
    cfg_req_i = 1'b0;
    cfg_i = '0;
    leg_rd_valid_i = 1'b0;
    leg_rd_instr_i = '0;

    // reset alone
    in_reset = 1;
    repeat (4) begin
      @(negedge clk);
      check_cycle();
      cycle++;
    end
    in_reset = 0;
    rst_n = 1'b1;

    // load the instrument set with forced writes
    hot = '{};
    known = '{};
    host_queue.push_back(0);
    host_queue.push_back(BOOK_INSTRS - 1);
    while (host_queue.size() < 2 + HOT_INSTRS + WARM_INSTRS) begin
      instr = rand_range(1, BOOK_INSTRS - 2);
      if (!queued(instr)) host_queue.push_back(instr);
    end
    for (int k = 0; k < HOT_INSTRS; k++) hot.push_back(host_queue[2+k]);
    run_until(cycle);
    if (known.size() != 2 + HOT_INSTRS + WARM_INSTRS) $fatal(1, "tb_book: load incomplete");

    // one instrument at strobe spacings 1 to 4, book fields before, with
    // and after the strobe
    for (int spacing = 1; spacing <= 4; spacing++) begin
      for (int placement = 0; placement < 3; placement++) begin
        last_is_cycle = cycle;
        t = gen_spacing(cycle + 1, spacing, placement, 12);
        run_until(t);
      end
    end

    // dense random traffic on few instruments
    last_is_cycle = cycle;
    t = gen_random(cycle + 1, 3000, 80, 3, 2);
    run_until(t);

    // random traffic with host accesses interleaved
    host_random = 1;
    last_is_cycle = cycle;
    t = gen_random(cycle + 1, 6000, 60, 8, 4);
    run_until(t);

    // sequence numbers across the 32-bit wrap
    next_seq = 32'hFFFF_FFF0;
    last_is_cycle = cycle;
    t = gen_random(cycle + 1, 1500, 70, 4, 2);
    run_until(t);

    // frame serial across its 16-bit wrap, then traffic that writes the leg
    // mirror with the wrapped serial
    last_is_cycle = cycle;
    t = gen_frames(cycle + 1, (1 << SERIAL_W) - int'(frame_serial) - 200);
    run_until(t);
    last_is_cycle = cycle;
    t = gen_random(cycle + 1, 1500, 70, 4, 2);
    run_until(t);

    // reset in mid-traffic, then more traffic
    for (int r = 0; r < 3; r++) begin
      last_is_cycle = cycle;
      t = gen_random(cycle + 1, 400, 70, 4, 2);
      while (cycle < t - rand_range(20, 200)) step();
      reset_mid_traffic(rand_range(1, 4));
      foreach (model[k]) if (!is_known(k)) host_queue.push_back(k);
      last_is_cycle = cycle;
      t = gen_random(cycle + 1, 800, 60, 6, 3);
      run_until(t);
    end

    host_random = 0;
    run_until(cycle);

    $display("tb_book: BR %0d BM %0d (writes %0d) oor %0d host reads %0d writes %0d refused %0d",
             count_br, count_bm, count_bm_write, count_oor, count_host_read, count_host_write,
             count_refused);
    $display("tb_book: forced over newer %0d errors %0d no-answer %0d leg reads %0d",
             count_forced_old, count_host_err, count_no_answer, count_leg);
    $display("tb_book: merge spacing 1..4: %0d %0d %0d %0d, host after merge %0d", count_spacing[1],
             count_spacing[2], count_spacing[3], count_spacing[4], count_fwd_host);
    $display("tb_book: book-last after strobe %0d, before %0d", count_bl_after, count_bl_before);
    $display("tb_book: leg entries of a frame %0d, of a host write %0d, read in the write cycle %0d",
             count_leg_frame, count_leg_host, count_leg_same);
    $display("tb_book: frames %0d (settled %0d), serial wraps %0d", count_frames,
             count_settled_frames, count_serial_wrap);

    if (count_spacing[1] == 0 || count_spacing[2] == 0 || count_spacing[3] == 0 || count_spacing[4] == 0 ||
        count_refused == 0 || count_forced_old == 0 || count_host_err == 0 || count_no_answer == 0 ||
        count_oor == 0 || count_reset_first != 3 || count_bl_after == 0 || count_bl_before == 0 || count_fwd_host == 0 ||
        count_serial_wrap == 0 ||
        (UT_SPREAD != 0 && (count_leg == 0 || count_leg_frame == 0 || count_leg_host == 0 ||
                            count_leg_same == 0 || count_settled_frames == 0 ||
                            count_settled_frames == count_frames)))
      fail("a case was never exercised");
    if (errors != 0) $fatal(1, "tb_book: %0d errors", errors);
    $display("PASS tb_book cycles %0d", cycle);
    $finish;
  end

endmodule
