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
    ab_order_valid,
    ab_vq_push,
    ab_vq_ready,
    ab_pend_queued_q,
    ab_cur_pend_q,
    ab_grant_pend,
    ab_decide,
    ab_sel,
    ab_act_hold,
    ab_live_go,
    ab_cur_line_q,
    ab_out_state_q,
    ab_next_q,
    ab_commit_q,
    ab_dec_busy_q,
    ab_sel_hold,
    ab_sel_known,
    ab_sel_fin,
    ab_resolve_good,
    ab_rollback,
    ab_gap,
    ab_gap_target,
    ab_waitg,
    ab_hd_seq,
    next_seq_wr_i,
    clear_valid_i,
    clear_i,
    stale_o,
    stale_gen_o,
    gap_o,
    cause_push,
    cause_ready,
    ln_rd_state,
    ln_lose,
    ln_hd_push,
    ln_hd_ready,
    ln_hd_level,
    ln_act_push,
    ln_act_ready,
    ln_act_level,
    ln_end_push,
    ln_end_ready,
    ln_end_level,
    ln_vq_push,
    ln_vq_ready,
    ln_sof_push,
    ln_sof_ready,
    ln_vs_new,
    ln_vs_state,
    ln_vs_hit,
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
  input logic ab_order_valid;
  input logic ab_vq_push;
  input logic ab_vq_ready;
  input logic ab_pend_queued_q;
  input logic ab_cur_pend_q;
  input logic ab_grant_pend;
  input logic ab_decide;
  input logic ab_sel;
  input logic [1:0] ab_act_hold;
  input logic ab_live_go;
  input logic ab_cur_line_q;
  input logic [1:0] ab_out_state_q;
  input logic [SEQ_W-1:0] ab_next_q;
  input logic [SEQ_W-1:0] ab_commit_q;
  input logic ab_dec_busy_q;
  input logic ab_sel_hold;
  input logic ab_sel_known;
  input logic [SEQ_W-1:0] ab_sel_fin;
  input logic ab_resolve_good;
  input logic ab_rollback;
  input logic ab_gap;
  input logic [SEQ_W-1:0] ab_gap_target;
  input logic [1:0] ab_waitg;
  input logic [2*SEQ_W-1:0] ab_hd_seq;
  input logic next_seq_wr_i;
  input logic clear_valid_i;
  input logic [31:0] clear_i;
  input logic stale_o;
  input logic [GEN_W-1:0] stale_gen_o;
  input logic gap_o;
  input logic cause_push;
  input logic cause_ready;
  input logic [3:0] ln_rd_state;
  input logic [1:0] ln_lose;
  input logic [1:0] ln_hd_push;
  input logic [1:0] ln_hd_ready;
  input logic [11:0] ln_hd_level;
  input logic [1:0] ln_act_push;
  input logic [1:0] ln_act_ready;
  input logic [11:0] ln_act_level;
  input logic [1:0] ln_end_push;
  input logic [1:0] ln_end_ready;
  input logic [11:0] ln_end_level;
  input logic [1:0] ln_vq_push;
  input logic [1:0] ln_vq_ready;
  input logic [1:0] ln_sof_push;
  input logic [1:0] ln_sof_ready;
  input logic [1:0] ln_vs_new;
  input logic [3:0] ln_vs_state;
  input logic [1:0] ln_vs_hit;
  input logic [11:0] ln_pkts;

  // The deciding line port of feed f is 2f or 2f+1. FEED comes through the
  // bind because an upward reference to ut_arb picks one instance of many.
  localparam logic [PORT_W-2:0] FEED_PAIR = FEED[PORT_W-2:0];

  localparam logic [1:0] OUT_IDLE = 2'd0;
  localparam logic [1:0] OUT_LIVE = 2'd1;
  localparam logic [1:0] OUT_BUF = 2'd2;
  localparam logic [1:0] RD_FOLLOW = 2'd1;
  localparam logic [1:0] RD_STREAM = 2'd2;
  localparam logic [1:0] VS_NONE = 2'd0;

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
  a_hold_decided_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      ab_decide && ab_act_hold != 2'b00 |-> ab_sel_hold);

  a_live_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ab_live_go |-> ab_out_state_q == OUT_IDLE && ab_sel_hold);

  // A packet's sequence, count and skip travel unchanged with every beat,
  // and the skip leaves at least one message to deliver. The settled flag
  // can rise inside a packet, never fall.
  logic [AD_SKIP_W+SEQ_W+AD_CNT_W-1:0] chk_side_q;
  wire [AD_SKIP_W+SEQ_W+AD_CNT_W-1:0] chk_side = {
    ad_o[AD_SKIP_LSB+:AD_SKIP_W], ad_o[AD_SEQ_LSB+:SEQ_W], ad_o[AD_CNT_LSB+:AD_CNT_W]
  };
  logic chk_settled_q;
  always_ff @(posedge clk) if (chk_take && ad_o[AD_SOP]) chk_side_q <= chk_side;
  always_ff @(posedge clk) if (chk_take) chk_settled_q <= ad_o[AD_SETTLED];

  a_side_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ad_valid_o && !ad_o[AD_SOP] |-> chk_side == chk_side_q);

  a_settled_never_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      ad_valid_o && !ad_o[AD_SOP] && chk_settled_q |-> ad_o[AD_SETTLED]);

  a_skip_within_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ad_valid_o |-> ad_o[AD_SKIP_LSB+:AD_SKIP_W] < ad_o[AD_CNT_LSB+:AD_CNT_W]);

  // --------------------------------------------------------------------------
  // H and committed H
  // --------------------------------------------------------------------------
  function automatic logic ahead_of(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] d;
    d = a - b;
    return !d[SEQ_W-1] && (d != '0);
  endfunction

  wire chk_hold = ab_decide && ab_sel_hold;

  a_h_moves_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      !next_seq_wr_i && !ab_rollback && !ab_gap && !chk_hold |=> $stable(
      ab_next_q
  ));

  a_commit_moves_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      !next_seq_wr_i && !ab_gap && !ab_resolve_good && !(chk_hold && ab_sel_known) |=> $stable(
      ab_commit_q
  ));

  a_h_forward :
  assert property (@(posedge clk) disable iff (!rst_n) !next_seq_wr_i && chk_hold |-> ahead_of(
      ab_sel_fin, ab_next_q
  ));

  a_h_committed_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !ab_dec_busy_q |-> ab_next_q == ab_commit_q);

  a_h_ahead_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ab_dec_busy_q |-> ahead_of(
      ab_next_q, ab_commit_q
  ));

  a_rollback_to_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ab_rollback && !next_seq_wr_i |=> ab_next_q == $past(
      ab_commit_q
  ));

  a_one_decode_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      ab_dec_busy_q && !ab_resolve_good |-> !(chk_hold));

  // A gap lands on a held head whose verdict is known good, past H.
  a_gap_on_good_head :
  assert property (@(posedge clk) disable iff (!rst_n) ab_gap |-> !ab_dec_busy_q && ahead_of(
      ab_gap_target, ab_next_q
  ) && ((ab_waitg[0] && ab_gap_target == ab_hd_seq[0+:SEQ_W]) ||
        (ab_waitg[1] && ab_gap_target == ab_hd_seq[SEQ_W+:SEQ_W])));

  // --------------------------------------------------------------------------
  // Stale state
  // --------------------------------------------------------------------------
  a_cause_sets_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      cause_push |=> stale_o && gap_o && stale_gen_o == $past(
      stale_gen_o
  ) + 1'b1);

  a_stale_cleared_by_current_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      stale_o && !cause_push && !(clear_valid_i && clear_i[FC_STALE] &&
      clear_i[FC_GEN_LSB+:GEN_W] == stale_gen_o) |=> stale_o);

  a_gen_moves_by_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !cause_push |=> $stable(stale_gen_o));

  a_event_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) cause_push |-> cause_ready);

  // --------------------------------------------------------------------------
  // Bypass and buffer reads
  // --------------------------------------------------------------------------
  a_live_follows_reader :
  assert property (@(posedge clk) disable iff (!rst_n)
      ab_out_state_q == OUT_LIVE |-> ln_rd_state[2*ab_cur_line_q+:2] == RD_FOLLOW);

  a_order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ab_order_push |-> ab_order_ready);

  // --------------------------------------------------------------------------
  // Verdicts of queued packets
  // --------------------------------------------------------------------------
  // The packet that waits for its verdict is the newest unsettled order. One
  // verdict is queued for every older unsettled order.
  a_order_vd_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ab_vq_push |-> ab_vq_ready);

  a_waiting_packet_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      ab_pend_queued_q |-> ab_dec_busy_q && ab_order_valid);

  a_waiting_packet_granted_last :
  assert property (@(posedge clk) disable iff (!rst_n) ab_grant_pend |-> ab_pend_queued_q);

  a_waiting_packet_at_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      ab_cur_pend_q |-> ab_dec_busy_q && !ab_pend_queued_q);

  for (genvar line = 0; line < 2; line++) begin : g_line
    wire [5:0] chk_hd_level = ln_hd_level[6*line+:6];
    wire [5:0] chk_act_level = ln_act_level[6*line+:6];
    wire [5:0] chk_end_level = ln_end_level[6*line+:6];
    wire [5:0] chk_pkts = ln_pkts[6*line+:6];
    wire [1:0] chk_rd = ln_rd_state[2*line+:2];

    // A line either follows the live stream or reads its buffer, and only
    // while it owns the output.
    a_one_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_rd == RD_FOLLOW || chk_rd == RD_STREAM |->
        (ab_out_state_q == OUT_LIVE || ab_out_state_q == OUT_BUF) && ab_cur_line_q == line);

    a_stream_from_buffer :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_rd == RD_STREAM |-> ab_out_state_q == OUT_BUF);

    // A packet that passes live frees its words as they are written.
    a_live_never_lost :
    assert property (@(posedge clk) disable iff (!rst_n) ln_lose[line] |-> chk_rd != RD_FOLLOW);

    // Each line has at most one packet waiting for its verdict.
    a_one_verdict_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        ln_vs_new[line] |-> ln_vs_state[2*line+:2] == VS_NONE || ln_vs_hit[line]);

    a_hdr_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) ln_hd_push[line] |-> ln_hd_ready[line]);

    a_act_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) ln_act_push[line] |-> ln_act_ready[line]);

    a_end_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) ln_end_push[line] |-> ln_end_ready[line]);

    a_vd_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) ln_vq_push[line] |-> ln_vq_ready[line]);

    a_sof_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) ln_sof_push[line] |-> ln_sof_ready[line]);

    a_queues_within_packets :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_hd_level + chk_act_level <= chk_pkts && chk_end_level <= chk_pkts);
  end

endmodule

bind ut_arb ut_arb_chk #(
    .FEED(FEED)
) ut_arb_chk_i (
    .clk(clk),
    .rst_n(rst_n),
    .ad_valid_o(ad_valid_o),
    .ad_ready_i(ad_ready_i),
    .ad_o(ad_o),
    .ab_order_push(ab_order_push),
    .ab_order_ready(ab_order_ready),
    .ab_order_valid(ab_order_valid),
    .ab_vq_push(ab_vq_push),
    .ab_vq_ready(ab_vq_ready),
    .ab_pend_queued_q(ab_pend_queued_q),
    .ab_cur_pend_q(ab_cur_pend_q),
    .ab_grant_pend(ab_grant_pend),
    .ab_decide(ab_decide),
    .ab_sel(ab_sel),
    .ab_act_hold(ab_act_hold),
    .ab_live_go(ab_live_go),
    .ab_cur_line_q(ab_cur_line_q),
    .ab_out_state_q(ab_out_state_q),
    .ab_next_q(ab_next_q),
    .ab_commit_q(ab_commit_q),
    .ab_dec_busy_q(ab_dec_busy_q),
    .ab_sel_hold(ab_sel_hold),
    .ab_sel_known(ab_sel_known),
    .ab_sel_fin(ab_sel_fin),
    .ab_resolve_good(ab_resolve_good),
    .ab_rollback(ab_rollback),
    .ab_gap(ab_gap),
    .ab_gap_target(ab_gap_target),
    .ab_waitg(ab_waitg),
    .ab_hd_seq(ab_hd_seq),
    .next_seq_wr_i(next_seq_wr_i),
    .clear_valid_i(clear_valid_i),
    .clear_i(clear_i),
    .stale_o(stale_o),
    .stale_gen_o(stale_gen_o),
    .gap_o(gap_o),
    .cause_push(u_feed.cause_valid_i),
    .cause_ready(u_feed.cq_ready),
    .ln_rd_state({g_line[1].u_line.rd_state_q, g_line[0].u_line.rd_state_q}),
    .ln_lose({g_line[1].u_line.ln_lose, g_line[0].u_line.ln_lose}),
    .ln_hd_push({g_line[1].u_line.hd_push, g_line[0].u_line.hd_push}),
    .ln_hd_ready({g_line[1].u_line.hd_wr_ready, g_line[0].u_line.hd_wr_ready}),
    .ln_hd_level({g_line[1].u_line.hd_level, g_line[0].u_line.hd_level}),
    .ln_act_push({g_line[1].u_line.act_push_i, g_line[0].u_line.act_push_i}),
    .ln_act_ready({g_line[1].u_line.act_wr_ready, g_line[0].u_line.act_wr_ready}),
    .ln_act_level({g_line[1].u_line.act_level, g_line[0].u_line.act_level}),
    .ln_end_push({g_line[1].u_line.end_push, g_line[0].u_line.end_push}),
    .ln_end_ready({g_line[1].u_line.end_wr_ready, g_line[0].u_line.end_wr_ready}),
    .ln_end_level({g_line[1].u_line.end_level, g_line[0].u_line.end_level}),
    .ln_vq_push({g_line[1].u_line.vq_push, g_line[0].u_line.vq_push}),
    .ln_vq_ready({g_line[1].u_line.vq_wr_ready, g_line[0].u_line.vq_wr_ready}),
    .ln_sof_push({
      g_line[1].u_line.ln_take && g_line[1].u_line.ln_sof,
      g_line[0].u_line.ln_take && g_line[0].u_line.ln_sof
    }),
    .ln_sof_ready({g_line[1].u_line.sof_wr_ready, g_line[0].u_line.sof_wr_ready}),
    .ln_vs_new({g_line[1].u_line.vs_new, g_line[0].u_line.vs_new}),
    .ln_vs_state({g_line[1].u_line.vs_state_q, g_line[0].u_line.vs_state_q}),
    .ln_vs_hit({g_line[1].u_line.vs_hit, g_line[0].u_line.vs_hit}),
    .ln_pkts({g_line[1].u_line.ln_pkts_q, g_line[0].u_line.ln_pkts_q})
);
