// ============================================================================
// ut_arb_prop.sv : message order at the decoder assertions
// ============================================================================

module ut_arb_prop (
    clk,
    rst_n,
    ln_valid_i,
    ln_beat_i,
    ln_vd_valid_i,
    ln_vd_i,
    next_seq_wr_i,
    next_seq_i,
    ad_valid_o,
    ad_ready_i,
    ad_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam LINES = 2;
  localparam TAGS = 1 << TAG_W;

  input logic clk;
  input logic rst_n;
  input logic [LINES-1:0] ln_valid_i;
  input logic [LINES*BT_W-1:0] ln_beat_i;
  input logic [LINES-1:0] ln_vd_valid_i;
  input logic [LINES*VD_W-1:0] ln_vd_i;
  input logic next_seq_wr_i;
  input logic [SEQ_W-1:0] next_seq_i;
  input logic ad_valid_o;
  input logic ad_ready_i;
  input logic [AD_W-1:0] ad_o;

  // --------------------------------------------------------------------------
  // Verdicts of each line's frames by tag
  // --------------------------------------------------------------------------
  logic [LINES*TAGS-1:0] prop_known_q;
  logic [LINES*TAGS-1:0] prop_good_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prop_known_q <= '0;
      prop_good_q  <= '0;
    end else begin
      for (int line = 0; line < LINES; line++) begin
        if (ln_valid_i[line] && ln_beat_i[line*BT_W+BT_SOF]) begin
          prop_known_q[line*TAGS+ln_beat_i[line*BT_W+BT_TAG_LSB+:TAG_W]] <= 1'b0;
        end
        if (ln_vd_valid_i[line]) begin
          prop_known_q[line*TAGS+ln_vd_i[line*VD_W+VD_TAG_LSB+:TAG_W]] <= 1'b1;
          prop_good_q[line*TAGS+ln_vd_i[line*VD_W+VD_TAG_LSB+:TAG_W]]  <= ln_vd_i[line*VD_W+VD_GOOD];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Packets at the decoder
  // --------------------------------------------------------------------------
  wire prop_sop = ad_valid_o && ad_ready_i && ad_o[AD_SOP];
  wire [SEQ_W-1:0] prop_seq = ad_o[AD_SEQ_LSB+:SEQ_W];
  wire [AD_CNT_W-1:0] prop_count = ad_o[AD_CNT_LSB+:AD_CNT_W];
  wire [AD_SKIP_W-1:0] prop_skip = ad_o[AD_SKIP_LSB+:AD_SKIP_W];
  wire prop_line = ad_o[AD_PORT_LSB];
  wire [TAG_W-1:0] prop_tag = ad_o[AD_TAG_LSB+:TAG_W];
  wire prop_carries = prop_sop && (prop_skip < prop_count);
  wire [SEQ_W-1:0] prop_first = prop_seq + SEQ_W'(prop_skip);
  wire [SEQ_W-1:0] prop_last = prop_seq + SEQ_W'(prop_count) - 1'b1;
  wire prop_vd_now = ln_vd_valid_i[prop_line] &&
      (ln_vd_i[prop_line*VD_W+VD_TAG_LSB+:TAG_W] == prop_tag);
  wire prop_known = prop_known_q[prop_line*TAGS+prop_tag] || prop_vd_now;
  wire prop_good = prop_vd_now ? ln_vd_i[prop_line*VD_W+VD_GOOD] :
      prop_good_q[prop_line*TAGS+prop_tag];

  // end of the last good packet, and the packet that waits for its verdict
  logic [SEQ_W-1:0] prop_end_q;
  logic prop_wait_q;
  logic prop_wait_line_q;
  logic [TAG_W-1:0] prop_wait_tag_q;
  logic [SEQ_W-1:0] prop_wait_first_q;
  logic [SEQ_W-1:0] prop_wait_last_q;

  wire prop_wait_vd = prop_wait_q && ln_vd_valid_i[prop_wait_line_q] &&
      (ln_vd_i[prop_wait_line_q*VD_W+VD_TAG_LSB+:TAG_W] == prop_wait_tag_q);
  wire prop_wait_good = ln_vd_i[prop_wait_line_q*VD_W+VD_GOOD];

  // A NEXT_SEQ write sets the end and leaves a waiting packet uncommitted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prop_end_q  <= '0;
      prop_wait_q <= 1'b0;
    end else begin
      if (next_seq_wr_i) begin
        prop_end_q <= next_seq_i;
      end else if (prop_wait_vd && prop_wait_good) begin
        prop_end_q <= prop_wait_last_q + 1'b1;
      end else if (prop_carries && prop_known && prop_good) begin
        prop_end_q <= prop_last + 1'b1;
      end

      if (next_seq_wr_i) begin
        prop_wait_q <= 1'b0;
      end else if (prop_carries && !prop_known) begin
        prop_wait_q       <= 1'b1;
        prop_wait_line_q  <= prop_line;
        prop_wait_tag_q   <= prop_tag;
        prop_wait_first_q <= prop_first;
        prop_wait_last_q  <= prop_last;
      end else if (prop_wait_vd) begin
        prop_wait_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Order
  // --------------------------------------------------------------------------
  a_one_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) prop_carries |-> !prop_wait_q);

  a_good_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      prop_carries && prop_known && prop_good && !next_seq_wr_i |->
      $signed(prop_first - prop_end_q) >= 0);

  a_waiting_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      prop_wait_vd && prop_wait_good && !next_seq_wr_i |->
      $signed(prop_wait_first_q - prop_end_q) >= 0);

endmodule

bind ut_arb ut_arb_prop ut_arb_prop_i (
    .clk          (clk),
    .rst_n        (rst_n),
    .ln_valid_i   (ln_valid_i),
    .ln_beat_i    (ln_beat_i),
    .ln_vd_valid_i(ln_vd_valid_i),
    .ln_vd_i      (ln_vd_i),
    .next_seq_wr_i(next_seq_wr_i),
    .next_seq_i   (next_seq_i),
    .ad_valid_o   (ad_valid_o),
    .ad_ready_i   (ad_ready_i),
    .ad_o         (ad_o)
);
