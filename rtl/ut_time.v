// ============================================================================
// ut_time.v : nanosecond clock and cycle stamp
// ============================================================================

module ut_time (
    clk,
    rst_n,
    incr_i,
    adjust_valid_i,
    adjust_i,
    now_o,
    stamp_o,
    cfg_req_i,
    cfg_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    stx_valid_i,
    stx_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [31:0] incr_i;
  input wire adjust_valid_i;
  input wire [63:0] adjust_i;
  output wire [63:0] now_o;
  output reg [STAMP_W-1:0] stamp_o;
  input wire cfg_req_i;
  input wire [CFG_W-1:0] cfg_i;
  output wire cfg_ack_o;
  output wire cfg_err_o;
  output wire [CFG_DATA_W-1:0] cfg_rdata_o;
  input wire [UT_PORTS-1:0] stx_valid_i;
  input wire [UT_PORTS*STX_W-1:0] stx_i;

  // ==========================================================================
  // Constants
  // ==========================================================================
  // Nanoseconds per cycle at 322.265625 MHz in 8.24 fixed point, rounded:
  // 2^24 * 1e9 / 322265625 = 52060209.648. The host loads it into TIME_INCR
  // at reset, and the residual error is under 0.02 ppm.
  localparam [31:0] TIME_INCR_RESET = 32'h031A_6032;

  localparam FRAC_W = 24;
  localparam LOW_W = 32;
  localparam HIGH_W = 64 + FRAC_W - LOW_W;

  // ==========================================================================
  // Free-running accumulator
  // ==========================================================================
  // The 88-bit count is split after bit 31. The upper 56 bits keep their
  // successor ready, so a carry out of the low word only selects it and no
  // adder is longer than 33 bits.
  reg [LOW_W-1:0] time_low_q;
  reg [HIGH_W-1:0] time_high_q;
  reg [HIGH_W-1:0] time_high_inc_q;

  wire [LOW_W:0] time_low_sum = {1'b0, time_low_q} + {1'b0, incr_i};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_low_q      <= {LOW_W{1'b0}};
      time_high_q     <= {HIGH_W{1'b0}};
      time_high_inc_q <= {{(HIGH_W - 1) {1'b0}}, 1'b1};
    end else begin
      time_low_q <= time_low_sum[LOW_W-1:0];
      if (time_low_sum[LOW_W]) begin
        time_high_q     <= time_high_inc_q;
        time_high_inc_q <= time_high_inc_q + 1'b1;
      end
    end
  end

  wire [63:0] time_base = {time_high_q, time_low_q[LOW_W-1:FRAC_W]};

  // ==========================================================================
  // Offset from host adjustments
  // ==========================================================================
  // An adjustment reaches now_o two cycles after it is presented, with the
  // base of the same cycle, so that a clock read following the write response
  // sees it. The carry out of the low half reaches the high half a cycle
  // later, and the output sum adds the pending carry, so that no adder is
  // longer than 34 bits.
  reg  [31:0] time_offset_lo_q;
  reg  [31:0] time_offset_hi_q;
  reg         time_offset_carry_q;

  wire [31:0] time_adjust_lo = adjust_valid_i ? adjust_i[31:0] : 32'd0;
  wire [31:0] time_adjust_hi = adjust_valid_i ? adjust_i[63:32] : 32'd0;
  wire [32:0] time_offset_lo_sum = {1'b0, time_offset_lo_q} + {1'b0, time_adjust_lo};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_offset_lo_q    <= 32'd0;
      time_offset_hi_q    <= 32'd0;
      time_offset_carry_q <= 1'b0;
    end else begin
      time_offset_lo_q    <= time_offset_lo_sum[31:0];
      time_offset_hi_q    <= time_offset_hi_q + time_adjust_hi + {31'd0, time_offset_carry_q};
      time_offset_carry_q <= time_offset_lo_sum[32];
    end
  end

  // ==========================================================================
  // Output sum
  // ==========================================================================
  // The low half carries 0 to 2 into the high half in the second stage.
  reg [33:0] time_now_lo_s1;
  reg [31:0] time_now_hi_s1;
  reg [31:0] time_now_lo_s2;
  reg [31:0] time_now_hi_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_now_lo_s1 <= 34'd0;
      time_now_hi_s1 <= 32'd0;
      time_now_lo_s2 <= 32'd0;
      time_now_hi_s2 <= 32'd0;
    end else begin
      time_now_lo_s1 <= {2'b0, time_base[31:0]} + {2'b0, time_offset_lo_q} + {2'b0, time_adjust_lo};
      time_now_hi_s1 <= time_base[63:32] + time_offset_hi_q + time_adjust_hi +
          {31'd0, time_offset_carry_q};
      time_now_lo_s2 <= time_now_lo_s1[31:0];
      time_now_hi_s2 <= time_now_hi_s1 + {30'd0, time_now_lo_s1[33:32]};
    end
  end

  assign now_o = {time_now_hi_s2, time_now_lo_s2};

  // ==========================================================================
  // Cycle stamp
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_o <= {STAMP_W{1'b0}};
    end else begin
      stamp_o <= stamp_o + 1'b1;
    end
  end

  // ==========================================================================
  // Reaction histograms
  // ==========================================================================
  ut_time_hist u_hist (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_req_i  (cfg_req_i),
      .cfg_i      (cfg_i),
      .cfg_ack_o  (cfg_ack_o),
      .cfg_err_o  (cfg_err_o),
      .cfg_rdata_o(cfg_rdata_o),
      .stx_valid_i(stx_valid_i),
      .stx_i      (stx_i)
  );

endmodule
