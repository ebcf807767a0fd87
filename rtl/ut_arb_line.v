// ============================================================================
// ut_arb_line.v : one feed line of the A/B arbiter
// ============================================================================

module ut_arb_line #(
    parameter BEAT_W    = 62,
    parameter DEPTH     = 1024,
    parameter ADDR_W    = 10,
    parameter PKT_WORDS = 192,
    parameter PKT_DEPTH = 32
) (
    clk,
    rst_n,
    in_valid_i,
    in_beat_i,
    stamp_i,
    sof_stamp_i,
    frame_i,
    dead_i,
    full_o,
    vd_valid_i,
    vd_i,
    live_valid_o,
    live_beat_o,
    live_word_o,
    live_fresh_o,
    ovf_o,
    hd_valid_o,
    hd_seq_o,
    hd_count_o,
    hd_ok_o,
    hd_vd_known_o,
    hd_vd_good_o,
    hd_pop_i,
    hd_pop_dec_i,
    vd_done_o,
    vd_good_o,
    vd_dec_o,
    vd_lost_o,
    vd_fin_o,
    act_push_i,
    act_deliver_i,
    act_skip_i,
    act_seq_i,
    act_count_i,
    act_settled_i,
    rd_start_word_o,
    rd_at_start_o,
    rd_want_o,
    rd_skip_o,
    rd_seq_o,
    rd_count_o,
    rd_settled_o,
    rd_grant_i,
    bypass_i,
    finish_i,
    rd_valid_o,
    rd_beat_o,
    rd_ready_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam PTR_W = ADDR_W + 1;
  localparam COUNT_W = 16;
  localparam SOF_SLOTS = 4;

  input wire clk;
  input wire rst_n;
  input wire in_valid_i;
  input wire [BT_W-1:0] in_beat_i;
  input wire [STAMP_W-1:0] stamp_i;
  input wire [SOF_SLOTS*STAMP_W-1:0] sof_stamp_i;
  input wire [DF_W-1:0] frame_i;
  input wire dead_i;
  output wire full_o;
  input wire vd_valid_i;
  input wire [VD_W-1:0] vd_i;
  output wire live_valid_o;
  output wire [BEAT_W-1:0] live_beat_o;
  output wire [PTR_W-1:0] live_word_o;
  output wire live_fresh_o;
  output reg ovf_o;
  output wire hd_valid_o;
  output wire [SEQ_W-1:0] hd_seq_o;
  output wire [COUNT_W-1:0] hd_count_o;
  output wire hd_ok_o;
  output wire hd_vd_known_o;
  output wire hd_vd_good_o;
  input wire hd_pop_i;
  input wire hd_pop_dec_i;
  output wire vd_done_o;
  output wire vd_good_o;
  output wire vd_dec_o;
  output wire vd_lost_o;
  output reg [SEQ_W-1:0] vd_fin_o;
  input wire act_push_i;
  input wire act_deliver_i;
  input wire [AD_SKIP_W-1:0] act_skip_i;
  input wire [SEQ_W-1:0] act_seq_i;
  input wire [COUNT_W-1:0] act_count_i;
  input wire act_settled_i;
  output wire [PTR_W-1:0] rd_start_word_o;
  output wire rd_at_start_o;
  output wire rd_want_o;
  output wire [AD_SKIP_W-1:0] rd_skip_o;
  output wire [SEQ_W-1:0] rd_seq_o;
  output wire [COUNT_W-1:0] rd_count_o;
  output wire rd_settled_o;
  input wire rd_grant_i;
  input wire bypass_i;
  input wire finish_i;
  output wire rd_valid_o;
  output wire [BEAT_W-1:0] rd_beat_o;
  input wire rd_ready_i;

  // --------------------------------------------------------------------------
  // Limits
  // --------------------------------------------------------------------------
  // A packet starts only with room for PKT_WORDS words. Space is freed
  // behind the reader, and behind the writer while the packet being written
  // passes live or is skipped, so only a packet read late can outgrow it.
  localparam integer PKT_WORDS_INT = PKT_WORDS;
  localparam integer ROOM_INT = DEPTH - PKT_WORDS_INT - 2;
  localparam integer DEPTH_INT = DEPTH;
  localparam [PTR_W-1:0] ROOM_WORDS = ROOM_INT[PTR_W-1:0];
  localparam [PTR_W-1:0] FULL_WORDS = DEPTH_INT[PTR_W-1:0];
  localparam PKT_CNT_W = $clog2(PKT_DEPTH) + 1;
  localparam HD_W = SEQ_W + COUNT_W + 1;
  localparam ACT_W = 2 + AD_SKIP_W + SEQ_W + COUNT_W;
  localparam END_W = PTR_W;
  localparam RAM_BEAT_W = BEAT_W - STAMP_W;

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------
  reg ln_in_pkt_q;
  reg ln_admit_q;
  reg ln_lost_q;
  reg [PKT_CNT_W-1:0] ln_pkts_q;
  reg ln_wrote_q;
  wire [PTR_W-1:0] ln_used;
  wire ln_end_pop;
  wire wr_slot_now;

  wire ln_sof = in_valid_i && in_beat_i[BT_SOF];
  wire ln_room = (ln_used <= ROOM_WORDS) && (ln_pkts_q < PKT_DEPTH[PKT_CNT_W-1:0]);
  wire ln_admit = ln_sof ? ln_room && !dead_i : ln_admit_q;
  wire ln_in = in_valid_i && (ln_sof || ln_in_pkt_q);
  wire [LANES-1:0] ln_msg_lanes;
  wire ln_msg = |ln_msg_lanes;
  wire ln_take = in_valid_i && (ln_sof || ln_in_pkt_q) && ln_admit;

  // A message beat that fills the last free word ends the copy there, and
  // the rest of its frame is dropped.
  wire ln_lose = ln_take && !in_beat_i[BT_EOF] && ln_msg && wr_slot_now && (ln_used >= FULL_WORDS);
  wire ln_eof = in_beat_i[BT_EOF] || ln_lose;

  // Header-only beats are not written. The first beat written carries the
  // start flag, so the buffer and the bypass both begin at the first message.
  wire ln_write = ln_take && (ln_msg || ln_eof);
  wire ln_first = ln_sof || !ln_wrote_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ln_in_pkt_q <= 1'b0;
      ln_admit_q  <= 1'b0;
      ln_lost_q   <= 1'b0;
      ln_pkts_q   <= {PKT_CNT_W{1'b0}};
      ln_wrote_q  <= 1'b0;
      ovf_o       <= 1'b0;
    end else begin
      ovf_o     <= (ln_sof && !ln_room && !dead_i) || ln_lose;
      ln_lost_q <= ln_lose;
      if (ln_in) begin
        ln_in_pkt_q <= !in_beat_i[BT_EOF];
        ln_admit_q  <= ln_admit && !(ln_take && ln_eof);
      end
      if (ln_write) begin
        ln_wrote_q <= 1'b1;
      end else if (ln_take && ln_sof) begin
        ln_wrote_q <= 1'b0;
      end
      ln_pkts_q <= ln_pkts_q + {{(PKT_CNT_W - 1) {1'b0}}, ln_take && ln_sof} -
          {{(PKT_CNT_W - 1) {1'b0}}, ln_end_pop};
    end
  end

  // The receive unit keeps the start stamps of its last four frames, and the
  // low bits of the frame tag pick this beat's.
  wire [1:0] ln_sof_slot = in_beat_i[BT_TAG_LSB+:2];
  wire [STAMP_W-1:0] ln_sof_stamp = sof_stamp_i[ln_sof_slot*STAMP_W+:STAMP_W];

  assign live_valid_o = ln_write;
  assign live_fresh_o = !ln_wrote_q;
  assign full_o = !ln_room;
  assign live_beat_o = {
    ln_sof_stamp,
    stamp_i,
    in_beat_i[BT_TAG_LSB+:TAG_W],
    ln_eof,
    ln_first,
    ln_msg_lanes,
    in_beat_i[BT_DATA_LSB+:BT_DATA_W]
  };

  // --------------------------------------------------------------------------
  // Header fields
  // --------------------------------------------------------------------------
  wire [7:0] hd_hdr_len = frame_i[DF_HDR_LEN_LSB+:8];
  wire [7:0] hd_seq_off = frame_i[DF_SEQ_OFF_LSB+:8];
  wire [2:0] hd_seq_wm1 = frame_i[DF_SEQ_WM1_LSB+:3];
  wire hd_seq_be = frame_i[DF_SEQ_BE];
  wire [7:0] hd_cnt_off = frame_i[DF_CNT_OFF_LSB+:8];
  wire hd_cnt_wm1 = frame_i[DF_CNT_WM1_LSB];
  wire hd_cnt_be = frame_i[DF_CNT_BE];

  reg [15:0] hd_off_q;
  reg [63:0] hd_seq_q;
  reg [15:0] hd_cnt_q;
  reg hd_seq_done_q;
  reg hd_cnt_done_q;
  reg hd_pushed_q;

  wire [BT_BE_W-1:0] hd_be = in_beat_i[BT_BE_LSB+:BT_BE_W];
  wire [15:0] hd_off = ln_sof ? 16'd0 : hd_off_q;
  reg [1:0] hd_low_lane;
  reg [2:0] hd_lanes;
  reg [63:0] hd_seq_d;
  reg [15:0] hd_cnt_d;
  reg hd_seq_done_d;
  reg hd_cnt_done_d;
  reg [15:0] hd_index;
  reg [15:0] hd_seq_k;
  reg [15:0] hd_cnt_k;
  reg [2:0] hd_pos;
  reg [LANES-1:0] hd_msg;
  integer lane;

  always @(*) begin
    hd_low_lane = 2'd0;
    hd_lanes = 3'd0;
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      if (hd_be[lane]) begin
        hd_low_lane = lane[1:0];
      end
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      hd_lanes = hd_lanes + {2'b00, hd_be[lane]};
    end

    hd_seq_d = ln_sof ? 64'd0 : hd_seq_q;
    hd_cnt_d = ln_sof ? 16'd0 : hd_cnt_q;
    hd_seq_done_d = !ln_sof && hd_seq_done_q;
    hd_cnt_done_d = !ln_sof && hd_cnt_done_q;
    hd_index = 16'd0;
    hd_seq_k = 16'd0;
    hd_cnt_k = 16'd0;
    hd_pos = 3'd0;
    hd_msg = {LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      hd_index = hd_off + lane[15:0] - {14'd0, hd_low_lane};
      hd_msg[lane] = hd_be[lane] && (hd_index >= {8'd0, hd_hdr_len});
      hd_seq_k = hd_index - {8'd0, hd_seq_off};
      hd_cnt_k = hd_index - {8'd0, hd_cnt_off};
      if (hd_be[lane] && hd_seq_k <= {13'd0, hd_seq_wm1}) begin
        hd_pos = hd_seq_be ? hd_seq_wm1 - hd_seq_k[2:0] : hd_seq_k[2:0];
        hd_seq_d[8*hd_pos+:8] = in_beat_i[8*lane+:8];
        if (hd_seq_k[2:0] == hd_seq_wm1) begin
          hd_seq_done_d = 1'b1;
        end
      end
      if (hd_be[lane] && hd_cnt_k <= {15'd0, hd_cnt_wm1}) begin
        hd_pos = (hd_cnt_be && hd_cnt_wm1) ? {2'b00, !hd_cnt_k[0]} : {2'b00, hd_cnt_k[0]};
        hd_cnt_d[8*hd_pos[0]+:8] = in_beat_i[8*lane+:8];
        if (hd_cnt_k[0] == hd_cnt_wm1) begin
          hd_cnt_done_d = 1'b1;
        end
      end
    end
  end

  assign ln_msg_lanes = hd_msg;

  wire hd_done_now = hd_seq_done_d && hd_cnt_done_d;
  wire hd_pushed = !ln_sof && hd_pushed_q;
  wire hd_complete = ln_in && !hd_pushed && (hd_done_now || in_beat_i[BT_EOF] || ln_lose);
  wire hd_push = hd_complete && ln_take;
  wire [HD_W-1:0] hd_push_data = {hd_done_now, hd_cnt_d, hd_seq_d[SEQ_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_off_q      <= 16'd0;
      hd_seq_done_q <= 1'b0;
      hd_cnt_done_q <= 1'b0;
      hd_pushed_q   <= 1'b0;
    end else if (ln_in) begin
      hd_off_q      <= hd_off + {13'd0, hd_lanes};
      hd_seq_done_q <= hd_seq_done_d;
      hd_cnt_done_q <= hd_cnt_done_d;
      hd_pushed_q   <= hd_pushed || hd_complete;
    end
  end

  always @(posedge clk) begin
    if (ln_in) begin
      hd_seq_q <= hd_seq_d;
      hd_cnt_q <= hd_cnt_d;
    end
  end

  wire [HD_W-1:0] hd_head;
  wire [PKT_CNT_W-1:0] hd_level;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire hd_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  ut_fifo #(
      .WIDTH(HD_W),
      .DEPTH(PKT_DEPTH)
  ) u_hdr_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(hd_push),
      .wr_ready_o(hd_wr_ready),
      .wr_data_i (hd_push_data),
      .rd_valid_o(hd_valid_o),
      .rd_ready_i(hd_pop_i),
      .rd_data_o (hd_head),
      .level_o   (hd_level)
  );

  assign hd_seq_o   = hd_head[SEQ_W-1:0];
  assign hd_count_o = hd_head[SEQ_W+:COUNT_W];
  assign hd_ok_o    = hd_head[HD_W-1];

  // --------------------------------------------------------------------------
  // Frame verdicts
  // --------------------------------------------------------------------------
  // Only the newest packet of a line can still wait for its verdict. While
  // its header is queued the verdict goes to a queue beside the headers, so
  // every older header has its verdict at hand when it is decided. Runts
  // need no verdict and take no entry there. A runt can be queued behind the
  // waiting packet, so the headers ahead of that packet are counted.
  //
  // A held copy that is lost takes a bad verdict at once, and its own
  // verdict then only raises the line position. A decoded copy that is lost
  // keeps waiting for its own verdict, which is flagged.
  localparam VS_STATE_W = 2;
  localparam [VS_STATE_W-1:0] VS_NONE = 2'd0;
  localparam [VS_STATE_W-1:0] VS_HELD = 2'd1;
  localparam [VS_STATE_W-1:0] VS_DEC = 2'd2;
  localparam [VS_STATE_W-1:0] VS_DROP = 2'd3;

  reg vd_valid_q;
  reg [VD_W-1:0] vd_q;
  reg [VS_STATE_W-1:0] vs_state_q;
  reg [TAG_W-1:0] vs_tag_q;

  wire vs_hit = vd_valid_q && (vs_state_q != VS_NONE) && (vd_q[VD_TAG_LSB+:TAG_W] == vs_tag_q);
  wire vs_lost = ln_lost_q && (vs_state_q == VS_HELD);
  reg vs_dec_lost_q;
  wire vs_known = vs_hit || vs_lost;
  wire vs_good = vd_q[VD_GOOD] && !vs_lost;
  reg [PKT_CNT_W-1:0] vs_ahead_q;
  wire vs_head = (vs_state_q == VS_HELD) && (vs_ahead_q == {PKT_CNT_W{1'b0}});
  wire vs_new = hd_complete && hd_done_now;

  wire vq_valid;
  wire vq_head;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire vq_wr_ready;
  wire [PKT_CNT_W-1:0] vq_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire vq_push = vs_known && (vs_state_q == VS_HELD) && !(hd_pop_i && vs_head);
  wire vq_pop = hd_pop_i && hd_ok_o && vq_valid;

  ut_fifo #(
      .WIDTH(1),
      .DEPTH(PKT_DEPTH)
  ) u_vd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(vq_push),
      .wr_ready_o(vq_wr_ready),
      .wr_data_i (vs_good),
      .rd_valid_o(vq_valid),
      .rd_ready_i(vq_pop),
      .rd_data_o (vq_head),
      .level_o   (vq_level)
  );

  assign hd_vd_known_o = !hd_ok_o || vq_valid || (vs_known && vs_head);
  assign hd_vd_good_o = vq_valid ? vq_head : vs_good;
  assign vd_done_o = vs_known;
  assign vd_good_o = vs_good;
  assign vd_dec_o = (vs_state_q == VS_DEC);
  assign vd_lost_o = vs_dec_lost_q || (ln_lost_q && (vs_state_q == VS_DEC));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vd_valid_q    <= 1'b0;
      vd_q          <= {VD_W{1'b0}};
      vs_state_q    <= VS_NONE;
      vs_tag_q      <= {TAG_W{1'b0}};
      vs_ahead_q    <= {PKT_CNT_W{1'b0}};
      vs_dec_lost_q <= 1'b0;
      vd_fin_o      <= {SEQ_W{1'b0}};
    end else begin
      vd_valid_q <= vd_valid_i;
      if (vd_valid_i) begin
        vd_q <= vd_i;
      end
      if (vs_new) begin
        vs_ahead_q <= hd_level - {{(PKT_CNT_W - 1) {1'b0}}, hd_pop_i};
      end else if (hd_pop_i && (vs_ahead_q != {PKT_CNT_W{1'b0}})) begin
        vs_ahead_q <= vs_ahead_q - 1'b1;
      end
      if (vs_new) begin
        vs_dec_lost_q <= 1'b0;
      end else if (ln_lost_q && (vs_state_q == VS_DEC)) begin
        vs_dec_lost_q <= 1'b1;
      end
      if (vs_new) begin
        vs_state_q <= ln_take ? VS_HELD : VS_DROP;
        vs_tag_q   <= in_beat_i[BT_TAG_LSB+:TAG_W];
        vd_fin_o   <= hd_seq_d[SEQ_W-1:0] + {{(SEQ_W - COUNT_W) {1'b0}}, hd_cnt_d};
      end else if (vs_lost) begin
        vs_state_q <= VS_DROP;
      end else if (vs_hit) begin
        vs_state_q <= VS_NONE;
      end else if (hd_pop_i && vs_head) begin
        vs_state_q <= hd_pop_dec_i ? VS_DEC : VS_DROP;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Buffer
  // --------------------------------------------------------------------------
  wire [PTR_W-1:0] eb_wr_word;
  wire eb_wr_slot;
  reg [PTR_W-1:0] rd_start_q;
  reg [PTR_W-1:0] rd_free_q;
  wire [PTR_W-1:0] eb_rd_word;
  reg eb_seek;
  reg [PTR_W-1:0] eb_seek_word;

  assign wr_slot_now = eb_wr_slot;

  ut_arb_ebuf #(
      .BEAT_W(RAM_BEAT_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ebuf (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid_i (ln_write),
      .wr_beat_i  (live_beat_o[RAM_BEAT_W-1:0]),
      .wr_word_o  (eb_wr_word),
      .wr_slot_o  (eb_wr_slot),
      .free_word_i(rd_free_q),
      .used_o     (ln_used),
      .seek_i     (eb_seek),
      .seek_word_i(eb_seek_word),
      .rd_word_o  (eb_rd_word),
      .rd_valid_o (rd_valid_o),
      .rd_beat_o  (rd_beat_o[RAM_BEAT_W-1:0]),
      .rd_ready_i (rd_ready_i)
  );

  assign live_word_o = eb_wr_word;

  // packet ends, as the start word of the next packet
  wire end_push = ln_write && ln_eof;
  wire [END_W-1:0] end_head;
  wire end_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire end_wr_ready;
  wire [PKT_CNT_W-1:0] end_level;
  /* verilator lint_on UNUSEDSIGNAL */

  ut_fifo #(
      .WIDTH(END_W),
      .DEPTH(PKT_DEPTH)
  ) u_end_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(end_push),
      .wr_ready_o(end_wr_ready),
      .wr_data_i (eb_wr_word + 1'b1),
      .rd_valid_o(end_valid),
      .rd_ready_i(ln_end_pop),
      .rd_data_o (end_head),
      .level_o   (end_level)
  );

  // Start stamps, one per packet in the buffer. The head belongs to the
  // packet at the read start, which is the one being read.
  wire [STAMP_W-1:0] sof_head;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire sof_valid;
  wire sof_wr_ready;
  wire [PKT_CNT_W-1:0] sof_level;
  /* verilator lint_on UNUSEDSIGNAL */

  ut_fifo #(
      .WIDTH(STAMP_W),
      .DEPTH(PKT_DEPTH)
  ) u_sof_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(ln_take && ln_sof),
      .wr_ready_o(sof_wr_ready),
      .wr_data_i (ln_sof_stamp),
      .rd_valid_o(sof_valid),
      .rd_ready_i(ln_end_pop),
      .rd_data_o (sof_head),
      .level_o   (sof_level)
  );

  assign rd_beat_o[BEAT_W-1:RAM_BEAT_W] = sof_head;

  // actions for packets that wait in the buffer
  wire [ACT_W-1:0] act_head;
  wire act_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire act_wr_ready;
  wire [PKT_CNT_W-1:0] act_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire act_pop;

  ut_fifo #(
      .WIDTH(ACT_W),
      .DEPTH(PKT_DEPTH)
  ) u_act_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(act_push_i),
      .wr_ready_o(act_wr_ready),
      .wr_data_i ({act_deliver_i, act_settled_i, act_count_i, act_seq_i, act_skip_i}),
      .rd_valid_o(act_valid),
      .rd_ready_i(act_pop),
      .rd_data_o (act_head),
      .level_o   (act_level)
  );

  // --------------------------------------------------------------------------
  // Reader
  // --------------------------------------------------------------------------
  localparam RD_STATE_W = 2;
  localparam [RD_STATE_W-1:0] RD_START = 2'd0;
  localparam [RD_STATE_W-1:0] RD_FOLLOW = 2'd1;
  localparam [RD_STATE_W-1:0] RD_STREAM = 2'd2;
  localparam [RD_STATE_W-1:0] RD_SKIP = 2'd3;

  reg [RD_STATE_W-1:0] rd_state_q;
  wire act_deliver = act_head[ACT_W-1];

  assign rd_start_word_o = rd_start_q;
  assign rd_at_start_o = (rd_state_q == RD_START) && !act_valid;
  assign rd_want_o = (rd_state_q == RD_START) && act_valid && act_deliver;
  assign rd_skip_o = act_head[AD_SKIP_W-1:0];
  assign rd_seq_o = act_head[AD_SKIP_W+:SEQ_W];
  assign rd_count_o = act_head[AD_SKIP_W+SEQ_W+:COUNT_W];
  assign rd_settled_o = act_head[ACT_W-2];
  assign act_pop = (rd_state_q == RD_START) && act_valid && (!act_deliver || rd_grant_i);
  assign ln_end_pop = (rd_state_q == RD_SKIP) && end_valid;

  always @(*) begin
    eb_seek      = 1'b0;
    eb_seek_word = rd_start_q;
    if (ln_end_pop) begin
      eb_seek      = 1'b1;
      eb_seek_word = end_head;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state_q <= RD_START;
      rd_start_q <= {PTR_W{1'b0}};
      rd_free_q  <= {PTR_W{1'b0}};
    end else begin
      // Without an end queued, the words past the reader belong to the
      // packet still arriving. They are freed as they are read, or as they
      // are written while that packet passes live or is skipped. A packet
      // that has ended frees its words when the reader passes its end.
      if (ln_end_pop) begin
        rd_free_q <= end_head;
      end else if (!end_valid && (rd_state_q == RD_STREAM)) begin
        rd_free_q <= eb_rd_word;
      end else if (!end_valid && (rd_state_q != RD_START)) begin
        rd_free_q <= eb_wr_word;
      end

      case (rd_state_q)
        RD_START: begin
          if (act_valid && !act_deliver) begin
            rd_state_q <= RD_SKIP;
          end else if (rd_grant_i) begin
            rd_state_q <= RD_STREAM;
          end else if (bypass_i) begin
            rd_state_q <= finish_i ? RD_SKIP : RD_FOLLOW;
          end
        end
        RD_FOLLOW: begin
          if (finish_i) begin
            rd_state_q <= RD_SKIP;
          end
        end
        RD_STREAM: begin
          if (finish_i) begin
            rd_state_q <= RD_SKIP;
          end
        end
        default: begin
          if (end_valid) begin
            rd_state_q <= RD_START;
            rd_start_q <= end_head;
          end
        end
      endcase
    end
  end

endmodule
