// ============================================================================
// tb_time.sv : nanosecond clock unit test
// ============================================================================

module tb_time;

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // ==========================================================================
  // Setup
  // ==========================================================================
  localparam WATCHDOG = 200000;
  localparam NOW_LATENCY = 2;
  localparam ADJUST_LATENCY = 2;
  localparam real CLOCK_MHZ = 322.265625;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [31:0] incr = '0;
  logic adjust_valid = 1'b0;
  logic [63:0] adjust = '0;

  wire [63:0] now;
  wire [STAMP_W-1:0] stamp;

  logic cfg_req = 1'b0;
  logic [CFG_W-1:0] cfg = '0;
  wire cfg_ack;
  wire cfg_err;
  wire [CFG_DATA_W-1:0] cfg_rdata;
  logic [UT_PORTS-1:0] stx_valid = '0;
  logic [UT_PORTS*STX_W-1:0] stx = '0;

  always #5 clk = ~clk;

  ut_time dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .incr_i        (incr),
      .adjust_valid_i(adjust_valid),
      .adjust_i      (adjust),
      .now_o         (now),
      .stamp_o       (stamp),
      .cfg_req_i     (cfg_req),
      .cfg_i         (cfg),
      .cfg_ack_o     (cfg_ack),
      .cfg_err_o     (cfg_err),
      .cfg_rdata_o   (cfg_rdata),
      .stx_valid_i   (stx_valid),
      .stx_i         (stx)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Cycle j is the j-th cycle after reset ends. The exact sum of increments
  // over cycles before j is kept in 8.24 fixed point, and now_o in cycle j
  // shows the sum as it stood NOW_LATENCY cycles earlier plus every
  // adjustment presented ADJUST_LATENCY or more cycles earlier. off_hist[j]
  // holds the adjustments presented before cycle j.
  int cyc = 0;
  int since_reset = -1;
  logic [127:0] sum_hist[0:7];
  logic [63:0] off_hist[0:7];
  logic [31:0] incr_prev;
  bit adjust_prev[0:1];
  logic [63:0] adjust_val_prev[0:1];
  int checked = 0;

  task automatic fail(input string msg);
    $display("FAIL tb_time cycle %0d: %s", cyc, msg);
    $fatal(1, msg);
  endtask

  function automatic logic [63:0] expected_now(input int j);
    logic [127:0] sum;
    if (j < NOW_LATENCY) return 64'd0;
    sum = sum_hist[(j-NOW_LATENCY)%8];
    return sum[87:24] + off_hist[(j-ADJUST_LATENCY+1)%8];
  endfunction

  // stimulus choices for the next cycle
  int incr_mode = 0;  // 0 hold, 1 random
  int adjust_pct = 0;
  bit force_adjust = 0;
  logic [63:0] force_value;

  always @(negedge clk) begin
    int j;
    #1;
    cyc++;
    if (cyc > WATCHDOG) fail("watchdog");
    if (!rst_n) begin
      since_reset = -1;
    end else begin
      since_reset++;
      j = since_reset;

      // model state at the start of cycle j
      if (j == 0) begin
        sum_hist[0] = '0;
        off_hist[0] = '0;
      end else begin
        sum_hist[j%8] = sum_hist[(j-1)%8] + {96'd0, incr_prev};
        off_hist[j%8] = off_hist[(j-1)%8];
        if (adjust_prev[0]) off_hist[j%8] = off_hist[j%8] + adjust_val_prev[0];
      end

      if (now !== expected_now(j))
        fail($sformatf("now %016x, expected %016x", now, expected_now(j)));
      if (stamp !== STAMP_W'(j)) fail($sformatf("stamp %0d, expected %0d", stamp, j % 65536));
      checked++;
    end

    // drive cycle j
    if (incr_mode == 1 && $urandom_range(99) < 3) incr <= $urandom;
    if (force_adjust) begin
      adjust_valid <= 1'b1;
      adjust <= force_value;
      force_adjust = 0;
    end else begin
      adjust_valid <= ($urandom_range(99) < adjust_pct);
      adjust <= {$urandom, $urandom};
    end
    #1;
    adjust_prev[1] = adjust_prev[0];
    adjust_val_prev[1] = adjust_val_prev[0];
    adjust_prev[0] = adjust_valid && rst_n;
    adjust_val_prev[0] = adjust;
    incr_prev = incr;
  end

  // The host registers present an adjustment in the cycle after its write,
  // which is also the first cycle of the write response. A read that follows
  // the response is performed two cycles later at the earliest and samples
  // now_o in that cycle, so the adjustment must be on now_o by then.
  initial begin
    if (ADJUST_LATENCY < 1 || ADJUST_LATENCY > NOW_LATENCY) $fatal(1, "adjustment latency out of range");
  end

  // One adjustment, with now_o checked against the value before it in the
  // cycle where a register read following the write can first sample it.
  task automatic adjust_step(input logic [63:0] value);
    logic [63:0] earlier;
    logic [63:0] step;
    @(negedge clk);
    #3;
    force_value  = value;
    force_adjust = 1;
    repeat (ADJUST_LATENCY) @(negedge clk);
    #3;
    earlier = now;
    @(negedge clk);
    #3;
    step = now - earlier - value;
    if (step != {56'd0, incr[31:24]} && step != {56'd0, incr[31:24]} + 64'd1)
      fail($sformatf("adjustment %016x moved now by %016x", value, now - earlier));
    repeat (6) @(posedge clk);
  endtask


  // ==========================================================================
  // Histogram reference and access
  // ==========================================================================
  // Reaction is counted pin to pin: the receive stamp is taken two cycles
  // after the deciding byte is on the pins, and the transmit stamp with the
  // Start character on the pins.
  localparam int PIN_TO_ARB = 2;
  localparam int BINS = HIST_BINS;
  localparam int CFG_TIMEOUT = 64;

  int unsigned hist_ref[UT_STRATS][BINS];
  int counted = 0;
  int offered = 0;
  int refused = 0;
  int port_next[UT_PORTS];

  function automatic int bin_of(int reaction);
    return (reaction > BINS - 1) ? BINS - 1 : reaction;
  endfunction

  // no acknowledge, error or data outside an answer
  always @(posedge clk) begin
    if (rst_n && !cfg_ack && (cfg_err || cfg_rdata != '0))
      fail("configuration error or data without acknowledge");
  end

  task automatic hist_access(input bit write, input int table_id, input int index, input bit admin,
                             input int strat, input int unit, input logic [31:0] data,
                             output bit acked, output bit err, output logic [31:0] rdata);
    int waited = 0;
    @(negedge clk);
    cfg <= '0;
    cfg[CFG_WRITE] <= write;
    cfg[CFG_TABLE_LSB+:4] <= table_id[3:0];
    cfg[CFG_INDEX_LSB+:16] <= index[15:0];
    cfg[CFG_STRAT_LSB+:STRAT_W] <= strat[STRAT_W-1:0];
    cfg[CFG_ADMIN] <= admin;
    cfg[CFG_UNIT_LSB+:5] <= unit[4:0];
    cfg[CFG_DATA_LSB+:32] <= data;
    cfg[CFG_DATA_LSB+32+:32] <= 32'hA5A5_5A5A;
    cfg_req <= 1'b1;
    acked = 0;
    err   = 0;
    rdata = '0;
    while (!acked && waited < CFG_TIMEOUT) begin
      @(posedge clk);
      #1;
      waited++;
      if (cfg_ack) begin
        acked = 1;
        err   = cfg_err;
        rdata = cfg_rdata[31:0];
        if (cfg_rdata[CFG_DATA_W-1:32] != '0) fail("read data above bit 31");
        if (err && cfg_rdata != '0) fail("refused access returned data");
      end
    end
    @(negedge clk);
    cfg_req <= 1'b0;
    @(posedge clk);
    #1;
    if (cfg_ack) fail("acknowledge longer than one cycle");
  endtask

  task automatic hist_expect(input bit write, input int index, input bit admin, input int strat,
                             input logic [31:0] data, input bit exp_err,
                             input logic [31:0] exp_rdata);
    bit acked;
    bit err;
    logic [31:0] rdata;
    hist_access(write, TBL_TIME_HIST, index, admin, strat, CFG_UNIT_TIME, data, acked, err, rdata);
    if (!acked) fail($sformatf("no answer to index %0d admin %0d strat %0d", index, admin, strat));
    if (err != exp_err)
      fail(
          $sformatf(
          "index %0d admin %0d strat %0d error %0d, expected %0d", index, admin, strat, err, exp_err
          ));
    if (!write && !exp_err && rdata != exp_rdata)
      fail($sformatf(
           "index %0d admin %0d strat %0d read %0d, expected %0d",
           index,
           admin,
           strat,
           rdata,
           exp_rdata
           ));
  endtask

  // every bin against the reference, through the admin window
  task automatic hist_check_all();
    longint total = 0;
    for (int s = 0; s < UT_STRATS; s++)
      for (int b = 0; b < BINS; b++) begin
        hist_expect(0, BINS * s + b, 1, 0, '0, 0, hist_ref[s][b]);
        total += hist_ref[s][b];
      end
  endtask

  function automatic logic [STX_W-1:0] make_record(int strat, int kind, bit abort, int reaction,
                                                   int dec_stamp);
    logic [STX_W-1:0] r = '0;
    r[STX_SESSION_LSB+:SESSION_W] = SESSION_W'($urandom);
    r[STX_SEQ_LSB+:SEQ_W] = $urandom;
    r[STX_LEN_LSB+:16] = 16'($urandom);
    r[STX_STRAT_LSB+:STRAT_W] = strat[STRAT_W-1:0];
    r[STX_KIND_LSB+:2] = kind[1:0];
    r[STX_ABORT] = abort;
    r[STX_PRICE_LSB+:PRICE_W] = $urandom;
    r[STX_QTY_LSB+:QTY_W] = $urandom;
    r[STX_CLORD_LSB+:32] = $urandom;
    r[STX_SOF_LSB+:STAMP_W] = 16'($urandom);
    r[STX_DEC_LSB+:STAMP_W] = 16'(dec_stamp);
    r[STX_TXC_LSB+:STAMP_W] = 16'(dec_stamp + reaction - PIN_TO_ARB);
    return r;
  endfunction

  // Stamps are 16 bits, so a reaction of 65,536 cycles or more cannot be
  // told from a short one and is not generated.
  function automatic int pick_reaction();
    int r = $urandom_range(99);
    if (r < 70) return $urandom_range(8, 20);
    if (r < 85) return $urandom_range(0, 40);
    if (r < 95) return $urandom_range(41, 65535);
    return BINS - 1 + $urandom_range(1);
  endfunction

  // Present one record on each chosen port in the same cycle. Counted ones
  // go into the reference.
  task automatic send_records(input logic [UT_PORTS-1:0] ports, input int strat, input int bin,
                              input int counted_pct);
    @(negedge clk);
    for (int p = 0; p < UT_PORTS; p++) begin
      stx_valid[p] <= ports[p];
      if (ports[p]) begin
        int s = (strat >= 0) ? strat : $urandom_range(UT_STRATS - 1);
        int reaction = (bin >= 0) ? bin : pick_reaction();
        int kind = KIND_ORDER;
        bit abort = 0;
        int pick = $urandom_range(99);
        if (pick >= counted_pct) begin
          if (pick % 3 == 0) kind = KIND_HOST;
          else if (pick % 3 == 1) kind = KIND_RETX;
          else abort = 1;
        end
        stx[p*STX_W+:STX_W] <= make_record(s, kind, abort, reaction, $urandom_range(65535));
        offered++;
        if (kind == KIND_ORDER && !abort) begin
          hist_ref[s][bin_of(reaction)]++;
          counted++;
        end
      end
    end
    @(negedge clk);
    stx_valid <= '0;
    stx <= {UT_PORTS * STX_W{1'b1}};
  endtask

  // Random traffic for a number of cycles. A port sends again only after
  // the minimum order frame (21 cycles), as a transmit unit can.
  task automatic record_traffic(input int cycles, input int gap_max, input int counted_pct);
    for (int p = 0; p < UT_PORTS; p++) port_next[p] = 0;
    for (int c = 0; c < cycles; c++) begin
      logic [UT_PORTS-1:0] ports = '0;
      @(negedge clk);
      for (int p = 0; p < UT_PORTS; p++) begin
        if (c >= port_next[p] && $urandom_range(gap_max) == 0) begin
          ports[p] = 1'b1;
          port_next[p] = c + 21;
        end
        stx_valid[p] <= ports[p];
        if (ports[p]) begin
          int s = $urandom_range(UT_STRATS - 1);
          int reaction = pick_reaction();
          int kind = KIND_ORDER;
          bit abort = 0;
          if ($urandom_range(99) >= counted_pct) begin
            if ($urandom_range(1)) kind = $urandom_range(1, 2);
            else abort = 1;
          end
          stx[p*STX_W+:STX_W] <= make_record(s, kind, abort, reaction, $urandom_range(65535));
          offered++;
          if (kind == KIND_ORDER && !abort) begin
            hist_ref[s][bin_of(reaction)]++;
            counted++;
          end
        end
      end
    end
    @(negedge clk);
    stx_valid <= '0;
    repeat (UT_PORTS + 4) @(negedge clk);
  endtask

  task automatic hist_scenarios();
    bit acked;
    bit err;
    logic [31:0] rdata;
    logic [UT_PORTS-1:0] all_ports = '1;

    // clear every bin, then read a few back
    for (int i = 0; i < UT_STRATS * BINS; i++) hist_expect(1, i, 1, 0, 32'd0, 0, '0);
    for (int s = 0; s < UT_STRATS; s++) for (int b = 0; b < BINS; b++) hist_ref[s][b] = 0;
    hist_check_all();

    // refused accesses change nothing
    hist_access(0, 1, 0, 1, 0, CFG_UNIT_TIME, '0, acked, err, rdata);
    if (!acked || !err) fail("table 1 not refused");
    hist_expect(1, UT_STRATS * BINS, 1, 0, 32'd7, 1, '0);
    hist_expect(0, UT_STRATS * BINS, 1, 0, '0, 1, '0);
    hist_expect(1, BINS, 0, 1, 32'd7, 1, '0);
    hist_expect(0, BINS + 3, 0, 2, '0, 1, '0);
    if (UT_STRATS < 16) hist_expect(1, 0, 0, UT_STRATS, 32'd7, 1, '0);
    refused += 6;
    // another unit's request is never answered
    hist_access(1, TBL_TIME_HIST, 0, 1, 0, CFG_UNIT_RISK, 32'd9, acked, err, rdata);
    if (acked) fail("histogram answered another unit's request");
    hist_check_all();

    // A strategy reaches its own bins only, with the bin as index.
    for (int s = 0; s < UT_STRATS; s++) begin
      int b = $urandom_range(BINS - 1);
      logic [31:0] v = $urandom;
      hist_expect(1, b, 0, s, v, 0, '0);
      hist_ref[s][b] = v;
      hist_expect(0, b, 0, s, '0, 0, v);
      hist_expect(0, BINS * s + b, 1, 0, '0, 0, v);
    end
    hist_check_all();
    // admin writes reach every strategy's bins
    for (int i = 0; i < 40; i++) begin
      int s = $urandom_range(UT_STRATS - 1);
      int b = $urandom_range(BINS - 1);
      logic [31:0] v = (i < 4) ? 32'hFFFF_FFFF : $urandom;
      hist_expect(1, BINS * s + b, 1, 0, v, 0, '0);
      hist_ref[s][b] = v;
      hist_expect(0, b, 0, s, '0, 0, v);
    end

    // a bin at 2^32-1 wraps to 0
    hist_expect(1, BINS * 1 + 12, 1, 0, 32'hFFFF_FFFF, 0, '0);
    hist_ref[1][12] = 32'hFFFF_FFFF;
    send_records(1, 1, 12, 100);
    repeat (4) @(negedge clk);
    hist_expect(0, 12, 0, 1, '0, 0, 32'd0);

    // clear again through the strategy windows
    for (int s = 0; s < UT_STRATS; s++)
      for (int b = 0; b < BINS; b++) begin
        hist_expect(1, b, 0, s, 32'd0, 0, '0);
        hist_ref[s][b] = 0;
      end
    hist_check_all();

    // every port in one cycle, all on one bin, so that the updates run back
    // to back through the forwarding path
    for (int i = 0; i < 20; i++) begin
      send_records(all_ports, i % UT_STRATS, $urandom_range(6, 14), 100);
      repeat (UT_PORTS + 2) @(negedge clk);
    end
    // every port in one cycle, random bins and strategies, some not counted
    for (int i = 0; i < 40; i++) begin
      send_records(all_ports, -1, -1, 70);
      repeat (21) @(negedge clk);
    end
    // two bins alternating, then one bin from two ports every cycle
    for (int i = 0; i < 10; i++) begin
      send_records(UT_PORTS'(3), 0, 9, 100);
      send_records(UT_PORTS'(12), 0, 10, 100);
      repeat (21) @(negedge clk);
    end
    hist_check_all();

    // random traffic, with strategy access to bins and a reset-free run
    record_traffic(4000, 30, 85);
    hist_check_all();
    record_traffic(3000, 2, 90);

    // A configuration access during traffic waits for a free cycle. Bins of
    // the last strategy are left alone by the traffic below.
    fork
      begin
        for (int i = 0; i < UT_PORTS; i++) port_next[i] = 0;
        for (int c = 0; c < 2000; c++) begin
          logic [UT_PORTS-1:0] ports = '0;
          @(negedge clk);
          for (int p = 0; p < UT_PORTS; p++) begin
            if (c >= port_next[p] && $urandom_range(3) == 0) begin
              ports[p] = 1'b1;
              port_next[p] = c + 21;
            end
            stx_valid[p] <= ports[p];
            if (ports[p]) begin
              int s = $urandom_range(UT_STRATS - 2);
              int reaction = pick_reaction();
              stx[p*STX_W+:STX_W] <= make_record(s, KIND_ORDER, 0, reaction, $urandom_range(65535));
              offered++;
              hist_ref[s][bin_of(reaction)]++;
              counted++;
            end
          end
        end
        @(negedge clk);
        stx_valid <= '0;
      end
      begin
        for (int i = 0; i < 120; i++) begin
          int b = $urandom_range(BINS - 1);
          logic [31:0] v = $urandom;
          hist_expect(1, b, 0, UT_STRATS - 1, v, 0, '0);
          hist_ref[UT_STRATS-1][b] = v;
          hist_expect(0, BINS * (UT_STRATS - 1) + b, 1, 0, '0, 0, v);
        end
      end
    join
    repeat (UT_PORTS + 4) @(negedge clk);
    hist_check_all();

    // Reset drops held records, keeps the bins and answers no request. A
    // request held across the end of reset is served after it, and records
    // in the first cycle after reset count.
    hist_expect(1, BINS * 2 + 5, 1, 0, 32'd100, 0, '0);
    hist_ref[2][5] = 100;
    @(negedge clk);
    stx_valid <= '1;
    for (int p = 0; p < UT_PORTS; p++)
      stx[p*STX_W+:STX_W] <= make_record(2, KIND_ORDER, 0, 5, $urandom_range(65535));
    #3;
    rst_n = 1'b0;
    cfg <= '0;
    cfg[CFG_INDEX_LSB+:16] <= 16'(BINS * 2 + 5);
    cfg[CFG_ADMIN] <= 1'b1;
    cfg[CFG_UNIT_LSB+:5] <= CFG_UNIT_TIME;
    cfg_req <= 1'b1;
    repeat (3) begin
      @(posedge clk);
      #1;
      if (cfg_ack || cfg_err || cfg_rdata != '0) fail("histogram answered in reset");
    end
    @(negedge clk);
    stx_valid <= '0;
    rst_n = 1'b1;
    begin
      int waited = 0;
      while (!cfg_ack && waited < CFG_TIMEOUT) begin
        @(posedge clk);
        #1;
        waited++;
      end
      if (!cfg_ack || cfg_err || cfg_rdata[31:0] != 32'd100)
        fail($sformatf(
             "read across reset: ack %0d error %0d data %0d", cfg_ack, cfg_err, cfg_rdata[31:0]));
    end
    @(negedge clk);
    cfg_req <= 1'b0;
    send_records('1, 2, 5, 100);
    repeat (UT_PORTS + 4) @(negedge clk);
    hist_expect(0, 5, 0, 2, '0, 0, 100 + UT_PORTS);
    hist_ref[2][5] = 100 + UT_PORTS;

    // totals: clear, count, and sum what the bins hold
    for (int s = 0; s < UT_STRATS; s++)
      for (int b = 0; b < BINS; b++) begin
        hist_expect(1, BINS * s + b, 1, 0, 32'd0, 0, '0);
        hist_ref[s][b] = 0;
      end
    begin
      int counted_before = counted;
      int offered_before = offered;
      longint total = 0;
      record_traffic(3000, 1, 80);
      for (int s = 0; s < UT_STRATS; s++)
      for (int b = 0; b < BINS; b++) begin
        hist_access(0, TBL_TIME_HIST, BINS * s + b, 1, 0, CFG_UNIT_TIME, '0, acked, err, rdata);
        if (!acked || err || rdata != hist_ref[s][b])
          fail($sformatf("strategy %0d bin %0d read %0d, expected %0d", s, b, rdata, hist_ref[s][b]
               ));
        total += rdata;
      end
      if (total != counted - counted_before)
        fail($sformatf("bins hold %0d, %0d records counted", total, counted - counted_before));
      if (counted < 1000 || offered - counted < 100)
        fail($sformatf("too little traffic: %0d counted of %0d", counted, offered));
      $display("tb_time: records %0d counted %0d, last run %0d of %0d in the bins, refused %0d",
               offered, counted, total, offered - offered_before, refused);
    end
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  initial begin
    real ns_per_cycle;
    real expected_ns;
    real error_ns;
    longint start_check;

    adjust_prev[0] = 0;
    adjust_prev[1] = 0;

    // default rate from the clock frequency, rounded to 8.24
    ns_per_cycle = 1000.0 / CLOCK_MHZ;
    incr = 32'($rtoi(ns_per_cycle * 16777216.0 + 0.5));
    if (incr != 32'h031A_6032) fail($sformatf("default increment %08x", incr));

    repeat (3) @(negedge clk);
    rst_n <= 1'b1;

    // rate and stamp wrap over 70,000 cycles
    while (since_reset < 70000) @(posedge clk);
    @(negedge clk);
    #3;
    expected_ns = real'(since_reset - NOW_LATENCY) * ns_per_cycle;
    error_ns = real'(now) - expected_ns;
    if (error_ns > 0.001 || error_ns < -1.001)
      fail($sformatf("now %0d ns after %0d cycles, expected %.3f", now, since_reset, expected_ns));

    // signed adjustments in turn, as the host writes them
    adjust_step(64'h0000_0001_0000_0000);
    adjust_step(64'hFFFF_FFFF_0000_0000);
    adjust_step(-64'sd1000);
    adjust_step(64'd1000);
    adjust_step(64'd0);

    // random rates and adjustments, some back to back
    incr_mode  = 1;
    adjust_pct = 10;
    repeat (5000) @(posedge clk);
    adjust_pct = 60;
    repeat (2000) @(posedge clk);
    adjust_pct = 100;
    repeat (20) @(posedge clk);
    adjust_pct = 0;
    repeat (50) @(posedge clk);

    // Park the low word of now just under 2^32 so that the output sum
    // carries into the high word for the rest of the run.
    for (int k = 0; k < 3; k++) begin
      @(negedge clk);
      #3;
      force_value  = {32'd0, 32'hFFFF_F000 - expected_now(since_reset) [31:0]};
      force_adjust = 1;
      repeat (400) @(posedge clk);
    end

    // reset in mid-run, then the clock restarts from zero
    @(negedge clk);
    #3;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    adjust_pct = 5;
    repeat (3000) @(posedge clk);

    // reaction histograms
    adjust_pct = 0;
    hist_scenarios();

    $display("PASS tb_time cycles %0d checked %0d", cyc, checked);
    $finish;
  end

endmodule
