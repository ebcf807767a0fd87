// ============================================================================
// ut_time_chk.sv : nanosecond clock assertions
// ============================================================================

module ut_time_chk (
    clk,
    rst_n,
    incr_i,
    adjust_valid_i,
    adjust_i,
    now_o,
    stamp_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [31:0] incr_i;
  input logic adjust_valid_i;
  input logic [63:0] adjust_i;
  input logic [63:0] now_o;
  input logic [STAMP_W-1:0] stamp_o;

  // cycles since the last reset or rate change
  logic [ 3:0] chk_quiet;
  logic [31:0] chk_incr_prev;
  logic [63:0] chk_now_prev;
  logic [63:0] chk_adjust_s1;
  logic [63:0] chk_adjust_s2;

  always_ff @(posedge clk) begin
    chk_incr_prev <= incr_i;
    chk_now_prev  <= now_o;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_quiet <= '0;
    end else if (incr_i != chk_incr_prev) begin
      chk_quiet <= '0;
    end else if (chk_quiet != 4'hF) begin
      chk_quiet <= chk_quiet + 1'b1;
    end
  end

  // adjustment as it lands on now_o
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_adjust_s1 <= '0;
      chk_adjust_s2 <= '0;
    end else begin
      chk_adjust_s1 <= adjust_valid_i ? adjust_i : '0;
      chk_adjust_s2 <= chk_adjust_s1;
    end
  end

  wire [63:0] chk_step = now_o - chk_now_prev - chk_adjust_s2;

  a_stamp_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> stamp_o == $past(
      stamp_o
  ) + 1'b1);

  // At a steady rate the clock moves by the integer part of the increment or
  // one more, plus the adjustment presented two cycles earlier, which a
  // register read following the write response must already see.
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
    .adjust_i      (adjust_i),
    .now_o         (now_o),
    .stamp_o       (stamp_o)
);

// ============================================================================
// Reaction histogram assertions
// ============================================================================

module ut_time_hist_chk (
    clk,
    rst_n,
    cfg_req_i,
    cfg_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    stx_valid_i,
    stx_i,
    hist_pend_q,
    hist_grant,
    hist_issue,
    hist_issue_addr,
    hist_we,
    hist_addr_s1,
    hist_valid_s1,
    hist_fwd_s1
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam ADDR_W = $clog2(UT_STRATS * HIST_BINS);

  input logic clk;
  input logic rst_n;
  input logic cfg_req_i;
  input logic [CFG_W-1:0] cfg_i;
  input logic cfg_ack_o;
  input logic cfg_err_o;
  input logic [CFG_DATA_W-1:0] cfg_rdata_o;
  input logic [UT_PORTS-1:0] stx_valid_i;
  input logic [UT_PORTS*STX_W-1:0] stx_i;
  input logic [UT_PORTS-1:0] hist_pend_q;
  input logic [UT_PORTS-1:0] hist_grant;
  input logic hist_issue;
  input logic [ADDR_W-1:0] hist_issue_addr;
  input logic hist_we;
  input logic [ADDR_W-1:0] hist_addr_s1;
  input logic hist_valid_s1;
  input logic hist_fwd_s1;

  // --------------------------------------------------------------------------
  // Record capture
  // --------------------------------------------------------------------------
  logic [UT_PORTS-1:0] chk_counted;
  always_comb begin
    for (int p = 0; p < UT_PORTS; p++) begin
      chk_counted[p] = stx_valid_i[p] && !stx_i[p*STX_W+STX_ABORT] &&
          (stx_i[p*STX_W+STX_KIND_LSB+:2] == KIND_ORDER);
    end
  end

  // a counted record never overwrites one that is still held
  a_no_record_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_counted & hist_pend_q & ~hist_grant) == '0);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      hist_grant
  ) && ((hist_grant & ~hist_pend_q) == '0));

  a_records_first :
  assert property (@(posedge clk) disable iff (!rst_n) hist_pend_q != '0 |-> hist_grant != '0);

  // --------------------------------------------------------------------------
  // Read-modify-write
  // --------------------------------------------------------------------------
  a_forward_same_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_issue && hist_we && (hist_issue_addr == hist_addr_s1) |=> hist_valid_s1 && hist_fwd_s1);

  a_forward_only_same_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_issue && !(hist_we && (hist_issue_addr == hist_addr_s1)) |=> !hist_fwd_s1);

  // --------------------------------------------------------------------------
  // Configuration bus
  // --------------------------------------------------------------------------
  wire chk_mine = cfg_req_i && (cfg_i[CFG_UNIT_LSB+:5] == CFG_UNIT_TIME);

  a_cfg_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack_o |-> $past(chk_mine));

  a_cfg_count_only :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_rdata_o[CFG_DATA_W-1:32] == '0);

endmodule

bind ut_time_hist ut_time_hist_chk ut_time_hist_chk_i (.*);
