// ============================================================================
// ut_parse_chk.sv : frame parser assertions
// ============================================================================

module ut_parse_chk (
    clk,
    rst_n,
    rx_vd_valid_i,
    feed_valid_o,
    feed_beat_o,
    host_valid_o,
    host_beat_o,
    vd_valid_o,
    vd_o,
    vd_bad_o,
    pa_hold_wr,
    pa_hold_ready,
    pa_route_wr,
    pa_route_ready,
    pa_hold_level,
    pa_route_level
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rx_vd_valid_i;
  input logic feed_valid_o;
  input logic [BT_W-1:0] feed_beat_o;
  input logic host_valid_o;
  input logic [BT_W-1:0] host_beat_o;
  input logic vd_valid_o;
  input logic [VD_W-1:0] vd_o;
  input logic vd_bad_o;
  input logic pa_hold_wr;
  input logic pa_hold_ready;
  input logic pa_route_wr;
  input logic pa_route_ready;
  input logic [4:0] pa_hold_level;
  input logic [2:0] pa_route_level;

  function automatic bit contiguous(input logic [3:0] be);
    return be inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111, 4'b0010, 4'b0110, 4'b1110,
                      4'b0100, 4'b1100, 4'b1000};
  endfunction

  // --------------------------------------------------------------------------
  // Feed beats
  // --------------------------------------------------------------------------
  logic chk_feed_open_q;
  logic chk_host_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_feed_open_q <= 1'b0;
      chk_host_open_q <= 1'b0;
    end else begin
      if (feed_valid_o) chk_feed_open_q <= !feed_beat_o[BT_EOF];
      if (host_valid_o) chk_host_open_q <= !host_beat_o[BT_EOF];
    end
  end

  a_feed_be_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) feed_valid_o |-> contiguous(
      feed_beat_o[BT_BE_LSB+:BT_BE_W]
  ));

  a_feed_empty_is_eof :
  assert property (@(posedge clk) disable iff (!rst_n)
      feed_valid_o && feed_beat_o[BT_BE_LSB+:BT_BE_W] == 4'b0000 |-> feed_beat_o[BT_EOF]);

  a_feed_sof_pairing :
  assert property (@(posedge clk) disable iff (!rst_n)
      feed_valid_o |-> feed_beat_o[BT_SOF] == !chk_feed_open_q);

  // --------------------------------------------------------------------------
  // Host beats
  // --------------------------------------------------------------------------
  a_host_be_from_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_valid_o |-> host_beat_o[BT_BE_LSB+:BT_BE_W] inside {4'b0000, 4'b0001, 4'b0011, 4'b0111,
                                                               4'b1111});

  a_host_sof_pairing :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_valid_o |-> host_beat_o[BT_SOF] == !chk_host_open_q);

  // --------------------------------------------------------------------------
  // Verdicts and queues
  // --------------------------------------------------------------------------
  a_one_verdict_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n) vd_valid_o == $past(rx_vd_valid_i));

  a_bad_flop :
  assert property (@(posedge clk) disable iff (!rst_n) vd_bad_o == (vd_valid_o && !vd_o[VD_GOOD]));

  a_hold_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) pa_hold_wr |-> pa_hold_ready);

  a_route_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) pa_route_wr |-> pa_route_ready);

  // A frame is routed by its eleventh beat, so the hold queue keeps a margin.
  a_hold_margin :
  assert property (@(posedge clk) disable iff (!rst_n) pa_hold_level <= 5'd13);

  a_route_margin :
  assert property (@(posedge clk) disable iff (!rst_n) pa_route_level <= 3'd3);

endmodule

bind ut_parse ut_parse_chk ut_parse_chk_i (.*);
