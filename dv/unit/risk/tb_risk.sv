// ============================================================================
// tb_risk.sv : risk gate unit test
// ============================================================================

module tb_risk;

`include "ut_build.vh"
`include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int LANES_ORD = UT_FEEDS * UT_WAYS;
  localparam int LANES_REL = UT_ORDER_PORTS + 1;
  localparam int SHARE = UT_RISK_SLOTS / UT_STRATS;
  localparam int TXB_DEPTH = 4;
  localparam int SCHED_DEPTH = 8;
  localparam int URGENT_LEVEL = 2;
  localparam longint ONE_ORDER = 65536;
  localparam int WATCHDOG = 200000;

  // --------------------------------------------------------------------------
  // Clock, reset and ports
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [LANES_ORD-1:0] ord_valid;
  logic [LANES_ORD*ORD_W-1:0] ord;
  logic [UT_STRATS*32-1:0] max_qty;
  logic [UT_STRATS*64-1:0] max_notional;
  logic [UT_STRATS*32-1:0] band;
  logic [UT_STRATS*32-1:0] max_exposure;
  logic [UT_STRATS*32-1:0] max_position;
  logic [UT_STRATS*32-1:0] bucket_rate;
  logic [UT_STRATS*16-1:0] bucket_depth;
  logic [UT_STRATS-1:0] kill;
  logic [LANES_REL-1:0] rel_valid;
  logic [LANES_REL*REL_W-1:0] rel;
  logic cfg_req;
  logic [CFG_W-1:0] cfg;
  logic cfg_ack;
  logic cfg_err;
  logic [CFG_DATA_W-1:0] cfg_rdata;
  logic [UT_STRATS-1:0] pass_valid;
  logic [UT_STRATS*ORD_W-1:0] pass;
  logic [UT_STRATS-1:0] rj_valid;
  logic [UT_STRATS*RJ_W-1:0] rj;

  ut_risk dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ord_valid_i   (ord_valid),
      .ord_i         (ord),
      .max_qty_i     (max_qty),
      .max_notional_i(max_notional),
      .band_i        (band),
      .max_exposure_i(max_exposure),
      .max_position_i(max_position),
      .bucket_rate_i (bucket_rate),
      .bucket_depth_i(bucket_depth),
      .kill_i        (kill),
      .rel_valid_i   (rel_valid),
      .rel_i         (rel),
      .cfg_req_i     (cfg_req),
      .cfg_i         (cfg),
      .cfg_ack_o     (cfg_ack),
      .cfg_err_o     (cfg_err),
      .cfg_rdata_o   (cfg_rdata),
      .pass_valid_o  (pass_valid),
      .pass_o        (pass),
      .rj_valid_o    (rj_valid),
      .rj_o          (rj)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  typedef struct {
    bit valid;
    bit is_order;
    bit is_host;
    int op;
    int slot;
    logic [ORD_W-1:0] ord;
    longint qty;
    bit side;
    logic [31:0] pos_arg;
    bit kill;
  } op_t;

  typedef struct {
    bit valid;
    logic [RJ_W-1:0] rec;
  } rj_exp_t;

  longint unsigned m_exposure[UT_STRATS][SHARE];
  logic [31:0] m_position[UT_STRATS][SHARE];
  longint m_level[UT_STRATS];
  longint m_rate_q[UT_STRATS];
  longint m_cap_q[UT_STRATS];

  bit m_skid_valid[UT_STRATS];
  logic [ORD_W-1:0] m_skid[UT_STRATS];
  int m_rel_slot[UT_STRATS][LANES_REL][$];
  longint m_rel_qty[UT_STRATS][LANES_REL][$];
  int m_rel_ptr[UT_STRATS];
  int m_rel_start[UT_STRATS][LANES_REL];

  op_t m_s1[UT_STRATS];
  op_t m_s2[UT_STRATS];

  bit m_pass_valid[UT_STRATS];
  logic [ORD_W-1:0] m_pass[UT_STRATS];
  rj_exp_t m_rj[UT_STRATS];
  logic [RJ_W-1:0] m_queue_rj[UT_STRATS][$];

  // host bus
  bit m_cfg_busy;
  bit m_host_pending;
  int m_host_gate;
  op_t m_host_op;
  bit m_host_in_gate;
  bit m_done;
  bit m_done_next;
  logic [63:0] m_done_data;
  bit m_ack;
  bit m_ack_err;
  logic [63:0] m_ack_data;

  // outcome checks from hand-computed expectations, keyed by sequence number
  int directed_reason[int unsigned];
  int reason_seen[16];
  int pass_count;
  int steal_count;
  int skid_count;
  int cycle;

  function automatic longint sext32(logic [31:0] value);
    return longint'($signed(value));
  endfunction

  function automatic longint absl(longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic logic [RJ_W-1:0] make_rj(int strat, int reason, logic [ORD_W-1:0] o);
    logic [RJ_W-1:0] r;
    r = '0;
    r[RJ_STRAT_LSB+:STRAT_W] = strat[STRAT_W-1:0];
    r[RJ_REASON_LSB+:4] = reason[3:0];
    r[RJ_SEQ_LSB+:SEQ_W] = o[ORD_SEQ_LSB+:SEQ_W];
    r[RJ_QTY_LSB+:QTY_W] = o[ORD_QTY_LSB+:QTY_W];
    r[RJ_PRICE_LSB+:PRICE_W] = o[ORD_PRICE_LSB+:PRICE_W];
    return r;
  endfunction

  // limit checks of one order in its last stage, in the order of precedence
  function automatic int order_reason(int s, op_t o);
    longint price = sext32(o.ord[ORD_PRICE_LSB+:32]);
    longint mid = sext32(o.ord[ORD_MID_LSB+:32]);
    longint qty = o.qty;
    longint unsigned notional = longint'(absl(price)) * longint'(qty);
    longint exposure = longint'(m_exposure[s][o.slot]);
    longint position = sext32(m_position[s][o.slot]);
    longint projected = o.side ? position - qty : position + qty;
    if (o.kill) return int'(RJ_KILL);
    if (qty == 0 || qty > longint'(max_qty[s*32+:32])) return int'(RJ_MAX_QTY);
    if (notional > max_notional[s*64+:64]) return int'(RJ_NOTIONAL);
    if (absl(price - mid) > longint'(band[s*32+:32])) return int'(RJ_BAND);
    if (exposure + qty > longint'(max_exposure[s*32+:32])) return int'(RJ_EXPOSURE);
    if (absl(projected) > longint'(max_position[s*32+:32])) return int'(RJ_POSITION);
    if (m_level[s] < ONE_ORDER) return int'(RJ_BUCKET);
    return 0;
  endfunction

  function automatic op_t order_op(logic [ORD_W-1:0] o, int s);
    op_t x;
    x = '{default: 0};
    x.valid = 1;
    x.is_order = 1;
    x.ord = o;
    x.slot = int'(o[ORD_RSLOT_LSB+:RSLOT_W]) % SHARE;
    x.qty = longint'(o[ORD_QTY_LSB+:QTY_W]);
    x.side = o[ORD_SIDE];
    x.kill = kill[s];
    return x;
  endfunction

  // last stage of one gate: verdict, slot update, bucket
  task automatic model_stage2(int s);
    op_t o = m_s2[s];
    bit passed = 0;
    longint unsigned e;
    m_pass_valid[s] = 0;
    m_rj[s].valid = 0;
    if (o.valid) begin
      e = m_exposure[s][o.slot];
      if (o.is_order) begin
        int reason = order_reason(s, o);
        if (reason == 0) begin
          passed = 1;
          m_exposure[s][o.slot] = e + o.qty;
          m_pass_valid[s] = 1;
          m_pass[s] = o.ord;
          m_pass[s][ORD_RSLOT_LSB+:RSLOT_W] = RSLOT_W'(s * SHARE + o.slot);
        end else begin
          m_rj[s].valid = 1;
          m_rj[s].rec = make_rj(s, reason, o.ord);
        end
      end else begin
        case (o.op)
          int'(RS_OP_FILL): begin
            m_exposure[s][o.slot] = (e >= o.qty) ? e - o.qty : 0;
            m_position[s][o.slot] = o.side ? m_position[s][o.slot] - o.qty[31:0] :
                m_position[s][o.slot] + o.qty[31:0];
          end
          int'(RS_OP_CANCEL): m_exposure[s][o.slot] = (e >= o.qty) ? e - o.qty : 0;
          int'(RS_OP_SET): begin
            m_exposure[s][o.slot] = o.qty;
            m_position[s][o.slot] = o.pos_arg;
          end
          default: ;
        endcase
        if (o.is_host) begin
          m_done_next = 1;
          m_done_data = {m_position[s][o.slot], m_exposure[s][o.slot][31:0]};
        end
      end
    end
    if (passed) begin
      m_level[s] = m_level[s] - ONE_ORDER + m_rate_q[s];
    end else begin
      m_level[s] = m_level[s] + m_rate_q[s];
    end
    if (m_level[s] > m_cap_q[s]) m_level[s] = m_cap_q[s];
    m_rate_q[s] = longint'(bucket_rate[s*32+:32]);
    m_cap_q[s]  = longint'(bucket_depth[s*16+:16]) * ONE_ORDER;
  endtask

  // first stage of one gate: intake, skid, release queues, host
  task automatic model_stage0(int s);
    logic [ORD_W-1:0] cand[$];
    bit urgent = 0;
    bit pending = 0;
    bit order_in;
    op_t o;
    o = '{default: 0};
    if (m_skid_valid[s]) cand.push_back(m_skid[s]);
    for (int f = 0; f < UT_FEEDS; f++) begin
      for (int w = 0; w < UT_WAYS; w++) begin
        int lane = f * UT_WAYS + w;
        if (ord_valid[lane] && int'(ord[lane*ORD_W+ORD_STRAT_LSB+:STRAT_W]) == s) begin
          cand.push_back(ord[lane*ORD_W+:ORD_W]);
        end
      end
    end
    for (int l = 0; l < LANES_REL; l++) begin
      m_rel_start[s][l] = m_rel_slot[s][l].size();
      if (m_rel_slot[s][l].size() > 0) pending = 1;
      if (m_rel_slot[s][l].size() >= URGENT_LEVEL) urgent = 1;
    end
    m_skid_valid[s] = 0;
    if (urgent) begin
      steal_count += (cand.size() > 0);
      if (cand.size() > 0) begin
        if (UT_FEEDS > 1) begin
          m_skid_valid[s] = 1;
          m_skid[s] = cand.pop_front();
        end
      end
      while (cand.size() > 0) m_queue_rj[s].push_back(make_rj(s, int'(RJ_QUEUE), cand.pop_front()));
    end else if (cand.size() > 0) begin
      o = order_op(cand.pop_front(), s);
      if (cand.size() > 0) begin
        m_skid_valid[s] = 1;
        m_skid[s] = cand.pop_front();
        skid_count++;
      end
      while (cand.size() > 0) m_queue_rj[s].push_back(make_rj(s, int'(RJ_QUEUE), cand.pop_front()));
    end
    order_in = o.valid;
    if (pending && (urgent || !order_in)) begin
      for (int k = 0; k < LANES_REL; k++) begin
        int l = (m_rel_ptr[s] + k) % LANES_REL;
        if (m_rel_slot[s][l].size() >= (urgent ? URGENT_LEVEL : 1)) begin
          o = '{default: 0};
          o.valid = 1;
          o.op = int'(RS_OP_CANCEL);
          o.slot = m_rel_slot[s][l].pop_front();
          o.qty = m_rel_qty[s][l].pop_front();
          m_rel_ptr[s] = (l + 1) % LANES_REL;
          break;
        end
      end
    end else if (!order_in && !pending && m_host_in_gate && m_host_gate == s) begin
      o = m_host_op;
      m_host_in_gate = 0;
    end
    m_s2[s] = m_s1[s];
    m_s1[s] = o;
  endtask

  task automatic model_release_arrivals();
    for (int l = 0; l < LANES_REL; l++) begin
      if (rel_valid[l]) begin
        int s = int'(rel[l*REL_W+REL_STRAT_LSB+:STRAT_W]);
        int depth = (l == UT_ORDER_PORTS) ? SCHED_DEPTH : TXB_DEPTH;
        if (s < UT_STRATS) begin
          m_rel_slot[s][l].push_back(int'(rel[l*REL_W+REL_RSLOT_LSB+:RSLOT_W]) % SHARE);
          m_rel_qty[s][l].push_back(longint'(rel[l*REL_W+REL_QTY_LSB+:QTY_W]));
          if (m_rel_start[s][l] >= depth) $fatal(1, "release queue overflow in the model: cycle %0d strat %0d lane %0d", cycle, s, l);
        end
      end
    end
  endtask

  // configuration request as the unit sees it this cycle
  task automatic model_cfg();
    bit admin = cfg[CFG_ADMIN];
    int index = int'(cfg[CFG_INDEX_LSB+:16]);
    int strat = int'(cfg[CFG_STRAT_LSB+:STRAT_W]);
    logic [CFG_DATA_W-1:0] data = cfg[CFG_DATA_LSB+:CFG_DATA_W];
    int op = cfg[CFG_WRITE] ? int'(data[RS_OP_LSB+:2]) : int'(RS_OP_READ);
    bit refuse;
    bit ack_now = m_ack;
    bit busy_now = m_cfg_busy;
    m_ack = 0;
    m_ack_err = 0;
    if (m_done) begin
      m_cfg_busy = 0;
      m_ack = 1;
      m_ack_data = m_done_data;
    end
    m_done = m_done_next;
    m_done_next = 0;
    if (!(cfg_req && cfg[CFG_UNIT_LSB+:5] == CFG_UNIT_RISK && !busy_now && !ack_now)) return;
    refuse = (cfg[CFG_TABLE_LSB+:4] != TBL_RISK_SLOT) || (admin && index >= UT_RISK_SLOTS) ||
        (!admin && strat >= UT_STRATS) || (!admin && op == int'(RS_OP_SET));
    if (refuse) begin
      m_ack = 1;
      m_ack_err = 1;
      m_ack_data = '0;
      return;
    end
    m_cfg_busy = 1;
    m_host_pending = 1;
  endtask

  // the gate sees the request from the cycle after the unit takes it
  task automatic model_host_arm();
    bit admin = cfg[CFG_ADMIN];
    int index = int'(cfg[CFG_INDEX_LSB+:16]);
    logic [CFG_DATA_W-1:0] data = cfg[CFG_DATA_LSB+:CFG_DATA_W];
    if (!m_host_pending) return;
    m_host_pending = 0;
    m_host_in_gate = 1;
    m_host_gate = admin ? index / SHARE : int'(cfg[CFG_STRAT_LSB+:STRAT_W]);
    m_host_op = '{default: 0};
    m_host_op.valid = 1;
    m_host_op.is_host = 1;
    m_host_op.op = cfg[CFG_WRITE] ? int'(data[RS_OP_LSB+:2]) : int'(RS_OP_READ);
    m_host_op.slot = index % SHARE;
    m_host_op.qty = longint'(data[RS_QTY_LSB+:QTY_W]);
    m_host_op.side = data[RS_SIDE];
    m_host_op.pos_arg = data[RS_POS_LSB+:32];
  endtask

  // ==========================================================================
  // Per-cycle compare and model step
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish");

      // outputs of this cycle against the model
      for (int s = 0; s < UT_STRATS; s++) begin
        if (pass_valid[s] !== m_pass_valid[s]) begin
          $fatal(1, "cycle %0d strat %0d: pass_valid %b, expected %b", cycle, s, pass_valid[s],
                 m_pass_valid[s]);
        end
        if (m_pass_valid[s]) begin
          if (pass[s*ORD_W+:ORD_W] !== m_pass[s]) $fatal(1, "strat %0d: pass record differs", s);
          pass_count++;
          if (directed_reason.exists(int'(m_pass[s][ORD_SEQ_LSB+:SEQ_W])) &&
              directed_reason[int'(m_pass[s][ORD_SEQ_LSB+:SEQ_W])] != 0) begin
            $fatal(1, "order seq %0d passed, expected reason %0d", m_pass[s][ORD_SEQ_LSB+:SEQ_W],
                   directed_reason[int'(m_pass[s][ORD_SEQ_LSB+:SEQ_W])]);
          end
        end
        if (m_rj[s].valid) begin
          int seq;
          int reason;
          seq = int'(m_rj[s].rec[RJ_SEQ_LSB+:SEQ_W]);
          reason = int'(m_rj[s].rec[RJ_REASON_LSB+:4]);
          if (rj_valid[s] !== 1'b1 || rj[s*RJ_W+:RJ_W] !== m_rj[s].rec) begin
            $fatal(1, "cycle %0d strat %0d: reject %h, expected %h", cycle, s, rj[s*RJ_W+:RJ_W],
                   m_rj[s].rec);
          end
          reason_seen[reason]++;
          if (directed_reason.exists(seq) && directed_reason[seq] != reason) begin
            $fatal(1, "order seq %0d rejected with %0d, expected %0d", seq, reason,
                   directed_reason[seq]);
          end
        end else if (rj_valid[s] === 1'b1) begin
          int found;
          found = -1;
          if (rj[s*RJ_W+RJ_REASON_LSB+:4] != RJ_QUEUE) begin
            $fatal(1, "cycle %0d strat %0d: unexpected reject %h", cycle, s, rj[s*RJ_W+:RJ_W]);
          end
          foreach (m_queue_rj[s][k]) if (m_queue_rj[s][k] == rj[s*RJ_W+:RJ_W] && found < 0) found = k;
          if (found < 0) $fatal(1, "strat %0d: queue reject %h not expected", s, rj[s*RJ_W+:RJ_W]);
          m_queue_rj[s].delete(found);
          reason_seen[RJ_QUEUE]++;
        end else if (rj_valid[s] !== 1'b0) begin
          $fatal(1, "strat %0d: rj_valid unknown", s);
        end
      end
      if (cfg_ack !== m_ack) $fatal(1, "cycle %0d: cfg_ack %b, expected %b", cycle, cfg_ack, m_ack);
      if (m_ack) begin
        if (cfg_err !== m_ack_err) $fatal(1, "cfg_err %b, expected %b", cfg_err, m_ack_err);
        if (cfg_rdata[31:0] !== m_ack_data[31:0] || cfg_rdata[RS_POS_LSB+:32] !== m_ack_data[63:32])
          $fatal(1, "cfg read data %h, expected %h", {cfg_rdata[RS_POS_LSB+:32], cfg_rdata[31:0]},
                 m_ack_data);
      end

      // step the model over this cycle's inputs
      for (int s = 0; s < UT_STRATS; s++) model_stage2(s);
      model_host_arm();
      for (int s = 0; s < UT_STRATS; s++) model_stage0(s);
      model_release_arrivals();
      model_cfg();
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int unsigned seq_next = 1;

  function automatic logic [ORD_W-1:0] make_ord(int strat, int slot, bit side, int price, int qty,
                                                int mid);
    logic [ORD_W-1:0] o;
    o = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    o[ORD_STRAT_LSB+:STRAT_W] = strat[STRAT_W-1:0];
    o[ORD_SIDE] = side;
    o[ORD_PRICE_LSB+:PRICE_W] = price;
    o[ORD_QTY_LSB+:QTY_W] = qty;
    o[ORD_RSLOT_LSB+:RSLOT_W] = slot[RSLOT_W-1:0];
    o[ORD_MID_LSB+:PRICE_W] = mid;
    o[ORD_SEQ_LSB+:SEQ_W] = seq_next;
    seq_next++;
    return o;
  endfunction

  task automatic idle_inputs();
    ord_valid = '0;
    rel_valid = '0;
  endtask

  // one cycle of stimulus, applied away from the clock edge
  task automatic step();
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  task automatic put_order(int feed, int way, logic [ORD_W-1:0] o, int reason = -1);
    int lane = feed * UT_WAYS + way;
    ord_valid[lane] = 1'b1;
    ord[lane*ORD_W+:ORD_W] = o;
    if (reason >= 0) directed_reason[int'(o[ORD_SEQ_LSB+:SEQ_W])] = reason;
  endtask

  task automatic put_release(int lane, int strat, int slot, int qty);
    rel_valid[lane] = 1'b1;
    rel[lane*REL_W+:REL_W] = $urandom;
    rel[lane*REL_W+REL_STRAT_LSB+:STRAT_W] = strat[STRAT_W-1:0];
    rel[lane*REL_W+REL_RSLOT_LSB+:RSLOT_W] = slot[RSLOT_W-1:0];
    rel[lane*REL_W+REL_QTY_LSB+:QTY_W] = qty;
  endtask

  task automatic set_limits(int s, int qty, longint notional, int px_band, int exposure,
                            int position, int rate, int depth);
    max_qty[s*32+:32] = qty;
    max_notional[s*64+:64] = notional;
    band[s*32+:32] = px_band;
    max_exposure[s*32+:32] = exposure;
    max_position[s*32+:32] = position;
    bucket_rate[s*32+:32] = rate;
    bucket_depth[s*16+:16] = depth;
  endtask

  task automatic drain(int cycles = 12);
    repeat (cycles) step();
  endtask

  logic h_err;
  logic [CFG_DATA_W-1:0] h_rdata;

  // configuration request, held until the acknowledge
  task automatic host_op(bit admin, int strat, int index, bit write, int op, int qty, bit side,
                         int pos, int table_id = int'(TBL_RISK_SLOT));
    logic [CFG_DATA_W-1:0] data;
    data = '0;
    data[RS_QTY_LSB+:QTY_W] = qty;
    data[RS_OP_LSB+:2] = op[1:0];
    data[RS_SIDE] = side;
    data[RS_POS_LSB+:32] = pos;
    cfg = '0;
    cfg[CFG_WRITE] = write;
    cfg[CFG_TABLE_LSB+:4] = table_id[3:0];
    cfg[CFG_INDEX_LSB+:16] = index[15:0];
    cfg[CFG_STRAT_LSB+:STRAT_W] = strat[STRAT_W-1:0];
    cfg[CFG_ADMIN] = admin;
    cfg[CFG_UNIT_LSB+:5] = CFG_UNIT_RISK;
    cfg[CFG_DATA_LSB+:CFG_DATA_W] = data;
    cfg_req = 1'b1;
    do @(posedge clk); while (cfg_ack !== 1'b1);
    h_err = cfg_err;
    h_rdata = cfg_rdata;
    #1;
    cfg_req = 1'b0;
  endtask

  // host read of one slot, compared with values worked out by hand
  task automatic expect_slot(int s, int slot, int exposure, int position);
    host_op(1'b1, 0, s * SHARE + slot, 1'b0, int'(RS_OP_READ), 0, 1'b0, 0);
    if (h_rdata[31:0] !== exposure || h_rdata[RS_POS_LSB+:32] !== position) begin
      $fatal(1, "slot %0d.%0d: exposure %0d position %0d, expected %0d %0d", s, slot,
             h_rdata[31:0], $signed(h_rdata[RS_POS_LSB+:32]), exposure, position);
    end
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  task automatic test_reset_limits();
    // every limit is zero out of reset
    put_order(0, 0, make_ord(0, 3, 1'b0, 100, 1, 100), int'(RJ_MAX_QTY));
    put_order(0, 1, make_ord(1, 3, 1'b0, 100, 0, 100), int'(RJ_MAX_QTY));
    step();
    drain();
  endtask

  task automatic test_boundaries();
    int s = 2;
    // quantity 10, notional 1000, band 5, exposure 30, position 25, 5 orders deep
    set_limits(s, 10, 1000, 5, 30, 25, 32'h0004_0000, 5);
    drain(6);
    set_limits(s, 10, 1000, 5, 30, 25, 0, 5);
    drain(4);

    put_order(0, 0, make_ord(s, 0, 1'b0, 100, 0, 100), int'(RJ_MAX_QTY));
    step();
    put_order(0, 0, make_ord(s, 0, 1'b0, 10, 11, 10), int'(RJ_MAX_QTY));
    step();
    put_order(0, 0, make_ord(s, 0, 1'b0, 101, 10, 100), int'(RJ_NOTIONAL));
    step();
    put_order(0, 0, make_ord(s, 0, 1'b1, -101, 10, -100), int'(RJ_NOTIONAL));
    step();
    put_order(0, 0, make_ord(s, 0, 1'b0, 100, 10, 106), int'(RJ_BAND));
    step();
    put_order(0, 0, make_ord(s, 0, 1'b0, -100, 10, -94), int'(RJ_BAND));
    step();
    drain();

    // passes at exactly each limit: exposure 10 then 20
    put_order(0, 0, make_ord(s, 0, 1'b0, -100, 10, -95), 0);
    step();
    put_order(0, 0, make_ord(s, 0, 1'b1, 100, 10, 95), 0);
    step();
    drain();
    expect_slot(s, 0, 20, 0);

    // position 20 long: buy 6 breaks 25, buy 5 fits; sell side is wide open
    host_op(1'b1, 0, s * SHARE + 1, 1'b1, int'(RS_OP_SET), 0, 1'b0, 20);
    put_order(0, 0, make_ord(s, 1, 1'b0, 50, 6, 50), int'(RJ_POSITION));
    step();
    put_order(0, 0, make_ord(s, 1, 1'b0, 50, 5, 50), 0);
    step();
    drain();
    // exposure 21 and short 20: sell 6 breaks position, sell 10 breaks exposure
    host_op(1'b1, 0, s * SHARE + 1, 1'b1, int'(RS_OP_SET), 21, 1'b0, -20);
    put_order(0, 0, make_ord(s, 1, 1'b1, 50, 6, 50), int'(RJ_POSITION));
    step();
    put_order(0, 0, make_ord(s, 1, 1'b1, 50, 10, 50), int'(RJ_EXPOSURE));
    step();
    put_order(0, 0, make_ord(s, 1, 1'b0, 50, 9, 50), 0);
    step();
    drain();
    expect_slot(s, 1, 30, -20);
    // five orders in the bucket, four passed
    put_order(0, 0, make_ord(s, 5, 1'b0, 50, 1, 50), 0);
    step();
    put_order(0, 0, make_ord(s, 5, 1'b0, 50, 1, 50), int'(RJ_BUCKET));
    step();
    drain();

    // kill takes precedence over everything
    kill[s] = 1'b1;
    put_order(0, 0, make_ord(s, 6, 1'b0, 50, 0, 5000), int'(RJ_KILL));
    step();
    kill[s] = 1'b0;
    drain();
  endtask

  // orders, fills and releases on one slot at every spacing
  task automatic test_forwarding();
    int s = 3;
    set_limits(s, 1000, 64'hFFFF_FFFF_FFFF, 1000, 1000, 1000, 32'h0001_0000, 100);
    drain(6);
    host_op(1'b1, 0, s * SHARE + 7, 1'b1, int'(RS_OP_SET), 0, 1'b0, 0);
    // back to back: 400 + 400 pass, then 300 breaks 1000
    put_order(0, 2, make_ord(s, 7, 1'b0, 10, 400, 10), 0);
    step();
    put_order(0, 5, make_ord(s, 7 + SHARE * 3, 1'b0, 10, 400, 10), 0);
    step();
    put_order(0, 1, make_ord(s, 7, 1'b0, 10, 300, 10), int'(RJ_EXPOSURE));
    step();
    put_order(0, 1, make_ord(s, 7, 1'b0, 10, 200, 10), 0);
    step();
    drain();
    expect_slot(s, 7, 1000, 0);

    // a release at distance 1 to 4 before and after an order
    for (int gap = 1; gap <= 4; gap++) begin
      put_release(0, s, 7, 100);
      repeat (gap + 1) step();
      put_order(0, 0, make_ord(s, 7, 1'b0, 10, 100, 10), 0);
      for (int j = 0; j < gap; j++) begin
        if (j == gap - 1) put_release(UT_ORDER_PORTS, s, 7 + SHARE, 100);
        step();
      end
      drain(6);
    end
    expect_slot(s, 7, 600, 0);

    // host fill in the cycle before the order and in the cycle after it
    fork
      host_op(1'b0, s, 7, 1'b1, int'(RS_OP_FILL), 100, 1'b0, 0);
      begin
        step();
        step();
        put_order(0, 0, make_ord(s, 7, 1'b0, 10, 500, 10), 0);
        step();
      end
    join
    drain();
    expect_slot(s, 7, 1000, 100);
    fork
      begin
        put_order(0, 0, make_ord(s, 7, 1'b0, 10, 1, 10), int'(RJ_EXPOSURE));
        step();
      end
      host_op(1'b0, s, 7, 1'b1, int'(RS_OP_FILL), 300, 1'b1, 0);
    join
    drain();
    expect_slot(s, 7, 700, -200);
    host_op(1'b0, s, 7, 1'b1, int'(RS_OP_CANCEL), 900, 1'b0, 0);
    expect_slot(s, 7, 0, -200);
  endtask

  task automatic test_host_rules();
    // strategy may not set, table must exist, admin index must be in range
    host_op(1'b0, 4, 1, 1'b1, int'(RS_OP_SET), 5, 1'b0, 5);
    if (h_err !== 1'b1) $fatal(1, "strategy set was not refused");
    host_op(1'b1, 0, 1, 1'b1, int'(RS_OP_SET), 5, 1'b0, 5, 3);
    if (h_err !== 1'b1) $fatal(1, "unknown table was not refused");
    host_op(1'b1, 0, UT_RISK_SLOTS, 1'b0, int'(RS_OP_READ), 0, 1'b0, 0);
    if (h_err !== 1'b1) $fatal(1, "admin index past the slots was not refused");
    // a strategy index wraps inside its own share
    host_op(1'b1, 0, 4 * SHARE + 2, 1'b1, int'(RS_OP_SET), 77, 1'b0, -3);
    host_op(1'b0, 4, SHARE + 2, 1'b0, int'(RS_OP_READ), 0, 1'b0, 0);
    if (h_err !== 1'b0 || h_rdata[31:0] !== 77 || h_rdata[RS_POS_LSB+:32] !== -3) begin
      $fatal(1, "strategy read of its own slot failed");
    end
    expect_slot(5, 2, 0, 0);
  endtask

  task automatic test_bucket();
    int s = 5;
    // a quarter order a cycle, two deep, against an order every cycle
    set_limits(s, 100, 64'hFFFF_FFFF, 1000, 32'hFFFF_FFFF, 32'h7FFF_FFFF, 32'h0000_4000, 2);
    drain(40);
    for (int i = 0; i < 60; i++) begin
      put_order(0, i % UT_WAYS, make_ord(s, i % 4, i[0], 20, 1, 20));
      step();
    end
    drain();
    set_limits(s, 100, 64'hFFFF_FFFF, 1000, 32'hFFFF_FFFF, 32'h7FFF_FFFF, 0, 0);
    drain(4);
  endtask

  // sustained releases take cycles away from orders
  task automatic test_steal();
    int s = 6;
    set_limits(s, 100, 64'hFFFF_FFFF, 1000, 32'hFFFF_FFFF, 32'h7FFF_FFFF, 32'h0001_0000, 200);
    drain(250);
    for (int i = 0; i < 40; i++) begin
      put_order(0, 0, make_ord(s, i % 8, 1'b0, 20, 3, 20));
      // every release stands for an earlier pass, so at most one in two cycles
      if (i % 2 == 0) put_release(UT_ORDER_PORTS, s, i % 8, 1);
      if (i % 16 == 0) begin
        for (int l = 0; l < UT_ORDER_PORTS; l++) put_release(l, s, i % 8, 1);
      end
      step();
    end
    drain();
  endtask

  // both feeds fire one strategy in one cycle
  task automatic test_two_feeds();
    int s = 7;
    if (UT_FEEDS < 2) return;
    set_limits(s, 100, 64'hFFFF_FFFF, 1000, 32'hFFFF_FFFF, 32'h7FFF_FFFF, 32'h0001_0000, 200);
    drain(250);
    put_order(0, 3, make_ord(s, 1, 1'b0, 20, 2, 20), 0);
    put_order(1, 4, make_ord(s, 1, 1'b0, 20, 2, 20), 0);
    step();
    drain();
    for (int i = 0; i < 6; i++) begin
      put_order(0, i, make_ord(s, 2, 1'b0, 20, 1, 20));
      put_order(1, 7 - i, make_ord(s, 2, 1'b1, 20, 1, 20));
      step();
    end
    drain(30);
  endtask

  // random traffic on a few slots near the limits
  task automatic test_random(int cycles);
    int last_txb[LANES_REL];
    for (int s = 0; s < UT_STRATS; s++) begin
      set_limits(s, 50 + $urandom_range(0, 50), 64'd20000 + $urandom_range(0, 20000),
                 $urandom_range(5, 40), 200 + $urandom_range(0, 200), 100 + $urandom_range(0, 100),
                 $urandom_range(32'h4000, 32'h18000), $urandom_range(1, 8));
    end
    for (int l = 0; l < LANES_REL; l++) last_txb[l] = -100;
    drain(20);
    for (int i = 0; i < cycles; i++) begin
      int used[int];
      for (int f = 0; f < UT_FEEDS; f++) begin
        used.delete();
        for (int w = 0; w < UT_WAYS; w++) begin
          int s = $urandom_range(0, UT_STRATS - 1);
          if ($urandom_range(0, 99) < 20 && !used.exists(s)) begin
            int price = $urandom_range(0, 400) - 200;
            used[s] = 1;
            put_order(f, w, make_ord(s, $urandom_range(0, 3) + SHARE * $urandom_range(0, 3),
                                     $urandom_range(0, 1), price, $urandom_range(0, 110),
                                     price + $urandom_range(0, 100) - 50));
          end
        end
      end
      for (int l = 0; l < UT_ORDER_PORTS; l++) begin
        if (i - last_txb[l] >= 16 && $urandom_range(0, 99) < 10) begin
          last_txb[l] = i;
          put_release(l, $urandom_range(0, UT_STRATS - 1), $urandom_range(0, 3),
                      $urandom_range(0, 60));
        end
      end
      if ($urandom_range(0, 99) < 15) begin
        put_release(UT_ORDER_PORTS, $urandom_range(0, UT_STRATS - 1), $urandom_range(0, 3),
                    $urandom_range(0, 60));
      end
      if (i % 97 == 0) kill[$urandom_range(0, UT_STRATS - 1)] ^= 1'b1;
      step();
    end
    kill = '0;
    drain(40);
  endtask

  task automatic test_random_host(int count);
    for (int i = 0; i < count; i++) begin
      int s = $urandom_range(0, UT_STRATS - 1);
      int op = $urandom_range(0, 3);
      bit admin = (op == int'(RS_OP_SET)) || $urandom_range(0, 1);
      fork
        host_op(admin, s, admin ? s * SHARE + $urandom_range(0, 3) : $urandom_range(0, 3), 1'b1,
                op, $urandom_range(0, 80), $urandom_range(0, 1), $urandom_range(0, 100) - 50);
        begin
          repeat ($urandom_range(0, 3)) begin
            put_order(0, 0, make_ord(s, $urandom_range(0, 3), $urandom_range(0, 1), 10,
                                     $urandom_range(1, 30), 10));
            step();
          end
        end
      join
    end
    drain();
  endtask

  task automatic model_reset();
    for (int s = 0; s < UT_STRATS; s++) begin
      m_level[s] = 0;
      m_rate_q[s] = 0;
      m_cap_q[s] = 0;
      m_skid_valid[s] = 0;
      m_rel_ptr[s] = 0;
      m_s1[s] = '{default: 0};
      m_s2[s] = '{default: 0};
      m_pass_valid[s] = 0;
      m_rj[s] = '{default: 0};
      m_queue_rj[s].delete();
      for (int l = 0; l < LANES_REL; l++) begin
        m_rel_slot[s][l].delete();
        m_rel_qty[s][l].delete();
      end
      for (int k = 0; k < SHARE; k++) begin
        m_exposure[s][k] = 0;
        m_position[s][k] = 0;
      end
    end
    m_cfg_busy = 0;
    m_host_pending = 0;
    m_host_in_gate = 0;
    m_done = 0;
    m_done_next = 0;
    m_ack = 0;
    m_ack_err = 0;
  endtask

  // reset in mid-traffic, then an order in the first cycle after it
  task automatic test_reset();
    int s = 1;
    set_limits(s, 100, 64'hFFFF_FFFF, 1000, 1000, 1000, 32'h0000_8000, 4);
    drain(20);
    for (int i = 0; i < 200; i++) begin
      put_order(0, i % UT_WAYS, make_ord(s, i % 4, i[1], 30, 3, 30));
      if (i % 8 == 0) put_release(UT_ORDER_PORTS, s, i % 4, 2);
      step();
    end
    rst_n = 1'b0;
    model_reset();
    repeat (3) step();
    rst_n = 1'b1;
    // slots read as zero and the bucket is empty after reset
    put_order(0, 2, make_ord(s, 3, 1'b0, 30, 3, 30), int'(RJ_BUCKET));
    step();
    drain(2);
    expect_slot(s, 3, 0, 0);
    drain(40);
    put_order(0, 2, make_ord(s, 3, 1'b0, 30, 3, 30), 0);
    step();
    drain();
    expect_slot(s, 3, 3, 0);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    idle_inputs();
    ord = '0;
    rel = '0;
    cfg_req = 1'b0;
    cfg = '0;
    max_qty = '0;
    max_notional = '0;
    band = '0;
    max_exposure = '0;
    max_position = '0;
    bucket_rate = '0;
    bucket_depth = '0;
    kill = '0;
    for (int s = 0; s < UT_STRATS; s++) begin
      m_level[s] = 0;
      m_rate_q[s] = 0;
      m_cap_q[s] = 0;
      m_skid_valid[s] = 0;
      m_rel_ptr[s] = 0;
      m_s1[s] = '{default: 0};
      m_s2[s] = '{default: 0};
      m_pass_valid[s] = 0;
      m_rj[s] = '{default: 0};
      for (int k = 0; k < SHARE; k++) begin
        m_exposure[s][k] = 0;
        m_position[s][k] = 0;
      end
    end
    m_cfg_busy = 0;
    m_host_pending = 0;
    m_host_in_gate = 0;
    m_done = 0;
    m_done_next = 0;
    m_ack = 0;
    m_ack_err = 0;

    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    test_reset_limits();
    test_boundaries();
    test_forwarding();
    test_host_rules();
    test_bucket();
    test_steal();
    test_two_feeds();
    test_random(4000);
    test_random_host(200);
    test_random(2000);
    test_reset();

    // every reason must have been seen at least once
    for (int r = int'(RJ_MAX_QTY); r <= int'(RJ_QUEUE); r++) begin
      if (reason_seen[r] == 0) $fatal(1, "reject reason %0d never seen", r);
    end
    for (int s = 0; s < UT_STRATS; s++) begin
      if (m_queue_rj[s].size() != 0) $fatal(1, "strat %0d: queue rejects never came out", s);
    end
    if (steal_count == 0) $fatal(1, "no release took a cycle from an order");
    if (UT_FEEDS > 1 && skid_count == 0) $fatal(1, "skid register never used");
    $display("PASS tb_risk passes=%0d rejects=%0d steals=%0d skid=%0d", pass_count,
             reason_seen.sum(), steal_count, skid_count);
    $finish;
  end

endmodule
