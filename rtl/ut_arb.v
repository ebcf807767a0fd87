// ============================================================================
// ut_arb.v : A/B line arbiter for one feed
// ============================================================================

module ut_arb (
    clk,
    rst_n,
    ln_valid_i,
    ln_beat_i,
    ln_sof_stamp_i,
    ln_vd_valid_i,
    ln_vd_i,
    frame_i,
    stamp_i,
    next_seq_wr_i,
    next_seq_i,
    hole_timeout_i,
    clear_valid_i,
    clear_i,
    ad_valid_o,
    ad_ready_i,
    ad_o,
    next_seq_o,
    dup_o,
    ovf_o,
    stale_o,
    stale_gen_o,
    dead_o,
    gap_o,
    gap_first_o,
    gap_last_o,
    ev_valid_o,
    ev_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  // Declared after the includes, so that the buffer depth defaults to the
  // build's. The depth counts words of two beats and must exceed PKT_WORDS
  // by more than two.
  parameter FEED = 0;
  parameter PKT_WORDS = 192;
  parameter PKT_DEPTH = 32;
  parameter DEAD_SHIFT = 12;
  parameter ORDER_DEPTH = 64;
  parameter EBUF_DEPTH = UT_EBUF_BYTES / 8;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam LINES = 2;
  localparam SOF_SLOTS = 4;
  localparam EB_ADDR_W = $clog2(EBUF_DEPTH);
  localparam EB_PTR_W = EB_ADDR_W + 1;
  localparam COUNT_W = 16;

  localparam OUT_STATE_W = 2;
  localparam [OUT_STATE_W-1:0] OUT_IDLE = 2'd0;
  localparam [OUT_STATE_W-1:0] OUT_LIVE = 2'd1;
  localparam [OUT_STATE_W-1:0] OUT_BUF = 2'd2;

  // line beat: the shared beat, its arrival stamp and its frame's start stamp
  localparam EB_STAMP_LSB = BT_W;
  localparam EB_SOF_LSB = BT_W + STAMP_W;
  localparam EB_W = BT_W + 2 * STAMP_W;

  input wire clk;
  input wire rst_n;
  input wire [LINES-1:0] ln_valid_i;
  input wire [LINES*BT_W-1:0] ln_beat_i;
  input wire [LINES*SOF_SLOTS*STAMP_W-1:0] ln_sof_stamp_i;
  input wire [LINES-1:0] ln_vd_valid_i;
  input wire [LINES*VD_W-1:0] ln_vd_i;
  input wire [DF_W-1:0] frame_i;
  input wire [STAMP_W-1:0] stamp_i;
  input wire next_seq_wr_i;
  input wire [SEQ_W-1:0] next_seq_i;
  input wire [31:0] hole_timeout_i;
  input wire clear_valid_i;
  input wire [31:0] clear_i;
  output reg ad_valid_o;
  input wire ad_ready_i;
  output reg [AD_W-1:0] ad_o;
  output wire [SEQ_W-1:0] next_seq_o;
  output reg dup_o;
  output wire ovf_o;
  output wire stale_o;
  output wire [GEN_W-1:0] stale_gen_o;
  output wire [LINES-1:0] dead_o;
  output wire gap_o;
  output wire [SEQ_W-1:0] gap_first_o;
  output wire [SEQ_W-1:0] gap_last_o;
  output wire ev_valid_o;
  output wire [EV_W-1:0] ev_o;

  // --------------------------------------------------------------------------
  // Lines
  // --------------------------------------------------------------------------
  wire [LINES-1:0] ab_live_valid;
  wire [LINES*EB_W-1:0] ab_live_beat;
  wire [LINES*EB_PTR_W-1:0] ab_live_word;
  wire [LINES-1:0] ab_live_fresh;
  wire [LINES-1:0] ab_ovf;
  wire [LINES-1:0] ab_full;
  wire [LINES-1:0] ab_hd_valid;
  wire [LINES*SEQ_W-1:0] ab_hd_seq;
  wire [LINES*COUNT_W-1:0] ab_hd_count;
  wire [LINES-1:0] ab_hd_ok;
  wire [LINES-1:0] ab_hd_known;
  wire [LINES-1:0] ab_hd_good;
  reg [LINES-1:0] ab_hd_pop;
  reg [LINES-1:0] ab_hd_pop_dec;
  wire [LINES-1:0] ab_vd_done;
  wire [LINES-1:0] ab_vd_good;
  wire [LINES-1:0] ab_vd_dec;
  wire [LINES-1:0] ab_vd_lost;
  wire [LINES*SEQ_W-1:0] ab_vd_fin;
  reg [LINES-1:0] ab_act_push;
  wire ab_act_deliver;
  wire [LINES*EB_PTR_W-1:0] ab_rd_start;
  wire [LINES-1:0] ab_rd_at_start;
  wire [LINES-1:0] ab_rd_want;
  wire [LINES*AD_SKIP_W-1:0] ab_rd_skip;
  wire [LINES*SEQ_W-1:0] ab_rd_seq;
  wire [LINES*COUNT_W-1:0] ab_rd_count;
  wire [LINES-1:0] ab_rd_settled;
  reg [LINES-1:0] ab_rd_grant;
  reg [LINES-1:0] ab_bypass;
  reg [LINES-1:0] ab_finish;
  wire [LINES-1:0] ab_rd_valid;
  wire [LINES*EB_W-1:0] ab_rd_beat;
  reg [LINES-1:0] ab_rd_ready;
  wire [AD_SKIP_W-1:0] ab_skip_calc;
  wire [SEQ_W-1:0] ab_sel_seq;
  wire [COUNT_W-1:0] ab_sel_count;
  wire ab_sel_known;
  wire [LINES-1:0] ab_dead;

  genvar line;
  generate
    for (line = 0; line < LINES; line = line + 1) begin : g_line
      ut_arb_line #(
          .BEAT_W   (EB_W),
          .DEPTH    (EBUF_DEPTH),
          .ADDR_W   (EB_ADDR_W),
          .PKT_WORDS(PKT_WORDS),
          .PKT_DEPTH(PKT_DEPTH)
      ) u_line (
          .clk            (clk),
          .rst_n          (rst_n),
          .in_valid_i     (ln_valid_i[line]),
          .in_beat_i      (ln_beat_i[line*BT_W+:BT_W]),
          .stamp_i        (stamp_i),
          .sof_stamp_i    (ln_sof_stamp_i[line*SOF_SLOTS*STAMP_W+:SOF_SLOTS*STAMP_W]),
          .frame_i        (frame_i),
          .dead_i         (ab_dead[line]),
          .full_o         (ab_full[line]),
          .vd_valid_i     (ln_vd_valid_i[line]),
          .vd_i           (ln_vd_i[line*VD_W+:VD_W]),
          .live_valid_o   (ab_live_valid[line]),
          .live_beat_o    (ab_live_beat[line*EB_W+:EB_W]),
          .live_word_o    (ab_live_word[line*EB_PTR_W+:EB_PTR_W]),
          .live_fresh_o   (ab_live_fresh[line]),
          .ovf_o          (ab_ovf[line]),
          .hd_valid_o     (ab_hd_valid[line]),
          .hd_seq_o       (ab_hd_seq[line*SEQ_W+:SEQ_W]),
          .hd_count_o     (ab_hd_count[line*COUNT_W+:COUNT_W]),
          .hd_ok_o        (ab_hd_ok[line]),
          .hd_vd_known_o  (ab_hd_known[line]),
          .hd_vd_good_o   (ab_hd_good[line]),
          .hd_pop_i       (ab_hd_pop[line]),
          .hd_pop_dec_i   (ab_hd_pop_dec[line]),
          .vd_done_o      (ab_vd_done[line]),
          .vd_good_o      (ab_vd_good[line]),
          .vd_dec_o       (ab_vd_dec[line]),
          .vd_lost_o      (ab_vd_lost[line]),
          .vd_fin_o       (ab_vd_fin[line*SEQ_W+:SEQ_W]),
          .act_push_i     (ab_act_push[line]),
          .act_deliver_i  (ab_act_deliver),
          .act_skip_i     (ab_skip_calc),
          .act_seq_i      (ab_sel_seq),
          .act_count_i    (ab_sel_count),
          .act_settled_i  (ab_sel_known),
          .rd_start_word_o(ab_rd_start[line*EB_PTR_W+:EB_PTR_W]),
          .rd_at_start_o  (ab_rd_at_start[line]),
          .rd_want_o      (ab_rd_want[line]),
          .rd_skip_o      (ab_rd_skip[line*AD_SKIP_W+:AD_SKIP_W]),
          .rd_seq_o       (ab_rd_seq[line*SEQ_W+:SEQ_W]),
          .rd_count_o     (ab_rd_count[line*COUNT_W+:COUNT_W]),
          .rd_settled_o   (ab_rd_settled[line]),
          .rd_grant_i     (ab_rd_grant[line]),
          .bypass_i       (ab_bypass[line]),
          .finish_i       (ab_finish[line]),
          .rd_valid_o     (ab_rd_valid[line]),
          .rd_beat_o      (ab_rd_beat[line*EB_W+:EB_W]),
          .rd_ready_i     (ab_rd_ready[line])
      );
    end
  endgenerate

  assign ovf_o = |ab_ovf;

  // --------------------------------------------------------------------------
  // Head classes
  // --------------------------------------------------------------------------
  // H (ab_next_q) moves when a packet holding it is decoded. Committed H
  // follows on the packet's good verdict, and a bad verdict takes H back.
  reg [SEQ_W-1:0] ab_next_q;
  reg [SEQ_W-1:0] ab_commit_q;
  reg ab_dec_busy_q;
  reg ab_dec_line_q;
  reg [LINES-1:0] ab_drop;
  reg [LINES-1:0] ab_dup;
  reg [LINES-1:0] ab_hold;
  reg [LINES-1:0] ab_ahead;
  reg [LINES-1:0] ab_waitg;
  reg [LINES*SEQ_W-1:0] ab_fin;
  reg [SEQ_W-1:0] ab_start_diff;
  reg [SEQ_W-1:0] ab_end_diff;
  integer idx;

  always @(*) begin
    for (idx = 0; idx < LINES; idx = idx + 1) begin
      ab_fin[idx*SEQ_W+:SEQ_W] = ab_hd_seq[idx*SEQ_W+:SEQ_W] +
          {{(SEQ_W - COUNT_W) {1'b0}}, ab_hd_count[idx*COUNT_W+:COUNT_W]};
      ab_start_diff = ab_hd_seq[idx*SEQ_W+:SEQ_W] - ab_next_q;
      ab_end_diff = ab_hd_seq[idx*SEQ_W+:SEQ_W] +
          {{(SEQ_W - COUNT_W) {1'b0}}, ab_hd_count[idx*COUNT_W+:COUNT_W]} - ab_next_q;
      ab_drop[idx] = ab_hd_valid[idx] && (!ab_hd_ok[idx] || ab_dead[idx] ||
                                          (ab_hd_known[idx] && !ab_hd_good[idx]));
      ab_dup[idx] = ab_hd_valid[idx] && !ab_drop[idx] &&
          ((ab_hd_count[idx*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}}) || ab_end_diff[SEQ_W-1] ||
           (ab_end_diff == {SEQ_W{1'b0}}));
      ab_ahead[idx] = ab_hd_valid[idx] && !ab_drop[idx] && !ab_dup[idx] &&
          !ab_start_diff[SEQ_W-1] && (ab_start_diff != {SEQ_W{1'b0}});
      ab_hold[idx] = ab_hd_valid[idx] && !ab_drop[idx] && !ab_dup[idx] && !ab_ahead[idx];
      ab_waitg[idx] = ab_ahead[idx] && ab_hd_known[idx];
    end
  end

  // --------------------------------------------------------------------------
  // Verdict of the decoded packet
  // --------------------------------------------------------------------------
  wire ab_vd_of_dec = ab_dec_busy_q && ab_vd_done[ab_dec_line_q] && ab_vd_dec[ab_dec_line_q];
  wire ab_resolve_good = ab_vd_of_dec && ab_vd_good[ab_dec_line_q];
  wire ab_rollback = ab_vd_of_dec && !ab_vd_good[ab_dec_line_q];

  // A decoded copy that outgrew its buffer and then proves good commits H,
  // and its range is reported, because the messages past its end are lost.
  wire ab_lost_good = ab_resolve_good && ab_vd_lost[ab_dec_line_q];

  // Only drops are decided while a decoded packet waits for its verdict, so
  // a rollback never has a later decision on top of it.
  wire ab_block = (ab_dec_busy_q && !ab_resolve_good) || next_seq_wr_i;

  // --------------------------------------------------------------------------
  // Sequence decision
  // --------------------------------------------------------------------------
  // One head is decided a cycle. A head that holds H goes first, so that a
  // duplicate or a drop on the other line never delays a first arrival, and
  // line A wins when both heads hold H.
  wire [LINES-1:0] ab_act_hold = ab_hold & {LINES{!ab_block}};
  wire [LINES-1:0] ab_act = ab_drop | ((ab_dup | ab_hold) & {LINES{!ab_block}});
  wire ab_decide = |ab_act;
  wire ab_sel = (ab_act_hold != {LINES{1'b0}}) ? !ab_act_hold[0] : !ab_act[0];
  wire ab_sel_dup = ab_dup[ab_sel];
  wire ab_sel_hold = ab_hold[ab_sel];
  wire [SEQ_W-1:0] ab_sel_fin = ab_fin[ab_sel*SEQ_W+:SEQ_W];
  wire [AD_SKIP_W-1:0] ab_seq = ab_hd_seq[ab_sel*SEQ_W+:AD_SKIP_W];

  assign ab_skip_calc = ab_next_q[AD_SKIP_W-1:0] - ab_seq;
  assign ab_sel_seq   = ab_hd_seq[ab_sel*SEQ_W+:SEQ_W];
  assign ab_sel_count = ab_hd_count[ab_sel*COUNT_W+:COUNT_W];
  assign ab_sel_known = ab_hd_known[ab_sel];

  // --------------------------------------------------------------------------
  // Gaps
  // --------------------------------------------------------------------------
  // A hole becomes a gap only on a held packet whose verdict is good, and
  // only when nothing else is decided, so H moves to the lowest such head.
  wire ab_expired;
  wire ab_cause_idle;
  wire [SEQ_W-1:0] ab_seq_a = ab_hd_seq[0+:SEQ_W];
  wire [SEQ_W-1:0] ab_seq_b = ab_hd_seq[SEQ_W+:SEQ_W];
  wire [SEQ_W-1:0] ab_order_ab = ab_seq_a - ab_seq_b;
  wire ab_both_wait = ab_waitg[0] && ab_waitg[1];
  wire ab_gap_line = !ab_waitg[0];
  wire [LINES-1:0] ab_gap_cause_line;
  assign ab_gap_cause_line[0] = ab_waitg[0] && (ab_waitg[1] || ab_dead[1] || ab_expired ||
                                                ab_full[0]);
  assign ab_gap_cause_line[1] = ab_waitg[1] && (ab_waitg[0] || ab_dead[0] || ab_expired ||
                                                ab_full[1]);
  wire ab_gap_ok = !ab_dec_busy_q && !next_seq_wr_i && !ab_decide && ab_cause_idle;
  wire ab_gap = ab_gap_ok && (ab_gap_cause_line != {LINES{1'b0}});
  wire [SEQ_W-1:0] ab_gap_target = ab_both_wait ? (ab_order_ab[SEQ_W-1] ? ab_seq_a : ab_seq_b) :
      (ab_gap_line ? ab_seq_b : ab_seq_a);

  reg [3:0] ab_gap_cause;
  always @(*) begin
    if (ab_both_wait) begin
      ab_gap_cause = GC_PASSED;
    end else if (ab_dead[!ab_gap_line]) begin
      ab_gap_cause = GC_DEAD;
    end else if (ab_expired) begin
      ab_gap_cause = GC_TIMEOUT;
    end else begin
      ab_gap_cause = GC_FULL;
    end
  end

  // --------------------------------------------------------------------------
  // Output state
  // --------------------------------------------------------------------------
  reg [OUT_STATE_W-1:0] ab_out_state_q;
  reg ab_cur_line_q;
  reg [AD_SKIP_W-1:0] ab_cur_skip_q;
  reg [SEQ_W-1:0] ab_cur_seq_q;
  reg [COUNT_W-1:0] ab_cur_count_q;

  reg ab_settled_q;

  // delivery order of packets that wait in a buffer
  wire ab_order_valid;
  wire ab_order_line;
  reg ab_order_push;
  reg ab_order_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire ab_order_ready;
  wire [$clog2(ORDER_DEPTH):0] ab_order_level;
  /* verilator lint_on UNUSEDSIGNAL */

  ut_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(ab_order_push),
      .wr_ready_o(ab_order_ready),
      .wr_data_i (ab_sel),
      .rd_valid_o(ab_order_valid),
      .rd_ready_i(ab_order_pop),
      .rd_data_o (ab_order_line),
      .level_o   (ab_order_level)
  );

  // A packet decided to hold H is bypassed when the output is idle, nothing
  // waits in the order queue, and no beat of it has been written yet. The
  // quiet test of each line runs beside the sequence compares. The decoder
  // must then take a beat in every cycle until the packet ends, because the
  // bypass has no way back into the buffer.
  reg [LINES-1:0] ab_quiet;
  always @(*) begin
    for (idx = 0; idx < LINES; idx = idx + 1) begin
      ab_quiet[idx] = ab_rd_at_start[idx] && ab_live_fresh[idx] &&
          (ab_rd_start[idx*EB_PTR_W+:EB_PTR_W] == ab_live_word[idx*EB_PTR_W+:EB_PTR_W]);
    end
  end

  wire ab_idle = (ab_out_state_q == OUT_IDLE);
  wire ab_out_free = !ad_valid_o || ad_ready_i;
  wire ab_live_go = ab_decide && ab_sel_hold && ab_idle && !ab_order_valid && ad_ready_i &&
      ab_quiet[ab_sel];

  assign ab_act_deliver = ab_sel_hold;

  always @(*) begin
    ab_hd_pop     = {LINES{1'b0}};
    ab_hd_pop_dec = {LINES{1'b0}};
    ab_act_push   = {LINES{1'b0}};
    ab_order_push = 1'b0;
    if (ab_decide) begin
      ab_hd_pop[ab_sel]     = 1'b1;
      ab_hd_pop_dec[ab_sel] = ab_sel_hold && !ab_sel_known;
      ab_act_push[ab_sel]   = !ab_live_go;
      ab_order_push         = ab_sel_hold && !ab_live_go;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ab_next_q     <= {SEQ_W{1'b0}};
      ab_commit_q   <= {SEQ_W{1'b0}};
      ab_dec_busy_q <= 1'b0;
      ab_dec_line_q <= 1'b0;
      dup_o         <= 1'b0;
    end else begin
      dup_o <= ab_decide && ab_sel_dup;

      if (next_seq_wr_i) begin
        ab_next_q     <= next_seq_i;
        ab_commit_q   <= next_seq_i;
        ab_dec_busy_q <= 1'b0;
      end else if (ab_rollback) begin
        ab_next_q     <= ab_commit_q;
        ab_dec_busy_q <= 1'b0;
      end else if (ab_gap) begin
        ab_next_q   <= ab_gap_target;
        ab_commit_q <= ab_gap_target;
      end else begin
        if (ab_resolve_good) begin
          ab_commit_q   <= ab_next_q;
          ab_dec_busy_q <= 1'b0;
        end
        if (ab_decide && ab_sel_hold) begin
          ab_next_q <= ab_sel_fin;
          if (ab_sel_known) begin
            ab_commit_q <= ab_sel_fin;
          end else begin
            ab_dec_busy_q <= 1'b1;
            ab_dec_line_q <= ab_sel;
          end
        end
      end
    end
  end

  assign next_seq_o = ab_commit_q;

  // --------------------------------------------------------------------------
  // Feed state
  // --------------------------------------------------------------------------
  wire [LINES-1:0] ab_raise = ab_vd_done & ab_vd_good;

  ut_arb_feed #(
      .FEED      (FEED),
      .DEAD_SHIFT(DEAD_SHIFT)
  ) u_feed (
      .clk           (clk),
      .rst_n         (rst_n),
      .commit_i      (ab_commit_q),
      .seq_wr_i      (next_seq_wr_i),
      .seq_i         (next_seq_i),
      .raise_valid_i (ab_raise),
      .raise_seq_i   (ab_vd_fin),
      .hole_open_i   (ab_waitg != {LINES{1'b0}}),
      .dec_busy_i    (ab_dec_busy_q),
      .hole_timeout_i(hole_timeout_i),
      .expired_o     (ab_expired),
      .cause_valid_i (ab_gap || ab_rollback || ab_lost_good),
      .cause_i       (ab_rollback ? GC_BAD : (ab_lost_good ? GC_FULL : ab_gap_cause)),
      .cause_first_i (ab_commit_q),
      .cause_last_i  ((ab_gap ? ab_gap_target : ab_next_q) - 1'b1),
      .cause_idle_o  (ab_cause_idle),
      .clear_valid_i (clear_valid_i),
      .clear_i       (clear_i),
      .stale_o       (stale_o),
      .stale_gen_o   (stale_gen_o),
      .dead_o        (ab_dead),
      .gap_o         (gap_o),
      .gap_first_o   (gap_first_o),
      .gap_last_o    (gap_last_o),
      .ev_valid_o    (ev_valid_o),
      .ev_o          (ev_o)
  );

  assign dead_o = ab_dead;

  // --------------------------------------------------------------------------
  // Beat source and output register (stage 3)
  // --------------------------------------------------------------------------
  wire ab_cur = ab_cur_line_q;
  wire ab_busy = (ab_out_state_q == OUT_LIVE) || (ab_out_state_q == OUT_BUF);
  wire ab_from_live = (ab_out_state_q == OUT_LIVE);
  wire ab_src_valid = ab_from_live ? ab_live_valid[ab_cur] :
      (ab_out_state_q == OUT_BUF) && ab_rd_valid[ab_cur];
  wire [EB_W-1:0] ab_src_beat = ab_from_live ? ab_live_beat[ab_cur*EB_W+:EB_W] :
      ab_rd_beat[ab_cur*EB_W+:EB_W];
  wire ab_send = ab_busy && ab_src_valid && ab_out_free;

  // The first message beat may arrive in the cycle of the decision. It is
  // loaded at once, as the bypass would in any later cycle.
  wire ab_go_send = ab_live_go && ab_live_valid[ab_sel];
  wire ab_grant = ab_idle && ab_order_valid && ab_rd_want[ab_order_line];

  // --------------------------------------------------------------------------
  // Settled flag
  // --------------------------------------------------------------------------
  // A beat is settled when its frame's verdict is known good as it leaves.
  // At most one decided packet waits for its verdict. If it waits in the
  // order queue, its verdict is queued in decision order and taken at the
  // grant, because the packet can be read after its port has started 256
  // more frames and a lookup by tag would then find a later frame.
  reg ab_pend_queued_q;
  reg ab_cur_pend_q;
  wire ab_vd_end = ab_vd_of_dec || (next_seq_wr_i && ab_dec_busy_q);
  wire ab_vq_valid;
  wire ab_vq_head;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire ab_vq_ready;
  wire [$clog2(ORDER_DEPTH):0] ab_vq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  wire ab_grant_open = ab_grant && !ab_rd_settled[ab_order_line];
  wire ab_grant_pend = ab_grant_open && !ab_vq_valid;
  wire ab_grant_settled = ab_rd_settled[ab_order_line] ||
      (ab_vq_valid ? ab_vq_head : ab_resolve_good);
  wire ab_pend_push = ab_decide && ab_sel_hold && !ab_sel_known && !ab_live_go;
  wire ab_vq_push = ab_pend_queued_q && ab_vd_end && !ab_grant_pend;
  wire ab_vq_pop = ab_grant_open && ab_vq_valid;

  ut_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH)
  ) u_order_vd (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(ab_vq_push),
      .wr_ready_o(ab_vq_ready),
      .wr_data_i (ab_resolve_good),
      .rd_valid_o(ab_vq_valid),
      .rd_ready_i(ab_vq_pop),
      .rd_data_o (ab_vq_head),
      .level_o   (ab_vq_level)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ab_pend_queued_q <= 1'b0;
      ab_cur_pend_q    <= 1'b0;
    end else begin
      if (ab_pend_push) begin
        ab_pend_queued_q <= 1'b1;
      end else if (ab_vd_end || ab_grant_pend) begin
        ab_pend_queued_q <= 1'b0;
      end

      if (ab_grant) begin
        ab_cur_pend_q <= ab_grant_pend && !ab_vd_end;
      end else if (ab_live_go) begin
        ab_cur_pend_q <= !ab_sel_known;
      end else if (ab_vd_end) begin
        ab_cur_pend_q <= 1'b0;
      end
    end
  end

  always @(*) begin
    ab_rd_grant  = {LINES{1'b0}};
    ab_bypass    = {LINES{1'b0}};
    ab_finish    = {LINES{1'b0}};
    ab_rd_ready  = {LINES{1'b0}};
    ab_order_pop = 1'b0;
    if (ab_grant) begin
      ab_rd_grant[ab_order_line] = 1'b1;
      ab_order_pop = 1'b1;
    end
    if (ab_live_go) begin
      ab_bypass[ab_sel] = 1'b1;
      ab_finish[ab_sel] = ab_go_send && ab_live_beat[ab_sel*EB_W+BT_EOF];
    end
    if (ab_busy) begin
      if (ab_send && ab_src_beat[BT_EOF]) begin
        ab_finish[ab_cur] = 1'b1;
      end
      if (!ab_from_live) begin
        ab_rd_ready[ab_cur] = ab_send;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ab_out_state_q <= OUT_IDLE;
      ab_cur_line_q  <= 1'b0;
      ab_cur_skip_q  <= {AD_SKIP_W{1'b0}};
      ab_cur_seq_q   <= {SEQ_W{1'b0}};
      ab_cur_count_q <= {COUNT_W{1'b0}};
      ab_settled_q   <= 1'b0;
      ad_valid_o     <= 1'b0;
    end else begin
      if (ab_cur_pend_q && ab_resolve_good) begin
        ab_settled_q <= 1'b1;
      end

      case (ab_out_state_q)
        OUT_IDLE: begin
          if (ab_grant) begin
            ab_out_state_q <= OUT_BUF;
            ab_cur_line_q  <= ab_order_line;
            ab_cur_skip_q  <= ab_rd_skip[ab_order_line*AD_SKIP_W+:AD_SKIP_W];
            ab_cur_seq_q   <= ab_rd_seq[ab_order_line*SEQ_W+:SEQ_W];
            ab_cur_count_q <= ab_rd_count[ab_order_line*COUNT_W+:COUNT_W];
            ab_settled_q   <= ab_grant_settled;
          end else if (ab_live_go) begin
            ab_out_state_q <= ab_finish[ab_sel] ? OUT_IDLE : OUT_LIVE;
            ab_cur_line_q  <= ab_sel;
            ab_cur_skip_q  <= ab_skip_calc;
            ab_cur_seq_q   <= ab_sel_seq;
            ab_cur_count_q <= ab_sel_count;
            ab_settled_q   <= ab_sel_known;
          end
        end
        default: begin
          if (ab_send && ab_src_beat[BT_EOF]) begin
            ab_out_state_q <= OUT_IDLE;
          end
        end
      endcase

      if (ab_send || ab_go_send) begin
        ad_valid_o <= 1'b1;
      end else if (ad_ready_i) begin
        ad_valid_o <= 1'b0;
      end
    end
  end

  wire [EB_W-1:0] ab_load_beat = ab_go_send ? ab_live_beat[ab_sel*EB_W+:EB_W] : ab_src_beat;
  wire ab_load_line = ab_go_send ? ab_sel : ab_cur;

  always @(posedge clk) begin
    if (ab_send || ab_go_send) begin
      ad_o[AD_DATA_LSB+:BT_DATA_W] <= ab_load_beat[BT_DATA_LSB+:BT_DATA_W];
      ad_o[AD_BE_LSB+:BT_BE_W] <= ab_load_beat[BT_BE_LSB+:BT_BE_W];
      ad_o[AD_SOP] <= ab_load_beat[BT_SOF];
      ad_o[AD_EOP] <= ab_load_beat[BT_EOF];
      ad_o[AD_SKIP_LSB+:AD_SKIP_W] <= ab_go_send ? ab_skip_calc : ab_cur_skip_q;
      ad_o[AD_PORT_LSB+:PORT_W] <= 2 * FEED + {{(PORT_W - 1) {1'b0}}, ab_load_line};
      ad_o[AD_TAG_LSB+:TAG_W] <= ab_load_beat[BT_TAG_LSB+:TAG_W];
      ad_o[AD_STAMP_LSB+:STAMP_W] <= ab_load_beat[EB_STAMP_LSB+:STAMP_W];
      ad_o[AD_SOF_LSB+:STAMP_W] <= ab_load_beat[EB_SOF_LSB+:STAMP_W];
      ad_o[AD_SEQ_LSB+:SEQ_W] <= ab_go_send ? ab_sel_seq : ab_cur_seq_q;
      ad_o[AD_CNT_LSB+:AD_CNT_W] <= ab_go_send ? ab_sel_count : ab_cur_count_q;
      ad_o[AD_SETTLED] <= ab_go_send ? ab_sel_known :
          ab_settled_q || (ab_cur_pend_q && ab_resolve_good);
    end
  end

endmodule
