// ============================================================================
// ut_rxmac.v : XGMII-32 receive MAC
// ============================================================================

module ut_rxmac #(
    parameter PORT = 0
) (
    clk,
    rst_n,
    soft_rst_i,
    xg_rxd_i,
    xg_rxc_i,
    xg_rx_valid_i,
    max_len_i,
    stamp_i,
    rx_valid_o,
    rx_beat_o,
    rx_sof_o,
    rx_vd_valid_o,
    rx_vd_o,
    rx_frame_o,
    rx_bad_o,
    sof_stamp_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // start stamps of the last frames, indexed by the low tag bits
  localparam SOF_SLOTS = 4;
  localparam SOF_IDX_W = 2;

  input wire clk;
  input wire rst_n;
  input wire soft_rst_i;
  input wire [BT_DATA_W-1:0] xg_rxd_i;
  input wire [LANES-1:0] xg_rxc_i;
  input wire xg_rx_valid_i;
  input wire [15:0] max_len_i;
  input wire [STAMP_W-1:0] stamp_i;
  output reg rx_valid_o;
  output reg [BT_W-1:0] rx_beat_o;
  output reg rx_sof_o;
  output reg rx_vd_valid_o;
  output reg [VD_W-1:0] rx_vd_o;
  output reg rx_frame_o;
  output reg rx_bad_o;
  output reg [SOF_SLOTS*STAMP_W-1:0] sof_stamp_o;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_PREAMBLE = 2'd1;
  localparam [STATE_W-1:0] ST_DATA = 2'd2;

  localparam COUNT_W = 3;
  localparam LEN_W = 16;
  localparam [LEN_W-1:0] MIN_FRAME = 16'd64;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [31:0] CRC_RESIDUE = 32'hDEBB_20E3;
  localparam [BT_DATA_W-1:0] PREAMBLE_WORD = {XG_SFD, XG_PRE, XG_PRE, XG_PRE};

  // --------------------------------------------------------------------------
  // Lane decode at the pins
  // --------------------------------------------------------------------------
  reg [STATE_W-1:0] mac_state_q;
  reg mac_sof_pending_q;
  reg [TAG_W-1:0] mac_tag_q;

  wire mac_take = xg_rx_valid_i && !soft_rst_i;
  wire mac_start_lane0 = xg_rxc_i[0] && (xg_rxd_i[7:0] == XG_START);
  wire mac_preamble_ok = (xg_rxc_i == {LANES{1'b0}}) && (xg_rxd_i == PREAMBLE_WORD);

  reg [LANES-1:0] mac_lane_error;
  reg [LANES-1:0] mac_lane_end;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      mac_lane_error[lane] = xg_rxc_i[lane] && (xg_rxd_i[8*lane+:8] == XG_ERROR);
      mac_lane_end[lane]   = xg_rxc_i[lane] && (xg_rxd_i[8*lane+:8] != XG_ERROR);
    end
  end

  // An error character keeps its lane as a data byte, so byte positions and
  // the length count stay true. Any other control character ends the frame.
  reg [COUNT_W-1:0] mac_count;
  reg [BT_BE_W-1:0] mac_be;
  reg mac_end_seen;
  reg mac_end_is_term;
  always @(*) begin
    mac_count = 3'd4;
    mac_end_seen = 1'b0;
    mac_end_is_term = 1'b0;
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      if (mac_lane_end[lane]) begin
        mac_count = lane[COUNT_W-1:0];
        mac_end_seen = 1'b1;
        mac_end_is_term = (xg_rxd_i[8*lane+:8] == XG_TERM);
      end
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      mac_be[lane] = (lane < mac_count);
    end
  end

  wire mac_error_seen = |(mac_lane_error & mac_be);

  // --------------------------------------------------------------------------
  // Framing state
  // --------------------------------------------------------------------------
  reg [STATE_W-1:0] mac_state_d;
  reg mac_beat_d;
  reg mac_eof_d;
  reg mac_abort_d;

  always @(*) begin
    mac_state_d = mac_state_q;
    mac_beat_d  = 1'b0;
    mac_eof_d   = 1'b0;
    mac_abort_d = 1'b0;
    if (soft_rst_i) begin
      mac_state_d = ST_IDLE;
      if (mac_state_q == ST_DATA) begin
        mac_beat_d  = 1'b1;
        mac_eof_d   = 1'b1;
        mac_abort_d = 1'b1;
      end
    end else if (mac_take) begin
      case (mac_state_q)
        ST_IDLE: begin
          if (mac_start_lane0) begin
            mac_state_d = ST_PREAMBLE;
          end
        end
        ST_PREAMBLE: begin
          if (mac_preamble_ok) begin
            mac_state_d = ST_DATA;
          end else if (mac_start_lane0) begin
            mac_state_d = ST_PREAMBLE;
          end else begin
            mac_state_d = ST_IDLE;
          end
        end
        ST_DATA: begin
          mac_beat_d = 1'b1;
          if (mac_end_seen) begin
            mac_eof_d   = 1'b1;
            mac_abort_d = !mac_end_is_term;
            mac_state_d = mac_start_lane0 ? ST_PREAMBLE : ST_IDLE;
          end
        end
        default: mac_state_d = ST_IDLE;
      endcase
    end
  end

  wire [BT_BE_W-1:0] mac_be_d = mac_abort_d && soft_rst_i ? {BT_BE_W{1'b0}} : mac_be;
  wire [COUNT_W-1:0] mac_count_d = mac_abort_d && soft_rst_i ? {COUNT_W{1'b0}} : mac_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_state_q       <= ST_IDLE;
      mac_sof_pending_q <= 1'b0;
      mac_tag_q         <= {TAG_W{1'b0}};
    end else begin
      mac_state_q <= mac_state_d;
      if (mac_state_d == ST_DATA && mac_state_q != ST_DATA) begin
        mac_sof_pending_q <= 1'b1;
      end else if (mac_beat_d) begin
        mac_sof_pending_q <= 1'b0;
      end
      if (mac_eof_d) begin
        mac_tag_q <= mac_tag_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Start stamps
  // --------------------------------------------------------------------------
  // A Start inside a frame ends it, so the new frame already has the next tag.
  wire mac_sof_seen = mac_take && !soft_rst_i && mac_start_lane0;
  wire [SOF_IDX_W-1:0] mac_sof_slot = (mac_state_q == ST_DATA) ?
      mac_tag_q[SOF_IDX_W-1:0] + 1'b1 : mac_tag_q[SOF_IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_stamp_o <= {(SOF_SLOTS * STAMP_W) {1'b0}};
    end else if (mac_sof_seen) begin
      sof_stamp_o[mac_sof_slot*STAMP_W+:STAMP_W] <= stamp_i;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1 beat register
  // --------------------------------------------------------------------------
  reg [COUNT_W-1:0] mac_count_s1;
  reg mac_error_s1;
  reg mac_abort_s1;

  // rx_sof_o repeats the start flag of a valid beat from a flop of its own,
  // so that the frame start leaves the unit registered.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_o <= 1'b0;
      rx_sof_o   <= 1'b0;
    end else begin
      rx_valid_o <= mac_beat_d;
      rx_sof_o   <= mac_beat_d && mac_sof_pending_q;
    end
  end

  always @(posedge clk) begin
    if (mac_beat_d) begin
      rx_beat_o[BT_DATA_LSB+:BT_DATA_W] <= xg_rxd_i;
      rx_beat_o[BT_BE_LSB+:BT_BE_W]     <= mac_be_d;
      rx_beat_o[BT_SOF]                 <= mac_sof_pending_q;
      rx_beat_o[BT_EOF]                 <= mac_eof_d;
      rx_beat_o[BT_TAG_LSB+:TAG_W]      <= mac_tag_q;
      mac_count_s1                      <= mac_count_d;
      mac_error_s1                      <= mac_error_seen && !soft_rst_i;
      mac_abort_s1                      <= mac_abort_d;
    end
  end

  // --------------------------------------------------------------------------
  // CRC and length over stage 1
  // --------------------------------------------------------------------------
  reg [31:0] mac_crc_q;
  reg [LEN_W-1:0] mac_len_q;
  reg mac_long_q;
  reg mac_error_q;

  wire mac_sof_s1 = rx_beat_o[BT_SOF];
  wire mac_eof_s1 = rx_beat_o[BT_EOF];
  wire [31:0] mac_crc_in = mac_sof_s1 ? CRC_INIT : mac_crc_q;
  wire [31:0] mac_crc_next;

  ut_crc32 u_crc (
      .crc_i  (mac_crc_in),
      .data_i (rx_beat_o[BT_DATA_LSB+:BT_DATA_W]),
      .count_i(mac_count_s1),
      .crc_o  (mac_crc_next)
  );

  wire [LEN_W:0] mac_len_next = {1'b0, mac_sof_s1 ? {LEN_W{1'b0}} : mac_len_q} +
      {{(LEN_W + 1 - COUNT_W) {1'b0}}, mac_count_s1};
  wire mac_long_next = (!mac_sof_s1 && mac_long_q) || mac_len_next[LEN_W] ||
      (mac_len_next[LEN_W-1:0] > max_len_i);
  wire mac_error_next = (!mac_sof_s1 && mac_error_q) || mac_error_s1;

  wire mac_good = (mac_crc_next == CRC_RESIDUE) && (mac_len_next[LEN_W-1:0] >= MIN_FRAME) &&
      !mac_long_next && !mac_error_next && !mac_abort_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_crc_q   <= CRC_INIT;
      mac_len_q   <= {LEN_W{1'b0}};
      mac_long_q  <= 1'b0;
      mac_error_q <= 1'b0;
    end else if (rx_valid_o) begin
      mac_crc_q   <= mac_crc_next;
      mac_len_q   <= mac_len_next[LEN_W-1:0];
      mac_long_q  <= mac_long_next;
      mac_error_q <= mac_error_next;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2 verdict
  // --------------------------------------------------------------------------
  wire mac_done_s1 = rx_valid_o && mac_eof_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_vd_valid_o <= 1'b0;
      rx_vd_o       <= {VD_W{1'b0}};
      rx_frame_o    <= 1'b0;
      rx_bad_o      <= 1'b0;
    end else begin
      rx_vd_valid_o <= mac_done_s1;
      rx_frame_o    <= mac_done_s1;
      rx_bad_o      <= mac_done_s1 && !mac_good;
      if (mac_done_s1) begin
        rx_vd_o[VD_GOOD]           <= mac_good;
        rx_vd_o[VD_TAG_LSB+:TAG_W] <= rx_beat_o[BT_TAG_LSB+:TAG_W];
      end
    end
  end

endmodule
