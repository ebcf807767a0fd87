// ============================================================================
// ut_arb_prop.sv : message order and no loss at the decoder
// ============================================================================

module ut_arb_prop (
    clk,
    rst_n,
    ln_valid_i,
    ln_beat_i,
    ln_vd_valid_i,
    ln_vd_i,
    frame_i,
    next_seq_wr_i,
    next_seq_i,
    ad_valid_o,
    ad_ready_i,
    ad_o,
    next_seq_o,
    gap_o,
    gap_first_o,
    gap_last_o,
    ab_out_state_q,
    ab_order_valid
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
  input logic [DF_W-1:0] frame_i;
  input logic next_seq_wr_i;
  input logic [SEQ_W-1:0] next_seq_i;
  input logic ad_valid_o;
  input logic ad_ready_i;
  input logic [AD_W-1:0] ad_o;
  input logic [SEQ_W-1:0] next_seq_o;
  input logic gap_o;
  input logic [SEQ_W-1:0] gap_first_o;
  input logic [SEQ_W-1:0] gap_last_o;
  input logic [1:0] ab_out_state_q;
  input logic ab_order_valid;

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

  // --------------------------------------------------------------------------
  // No loss below committed H
  // --------------------------------------------------------------------------
  // Covered messages are kept as a frontier, with the covered ranges above
  // it waiting for it. Committed H can pass a packet still queued in its
  // buffer, so a message below it is checked once no decided packet waits
  // for the decoder, and at once when it lies below the end of the last good
  // packet. Only frames that start after the last NEXT_SEQ write count as
  // sent, because a packet decoded before the write commits nothing.
  typedef struct {
    logic [SEQ_W-1:0] first;
    logic [SEQ_W-1:0] last;
  } range_t;

  function automatic bit seq_before(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    return $signed(a - b) < 0;
  endfunction

  // header fields of each line's frame in progress
  logic [LINES*16-1:0] loss_off_q;
  logic [LINES*64-1:0] loss_seq_q;
  logic [LINES*16-1:0] loss_cnt_q;
  logic [LINES-1:0] loss_seq_done_q;
  logic [LINES-1:0] loss_cnt_done_q;
  logic [LINES-1:0] loss_fresh_q;

  // frames that ended and wait for their verdict, by tag
  logic loss_slot_valid[LINES][TAGS];
  logic loss_slot_whole[LINES][TAGS];
  logic [SEQ_W-1:0] loss_slot_seq[LINES][TAGS];
  logic [15:0] loss_slot_cnt[LINES][TAGS];

  logic [SEQ_W-1:0] loss_base_q;
  logic [SEQ_W-1:0] loss_frontier_q;
  range_t loss_ahead[$];
  range_t loss_sent[$];
  logic loss_lost_q;
  logic [SEQ_W-1:0] loss_lost_seq_q;
  logic loss_short_q;
  logic [SEQ_W-1:0] loss_short_seq_q;

  wire [7:0] loss_seq_off = frame_i[DF_SEQ_OFF_LSB+:8];
  wire [2:0] loss_seq_wm1 = frame_i[DF_SEQ_WM1_LSB+:3];
  wire loss_seq_be = frame_i[DF_SEQ_BE];
  wire [7:0] loss_cnt_off = frame_i[DF_CNT_OFF_LSB+:8];
  wire loss_cnt_wm1 = frame_i[DF_CNT_WM1_LSB];
  wire loss_cnt_be = frame_i[DF_CNT_BE];
  wire loss_drained = (ab_out_state_q == 2'd0) && !ab_order_valid && !ad_valid_o;

  task automatic loss_cover(input logic [SEQ_W-1:0] first, input logic [SEQ_W-1:0] last);
    range_t r;
    bit moved;
    if (seq_before(last, first)) return;
    if (seq_before(loss_frontier_q, first)) begin
      r.first = first;
      r.last  = last;
      loss_ahead.push_back(r);
      return;
    end
    if (!seq_before(last, loss_frontier_q)) loss_frontier_q = last + 1'b1;
    do begin
      moved = 1'b0;
      for (int i = loss_ahead.size() - 1; i >= 0; i--) begin
        if (!seq_before(loss_frontier_q, loss_ahead[i].first)) begin
          if (!seq_before(loss_ahead[i].last, loss_frontier_q)) begin
            loss_frontier_q = loss_ahead[i].last + 1'b1;
          end
          loss_ahead.delete(i);
          moved = 1'b1;
        end
      end
    end while (moved);
  endtask

  // first message of first to last that no covered range holds, or last + 1
  function automatic logic [SEQ_W-1:0] loss_hole(input logic [SEQ_W-1:0] first,
                                                 input logic [SEQ_W-1:0] last);
    logic [SEQ_W-1:0] at = first;
    bit moved;
    if (seq_before(at, loss_frontier_q)) at = loss_frontier_q;
    do begin
      moved = 1'b0;
      foreach (loss_ahead[i]) begin
        if (!seq_before(at, loss_ahead[i].first) && !seq_before(loss_ahead[i].last, at)) begin
          at = loss_ahead[i].last + 1'b1;
          moved = 1'b1;
        end
      end
    end while (moved && !seq_before(last, at));
    return seq_before(last, at) ? last + 1'b1 : at;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_off_q       <= '0;
      loss_seq_q       <= '0;
      loss_cnt_q       <= '0;
      loss_seq_done_q  <= '0;
      loss_cnt_done_q  <= '0;
      loss_fresh_q     <= '0;
      loss_base_q      = '0;
      loss_frontier_q  = '0;
      loss_lost_q      <= 1'b0;
      loss_lost_seq_q  <= '0;
      loss_short_q     <= 1'b0;
      loss_short_seq_q <= '0;
      loss_ahead.delete();
      loss_sent.delete();
      for (int line = 0; line < LINES; line++) begin
        for (int tag = 0; tag < TAGS; tag++) loss_slot_valid[line][tag] = 1'b0;
      end
    end else begin
      logic [SEQ_W-1:0] limit;
      logic [SEQ_W-1:0] hole;
      logic lost;

      // header fields, counting the bytes of each frame
      for (int line = 0; line < LINES; line++) begin
        logic [BT_W-1:0] beat;
        logic [TAG_W-1:0] tag;
        logic [15:0] off;
        logic [63:0] seq;
        logic [15:0] cnt;
        logic seq_done;
        logic cnt_done;
        logic fresh;
        int k;

        beat = ln_beat_i[line*BT_W+:BT_W];
        tag = beat[BT_TAG_LSB+:TAG_W];
        if (ln_valid_i[line]) begin
          if (beat[BT_SOF]) begin
            off = '0;
            seq = '0;
            cnt = '0;
            seq_done = 1'b0;
            cnt_done = 1'b0;
            fresh = 1'b1;
            loss_slot_valid[line][tag] = 1'b0;
          end else begin
            off = loss_off_q[line*16+:16];
            seq = loss_seq_q[line*64+:64];
            cnt = loss_cnt_q[line*16+:16];
            seq_done = loss_seq_done_q[line];
            cnt_done = loss_cnt_done_q[line];
            fresh = loss_fresh_q[line] && !next_seq_wr_i;
          end
          for (int lane = 0; lane < LANES; lane++) begin
            if (beat[BT_BE_LSB+lane]) begin
              k = int'(off) - int'(loss_seq_off);
              if (k >= 0 && k <= int'(loss_seq_wm1)) begin
                seq[8*(loss_seq_be ? int'(loss_seq_wm1) - k : k)+:8] = beat[8*lane+:8];
                seq_done = seq_done || (k == int'(loss_seq_wm1));
              end
              k = int'(off) - int'(loss_cnt_off);
              if (k >= 0 && k <= int'(loss_cnt_wm1)) begin
                cnt[8*((loss_cnt_be && loss_cnt_wm1) ? 1 - k : k)+:8] = beat[8*lane+:8];
                cnt_done = cnt_done || (k == int'(loss_cnt_wm1));
              end
              off = off + 1'b1;
            end
          end
          loss_off_q[line*16+:16] <= off;
          loss_seq_q[line*64+:64] <= seq;
          loss_cnt_q[line*16+:16] <= cnt;
          loss_seq_done_q[line] <= seq_done;
          loss_cnt_done_q[line] <= cnt_done;
          loss_fresh_q[line] <= fresh;
          if (beat[BT_EOF]) begin
            loss_slot_valid[line][tag] = fresh;
            loss_slot_whole[line][tag] = seq_done && cnt_done;
            loss_slot_seq[line][tag] = seq[SEQ_W-1:0];
            loss_slot_cnt[line][tag] = cnt;
          end
        end else if (next_seq_wr_i) begin
          loss_fresh_q[line] <= 1'b0;
        end
      end

      // sent messages
      if (next_seq_wr_i) begin
        loss_sent.delete();
        for (int line = 0; line < LINES; line++) begin
          for (int tag = 0; tag < TAGS; tag++) loss_slot_valid[line][tag] = 1'b0;
        end
      end
      for (int line = 0; line < LINES; line++) begin
        logic [TAG_W-1:0] tag;
        range_t r;
        tag = ln_vd_i[line*VD_W+VD_TAG_LSB+:TAG_W];
        if (ln_vd_valid_i[line] && loss_slot_valid[line][tag]) begin
          if (ln_vd_i[line*VD_W+VD_GOOD] && loss_slot_whole[line][tag] &&
              (loss_slot_cnt[line][tag] != 16'd0)) begin
            r.first = loss_slot_seq[line][tag];
            r.last  = loss_slot_seq[line][tag] + SEQ_W'(loss_slot_cnt[line][tag]) - 1'b1;
            loss_sent.push_back(r);
          end
          loss_slot_valid[line][tag] = 1'b0;
        end
      end

      // covered messages
      if (next_seq_wr_i) begin
        loss_base_q     = next_seq_i;
        loss_frontier_q = next_seq_i;
        loss_ahead.delete();
      end else begin
        if (prop_carries && prop_known && prop_good) loss_cover(prop_first, prop_last);
        if (prop_wait_vd && prop_wait_good) loss_cover(prop_wait_first_q, prop_wait_last_q);
        if (gap_o) loss_cover(gap_first_o, gap_last_o);
      end

      // sent messages that are due and not covered
      limit = next_seq_o;
      if (!loss_drained && seq_before(prop_end_q, limit)) limit = prop_end_q;
      lost = 1'b0;
      hole = '0;
      if (!next_seq_wr_i) begin
        for (int i = loss_sent.size() - 1; i >= 0; i--) begin
          logic [SEQ_W-1:0] first;
          logic [SEQ_W-1:0] last;
          first = loss_sent[i].first;
          last  = loss_sent[i].last;
          if (seq_before(first, loss_base_q)) first = loss_base_q;
          if (!seq_before(last, limit)) last = limit - 1'b1;
          if (!seq_before(last, first) && !lost) begin
            hole = loss_hole(first, last);
            lost = (hole != last + 1'b1);
          end
          if (seq_before(loss_sent[i].last, loss_frontier_q) ||
              seq_before(loss_sent[i].last, loss_base_q)) begin
            loss_sent.delete(i);
          end
        end
      end
      loss_lost_q      <= lost;
      loss_lost_seq_q  <= hole;
      loss_short_q     <= !next_seq_wr_i && seq_before(loss_frontier_q, limit);
      loss_short_seq_q <= loss_frontier_q;
    end
  end

  a_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) !loss_lost_q)
  else $error("message %0d sent in a good frame passed without delivery or report",
              loss_lost_seq_q);

  a_committed_covered :
  assert property (@(posedge clk) disable iff (!rst_n) !loss_short_q)
  else $error("message %0d passed without delivery or report", loss_short_seq_q);

endmodule

bind ut_arb ut_arb_prop ut_arb_prop_i (
    .clk           (clk),
    .rst_n         (rst_n),
    .ln_valid_i    (ln_valid_i),
    .ln_beat_i     (ln_beat_i),
    .ln_vd_valid_i (ln_vd_valid_i),
    .ln_vd_i       (ln_vd_i),
    .frame_i       (frame_i),
    .next_seq_wr_i (next_seq_wr_i),
    .next_seq_i    (next_seq_i),
    .ad_valid_o    (ad_valid_o),
    .ad_ready_i    (ad_ready_i),
    .ad_o          (ad_o),
    .next_seq_o    (next_seq_o),
    .gap_o         (gap_o),
    .gap_first_o   (gap_first_o),
    .gap_last_o    (gap_last_o),
    .ab_out_state_q(ab_out_state_q),
    .ab_order_valid(ab_order_valid)
);
