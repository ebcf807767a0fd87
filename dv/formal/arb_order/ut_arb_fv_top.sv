// ============================================================================
// ut_arb_fv_top.sv : A/B arbiter fed with framed packets on both lines
// ============================================================================

module ut_arb_fv_top (
    clk,
    beat_valid_i,
    beat_last_i,
    beat_keep_i,
    beat_data_i,
    sof_stamp_i,
    vd_valid_i,
    vd_good_i,
    stamp_i,
    next_seq_i,
    hole_timeout_i,
    clear_valid_i,
    clear_i,
    ad_ready_i,
    watch_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // A buffer of 4 words keeps room for a packet of one word, so that a copy
  // read late is lost within the depth of the proof.
  localparam LINES     = 2;
  localparam PKT_WORDS = 1;
  localparam PKT_DEPTH = 4;
  localparam TABLE_W   = 6;
  localparam TABLE     = 1 << TABLE_W;

  input wire clk;
  input wire [LINES-1:0] beat_valid_i;
  input wire [LINES-1:0] beat_last_i;
  input wire [LINES*2-1:0] beat_keep_i;
  input wire [LINES*BT_DATA_W-1:0] beat_data_i;
  input wire [LINES*4*STAMP_W-1:0] sof_stamp_i;
  input wire [LINES-1:0] vd_valid_i;
  input wire [LINES-1:0] vd_good_i;
  input wire [STAMP_W-1:0] stamp_i;
  input wire [SEQ_W-1:0] next_seq_i;
  input wire [31:0] hole_timeout_i;
  input wire clear_valid_i;
  input wire [31:0] clear_i;
  input wire ad_ready_i;
  input wire [SEQ_W-1:0] watch_i;

  // ==========================================================================
  // Reset and the first expected sequence number
  // ==========================================================================
  reg fv_rst_n = 1'b0;
  reg fv_first_q = 1'b0;

  always @(posedge clk) begin
    fv_rst_n   <= 1'b1;
    fv_first_q <= fv_rst_n;
  end

  // NEXT_SEQ is written once, in the first cycle after reset
  wire fv_next_seq_wr = fv_rst_n && !fv_first_q;

  // ==========================================================================
  // Line frames
  // ==========================================================================
  // Each line sends frames of two beats or more, with the payload from lane 2
  // of the first beat, a tag that counts frames and one verdict per frame. A
  // line starts its next frame only after the verdict of the last one, which
  // the arbiter relies on. Only the header bytes that hold the sequence
  // number and the count are free: sequence numbers take bits 3:0 and bit 12,
  // and counts run from 0 to 3, so that packets overlap, repeat and leave
  // gaps within a few frames, and a gap can leave a line 4,096 behind. Every
  // other byte is 0.
  reg [LINES-1:0] fv_in_frame_q;
  reg [LINES-1:0] fv_second_q;
  reg [LINES-1:0] fv_owed_q;
  reg [LINES*TAG_W-1:0] fv_tag_q;
  reg [LINES*BT_W-1:0] fv_beat;
  reg [LINES-1:0] fv_beat_valid;
  reg [LINES-1:0] fv_frame_ok;
  reg [LINES*VD_W-1:0] fv_vd;
  integer line;

  always @(*) begin
    for (line = 0; line < LINES; line = line + 1) begin
      fv_beat_valid[line] = fv_rst_n && beat_valid_i[line];
      fv_beat[line*BT_W+:BT_W] = {BT_W{1'b0}};
      // sequence bytes 0 and 1 in lanes 2 and 3 of the first beat, bytes 2
      // and 3 and the count in the second
      if (!fv_in_frame_q[line]) begin
        fv_beat[line*BT_W+BT_DATA_LSB+:BT_DATA_W] = 32'd0;
      end else if (fv_second_q[line]) begin
        fv_beat[line*BT_W+BT_DATA_LSB+:BT_DATA_W] = {
          6'd0,
          beat_data_i[line*BT_DATA_W+24+:2],
          8'd0,
          4'd0,
          beat_data_i[line*BT_DATA_W+8+:4],
          3'd0,
          beat_data_i[line*BT_DATA_W+4],
          4'd0
        };
      end else begin
        fv_beat[line*BT_W+BT_DATA_LSB+:BT_DATA_W] = 32'd0;
      end
      fv_beat[line*BT_W+BT_TAG_LSB+:TAG_W] = fv_tag_q[line*TAG_W+:TAG_W];
      fv_beat[line*BT_W+BT_SOF] = !fv_in_frame_q[line];
      fv_beat[line*BT_W+BT_EOF] = fv_in_frame_q[line] && beat_last_i[line];
      if (!fv_in_frame_q[line]) begin
        fv_beat[line*BT_W+BT_BE_LSB+:BT_BE_W] = 4'b1100;
      end else if (beat_last_i[line]) begin
        case (beat_keep_i[line*2+:2])
          2'd0: fv_beat[line*BT_W+BT_BE_LSB+:BT_BE_W] = 4'b0001;
          2'd1: fv_beat[line*BT_W+BT_BE_LSB+:BT_BE_W] = 4'b0011;
          2'd2: fv_beat[line*BT_W+BT_BE_LSB+:BT_BE_W] = 4'b0111;
          default: fv_beat[line*BT_W+BT_BE_LSB+:BT_BE_W] = 4'b1111;
        endcase
      end else begin
        fv_beat[line*BT_W+BT_BE_LSB+:BT_BE_W] = 4'b1111;
      end

      // a new frame waits for the verdict of the last one
      fv_frame_ok[line] = !beat_valid_i[line] || fv_in_frame_q[line] || !fv_owed_q[line];

      fv_vd[line*VD_W+:VD_W] = {fv_tag_q[line*TAG_W+:TAG_W] - 1'b1, vd_good_i[line]};
    end
  end

  always @(posedge clk or negedge fv_rst_n) begin
    if (!fv_rst_n) begin
      fv_in_frame_q <= {LINES{1'b0}};
      fv_second_q   <= {LINES{1'b0}};
      fv_owed_q     <= {LINES{1'b0}};
      fv_tag_q      <= {LINES * TAG_W{1'b0}};
    end else begin
      for (line = 0; line < LINES; line = line + 1) begin
        if (fv_beat_valid[line]) begin
          fv_in_frame_q[line] <= !fv_beat[line*BT_W+BT_EOF];
          fv_second_q[line]   <= !fv_in_frame_q[line];
          if (fv_beat[line*BT_W+BT_EOF]) begin
            fv_owed_q[line] <= 1'b1;
            fv_tag_q[line*TAG_W+:TAG_W] <= fv_tag_q[line*TAG_W+:TAG_W] + 1'b1;
          end
        end
        if (vd_valid_i[line]) begin
          fv_owed_q[line] <= 1'b0;
        end
      end
    end
  end

  m_frame_start :
  assume property (@(posedge clk) fv_frame_ok == {LINES{1'b1}});

  m_verdict_owed :
  assume property (@(posedge clk) (vd_valid_i & ~fv_owed_q) == {LINES{1'b0}});

  m_first_seq :
  assume property (@(posedge clk) next_seq_i < 32'd16);

  // The decoder takes a beat in every cycle from the second cycle after
  // reset, as its ready flop does.
  m_decoder :
  assume property (@(posedge clk) ad_ready_i == fv_first_q);

  // Stamps carry no order.
  m_stamps :
  assume property (@(posedge clk)
      (stamp_i == 16'd0) && (sof_stamp_i == {LINES * 4 * STAMP_W{1'b0}}));

  // Layout B header: sequence u32 big-endian at 0, count u16 big-endian at 4
  reg [DF_W-1:0] fv_layout;

  always @(*) begin
    fv_layout = {DF_W{1'b0}};
    fv_layout[DF_HDR_LEN_LSB+:8] = 8'd10;
    fv_layout[DF_SEQ_OFF_LSB+:8] = 8'd0;
    fv_layout[DF_SEQ_WM1_LSB+:3] = 3'd3;
    fv_layout[DF_SEQ_BE] = 1'b1;
    fv_layout[DF_CNT_OFF_LSB+:8] = 8'd4;
    fv_layout[DF_CNT_WM1_LSB+:3] = 3'd1;
    fv_layout[DF_CNT_BE] = 1'b1;
  end

  // ==========================================================================
  // Arbiter
  // ==========================================================================
  wire ad_valid;
  wire [AD_W-1:0] ad;
  wire [SEQ_W-1:0] committed;
  wire stale;
  wire [LINES-1:0] dead;
  wire gap;
  wire [SEQ_W-1:0] gap_first;
  wire [SEQ_W-1:0] gap_last;

  ut_arb #(
      .FEED       (0),
      .PKT_WORDS  (PKT_WORDS),
      .PKT_DEPTH  (PKT_DEPTH),
      .ORDER_DEPTH(2 * PKT_DEPTH)
  ) u_arb (
      .clk           (clk),
      .rst_n         (fv_rst_n),
      .ln_valid_i    (fv_beat_valid),
      .ln_beat_i     (fv_beat),
      .ln_sof_stamp_i(sof_stamp_i),
      .ln_vd_valid_i (vd_valid_i),
      .ln_vd_i       (fv_vd),
      .frame_i       (fv_layout),
      .stamp_i       (stamp_i),
      .next_seq_wr_i (fv_next_seq_wr),
      .next_seq_i    (next_seq_i),
      .hole_timeout_i(hole_timeout_i),
      .clear_valid_i (clear_valid_i),
      .clear_i       (clear_i),
      .ad_valid_o    (ad_valid),
      .ad_ready_i    (ad_ready_i),
      .ad_o          (ad),
      .next_seq_o    (committed),
      .dup_o         (),
      .ovf_o         (),
      .stale_o       (stale),
      .stale_gen_o   (),
      .dead_o        (dead),
      .gap_o         (gap),
      .gap_first_o   (gap_first),
      .gap_last_o    (gap_last),
      .ev_valid_o    (),
      .ev_o          ()
  );

  // ==========================================================================
  // Message order at the decoder
  // ==========================================================================
  // Verdicts are kept per line and tag. A delivered packet counts once its
  // verdict is good, and every good packet must start at or after the end
  // of the last good one.
  reg [LINES*TABLE-1:0] fv_known_q;
  reg [LINES*TABLE-1:0] fv_good_q;
  reg fv_next_set_q;
  reg [SEQ_W-1:0] fv_end_q;
  reg fv_wait_q;
  reg fv_wait_line_q;
  reg [TABLE_W-1:0] fv_wait_tag_q;
  reg [SEQ_W-1:0] fv_wait_first_q;
  reg [SEQ_W-1:0] fv_wait_last_q;

  wire fv_sop = fv_rst_n && ad_valid && ad_ready_i && ad[AD_SOP];
  wire [SEQ_W-1:0] fv_seq = ad[AD_SEQ_LSB+:SEQ_W];
  wire [AD_CNT_W-1:0] fv_count = ad[AD_CNT_LSB+:AD_CNT_W];
  wire [AD_SKIP_W-1:0] fv_skip = ad[AD_SKIP_LSB+:AD_SKIP_W];
  wire fv_line = ad[AD_PORT_LSB];
  wire [TABLE_W-1:0] fv_tag = ad[AD_TAG_LSB+:TABLE_W];
  wire fv_carries = fv_sop && ({16'd0, fv_skip} < {16'd0, fv_count});
  wire [SEQ_W-1:0] fv_first = fv_seq + {{(SEQ_W - AD_SKIP_W) {1'b0}}, fv_skip};
  wire [SEQ_W-1:0] fv_last = fv_seq + {{(SEQ_W - AD_CNT_W) {1'b0}}, fv_count} - 1'b1;
  // a verdict in the cycle of the packet start counts as known
  wire fv_vd_now = vd_valid_i[fv_line] && (fv_vd[fv_line*VD_W+VD_TAG_LSB+:TABLE_W] == fv_tag);
  wire fv_known = fv_known_q[{fv_line, fv_tag}] || fv_vd_now;
  wire fv_good = fv_vd_now ? vd_good_i[fv_line] : fv_good_q[{fv_line, fv_tag}];

  // verdict of the waiting packet in this cycle
  wire fv_wait_vd = fv_wait_q && vd_valid_i[fv_wait_line_q] &&
      (fv_vd[fv_wait_line_q*VD_W+VD_TAG_LSB+:TABLE_W] == fv_wait_tag_q);
  wire fv_wait_good = vd_good_i[fv_wait_line_q];

  always @(posedge clk or negedge fv_rst_n) begin
    if (!fv_rst_n) begin
      fv_known_q    <= {LINES * TABLE{1'b0}};
      fv_good_q     <= {LINES * TABLE{1'b0}};
      fv_next_set_q <= 1'b0;
      fv_end_q      <= {SEQ_W{1'b0}};
      fv_wait_q     <= 1'b0;
    end else begin
      for (line = 0; line < LINES; line = line + 1) begin
        if (fv_beat_valid[line] && !fv_in_frame_q[line]) begin
          fv_known_q[line*TABLE+fv_tag_q[line*TAG_W+:TABLE_W]] <= 1'b0;
        end
        if (vd_valid_i[line]) begin
          fv_known_q[line*TABLE+fv_vd[line*VD_W+VD_TAG_LSB+:TABLE_W]] <= 1'b1;
          fv_good_q[line*TABLE+fv_vd[line*VD_W+VD_TAG_LSB+:TABLE_W]]  <= vd_good_i[line];
        end
      end

      if (fv_next_seq_wr) begin
        fv_end_q <= next_seq_i;
      end else if (fv_wait_vd && fv_wait_good) begin
        fv_end_q <= fv_wait_last_q + 1'b1;
      end else if (fv_carries && fv_known && fv_good) begin
        fv_end_q <= fv_last + 1'b1;
      end

      if (fv_carries && !fv_known) begin
        fv_wait_q       <= 1'b1;
        fv_wait_line_q  <= fv_line;
        fv_wait_tag_q   <= fv_tag;
        fv_wait_first_q <= fv_first;
        fv_wait_last_q  <= fv_last;
      end else if (fv_wait_vd) begin
        fv_wait_q <= 1'b0;
      end
    end
  end

  a_one_waiting :
  assert property (@(posedge clk) !(fv_carries && fv_wait_q));

  a_good_in_order :
  assert property (@(posedge clk) !(fv_carries && fv_known && fv_good) || (fv_first >= fv_end_q));

  a_waiting_in_order :
  assert property (@(posedge clk) !(fv_wait_vd && fv_wait_good) || (fv_wait_first_q >= fv_end_q));

  // ==========================================================================
  // No loss below committed H
  // ==========================================================================
  // One sequence number, free but fixed for the run, is watched. It counts
  // as sent once a line's frame whose header fields arrived whole carries it
  // and gets a good verdict, and as covered once a packet carrying it is
  // delivered with a good verdict or a reported range holds it.
  reg [SEQ_W-1:0] fv_watch_q;

  always @(posedge clk) begin
    fv_watch_q <= watch_i;
  end

  m_watch :
  assume property (@(posedge clk) !fv_rst_n || (watch_i == fv_watch_q));

  // header of each line's last frame, taken from its second beat
  reg [LINES-1:0] fv_hdr_whole_q;
  reg [LINES*SEQ_W-1:0] fv_hdr_first_q;
  reg [LINES*SEQ_W-1:0] fv_hdr_end_q;
  reg [LINES*SEQ_W-1:0] fv_hdr_seq;
  reg [LINES-1:0] fv_sent_line;

  always @(*) begin
    for (line = 0; line < LINES; line = line + 1) begin
      fv_hdr_seq[line*SEQ_W+:SEQ_W] = {
        19'd0, beat_data_i[line*BT_DATA_W+4], 8'd0, beat_data_i[line*BT_DATA_W+8+:4]
      };
      fv_sent_line[line] = vd_valid_i[line] && vd_good_i[line] && fv_hdr_whole_q[line] &&
          (fv_watch_q >= fv_hdr_first_q[line*SEQ_W+:SEQ_W]) &&
          (fv_watch_q < fv_hdr_end_q[line*SEQ_W+:SEQ_W]);
    end
  end

  always @(posedge clk or negedge fv_rst_n) begin
    if (!fv_rst_n) begin
      fv_hdr_whole_q <= {LINES{1'b0}};
      fv_hdr_first_q <= {LINES * SEQ_W{1'b0}};
      fv_hdr_end_q   <= {LINES * SEQ_W{1'b0}};
    end else begin
      for (line = 0; line < LINES; line = line + 1) begin
        if (fv_beat_valid[line] && !fv_in_frame_q[line]) begin
          fv_hdr_whole_q[line] <= 1'b0;
        end else if (fv_beat_valid[line] && fv_second_q[line]) begin
          fv_hdr_whole_q[line] <= !beat_last_i[line] || (beat_keep_i[line*2+:2] == 2'd3);
          fv_hdr_first_q[line*SEQ_W+:SEQ_W] <= fv_hdr_seq[line*SEQ_W+:SEQ_W];
          fv_hdr_end_q[line*SEQ_W+:SEQ_W] <= fv_hdr_seq[line*SEQ_W+:SEQ_W] +
              {30'd0, beat_data_i[line*BT_DATA_W+24+:2]};
        end
      end
    end
  end

  // sent, delivered and reported
  reg [SEQ_W-1:0] fv_base_q;
  reg fv_sent_q;
  reg fv_delivered_q;
  reg fv_reported_q;

  wire fv_sent = fv_sent_q || (fv_sent_line != {LINES{1'b0}});
  wire fv_delivered_now =
      (fv_carries && fv_known && fv_good && (fv_watch_q >= fv_first) && (fv_watch_q <= fv_last)) ||
      (fv_wait_vd && fv_wait_good && (fv_watch_q >= fv_wait_first_q) &&
       (fv_watch_q <= fv_wait_last_q));
  wire fv_reported_now = fv_rst_n && gap && (fv_watch_q >= gap_first) && (fv_watch_q <= gap_last);
  wire fv_covered = fv_delivered_q || fv_reported_q || fv_delivered_now || fv_reported_now;

  always @(posedge clk or negedge fv_rst_n) begin
    if (!fv_rst_n) begin
      fv_base_q      <= {SEQ_W{1'b0}};
      fv_sent_q      <= 1'b0;
      fv_delivered_q <= 1'b0;
      fv_reported_q  <= 1'b0;
    end else begin
      if (fv_next_seq_wr) begin
        fv_base_q <= next_seq_i;
      end
      fv_sent_q      <= fv_sent;
      fv_delivered_q <= fv_delivered_q || fv_delivered_now;
      fv_reported_q  <= fv_reported_q || fv_reported_now;
    end
  end

  // A packet is decided, and committed H moved past it, before it is read
  // from its buffer. The check therefore waits until no decided packet is
  // queued or on its way to the decoder, or until a later good packet has
  // been delivered.
  wire fv_drained = (u_arb.ab_out_state_q == 2'd0) && !u_arb.ab_order_valid && !ad_valid;
  wire fv_below = (fv_watch_q >= fv_base_q) && (fv_watch_q < committed);
  wire fv_due_any = fv_below && (fv_drained || (fv_end_q > fv_watch_q));
  wire fv_due = fv_sent && fv_due_any;

  a_no_loss :
  assert property (@(posedge clk) !fv_due || fv_covered);

  // also a message that no line carried in a good frame
  a_committed_covered :
  assert property (@(posedge clk) !fv_due_any || fv_covered);

  // ==========================================================================
  // Reachability
  // ==========================================================================
  c_good_packet :
  cover property (@(posedge clk) fv_wait_vd && fv_wait_good);

  reg [1:0] fv_goods_q;

  always @(posedge clk or negedge fv_rst_n) begin
    if (!fv_rst_n) begin
      fv_goods_q <= 2'd0;
    end else if (fv_wait_vd && fv_wait_good && (fv_goods_q != 2'd3)) begin
      fv_goods_q <= fv_goods_q + 2'd1;
    end
  end

  c_second_good :
  cover property (@(posedge clk) fv_wait_vd && fv_wait_good && (fv_goods_q == 2'd1));

  c_rollback :
  cover property (@(posedge clk) fv_wait_vd && !fv_wait_good);

  c_skip :
  cover property (@(posedge clk) fv_carries && (fv_skip != 0));

  // gaps on the hole timer and on a full buffer, a dead line, and H taken back
  c_hole_timeout :
  cover property (@(posedge clk) u_arb.ab_gap && (u_arb.ab_gap_cause == GC_TIMEOUT));

  c_full :
  cover property (@(posedge clk) fv_rst_n && (u_arb.ab_full != {LINES{1'b0}}));

  c_gap_full :
  cover property (@(posedge clk) u_arb.ab_gap && (u_arb.ab_gap_cause == GC_FULL));

  c_dead :
  cover property (@(posedge clk) fv_rst_n && (u_arb.ab_dead != {LINES{1'b0}}));

  c_seq_back :
  cover property (@(posedge clk) u_arb.ab_rollback && (u_arb.ab_commit_q != u_arb.ab_next_q));

  // the no-loss check in force, and a sent message that only a gap covers
  c_no_loss_due :
  cover property (@(posedge clk) fv_due && fv_drained);

  c_sent_in_gap :
  cover property (@(posedge clk) fv_due && fv_reported_q && !fv_delivered_q);

  // host writes of CLEAR that take effect
  reg fv_stale_q;
  reg [LINES-1:0] fv_dead_q;

  always @(posedge clk or negedge fv_rst_n) begin
    if (!fv_rst_n) begin
      fv_stale_q <= 1'b0;
      fv_dead_q  <= {LINES{1'b0}};
    end else begin
      fv_stale_q <= stale;
      fv_dead_q  <= dead;
    end
  end

  c_stale_cleared :
  cover property (@(posedge clk) fv_stale_q && !stale);

  c_line_revived :
  cover property (@(posedge clk) (fv_dead_q & ~dead) != {LINES{1'b0}});

  // a copy that fills its buffer before it has ended
  c_copy_lost :
  cover property (@(posedge clk)
      u_arb.g_line[0].u_line.ln_lost_q || u_arb.g_line[1].u_line.ln_lost_q);

endmodule
