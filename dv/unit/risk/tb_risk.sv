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
  localparam int O = UT_ORDER_PORTS;
  localparam int LANES_REL = O + 1;
  localparam int RJ_LANES = UT_FEEDS;
  localparam int SHARE = UT_RISK_SLOTS / UT_STRATS;
  localparam int TXB_DEPTH = 2;
  localparam int TXB_SPACING = 19;
  localparam int QUEUE_CREDITS = 4;
  localparam longint ONE_ORDER = 65536;
  localparam int WATCHDOG = 400000;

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
  logic [UT_PORTS-1:0] vd_valid;
  logic [UT_PORTS*VD_W-1:0] vd;
  logic [UT_STRATS-1:0] sq_credit;
  logic [LANES_REL-1:0] rel_valid;
  logic [LANES_REL*REL_W-1:0] rel;
  logic rel_ready;
  logic cfg_req;
  logic [CFG_W-1:0] cfg;
  logic cfg_ack;
  logic cfg_err;
  logic [CFG_DATA_W-1:0] cfg_rdata;
  logic [UT_STRATS-1:0] pass_valid;
  logic [UT_STRATS*ORD_W-1:0] pass;
  logic [UT_STRATS*RJ_LANES-1:0] rj_valid;
  logic [UT_STRATS*RJ_LANES*RJ_W-1:0] rj;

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
      .vd_valid_i    (vd_valid),
      .vd_i          (vd),
      .sq_credit_i   (sq_credit),
      .rel_valid_i   (rel_valid),
      .rel_i         (rel),
      .rel_ready_o   (rel_ready),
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
  // Every order is decided two cycles after it enters and reported in the
  // third. A release or host operation entering beside an order is applied
  // right after that order, and sees its result.
  typedef struct {
    bit valid;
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
  int m_credit[UT_STRATS];

  bit m_wait_valid[UT_STRATS];
  logic [ORD_W-1:0] m_wait[UT_STRATS];
  int m_txb_slot[UT_STRATS][O][$];
  longint m_txb_qty[UT_STRATS][O][$];
  int m_txb_ptr[UT_STRATS];

  op_t m_o1[UT_STRATS];
  op_t m_o2[UT_STRATS];
  op_t m_m1[UT_STRATS];
  op_t m_m2[UT_STRATS];
  rj_exp_t m_e1[UT_STRATS];
  rj_exp_t m_e2[UT_STRATS];

  bit m_pass_valid[UT_STRATS];
  logic [ORD_W-1:0] m_pass[UT_STRATS];
  rj_exp_t m_rj[UT_STRATS];
  rj_exp_t m_rj_early[UT_STRATS];
  bit m_rel_ready;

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
  int pair_count;
  int early_count;
  int wait_count;
  int sched_taken_count;
  int cycle;

  // scheduler stand-in: queue occupancy, credit return and release lane
  int sq_used[UT_STRATS];
  int credit_mode;
  logic [REL_W-1:0] sched_pending[$];
  bit sched_accepted;

  function automatic longint sext32(logic [31:0] value);
    return longint'($signed(value));
  endfunction

  function automatic longint absl(longint value);
    return value < 0 ? -value : value;
  endfunction

  // verdict bus as the gate sees it this cycle
  function automatic logic [ORD_W-1:0] snoop(logic [ORD_W-1:0] o);
    logic [ORD_W-1:0] r = o;
    for (int p = 0; p < UT_PORTS; p++) begin
      logic [VD_W-1:0] v = vd[p*VD_W+:VD_W];
      if (!vd_valid[p]) continue;
      if (!o[ORD_VD_KNOWN] && int'(o[ORD_PORT_LSB+:PORT_W]) == p &&
          o[ORD_TAG_LSB+:TAG_W] == v[VD_TAG_LSB+:TAG_W]) begin
        r[ORD_VD_KNOWN] = 1'b1;
        r[ORD_VD_BAD]   = !v[VD_GOOD];
      end
      if (o[ORD_LEG_DEP] && !o[ORD_LEG_KNOWN] && int'(o[ORD_LEG_PORT_LSB+:PORT_W]) == p &&
          o[ORD_LEG_TAG_LSB+:TAG_W] == v[VD_TAG_LSB+:TAG_W]) begin
        r[ORD_LEG_KNOWN] = 1'b1;
        r[ORD_LEG_BAD]   = !v[VD_GOOD];
      end
    end
    return r;
  endfunction

  function automatic bit is_bad(logic [ORD_W-1:0] o);
    return (o[ORD_VD_KNOWN] && o[ORD_VD_BAD]) || (o[ORD_LEG_DEP] && o[ORD_LEG_KNOWN] &&
                                                 o[ORD_LEG_BAD]);
  endfunction

  function automatic logic [RJ_W-1:0] make_rj(int strat, int reason, logic [ORD_W-1:0] o);
    logic [RJ_W-1:0] r;
    r = '0;
    r[RJ_STRAT_LSB+:STRAT_W] = strat[STRAT_W-1:0];
    r[RJ_REASON_LSB+:4] = reason[3:0];
    r[RJ_SEQ_LSB+:SEQ_W] = o[ORD_SEQ_LSB+:SEQ_W];
    r[RJ_QTY_LSB+:QTY_W] = o[ORD_QTY_LSB+:QTY_W];
    r[RJ_PRICE_LSB+:PRICE_W] = o[ORD_PRICE_LSB+:PRICE_W];
    r[RJ_SOF_LSB+:STAMP_W] = o[ORD_SOF_LSB+:STAMP_W];
    return r;
  endfunction

  // checks of one order at its decision, in the order of precedence
  function automatic int order_reason(int s, op_t o, logic [ORD_W-1:0] now);
    longint price = sext32(o.ord[ORD_PRICE_LSB+:32]);
    longint mid = sext32(o.ord[ORD_MID_LSB+:32]);
    longint qty = o.qty;
    longint unsigned notional = longint'(absl(price)) * longint'(qty);
    longint exposure = longint'(m_exposure[s][o.slot]);
    longint position = sext32(m_position[s][o.slot]);
    longint projected = o.side ? position - qty : position + qty;
    if (is_bad(now)) return int'(RJ_FRAME_BAD);
    if (o.kill) return int'(RJ_KILL);
    if (qty == 0 || qty > longint'(max_qty[s*32+:32])) return int'(RJ_MAX_QTY);
    if (notional > max_notional[s*64+:64]) return int'(RJ_NOTIONAL);
    if (absl(price - mid) > longint'(band[s*32+:32])) return int'(RJ_BAND);
    if (exposure + qty > longint'(max_exposure[s*32+:32])) return int'(RJ_EXPOSURE);
    if (absl(projected) > longint'(max_position[s*32+:32])) return int'(RJ_POSITION);
    if (m_level[s] < ONE_ORDER) return int'(RJ_BUCKET);
    if (m_credit[s] == 0) return int'(RJ_QUEUE);
    return 0;
  endfunction

  function automatic op_t order_op(logic [ORD_W-1:0] o, int s);
    op_t x;
    x = '{default: 0};
    x.valid = 1;
    x.ord = o;
    x.slot = int'(o[ORD_RSLOT_LSB+:RSLOT_W]) % SHARE;
    x.qty = longint'(o[ORD_QTY_LSB+:QTY_W]);
    x.side = o[ORD_SIDE];
    x.kill = kill[s];
    return x;
  endfunction

  function automatic op_t release_op(int slot, longint qty);
    op_t x;
    x = '{default: 0};
    x.valid = 1;
    x.op = int'(RS_OP_CANCEL);
    x.slot = slot;
    x.qty = qty;
    return x;
  endfunction

  // last stage of one gate: order verdict, then the maintenance operation
  task automatic model_stage2(int s);
    op_t o = m_o2[s];
    op_t m = m_m2[s];
    bit passed = 0;
    longint unsigned e;
    m_pass_valid[s] = 0;
    m_rj[s].valid = 0;
    m_rj_early[s] = m_e2[s];
    if (o.valid) begin
      logic [ORD_W-1:0] now = snoop(o.ord);
      int reason = order_reason(s, o, now);
      if (reason == 0) begin
        passed = 1;
        m_exposure[s][o.slot] += o.qty;
        m_pass_valid[s] = 1;
        m_pass[s] = now;
        m_pass[s][ORD_RSLOT_LSB+:RSLOT_W] = RSLOT_W'(s * SHARE + o.slot);
        m_credit[s]--;
      end else begin
        m_rj[s].valid = 1;
        m_rj[s].rec = make_rj(s, reason, now);
      end
    end
    if (m.valid) begin
      if (o.valid && m.slot == o.slot) pair_count++;
      e = m_exposure[s][m.slot];
      case (m.op)
        int'(RS_OP_FILL): begin
          m_exposure[s][m.slot] = (e >= m.qty) ? e - m.qty : 0;
          m_position[s][m.slot] = m.side ? m_position[s][m.slot] - m.qty[31:0] :
              m_position[s][m.slot] + m.qty[31:0];
        end
        int'(RS_OP_CANCEL): m_exposure[s][m.slot] = (e >= m.qty) ? e - m.qty : 0;
        int'(RS_OP_SET): begin
          m_exposure[s][m.slot] = m.qty;
          m_position[s][m.slot] = m.pos_arg;
        end
        default: ;
      endcase
      if (m.is_host) begin
        m_done_next = 1;
        m_done_data = {m_position[s][m.slot], m_exposure[s][m.slot][31:0]};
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
    m_credit[s] += sq_credit[s];
    if (m_credit[s] > QUEUE_CREDITS) $fatal(1, "strat %0d: more credits than queue entries", s);
  endtask

  // first stage of one gate: intake, wait register, maintenance lane select
  task automatic model_stage0(int s);
    logic [ORD_W-1:0] cand[$];
    op_t o;
    op_t m;
    rj_exp_t e;
    bit txb_any = 0;
    bit sched_here;
    bit host_here = m_host_in_gate && m_host_gate == s;
    o = '{default: 0};
    m = '{default: 0};
    e = '{default: 0};
    if (m_wait_valid[s]) cand.push_back(snoop(m_wait[s]));
    for (int f = 0; f < UT_FEEDS; f++) begin
      for (int w = 0; w < UT_WAYS; w++) begin
        int lane = f * UT_WAYS + w;
        if (ord_valid[lane] && int'(ord[lane*ORD_W+ORD_STRAT_LSB+:STRAT_W]) == s) begin
          cand.push_back(snoop(ord[lane*ORD_W+:ORD_W]));
        end
      end
    end
    m_wait_valid[s] = 0;
    if (cand.size() > 0) o = order_op(cand.pop_front(), s);
    if (cand.size() > 0) begin
      m_wait_valid[s] = 1;
      m_wait[s] = cand.pop_front();
      wait_count++;
    end
    if (cand.size() > 0) begin
      logic [ORD_W-1:0] third = cand.pop_front();
      e.valid = 1;
      e.rec = make_rj(s, is_bad(third) ? int'(RJ_FRAME_BAD) : int'(RJ_QUEUE), third);
      early_count++;
    end
    if (cand.size() > 0) $fatal(1, "more than one order per feed for strat %0d", s);

    // transmit queues first, in turn, then the host, then the scheduler
    for (int l = 0; l < O; l++) if (m_txb_slot[s][l].size() > 0) txb_any = 1;
    sched_here = rel_valid[O] && int'(rel[O*REL_W+REL_STRAT_LSB+:STRAT_W]) == s;
    if (txb_any) begin
      for (int k = 0; k < O; k++) begin
        int l = (m_txb_ptr[s] + k) % O;
        if (m_txb_slot[s][l].size() > 0) begin
          m = release_op(m_txb_slot[s][l].pop_front(), m_txb_qty[s][l].pop_front());
          m_txb_ptr[s] = (l + 1) % O;
          break;
        end
      end
    end else if (host_here) begin
      m = m_host_op;
      m_host_in_gate = 0;
    end else if (sched_here) begin
      m = release_op(int'(rel[O*REL_W+REL_RSLOT_LSB+:RSLOT_W]) % SHARE,
                     longint'(rel[O*REL_W+REL_QTY_LSB+:QTY_W]));
    end
    if (sched_here) m_rel_ready = !txb_any && !host_here;

    m_o2[s] = m_o1[s];
    m_o2[s].ord = snoop(m_o1[s].ord);
    m_o1[s] = o;
    m_m2[s] = m_m1[s];
    m_m1[s] = m;
    m_e2[s] = m_e1[s];
    m_e1[s] = e;
  endtask

  task automatic model_release_arrivals();
    for (int l = 0; l < O; l++) begin
      if (rel_valid[l]) begin
        int s = int'(rel[l*REL_W+REL_STRAT_LSB+:STRAT_W]);
        if (s < UT_STRATS) begin
          if (m_txb_slot[s][l].size() >= TXB_DEPTH) begin
            $fatal(1, "cycle %0d: transmit release queue overflow, strat %0d lane %0d", cycle, s, l);
          end
          m_txb_slot[s][l].push_back(int'(rel[l*REL_W+REL_RSLOT_LSB+:RSLOT_W]) % SHARE);
          m_txb_qty[s][l].push_back(longint'(rel[l*REL_W+REL_QTY_LSB+:QTY_W]));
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

  task automatic check_reject(int s, int lane, rj_exp_t exp_rj);
    int k = lane * UT_STRATS + s;
    if (exp_rj.valid) begin
      int seq = int'(exp_rj.rec[RJ_SEQ_LSB+:SEQ_W]);
      int reason = int'(exp_rj.rec[RJ_REASON_LSB+:4]);
      if (rj_valid[k] !== 1'b1 || rj[k*RJ_W+:RJ_W] !== exp_rj.rec) begin
        $fatal(1, "cycle %0d strat %0d lane %0d: reject %b %h, expected %h", cycle, s, lane,
               rj_valid[k], rj[k*RJ_W+:RJ_W], exp_rj.rec);
      end
      reason_seen[reason]++;
      if (directed_reason.exists(seq) && directed_reason[seq] != reason) begin
        $fatal(1, "order seq %0d rejected with %0d, expected %0d", seq, reason,
               directed_reason[seq]);
      end
    end else if (rj_valid[k] !== 1'b0) begin
      $fatal(1, "cycle %0d strat %0d lane %0d: unexpected reject %h", cycle, s, lane,
             rj[k*RJ_W+:RJ_W]);
    end
  endtask

  // ==========================================================================
  // Per-cycle compare and model step
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      sched_accepted = 0;
      if (rel_ready !== 1'b0) $fatal(1, "release lane ready in reset");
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
          if (pass[s*ORD_W+:ORD_W] !== m_pass[s]) begin
            $fatal(1, "cycle %0d strat %0d: pass record %h, expected %h", cycle, s,
                   pass[s*ORD_W+:ORD_W], m_pass[s]);
          end
          pass_count++;
          sq_used[s]++;
          if (directed_reason.exists(int'(m_pass[s][ORD_SEQ_LSB+:SEQ_W])) &&
              directed_reason[int'(m_pass[s][ORD_SEQ_LSB+:SEQ_W])] != 0) begin
            $fatal(1, "order seq %0d passed, expected reason %0d", m_pass[s][ORD_SEQ_LSB+:SEQ_W],
                   directed_reason[int'(m_pass[s][ORD_SEQ_LSB+:SEQ_W])]);
          end
        end
        check_reject(s, 0, m_rj[s]);
        if (RJ_LANES > 1) check_reject(s, RJ_LANES - 1, m_rj_early[s]);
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
      m_rel_ready = 1;
      for (int s = 0; s < UT_STRATS; s++) model_stage0(s);
      if (rel_valid[O]) begin
        if (rel_ready !== m_rel_ready) begin
          $fatal(1, "cycle %0d: rel_ready %b, expected %b", cycle, rel_ready, m_rel_ready);
        end
        sched_accepted = m_rel_ready;
        if (m_rel_ready) sched_taken_count++;
      end else begin
        sched_accepted = 0;
      end
      model_release_arrivals();
      model_cfg();
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int unsigned seq_next = 1;

  // orders come with their deciding frame known good unless a test says so
  function automatic logic [ORD_W-1:0] make_ord(int strat, int slot, bit side, int price, int qty,
                                                int mid);
    logic [ORD_W-1:0] o;
    o = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    o[ORD_STRAT_LSB+:STRAT_W] = strat[STRAT_W-1:0];
    o[ORD_SIDE] = side;
    o[ORD_PRICE_LSB+:PRICE_W] = price;
    o[ORD_QTY_LSB+:QTY_W] = qty;
    o[ORD_RSLOT_LSB+:RSLOT_W] = slot[RSLOT_W-1:0];
    o[ORD_MID_LSB+:PRICE_W] = mid;
    o[ORD_SEQ_LSB+:SEQ_W] = seq_next;
    o[ORD_VD_KNOWN] = 1'b1;
    o[ORD_VD_BAD] = 1'b0;
    o[ORD_LEG_DEP] = 1'b0;
    seq_next++;
    return o;
  endfunction

  function automatic logic [ORD_W-1:0] with_frame(logic [ORD_W-1:0] o, int port, int tag,
                                                  bit known, bit bad);
    o[ORD_PORT_LSB+:PORT_W] = port[PORT_W-1:0];
    o[ORD_TAG_LSB+:TAG_W] = tag[TAG_W-1:0];
    o[ORD_VD_KNOWN] = known;
    o[ORD_VD_BAD] = bad;
    return o;
  endfunction

  function automatic logic [ORD_W-1:0] with_leg(logic [ORD_W-1:0] o, int port, int tag,
                                                bit known, bit bad);
    o[ORD_LEG_DEP] = 1'b1;
    o[ORD_LEG_PORT_LSB+:PORT_W] = port[PORT_W-1:0];
    o[ORD_LEG_TAG_LSB+:TAG_W] = tag[TAG_W-1:0];
    o[ORD_LEG_KNOWN] = known;
    o[ORD_LEG_BAD] = bad;
    return o;
  endfunction

  task automatic idle_inputs();
    ord_valid = '0;
    rel_valid[O-1:0] = '0;
    vd_valid = '0;
  endtask

  // scheduler stand-in: credits back and the release lane held until taken
  task automatic drive_sched();
    sq_credit = '0;
    for (int s = 0; s < UT_STRATS; s++) begin
      bit give = (credit_mode == 2) || (credit_mode == 1 && $urandom_range(0, 3) == 0);
      if (sq_used[s] > 0 && give) begin
        sq_credit[s] = 1'b1;
        sq_used[s]--;
      end
    end
    if (sched_accepted) void'(sched_pending.pop_front());
    sched_accepted = 0;
    rel_valid[O] = sched_pending.size() > 0;
    if (sched_pending.size() > 0) rel[O*REL_W+:REL_W] = sched_pending[0];
  endtask

  always @(posedge clk) begin
    #1;
    drive_sched();
  end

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

  function automatic logic [REL_W-1:0] make_rel(int strat, int slot, int qty);
    logic [REL_W-1:0] r;
    r = {$urandom, $urandom};
    r[REL_STRAT_LSB+:STRAT_W] = strat[STRAT_W-1:0];
    r[REL_RSLOT_LSB+:RSLOT_W] = slot[RSLOT_W-1:0];
    r[REL_QTY_LSB+:QTY_W] = qty;
    return r;
  endfunction

  // transmit lanes are valid-only; the scheduler lane is queued and held
  task automatic put_release(int lane, int strat, int slot, int qty);
    if (lane == O) begin
      sched_pending.push_back(make_rel(strat, slot, qty));
      if (sched_pending.size() == 1) begin
        rel_valid[O] = 1'b1;
        rel[O*REL_W+:REL_W] = sched_pending[0];
      end
    end else begin
      rel_valid[lane] = 1'b1;
      rel[lane*REL_W+:REL_W] = make_rel(strat, slot, qty);
    end
  endtask

  task automatic put_verdict(int port, int tag, bit good);
    vd_valid[port] = 1'b1;
    vd[port*VD_W+:VD_W] = '0;
    vd[port*VD_W+VD_GOOD] = good;
    vd[port*VD_W+VD_TAG_LSB+:TAG_W] = tag[TAG_W-1:0];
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

  task automatic open_limits(int s);
    set_limits(s, 1000, 64'hFFFF_FFFF_FFFF, 1000, 32'hFFFF_FFFF, 32'h7FFF_FFFF, 32'h0001_0000,
               400);
  endtask

  task automatic drain(int cycles = 12);
    repeat (cycles) step();
  endtask

  task automatic drain_sched();
    int guard = 0;
    while (sched_pending.size() > 0) begin
      step();
      guard++;
      if (guard > 20000) $fatal(1, "scheduler release lane never drained");
    end
    drain();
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

  // pass record of one strategy in the cycle after this one
  task automatic expect_pass_bits(int s, bit known, bit bad);
    @(posedge clk);
    if (pass_valid[s] !== 1'b1) $fatal(1, "strat %0d: expected a pass", s);
    if (pass[s*ORD_W+ORD_VD_KNOWN] !== known || pass[s*ORD_W+ORD_VD_BAD] !== bad) begin
      $fatal(1, "strat %0d: verdict bits %b%b, expected %b%b", s, pass[s*ORD_W+ORD_VD_KNOWN],
             pass[s*ORD_W+ORD_VD_BAD], known, bad);
    end
    #1;
    idle_inputs();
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

    // kill takes precedence over every limit
    kill[s] = 1'b1;
    put_order(0, 0, make_ord(s, 6, 1'b0, 50, 0, 5000), int'(RJ_KILL));
    step();
    kill[s] = 1'b0;
    drain();
  endtask

  // A scheduler release that names no strategy of this build is taken and
  // dropped. The gate named by its low bits must keep its slot unchanged.
  task automatic test_foreign_release();
    int s = 3;
    if (UT_STRATS >= (1 << STRAT_W)) return;
    host_op(1'b1, 0, s * SHARE + 2, 1'b1, int'(RS_OP_SET), 40, 1'b0, 0);
    drain();
    put_release(O, s + UT_STRATS, 2, 15);
    put_release(O, s + UT_STRATS, 2, 7);
    drain_sched();
    expect_slot(s, 2, 40, 0);
    put_release(O, s, 2, 15);
    drain_sched();
    expect_slot(s, 2, 25, 0);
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
        if (j == gap - 1) put_release(O, s, 7 + SHARE, 100);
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

  // A release on the order's slot enters in every cycle from three before the
  // order to three after it, on each lane. Every order must pass, and the
  // slot ends at the hand-worked sum.
  task automatic test_collide();
    int s = 4;
    int exposure = 0;
    open_limits(s);
    set_limits(s, 1000, 64'hFFFF_FFFF_FFFF, 1000, 1000, 1000, 32'h0001_0000, 400);
    drain(20);
    host_op(1'b1, 0, s * SHARE + 9, 1'b1, int'(RS_OP_SET), 500, 1'b0, 0);
    exposure = 500;
    for (int lane = 0; lane <= O; lane++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        for (int t = -3; t <= 3; t++) begin
          if (t == offset) put_release(lane, s, 9, 60);
          if (t == 0) put_order(0, t + 3, make_ord(s, 9 + SHARE, 1'b0, 10, 50, 10), 0);
          step();
        end
        drain(TXB_SPACING);
        exposure = exposure + 50 - 60;
      end
    end
    drain_sched();
    expect_slot(s, 9, exposure, 0);

    // an order and a release on one slot in every cycle, kept clear of the
    // floor and the limit so that the sum does not depend on the lag
    host_op(1'b1, 0, s * SHARE + 10, 1'b1, int'(RS_OP_SET), 5000, 1'b0, 0);
    max_exposure[s*32+:32] = 10000;
    for (int i = 0; i < 64; i++) begin
      put_order(0, i % UT_WAYS, make_ord(s, 10, 1'b0, 10, 30, 10), 0);
      put_release(O, s, 10, 31);
      if (i % TXB_SPACING == 0) put_release(i % O, s, 10, 1);
      step();
    end
    drain_sched();
    expect_slot(s, 10, 5000 + 64 * 30 - 64 * 31 - 4, 0);
    // host fill in every position around a stream of orders on its slot
    host_op(1'b1, 0, s * SHARE + 11, 1'b1, int'(RS_OP_SET), 0, 1'b0, 0);
    max_exposure[s*32+:32] = 32'hFFFF_FFFF;
    fork
      begin
        for (int i = 0; i < 24; i++) begin
          put_order(0, 0, make_ord(s, 11, 1'b1, 10, 5, 10), 0);
          step();
        end
      end
      begin
        for (int k = 0; k < 3; k++) host_op(1'b0, s, 11, 1'b1, int'(RS_OP_FILL), 2, 1'b0, 0);
      end
    join
    drain();
    expect_slot(s, 11, 24 * 5 - 3 * 2, 3 * 2);
  endtask

  // verdicts in every stage, the leg frame, reason order, kept verdicts
  task automatic test_verdicts();
    int s = 0;
    int port = 1;
    logic [ORD_W-1:0] o;
    open_limits(s);
    drain(20);

    // a bad verdict in the intake cycle, in stage 1 and in stage 2
    for (int when = 0; when < 3; when++) begin
      o = with_frame(make_ord(s, 2, 1'b0, 10, 1, 10), port, 40 + when, 1'b0, 1'b0);
      put_order(0, 1, o, int'(RJ_FRAME_BAD));
      if (when == 0) put_verdict(port, 40 + when, 1'b0);
      step();
      if (when == 1) put_verdict(port, 40 + when, 1'b0);
      step();
      if (when == 2) put_verdict(port, 40 + when, 1'b0);
      step();
      drain(4);
    end
    // a bad verdict in the output cycle comes too late: the order leaves
    // with its verdict bits set and the scheduler drops it
    o = with_frame(make_ord(s, 2, 1'b0, 10, 1, 10), port, 50, 1'b0, 1'b0);
    put_order(0, 1, o, 0);
    repeat (3) step();
    put_verdict(port, 50, 1'b0);
    expect_pass_bits(s, 1'b0, 1'b0);
    // a good verdict in stage 2 is carried out with the order
    o = with_frame(make_ord(s, 2, 1'b0, 10, 1, 10), port, 51, 1'b0, 1'b0);
    put_order(0, 1, o, 0);
    step();
    step();
    put_verdict(port, 51, 1'b1);
    step();
    expect_pass_bits(s, 1'b1, 1'b0);
    // a verdict of another port or tag does not match
    o = with_frame(make_ord(s, 2, 1'b0, 10, 1, 10), port, 52, 1'b0, 1'b0);
    put_order(0, 1, o, 0);
    put_verdict(port + 1, 52, 1'b0);
    put_verdict(port, 53, 1'b0);
    step();
    step();
    step();
    expect_pass_bits(s, 1'b0, 1'b0);
    // a known verdict is kept when the tag comes round again
    o = with_frame(make_ord(s, 2, 1'b0, 10, 1, 10), port, 54, 1'b1, 1'b0);
    put_order(0, 1, o, 0);
    put_verdict(port, 54, 1'b0);
    step();
    put_verdict(port, 54, 1'b0);
    step();
    put_verdict(port, 54, 1'b0);
    step();
    expect_pass_bits(s, 1'b1, 1'b0);
    drain(4);
    // the leg frame: known bad, and bad in stage 1
    o = with_leg(make_ord(s, 2, 1'b0, 10, 1, 10), 2, 7, 1'b1, 1'b1);
    put_order(0, 1, o, int'(RJ_FRAME_BAD));
    step();
    o = with_leg(make_ord(s, 2, 1'b0, 10, 1, 10), 2, 8, 1'b0, 1'b0);
    put_order(0, 1, o, int'(RJ_FRAME_BAD));
    step();
    put_verdict(2, 8, 1'b0);
    step();
    // a leg bit without the leg flag is ignored
    o = make_ord(s, 2, 1'b0, 10, 1, 10);
    o[ORD_LEG_KNOWN] = 1'b1;
    o[ORD_LEG_BAD]   = 1'b1;
    put_order(0, 1, o, 0);
    step();
    drain(4);
    // a bad frame is reported ahead of kill and of every limit
    kill[s] = 1'b1;
    o = with_frame(make_ord(s, 2, 1'b0, 10, 0, 99999), port, 60, 1'b1, 1'b1);
    put_order(0, 1, o, int'(RJ_FRAME_BAD));
    step();
    kill[s] = 1'b0;
    drain();
    // no exposure was taken by any rejected order: five passes of 1
    expect_slot(s, 2, 5, 0);
  endtask

  // queue credits: four passes, then queue full until a credit comes back
  task automatic test_credits();
    int s = 6;
    open_limits(s);
    drain(20);
    credit_mode = 0;
    host_op(1'b1, 0, s * SHARE + 3, 1'b1, int'(RS_OP_SET), 0, 1'b0, 0);
    for (int i = 0; i < 4; i++) begin
      put_order(0, i, make_ord(s, 3, 1'b0, 10, 7, 10), 0);
      step();
    end
    for (int i = 0; i < 3; i++) begin
      put_order(0, i, make_ord(s, 3, 1'b0, 10, 7, 10), int'(RJ_QUEUE));
      step();
    end
    drain();
    // the bucket still holds the orders that queue full did not take
    credit_mode = 2;
    step();
    credit_mode = 0;
    drain(4);
    put_order(0, 0, make_ord(s, 3, 1'b0, 10, 7, 10), 0);
    step();
    put_order(0, 0, make_ord(s, 3, 1'b0, 10, 7, 10), int'(RJ_QUEUE));
    step();
    drain();
    expect_slot(s, 3, 5 * 7, 0);
    // a limit failure is reported ahead of queue full
    put_order(0, 0, make_ord(s, 3, 1'b0, 10, 2000, 10), int'(RJ_MAX_QTY));
    step();
    drain();
    credit_mode = 2;
    drain(10);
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

  // both feeds fire one strategy in one cycle
  task automatic test_two_feeds();
    int s = 7;
    if (UT_FEEDS < 2) return;
    open_limits(s);
    drain(250);
    put_order(0, 3, make_ord(s, 1, 1'b0, 20, 2, 20), 0);
    put_order(1, 4, make_ord(s, 1, 1'b0, 20, 2, 20), 0);
    step();
    drain();
    // a pair every cycle: one waits, and from the second cycle on one is full
    for (int i = 0; i < 6; i++) begin
      put_order(0, i, make_ord(s, 2, 1'b0, 20, 1, 20), 0);
      put_order(1, 7 - i, make_ord(s, 2, 1'b1, 20, 1, 20), i == 0 ? 0 : int'(RJ_QUEUE));
      step();
    end
    drain(30);
    // the third order of a bad frame reports the frame
    put_order(0, 0, make_ord(s, 2, 1'b0, 20, 1, 20), 0);
    put_order(1, 0, make_ord(s, 2, 1'b0, 20, 1, 20), 0);
    step();
    put_order(0, 0, make_ord(s, 2, 1'b0, 20, 1, 20), 0);
    put_order(1, 0, with_frame(make_ord(s, 2, 1'b0, 20, 1, 20), 3, 9, 1'b0, 1'b0),
              int'(RJ_FRAME_BAD));
    put_verdict(3, 9, 1'b0);
    step();
    drain(30);
  endtask

  // random traffic on a few slots near the limits
  task automatic test_random(int cycles, int order_pct, int sched_pct);
    int last_txb[O];
    for (int s = 0; s < UT_STRATS; s++) begin
      set_limits(s, 50 + $urandom_range(0, 50), 64'd20000 + $urandom_range(0, 20000),
                 $urandom_range(5, 40), 200 + $urandom_range(0, 200), 100 + $urandom_range(0, 100),
                 $urandom_range(32'h4000, 32'h18000), $urandom_range(1, 8));
    end
    for (int l = 0; l < O; l++) last_txb[l] = -100;
    credit_mode = 1;
    drain(20);
    for (int i = 0; i < cycles; i++) begin
      for (int f = 0; f < UT_FEEDS; f++) begin
        int used[int];
        for (int w = 0; w < UT_WAYS; w++) begin
          int s = $urandom_range(0, UT_STRATS - 1);
          if ($urandom_range(0, 99) < order_pct && !used.exists(s)) begin
            int price = $urandom_range(0, 400) - 200;
            logic [ORD_W-1:0] o;
            used[s] = 1;
            o = make_ord(s, $urandom_range(0, 3) + SHARE * $urandom_range(0, 3),
                         $urandom_range(0, 1), price, $urandom_range(0, 110),
                         price + $urandom_range(0, 100) - 50);
            if ($urandom_range(0, 3) == 0) begin
              o = with_frame(o, $urandom_range(0, UT_PORTS - 1), $urandom_range(0, 7),
                             $urandom_range(0, 1), $urandom_range(0, 1));
            end
            if ($urandom_range(0, 5) == 0) begin
              o = with_leg(o, $urandom_range(0, UT_PORTS - 1), $urandom_range(0, 7),
                           $urandom_range(0, 1), $urandom_range(0, 1));
            end
            put_order(f, w, o);
          end
        end
      end
      for (int p = 0; p < UT_PORTS; p++) begin
        if ($urandom_range(0, 99) < 10) put_verdict(p, $urandom_range(0, 7), $urandom_range(0, 1));
      end
      for (int l = 0; l < O; l++) begin
        if (i - last_txb[l] >= TXB_SPACING && $urandom_range(0, 99) < 10) begin
          last_txb[l] = i;
          put_release(l, $urandom_range(0, UT_STRATS - 1), $urandom_range(0, 3),
                      $urandom_range(0, 60));
        end
      end
      if ($urandom_range(0, 99) < sched_pct && sched_pending.size() < 8) begin
        put_release(O, $urandom_range(0, UT_STRATS - 1), $urandom_range(0, 3),
                    $urandom_range(0, 60));
      end
      if (i % 97 == 0) kill[$urandom_range(0, UT_STRATS - 1)] ^= 1'b1;
      step();
    end
    kill = '0;
    drain_sched();
    credit_mode = 2;
    drain(40);
  endtask

  task automatic test_random_host(int count);
    credit_mode = 1;
    for (int i = 0; i < count; i++) begin
      int s = $urandom_range(0, UT_STRATS - 1);
      int op = $urandom_range(0, 3);
      bit admin = (op == int'(RS_OP_SET)) || $urandom_range(0, 1);
      fork
        host_op(admin, s, admin ? s * SHARE + $urandom_range(0, 3) : $urandom_range(0, 3), 1'b1,
                op, $urandom_range(0, 80), $urandom_range(0, 1), $urandom_range(0, 100) - 50);
        begin
          repeat ($urandom_range(0, 4)) begin
            put_order(0, 0, make_ord(s, $urandom_range(0, 3), $urandom_range(0, 1), 10,
                                     $urandom_range(1, 30), 10));
            if ($urandom_range(0, 1)) put_release(O, s, $urandom_range(0, 3), $urandom_range(0, 9));
            step();
          end
        end
      join
    end
    drain_sched();
    credit_mode = 2;
    drain();
  endtask

  // Orders on every cycle for every strategy on every feed, releases on every
  // lane (transmit lanes at one per frame, the scheduler lane never idle),
  // credits back at random and host operations in between.
  task automatic test_overload(int cycles);
    int s_rel = 0;
    int early_before = early_count;
    int taken_before = sched_taken_count;
    for (int s = 0; s < UT_STRATS; s++) begin
      set_limits(s, 100, 64'hFFFF_FFFF, 1000, 400, 300, 32'h0000_C000, 4);
    end
    credit_mode = 1;
    drain(20);
    fork
      begin
        for (int i = 0; i < cycles; i++) begin
          // Feed 0 fires strategies 0 to 7 each cycle. In the spread build
          // feed 1 fires the same ones in even cycles and 8 to 15 in odd.
          for (int f = 0; f < UT_FEEDS; f++) begin
            for (int w = 0; w < UT_WAYS; w++) begin
              int s = (f == 0) ? w % UT_STRATS : (w + (i % 2) * UT_WAYS) % UT_STRATS;
              put_order(f, w, make_ord(s, $urandom_range(0, 3), $urandom_range(0, 1), 20,
                                       $urandom_range(1, 20), 20));
            end
          end
          for (int l = 0; l < O; l++) begin
            if ((i + 5 * l) % TXB_SPACING == 0) begin
              put_release(l, $urandom_range(0, UT_STRATS - 1), $urandom_range(0, 3),
                          $urandom_range(1, 20));
            end
          end
          if (sched_pending.size() < 2) begin
            put_release(O, s_rel, $urandom_range(0, 3), $urandom_range(1, 20));
            s_rel = (s_rel + 1) % UT_STRATS;
          end
          if ($urandom_range(0, 99) < 5) begin
            put_verdict($urandom_range(0, UT_PORTS - 1), $urandom_range(0, 255), 1'b0);
          end
          step();
        end
      end
      begin
        for (int k = 0; k < cycles / 100; k++) begin
          host_op(1'b1, 0, $urandom_range(0, UT_STRATS - 1) * SHARE + $urandom_range(0, 3), 1'b1,
                  int'(RS_OP_FILL), $urandom_range(0, 20), $urandom_range(0, 1), 0);
          repeat ($urandom_range(10, 80)) @(posedge clk);
          #1;
        end
      end
    join
    drain_sched();
    credit_mode = 2;
    drain(40);
    if (sched_taken_count - taken_before < cycles / 4) begin
      $fatal(1, "scheduler lane starved: %0d releases taken in %0d cycles",
             sched_taken_count - taken_before, cycles);
    end
    if (UT_FEEDS > 1 && early_count == early_before) $fatal(1, "no third order was rejected");
  endtask

  task automatic model_reset();
    for (int s = 0; s < UT_STRATS; s++) begin
      m_level[s] = 0;
      m_rate_q[s] = 0;
      m_cap_q[s] = 0;
      m_credit[s] = QUEUE_CREDITS;
      sq_used[s] = 0;
      m_wait_valid[s] = 0;
      m_txb_ptr[s] = 0;
      m_o1[s] = '{default: 0};
      m_o2[s] = '{default: 0};
      m_m1[s] = '{default: 0};
      m_m2[s] = '{default: 0};
      m_e1[s] = '{default: 0};
      m_e2[s] = '{default: 0};
      m_pass_valid[s] = 0;
      m_rj[s] = '{default: 0};
      m_rj_early[s] = '{default: 0};
      for (int l = 0; l < O; l++) begin
        m_txb_slot[s][l].delete();
        m_txb_qty[s][l].delete();
      end
      for (int k = 0; k < SHARE; k++) begin
        m_exposure[s][k] = 0;
        m_position[s][k] = 0;
      end
    end
    sched_pending.delete();
    sched_accepted = 0;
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
    credit_mode = 1;
    drain(20);
    for (int i = 0; i < 200; i++) begin
      put_order(0, i % UT_WAYS, make_ord(s, i % 4, i[1], 30, 3, 30));
      if (i % 8 == 0) put_release(O, s, i % 4, 2);
      if (i % 20 == 0) put_release(0, s, i % 4, 1);
      step();
    end
    rst_n = 1'b0;
    model_reset();
    idle_inputs();
    rel_valid = '0;
    repeat (3) step();
    rst_n = 1'b1;
    // slots read as zero and the bucket is empty after reset
    put_order(0, 2, make_ord(s, 3, 1'b0, 30, 3, 30), int'(RJ_BUCKET));
    step();
    drain(2);
    expect_slot(s, 3, 0, 0);
    drain(40);
    // every credit is back after reset
    credit_mode = 0;
    for (int i = 0; i < 4; i++) begin
      put_order(0, 2, make_ord(s, 3, 1'b0, 30, 3, 30), 0);
      step();
      drain(16);
    end
    credit_mode = 2;
    drain();
    expect_slot(s, 3, 12, 0);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    ord_valid = '0;
    rel_valid = '0;
    vd_valid = '0;
    ord = '0;
    rel = '0;
    vd = '0;
    sq_credit = '0;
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
    credit_mode = 2;
    model_reset();

    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    test_reset_limits();
    test_boundaries();
    test_foreign_release();
    test_forwarding();
    test_collide();
    test_verdicts();
    test_credits();
    test_host_rules();
    test_bucket();
    test_two_feeds();
    test_random(4000, 20, 15);
    test_random_host(200);
    test_overload(20000);
    test_random(2000, 40, 60);
    test_reset();

    // every reason must have been seen at least once
    for (int r = int'(RJ_MAX_QTY); r <= int'(RJ_FRAME_BAD); r++) begin
      if (r == int'(RJ_TTL)) continue;
      if (reason_seen[r] == 0) $fatal(1, "reject reason %0d never seen", r);
    end
    if (pair_count == 0) $fatal(1, "no release met an order on its slot in one cycle");
    if (UT_FEEDS > 1 && (wait_count == 0 || early_count == 0)) begin
      $fatal(1, "wait register or third-order reject never used");
    end
    $display("PASS tb_risk passes=%0d rejects=%0d pairs=%0d waits=%0d full=%0d sched=%0d",
             pass_count, reason_seen.sum(), pair_count, wait_count, early_count,
             sched_taken_count);
    $finish;
  end

endmodule
