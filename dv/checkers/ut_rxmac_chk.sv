// ============================================================================
// ut_rxmac_chk.sv : receive MAC port assertions
// ============================================================================

module ut_rxmac_chk (
    clk,
    rst_n,
    rx_valid_o,
    rx_beat_o,
    rx_sof_o,
    rx_vd_valid_o,
    rx_vd_o,
    rx_frame_o,
    rx_bad_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rx_valid_o;
  input logic [BT_W-1:0] rx_beat_o;
  input logic rx_sof_o;
  input logic rx_vd_valid_o;
  input logic [VD_W-1:0] rx_vd_o;
  input logic rx_frame_o;
  input logic rx_bad_o;

  // --------------------------------------------------------------------------
  // Beat shape
  // --------------------------------------------------------------------------
  wire [BT_BE_W-1:0] chk_be = rx_beat_o[BT_BE_LSB+:BT_BE_W];
  wire chk_sof = rx_beat_o[BT_SOF];
  wire chk_eof = rx_beat_o[BT_EOF];

  // A partial or empty beat ends the frame.
  a_be_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid_o |-> (chk_be == 4'b0000 || chk_be == 4'b0001 || chk_be == 4'b0011 ||
                      chk_be == 4'b0111 || chk_be == 4'b1111));

  a_partial_is_last :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid_o && chk_be != 4'b1111 |-> chk_eof);

  // --------------------------------------------------------------------------
  // Frame pairing
  // --------------------------------------------------------------------------
  logic chk_in_frame_q;
  logic [TAG_W-1:0] chk_tag_q;
  logic chk_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_frame_q <= 1'b0;
      chk_tag_q      <= '0;
      chk_seen_q     <= 1'b0;
    end else if (rx_valid_o) begin
      chk_seen_q     <= 1'b1;
      chk_in_frame_q <= !chk_eof;
      chk_tag_q      <= rx_beat_o[BT_TAG_LSB+:TAG_W];
    end
  end

  a_sof_flop :
  assert property (@(posedge clk) disable iff (!rst_n) rx_sof_o == (rx_valid_o && chk_sof));

  a_sof_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid_o |-> (chk_sof == !chk_in_frame_q));

  a_tag_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid_o && !chk_sof |-> rx_beat_o[BT_TAG_LSB+:TAG_W] == chk_tag_q);

  a_tag_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid_o && chk_sof && chk_seen_q |-> rx_beat_o[BT_TAG_LSB+:TAG_W] == chk_tag_q + 1'b1);

  // --------------------------------------------------------------------------
  // One verdict per frame
  // --------------------------------------------------------------------------
  a_verdict_follows_eof :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid_o && chk_eof |=> rx_vd_valid_o);

  a_verdict_has_eof :
  assert property (@(posedge clk) disable iff (!rst_n) rx_vd_valid_o |-> $past(
      rx_valid_o && chk_eof
  ));

  a_verdict_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_vd_valid_o |-> rx_vd_o[VD_TAG_LSB+:TAG_W] == chk_tag_q);

  a_counters :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_frame_o == rx_vd_valid_o) && (rx_bad_o == (rx_vd_valid_o && !rx_vd_o[VD_GOOD])));

endmodule

bind ut_rxmac ut_rxmac_chk ut_rxmac_chk_i (.*);
