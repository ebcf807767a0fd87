// ============================================================================
// tb_sched.sv : scheduler unit test
// ============================================================================

module tb_sched;

`include "ut_build.vh"
`include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int SPP = UT_SESSIONS / UT_ORDER_PORTS;
  localparam int QUEUE_DEPTH = 4;
  localparam int REL_DEPTH = 4;
  localparam int ENTRY_W = ORD_W + SESSION_W;
  localparam int WATCHDOG = 200000;

  // --------------------------------------------------------------------------
  // Clock, reset and ports
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [UT_STRATS-1:0] pass_valid;
  logic [UT_STRATS*ORD_W-1:0] pass;
  logic [UT_STRATS*SESSION_W-1:0] session;
  logic [UT_ORDER_PORTS-1:0] txb_ready;
  logic [UT_ORDER_PORTS-1:0] gr_valid;
  logic [UT_ORDER_PORTS*GR_W-1:0] gr;
  logic [UT_STRATS-1:0] rj_valid;
  logic [UT_STRATS*RJ_W-1:0] rj;
  logic rel_valid;
  logic [REL_W-1:0] rel;

  ut_sched dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .pass_valid_i(pass_valid),
      .pass_i      (pass),
      .session_i   (session),
      .txb_ready_i (txb_ready),
      .gr_valid_o  (gr_valid),
      .gr_o        (gr),
      .rj_valid_o  (rj_valid),
      .rj_o        (rj),
      .rel_valid_o (rel_valid),
      .rel_o       (rel)
  );

  // ==========================================================================
  // Transmit port stand-ins
  // ==========================================================================
  // Ready drops in the cycle after a grant is seen and returns after a frame.
  int tx_busy[UT_ORDER_PORTS];
  int frame_min = 6;
  int frame_max = 30;
  bit prev_ready[UT_ORDER_PORTS];
  bit prev_grant[UT_ORDER_PORTS];

  // ==========================================================================
  // Reference model
  // ==========================================================================
  logic [ENTRY_W-1:0] m_queue[UT_STRATS][$];
  logic [REL_W-1:0] m_rel[UT_STRATS][$];
  int m_port_ptr[UT_ORDER_PORTS];
  int m_rel_ptr;

  bit m_gr_valid[UT_ORDER_PORTS];
  logic [GR_W-1:0] m_gr[UT_ORDER_PORTS];
  bit m_rj_valid[UT_STRATS];
  logic [RJ_W-1:0] m_rj[UT_STRATS];
  bit m_rel_valid;
  logic [REL_W-1:0] m_rel_out;

  int grants[UT_STRATS];
  int grant_log[$];
  int rejects;
  int releases;
  int bypass_grants;
  int cycle;

  // grant latency probes, by sequence number
  int arrive_cycle[int unsigned];
  int latency_one;

  function automatic logic [REL_W-1:0] make_rel(logic [ORD_W-1:0] o);
    logic [REL_W-1:0] r;
    r = '0;
    r[REL_STRAT_LSB+:STRAT_W] = o[ORD_STRAT_LSB+:STRAT_W];
    r[REL_RSLOT_LSB+:RSLOT_W] = o[ORD_RSLOT_LSB+:RSLOT_W];
    r[REL_SIDE] = o[ORD_SIDE];
    r[REL_QTY_LSB+:QTY_W] = o[ORD_QTY_LSB+:QTY_W];
    return r;
  endfunction

  function automatic logic [RJ_W-1:0] make_rj(logic [ORD_W-1:0] o);
    logic [RJ_W-1:0] r;
    r = '0;
    r[RJ_STRAT_LSB+:STRAT_W] = o[ORD_STRAT_LSB+:STRAT_W];
    r[RJ_REASON_LSB+:4] = RJ_QUEUE;
    r[RJ_SEQ_LSB+:SEQ_W] = o[ORD_SEQ_LSB+:SEQ_W];
    r[RJ_QTY_LSB+:QTY_W] = o[ORD_QTY_LSB+:QTY_W];
    r[RJ_PRICE_LSB+:PRICE_W] = o[ORD_PRICE_LSB+:PRICE_W];
    return r;
  endfunction

  task automatic model_step();
    logic [ENTRY_W-1:0] head[UT_STRATS];
    bit head_valid[UT_STRATS];
    bit bypass[UT_STRATS];
    bit granted[UT_STRATS];
    int queue_start[UT_STRATS];
    int rel_start[UT_STRATS];

    for (int s = 0; s < UT_STRATS; s++) begin
      queue_start[s] = m_queue[s].size();
      rel_start[s] = m_rel[s].size();
      granted[s] = 0;
      bypass[s] = 0;
      head_valid[s] = 0;
      if (m_queue[s].size() > 0) begin
        head[s] = m_queue[s][0];
        head_valid[s] = 1;
      end else if (pass_valid[s]) begin
        head[s] = {session[s*SESSION_W+:SESSION_W], pass[s*ORD_W+:ORD_W]};
        head_valid[s] = 1;
        bypass[s] = 1;
      end
    end

    // one arbiter per port, rotating from its pointer
    for (int p = 0; p < UT_ORDER_PORTS; p++) begin
      bit enable = txb_ready[p] && !m_gr_valid[p];
      int winner = -1;
      for (int k = 0; k < UT_STRATS && enable; k++) begin
        int s = (m_port_ptr[p] + k) % UT_STRATS;
        if (head_valid[s] && int'(head[s][ORD_W+:SESSION_W]) / SPP == p) begin
          winner = s;
          break;
        end
      end
      m_gr_valid[p] = (winner >= 0);
      if (winner >= 0) begin
        granted[winner] = 1;
        m_port_ptr[p] = (winner + 1) % UT_STRATS;
        m_gr[p] = '0;
        m_gr[p][GR_ORD_LSB+:ORD_W] = head[winner][0+:ORD_W];
        m_gr[p][GR_SESSION_LSB+:SESSION_W] = head[winner][ORD_W+:SESSION_W];
        m_gr[p][GR_KIND_LSB+:2] = KIND_ORDER;
        if (!bypass[winner]) void'(m_queue[winner].pop_front());
      end
    end

    // release drain from the queues as they stood at the start of the cycle
    m_rel_valid = 0;
    for (int k = 0; k < UT_STRATS; k++) begin
      int s = (m_rel_ptr + k) % UT_STRATS;
      if (rel_start[s] > 0) begin
        m_rel_valid = 1;
        m_rel_out = m_rel[s].pop_front();
        m_rel_ptr = (s + 1) % UT_STRATS;
        break;
      end
    end

    // arrivals
    for (int s = 0; s < UT_STRATS; s++) begin
      m_rj_valid[s] = 0;
      if (pass_valid[s]) begin
        if (queue_start[s] == QUEUE_DEPTH) begin
          m_rj_valid[s] = 1;
          m_rj[s] = make_rj(pass[s*ORD_W+:ORD_W]);
          if (rel_start[s] == REL_DEPTH) $fatal(1, "release queue overflow in the model");
          m_rel[s].push_back(make_rel(pass[s*ORD_W+:ORD_W]));
        end else if (!(bypass[s] && granted[s])) begin
          m_queue[s].push_back({session[s*SESSION_W+:SESSION_W], pass[s*ORD_W+:ORD_W]});
        end else begin
          bypass_grants++;
        end
      end
    end
  endtask

  // ==========================================================================
  // Per-cycle compare, port stand-ins and model step
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish");

      for (int p = 0; p < UT_ORDER_PORTS; p++) begin
        if (gr_valid[p] !== m_gr_valid[p]) begin
          $fatal(1, "cycle %0d port %0d: gr_valid %b, expected %b", cycle, p, gr_valid[p],
                 m_gr_valid[p]);
        end
        if (gr_valid[p]) begin
          int unsigned seq;
          int s;
          seq = gr[p*GR_W+GR_ORD_LSB+ORD_SEQ_LSB+:SEQ_W];
          s = int'(gr[p*GR_W+GR_ORD_LSB+ORD_STRAT_LSB+:STRAT_W]);
          if (gr[p*GR_W+:GR_W] !== m_gr[p]) $fatal(1, "port %0d: grant record differs", p);
          // a grant needs a ready port that had no grant in flight
          if (!prev_ready[p] || prev_grant[p]) $fatal(1, "port %0d: grant to a busy port", p);
          if (tx_busy[p] != 0) $fatal(1, "port %0d: grant during a frame", p);
          grants[s]++;
          grant_log.push_back(s);
          if (arrive_cycle.exists(seq) && cycle - arrive_cycle[seq] == 1) latency_one++;
        end
      end
      for (int s = 0; s < UT_STRATS; s++) begin
        if (rj_valid[s] !== m_rj_valid[s]) $fatal(1, "cycle %0d strat %0d: rj_valid", cycle, s);
        if (m_rj_valid[s] && rj[s*RJ_W+:RJ_W] !== m_rj[s]) $fatal(1, "strat %0d: reject differs", s);
        if (m_rj_valid[s]) rejects++;
      end
      if (rel_valid !== m_rel_valid) $fatal(1, "cycle %0d: rel_valid %b", cycle, rel_valid);
      if (m_rel_valid && rel !== m_rel_out) $fatal(1, "cycle %0d: release record differs", cycle);
      if (m_rel_valid) releases++;

      // port stand-ins see this cycle's grants
      for (int p = 0; p < UT_ORDER_PORTS; p++) begin
        prev_ready[p] = txb_ready[p];
        prev_grant[p] = gr_valid[p];
        if (gr_valid[p]) begin
          tx_busy[p] = $urandom_range(frame_min, frame_max);
        end else if (tx_busy[p] > 0) begin
          tx_busy[p]--;
        end
      end

      for (int s = 0; s < UT_STRATS; s++) begin
        if (pass_valid[s]) arrive_cycle[pass[s*ORD_W+ORD_SEQ_LSB+:SEQ_W]] = cycle;
      end
      model_step();
    end
  end

  always @(negedge clk) begin
    for (int p = 0; p < UT_ORDER_PORTS; p++) txb_ready[p] <= rst_n && (tx_busy[p] == 0);
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int unsigned seq_next = 1;

  function automatic logic [ORD_W-1:0] make_ord(int strat);
    logic [ORD_W-1:0] o;
    o = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    o[ORD_STRAT_LSB+:STRAT_W] = strat[STRAT_W-1:0];
    o[ORD_SEQ_LSB+:SEQ_W] = seq_next;
    seq_next++;
    return o;
  endfunction

  task automatic step();
    @(posedge clk);
    #1;
    pass_valid = '0;
  endtask

  task automatic put_pass(int s);
    pass_valid[s] = 1'b1;
    pass[s*ORD_W+:ORD_W] = make_ord(s);
  endtask

  task automatic map_all_to(int port);
    for (int s = 0; s < UT_STRATS; s++) session[s*SESSION_W+:SESSION_W] = port * SPP + s % SPP;
  endtask

  task automatic wait_idle();
    int guard = 0;
    step();
    while (guard < 2000) begin
      bit busy = 0;
      foreach (m_queue[s]) if (m_queue[s].size() > 0 || m_rel[s].size() > 0) busy = 1;
      for (int p = 0; p < UT_ORDER_PORTS; p++) if (tx_busy[p] != 0 || !txb_ready[p]) busy = 1;
      if (!busy) break;
      step();
      guard++;
    end
    step();
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  task automatic test_idle_grant();
    int earlier = latency_one;
    map_all_to(0);
    wait_idle();
    put_pass(3);
    step();
    wait_idle();
    if (latency_one != earlier + 1) $fatal(1, "order on an idle port was not granted next cycle");
  endtask

  // three strategies fire together once per frame time, so ties recur
  task automatic test_ties();
    int count[UT_STRATS];
    map_all_to(UT_ORDER_PORTS - 1);
    frame_min = 20;
    frame_max = 20;
    wait_idle();
    grant_log.delete();
    for (int round = 0; round < 12; round++) begin
      put_pass(1);
      put_pass(2);
      put_pass(5);
      repeat (22) step();
    end
    wait_idle();
    frame_min = 6;
    frame_max = 30;
    foreach (grant_log[k]) begin
      count[grant_log[k]]++;
      if (k > 0 && grant_log[k] == grant_log[k-1]) $fatal(1, "tie winner repeated: %p", grant_log);
    end
    if (count[1] < 4 || count[2] < 4 || count[5] < 4 || count[1] - count[5] > 1 ||
        count[5] - count[1] > 1) begin
      $fatal(1, "tied strategies not served alike: %p", grant_log);
    end
  endtask

  // every strategy saturates one port
  task automatic test_fairness();
    int g[UT_STRATS];
    int lo = 1 << 30;
    int hi = 0;
    int h[UT_STRATS];
    map_all_to(0);
    wait_idle();
    // queues stay full while refusals stay below one a cycle; shares are
    // counted only once every queue has filled
    for (int i = 0; i < 5000; i++) begin
      if (i == 1000) g = grants;
      for (int s = 0; s < UT_STRATS; s++) if ($urandom_range(0, 2 * UT_STRATS - 1) == 0) put_pass(s);
      step();
    end
    h = grants;
    wait_idle();
    for (int s = 0; s < UT_STRATS; s++) begin
      int n = h[s] - g[s];
      lo = (n < lo) ? n : lo;
      hi = (n > hi) ? n : hi;
    end
    if (hi - lo > 1 || lo < 10) $fatal(1, "round robin shares %0d to %0d", lo, hi);
  endtask

  task automatic test_random(int cycles);
    for (int i = 0; i < cycles; i++) begin
      if (i % 500 == 0) begin
        for (int s = 0; s < UT_STRATS; s++) begin
          session[s*SESSION_W+:SESSION_W] = $urandom_range(0, UT_SESSIONS - 1);
        end
      end
      for (int s = 0; s < UT_STRATS; s++) begin
        if ($urandom_range(0, 99) < 4) put_pass(s);
      end
      step();
    end
    wait_idle();
  endtask

  // reset in mid-traffic, then an order in the first cycle after it
  task automatic test_reset();
    int earlier;
    for (int i = 0; i < 300; i++) begin
      for (int s = 0; s < UT_STRATS; s++) if ($urandom_range(0, 99) < 5) put_pass(s);
      step();
    end
    rst_n = 1'b0;
    model_reset();
    repeat (3) step();
    rst_n = 1'b1;
    earlier = latency_one;
    put_pass(0);
    step();
    step();
    if (latency_one != earlier + 1) $fatal(1, "first order after reset was not granted at once");
    wait_idle();
  endtask

  task automatic model_reset();
    for (int p = 0; p < UT_ORDER_PORTS; p++) begin
      tx_busy[p] = 0;
      m_port_ptr[p] = 0;
      m_gr_valid[p] = 0;
      prev_ready[p] = 0;
      prev_grant[p] = 0;
    end
    for (int s = 0; s < UT_STRATS; s++) begin
      m_queue[s].delete();
      m_rel[s].delete();
      m_rj_valid[s] = 0;
    end
    m_rel_ptr = 0;
    m_rel_valid = 0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    pass_valid = '0;
    pass = '0;
    session = '0;
    model_reset();

    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    test_idle_grant();
    test_ties();
    test_fairness();
    frame_min = 1;
    frame_max = 3;
    test_random(5000);
    frame_min = 6;
    frame_max = 30;
    test_random(5000);
    if (rejects == 0 || releases != rejects) $fatal(1, "rejects %0d releases %0d", rejects, releases);
    test_reset();

    if (bypass_grants == 0) $fatal(1, "no order was granted in its arrival cycle");
    $display("PASS tb_sched grants=%0d rejects=%0d bypass=%0d", grants.sum(), rejects,
             bypass_grants);
    $finish;
  end

endmodule
