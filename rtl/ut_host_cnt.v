// ============================================================================
// ut_host_cnt.v : strategy, port and feed counters in one RAM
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
    rx_frame_i,
    rx_bad_i,
    tx_frame_i,
    port_rx_drop_i,
    port_tx_refused_i,
    feed_oor_i,
    feed_msg_i,
    feed_dup_i,
    feed_gap_i,
    feed_unknown_i,
    feed_trunc_i,
    feed_age_i,
    strat_late_fail_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // Declared after the includes, so that the counts default to the build's.
  parameter STRAT_COUNT = UT_STRATS;
  parameter FEED_COUNT = UT_FEEDS;
  parameter FEED_PORT_COUNT = UT_FEED_PORTS;
  parameter ORDER_PORT_COUNT = UT_ORDER_PORTS;
  localparam WIN_W = AXIL_ADDR_W - WINDOW_SHIFT;
  localparam OFFSET_W = WINDOW_SHIFT;
  localparam WORD_W = OFFSET_W - 2;
  localparam S = STRAT_COUNT;
  localparam F = FEED_COUNT;
  localparam OP = ORDER_PORT_COUNT;
  localparam FP = FEED_PORT_COUNT;
  localparam P = FP + OP;
  localparam STRAT_IDX_W = $clog2(S);
  localparam DROP_W = 5;
  localparam RJL = F;
  localparam REASONS = 10;

  // counters of each block, in RAM order
  localparam STRAT_CNT = 7 + REASONS;
  localparam PORT_CNT = 5;
  localparam FEED_CNT = 7;
  localparam PORT_FIRST = S * STRAT_CNT;
  localparam FEED_FIRST = PORT_FIRST + P * PORT_CNT;
  localparam N = FEED_FIRST + F * FEED_CNT;
  localparam ADDR_W = $clog2(N);
  localparam [ADDR_W-1:0] LAST = N - 1;

  // strategy counters: the seven words from REG_S_ORDERS, then reasons 1 to 10
  localparam K_RING_DROP = 6;
  localparam K_REASON1 = 7;
  localparam [4:0] W_LAST_PLAIN = 5'd6;
  localparam [4:0] W_REASON1 = REG_S_REASON0[6:2] + 5'd1;
  localparam [4:0] W_REASON10 = REG_S_REASON0[6:2] + 5'd10;
  localparam [2:0] PORT_W_FIRST = PR_RX_FRAMES[4:2];
  localparam [3:0] FEED_W_FIRST = FR_OOR_COUNT[5:2];
  localparam [3:0] FEED_W_LAST = FR_AGE_COUNT[5:2];

  // A counter is flushed into the RAM at least every 3N/2 cycles, because a
  // host read takes at most one cycle in three. Its pending count is sized
  // for that many cycles of its own largest increment.
  localparam INC_W = DROP_W;
  localparam FLUSH_CYCLES = (3 * N + 1) / 2;
  localparam DROP_MOST = 2 + (RJL + 1) + 3 * F + 2 * OP;
  localparam PAD_W = $clog2(FLUSH_CYCLES * DROP_MOST + 1);

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire rd_en_i;
  input wire [WIN_W-1:0] rd_window_i;
  input wire [WORD_W-1:0] rd_word_i;
  output wire [31:0] rd_data_o;

  // Feed ports carry no session frames, so only order-port bits are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [P-1:0] stx_valid_i;
  input wire [P*STX_W-1:0] stx_i;
  input wire [P-1:0] lf_valid_i;
  input wire [P*EV_W-1:0] lf_i;
  input wire [S*RJL*RJ_W-1:0] risk_rj_i;
  input wire [S*RJ_W-1:0] sched_rj_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [S*RJL-1:0] risk_rj_valid_i;
  input wire [S-1:0] sched_rj_valid_i;
  input wire [F*S*WAY_CNT_W-1:0] strat_extra_i;
  input wire [F*S*WAY_CNT_W-1:0] strat_leg_miss_i;
  input wire [S*DROP_W-1:0] ring_drop_i;
  input wire [P-1:0] rx_frame_i;
  input wire [P-1:0] rx_bad_i;
  input wire [P-1:0] tx_frame_i;
  input wire [P-1:0] port_rx_drop_i;
  input wire [P-1:0] port_tx_refused_i;
  input wire [F-1:0] feed_oor_i;
  input wire [F-1:0] feed_msg_i;
  input wire [F-1:0] feed_dup_i;
  input wire [F-1:0] feed_gap_i;
  input wire [F-1:0] feed_unknown_i;
  input wire [F-1:0] feed_trunc_i;
  input wire [F-1:0] feed_age_i;
  output wire [S-1:0] strat_late_fail_o;

  integer i;
  genvar s;
  genvar r;
  genvar n;

  // largest increment of one counter in a cycle
  function automatic integer most_per_cycle;
    input integer index;
    integer word;
    begin
      word = index % STRAT_CNT;
      if (index >= PORT_FIRST) begin
        most_per_cycle = 1;
      end else if (word == K_RING_DROP) begin
        most_per_cycle = DROP_MOST;
      end else if (word == 1 || word >= K_REASON1) begin
        most_per_cycle = RJL + 1;
      end else if (word == 2 || word == 3) begin
        most_per_cycle = F * UT_WAYS;
      end else begin
        most_per_cycle = OP;
      end
    end
  endfunction

  // ==========================================================================
  // Increments of this cycle
  // ==========================================================================
  wire [N*INC_W-1:0] cnt_inc;

  generate
    for (s = 0; s < S; s = s + 1) begin : g_strat
      localparam integer BASE = s * STRAT_CNT;

      reg     [2:0] sent_n;
      reg     [2:0] aborted_n;
      reg     [2:0] late_n;
      reg     [1:0] risk_n;
      wire    [3:0] sched_reason = sched_rj_i[s*RJ_W+RJ_REASON_LSB+:4];
      integer       o;
      integer       lane;

      // frames and late fails of this strategy on every order port
      always @* begin
        sent_n    = 3'd0;
        aborted_n = 3'd0;
        late_n    = 3'd0;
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

      assign strat_late_fail_o[s] = (late_n != 3'd0);

      // extra and leg-miss ways of every feed
      reg     [INC_W-1:0] extra_n;
      reg     [INC_W-1:0] leg_miss_n;
      integer             feed;

      always @* begin
        extra_n    = {INC_W{1'b0}};
        leg_miss_n = {INC_W{1'b0}};
        for (feed = 0; feed < F; feed = feed + 1) begin
          extra_n = extra_n +
              {{(INC_W - WAY_CNT_W) {1'b0}}, strat_extra_i[(feed*S+s)*WAY_CNT_W+:WAY_CNT_W]};
          leg_miss_n = leg_miss_n +
              {{(INC_W - WAY_CNT_W) {1'b0}}, strat_leg_miss_i[(feed*S+s)*WAY_CNT_W+:WAY_CNT_W]};
        end
      end

      assign cnt_inc[(BASE+0)*INC_W+:INC_W] = {2'd0, sent_n};
      assign cnt_inc[(BASE+1)*INC_W+:INC_W] = {3'd0, risk_n} + {4'd0, sched_rj_valid_i[s]};
      assign cnt_inc[(BASE+2)*INC_W+:INC_W] = extra_n;
      assign cnt_inc[(BASE+3)*INC_W+:INC_W] = leg_miss_n;
      assign cnt_inc[(BASE+4)*INC_W+:INC_W] = {2'd0, aborted_n};
      assign cnt_inc[(BASE+5)*INC_W+:INC_W] = {2'd0, late_n};
      assign cnt_inc[(BASE+K_RING_DROP)*INC_W+:INC_W] = ring_drop_i[s*DROP_W+:DROP_W];

      // rejects by reason
      for (r = 1; r <= REASONS; r = r + 1) begin : g_reason
        reg     [1:0] risk_hits;
        wire          sched_hit = sched_rj_valid_i[s] && (sched_reason == r);
        integer       hit_lane;

        always @* begin
          risk_hits = 2'd0;
          for (hit_lane = 0; hit_lane < RJL; hit_lane = hit_lane + 1) begin
            if (risk_rj_valid_i[s*RJL+hit_lane] &&
                risk_rj_i[(s*RJL+hit_lane)*RJ_W+RJ_REASON_LSB+:4] == r) begin
              risk_hits = risk_hits + 1'b1;
            end
          end
        end

        assign cnt_inc[(BASE+K_REASON1+r-1)*INC_W+:INC_W] = {3'd0, risk_hits} + {4'd0, sched_hit};
      end
    end

    for (s = 0; s < P; s = s + 1) begin : g_port
      localparam integer BASE = PORT_FIRST + s * PORT_CNT;

      assign cnt_inc[(BASE+0)*INC_W+:INC_W] = {4'd0, rx_frame_i[s]};
      assign cnt_inc[(BASE+1)*INC_W+:INC_W] = {4'd0, rx_bad_i[s]};
      assign cnt_inc[(BASE+2)*INC_W+:INC_W] = {4'd0, tx_frame_i[s]};
      assign cnt_inc[(BASE+3)*INC_W+:INC_W] = {4'd0, port_rx_drop_i[s]};
      assign cnt_inc[(BASE+4)*INC_W+:INC_W] = {4'd0, port_tx_refused_i[s]};
    end

    for (s = 0; s < F; s = s + 1) begin : g_feed
      localparam integer BASE = FEED_FIRST + s * FEED_CNT;

      assign cnt_inc[(BASE+0)*INC_W+:INC_W] = {4'd0, feed_oor_i[s]};
      assign cnt_inc[(BASE+1)*INC_W+:INC_W] = {4'd0, feed_msg_i[s]};
      assign cnt_inc[(BASE+2)*INC_W+:INC_W] = {4'd0, feed_dup_i[s]};
      assign cnt_inc[(BASE+3)*INC_W+:INC_W] = {4'd0, feed_gap_i[s]};
      assign cnt_inc[(BASE+4)*INC_W+:INC_W] = {4'd0, feed_unknown_i[s]};
      assign cnt_inc[(BASE+5)*INC_W+:INC_W] = {4'd0, feed_trunc_i[s]};
      assign cnt_inc[(BASE+6)*INC_W+:INC_W] = {4'd0, feed_age_i[s]};
    end
  endgenerate

  // ==========================================================================
  // Host address to counter
  // ==========================================================================
  wire [4:0] cnt_strat_word = rd_word_i[4:0];
  wire [2:0] cnt_port_word = rd_word_i[2:0];
  wire [3:0] cnt_feed_word = rd_word_i[3:0];
  wire [WIN_W-1:0] cnt_rd_strat = rd_window_i - 1'b1;
  wire [WORD_W-4:0] cnt_rd_port = rd_word_i[WORD_W-1:3] - REG_PORT_BASE[OFFSET_W-1:5];
  wire [WORD_W-5:0] cnt_rd_feed = rd_word_i[WORD_W-1:4] - REG_FEED_BASE[OFFSET_W-1:6];

  wire cnt_strat_hit = (rd_window_i != {WIN_W{1'b0}}) &&
      (rd_word_i[WORD_W-1:5] == REG_S_ORDERS[OFFSET_W-1:7]) &&
      ((cnt_strat_word <= W_LAST_PLAIN) ||
       (cnt_strat_word >= W_REASON1 && cnt_strat_word <= W_REASON10));
  wire cnt_port_hit = (rd_window_i == {WIN_W{1'b0}}) &&
      (rd_word_i[WORD_W-1:3] >= REG_PORT_BASE[OFFSET_W-1:5]) &&
      ({{(32 - WORD_W + 3) {1'b0}}, cnt_rd_port} < P) && (cnt_port_word >= PORT_W_FIRST);
  wire cnt_feed_hit = (rd_window_i == {WIN_W{1'b0}}) &&
      (rd_word_i[WORD_W-1:4] >= REG_FEED_BASE[OFFSET_W-1:6]) &&
      ({{(32 - WORD_W + 4) {1'b0}}, cnt_rd_feed} < F) &&
      (cnt_feed_word >= FEED_W_FIRST) && (cnt_feed_word <= FEED_W_LAST);

  reg [ADDR_W-1:0] cnt_host_addr;

  always @* begin
    if (cnt_strat_hit) begin
      cnt_host_addr = {{(ADDR_W - WIN_W) {1'b0}}, cnt_rd_strat} * STRAT_CNT[ADDR_W-1:0] +
          ((cnt_strat_word <= W_LAST_PLAIN) ? {{(ADDR_W - 5) {1'b0}}, cnt_strat_word} :
           {{(ADDR_W - 5) {1'b0}}, cnt_strat_word - W_REASON1} + K_REASON1[ADDR_W-1:0]);
    end else if (cnt_port_hit) begin
      cnt_host_addr = PORT_FIRST[ADDR_W-1:0] + cnt_rd_port[ADDR_W-1:0] * PORT_CNT[ADDR_W-1:0] +
          {{(ADDR_W - 3) {1'b0}}, cnt_port_word - PORT_W_FIRST};
    end else begin
      cnt_host_addr = FEED_FIRST[ADDR_W-1:0] + cnt_rd_feed[ADDR_W-1:0] * FEED_CNT[ADDR_W-1:0] +
          {{(ADDR_W - 4) {1'b0}}, cnt_feed_word - FEED_W_FIRST};
    end
  end

  wire               cnt_host_s0 = rd_en_i && (cnt_strat_hit || cnt_port_hit || cnt_feed_hit);

  // ==========================================================================
  // Pending counts
  // ==========================================================================
  // Each cycle one counter is flushed: the host's when it reads one, else
  // the next in the sweep. Its pending count moves into the read-modify-write
  // and restarts from this cycle's increment.
  reg  [ ADDR_W-1:0] cnt_sweep_q;
  wire [ ADDR_W-1:0] cnt_addr_s0 = cnt_host_s0 ? cnt_host_addr : cnt_sweep_q;
  wire [N*PAD_W-1:0] cnt_delta;
  reg  [      N-1:0] cnt_stored_q;

  generate
    for (n = 0; n < N; n = n + 1) begin : g_delta
      localparam integer WIDTH = $clog2(FLUSH_CYCLES * most_per_cycle(n) + 1);

      reg  [WIDTH-1:0] delta_q;
      wire [INC_W-1:0] inc = cnt_inc[n*INC_W+:INC_W];
      wire             flush = (cnt_addr_s0 == n);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          delta_q <= {WIDTH{1'b0}};
        end else begin
          delta_q <= (flush ? {WIDTH{1'b0}} : delta_q) + {{(WIDTH - INC_W) {1'b0}}, inc};
        end
      end

      assign cnt_delta[n*PAD_W+:PAD_W] = {{(PAD_W - WIDTH) {1'b0}}, delta_q};
    end
  endgenerate

  reg [PAD_W-1:0] cnt_take;

  always @* begin
    cnt_take = {PAD_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if ({{(32 - ADDR_W) {1'b0}}, cnt_addr_s0} == i) begin
        cnt_take = cnt_take | cnt_delta[i*PAD_W+:PAD_W];
      end
    end
  end

  // ==========================================================================
  // Read-modify-write
  // ==========================================================================
  // A counter never written since reset reads as 0, so the RAM needs no
  // clearing pass.
  reg cnt_valid_s1;
  reg cnt_host_s1;
  reg [ADDR_W-1:0] cnt_addr_s1;
  reg [PAD_W-1:0] cnt_take_s1;
  reg cnt_stored_s1;
  reg cnt_fwd_s1;
  reg [31:0] cnt_fwd_data_s1;

  wire [31:0] cnt_rdata_s1;
  wire [31:0] cnt_base_s1 = cnt_fwd_s1 ? cnt_fwd_data_s1 : (cnt_stored_s1 ? cnt_rdata_s1 : 32'd0);
  wire [31:0] cnt_sum_s1 = cnt_base_s1 + {{(32 - PAD_W) {1'b0}}, cnt_take_s1};

  // The counter written in this cycle is read back stale, so its new value
  // is forwarded to the next cycle.
  wire cnt_fwd_s0 = cnt_valid_s1 && (cnt_addr_s1 == cnt_addr_s0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_sweep_q  <= {ADDR_W{1'b0}};
      cnt_stored_q <= {N{1'b0}};
      cnt_valid_s1 <= 1'b0;
      cnt_host_s1  <= 1'b0;
      cnt_fwd_s1   <= 1'b0;
    end else begin
      if (!cnt_host_s0) begin
        cnt_sweep_q <= (cnt_sweep_q == LAST) ? {ADDR_W{1'b0}} : cnt_sweep_q + 1'b1;
      end
      cnt_stored_q[cnt_addr_s0] <= 1'b1;
      cnt_valid_s1 <= 1'b1;
      cnt_host_s1 <= cnt_host_s0;
      cnt_fwd_s1 <= cnt_fwd_s0;
    end
  end

  always @(posedge clk) begin
    cnt_addr_s1     <= cnt_addr_s0;
    cnt_take_s1     <= cnt_take;
    cnt_stored_s1   <= cnt_stored_q[cnt_addr_s0];
    cnt_fwd_data_s1 <= cnt_sum_s1;
  end

  ut_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (N),
      .ADDR_W(ADDR_W)
  ) u_counts (
      .clk    (clk),
      .re_i   (1'b1),
      .raddr_i(cnt_addr_s0),
      .rdata_o(cnt_rdata_s1),
      .we_i   (cnt_valid_s1),
      .waddr_i(cnt_addr_s1),
      .wdata_i(cnt_sum_s1)
  );

  assign rd_data_o = cnt_host_s1 ? cnt_sum_s1 : 32'd0;

endmodule
