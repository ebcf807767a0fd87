// ============================================================================
// ut_time_chk.sv : nanosecond clock assertions
// ============================================================================

module ut_time_chk (
    clk,
    rst_n,
    incr_i,
    adjust_valid_i,
    now_o,
    stamp_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [31:0] incr_i;
  input logic adjust_valid_i;
  input logic [63:0] now_o;
  input logic [STAMP_W-1:0] stamp_o;

  // cycles since the last reset, adjustment or rate change
  logic [ 3:0] chk_quiet;
  logic [31:0] chk_incr_prev;
  logic [63:0] chk_now_prev;

  always_ff @(posedge clk) begin
    chk_incr_prev <= incr_i;
    chk_now_prev  <= now_o;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_quiet <= '0;
    end else if (adjust_valid_i || (incr_i != chk_incr_prev)) begin
      chk_quiet <= '0;
    end else if (chk_quiet != 4'hF) begin
      chk_quiet <= chk_quiet + 1'b1;
    end
  end

  wire [63:0] chk_step = now_o - chk_now_prev;

  a_stamp_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> stamp_o == $past(
      stamp_o
  ) + 1'b1);

  // Without adjustments the clock moves by the integer part of the increment
  // or one more.
  a_now_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_quiet >= 4'd6) && (incr_i == chk_incr_prev) |->
      (chk_step == {56'd0, incr_i[31:24]}) || (chk_step == {56'd0, incr_i[31:24]} + 64'd1));

endmodule

bind ut_time ut_time_chk ut_time_chk_i (
    .clk           (clk),
    .rst_n         (rst_n),
    .incr_i        (incr_i),
    .adjust_valid_i(adjust_valid_i),
    .now_o         (now_o),
    .stamp_o       (stamp_o)
);
