// ============================================================================
// ut_arb_chk.sv : A/B arbiter assertions
// ============================================================================

module ut_arb_chk #(
    parameter int FEED = 0
) (
    clk,
    rst_n,
    ad_valid_o,
    ad_ready_i,
    ad_o,
    ab_order_push,
    ab_order_ready,
    ab_decide,
    ab_sel,
    ab_cur_open,
    ab_cur_line_q,
    ln_hd_push,
    ln_hd_ready,
    ln_hd_level,
    ln_act_push,
    ln_act_ready,
    ln_act_level,
    ln_end_push,
    ln_end_ready,
    ln_end_level,
    ln_pkts
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic ad_valid_o;
  input logic ad_ready_i;
  input logic [AD_W-1:0] ad_o;
  input logic ab_order_push;
  input logic ab_order_ready;
  input logic ab_decide;
  input logic ab_sel;
  input logic ab_cur_open;
  input logic ab_cur_line_q;
  input logic [1:0] ln_hd_push;
  input logic [1:0] ln_hd_ready;
  input logic [11:0] ln_hd_level;
  input logic [1:0] ln_act_push;
  input logic [1:0] ln_act_ready;
  input logic [11:0] ln_act_level;
  input logic [1:0] ln_end_push;
  input logic [1:0] ln_end_ready;
  input logic [11:0] ln_end_level;
  input logic [11:0] ln_pkts;

  // The deciding line port of feed f is 2f or 2f+1. FEED comes through the
  // bind because an upward reference to ut_arb picks one instance of many.
  localparam logic [PORT_W-2:0] FEED_PAIR = FEED[PORT_W-2:0];

  // --------------------------------------------------------------------------
  // Valid/ready
  // --------------------------------------------------------------------------
  a_ad_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ad_valid_o && !ad_ready_i |=> ad_valid_o && $stable(
      ad_o
  ));

  // --------------------------------------------------------------------------
  // Beat shape and packet pairing
  // --------------------------------------------------------------------------
  wire [3:0] chk_be = ad_o[AD_BE_LSB+:4];
  wire chk_take = ad_valid_o && ad_ready_i;

  a_be_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      ad_valid_o |-> chk_be inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111, 4'b0010, 4'b0110,
                                    4'b1110, 4'b0100, 4'b1100, 4'b1000});

  a_empty_only_at_eop :
  assert property (@(posedge clk) disable iff (!rst_n)
      ad_valid_o && chk_be == 4'b0000 |-> ad_o[AD_EOP]);

  logic chk_open_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_open_q <= 1'b0;
    else if (chk_take) chk_open_q <= !ad_o[AD_EOP];
  end

  a_sop_pairing :
  assert property (@(posedge clk) disable iff (!rst_n) ad_valid_o |-> ad_o[AD_SOP] == !chk_open_q);

  a_port_of_feed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ad_valid_o |-> ad_o[AD_PORT_LSB+1+:PORT_W-1] == FEED_PAIR);

  // --------------------------------------------------------------------------
  // Decisions
  // --------------------------------------------------------------------------
  a_first_arrival_decided_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      ab_decide && ab_cur_open |-> ab_sel == ab_cur_line_q);

  // --------------------------------------------------------------------------
  // Queues
  // --------------------------------------------------------------------------
  a_order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ab_order_push |-> ab_order_ready);

  // Every packet in a buffer has at most one header and one action queued.
  for (genvar line = 0; line < 2; line++) begin : g_line
    wire [5:0] chk_hd_level = ln_hd_level[6*line+:6];
    wire [5:0] chk_act_level = ln_act_level[6*line+:6];
    wire [5:0] chk_end_level = ln_end_level[6*line+:6];
    wire [5:0] chk_pkts = ln_pkts[6*line+:6];

    a_hdr_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) ln_hd_push[line] |-> ln_hd_ready[line]);

    a_act_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) ln_act_push[line] |-> ln_act_ready[line]);

    a_end_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) ln_end_push[line] |-> ln_end_ready[line]);

    a_queues_within_packets :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_hd_level + chk_act_level <= chk_pkts && chk_end_level <= chk_pkts);
  end

endmodule

bind ut_arb ut_arb_chk #(
    .FEED(FEED)
) ut_arb_chk_i (
    .clk           (clk),
    .rst_n         (rst_n),
    .ad_valid_o    (ad_valid_o),
    .ad_ready_i    (ad_ready_i),
    .ad_o          (ad_o),
    .ab_order_push (ab_order_push),
    .ab_order_ready(ab_order_ready),
    .ab_decide     (ab_decide),
    .ab_sel        (ab_sel),
    .ab_cur_open   (ab_cur_open),
    .ab_cur_line_q (ab_cur_line_q),
    .ln_hd_push    ({g_line[1].u_line.hd_push, g_line[0].u_line.hd_push}),
    .ln_hd_ready   ({g_line[1].u_line.hd_wr_ready, g_line[0].u_line.hd_wr_ready}),
    .ln_hd_level   ({g_line[1].u_line.hd_level, g_line[0].u_line.hd_level}),
    .ln_act_push   ({g_line[1].u_line.act_push_i, g_line[0].u_line.act_push_i}),
    .ln_act_ready  ({g_line[1].u_line.act_wr_ready, g_line[0].u_line.act_wr_ready}),
    .ln_act_level  ({g_line[1].u_line.act_level, g_line[0].u_line.act_level}),
    .ln_end_push   ({g_line[1].u_line.end_push, g_line[0].u_line.end_push}),
    .ln_end_ready  ({g_line[1].u_line.end_wr_ready, g_line[0].u_line.end_wr_ready}),
    .ln_end_level  ({g_line[1].u_line.end_level, g_line[0].u_line.end_level}),
    .ln_pkts       ({g_line[1].u_line.ln_pkts_q, g_line[0].u_line.ln_pkts_q})
);
