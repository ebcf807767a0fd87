// ============================================================================
// ut_host_limits.v : per-strategy limit, kill and bank registers
// ============================================================================

module ut_host_limits (
    clk,
    rst_n,
    wr_en_i,
    wr_window_i,
    wr_word_i,
    wr_data_i,
    wr_strb_i,
    rd_en_i,
    rd_window_i,
    rd_word_i,
    rd_data_o,
    strat_slot_busy_i,
    strat_late_fail_i,
    bank_i,
    strat_pending_o,
    strat_session_o,
    strat_weight_o,
    strat_row_base_o,
    strat_row_count_o,
    strat_max_qty_o,
    strat_max_notional_o,
    strat_band_o,
    strat_max_exposure_o,
    strat_max_position_o,
    strat_bucket_rate_o,
    strat_bucket_depth_o,
    strat_kill_o,
    strat_ttl_o,
    strat_share_rate_o,
    strat_share_depth_o,
    bank_req_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // Declared after the includes, so that the counts default to the build's.
  parameter STRAT_COUNT = UT_STRATS;
  parameter FEED_COUNT = UT_FEEDS;
  localparam WIN_W = AXIL_ADDR_W - WINDOW_SHIFT;
  localparam OFFSET_W = WINDOW_SHIFT;
  localparam WORD_W = OFFSET_W - 2;
  localparam S = STRAT_COUNT;
  localparam F = FEED_COUNT;
  localparam STRAT_IDX_W = $clog2(S);
  localparam STRAT_WORDS = STRAT_STRIDE / 4;
  localparam STRAT_SPAN = $clog2(STRAT_STRIDE * S);
  localparam integer ROWS_PER_STRAT = UT_SLOT_ROWS / S;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire wr_en_i;
  input wire [WIN_W-1:0] wr_window_i;
  input wire [WORD_W-1:0] wr_word_i;
  input wire [31:0] wr_data_i;
  input wire [3:0] wr_strb_i;
  input wire rd_en_i;
  input wire [WIN_W-1:0] rd_window_i;
  input wire [WORD_W-1:0] rd_word_i;
  output reg [31:0] rd_data_o;

  input wire [S-1:0] strat_slot_busy_i;
  input wire [S-1:0] strat_late_fail_i;
  input wire [F*S-1:0] bank_i;
  output wire [S-1:0] strat_pending_o;
  output wire [S*SESSION_W-1:0] strat_session_o;
  output wire [S*3-1:0] strat_weight_o;
  output wire [S*ROW_W-1:0] strat_row_base_o;
  output wire [S*(ROW_W+1)-1:0] strat_row_count_o;
  output wire [S*32-1:0] strat_max_qty_o;
  output wire [S*64-1:0] strat_max_notional_o;
  output wire [S*32-1:0] strat_band_o;
  output wire [S*32-1:0] strat_max_exposure_o;
  output wire [S*32-1:0] strat_max_position_o;
  output wire [S*32-1:0] strat_bucket_rate_o;
  output wire [S*16-1:0] strat_bucket_depth_o;
  output wire [S-1:0] strat_kill_o;
  output wire [S*16-1:0] strat_ttl_o;
  output wire [S*32-1:0] strat_share_rate_o;
  output wire [S*16-1:0] strat_share_depth_o;
  output wire [S-1:0] bank_req_o;

  integer i;
  integer j;
  genvar s;
  genvar f;

  // ==========================================================================
  // Access decode
  // ==========================================================================
  `include "ut_host_decode.vh"

  // ==========================================================================
  // Strategy registers
  // ==========================================================================
  wire [S*STRAT_WORDS*32-1:0] host_view;
  wire [            S*32-1:0] host_status_view;

  generate
    for (s = 0; s < S; s = s + 1) begin : g_strat
      localparam integer BASE = {16'd0, REG_STRAT_BASE} + s * STRAT_STRIDE;
      localparam integer FIRST_ROW = s * ROWS_PER_STRAT;
      localparam integer STRAT_NUMBER = s;
      localparam [SESSION_W-1:0] SESSION_RESET = STRAT_NUMBER[SESSION_W-1:0];
      localparam [ROW_W-1:0] ROW_BASE_RESET = FIRST_ROW[ROW_W-1:0];
      localparam [ROW_W:0] ROW_COUNT_RESET = ROWS_PER_STRAT[ROW_W:0];

      reg  [     SESSION_W-1:0] session_q;
      reg  [               2:0] weight_q;
      reg  [         ROW_W-1:0] row_base_q;
      reg  [           ROW_W:0] row_count_q;
      reg  [              31:0] max_qty_q;
      reg  [              63:0] notional_q;
      reg  [              31:0] band_q;
      reg  [              31:0] exposure_q;
      reg  [              31:0] position_q;
      reg  [              31:0] bucket_rate_q;
      reg  [              15:0] bucket_depth_q;
      reg  [              15:0] ttl_q;
      reg  [              31:0] share_rate_q;
      reg  [              15:0] share_depth_q;
      reg  [               1:0] kill_q;
      reg                       bank_req_q;
      reg  [              31:0] status;
      wire [             F-1:0] bank_differs;
      wire                      switch_hit;
      wire                      kill_hit;
      wire [STRAT_WORDS*32-1:0] view;

      // limits
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          session_q      <= SESSION_RESET;
          weight_q       <= 3'd1;
          row_base_q     <= ROW_BASE_RESET;
          row_count_q    <= ROW_COUNT_RESET;
          max_qty_q      <= 32'd0;
          notional_q     <= 64'd0;
          band_q         <= 32'd0;
          exposure_q     <= 32'd0;
          position_q     <= 32'd0;
          bucket_rate_q  <= 32'd0;
          bucket_depth_q <= 16'd0;
          ttl_q          <= 16'd0;
          share_rate_q   <= 32'd0;
          share_depth_q  <= 16'd0;
        end else if (host_wr_global) begin
          if (wr_word_i == word_at(BASE, SR_SESSION)) begin
            session_q <= (session_q & ~host_wr_mask[SESSION_W-1:0]) |
                (wr_data_i[SESSION_W-1:0] & host_wr_mask[SESSION_W-1:0]);
          end
          if (wr_word_i == word_at(BASE, SR_WEIGHT)) begin
            weight_q <= (weight_q & ~host_wr_mask[2:0]) | (wr_data_i[2:0] & host_wr_mask[2:0]);
          end
          if (wr_word_i == word_at(BASE, SR_ROW_BASE)) begin
            row_base_q <= (row_base_q & ~host_wr_mask[ROW_W-1:0]) |
                (wr_data_i[ROW_W-1:0] & host_wr_mask[ROW_W-1:0]);
          end
          if (wr_word_i == word_at(BASE, SR_ROW_COUNT)) begin
            row_count_q <= (row_count_q & ~host_wr_mask[ROW_W:0]) |
                (wr_data_i[ROW_W:0] & host_wr_mask[ROW_W:0]);
          end
          if (wr_word_i == word_at(BASE, SR_MAX_QTY)) begin
            max_qty_q <= (max_qty_q & ~host_wr_mask) | (wr_data_i & host_wr_mask);
          end
          if (wr_word_i == word_at(BASE, SR_NOTIONAL_LO)) begin
            notional_q[31:0] <= (notional_q[31:0] & ~host_wr_mask) | (wr_data_i & host_wr_mask);
          end
          if (wr_word_i == word_at(BASE, SR_NOTIONAL_HI)) begin
            notional_q[63:32] <= (notional_q[63:32] & ~host_wr_mask) | (wr_data_i & host_wr_mask);
          end
          if (wr_word_i == word_at(BASE, SR_BAND)) begin
            band_q <= (band_q & ~host_wr_mask) | (wr_data_i & host_wr_mask);
          end
          if (wr_word_i == word_at(BASE, SR_MAX_EXPOSURE)) begin
            exposure_q <= (exposure_q & ~host_wr_mask) | (wr_data_i & host_wr_mask);
          end
          if (wr_word_i == word_at(BASE, SR_MAX_POSITION)) begin
            position_q <= (position_q & ~host_wr_mask) | (wr_data_i & host_wr_mask);
          end
          if (wr_word_i == word_at(BASE, SR_BUCKET_RATE)) begin
            bucket_rate_q <= (bucket_rate_q & ~host_wr_mask) | (wr_data_i & host_wr_mask);
          end
          if (wr_word_i == word_at(BASE, SR_BUCKET_DEPTH)) begin
            bucket_depth_q <= (bucket_depth_q & ~host_wr_mask[15:0]) |
                (wr_data_i[15:0] & host_wr_mask[15:0]);
          end
          if (wr_word_i == word_at(BASE, SR_TTL)) begin
            ttl_q <= (ttl_q & ~host_wr_mask[15:0]) | (wr_data_i[15:0] & host_wr_mask[15:0]);
          end
          if (wr_word_i == word_at(BASE, SR_SHARE_RATE)) begin
            share_rate_q <= (share_rate_q & ~host_wr_mask) | (wr_data_i & host_wr_mask);
          end
          if (wr_word_i == word_at(BASE, SR_SHARE_DEPTH)) begin
            share_depth_q <= (share_depth_q & ~host_wr_mask[15:0]) |
                (wr_data_i[15:0] & host_wr_mask[15:0]);
          end
        end
      end

      // A late fail sets the kill switch even when a host write clears it
      // in the same cycle, so that the kill is never lost.
      assign kill_hit = host_wr_global && (wr_word_i == word_at(BASE, SR_KILL)) && wr_strb_i[0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          kill_q <= 2'b00;
        end else begin
          if (kill_hit) begin
            kill_q <= wr_data_i[1:0];
          end
          if (strat_late_fail_i[s] && kill_q[KILL_LATE_FAIL]) begin
            kill_q[KILL_ON] <= 1'b1;
          end
        end
      end

      // bank switch request
      for (f = 0; f < F; f = f + 1) begin : g_bank
        assign bank_differs[f] = bank_i[f*S+s] != bank_req_q;
      end

      assign strat_pending_o[s] = |bank_differs;

      // A switch is also held off while this window's own slot write is in
      // flight, because that write was checked against the old bank.
      assign switch_hit = host_wr_swin && (host_wr_strat == s) &&
          (wr_word_i == REG_S_SWITCH[OFFSET_W-1:2]) && wr_strb_i[0] && wr_data_i[0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_req_q <= 1'b0;
        end else if (switch_hit && !strat_pending_o[s] && !strat_slot_busy_i[s]) begin
          bank_req_q <= !bank_req_q;
        end
      end

      assign strat_session_o[s*SESSION_W+:SESSION_W] = session_q;
      assign strat_weight_o[s*3+:3] = weight_q;
      assign strat_row_base_o[s*ROW_W+:ROW_W] = row_base_q;
      assign strat_row_count_o[s*(ROW_W+1)+:ROW_W+1] = row_count_q;
      assign strat_max_qty_o[s*32+:32] = max_qty_q;
      assign strat_max_notional_o[s*64+:64] = notional_q;
      assign strat_band_o[s*32+:32] = band_q;
      assign strat_max_exposure_o[s*32+:32] = exposure_q;
      assign strat_max_position_o[s*32+:32] = position_q;
      assign strat_bucket_rate_o[s*32+:32] = bucket_rate_q;
      assign strat_bucket_depth_o[s*16+:16] = bucket_depth_q;
      assign strat_kill_o[s] = kill_q[KILL_ON];
      assign strat_ttl_o[s*16+:16] = ttl_q;
      assign strat_share_rate_o[s*32+:32] = share_rate_q;
      assign strat_share_depth_o[s*16+:16] = share_depth_q;
      assign bank_req_o[s] = bank_req_q;

      // admin view
      assign view[SR_SESSION*8+:32] = {{(32 - SESSION_W) {1'b0}}, session_q};
      assign view[SR_WEIGHT*8+:32] = {29'd0, weight_q};
      assign view[SR_ROW_BASE*8+:32] = {{(32 - ROW_W) {1'b0}}, row_base_q};
      assign view[SR_ROW_COUNT*8+:32] = {{(31 - ROW_W) {1'b0}}, row_count_q};
      assign view[SR_MAX_QTY*8+:32] = max_qty_q;
      assign view[SR_NOTIONAL_LO*8+:32] = notional_q[31:0];
      assign view[SR_NOTIONAL_HI*8+:32] = notional_q[63:32];
      assign view[SR_BAND*8+:32] = band_q;
      assign view[SR_MAX_EXPOSURE*8+:32] = exposure_q;
      assign view[SR_MAX_POSITION*8+:32] = position_q;
      assign view[SR_BUCKET_RATE*8+:32] = bucket_rate_q;
      assign view[SR_BUCKET_DEPTH*8+:32] = {16'd0, bucket_depth_q};
      assign view[SR_KILL*8+:32] = {30'd0, kill_q};
      assign view[SR_TTL*8+:32] = {16'd0, ttl_q};
      assign view[SR_SHARE_RATE*8+:32] = share_rate_q;
      assign view[SR_SHARE_DEPTH*8+:32] = {16'd0, share_depth_q};

      assign host_view[s*STRAT_WORDS*32+:STRAT_WORDS*32] = view;

      // strategy window status
      always @* begin
        status             = 32'd0;
        status[SS_BANK]    = bank_req_q;
        status[SS_PENDING] = strat_pending_o[s];
        status[SS_KILLED]  = kill_q[KILL_ON];
      end

      assign host_status_view[s*32+:32] = status;
    end
  endgenerate

  // ==========================================================================
  // Read select
  // ==========================================================================
  // The select is an AND-OR over decoded strategies and words, which keeps
  // synthesis away from a shifter over every register.
  wire host_rd_admin = rd_en_i && (rd_window_i == {WIN_W{1'b0}}) &&
      (rd_word_i[WORD_W-1:STRAT_SPAN-2] == REG_STRAT_BASE[OFFSET_W-1:STRAT_SPAN]);
  wire host_rd_status = rd_en_i && (rd_window_i != {WIN_W{1'b0}}) &&
      (rd_word_i == REG_S_STATUS[OFFSET_W-1:2]);
  wire [STRAT_IDX_W-1:0] host_rd_admin_strat = rd_word_i[STRAT_SPAN-3:STRAT_SPAN-2-STRAT_IDX_W];
  wire [STRAT_IDX_W-1:0] host_rd_own_strat = rd_window_i[STRAT_IDX_W-1:0] - 1'b1;
  wire [3:0] host_rd_word = rd_word_i[3:0];
  reg [31:0] host_rd_view;

  always @* begin
    host_rd_view = 32'd0;
    for (i = 0; i < S; i = i + 1) begin
      for (j = 0; j < STRAT_WORDS; j = j + 1) begin
        if (host_rd_admin && {{(32 - STRAT_IDX_W) {1'b0}}, host_rd_admin_strat} == i &&
            {28'd0, host_rd_word} == j) begin
          host_rd_view = host_rd_view | host_view[(i*STRAT_WORDS+j)*32+:32];
        end
      end
      if (host_rd_status && {{(32 - STRAT_IDX_W) {1'b0}}, host_rd_own_strat} == i) begin
        host_rd_view = host_rd_view | host_status_view[i*32+:32];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_o <= 32'd0;
    end else begin
      rd_data_o <= host_rd_view;
    end
  end

endmodule
