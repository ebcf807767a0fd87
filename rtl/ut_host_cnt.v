// ============================================================================
// ut_host_cnt.v : per-strategy order, reject and ring counters
// ============================================================================

module ut_host_cnt (
    clk,
    rst_n,
    rd_en_i,
    rd_window_i,
    rd_word_i,
    rd_data_o,
    stx_valid_i,
    stx_i,
    lf_valid_i,
    lf_i,
    risk_rj_valid_i,
    risk_rj_i,
    sched_rj_valid_i,
    sched_rj_i,
    strat_extra_i,
    strat_leg_miss_i,
    ring_drop_i,
    strat_late_fail_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam WIN_W = AXIL_ADDR_W - WINDOW_SHIFT;
  localparam OFFSET_W = WINDOW_SHIFT;
  localparam WORD_W = OFFSET_W - 2;
  localparam STRAT_IDX_W = $clog2(UT_STRATS);
  localparam OP = UT_ORDER_PORTS;
  localparam FP = UT_FEED_PORTS;
  localparam DROP_W = 5;
  localparam RJL = UT_FEEDS;
  localparam REASONS = 10;
  localparam CNT_WORDS = 32;
  localparam CNT_SPAN = 7;

  // word indices within the counter block at REG_S_ORDERS
  localparam integer W_ORDERS = {27'd0, REG_S_ORDERS[CNT_SPAN-1:2]};
  localparam integer W_REJECTS = {27'd0, REG_S_REJECTS[CNT_SPAN-1:2]};
  localparam integer W_EXTRA = {27'd0, REG_S_EXTRA[CNT_SPAN-1:2]};
  localparam integer W_LEG_MISS = {27'd0, REG_S_LEG_MISS[CNT_SPAN-1:2]};
  localparam integer W_ABORTED = {27'd0, REG_S_ABORTED[CNT_SPAN-1:2]};
  localparam integer W_LATE_FAIL = {27'd0, REG_S_LATE_FAIL[CNT_SPAN-1:2]};
  localparam integer W_RING_DROP = {27'd0, REG_S_RING_DROP[CNT_SPAN-1:2]};
  localparam integer W_REASON0 = {27'd0, REG_S_REASON0[CNT_SPAN-1:2]};

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire rd_en_i;
  input wire [WIN_W-1:0] rd_window_i;
  input wire [WORD_W-1:0] rd_word_i;
  output reg [31:0] rd_data_o;

  // Feed ports carry no session frames, so only order-port bits are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [UT_PORTS-1:0] stx_valid_i;
  input wire [UT_PORTS*STX_W-1:0] stx_i;
  input wire [UT_PORTS-1:0] lf_valid_i;
  input wire [UT_PORTS*EV_W-1:0] lf_i;
  input wire [UT_STRATS*RJL*RJ_W-1:0] risk_rj_i;
  input wire [UT_STRATS*RJ_W-1:0] sched_rj_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [UT_STRATS*RJL-1:0] risk_rj_valid_i;
  input wire [UT_STRATS-1:0] sched_rj_valid_i;
  input wire [UT_STRATS-1:0] strat_extra_i;
  input wire [UT_STRATS-1:0] strat_leg_miss_i;
  input wire [UT_STRATS*DROP_W-1:0] ring_drop_i;
  output wire [UT_STRATS-1:0] strat_late_fail_o;

  // ==========================================================================
  // Counters
  // ==========================================================================
  wire [UT_STRATS*CNT_WORDS*32-1:0] cnt_view;

  genvar s;
  genvar r;
  generate
    for (s = 0; s < UT_STRATS; s = s + 1) begin : g_strat
      reg     [            31:0] orders_q;
      reg     [            31:0] rejects_q;
      reg     [            31:0] extra_q;
      reg     [            31:0] leg_miss_q;
      reg     [            31:0] aborted_q;
      reg     [            31:0] late_fail_q;
      reg     [            31:0] ring_drop_q;
      reg     [             3:0] sent_n;
      reg     [             3:0] aborted_n;
      reg     [             3:0] late_n;
      reg     [             1:0] risk_n;
      wire    [             3:0] sched_reason = sched_rj_i[s*RJ_W+RJ_REASON_LSB+:4];
      wire    [CNT_WORDS*32-1:0] view;
      integer                    o;
      integer                    lane;

      // frames and late fails of this strategy on every order port
      always @* begin
        sent_n    = 4'd0;
        aborted_n = 4'd0;
        late_n    = 4'd0;
        risk_n    = 2'd0;
        for (lane = 0; lane < RJL; lane = lane + 1) begin
          risk_n = risk_n + {1'b0, risk_rj_valid_i[s*RJL+lane]};
        end
        for (o = 0; o < OP; o = o + 1) begin
          if (stx_valid_i[FP+o] && stx_i[(FP+o)*STX_W+STX_KIND_LSB+:2] == KIND_ORDER &&
              stx_i[(FP+o)*STX_W+STX_STRAT_LSB+:STRAT_W] == s) begin
            if (stx_i[(FP+o)*STX_W+STX_ABORT]) begin
              aborted_n = aborted_n + 1'b1;
            end else begin
              sent_n = sent_n + 1'b1;
            end
          end
          if (lf_valid_i[FP+o] && lf_i[(FP+o)*EV_W+EV_STRAT_LSB+:STRAT_W] == s) begin
            late_n = late_n + 1'b1;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          orders_q    <= 32'd0;
          rejects_q   <= 32'd0;
          extra_q     <= 32'd0;
          leg_miss_q  <= 32'd0;
          aborted_q   <= 32'd0;
          late_fail_q <= 32'd0;
          ring_drop_q <= 32'd0;
        end else begin
          orders_q    <= orders_q + {28'd0, sent_n};
          aborted_q   <= aborted_q + {28'd0, aborted_n};
          late_fail_q <= late_fail_q + {28'd0, late_n};
          rejects_q   <= rejects_q + {30'd0, risk_n} + {31'd0, sched_rj_valid_i[s]};
          ring_drop_q <= ring_drop_q + {{(32 - DROP_W) {1'b0}}, ring_drop_i[s*DROP_W+:DROP_W]};
          if (strat_extra_i[s]) begin
            extra_q <= extra_q + 1'b1;
          end
          if (strat_leg_miss_i[s]) begin
            leg_miss_q <= leg_miss_q + 1'b1;
          end
        end
      end

      assign strat_late_fail_o[s] = (late_n != 4'd0);

      // rejects by reason
      for (r = 1; r <= REASONS; r = r + 1) begin : g_reason
        reg     [31:0] count_q;
        reg     [ 1:0] risk_hits;
        wire           sched_hit = sched_rj_valid_i[s] && (sched_reason == r);
        integer        hit_lane;

        always @* begin
          risk_hits = 2'd0;
          for (hit_lane = 0; hit_lane < RJL; hit_lane = hit_lane + 1) begin
            if (risk_rj_valid_i[s*RJL+hit_lane] &&
                risk_rj_i[(s*RJL+hit_lane)*RJ_W+RJ_REASON_LSB+:4] == r) begin
              risk_hits = risk_hits + 1'b1;
            end
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q <= 32'd0;
          end else begin
            count_q <= count_q + {30'd0, risk_hits} + {31'd0, sched_hit};
          end
        end

        assign view[(W_REASON0+r)*32+:32] = count_q;
      end

      assign view[W_ORDERS*32+:32] = orders_q;
      assign view[W_REJECTS*32+:32] = rejects_q;
      assign view[W_EXTRA*32+:32] = extra_q;
      assign view[W_LEG_MISS*32+:32] = leg_miss_q;
      assign view[W_ABORTED*32+:32] = aborted_q;
      assign view[W_LATE_FAIL*32+:32] = late_fail_q;
      assign view[W_RING_DROP*32+:32] = ring_drop_q;
      assign view[W_REASON0*32-1:(W_RING_DROP+1)*32] = {((W_REASON0 - W_RING_DROP - 1) * 32) {1'b0}};
      assign view[W_REASON0*32+:32] = 32'd0;
      assign view[CNT_WORDS*32-1:(W_REASON0+REASONS+1)*32] = {
        ((CNT_WORDS - W_REASON0 - REASONS - 1) * 32) {1'b0}
      };

      assign cnt_view[s*CNT_WORDS*32+:CNT_WORDS*32] = view;
    end
  endgenerate

  // ==========================================================================
  // Read select
  // ==========================================================================
  wire cnt_rd_hit = rd_en_i && (rd_window_i != {WIN_W{1'b0}}) &&
      (rd_word_i[WORD_W-1:CNT_SPAN-2] == REG_S_ORDERS[OFFSET_W-1:CNT_SPAN]);
  wire [STRAT_IDX_W-1:0] cnt_rd_strat = rd_window_i[STRAT_IDX_W-1:0] - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_o <= 32'd0;
    end else if (cnt_rd_hit) begin
      rd_data_o <= cnt_view[{cnt_rd_strat, rd_word_i[CNT_SPAN-3:0]}*32+:32];
    end else begin
      rd_data_o <= 32'd0;
    end
  end

endmodule
