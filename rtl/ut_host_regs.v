// ============================================================================
// ut_host_regs.v : host configuration, status and counter registers
// ============================================================================

module ut_host_regs (
    clk,
    rst_n,
    wr_en_i,
    wr_window_i,
    wr_word_i,
    wr_data_i,
    wr_strb_i,
    wr_next_en_i,
    wr_next_window_i,
    wr_next_word_i,
    wr_next_data_i,
    wr_next_strb_i,
    rd_en_i,
    rd_window_i,
    rd_word_i,
    rd_data_o,
    fw_refused_i,
    port_soft_rst_o,
    port_max_len_o,
    port_group_o,
    port_udp_o,
    port_match_en_o,
    feed_next_seq_wr_o,
    feed_next_seq_o,
    feed_clear_valid_o,
    feed_clear_o,
    feed_age_limit_o,
    feed_hole_timeout_o,
    time_incr_o,
    time_adjust_valid_o,
    time_adjust_o,
    feed_next_seq_i,
    time_now_i,
    time_stamp_i,
    feed_stale_i,
    feed_gen_i,
    feed_dead_i,
    feed_gap_i,
    feed_gap_first_i,
    feed_gap_last_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // Declared after the includes, so that the counts default to the build's.
  parameter FEED_COUNT = UT_FEEDS;
  parameter PORT_COUNT = UT_PORTS;
  localparam WIN_W = AXIL_ADDR_W - WINDOW_SHIFT;
  localparam OFFSET_W = WINDOW_SHIFT;
  localparam WORD_W = OFFSET_W - 2;
  localparam integer TIME_BASE = {16'd0, REG_TIME_BASE};

  // 1e9 / 322265625 ns in 8.24 fixed point is 52060209.648, taken to nearest
  localparam [31:0] TIME_INCR_NOMINAL = 32'd52060210;
  localparam [15:0] PORT_MAX_LEN_RESET = 16'd1522;

  // register regions, spans in byte-offset bits
  localparam FEED_IDX_W = (FEED_COUNT > 1) ? $clog2(FEED_COUNT) : 1;
  localparam FEED_SLOTS = 1 << FEED_IDX_W;
  localparam MISC_WORDS = 4;
  localparam MISC_SPAN = 4;
  localparam PORT_WORDS = PORT_STRIDE / 4;
  localparam PORT_SPAN = $clog2(PORT_STRIDE * PORT_COUNT);
  localparam FEED_WORDS = FEED_STRIDE / 4;
  localparam FEED_USED = FR_GAP_LAST + 4;
  localparam FEED_SPAN = $clog2(FEED_STRIDE * FEED_SLOTS);
  localparam TIME_WORDS = 8;
  localparam TIME_USED = TR_CYCLE + 4;
  localparam TIME_SPAN = 5;

  // REG_BUILD fields
  localparam [31:0] BUILD_VALUE = (UT_FEEDS & 15) | ((UT_ORDER_PORTS & 15) << 4) |
      ((UT_STRATS & 31) << 8) | ((UT_SESSIONS & 31) << 13) | ((UT_SPREAD & 1) << 18);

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
  input wire wr_next_en_i;
  input wire [WIN_W-1:0] wr_next_window_i;
  input wire [WORD_W-1:0] wr_next_word_i;
  input wire [PORT_COUNT-1:0] wr_next_data_i;
  input wire wr_next_strb_i;
  input wire rd_en_i;
  input wire [WIN_W-1:0] rd_window_i;
  input wire [WORD_W-1:0] rd_word_i;
  output reg [31:0] rd_data_o;
  input wire [1:0] fw_refused_i;

  output wire [PORT_COUNT-1:0] port_soft_rst_o;
  output wire [PORT_COUNT*16-1:0] port_max_len_o;
  output wire [PORT_COUNT*32-1:0] port_group_o;
  output wire [PORT_COUNT*16-1:0] port_udp_o;
  output wire [PORT_COUNT-1:0] port_match_en_o;
  output wire [FEED_COUNT-1:0] feed_next_seq_wr_o;
  output wire [SEQ_W-1:0] feed_next_seq_o;
  output wire [FEED_COUNT-1:0] feed_clear_valid_o;
  output wire [31:0] feed_clear_o;
  output wire [FEED_COUNT*16-1:0] feed_age_limit_o;
  output wire [FEED_COUNT*32-1:0] feed_hole_timeout_o;
  output wire [31:0] time_incr_o;
  output wire time_adjust_valid_o;
  output wire [63:0] time_adjust_o;

  input wire [FEED_COUNT*SEQ_W-1:0] feed_next_seq_i;
  input wire [63:0] time_now_i;
  input wire [STAMP_W-1:0] time_stamp_i;

  input wire [FEED_COUNT-1:0] feed_stale_i;
  input wire [FEED_COUNT*GEN_W-1:0] feed_gen_i;
  input wire [FEED_COUNT*2-1:0] feed_dead_i;
  input wire [FEED_COUNT-1:0] feed_gap_i;
  input wire [FEED_COUNT*SEQ_W-1:0] feed_gap_first_i;
  input wire [FEED_COUNT*SEQ_W-1:0] feed_gap_last_i;

  // ==========================================================================
  // Access decode
  // ==========================================================================
  `include "ut_host_decode.vh"

  wire host_rd_global = rd_en_i && (rd_window_i == {WIN_W{1'b0}});

  // ==========================================================================
  // Global registers
  // ==========================================================================
  reg [PORT_COUNT-1:0] host_port_reset_q;
  reg [31:0] host_fw_count_q;
  wire [32:0] host_fw_sum = {1'b0, host_fw_count_q} + {32'd0, fw_refused_i[0]} +
      {32'd0, fw_refused_i[1]};

  // PORT_RESET takes the write a cycle ahead of the other registers, so that
  // the soft reset leaves from its flop in the cycle after the handshake. Its
  // bits sit in byte 0.
  wire host_next_global = wr_next_en_i && wr_next_strb_i && (wr_next_window_i == {WIN_W{1'b0}});
  wire host_port_reset_wr = host_next_global && (wr_next_word_i == REG_PORT_RESET[OFFSET_W-1:2]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_port_reset_q <= {PORT_COUNT{1'b0}};
      host_fw_count_q   <= 32'd0;
    end else begin
      if (host_port_reset_wr) begin
        host_port_reset_q <= wr_next_data_i;
      end
      host_fw_count_q <= host_fw_sum[32] ? 32'hFFFF_FFFF : host_fw_sum[31:0];
    end
  end

  assign port_soft_rst_o = host_port_reset_q;

  wire [MISC_WORDS*32-1:0] host_misc_view;
  assign host_misc_view[REG_ID*8+:32]         = UT_ID_VALUE;
  assign host_misc_view[REG_BUILD*8+:32]      = BUILD_VALUE;
  assign host_misc_view[REG_PORT_RESET*8+:32] = {{(32 - PORT_COUNT) {1'b0}}, host_port_reset_q};
  assign host_misc_view[REG_FW_COUNT*8+:32]   = host_fw_count_q;

  // ==========================================================================
  // Line ports
  // ==========================================================================
  wire [PORT_COUNT*PORT_WORDS*32-1:0] host_port_view;

  genvar p;
  generate
    for (p = 0; p < PORT_COUNT; p = p + 1) begin : g_port
      localparam integer BASE = {16'd0, REG_PORT_BASE} + p * PORT_STRIDE;

      reg  [             15:0] max_len_q;
      reg  [             31:0] group_q;
      reg  [             16:0] udp_q;
      wire [PORT_WORDS*32-1:0] view;

      // settings
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          max_len_q <= PORT_MAX_LEN_RESET;
          group_q   <= 32'd0;
          udp_q     <= 17'd0;
        end else if (host_wr_global) begin
          if (wr_word_i == word_at(BASE, PR_MAX_LEN)) begin
            max_len_q <= (max_len_q & ~host_wr_mask[15:0]) | (wr_data_i[15:0] & host_wr_mask[15:0]);
          end
          if (wr_word_i == word_at(BASE, PR_GROUP)) begin
            group_q <= (group_q & ~host_wr_mask) | (wr_data_i & host_wr_mask);
          end
          if (wr_word_i == word_at(BASE, PR_UDP)) begin
            udp_q <= (udp_q & ~host_wr_mask[16:0]) | (wr_data_i[16:0] & host_wr_mask[16:0]);
          end
        end
      end

      assign port_max_len_o[p*16+:16] = max_len_q;
      assign port_group_o[p*32+:32] = group_q;
      assign port_udp_o[p*16+:16] = udp_q[15:0];
      assign port_match_en_o[p] = udp_q[16];

      assign view[PR_MAX_LEN*8+:32] = {16'd0, max_len_q};
      assign view[PR_GROUP*8+:32] = group_q;
      assign view[PR_UDP*8+:32] = {15'd0, udp_q};
      assign view[PORT_WORDS*32-1:PR_RX_FRAMES*8] = {(PORT_WORDS * 32 - PR_RX_FRAMES * 8) {1'b0}};

      assign host_port_view[p*PORT_WORDS*32+:PORT_WORDS*32] = view;
    end
  endgenerate

  // ==========================================================================
  // Feeds
  // ==========================================================================
  wire [FEED_SLOTS*FEED_WORDS*32-1:0] host_feed_view;
  wire [              FEED_COUNT-1:0] host_seq_hit;
  wire [              FEED_COUNT-1:0] host_clear_hit;
  reg  [              FEED_COUNT-1:0] host_clear_valid_q;
  reg  [                        31:0] host_clear_q;
  reg  [              FEED_COUNT-1:0] host_next_seq_wr_q;
  reg  [                   SEQ_W-1:0] host_next_seq_q;

  genvar f;
  generate
    for (f = 0; f < FEED_COUNT; f = f + 1) begin : g_feed
      localparam integer BASE = {16'd0, REG_FEED_BASE} + f * FEED_STRIDE;

      reg  [             31:0] hole_timeout_q;
      reg  [             15:0] age_limit_q;
      reg  [        SEQ_W-1:0] gap_first_q;
      reg  [        SEQ_W-1:0] gap_last_q;
      reg  [             31:0] status;
      wire [FEED_WORDS*32-1:0] view;

      // settings
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hole_timeout_q <= 32'd0;
          age_limit_q    <= 16'd0;
        end else if (host_wr_global) begin
          if (wr_word_i == word_at(BASE, FR_HOLE_TIMEOUT)) begin
            hole_timeout_q <= (hole_timeout_q & ~host_wr_mask) | (wr_data_i & host_wr_mask);
          end
          if (wr_word_i == word_at(BASE, FR_AGE_LIMIT)) begin
            age_limit_q <= (age_limit_q & ~host_wr_mask[15:0]) | (wr_data_i[15:0] & host_wr_mask[15:0]);
          end
        end
      end

      assign host_seq_hit[f] = host_wr_global && (wr_word_i == word_at(BASE, FR_NEXT_SEQ));

      // range of the last gap
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gap_first_q <= {SEQ_W{1'b0}};
          gap_last_q  <= {SEQ_W{1'b0}};
        end else if (feed_gap_i[f]) begin
          gap_first_q <= feed_gap_first_i[f*SEQ_W+:SEQ_W];
          gap_last_q  <= feed_gap_last_i[f*SEQ_W+:SEQ_W];
        end
      end

      assign feed_hole_timeout_o[f*32+:32] = hole_timeout_q;
      assign feed_age_limit_o[f*16+:16] = age_limit_q;

      always @* begin
        status = 32'd0;
        status[FS_STALE] = feed_stale_i[f];
        status[FS_GEN_LSB+:GEN_W] = feed_gen_i[f*GEN_W+:GEN_W];
        status[FS_DEAD_LSB+:2] = feed_dead_i[f*2+:2];
      end

      assign host_clear_hit[f] = host_wr_global && (wr_word_i == word_at(BASE, FR_CLEAR));

      assign view[FR_STATUS*8+:32] = status;
      assign view[FR_CLEAR*8+:32] = 32'd0;
      assign view[FR_NEXT_SEQ*8+:32] = feed_next_seq_i[f*SEQ_W+:SEQ_W];
      assign view[FR_HOLE_TIMEOUT*8+:32] = hole_timeout_q;
      assign view[FR_AGE_LIMIT*8+:32] = {16'd0, age_limit_q};
      assign view[FR_GAP_FIRST*8-1:FR_OOR_COUNT*8] = {((FR_GAP_FIRST - FR_OOR_COUNT) * 8) {1'b0}};
      assign view[FR_GAP_FIRST*8+:32] = gap_first_q;
      assign view[FR_GAP_LAST*8+:32] = gap_last_q;
      assign view[FEED_WORDS*32-1:FEED_USED*8] = {(FEED_WORDS * 32 - FEED_USED * 8) {1'b0}};

      assign host_feed_view[f*FEED_WORDS*32+:FEED_WORDS*32] = view;
    end

    for (f = FEED_COUNT; f < FEED_SLOTS; f = f + 1) begin : g_feed_absent
      assign host_feed_view[f*FEED_WORDS*32+:FEED_WORDS*32] = {(FEED_WORDS * 32) {1'b0}};
    end
  endgenerate

  // Bytes left out of a partial write keep the feed's current value.
  wire [FEED_IDX_W-1:0] host_wr_feed = wr_word_i[FEED_SPAN-3:FEED_SPAN-2-FEED_IDX_W];
  wire [SEQ_W-1:0] host_seq_now = feed_next_seq_i[host_wr_feed*SEQ_W+:SEQ_W];

  // next sequence write pulse
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_next_seq_wr_q <= {FEED_COUNT{1'b0}};
      host_next_seq_q    <= {SEQ_W{1'b0}};
    end else begin
      host_next_seq_wr_q <= host_seq_hit;
      if (|host_seq_hit) begin
        host_next_seq_q <= (host_seq_now & ~host_wr_mask) | (wr_data_i & host_wr_mask);
      end
    end
  end

  assign feed_next_seq_wr_o = host_next_seq_wr_q;
  assign feed_next_seq_o    = host_next_seq_q;

  // clear request pulse, bytes left out of the write read as 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_clear_valid_q <= {FEED_COUNT{1'b0}};
      host_clear_q       <= 32'd0;
    end else begin
      host_clear_valid_q <= host_clear_hit;
      if (|host_clear_hit) begin
        host_clear_q <= wr_data_i & host_wr_mask;
      end
    end
  end

  assign feed_clear_valid_o = host_clear_valid_q;
  assign feed_clear_o       = host_clear_q;

  // ==========================================================================
  // Time
  // ==========================================================================
  reg  [             31:0] host_incr_q;
  reg  [             31:0] host_adjust_lo_q;
  reg  [             31:0] host_adjust_hi_q;
  reg                      host_adjust_valid_q;
  reg  [             31:0] host_now_hi_q;
  wire [TIME_WORDS*32-1:0] host_time_view;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_incr_q         <= TIME_INCR_NOMINAL;
      host_adjust_lo_q    <= 32'd0;
      host_adjust_hi_q    <= 32'd0;
      host_adjust_valid_q <= 1'b0;
      host_now_hi_q       <= 32'd0;
    end else begin
      host_adjust_valid_q <= 1'b0;

      if (host_wr_global && wr_word_i == word_at(TIME_BASE, TR_INCR)) begin
        host_incr_q <= (host_incr_q & ~host_wr_mask) | (wr_data_i & host_wr_mask);
      end
      if (host_wr_global && wr_word_i == word_at(TIME_BASE, TR_ADJUST_LO)) begin
        host_adjust_lo_q <= (host_adjust_lo_q & ~host_wr_mask) | (wr_data_i & host_wr_mask);
      end
      if (host_wr_global && wr_word_i == word_at(TIME_BASE, TR_ADJUST_HI)) begin
        host_adjust_hi_q    <= (host_adjust_hi_q & ~host_wr_mask) | (wr_data_i & host_wr_mask);
        host_adjust_valid_q <= 1'b1;
      end

      // high half held for the TR_NOW_HI read that follows
      if (host_rd_global && rd_word_i == word_at(TIME_BASE, TR_NOW_LO)) begin
        host_now_hi_q <= time_now_i[63:32];
      end
    end
  end

  assign time_incr_o                                 = host_incr_q;
  assign time_adjust_valid_o                         = host_adjust_valid_q;
  assign time_adjust_o                               = {host_adjust_hi_q, host_adjust_lo_q};

  assign host_time_view[TR_NOW_LO*8+:32]             = time_now_i[31:0];
  assign host_time_view[TR_NOW_HI*8+:32]             = host_now_hi_q;
  assign host_time_view[TR_INCR*8+:32]               = host_incr_q;
  assign host_time_view[TR_ADJUST_LO*8+:32]          = host_adjust_lo_q;
  assign host_time_view[TR_ADJUST_HI*8+:32]          = host_adjust_hi_q;
  assign host_time_view[TR_CYCLE*8+:32]              = {{(32 - STAMP_W) {1'b0}}, time_stamp_i};
  assign host_time_view[TIME_WORDS*32-1:TIME_USED*8] = {(TIME_WORDS * 32 - TIME_USED * 8) {1'b0}};

  // ==========================================================================
  // Read select
  // ==========================================================================
  // Each region is an AND-OR over decoded words, so synthesis builds no
  // shifter over the register views.
  localparam PORT_ALL = PORT_COUNT * PORT_WORDS;
  localparam FEED_ALL = FEED_SLOTS * FEED_WORDS;

  wire host_rd_misc = host_rd_global &&
      (rd_word_i[WORD_W-1:MISC_SPAN-2] == {(OFFSET_W - MISC_SPAN) {1'b0}});
  wire host_rd_port = host_rd_global &&
      (rd_word_i[WORD_W-1:PORT_SPAN-2] == REG_PORT_BASE[OFFSET_W-1:PORT_SPAN]);
  wire host_rd_feed = host_rd_global &&
      (rd_word_i[WORD_W-1:FEED_SPAN-2] == REG_FEED_BASE[OFFSET_W-1:FEED_SPAN]);
  wire host_rd_time = host_rd_global &&
      (rd_word_i[WORD_W-1:TIME_SPAN-2] == REG_TIME_BASE[OFFSET_W-1:TIME_SPAN]);
  reg [31:0] host_rd_view;
  integer i;

  always @* begin
    host_rd_view = 32'd0;
    for (i = 0; i < MISC_WORDS; i = i + 1) begin
      if (host_rd_misc && {{(34 - MISC_SPAN) {1'b0}}, rd_word_i[MISC_SPAN-3:0]} == i) begin
        host_rd_view = host_rd_view | host_misc_view[i*32+:32];
      end
    end
    for (i = 0; i < PORT_ALL; i = i + 1) begin
      if (host_rd_port && {{(34 - PORT_SPAN) {1'b0}}, rd_word_i[PORT_SPAN-3:0]} == i) begin
        host_rd_view = host_rd_view | host_port_view[i*32+:32];
      end
    end
    for (i = 0; i < FEED_ALL; i = i + 1) begin
      if (host_rd_feed && {{(34 - FEED_SPAN) {1'b0}}, rd_word_i[FEED_SPAN-3:0]} == i) begin
        host_rd_view = host_rd_view | host_feed_view[i*32+:32];
      end
    end
    for (i = 0; i < TIME_WORDS; i = i + 1) begin
      if (host_rd_time && {{(34 - TIME_SPAN) {1'b0}}, rd_word_i[TIME_SPAN-3:0]} == i) begin
        host_rd_view = host_rd_view | host_time_view[i*32+:32];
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
