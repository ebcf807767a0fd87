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
  localparam ADJUST_LATENCY = 4;
  localparam real CLOCK_MHZ = 322.265625;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [31:0] incr = '0;
  logic adjust_valid = 1'b0;
  logic [63:0] adjust = '0;

  wire [63:0] now;
  wire [STAMP_W-1:0] stamp;

  always #5 clk = ~clk;

  ut_time dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .incr_i        (incr),
      .adjust_valid_i(adjust_valid),
      .adjust_i      (adjust),
      .now_o         (now),
      .stamp_o       (stamp)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Cycle j is the j-th cycle after reset ends. The exact sum of increments
  // over cycles before j is kept in 8.24 fixed point, and now_o in cycle j
  // shows the sum as it stood NOW_LATENCY cycles earlier plus every
  // adjustment presented ADJUST_LATENCY or more cycles earlier.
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
    return sum[87:24] + off_hist[(j-NOW_LATENCY)%8];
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
        if (j >= 2 && adjust_prev[1]) off_hist[j%8] = off_hist[j%8] + adjust_val_prev[1];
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

  // An adjustment presented in cycle a is first seen by the model in cycle
  // a+2, which places it on now_o in cycle a+ADJUST_LATENCY.
  initial begin
    if (ADJUST_LATENCY != NOW_LATENCY + 2) $fatal(1, "model latency constants disagree");
  end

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

    $display("PASS tb_time cycles %0d checked %0d", cyc, checked);
    $finish;
  end

endmodule
