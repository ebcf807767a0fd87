// ============================================================================
// ut_host_evt_regs.v : event ring and session registers
// ============================================================================

module ut_host_evt_regs (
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
    ring_retire_i,
    ring_error_i,
    ring_full_i,
    ring_base_o,
    ring_log2_o,
    ring_tail_o,
    ring_tail_next_o,
    ring_log2_next_o,
    ring_enable_o,
    ring_error_o,
    sess_rate_o,
    sess_depth_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // Declared after the includes, so that the counts default to the build's.
  parameter STRAT_COUNT = UT_STRATS;
  parameter SESSION_COUNT = UT_SESSIONS;
  localparam WIN_W = AXIL_ADDR_W - WINDOW_SHIFT;
  localparam OFFSET_W = WINDOW_SHIFT;
  localparam WORD_W = OFFSET_W - 2;
  localparam RINGS = STRAT_COUNT + SESSION_COUNT;
  localparam STRAT_IDX_W = $clog2(STRAT_COUNT);
  localparam SESS_IDX_W = $clog2(SESSION_COUNT);
  localparam SESS_WORDS = SESS_STRIDE / 4;
  localparam SESS_SPAN = $clog2(SESS_STRIDE * SESSION_COUNT);
  localparam RING_WORDS = 8;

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

  input wire [RINGS-1:0] ring_retire_i;
  input wire [RINGS-1:0] ring_error_i;
  input wire [RINGS-1:0] ring_full_i;
  output wire [RINGS*64-1:0] ring_base_o;
  output wire [RINGS*5-1:0] ring_log2_o;
  output wire [RINGS*16-1:0] ring_tail_o;
  output wire [RINGS*16-1:0] ring_tail_next_o;
  output wire [RINGS*5-1:0] ring_log2_next_o;
  output wire [RINGS-1:0] ring_enable_o;
  output wire [RINGS-1:0] ring_error_o;
  output wire [SESSION_COUNT*32-1:0] sess_rate_o;
  output wire [SESSION_COUNT*16-1:0] sess_depth_o;

  // ==========================================================================
  // Access decode
  // ==========================================================================
  // Ring words sit at the same offsets in a strategy window (0x20 up) and in
  // a session block (0x08 up), so one word index serves both.
  localparam [2:0] RW_LO = 3'd0;
  localparam [2:0] RW_HI = 3'd1;
  localparam [2:0] RW_SIZE = 3'd2;
  localparam [2:0] RW_HEAD = 3'd3;
  localparam [2:0] RW_TAIL = 3'd4;
  localparam [2:0] RW_STATUS = 3'd5;
  localparam [2:0] RW_RATE = 3'd6;
  localparam [2:0] RW_DEPTH = 3'd7;

  `include "ut_host_decode.vh"

  // Offset bits outside the compared range are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic swin_hit;
    input [WORD_W-1:0] word;
    begin
      swin_hit = (word >= REG_S_RING_LO[OFFSET_W-1:2]) && (word <= REG_S_RING_STAT[OFFSET_W-1:2]);
    end
  endfunction

  // session block words
  function automatic sess_hit;
    input [WORD_W-1:0] word;
    begin
      sess_hit = (word[WORD_W-1:SESS_SPAN-2] == REG_SESS_BASE[OFFSET_W-1:SESS_SPAN]);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // sizes outside 1 to 16 are taken as the nearest end
  function automatic [4:0] log2_of;
    input [4:0] size;
    begin
      if (size == 5'd0) begin
        log2_of = 5'd1;
      end else if (size > 5'd16) begin
        log2_of = 5'd16;
      end else begin
        log2_of = size;
      end
    end
  endfunction

  // word select within a ring, with rate and depth for sessions
  function automatic [2:0] ring_word_of;
    input is_session;
    input [2:0] low_word;
    begin
      if (is_session) begin
        case (low_word)
          SE_RATE[4:2]: ring_word_of = RW_RATE;
          SE_DEPTH[4:2]: ring_word_of = RW_DEPTH;
          default: ring_word_of = low_word - 3'd2;
        endcase
      end else begin
        ring_word_of = low_word - REG_S_RING_LO[4:2];
      end
    end
  endfunction

  wire evr_wr_swin = host_wr_swin && swin_hit(wr_word_i);
  wire evr_wr_sess = host_wr_global && sess_hit(wr_word_i);
  wire [SESS_IDX_W-1:0] evr_wr_session = wr_word_i[SESS_SPAN-3:SESS_SPAN-2-SESS_IDX_W];
  wire [2:0] evr_wr_field = ring_word_of(evr_wr_sess, wr_word_i[2:0]);

  wire evr_rd_swin = rd_en_i && (rd_window_i != {WIN_W{1'b0}}) && swin_hit(rd_word_i);
  wire evr_rd_sess = rd_en_i && (rd_window_i == {WIN_W{1'b0}}) && sess_hit(rd_word_i);
  wire [STRAT_IDX_W-1:0] evr_rd_strat = rd_window_i[STRAT_IDX_W-1:0] - 1'b1;
  wire [SESS_IDX_W-1:0] evr_rd_session = rd_word_i[SESS_SPAN-3:SESS_SPAN-2-SESS_IDX_W];
  wire [2:0] evr_rd_field = ring_word_of(evr_rd_sess, rd_word_i[2:0]);

  // ==========================================================================
  // Rings
  // ==========================================================================
  wire [RINGS*RING_WORDS*32-1:0] evr_view;

  genvar r;
  generate
    for (r = 0; r < RINGS; r = r + 1) begin : g_ring
      localparam IS_SESSION = (r >= STRAT_COUNT);
      localparam integer INDEX = IS_SESSION ? r - STRAT_COUNT : r;

      reg  [             31:6] lo_q;
      reg  [             31:0] hi_q;
      reg  [              4:0] size_q;
      reg  [             15:0] head_q;
      reg  [             15:0] tail_q;
      reg                      enable_q;
      reg                      error_q;
      reg  [             31:0] rate_q;
      reg  [             15:0] depth_q;
      reg  [             31:0] status;
      wire                     hit;
      wire                     tail_hit;
      wire [             15:0] tail_next;
      wire                     size_hit;
      wire [              4:0] size_next;
      wire [RING_WORDS*32-1:0] view;

      if (IS_SESSION) begin : g_sess_hit
        assign hit = evr_wr_sess && (evr_wr_session == INDEX[SESS_IDX_W-1:0]);
      end else begin : g_strat_hit
        assign hit = evr_wr_swin && (host_wr_strat == INDEX[WIN_W-1:0]);
      end

      assign tail_hit = hit && (evr_wr_field == RW_TAIL);
      assign tail_next = tail_hit ?
          ((tail_q & ~host_wr_mask[15:0]) | (wr_data_i[15:0] & host_wr_mask[15:0])) : tail_q;
      assign size_hit = hit && (evr_wr_field == RW_SIZE) && wr_strb_i[0];
      assign size_next = size_hit ? wr_data_i[4:0] : size_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lo_q     <= 26'd0;
          hi_q     <= 32'd0;
          size_q   <= 5'd0;
          head_q   <= 16'd0;
          tail_q   <= 16'd0;
          enable_q <= 1'b0;
          error_q  <= 1'b0;
          rate_q   <= 32'd0;
          depth_q  <= 16'd0;
        end else begin
          if (hit && evr_wr_field == RW_LO) begin
            lo_q <= (lo_q & ~host_wr_mask[31:6]) | (wr_data_i[31:6] & host_wr_mask[31:6]);
          end
          if (hit && evr_wr_field == RW_HI) begin
            hi_q <= (hi_q & ~host_wr_mask) | (wr_data_i & host_wr_mask);
          end
          size_q <= size_next;
          tail_q <= tail_next;
          if (hit && evr_wr_field == RW_RATE) begin
            rate_q <= (rate_q & ~host_wr_mask) | (wr_data_i & host_wr_mask);
          end
          if (hit && evr_wr_field == RW_DEPTH) begin
            depth_q <= (depth_q & ~host_wr_mask[15:0]) | (wr_data_i[15:0] & host_wr_mask[15:0]);
          end

          // A write error wins over a host write in the same cycle.
          if (hit && evr_wr_field == RW_STATUS && wr_strb_i[0]) begin
            enable_q <= wr_data_i[RG_ENABLE];
            if (wr_data_i[RG_ERROR]) begin
              error_q <= 1'b0;
            end
          end
          if (ring_error_i[r]) begin
            error_q <= 1'b1;
            if (!IS_SESSION) begin
              enable_q <= 1'b0;
            end
          end

          if (ring_retire_i[r]) begin
            head_q <= head_q + 1'b1;
          end
        end
      end

      always @* begin
        status            = 32'd0;
        status[RG_ENABLE] = enable_q;
        status[RG_ERROR]  = error_q;
        status[RG_FULL]   = ring_full_i[r];
      end

      assign ring_base_o[r*64+:64] = {hi_q, lo_q, 6'd0};
      assign ring_log2_o[r*5+:5] = log2_of(size_q);
      assign ring_log2_next_o[r*5+:5] = log2_of(size_next);
      assign ring_tail_o[r*16+:16] = tail_q;
      assign ring_tail_next_o[r*16+:16] = tail_next;
      assign ring_enable_o[r] = enable_q;
      assign ring_error_o[r] = error_q;

      if (IS_SESSION) begin : g_sess_out
        assign sess_rate_o[INDEX*32+:32]  = rate_q;
        assign sess_depth_o[INDEX*16+:16] = depth_q;
      end

      assign view[RW_LO*32+:32] = {lo_q, 6'd0};
      assign view[RW_HI*32+:32] = hi_q;
      assign view[RW_SIZE*32+:32] = {27'd0, size_q};
      assign view[RW_HEAD*32+:32] = {16'd0, head_q};
      assign view[RW_TAIL*32+:32] = {16'd0, tail_q};
      assign view[RW_STATUS*32+:32] = status;
      assign view[RW_RATE*32+:32] = IS_SESSION ? rate_q : 32'd0;
      assign view[RW_DEPTH*32+:32] = IS_SESSION ? {16'd0, depth_q} : 32'd0;

      assign evr_view[r*RING_WORDS*32+:RING_WORDS*32] = view;
    end
  endgenerate

  // ==========================================================================
  // Read select
  // ==========================================================================
  // The ring is picked first and its word second, both as AND-OR selects.
  reg [RING_WORDS*32-1:0] evr_rd_ring_view;
  reg [31:0] evr_rd_view;
  integer i;

  always @* begin
    evr_rd_ring_view = {(RING_WORDS * 32) {1'b0}};
    for (i = 0; i < STRAT_COUNT; i = i + 1) begin
      if (evr_rd_swin && {{(32 - STRAT_IDX_W) {1'b0}}, evr_rd_strat} == i) begin
        evr_rd_ring_view = evr_rd_ring_view | evr_view[i*RING_WORDS*32+:RING_WORDS*32];
      end
    end
    for (i = 0; i < SESSION_COUNT; i = i + 1) begin
      if (evr_rd_sess && {{(32 - SESS_IDX_W) {1'b0}}, evr_rd_session} == i) begin
        evr_rd_ring_view = evr_rd_ring_view | evr_view[(STRAT_COUNT+i)*RING_WORDS*32+:RING_WORDS*32];
      end
    end
    evr_rd_view = 32'd0;
    for (i = 0; i < RING_WORDS; i = i + 1) begin
      if ({29'd0, evr_rd_field} == i) begin
        evr_rd_view = evr_rd_view | evr_rd_ring_view[i*32+:32];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_o <= 32'd0;
    end else begin
      rd_data_o <= evr_rd_view;
    end
  end

endmodule
