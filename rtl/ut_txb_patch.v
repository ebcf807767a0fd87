// ============================================================================
// ut_txb_patch.v : header checksums and frame word patch
// ============================================================================

module ut_txb_patch (
    clk,
    patch_ip_i,
    patch_tcp_i,
    patch_order_i,
    seq_i,
    ack_i,
    window_i,
    price_i,
    qty_i,
    clord_i,
    ipid_i,
    tcp_fix_i,
    ip_fix_i,
    tcp_partial_i,
    ip_partial_i,
    price_off_i,
    qty_off_i,
    clord_off_i,
    word_index_i,
    word_i,
    word_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam WORD_IDX_W = $clog2(UT_TEMPLATE_BYTES / LANES);

  input wire clk;
  input wire patch_ip_i;
  input wire patch_tcp_i;
  input wire patch_order_i;
  input wire [SEQ_W-1:0] seq_i;
  input wire [SEQ_W-1:0] ack_i;
  input wire [15:0] window_i;
  input wire [PRICE_W-1:0] price_i;
  input wire [QTY_W-1:0] qty_i;
  input wire [31:0] clord_i;
  input wire [15:0] ipid_i;
  input wire [SEQ_W-1:0] tcp_fix_i;
  input wire [15:0] ip_fix_i;
  input wire [15:0] tcp_partial_i;
  input wire [15:0] ip_partial_i;
  input wire [7:0] price_off_i;
  input wire [7:0] qty_off_i;
  input wire [7:0] clord_off_i;
  input wire [WORD_IDX_W-1:0] word_index_i;
  input wire [BT_DATA_W-1:0] word_i;
  output reg [BT_DATA_W-1:0] word_o;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam POS_W = 8;
  localparam [POS_W-1:0] PAYLOAD_OFF = TCP_PAYLOAD_OFF;
  localparam [POS_W-1:0] ID_OFF = IP_ID_OFF;
  localparam [POS_W-1:0] IP_SUM = IP_SUM_OFF;
  localparam [POS_W-1:0] SEQ_OFF = TCP_SEQ_OFF;
  localparam [POS_W-1:0] ACK_OFF = TCP_ACK_OFF;
  localparam [POS_W-1:0] WIN_OFF = TCP_WIN_OFF;
  localparam [POS_W-1:0] SUM_OFF = TCP_SUM_OFF;

  // network-order pair of 16-bit words for ut_csum, first word in lanes 0-1
  function automatic [31:0] csum_pair;
    input [15:0] first;
    input [15:0] second;
    begin
      csum_pair = {second[7:0], second[15:8], first[7:0], first[15:8]};
    end
  endfunction

  // byte k of a 32-bit big-endian field
  function automatic [7:0] field_byte;
    input [31:0] value;
    input [1:0] k;
    begin
      case (k)
        2'd0:    field_byte = value[31:24];
        2'd1:    field_byte = value[23:16];
        2'd2:    field_byte = value[15:8];
        default: field_byte = value[7:0];
      endcase
    end
  endfunction

  // ==========================================================================
  // Checksums
  // ==========================================================================
  // Free-running adder trees over the frame record. The record is stable from
  // the cycle after the take, so the TCP sum settles four cycles after it and
  // the IPv4 sum three, long before their words are patched. For a host frame
  // the order fields are zero and the fix terms carry the complements of the
  // old sequence number and identification, which makes the RFC 1624
  // incremental update.
  localparam PATCH_FIELDS = 6;

  // sequence, acknowledgement, price with window, quantity, client order ID,
  // host fix term
  wire [PATCH_FIELDS*32-1:0] txb_field = {tcp_fix_i, clord_i, qty_i, price_i, ack_i, seq_i};
  wire [PATCH_FIELDS*16-1:0] txb_field_base = {48'd0, window_i, 32'd0};
  wire [PATCH_FIELDS*16-1:0] txb_field_sum;
  reg [PATCH_FIELDS*16-1:0] txb_field_sum_s1;
  wire [15:0] txb_sum_left;
  wire [15:0] txb_sum_right;
  wire [15:0] txb_sum_total;
  wire [15:0] txb_sum_ip;
  reg [15:0] txb_sum_left_s2;
  reg [15:0] txb_sum_right_s2;
  reg [15:0] txb_tcp_sum_s3;
  reg [15:0] txb_ip_sum_s1;

  genvar field;
  generate
    for (field = 0; field < PATCH_FIELDS; field = field + 1) begin : g_field
      ut_csum u_sum (
          .sum_i (txb_field_base[field*16+:16]),
          .data_i(csum_pair(txb_field[field*32+16+:16], txb_field[field*32+:16])),
          .be_i  (4'b1111),
          .sum_o (txb_field_sum[field*16+:16])
      );
    end
  endgenerate

  ut_csum u_sum_left (
      .sum_i (txb_field_sum_s1[0+:16]),
      .data_i(csum_pair(txb_field_sum_s1[16+:16], txb_field_sum_s1[32+:16])),
      .be_i  (4'b1111),
      .sum_o (txb_sum_left)
  );

  ut_csum u_sum_right (
      .sum_i (txb_field_sum_s1[48+:16]),
      .data_i(csum_pair(txb_field_sum_s1[64+:16], txb_field_sum_s1[80+:16])),
      .be_i  (4'b1111),
      .sum_o (txb_sum_right)
  );

  ut_csum u_sum_total (
      .sum_i (txb_sum_left_s2),
      .data_i(csum_pair(txb_sum_right_s2, tcp_partial_i)),
      .be_i  (4'b1111),
      .sum_o (txb_sum_total)
  );

  ut_csum u_sum_ip (
      .sum_i (ip_partial_i),
      .data_i(csum_pair(ip_fix_i, ipid_i)),
      .be_i  (4'b1111),
      .sum_o (txb_sum_ip)
  );

  always @(posedge clk) begin
    txb_field_sum_s1 <= txb_field_sum;
    txb_sum_left_s2  <= txb_sum_left;
    txb_sum_right_s2 <= txb_sum_right;
    txb_tcp_sum_s3   <= ~txb_sum_total;
    txb_ip_sum_s1    <= ~txb_sum_ip;
  end

  // ==========================================================================
  // Word patch
  // ==========================================================================
  reg [POS_W-1:0] txb_position;
  reg [POS_W-1:0] txb_seq_index;
  reg [POS_W-1:0] txb_ack_index;
  reg [POS_W-1:0] txb_price_index;
  reg [POS_W-1:0] txb_qty_index;
  reg [POS_W-1:0] txb_clord_index;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      txb_position = {1'b0, word_index_i, lane[1:0]};
      txb_seq_index = txb_position - SEQ_OFF;
      txb_ack_index = txb_position - ACK_OFF;
      txb_price_index = txb_position - price_off_i;
      txb_qty_index = txb_position - qty_off_i;
      txb_clord_index = txb_position - clord_off_i;
      word_o[8*lane+:8] = word_i[8*lane+:8];

      // IPv4 identification and header checksum
      if (patch_ip_i && txb_position == ID_OFF) begin
        word_o[8*lane+:8] = ipid_i[15:8];
      end
      if (patch_ip_i && txb_position == ID_OFF + 1) begin
        word_o[8*lane+:8] = ipid_i[7:0];
      end
      if (patch_ip_i && txb_position == IP_SUM) begin
        word_o[8*lane+:8] = txb_ip_sum_s1[15:8];
      end
      if (patch_ip_i && txb_position == IP_SUM + 1) begin
        word_o[8*lane+:8] = txb_ip_sum_s1[7:0];
      end

      // TCP sequence and checksum
      if (patch_tcp_i && txb_seq_index < 4) begin
        word_o[8*lane+:8] = field_byte(seq_i, txb_seq_index[1:0]);
      end
      if (patch_tcp_i && txb_position == SUM_OFF) begin
        word_o[8*lane+:8] = txb_tcp_sum_s3[15:8];
      end
      if (patch_tcp_i && txb_position == SUM_OFF + 1) begin
        word_o[8*lane+:8] = txb_tcp_sum_s3[7:0];
      end

      // order fields
      if (patch_order_i && txb_ack_index < 4) begin
        word_o[8*lane+:8] = field_byte(ack_i, txb_ack_index[1:0]);
      end
      if (patch_order_i && txb_position == WIN_OFF) begin
        word_o[8*lane+:8] = window_i[15:8];
      end
      if (patch_order_i && txb_position == WIN_OFF + 1) begin
        word_o[8*lane+:8] = window_i[7:0];
      end
      if (patch_order_i && txb_position >= PAYLOAD_OFF && txb_price_index < 4) begin
        word_o[8*lane+:8] = field_byte(price_i, txb_price_index[1:0]);
      end
      if (patch_order_i && txb_position >= PAYLOAD_OFF && txb_qty_index < 4) begin
        word_o[8*lane+:8] = field_byte(qty_i, txb_qty_index[1:0]);
      end
      if (patch_order_i && txb_position >= PAYLOAD_OFF && txb_clord_index < 4) begin
        word_o[8*lane+:8] = field_byte(clord_i, txb_clord_index[1:0]);
      end
    end
  end


endmodule
