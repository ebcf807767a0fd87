// ============================================================================
// ut_host_evt_stamp.v : cycle stamp to nanosecond conversion
// ============================================================================

module ut_host_evt_stamp (
    clk,
    enable_i,
    stamp_i,
    cycle_i,
    now_i,
    incr_i,
    ns_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // receive and transmit stamp of one record
  localparam STAMPS = 2;

  input wire clk;
  input wire [STAMPS-1:0] enable_i;
  input wire [STAMPS*STAMP_W-1:0] stamp_i;
  input wire [STAMP_W-1:0] cycle_i;
  input wire [63:0] now_i;
  input wire [31:0] incr_i;
  output reg [STAMPS*64-1:0] ns_o;

  // ==========================================================================
  // Clock and increment, shared by both stamps
  // ==========================================================================
  reg [63:0] stm_now_s1;
  reg [31:0] stm_incr_s1;
  reg [63:0] stm_now_s2;
  reg [63:0] stm_now_s3;

  always @(posedge clk) begin
    stm_now_s1  <= now_i;
    stm_incr_s1 <= incr_i;
    stm_now_s2  <= stm_now_s1;
    stm_now_s3  <= stm_now_s2;
  end

  genvar stamp;
  generate
    for (stamp = 0; stamp < STAMPS; stamp = stamp + 1) begin : g_stamp

      // ======================================================================
      // Age in cycles
      // ======================================================================
      reg        stm_enable_s1;
      reg [15:0] stm_age_s1;

      always @(posedge clk) begin
        stm_enable_s1 <= enable_i[stamp];
        stm_age_s1    <= cycle_i - stamp_i[stamp*STAMP_W+:STAMP_W];
      end

      // ======================================================================
      // Partial products, 16 by 16 bits each
      // ======================================================================
      reg         stm_enable_s2;
      reg  [15:0] stm_low_s2;
      reg  [31:0] stm_high_s2;

      // Bits 15:0 of the low product only reach the fraction.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] stm_low_product = stm_age_s1 * stm_incr_s1[15:0];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        stm_enable_s2 <= stm_enable_s1;
        stm_low_s2    <= stm_low_product[31:16];
        stm_high_s2   <= stm_age_s1 * stm_incr_s1[31:16];
      end

      // ======================================================================
      // Whole nanoseconds of the age
      // ======================================================================
      // The product is below 2^48, so bits 47:16 are one 32-bit sum and the
      // 24 fraction bits are dropped.
      reg         stm_enable_s3;
      reg  [23:0] stm_delta_s3;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] stm_upper = stm_high_s2 + {16'd0, stm_low_s2};
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        stm_enable_s3 <= stm_enable_s2;
        stm_delta_s3  <= stm_upper[31:8];
      end

      // ======================================================================
      // Subtract from the clock, low half then high half
      // ======================================================================
      reg        stm_enable_s4;
      reg [32:0] stm_low_s4;
      reg [31:0] stm_high_s4;

      always @(posedge clk) begin
        stm_enable_s4 <= stm_enable_s3;
        stm_low_s4    <= {1'b0, stm_now_s3[31:0]} - {9'd0, stm_delta_s3};
        stm_high_s4   <= stm_now_s3[63:32];
      end

      always @(posedge clk) begin
        if (stm_enable_s4) begin
          ns_o[stamp*64+:64] <= {stm_high_s4 - {31'd0, stm_low_s4[32]}, stm_low_s4[31:0]};
        end else begin
          ns_o[stamp*64+:64] <= 64'd0;
        end
      end
    end
  endgenerate

endmodule
