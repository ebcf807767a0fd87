// ============================================================================
// ut_txb_host.v : host transmit frame buffer and header parse
// ============================================================================

module ut_txb_host #(
    parameter PORT = 0
) (
    clk,
    rst_n,
    hs_valid_i,
    hs_ready_o,
    hs_data_i,
    hs_keep_i,
    hs_last_i,
    hs_user_i,
    refused_o,
    ready_o,
    free_i,
    len_o,
    session_o,
    on_session_o,
    retx_o,
    patch_ip_o,
    tcp_o,
    payload_len_o,
    ip_id_o,
    ip_sum_o,
    tcp_seq_o,
    tcp_sum_o,
    word_index_i,
    word_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam WORD_IDX_W = $clog2(HOST_FRAME_MAX / LANES);

  input wire clk;
  input wire rst_n;
  input wire hs_valid_i;
  output reg hs_ready_o;
  input wire [63:0] hs_data_i;
  input wire [7:0] hs_keep_i;
  input wire hs_last_i;
  /* verilator lint_off UNUSEDSIGNAL */  // the line port field is used by the stream demultiplexer
  input wire [HT_W-1:0] hs_user_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg refused_o;
  output reg ready_o;
  input wire free_i;
  output wire [7:0] len_o;
  output wire [SESSION_W-1:0] session_o;
  output wire on_session_o;
  output wire retx_o;
  output reg patch_ip_o;
  output reg tcp_o;
  output reg [15:0] payload_len_o;
  output wire [15:0] ip_id_o;
  output wire [15:0] ip_sum_o;
  output wire [SEQ_W-1:0] tcp_seq_o;
  output wire [15:0] tcp_sum_o;
  input wire [WORD_IDX_W-1:0] word_index_i;
  output reg [BT_DATA_W-1:0] word_o;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam BEATS = HOST_FRAME_MAX / 8;
  localparam BEAT_W = $clog2(BEATS) + 1;
  localparam integer BEATS_N = BEATS;
  localparam [BEAT_W-1:0] BEAT_OVER = BEATS_N[BEAT_W-1:0];
  localparam FRAME_BITS = 8 * HOST_FRAME_MAX;
  localparam [7:0] MIN_LEN = 8'd60;
  localparam [7:0] IP_HDR_END = 8'd34;
  localparam [7:0] TCP_HDR_END = 8'd54;
  localparam [7:0] PROTO_TCP = 8'd6;
  localparam [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam [7:0] IPV4_IHL5 = 8'h45;
  localparam ORDER_PORT = (PORT >= UT_FEED_PORTS) ? 1 : 0;

  // ==========================================================================
  // Fill
  // ==========================================================================
  reg [FRAME_BITS-1:0] hb_buffer_q;
  reg [BEAT_W-1:0] hb_beat_q;
  reg hb_full_q;
  reg [7:0] hb_len_q;
  reg [HT_W-1:0] hb_user_q;

  wire hb_accept = hs_valid_i && hs_ready_o;
  wire hb_last = hb_accept && hs_last_i;
  wire hb_over = (hb_beat_q == BEAT_OVER);

  // Lanes are packed from lane 0, so the last beat holds popcount(tkeep) bytes.
  reg [3:0] hb_keep_count;
  integer lane;

  always @(*) begin
    hb_keep_count = 4'd0;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      hb_keep_count = hb_keep_count + {3'd0, hs_keep_i[lane]};
    end
  end

  wire [7:0] hb_last_len = {hb_beat_q[BEAT_W-2:0], 3'b000} + {4'd0, hb_keep_count};
  wire hb_fits = !hb_over;
  wire hb_full_next = hb_full_q ? !free_i : (hb_last && hb_fits);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_beat_q  <= {BEAT_W{1'b0}};
      hb_full_q  <= 1'b0;
      hb_len_q   <= 8'd0;
      hs_ready_o <= 1'b1;
      refused_o  <= 1'b0;
    end else begin
      hb_full_q  <= hb_full_next;
      hs_ready_o <= !hb_full_next;
      refused_o  <= hb_last && !hb_fits;

      if (hb_last) begin
        hb_beat_q <= {BEAT_W{1'b0}};
      end else if (hb_accept && !hb_over) begin
        hb_beat_q <= hb_beat_q + 1'b1;
      end

      if (hb_last && hb_fits) begin
        hb_len_q <= hb_last_len;
      end
    end
  end

  // A frame past the buffer keeps its beats out, so the bytes already written
  // are simply overwritten by the next frame.
  integer beat;

  always @(posedge clk) begin
    for (beat = 0; beat < BEATS; beat = beat + 1) begin
      if (hb_accept && (hb_beat_q == beat[BEAT_W-1:0])) begin
        hb_buffer_q[beat*64+:64] <= hs_data_i;
      end
    end
    if (hb_accept && (hb_beat_q == {BEAT_W{1'b0}})) begin
      hb_user_q <= hs_user_i;
    end
  end

  // ==========================================================================
  // Header parse
  // ==========================================================================
  function automatic [7:0] frame_byte;
    input [FRAME_BITS-1:0] frame;
    input integer offset;
    begin
      frame_byte = frame[8*offset+:8];
    end
  endfunction

  wire [15:0] hb_ethertype = {frame_byte(hb_buffer_q, 12), frame_byte(hb_buffer_q, 13)};
  wire [7:0] hb_ver_ihl = frame_byte(hb_buffer_q, 14);
  wire [15:0] hb_total_len = {frame_byte(hb_buffer_q, 16), frame_byte(hb_buffer_q, 17)};
  wire [7:0] hb_proto = frame_byte(hb_buffer_q, 23);
  wire [3:0] hb_data_off = hb_buffer_q[8*46+4+:4];

  wire hb_on_session = (ORDER_PORT != 0) && hb_user_q[HT_ON_SESSION];
  wire hb_ipv4 = hb_on_session && (hb_ethertype == ETHERTYPE_IPV4) && (hb_ver_ihl[7:4] == 4'd4) &&
      (hb_len_q >= IP_HDR_END);
  wire hb_tcp = hb_ipv4 && (hb_ver_ihl == IPV4_IHL5) && (hb_proto == PROTO_TCP) &&
      (hb_len_q >= TCP_HDR_END);
  wire [15:0] hb_payload_len = hb_total_len - 16'd20 - {10'd0, hb_data_off, 2'b00};

  // The parse registers load once, in the cycle after the buffer fills, and
  // hold while the frame waits and is read, so they do not toggle while the
  // next frame is written.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_o       <= 1'b0;
      patch_ip_o    <= 1'b0;
      tcp_o         <= 1'b0;
      payload_len_o <= 16'd0;
    end else begin
      ready_o <= hb_full_q && !free_i;
      if (hb_full_q && !ready_o) begin
        patch_ip_o    <= hb_ipv4;
        tcp_o         <= hb_tcp;
        payload_len_o <= hb_tcp ? hb_payload_len : 16'd0;
      end
    end
  end

  assign len_o = (hb_len_q < MIN_LEN) ? MIN_LEN : hb_len_q;
  assign session_o = hb_user_q[HT_SESSION_LSB+:SESSION_W];
  assign on_session_o = hb_on_session;
  assign retx_o = hb_user_q[HT_RETX];
  assign ip_id_o = {frame_byte(hb_buffer_q, IP_ID_OFF), frame_byte(hb_buffer_q, IP_ID_OFF + 1)};
  assign ip_sum_o = {frame_byte(hb_buffer_q, IP_SUM_OFF), frame_byte(hb_buffer_q, IP_SUM_OFF + 1)};
  assign tcp_seq_o = {
    frame_byte(hb_buffer_q, TCP_SEQ_OFF),
    frame_byte(hb_buffer_q, TCP_SEQ_OFF + 1),
    frame_byte(hb_buffer_q, TCP_SEQ_OFF + 2),
    frame_byte(hb_buffer_q, TCP_SEQ_OFF + 3)
  };
  assign tcp_sum_o = {
    frame_byte(hb_buffer_q, TCP_SUM_OFF), frame_byte(hb_buffer_q, TCP_SUM_OFF + 1)
  };

  // ==========================================================================
  // Word read
  // ==========================================================================
  // Bytes past the frame read as zero, which pads a short frame to 60 bytes.
  reg [7:0] hb_position;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      hb_position = {1'b0, word_index_i, lane[1:0]};
      word_o[8*lane+:8] = (hb_position < hb_len_q) ?
          hb_buffer_q[{hb_position[6:0], 3'b000}+:8] : 8'd0;
    end
  end

endmodule
