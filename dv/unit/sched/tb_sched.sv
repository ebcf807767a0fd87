// ============================================================================
// tb_sched.sv : scheduler unit test
// ============================================================================

module tb_sched;

`include "ut_build.vh"
`include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int N = UT_STRATS;
  localparam int O = UT_ORDER_PORTS;
  localparam int K = UT_SESSIONS;
  localparam int SPP = K / O;
  localparam int QUEUE_DEPTH = 4;
  localparam int FRAME_CREDIT = 4;
  localparam int REACTION_AGE = 12;
  localparam int unsigned ONE_FRAME = 65536;
  localparam int IDLE_CYCLES = 37;  // one maximum order frame and its gap

  // --------------------------------------------------------------------------
  // Clock, reset and ports
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [N-1:0] pass_valid = '0;
  logic [N*ORD_W-1:0] pass = '0;
  logic [N*SESSION_W-1:0] session = '0;
  logic [N*3-1:0] weight = '0;
  logic [N*16-1:0] ttl = '0;
  logic [N*32-1:0] share_rate = '0;
  logic [N*16-1:0] share_depth = '0;
  logic [K*32-1:0] sess_rate = '0;
  logic [K*16-1:0] sess_depth = '0;
  logic [K-1:0] sess_hold = '0;
  logic [N-1:0] kill = '0;
  logic [STAMP_W-1:0] stamp = '0;
  logic [UT_PORTS-1:0] vd_valid = '0;
  logic [UT_PORTS*VD_W-1:0] vd = '0;
  logic [O-1:0] host_req = '0;
  logic [O-1:0] host_on_session = '0;
  logic [O-1:0] host_retx = '0;
  logic [O*SESSION_W-1:0] host_session = '0;
  logic [O-1:0] txb_ready = '0;
  logic [O-1:0] gr_valid;
  logic [O*GR_W-1:0] gr;
  logic [N-1:0] rj_valid;
  logic [N*RJ_W-1:0] rj;
  logic rel_valid;
  logic [REL_W-1:0] rel;
  logic rel_ready = 1'b1;
  logic [N-1:0] sq_credit;
  logic [K-1:0] sess_grant;

  ut_sched dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pass_valid_i     (pass_valid),
      .pass_i           (pass),
      .session_i        (session),
      .weight_i         (weight),
      .ttl_i            (ttl),
      .share_rate_i     (share_rate),
      .share_depth_i    (share_depth),
      .sess_rate_i      (sess_rate),
      .sess_depth_i     (sess_depth),
      .sess_hold_i      (sess_hold),
      .kill_i           (kill),
      .stamp_i          (stamp),
      .vd_valid_i       (vd_valid),
      .vd_i             (vd),
      .host_req_i       (host_req),
      .host_on_session_i(host_on_session),
      .host_retx_i      (host_retx),
      .host_session_i   (host_session),
      .txb_ready_i      (txb_ready),
      .gr_valid_o       (gr_valid),
      .gr_o             (gr),
      .rj_valid_o       (rj_valid),
      .rj_o             (rj),
      .rel_valid_o      (rel_valid),
      .rel_o            (rel),
      .rel_ready_i      (rel_ready),
      .sq_credit_o      (sq_credit),
      .sess_grant_o     (sess_grant)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  typedef struct {
    int unsigned seq;
    logic [ORD_W-1:0] ord;
    int session;
    int sent;
    int bad_cycle;     // first cycle a bad verdict of its frames was on the bus
    int kill_cycle;    // first cycle its strategy's kill was seen while held
    int good_cycle;    // cycle a good verdict of the deciding frame was on the bus
    int age;           // age on entry
    int bad_at_entry;  // 1: deciding frame, 2: leg frame found bad on entry
    int want_reason;   // 0: granted, else the reason the test expects
    bit released;
    bit granted;
  } order_t;

  order_t pend[N][$];
  order_t manual[N][$];

  int errors;
  bit stop_on_error;
  int cycle;
  int unsigned next_seq;
  int credit[N];
  int mode[N];  // 0 manual, 1 saturating, 2 periodic
  int period[N];
  int frame_len[O];
  int block_tx[O];
  int busy[O];
  int rel_ready_pct;
  int tx_ready_pct;

  // results
  int grants[N];
  int host_grants[O];
  int drops[N];
  int reason_count[16];
  int port_log[O][$];  // strategy of each grant, -1 for a host frame
  int last_latency;
  int last_grant_seq;
  int first_cycle[O];
  bit prev_gr_valid[O];
  logic [REL_W-1:0] prev_rel;
  bit prev_rel_wait;
  int grant_cycles[$];  // decision cycles of the grants of the throttle probe

  // isolation probe: cycles in which port 0 could take a frame but its
  // transmit unit was not ready (PCS gaps), and the victim's waits
  bit stalled[int];
  logic [K-1:0] expect_sess_grant;
  bit tx_draw;
  int iso_victim;
  int iso_frame;
  int iso_last_victim;
  int iso_worst;
  int iso_orders;

  // deficit round robin of port 0, visit by visit, in quarters of a frame
  bit drr_on;
  int drr_credit[N];
  int drr_ptr;
  int drr_checked;

  // idle refill: decision cycle of each strategy's last grant, and whether
  // an order of it has been waiting ever since
  int last_grant[N];
  bit backlog[N];

  // A decision counts with the weights of the cycle before it, which ends
  // three edges before the monitor sees the grant, so the monitor keeps the
  // weights of its last two edges.
  logic [N*3-1:0] weight_last;
  logic [N*3-1:0] weight_prior;

  function automatic int quantum_of(int s);
    int w = int'(weight_prior[s*3+:3]);
    return (w == 0) ? 1 : (w > 4) ? 4 : w;
  endfunction

  function automatic int drr_pick(int decided);
    bit req[N];
    bit member[N];
    bit any = 0;
    for (int s = 0; s < N; s++) begin
      req[s] = 0;
      member[s] = (int'(session[s*SESSION_W+:SESSION_W]) / SPP == 0);
      for (int i = pend[s].size() - 1; i >= 0; i--) begin
        if (!pend[s][i].granted && !pend[s][i].released && pend[s][i].sent <= decided) begin
          req[s] = (pend[s][i].session / SPP == 0);
        end
      end
      any |= req[s];
    end
    if (!any) begin
      return -1;
    end
    for (int s = 0; s < N; s++) begin
      if (!backlog[s] && decided - last_grant[s] >= IDLE_CYCLES) drr_credit[s] = FRAME_CREDIT;
    end
    for (int visit = 0; visit < 8 * N; visit++) begin
      int s;
      s = drr_ptr;
      drr_ptr = (drr_ptr + 1) % N;
      if (member[s] || req[s]) begin
        drr_credit[s] += quantum_of(s);
        if (req[s] && drr_credit[s] >= FRAME_CREDIT) begin
          drr_credit[s] -= FRAME_CREDIT;
          return s;
        end
        if (!req[s] && drr_credit[s] > FRAME_CREDIT) drr_credit[s] = FRAME_CREDIT;
      end
    end
    return -1;
  endfunction

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
    if (stop_on_error) begin
      $display("FAIL tb_sched: stopped at the first error");
      $finish;
    end
  endtask

  function automatic int age_at(logic [ORD_W-1:0] o, int unsigned st);
    return int'(16'(st - o[ORD_STAMP_LSB+:STAMP_W]));
  endfunction

  function automatic int ttl_of(int s);
    return int'(ttl[s*16+:16]);
  endfunction

  // ==========================================================================
  // Orders
  // ==========================================================================
  function automatic order_t make_order(int s);
    order_t r;
    logic [ORD_W-1:0] o;
    o = '0;
    for (int w = 0; w < ORD_W; w += 32) o[w+:32] = $urandom();
    o[ORD_STRAT_LSB+:STRAT_W] = STRAT_W'(s);
    o[ORD_SEQ_LSB+:SEQ_W] = next_seq;
    o[ORD_PORT_LSB+:PORT_W] = PORT_W'(next_seq % UT_PORTS);
    o[ORD_TAG_LSB+:TAG_W] = TAG_W'(next_seq / UT_PORTS);
    o[ORD_LEG_PORT_LSB+:PORT_W] = PORT_W'((next_seq + 1) % UT_PORTS);
    o[ORD_LEG_TAG_LSB+:TAG_W] = TAG_W'(next_seq / UT_PORTS + 128);
    o[ORD_VD_KNOWN] = 1'b0;
    o[ORD_VD_BAD] = 1'b0;
    o[ORD_LEG_DEP] = 1'b0;
    o[ORD_LEG_KNOWN] = 1'b0;
    o[ORD_LEG_BAD] = 1'b0;
    o[ORD_STAMP_LSB+:STAMP_W] = stamp - STAMP_W'(REACTION_AGE);
    next_seq++;
    r.seq = o[ORD_SEQ_LSB+:SEQ_W];
    r.ord = o;
    r.session = int'(session[s*SESSION_W+:SESSION_W]);
    r.sent = -1;
    r.bad_cycle = -1;
    r.kill_cycle = -1;
    r.good_cycle = -1;
    r.age = REACTION_AGE;
    r.bad_at_entry = 0;
    r.want_reason = 0;
    r.released = 0;
    r.granted = 0;
    return r;
  endfunction

  // one verdict slot per port and cycle, driven with the stimulus
  bit vd_pend_valid[UT_PORTS];
  logic [VD_W-1:0] vd_pend[UT_PORTS];

  task automatic post_verdict(int port, int tag, bit good);
    vd_pend_valid[port] = 1;
    vd_pend[port] = '0;
    vd_pend[port][VD_GOOD] = good;
    vd_pend[port][VD_TAG_LSB+:TAG_W] = TAG_W'(tag);
  endtask

  // marks every held order whose deciding or leg frame the verdict names
  task automatic note_verdict(int port, int tag, bit good, int at);
    for (int s = 0; s < N; s++) begin
      for (int i = 0; i < pend[s].size(); i++) begin
        logic [ORD_W-1:0] o;
        o = pend[s][i].ord;
        if (int'(o[ORD_PORT_LSB+:PORT_W]) == port && int'(o[ORD_TAG_LSB+:TAG_W]) == tag &&
            !o[ORD_VD_KNOWN] && pend[s][i].good_cycle < 0 && pend[s][i].bad_cycle < 0) begin
          if (good) pend[s][i].good_cycle = at;
          else pend[s][i].bad_cycle = at;
        end
        if (o[ORD_LEG_DEP] && int'(o[ORD_LEG_PORT_LSB+:PORT_W]) == port &&
            int'(o[ORD_LEG_TAG_LSB+:TAG_W]) == tag && !good && pend[s][i].bad_cycle < 0) begin
          pend[s][i].bad_cycle = at;
        end
      end
    end
  endtask

  // ==========================================================================
  // Stimulus, at the falling edge
  // ==========================================================================
  always @(negedge clk) begin
    pass_valid <= '0;
    vd_valid <= '0;
    stamp <= stamp + 1'b1;
    if (rst_n) begin
      for (int s = 0; s < N; s++) begin
        order_t r;
        bit go;
        go = 0;
        if (manual[s].size() > 0 && credit[s] > 0) begin
          r = manual[s].pop_front();
          go = 1;
        end else if (credit[s] > 0 && (mode[s] == 1 || (mode[s] == 2 && (cycle % period[s]) == s % period[s]))) begin
          r = make_order(s);
          go = 1;
        end
        if (go) begin
          r.ord[ORD_STAMP_LSB+:STAMP_W] = stamp + 1'b1 - STAMP_W'(r.age);
          r.sent = cycle + 1;
          if (r.bad_at_entry == 1)
            post_verdict(int'(r.ord[ORD_PORT_LSB+:PORT_W]), int'(r.ord[ORD_TAG_LSB+:TAG_W]), 1'b0);
          if (r.bad_at_entry == 2)
            post_verdict(int'(r.ord[ORD_LEG_PORT_LSB+:PORT_W]), int'(r.ord[ORD_LEG_TAG_LSB+:TAG_W]), 1'b0);
          pass_valid[s] <= 1'b1;
          pass[s*ORD_W+:ORD_W] <= r.ord;
          credit[s]--;
          if (r.ord[ORD_VD_KNOWN] && r.ord[ORD_VD_BAD]) r.bad_cycle = cycle + 1;
          if (r.ord[ORD_VD_KNOWN] && !r.ord[ORD_VD_BAD]) r.good_cycle = cycle + 1;
          pend[s].push_back(r);
        end
      end
      for (int p = 0; p < UT_PORTS; p++) begin
        if (vd_pend_valid[p]) begin
          vd_valid[p] <= 1'b1;
          vd[p*VD_W+:VD_W] <= vd_pend[p];
          vd_pend_valid[p] = 0;
          note_verdict(p, int'(vd_pend[p][VD_TAG_LSB+:TAG_W]), vd_pend[p][VD_GOOD], cycle + 1);
        end
      end
      for (int p = 0; p < O; p++) begin
        begin
          bit open_port;
          open_port = (busy[p] == 0) && !block_tx[p];
          tx_draw = ($urandom_range(99) < tx_ready_pct);
          txb_ready[p] <= open_port && tx_draw;
          if (p == 0 && open_port && !tx_draw) stalled[cycle+1] = 1;
        end
      end
      rel_ready <= ($urandom_range(99) < rel_ready_pct);
    end else begin
      txb_ready <= '0;
    end
  end

  // ==========================================================================
  // Monitor, at the rising edge
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < O; p++) begin
        prev_gr_valid[p] = 0;
        busy[p] = 0;
      end
      prev_rel_wait = 0;
    end else begin
      cycle++;

      // kill seen while held
      for (int s = 0; s < N; s++) begin
        if (kill[s]) begin
          for (int i = 0; i < pend[s].size(); i++) begin
            if (pend[s][i].kill_cycle < 0) pend[s][i].kill_cycle = cycle;
          end
        end
      end

      // one session grant pulse for every new grant on a session
      expect_sess_grant = '0;
      for (int p = 0; p < O; p++) begin
        if (gr_valid[p] && !prev_gr_valid[p] &&
            (gr[p*GR_W+GR_KIND_LSB+:2] == KIND_ORDER || host_on_session[p]))
          expect_sess_grant[int'(gr[p*GR_W+GR_SESSION_LSB+:SESSION_W])] = 1'b1;
      end
      if (sess_grant !== expect_sess_grant)
        fail($sformatf("session grant pulses %b, expected %b", sess_grant, expect_sess_grant));

      // grants: rules of the decision on the first cycle, the record at the take
      for (int p = 0; p < O; p++) begin
        automatic logic [GR_W-1:0] g;
        automatic int kind;
        automatic int gs;
        automatic int s;
        automatic int unsigned seq;
        automatic int decided;
        g = gr[p*GR_W+:GR_W];
        kind = int'(g[GR_KIND_LSB+:2]);
        gs = int'(g[GR_SESSION_LSB+:SESSION_W]);
        s = int'(g[GR_ORD_LSB+ORD_STRAT_LSB+:STRAT_W]);
        seq = g[GR_ORD_LSB+ORD_SEQ_LSB+:SEQ_W];
        decided = cycle - 1;
        if (gr_valid[p] && !prev_gr_valid[p]) begin
          first_cycle[p] = cycle;
          if (gs / SPP != p) fail($sformatf("port %0d: grant for session %0d", p, gs));
          if (kind == KIND_ORDER) begin
            automatic int i;
            i = 0;
            while (i < pend[s].size() && (pend[s][i].granted || pend[s][i].released)) i++;
            if (i == pend[s].size() || pend[s][i].seq != seq) begin
              fail($sformatf("strategy %0d: granted seq %0d is not its oldest held order", s, seq));
            end else begin
              automatic order_t r;
              r = pend[s][i];
              if (r.session != gs) fail($sformatf("seq %0d: session %0d, expected %0d", seq, gs, r.session));
              if (r.want_reason != 0) fail($sformatf("seq %0d: granted, expected reject %0d", seq, r.want_reason));
              if (r.bad_cycle >= 0 && r.bad_cycle <= decided)
                fail($sformatf("seq %0d: granted after a bad verdict", seq));
              if (r.kill_cycle >= 0 && r.kill_cycle <= decided)
                fail($sformatf("seq %0d: granted after its kill", seq));
              if (ttl_of(s) != 0 && age_at(r.ord, stamp - 1'b1) > ttl_of(s))
                fail($sformatf("seq %0d: granted at age %0d past TTL %0d", seq, age_at(r.ord, stamp - 1'b1),
                               ttl_of(s)));
              if (drr_on && p == 0) begin
                int expect_strat;
                expect_strat = drr_pick(decided);
                drr_checked++;
                if (expect_strat != s)
                  fail($sformatf("port 0: strategy %0d granted, round robin expects %0d", s, expect_strat));
              end
              pend[s][i].granted = 1;
              last_grant[s] = decided;
              backlog[s] = 0;
              for (int k = 0; k < pend[s].size(); k++) begin
                if (!pend[s][k].granted && !pend[s][k].released && pend[s][k].sent <= decided) backlog[s] = 1;
              end
              last_latency = cycle - r.sent;
              if (s == iso_victim && p == 0) begin
                int own;
                int stalls;
                int excess;
                own = iso_last_victim + iso_frame - r.sent;
                if (own < 0) own = 0;
                stalls = 0;
                // a stall during the victim's own frame delays its end as well
                for (int c = (own > 0) ? iso_last_victim : r.sent; c <= decided; c++)
                  stalls += int'(stalled.exists(c));
                excess = decided - r.sent - own - stalls;
                if (excess > iso_worst) iso_worst = excess;
                if (excess > iso_frame)
                  fail($sformatf("isolation: victim order %0d waits %0d cycles from %0d, %0d beyond its own frame and %0d stalls (last grants %p)",
                                 seq, decided - r.sent, r.sent, excess, stalls, grant_cycles[$-3:$]));
                iso_last_victim = decided;
                iso_orders++;
              end
              last_grant_seq = int'(seq);
            end
          end
          grant_cycles.push_back(decided);
        end
        if (gr_valid[p] && txb_ready[p]) begin
          if (kind == KIND_ORDER) begin
            automatic int i;
            i = 0;
            while (i < pend[s].size() && !(pend[s][i].granted && pend[s][i].seq == seq)) i++;
            if (i == pend[s].size()) begin
              fail($sformatf("port %0d: take of seq %0d, never granted", p, seq));
            end else begin
              automatic order_t r;
              r = pend[s][i];
              pend[s].delete(i);
              if (g[GR_ORD_LSB+ORD_PRICE_LSB+:PRICE_W] !== r.ord[ORD_PRICE_LSB+:PRICE_W] ||
                  g[GR_ORD_LSB+ORD_QTY_LSB+:QTY_W] !== r.ord[ORD_QTY_LSB+:QTY_W] ||
                  g[GR_ORD_LSB+ORD_RSLOT_LSB+:RSLOT_W] !== r.ord[ORD_RSLOT_LSB+:RSLOT_W] ||
                  g[GR_ORD_LSB+ORD_SOF_LSB+:16] !== r.ord[ORD_SOF_LSB+:16])
                fail($sformatf("seq %0d: grant fields differ", seq));
              if (r.good_cycle >= 0 && r.good_cycle < cycle && !g[GR_ORD_LSB+ORD_VD_KNOWN])
                fail($sformatf("seq %0d: good verdict not carried", seq));
              if (g[GR_ORD_LSB+ORD_VD_KNOWN] && g[GR_ORD_LSB+ORD_VD_BAD] && r.bad_cycle < 0)
                fail($sformatf("seq %0d: bad verdict that was never sent", seq));
              grants[s]++;
              port_log[p].push_back(s);
            end
          end else begin
            if (!host_req[p]) fail($sformatf("port %0d: host grant without a request", p));
            if (gs != int'(host_session[p*SESSION_W+:SESSION_W])) fail("host grant session");
            if (kind != (host_retx[p] ? KIND_RETX : KIND_HOST)) fail("host grant kind");
            host_grants[p]++;
            port_log[p].push_back(-1);
          end
          busy[p] = frame_len[p];
        end else if (busy[p] > 0) begin
          busy[p]--;
        end
        prev_gr_valid[p] = gr_valid[p] && !txb_ready[p];
      end

      // releases
      if (prev_rel_wait && (!rel_valid || rel !== prev_rel)) fail("release changed while waiting");
      prev_rel_wait = rel_valid && !rel_ready;
      prev_rel = rel;
      for (int s = 0; s < N; s++) begin
        if (rj_valid[s]) begin
          automatic logic [RJ_W-1:0] j;
          automatic int reason;
          automatic int i;
          j = rj[s*RJ_W+:RJ_W];
          reason = int'(j[RJ_REASON_LSB+:4]);
          i = 0;
          while (i < pend[s].size() && !pend[s][i].released) i++;
          if (i == pend[s].size()) begin
            fail($sformatf("strategy %0d: reject without a release", s));
          end else begin
            automatic order_t r;
            r = pend[s][i];
            pend[s].delete(i);
            if (j[RJ_SEQ_LSB+:SEQ_W] != r.seq || int'(j[RJ_STRAT_LSB+:STRAT_W]) != s ||
                j[RJ_QTY_LSB+:QTY_W] !== r.ord[ORD_QTY_LSB+:QTY_W] ||
                j[RJ_PRICE_LSB+:PRICE_W] !== r.ord[ORD_PRICE_LSB+:PRICE_W] ||
                j[RJ_SOF_LSB+:16] !== r.ord[ORD_SOF_LSB+:16])
              fail($sformatf("strategy %0d: reject record of seq %0d differs", s, r.seq));
            if (r.want_reason != 0 && reason != r.want_reason)
              fail($sformatf("seq %0d: reason %0d, expected %0d", r.seq, reason, r.want_reason));
            case (reason)
              RJ_FRAME_BAD: if (r.bad_cycle < 0) fail($sformatf("seq %0d: reason 10 without a bad verdict", r.seq));
              RJ_KILL: if (r.kill_cycle < 0) fail($sformatf("seq %0d: reason 7 without a kill", r.seq));
              RJ_TTL:
              if (ttl_of(s) == 0 || age_at(r.ord, stamp) <= ttl_of(s))
                fail($sformatf("seq %0d: reason 9 at age %0d", r.seq, age_at(r.ord, stamp)));
              default: fail($sformatf("seq %0d: reason %0d", r.seq, reason));
            endcase
            drops[s]++;
            reason_count[reason]++;
          end
        end
      end
      if (rel_valid && rel_ready) begin
        automatic int s;
        automatic int i;
        s = int'(rel[REL_STRAT_LSB+:STRAT_W]);
        i = 0;
        while (i < pend[s].size() && (pend[s][i].granted || pend[s][i].released)) i++;
        if (i == pend[s].size()) begin
          fail($sformatf("strategy %0d: release with nothing held", s));
        end else begin
          automatic logic [ORD_W-1:0] o;
          o = pend[s][i].ord;
          if (rel[REL_RSLOT_LSB+:RSLOT_W] !== o[ORD_RSLOT_LSB+:RSLOT_W] || rel[REL_SIDE] !== o[ORD_SIDE] ||
              rel[REL_QTY_LSB+:QTY_W] !== o[ORD_QTY_LSB+:QTY_W])
            fail($sformatf("strategy %0d: release record of seq %0d differs", s, pend[s][i].seq));
          pend[s][i].released = 1;
        end
      end

      // a strategy with nothing waiting is no longer backlogged
      for (int s = 0; s < N; s++) begin
        bit waiting;
        waiting = 0;
        for (int k = 0; k < pend[s].size(); k++) begin
          if (!pend[s][k].granted && !pend[s][k].released && pend[s][k].sent < cycle) waiting = 1;
        end
        if (!waiting) backlog[s] = 0;
      end

      // queue credits
      for (int s = 0; s < N; s++) begin
        if (sq_credit[s]) begin
          credit[s]++;
          if (credit[s] > QUEUE_DEPTH) fail($sformatf("strategy %0d: credit above %0d", s, QUEUE_DEPTH));
        end
      end
    end
    weight_prior = weight_last;
    weight_last  = weight;
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================
  // returns just after a rising edge, so that changes apply to the whole cycle
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic start(string name);
    rst_n = 1'b0;
    wait_cycles(3);
    for (int s = 0; s < N; s++) begin
      pend[s].delete();
      manual[s].delete();
      credit[s] = QUEUE_DEPTH;
      mode[s] = 0;
      period[s] = 1;
      grants[s] = 0;
      drops[s] = 0;
      session[s*SESSION_W+:SESSION_W] = '0;
      weight[s*3+:3] = 3'd1;
      ttl[s*16+:16] = '0;
      share_rate[s*32+:32] = '0;
      share_depth[s*16+:16] = '0;
      kill[s] = 1'b0;
    end
    for (int k = 0; k < K; k++) begin
      sess_rate[k*32+:32] = '0;
      sess_depth[k*16+:16] = '0;
      sess_hold[k] = 1'b0;
    end
    for (int p = 0; p < O; p++) begin
      frame_len[p] = 4;
      block_tx[p] = 0;
      host_grants[p] = 0;
      host_req[p] = 1'b0;
      host_on_session[p] = 1'b0;
      host_retx[p] = 1'b0;
      host_session[p*SESSION_W+:SESSION_W] = SESSION_W'(p * SPP);
      port_log[p].delete();
    end
    for (int r = 0; r < 16; r++) reason_count[r] = 0;
    for (int s = 0; s < N; s++) begin
      drr_credit[s] = 0;
      last_grant[s] = -100000;
      backlog[s] = 0;
    end
    drr_ptr = 0;
    drr_on = 0;
    iso_victim = -1;
    stalled.delete();
    drr_checked = 0;
    grant_cycles.delete();
    rel_ready_pct = 100;
    tx_ready_pct = 100;
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);
    $display("-- %s", name);
  endtask

  // stop the generators, open every gate and wait until nothing is held
  task automatic drain(int limit);
    int held;
    for (int s = 0; s < N; s++) mode[s] = 0;
    for (int p = 0; p < O; p++) begin
      block_tx[p] = 0;
      host_req[p] = 1'b0;
    end
    rel_ready_pct = 100;
    tx_ready_pct = 100;
    sess_hold = '0;
    for (int n = 0; n < limit; n++) begin
      @(posedge clk);
      held = 0;
      for (int s = 0; s < N; s++) held += pend[s].size() + manual[s].size() + (QUEUE_DEPTH - credit[s]);
      if (held == 0) break;
    end
    wait_cycles(4);
    held = 0;
    for (int s = 0; s < N; s++) held += pend[s].size() + manual[s].size() + (QUEUE_DEPTH - credit[s]);
    if (held != 0) fail($sformatf("%0d orders or credits still held after the drain", held));
  endtask

  task automatic send(int s, order_t r);
    manual[s].push_back(r);
  endtask

  function automatic order_t order_of(int s);
    return make_order(s);
  endfunction

  // share of each strategy against its expected fraction
  task automatic check_shares(string name, real expect_share[N], bit used[N], real tolerance);
    int total = 0;
    real worst = 0.0;
    for (int s = 0; s < N; s++) total += grants[s];
    for (int s = 0; s < N; s++) begin
      if (used[s]) begin
        real share;
        real error;
        share = real'(grants[s]) / real'(total);
        error = (share - expect_share[s]) / expect_share[s];
        if (error > tolerance || error < -tolerance)
          fail($sformatf("%s: strategy %0d share %f, expected %f", name, s, share, expect_share[s]));
        if (error > worst) worst = error;
        if (-error > worst) worst = -error;
      end
    end
    $display("   %s: %0d grants, largest share error %.2f%% (limit %.0f%%), %0d decisions as the model", name,
             total, worst * 100.0, tolerance * 100.0, drr_checked);
  endtask

  // grants of each strategy in the first slots of port 0
  task automatic count_grants(int slots);
    while (port_log[0].size() < slots) wait_cycles(100);
    for (int s = 0; s < N; s++) grants[s] = 0;
    for (int i = 0; i < slots; i++) grants[port_log[0][i]]++;
  endtask

  // Strategies 0 to 2 saturate port 0 with the weights written, and their
  // shares follow the weights that take effect.
  task automatic three_shares(string name, int slots, int written[3], int effect[3]);
    real expect_share[N];
    bit used[N];
    drr_on = 1;
    frame_len[0] = 2;
    for (int s = 0; s < 3; s++) weight[s*3+:3] = 3'(written[s]);
    wait_cycles(2);
    for (int s = 0; s < 3; s++) mode[s] = 1;
    for (int s = 0; s < N; s++) used[s] = (s < 3);
    for (int s = 0; s < 3; s++)
      expect_share[s] = real'(effect[s]) / real'(effect[0] + effect[1] + effect[2]);
    while (port_log[0].size() < slots) wait_cycles(100);
    check_shares(name, expect_share, used, 0.03);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_idle_grant();
    start("same-cycle grant on an idle port");
    for (int s = 0; s < N; s++) session[s*SESSION_W+:SESSION_W] = SESSION_W'(s % K);
    for (int s = 0; s < N; s++) begin
      order_t r;
      r = order_of(s);
      send(s, r);
      wait_cycles(12);
      if (last_grant_seq != int'(r.seq) || last_latency != 1)
        fail($sformatf("strategy %0d: grant latency %0d cycles, expected 1", s, last_latency));
    end
    // one port busy does not delay another
    block_tx[0] = 1;
    begin
      int s;
      order_t r;
      s = N - 1;
      session[s*SESSION_W+:SESSION_W] = SESSION_W'(K - 1);
      r = order_of(s);
      send(s, r);
      wait_cycles(12);
      if (O > 1 && (last_grant_seq != int'(r.seq) || last_latency != 1))
        fail("grant latency with another port busy");
    end
    drain(1000);
  endtask

  // orders of several strategies arriving in one cycle
  task automatic test_same_cycle();
    start("orders arriving in one cycle");
    drr_on = 1;
    frame_len[0] = 3;
    for (int round = 0; round < 6; round++) begin
      for (int s = 0; s < N; s++) begin
        if (((s + round) % 3) != 0 || round == 0) send(s, order_of(s));
      end
      wait_cycles(10 * N);
    end
    if (drr_checked < 4 * N) fail($sformatf("same cycle: %0d decisions checked", drr_checked));
    drain(1000);
  endtask

  task automatic test_fair(int grant_slots);
    real expect_share[N];
    bit used[N];
    start("equal strategies on one session");
    drr_on = 1;
    frame_len[0] = 2;
    for (int s = 0; s < N; s++) begin
      mode[s] = 1;
      expect_share[s] = 1.0 / N;
      used[s] = 1;
    end
    count_grants(grant_slots);
    for (int s = 0; s < N; s++) mode[s] = 0;
    check_shares("equal", expect_share, used, 0.02);
    drain(1000);
  endtask

  task automatic test_weights(int grant_slots);
    real expect_share[N];
    bit used[N];
    int sum = 0;
    start("weights 1 to 4");
    drr_on = 1;
    frame_len[0] = 2;
    for (int s = 0; s < N; s++) begin
      weight[s*3+:3] = 3'(s % 4 + 1);
      sum += s % 4 + 1;
      used[s] = 1;
    end
    wait_cycles(2);
    for (int s = 0; s < N; s++) mode[s] = 1;
    for (int s = 0; s < N; s++) expect_share[s] = real'(s % 4 + 1) / real'(sum);
    count_grants(grant_slots);
    for (int s = 0; s < N; s++) mode[s] = 0;
    check_shares("weighted", expect_share, used, 0.03);
    drain(1000);
  endtask

  // weight 0 counts as 1 and weights above 4 as 4
  task automatic test_weight_limits();
    start("weights 0 and above 4");
    three_shares("limits", 7000, '{0, 7, 2}, '{1, 4, 2});
    drain(1000);
  endtask

  // A fires once per frame time, B always has orders queued
  task automatic test_idle_credit();
    real expect_share[N];
    bit used[N];
    int slots = 20000;
    start("idle credit (S3)");
    drr_on = 1;
    frame_len[0] = 6;
    mode[0] = 2;
    period[0] = frame_len[0] + 2;
    mode[1] = 1;
    for (int s = 0; s < N; s++) used[s] = (s < 2);
    expect_share[0] = 0.5;
    expect_share[1] = 0.5;
    count_grants(slots);
    check_shares("S3", expect_share, used, 0.03);
    drain(1000);

    // A idle for a long time banks at most one frame, so it gets no burst
    // against a heavier B
    start("idle credit after a long idle period");
    drr_on = 1;
    frame_len[0] = 2;
    weight[1*3+:3] = 3'd4;
    wait_cycles(2);
    mode[1] = 1;
    wait_cycles(4000);
    begin
      int first;
      int a_count;
      first = port_log[0].size();
      a_count = 0;
      mode[0] = 1;
      while (port_log[0].size() < first + 100) wait_cycles(1);
      for (int i = first; i < first + 100; i++) a_count += (port_log[0][i] == 0);
      if (a_count > 21 || a_count < 19) fail($sformatf("S3 after idle: A has %0d of 100 grants", a_count));
      $display("   S3 after idle: A has %0d of the first 100 grants", a_count);
    end
    drain(1000);
  endtask

  // weight 4 against weight 1: one frame per visit
  task automatic test_visits();
    int run = 0;
    int longest = 0;
    start("one frame per visit (R12)");
    three_shares("R12", 9000, '{4, 1, 4}, '{4, 1, 4});
    // the two weight-4 strategies alternate, never two frames in a row
    for (int i = 1; i < port_log[0].size(); i++) begin
      if (port_log[0][i] == port_log[0][i-1]) begin
        run++;
        if (run > longest) longest = run;
      end else begin
        run = 0;
      end
    end
    if (longest != 0) fail($sformatf("R12: %0d frames in a row from one strategy", longest + 1));
    drain(1000);
  endtask

  // session throttle and share bucket rates
  task automatic test_buckets();
    int cycles = 20000;
    int rate_div = 10;
    int start_cycle;
    int total;
    int expected;
    start("session throttle");
    frame_len[0] = 1;
    sess_rate[0*32+:32] = ONE_FRAME / rate_div;
    sess_depth[0*16+:16] = 16'd2;
    mode[0] = 1;
    mode[1] = 1;
    wait_cycles(cycles);
    total = grants[0] + grants[1];
    expected = cycles * (ONE_FRAME / rate_div) / ONE_FRAME;
    if (total > expected + 2 || total < expected - 3)
      fail($sformatf("throttle: %0d grants in %0d cycles, expected %0d", total, cycles, expected));
    // no window passes the depth plus the rate
    for (int i = 0; i < grant_cycles.size(); i++) begin
      for (int j = i + 1; j < grant_cycles.size() && j < i + 8; j++) begin
        int span;
        int allowed;
        span = grant_cycles[j] - grant_cycles[i] + 1;
        allowed = 2 + (span * int'(ONE_FRAME / rate_div) + ONE_FRAME - 1) / ONE_FRAME;
        if (j - i + 1 > allowed) fail($sformatf("throttle: %0d grants in %0d cycles", j - i + 1, span));
      end
    end
    $display("   throttle: %0d grants, expected %0d", total, expected);
    drain(1000);

    start("share bucket");
    frame_len[0] = 1;
    share_rate[0*32+:32] = ONE_FRAME / 20;
    share_depth[0*16+:16] = 16'd2;
    mode[0] = 1;
    mode[1] = 1;
    start_cycle = cycle;
    wait_cycles(cycles);
    expected = cycles / 20;
    if (grants[0] > expected + 1 || grants[0] < expected - 3)
      fail($sformatf("share: %0d grants in %0d cycles, expected %0d", grants[0], cycles, expected));
    // the waiting strategy never holds the port: every other slot is used
    if (grants[0] + grants[1] < (cycles / 3) - 4)
      fail($sformatf("share: port used for %0d of %0d slots", grants[0] + grants[1], cycles / 3));
    $display("   share: %0d and %0d grants in %0d cycles", grants[0], grants[1], cycle - start_cycle);
    drain(1000);

    // one share token, two orders of one strategy on two ports
    start("share bucket across ports");
    share_rate[0*32+:32] = ONE_FRAME / 1000;
    share_depth[0*16+:16] = 16'd1;
    block_tx[0] = 1;
    block_tx[1] = 1;
    send(0, order_of(0));
    wait_cycles(3);
    session[0*SESSION_W+:SESSION_W] = SESSION_W'(SPP);
    send(0, order_of(0));
    wait_cycles(1100);
    grant_cycles.delete();
    block_tx[0] = 0;
    block_tx[1] = 0;
    wait_cycles(600);
    if (grant_cycles.size() != 1) fail($sformatf("share across ports: %0d grants on one token", grant_cycles.size()));
    wait_cycles(600);
    if (grant_cycles.size() != 2) fail("share across ports: second order not sent");
    drain(1000);

    start("depth 0 turns both off");
    frame_len[0] = 1;
    sess_rate[0*32+:32] = 32'd1;
    share_rate[0*32+:32] = 32'd1;
    mode[0] = 1;
    wait_cycles(3000);
    if (grants[0] < 3000 / 3 - 4) fail($sformatf("depth 0: %0d grants", grants[0]));
    drain(1000);
  endtask

  task automatic test_ttl();
    order_t r;
    int limit = 40;
    start("time-to-live");
    ttl[0*16+:16] = 16'(limit);
    block_tx[0] = 1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      r = order_of(0);
      r.want_reason = int'(RJ_TTL);
      send(0, r);
      wait_cycles(5);
    end
    wait_cycles(limit + 10);
    if (drops[0] != QUEUE_DEPTH) fail($sformatf("ttl: %0d drops, expected %0d", drops[0], QUEUE_DEPTH));
    if (reason_count[RJ_TTL] != QUEUE_DEPTH) fail("ttl: reason counts");
    block_tx[0] = 0;
    // at the limit the order is still sent, one cycle later it is not
    r = order_of(0);
    r.age = limit;
    manual[0].push_back(r);
    wait_cycles(10);
    if (grants[0] != 1) fail("ttl: order at its limit not granted");
    r = order_of(0);
    r.age = limit + 1;
    r.want_reason = int'(RJ_TTL);
    manual[0].push_back(r);
    wait_cycles(10);
    if (grants[0] != 1 || drops[0] != QUEUE_DEPTH + 1) fail("ttl: order past its limit");
    // TTL 0 never drops
    ttl[0*16+:16] = '0;
    block_tx[0] = 1;
    r = order_of(0);
    send(0, r);
    wait_cycles(2000);
    block_tx[0] = 0;
    wait_cycles(10);
    if (grants[0] != 2) fail("ttl 0: order dropped");
    drain(1000);
  endtask

  task automatic test_kill();
    order_t r;
    start("kill flush");
    block_tx[0] = 1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      r = order_of(1);
      r.want_reason = int'(RJ_KILL);
      send(1, r);
    end
    r = order_of(2);
    send(2, r);
    wait_cycles(10);
    kill[1] = 1'b1;
    wait_cycles(10);
    if (drops[1] != QUEUE_DEPTH || reason_count[RJ_KILL] != QUEUE_DEPTH)
      fail($sformatf("kill: %0d drops", drops[1]));
    if (drops[2] != 0) fail("kill: another strategy dropped");
    // an order arriving while killed finds the port idle and is still dropped
    block_tx[0] = 0;
    wait_cycles(10);
    r = order_of(1);
    r.want_reason = int'(RJ_KILL);
    send(1, r);
    wait_cycles(10);
    if (grants[1] != 0 || drops[1] != QUEUE_DEPTH + 1) fail("kill: order sent while killed");
    kill[1] = 1'b0;
    r = order_of(1);
    send(1, r);
    wait_cycles(10);
    if (grants[1] != 1) fail("kill: order after the kill cleared");
    drain(1000);
  endtask

  task automatic test_verdicts();
    order_t r;
    order_t held[3];
    start("frame verdicts");

    // known bad before entry
    r = order_of(0);
    r.ord[ORD_VD_KNOWN] = 1'b1;
    r.ord[ORD_VD_BAD] = 1'b1;
    r.want_reason = int'(RJ_FRAME_BAD);
    send(0, r);
    wait_cycles(10);

    // bad verdict in the cycle the order enters, on an idle port
    r = order_of(0);
    r.want_reason = int'(RJ_FRAME_BAD);
    r.bad_at_entry = 1;
    send(0, r);
    wait_cycles(10);

    // bad leg verdict in the entry cycle
    r = order_of(0);
    r.ord[ORD_LEG_DEP] = 1'b1;
    r.want_reason = int'(RJ_FRAME_BAD);
    r.bad_at_entry = 2;
    send(0, r);
    wait_cycles(10);
    if (grants[0] != 0 || drops[0] != 3) fail($sformatf("verdict at entry: %0d grants, %0d drops", grants[0], drops[0]));

    // bad while queued, behind a good head
    block_tx[0] = 1;
    for (int i = 0; i < 3; i++) begin
      held[i] = order_of(0);
      if (i == 1) held[i].want_reason = int'(RJ_FRAME_BAD);
      send(0, held[i]);
    end
    wait_cycles(10);
    post_verdict(int'(held[1].ord[ORD_PORT_LSB+:PORT_W]), int'(held[1].ord[ORD_TAG_LSB+:TAG_W]), 1'b0);
    wait_cycles(5);
    // good verdict while queued, then the tag comes back bad
    post_verdict(int'(held[2].ord[ORD_PORT_LSB+:PORT_W]), int'(held[2].ord[ORD_TAG_LSB+:TAG_W]), 1'b1);
    wait_cycles(5);
    post_verdict(int'(held[2].ord[ORD_PORT_LSB+:PORT_W]), int'(held[2].ord[ORD_TAG_LSB+:TAG_W]), 1'b0);
    wait_cycles(5);
    block_tx[0] = 0;
    wait_cycles(40);
    if (grants[0] != 2 || drops[0] != 4) fail($sformatf("verdict while queued: %0d grants, %0d drops", grants[0], drops[0]));

    // known good on entry, then the tag comes back bad
    r = order_of(0);
    r.ord[ORD_VD_KNOWN] = 1'b1;
    block_tx[0] = 1;
    send(0, r);
    wait_cycles(5);
    post_verdict(int'(r.ord[ORD_PORT_LSB+:PORT_W]), int'(r.ord[ORD_TAG_LSB+:TAG_W]), 1'b0);
    wait_cycles(5);
    block_tx[0] = 0;
    wait_cycles(10);
    if (grants[0] != 3) fail("known verdict taken again");

    // good verdict while the grant waits for the port
    block_tx[0] = 1;
    r = order_of(0);
    send(0, r);
    wait_cycles(5);
    block_tx[0] = 0;
    wait_cycles(1);
    block_tx[0] = 1;
    if (!gr_valid[0]) fail("held grant: no grant");
    post_verdict(int'(r.ord[ORD_PORT_LSB+:PORT_W]), int'(r.ord[ORD_TAG_LSB+:TAG_W]), 1'b1);
    wait_cycles(5);
    if (!gr_valid[0] || grants[0] != 3) fail("held grant: not held");
    block_tx[0] = 0;
    wait_cycles(10);
    if (grants[0] != 4) fail("held grant not taken");
    drain(1000);
  endtask

  task automatic test_host();
    int window = 0;
    int longest = 0;
    start("host frames");
    frame_len[0] = 2;
    for (int s = 0; s < N; s++) mode[s] = 1;
    host_req[0] = 1'b1;
    host_on_session[0] = 1'b1;
    host_session[0*SESSION_W+:SESSION_W] = SESSION_W'(1);
    wait_cycles(4000);
    for (int i = 0; i < port_log[0].size(); i++) begin
      if (port_log[0][i] >= 0) begin
        window++;
        if (window > longest) longest = window;
      end else begin
        window = 0;
      end
    end
    if (longest > 3) fail($sformatf("host: %0d order grants in a row", longest));
    if (host_grants[0] < port_log[0].size() / 4) fail("host: fewer than one grant in four");
    host_retx[0] = 1'b1;
    wait_cycles(200);
    for (int s = 0; s < N; s++) mode[s] = 0;
    drain(1000);

    // host frames take a throttle token, retransmissions too
    start("host frames and the throttle");
    frame_len[0] = 1;
    sess_rate[1*32+:32] = ONE_FRAME / 8;
    sess_depth[1*16+:16] = 16'd1;
    host_req[0] = 1'b1;
    host_on_session[0] = 1'b1;
    host_retx[0] = 1'b1;
    host_session[0*SESSION_W+:SESSION_W] = SESSION_W'(1);
    wait_cycles(8000);
    if (host_grants[0] > 1001 || host_grants[0] < 996) fail($sformatf("host throttle: %0d grants", host_grants[0]));
    // a frame not on a session ignores the throttle
    host_on_session[0] = 1'b0;
    host_grants[0] = 0;
    wait_cycles(3000);
    if (host_grants[0] < 3000 / 3 - 4) fail($sformatf("host off session: %0d grants", host_grants[0]));
    drain(1000);
  endtask

  task automatic test_hold();
    int count_at_hold;
    start("session hold");
    frame_len[0] = 2;
    session[0*SESSION_W+:SESSION_W] = 0;
    session[1*SESSION_W+:SESSION_W] = 1;
    mode[0] = 1;
    mode[1] = 1;
    wait_cycles(200);
    sess_hold[0] = 1'b1;
    wait_cycles(2);
    count_at_hold = grants[0];
    wait_cycles(1000);
    if (grants[0] > count_at_hold + 1) fail($sformatf("hold: %0d grants while held", grants[0] - count_at_hold));
    if (grants[1] < 1000 / 4 - 2) fail("hold: other session stalled");
    // host frame on the held session waits too
    mode[1] = 0;
    wait_cycles(20);
    host_req[0] = 1'b1;
    host_on_session[0] = 1'b1;
    host_session[0*SESSION_W+:SESSION_W] = '0;
    wait_cycles(100);
    if (host_grants[0] != 0) fail("hold: host frame granted on a held session");
    host_req[0] = 1'b0;
    sess_hold[0] = 1'b0;
    wait_cycles(100);
    if (grants[0] == count_at_hold) fail("hold: session did not resume");
    mode[0] = 0;
    drain(1000);
  endtask

  // every strategy busy, drops of every kind, slow release lane
  task automatic test_overload(int cycles);
    start("release backpressure under overload");
    for (int s = 0; s < N; s++) begin
      session[s*SESSION_W+:SESSION_W] = SESSION_W'((s * SPP) % K + (s / O) % SPP);
      weight[s*3+:3] = 3'($urandom_range(4));
      ttl[s*16+:16] = 16'($urandom_range(30, 200));
      mode[s] = 1;
    end
    for (int p = 0; p < O; p++) frame_len[p] = 20;
    rel_ready_pct = 15;
    tx_ready_pct = 70;
    for (int n = 0; n < cycles; n++) begin
      wait_cycles(1);
      if ($urandom_range(999) < 3) begin
        int s;
        s = $urandom_range(N - 1);
        kill[s] = !kill[s];
      end
      if ($urandom_range(99) < 10) begin
        int s;
        s = $urandom_range(N - 1);
        if (pend[s].size() > 0) begin
          int i;
          logic [ORD_W-1:0] o;
          i = $urandom_range(pend[s].size() - 1);
          o = pend[s][i].ord;
          post_verdict(int'(o[ORD_PORT_LSB+:PORT_W]), int'(o[ORD_TAG_LSB+:TAG_W]), 1'($urandom_range(1)));
        end
      end
      if ($urandom_range(999) < 2) sess_hold[$urandom_range(K - 1)] ^= 1'b1;
    end
    kill = '0;
    drain(20000);
    begin
      int total_grants;
      int total_drops;
      total_grants = 0;
      total_drops = 0;
      for (int s = 0; s < N; s++) begin
        total_grants += grants[s];
        total_drops += drops[s];
      end
      $display("   overload: %0d grants, %0d drops (kill %0d, ttl %0d, bad %0d)", total_grants, total_drops,
               reason_count[RJ_KILL], reason_count[RJ_TTL], reason_count[RJ_FRAME_BAD]);
      if (reason_count[RJ_KILL] == 0 || reason_count[RJ_TTL] == 0 || reason_count[RJ_FRAME_BAD] == 0)
        fail("overload: a drop reason was never exercised");
    end
  endtask

  // Reset asserted between two edges while every port is busy. Nothing held
  // before it comes out after it, the share bucket filled before it starts
  // empty, and an order and a host frame presented in the first cycle after
  // it are granted.
  task automatic test_reset_traffic();
    int held = 0;
    int phase;
    int released_at;
    order_t first;
    order_t waiting;
    start("reset in mid-traffic, then the first cycle");
    for (int s = 0; s < N; s++) begin
      session[s*SESSION_W+:SESSION_W] = SESSION_W'((s % O) * SPP + (s / O) % SPP);
      weight[s*3+:3] = 3'(s % 4 + 1);
      ttl[s*16+:16] = 16'(200);
    end
    for (int p = 0; p < O; p++) frame_len[p] = 6;
    share_rate[1*32+:32] = ONE_FRAME / 16;
    share_depth[1*16+:16] = 16'd2;
    host_req[0] = 1'b1;
    host_on_session[0] = 1'b1;
    rel_ready_pct = 50;
    tx_ready_pct = 90;
    wait_cycles(2);
    for (int s = 0; s < N; s++) mode[s] = (s != 1);
    wait_cycles($urandom_range(300, 400));
    for (int s = 0; s < N; s++) held += pend[s].size();
    if (held < N) fail($sformatf("reset: only %0d orders held before the reset", held));
    // between the edges, away from the falling edge that drives the stimulus
    phase = $urandom_range(1, 4);
    #(phase > 2 ? phase + 2 : phase);
    rst_n = 1'b0;
    #1;
    if (gr_valid !== '0 || rj_valid !== '0 || rel_valid !== 1'b0 || sq_credit !== '0 || sess_grant !== '0)
      fail("reset: an output is still active in reset");

    // the bench forgets what the reset discarded
    for (int s = 0; s < N; s++) begin
      pend[s].delete();
      manual[s].delete();
      credit[s] = QUEUE_DEPTH;
      mode[s] = 0;
      ttl[s*16+:16] = '0;
      last_grant[s] = -100000;
      backlog[s] = 0;
    end
    for (int p = 0; p < UT_PORTS; p++) vd_pend_valid[p] = 0;
    host_req = '0;
    host_on_session = '0;
    rel_ready_pct = 100;
    tx_ready_pct = 100;
    share_rate[1*32+:32] = '0;
    session[1*SESSION_W+:SESSION_W] = SESSION_W'(SPP);
    wait_cycles(3);

    // first cycle: an order on port 0, an order behind an empty share bucket
    // and a host frame off the sessions on port 1
    first = order_of(0);
    waiting = order_of(1);
    send(0, first);
    send(1, waiting);
    host_req[1] = 1'b1;
    host_session[1*SESSION_W+:SESSION_W] = SESSION_W'(SPP);
    rst_n = 1'b1;
    released_at = cycle;
    wait_cycles(1);
    if (!gr_valid[1] || gr[1*GR_W+GR_KIND_LSB+:2] != KIND_HOST)
      fail("reset: host frame of the first cycle not granted in that cycle");
    while (host_grants[1] == 0 && cycle < released_at + 20) wait_cycles(1);
    host_req[1] = 1'b0;
    wait_cycles(10);
    // The bucket flags are control state, so reset leaves them empty and an
    // off bucket shows as available only from the second cycle.
    if (last_grant_seq != int'(first.seq) || last_latency > 2)
      fail($sformatf("reset: first-cycle order granted %0d cycles after it arrived", last_latency));
    if (host_grants[1] != 1) fail($sformatf("reset: %0d host grants, expected 1", host_grants[1]));
    $display("   reset: %0d orders held at the reset, first-cycle order granted after %0d cycles", held,
             last_latency);

    // the share bucket that was full before the reset starts empty
    wait_cycles(200);
    if (grants[1] != 0) fail("reset: share bucket kept its level through the reset");
    share_rate[1*32+:32] = ONE_FRAME / 4;
    wait_cycles(12);
    if (grants[1] != 1) fail("reset: order behind the share bucket not granted after its refill");
    drain(1000);
  endtask

  // Orders queued for a session keep their port when the strategy is moved
  // to a session of another port, and are still granted there while another
  // strategy keeps bidding.
  task automatic test_remap();
    int granted_before;
    start("strategy moved to another port with orders queued");
    frame_len[0] = 2;
    weight[0*3+:3] = 3'd4;
    weight[1*3+:3] = 3'd3;
    wait_cycles(2);
    mode[0] = 1;
    mode[1] = 1;
    wait_cycles(300);
    mode[1] = 0;
    wait_cycles(1);
    session[1*SESSION_W+:SESSION_W] = SESSION_W'(SPP);
    granted_before = port_log[0].size();
    wait_cycles(400);
    begin
      int waiting;
      waiting = 0;
      for (int i = 0; i < pend[1].size(); i++) waiting += int'(!pend[1][i].granted && !pend[1][i].released);
      if (waiting != 0)
        fail($sformatf("remap: %0d orders of strategy 1 still wait after %0d grants of port 0", waiting,
                       port_log[0].size() - granted_before));
    end
    drain(1000);
  endtask

  // A weight-4 aggressor keeps its queue full while the victim fires at
  // random times, each order some random time after the victim's previous
  // grant. Back-to-back maximum frames are 37 cycles apart, and every victim
  // order must be granted within its own frame's remaining time, one frame
  // and the cycles in which the port was stalled.
  task automatic test_isolation(int victim, int victim_weight, bit same_session, int orders);
    int spacing_checked = 0;
    start($sformatf("isolation, victim %0d weight %0d, %s session", victim, victim_weight,
                    same_session ? "same" : "another"));
    iso_frame = 37;
    frame_len[0] = iso_frame - 2;
    tx_ready_pct = 97;
    weight[0*3+:3] = 3'd4;
    weight[victim*3+:3] = 3'(victim_weight);
    session[victim*SESSION_W+:SESSION_W] = SESSION_W'(same_session ? 0 : SPP - 1);
    iso_victim = victim;
    iso_last_victim = -100000;
    iso_worst = 0;
    iso_orders = 0;
    wait_cycles(2);
    mode[0] = 1;
    wait_cycles($urandom_range(50, 200));
    for (int n = 0; n < orders; n++) begin
      int seen;
      seen = iso_orders;
      send(victim, order_of(victim));
      while (iso_orders == seen) wait_cycles(1);
      wait_cycles($urandom_range(0, 3 * iso_frame));
    end
    // back-to-back frames without a stall in between keep the spacing
    for (int i = 1; i < port_log[0].size() && i < grant_cycles.size(); i++) begin
      int gap;
      gap = grant_cycles[i] - grant_cycles[i-1];
      begin
        bit clean;
        clean = 1;
        for (int c = grant_cycles[i-1]; c <= grant_cycles[i]; c++) if (stalled.exists(c)) clean = 0;
        if (clean) begin
          spacing_checked++;
          if (gap != iso_frame) fail($sformatf("isolation: grants %0d cycles apart, not %0d", gap, iso_frame));
        end
      end
    end
    $display("   isolation: %0d victim orders, worst wait %0d cycles beyond its own frame and stalls (limit %0d), %0d spacings",
             iso_orders, iso_worst, iso_frame, spacing_checked);
    if (spacing_checked < 20) fail("isolation: too few clean spacings");
    iso_victim = -1;
    drain(2000);
  endtask

  // Strategies 0 to 3 saturate port 0 while their weights are rewritten at
  // random cycles. Every decision is checked visit by visit with the weights
  // of the cycle before it, so a write in the decision cycle or the cycle
  // after counts only from the next decision. The writes must have met those
  // two cycles often enough.
  task automatic test_weight_write(int cycles);
    int writes[$];
    int offset_count[5];
    int d;
    start("WEIGHT writes around decisions");
    drr_on = 1;
    frame_len[0] = 3;
    for (int s = 0; s < 4; s++) weight[s*3+:3] = 3'(s + 1);
    wait_cycles(2);
    for (int s = 0; s < 4; s++) mode[s] = 1;
    repeat (cycles) begin
      wait_cycles(1);
      if ($urandom_range(99) < 25) begin
        int s;
        s = $urandom_range(3);
        weight[s*3+:3] = 3'($urandom_range(7));
        writes.push_back(cycle);
      end
    end
    for (int s = 0; s < 4; s++) mode[s] = 0;
    drain(1000);

    // Offset of each write from the nearest decision, -2 to 2. A grant is
    // logged a cycle after the cycle of its decision.
    for (int i = 0; i < 5; i++) offset_count[i] = 0;
    d = 0;
    foreach (writes[i]) begin
      while (d + 1 < grant_cycles.size() && grant_cycles[d+1] - 1 <= writes[i] + 2) d++;
      for (int k = d; k >= 0 && k >= d - 1; k--) begin
        int offset;
        offset = writes[i] - (grant_cycles[k] - 1);
        if (offset >= -2 && offset <= 2) offset_count[offset+2]++;
      end
    end
    $display("   weight writes: %0d, at decision offsets -2 to 2: %0d %0d %0d %0d %0d, %0d decisions as the model",
             writes.size(), offset_count[0], offset_count[1], offset_count[2], offset_count[3], offset_count[4],
             drr_checked);
    if (offset_count[2] < 100 || offset_count[3] < 100)
      fail("weight writes: too few writes in a decision cycle or the cycle after");
    if (drr_checked < cycles / 10) fail($sformatf("weight writes: %0d decisions checked", drr_checked));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    errors = 0;
    stop_on_error = $test$plusargs("stop_on_error");
    cycle = 0;
    next_seq = 1;
    if (!$test$plusargs("isolation_only")) begin
      test_idle_grant();
      test_same_cycle();
      test_fair(100000);
      test_weights(100000);
      test_weight_limits();
      test_weight_write(20000);
      test_idle_credit();
      test_visits();
      test_buckets();
      test_ttl();
      test_kill();
      test_verdicts();
      test_host();
      test_hold();
      test_overload(200000);
      test_remap();
      test_reset_traffic();
    end
    test_isolation(1, 1, 1, 150);
    test_isolation(N - 1, 2, 1, 150);
    test_isolation(1, 4, 1, 150);
    test_isolation(N - 1, 1, 0, 150);
    test_isolation(1, 2, 0, 150);
    test_isolation(N - 1, 4, 0, 150);
    if (errors == 0) $display("PASS tb_sched");
    else $display("FAIL tb_sched: %0d errors", errors);
    $finish;
  end

endmodule
