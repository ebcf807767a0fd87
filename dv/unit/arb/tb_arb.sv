// ============================================================================
// tb_arb.sv : A/B arbiter unit test
// ============================================================================

module tb_arb;

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Clock, reset and ports
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1:0] ln_valid = 2'b00;
  logic [2*BT_W-1:0] ln_beat = '0;
  // four start stamps a line, one per frame tag slot
  logic [2*4*STAMP_W-1:0] ln_sof_stamp = '0;
  logic [1:0] ln_vd_valid = 2'b00;
  logic [2*VD_W-1:0] ln_vd = '0;
  logic [DF_W-1:0] frame = '0;
  logic [STAMP_W-1:0] stamp = '0;
  logic next_seq_wr = 1'b0;
  logic [SEQ_W-1:0] next_seq = '0;
  logic [31:0] hole_timeout = '0;
  logic clear_valid = 1'b0;
  logic [31:0] clear = '0;
  logic ad_valid;
  logic ad_ready = 1'b1;
  logic [AD_W-1:0] ad;
  logic [SEQ_W-1:0] next_seq_out;
  logic dup;
  logic ovf;
  logic stale;
  logic [GEN_W-1:0] stale_gen;
  logic [1:0] dead;
  logic gap;
  logic [SEQ_W-1:0] gap_first;
  logic [SEQ_W-1:0] gap_last;
  logic ev_valid;
  logic [EV_W-1:0] ev;

  always #5 clk = ~clk;

  ut_arb #(
      .FEED(0)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ln_valid_i    (ln_valid),
      .ln_beat_i     (ln_beat),
      .ln_sof_stamp_i(ln_sof_stamp),
      .ln_vd_valid_i (ln_vd_valid),
      .ln_vd_i       (ln_vd),
      .frame_i       (frame),
      .stamp_i       (stamp),
      .next_seq_wr_i (next_seq_wr),
      .next_seq_i    (next_seq),
      .hole_timeout_i(hole_timeout),
      .clear_valid_i (clear_valid),
      .clear_i       (clear),
      .ad_valid_o    (ad_valid),
      .ad_ready_i    (ad_ready),
      .ad_o          (ad),
      .next_seq_o    (next_seq_out),
      .dup_o         (dup),
      .ovf_o         (ovf),
      .stale_o       (stale),
      .stale_gen_o   (stale_gen),
      .dead_o        (dead),
      .gap_o         (gap),
      .gap_first_o   (gap_first),
      .gap_last_o    (gap_last),
      .ev_valid_o    (ev_valid),
      .ev_o          (ev)
  );

  // The same arbiter as feed 1 must differ only in the port and feed numbers.
  logic ad_valid_feed1;
  logic [AD_W-1:0] ad_feed1;
  logic [SEQ_W-1:0] next_seq_feed1;
  logic dup_feed1;
  logic ovf_feed1;
  logic stale_feed1;
  logic [GEN_W-1:0] stale_gen_feed1;
  logic [1:0] dead_feed1;
  logic gap_feed1;
  logic [SEQ_W-1:0] gap_first_feed1;
  logic [SEQ_W-1:0] gap_last_feed1;
  logic ev_valid_feed1;
  logic [EV_W-1:0] ev_feed1;

  ut_arb #(
      .FEED(1)
  ) dut_feed1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .ln_valid_i    (ln_valid),
      .ln_beat_i     (ln_beat),
      .ln_sof_stamp_i(ln_sof_stamp),
      .ln_vd_valid_i (ln_vd_valid),
      .ln_vd_i       (ln_vd),
      .frame_i       (frame),
      .stamp_i       (stamp),
      .next_seq_wr_i (next_seq_wr),
      .next_seq_i    (next_seq),
      .hole_timeout_i(hole_timeout),
      .clear_valid_i (clear_valid),
      .clear_i       (clear),
      .ad_valid_o    (ad_valid_feed1),
      .ad_ready_i    (ad_ready),
      .ad_o          (ad_feed1),
      .next_seq_o    (next_seq_feed1),
      .dup_o         (dup_feed1),
      .ovf_o         (ovf_feed1),
      .stale_o       (stale_feed1),
      .stale_gen_o   (stale_gen_feed1),
      .dead_o        (dead_feed1),
      .gap_o         (gap_feed1),
      .gap_first_o   (gap_first_feed1),
      .gap_last_o    (gap_last_feed1),
      .ev_valid_o    (ev_valid_feed1),
      .ev_o          (ev_feed1)
  );

  // --------------------------------------------------------------------------
  // Feed layout
  // --------------------------------------------------------------------------
  // Layout 0: 16-byte header, sequence u32 at 4 and count u16 at 8, little
  // endian. Layout 1: 10-byte header, sequence u32 at 0 and count u16 at 4,
  // big endian. Layout 3 is layout 1 with an 8-byte header, so the first
  // message byte falls in the beat after the header fields. Messages are 16
  // bytes and carry their own sequence number.
  int layout = 0;
  int hdr_len = 16;
  localparam int MSG_LEN = 16;
  localparam int EBUF_WORDS = UT_EBUF_BYTES / 8;

  task automatic set_layout(input int which);
    layout = which;
    frame  = '0;
    if (which == 0) begin
      hdr_len = 16;
      frame[DF_HDR_LEN_LSB+:8] = 8'd16;
      frame[DF_SEQ_OFF_LSB+:8] = 8'd4;
      frame[DF_SEQ_WM1_LSB+:3] = 3'd3;
      frame[DF_CNT_OFF_LSB+:8] = 8'd8;
      frame[DF_CNT_WM1_LSB+:3] = 3'd1;
    end else if (which == 2) begin
      hdr_len = 12;
      frame[DF_HDR_LEN_LSB+:8] = 8'd12;
      frame[DF_SEQ_OFF_LSB+:8] = 8'd2;
      frame[DF_SEQ_WM1_LSB+:3] = 3'd7;
      frame[DF_SEQ_BE] = 1'b1;
      frame[DF_CNT_OFF_LSB+:8] = 8'd10;
      frame[DF_CNT_WM1_LSB+:3] = 3'd0;
    end else begin
      hdr_len = (which == 3) ? 8 : 10;
      frame[DF_HDR_LEN_LSB+:8] = 8'(hdr_len);
      frame[DF_SEQ_OFF_LSB+:8] = 8'd0;
      frame[DF_SEQ_WM1_LSB+:3] = 3'd3;
      frame[DF_SEQ_BE] = 1'b1;
      frame[DF_CNT_OFF_LSB+:8] = 8'd4;
      frame[DF_CNT_WM1_LSB+:3] = 3'd1;
      frame[DF_CNT_BE] = 1'b1;
    end
  endtask

  function automatic logic [7:0] msg_byte(input int seq, input int k);
    logic [31:0] s = seq;
    if (k < 4) return s[8*k+:8];
    return 8'(seq * 7 + k * 13);
  endfunction

  // A negative count makes a runt of -count bytes with no whole header. A
  // length of 0 or more cuts the packet to that many bytes.
  function automatic void make_packet(output byte unsigned p[$], input int seq, input int count,
                                      input int length = -1);
    p = {};
    if (count < 0) begin
      for (int i = 0; i < -count; i++) p.push_back(8'($urandom));
      return;
    end
    for (int i = 0; i < hdr_len; i++) p.push_back(8'($urandom));
    if (layout == 0) begin
      for (int i = 0; i < 4; i++) p[4+i] = 8'(seq >> (8 * i));
      p[8] = 8'(count);
      p[9] = 8'(count >> 8);
    end else if (layout == 2) begin
      for (int i = 0; i < 4; i++) p[6+i] = 8'(seq >> (24 - 8 * i));
      p[10] = 8'(count);
    end else begin
      for (int i = 0; i < 4; i++) p[i] = 8'(seq >> (24 - 8 * i));
      p[4] = 8'(count >> 8);
      p[5] = 8'(count);
    end
    for (int m = 0; m < count; m++)
    for (int k = 0; k < MSG_LEN; k++) p.push_back(msg_byte(seq + m, k));
    while (length >= 0 && p.size() > length) void'(p.pop_back());
  endfunction

  // --------------------------------------------------------------------------
  // Frame verdicts and start stamps
  // --------------------------------------------------------------------------
  // Each frame's verdict and start stamp are fixed by the testbench when the
  // frame is sent. Tags wrap while frames wait in a buffer or are dropped, so
  // a packet out is matched to the frame of its line with its tag and start
  // stamp, and a stamp that no frame of that tag carried fails.
  typedef struct {
    int due;
    logic [7:0] tag;
    bit good;
  } vd_t;

  typedef struct {
    logic [7:0] tag;
    logic [15:0] sof;
    bit good;
    int seq;
    int count;
    int bytes;
    int start_cyc;
    bit lost;
  } frame_t;

  vd_t vd_sched[2][$];
  frame_t frames[2][$];
  int vd_min = 2;
  int vd_max = 5;
  int cyc = 0;
  int vd_cyc[2][256];

  task automatic post_verdict(input int ln, input logic [7:0] tag, input bit good, input int delay);
    vd_t v;
    v.due  = cyc + delay;
    v.tag  = tag;
    v.good = good;
    vd_sched[ln].push_back(v);
  endtask

  always @(negedge clk) begin
    for (int ln = 0; ln < 2; ln++) begin
      if (vd_sched[ln].size() > 0 && vd_sched[ln][0].due <= cyc) begin
        ln_vd_valid[ln] = 1'b1;
        ln_vd[ln*VD_W+VD_GOOD] = vd_sched[ln][0].good;
        ln_vd[ln*VD_W+VD_TAG_LSB+:TAG_W] = vd_sched[ln][0].tag;
        vd_cyc[ln][vd_sched[ln][0].tag] = cyc;
        if ($test$plusargs("trace"))
          $display(
              "%0d VD line %0d tag %0d good %b vs %0d tag %0d",
              cyc,
              ln,
              vd_sched[ln][0].tag,
              vd_sched[ln][0].good,
              ln ? dut.g_line[1].u_line.vs_state_q : dut.g_line[0].u_line.vs_state_q,
              ln ? dut.g_line[1].u_line.vs_tag_q : dut.g_line[0].u_line.vs_tag_q
          );
        void'(vd_sched[ln].pop_front());
      end else begin
        ln_vd_valid[ln] = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Line drivers
  // --------------------------------------------------------------------------
  typedef struct {
    int seq;
    int count;
    int delay;
    bit bad;
  } pkt_t;

  pkt_t plan[2][$];
  int gap_percent = 10;
  logic [7:0] line_tag[2] = '{8'd0, 8'd1};
  bit line_busy[2];

  // expected bypass timing: a beat driven in cycle c that holds message bytes
  // or ends the packet leaves in c + 1, and header-only beats never leave
  bit check_latency = 0;
  bit release_reset = 0;
  int latency_checked = 0;
  int exp_cyc[$];

  function automatic bit carries_message(input int w, input int n);
    for (int l = 0; l < 4; l++) begin
      int o = 4 * w + l - 2;
      if (o >= hdr_len && o < n) return 1;
    end
    return 4 * w + 2 >= n;
  endfunction

  // bytes is the number of message bytes the frame holds, all of its
  // messages when negative. A lost copy outgrows its buffer, so the arbiter
  // may end it early.
  task automatic start_frame(input int ln, input bit good, input int seq, input int count,
                             input int bytes = -1, input bit lost = 0);
    logic [15:0] s;
    frame_t f;
    s = stamp - 16'd11;
    ln_sof_stamp[(4*ln+line_tag[ln][1:0])*STAMP_W+:STAMP_W] = s;
    f.tag = line_tag[ln];
    f.sof = s;
    f.good = good;
    f.seq = seq;
    f.count = count;
    f.bytes = (bytes < 0) ? count * MSG_LEN : bytes;
    f.start_cyc = cyc;
    f.lost = lost;
    frames[ln].push_back(f);
    if (frames[ln].size() > 1000) void'(frames[ln].pop_front());
  endtask

  function automatic int find_frame(input int ln, input logic [7:0] tag, input logic [15:0] sof);
    // newest first, because stamps wrap and an old dropped frame may match
    for (int i = frames[ln].size() - 1; i >= 0; i--)
    if (frames[ln][i].tag == tag && frames[ln][i].sof == sof) return i;
    return -1;
  endfunction

  task automatic drive_line(input int ln);
    byte unsigned p[$];
    while (plan[ln].size() > 0) begin
      pkt_t pk;
      int   n;
      int   words;
      bit   good;
      pk = plan[ln].pop_front();
      line_busy[ln] = 1;
      repeat (pk.delay) @(negedge clk) ln_valid[ln] = 1'b0;
      make_packet(p, pk.seq, pk.count);
      good = !pk.bad && pk.count >= 0;
      n = p.size();
      // payload byte 0 is in lane 2
      words = (n + 2 + 3) / 4;
      for (int w = 0; w < words; w++) begin
        logic [BT_W-1:0] b;
        b = '0;
        if (w == 0 && release_reset) begin
          @(negedge clk);
          rst_n = 1'b1;
          release_reset = 0;
        end else begin
          while ($urandom_range(99) < gap_percent) @(negedge clk) ln_valid[ln] = 1'b0;
          @(negedge clk);
        end
        if (w == 0) start_frame(ln, good, pk.seq, pk.count);
        for (int l = 0; l < 4; l++) begin
          int o = 4 * w + l - 2;
          if (o >= 0 && o < n) begin
            b[8*l+:8] = p[o];
            b[BT_BE_LSB+l] = 1'b1;
          end
        end
        b[BT_SOF] = (w == 0);
        b[BT_EOF] = (w == words - 1);
        b[BT_TAG_LSB+:8] = line_tag[ln];
        ln_valid[ln] = 1'b1;
        ln_beat[ln*BT_W+:BT_W] = b;
        if (check_latency && carries_message(w, n)) exp_cyc.push_back(cyc + 1);
      end
      post_verdict(ln, line_tag[ln], good, $urandom_range(vd_min, vd_max));
      @(negedge clk) ln_valid[ln] = 1'b0;
      ln_sof_stamp[ln*4*STAMP_W+:4*STAMP_W] = {$urandom, $urandom};
      line_tag[ln] += 8'd2;
      repeat (3) @(negedge clk);
    end
    line_busy[ln] = 0;
  endtask

  // --------------------------------------------------------------------------
  // Reference decoder
  // --------------------------------------------------------------------------
  // Messages from good frames must arrive in order and exactly once, and a
  // jump in that order must be covered by reported gaps. Messages from bad
  // frames must later fall in a reported bad range.
  int expected_next = 0;
  bit behind_measure = 0;
  int behind_worst = 0;
  int behind_first = 0;
  int behind_case_worst = 0;
  int delivered = 0;
  int bad_delivered = 0;
  int lives = 0;
  int skipped_msgs = 0;
  int packets_out = 0;
  int dups = 0;
  int overflows = 0;
  bit allow_overflow = 0;
  int holds = 0;
  int replays = 0;
  byte unsigned rx_bytes[$];
  bit in_packet = 0;
  logic [7:0] pkt_tag;
  logic [PORT_W-1:0] pkt_port;
  int pkt_seq;
  int pkt_count;
  int pkt_frame;
  logic [15:0] pkt_sof;
  bit good_seen[int];

  // A settled beat needs its frame's verdict good before the beat leaves.
  // First beats are counted by route (bypass 0, buffer 1) and flag.
  bit route_buffer = 0;
  bit route_buffer_prev;
  bit pkt_settled;
  bit pkt_buffered;
  int settled_count[2][2];
  int settled_rises;
  bit settled_of[int];
  bit buffered_of[int];
  bit rose_in[int];
  bit bad_seen[int];
  bit in_gap[int];
  bit in_bad[int];
  bit cut_short[int];
  bit ahead_prev = 0;

  function automatic bit gap_covers(input int first, input int last_excl);
    for (int m = first; m < last_excl; m++) if (!in_gap.exists(m)) return 0;
    return 1;
  endfunction

  always @(posedge clk) begin
    cyc   <= cyc + 1;
    stamp <= stamp + 1'b1;
    if (rst_n) begin
      if (dup) dups++;
      if ((dut.ab_ahead != 0) && !ahead_prev) holds++;
      ahead_prev <= (dut.ab_ahead != 0);
      if (dut.ab_decide && $test$plusargs("trace"))
        $display(
            "%0d decide line %0d seq %0d fin %0d H %0d drop %b dup %b hold %b known %b live %b",
            cyc,
            dut.ab_sel,
            dut.ab_hd_seq[dut.ab_sel*SEQ_W+:SEQ_W],
            dut.ab_sel_fin,
            dut.ab_next_q,
            dut.ab_drop,
            dut.ab_dup,
            dut.ab_hold,
            dut.ab_sel_known,
            dut.ab_live_go
        );
      if (dut.ab_live_go) lives++;
      if (dut.ab_grant) replays++;
      route_buffer_prev = route_buffer;
      if (dut.ab_grant) route_buffer = 1'b1;
      else if (dut.ab_live_go) route_buffer = 1'b0;
      if (ovf) begin
        if (!allow_overflow) $fatal(1, "unexpected buffer overflow at %0d", cyc);
        overflows++;
      end
      if (check_latency && exp_cyc.size() > 0 && exp_cyc[0] < cyc)
        $fatal(1, "bypass beat due at %0d missing", exp_cyc[0]);
      if (ad_valid && ad_ready) begin
        logic [ 3:0] be;
        logic [15:0] skip;
        be   = ad[AD_BE_LSB+:4];
        skip = ad[AD_SKIP_LSB+:16];
        if (check_latency) begin
          if (exp_cyc.size() == 0 || exp_cyc[0] != cyc)
            $fatal(1, "bypass beat at %0d not one cycle after its input", cyc);
          void'(exp_cyc.pop_front());
          if (ad[AD_STAMP_LSB+:16] != 16'(cyc - 1))
            $fatal(1, "bypass beat stamp %0d, expected %0d", ad[AD_STAMP_LSB+:16], 16'(cyc - 1));
          latency_checked++;
        end
        if (ad[AD_SOP]) begin
          if (in_packet) $fatal(1, "SOP inside a packet at %0d", cyc);
          rx_bytes = {};
          in_packet = 1;
          pkt_tag = ad[AD_TAG_LSB+:8];
          pkt_port = ad[AD_PORT_LSB+:PORT_W];
          pkt_seq = ad[AD_SEQ_LSB+:SEQ_W];
          pkt_count = ad[AD_CNT_LSB+:AD_CNT_W];
          pkt_settled = ad[AD_SETTLED];
          pkt_buffered = route_buffer_prev;
        end else if (!in_packet) begin
          $fatal(1, "beat outside a packet at %0d", cyc);
        end else if (ad[AD_TAG_LSB+:8] != pkt_tag || ad[AD_PORT_LSB+:PORT_W] != pkt_port) begin
          $fatal(1, "tag or port changed inside a packet at %0d", cyc);
        end else if (pkt_settled && !ad[AD_SETTLED]) begin
          $fatal(1, "settled flag fell inside packet %0d at %0d", pkt_seq, cyc);
        end else if (!pkt_settled && ad[AD_SETTLED]) begin
          pkt_settled = 1'b1;
          settled_rises++;
          rose_in[pkt_seq] = 1'b1;
        end
        // line A frames carry even tags, line B frames odd ones
        if (pkt_port[0] != pkt_tag[0])
          $fatal(1, "tag %0d did not come from line %0d", pkt_tag, pkt_port);
        if (ad[AD_PORT_LSB+:PORT_W] > 1) $fatal(1, "bad port %0d", ad[AD_PORT_LSB+:PORT_W]);
        if (16'(stamp - ad[AD_STAMP_LSB+:16]) > 16'd4000)
          $fatal(1, "stamp %0d implausible at stamp %0d", ad[AD_STAMP_LSB+:16], stamp);
        if (ad[AD_SOP]) pkt_sof = ad[AD_SOF_LSB+:16];
        else if (ad[AD_SOF_LSB+:16] != pkt_sof)
          $fatal(1, "start stamp changed inside a packet at %0d", cyc);
        pkt_frame = find_frame(pkt_port[0], pkt_tag, pkt_sof);
        if (pkt_frame < 0)
          $fatal(
              1,
              "no frame of line %0d tag %0d started at %0d (now %0d)",
              pkt_port[0],
              pkt_tag,
              pkt_sof,
              cyc
          );
        if (ad[AD_SOP]) begin
          settled_count[pkt_buffered][pkt_settled]++;
          settled_of[pkt_seq]  = pkt_settled;
          buffered_of[pkt_seq] = pkt_buffered;
        end
        if (ad[AD_SETTLED] && (!frames[pkt_port[0]][pkt_frame].good ||
                               vd_cyc[pkt_port[0]][pkt_tag] < frames[pkt_port[0]][pkt_frame].start_cyc ||
                               vd_cyc[pkt_port[0]][pkt_tag] >= cyc))
          $fatal(
              1,
              "packet %0d settled at %0d, its frame's verdict good %0d at %0d",
              pkt_seq,
              cyc,
              frames[pkt_port[0]][pkt_frame].good,
              vd_cyc[pkt_port[0]][pkt_tag]
          );
        if ($test$plusargs("trace"))
          $display(
              "%0d AD be %b sop %b eop %b skip %h port %0d data %h",
              cyc,
              be,
              ad[AD_SOP],
              ad[AD_EOP],
              skip,
              ad[AD_PORT_LSB+:PORT_W],
              ad[31:0]
          );
        if (behind_measure && ad[AD_PORT_LSB] == 1'b1) begin
          int extra;
          extra = int'(16'(cyc - ad[AD_STAMP_LSB+:16])) - 1;
          if (extra > behind_worst) behind_worst = extra;
          if (ad[AD_SOP]) behind_first = extra;
        end
        for (int l = 0; l < 4; l++) if (be[l]) rx_bytes.push_back(ad[8*l+:8]);
        if (!ad[AD_SOP] && (ad[AD_SEQ_LSB+:SEQ_W] != pkt_seq || ad[AD_CNT_LSB+:AD_CNT_W] != pkt_count))
          $fatal(1, "sequence or count changed inside a packet at %0d", cyc);
        if (ad[AD_EOP]) begin
          in_packet = 0;
          packets_out++;
          begin
            int s;
            int c;
            int bytes;
            bit good;
            good  = frames[pkt_port[0]][pkt_frame].good;
            bytes = frames[pkt_port[0]][pkt_frame].bytes;
            if (frames[pkt_port[0]][pkt_frame].lost) begin
              if (rx_bytes.size() >= bytes)
                $fatal(1, "lost copy of packet %0d delivered whole", pkt_seq);
              bytes = rx_bytes.size();
            end
            s = pkt_seq;
            c = pkt_count;
            if (s != frames[pkt_port[0]][pkt_frame].seq || c != frames[pkt_port[0]][pkt_frame].count)
              $fatal(
                  1,
                  "packet %0d+%0d out, its frame carried %0d+%0d",
                  s,
                  c,
                  frames[pkt_port[0]][pkt_frame].seq,
                  frames[pkt_port[0]][pkt_frame].count
              );
            frames[pkt_port[0]].delete(pkt_frame);
            if (rx_bytes.size() != bytes)
              $fatal(1, "%0d message bytes, expected %0d", rx_bytes.size(), bytes);
            if (skip >= c) $fatal(1, "skip %0d of %0d messages delivers nothing", skip, c);
            skipped_msgs += skip;
            for (int m = skip; m < c; m++) begin
              bit whole;
              whole = ((m + 1) * MSG_LEN <= rx_bytes.size());
              for (int k = 0; k < MSG_LEN && m * MSG_LEN + k < rx_bytes.size(); k++)
              if (rx_bytes[m*MSG_LEN+k] != msg_byte(s + m, k))
                $fatal(1, "message %0d byte %0d corrupted", s + m, k);
              if (good && cut_short.exists(s + m))
                $fatal(1, "message %0d delivered after its first copy was cut short", s + m);
              if (good && !whole) begin
                // a message cut short still takes its place in the order
                if (s + m != expected_next && !(s + m > expected_next && gap_covers(
                        expected_next, s + m
                    )))
                  $fatal(
                      1, "message %0d cut short, expected %0d at %0d", s + m, expected_next, cyc
                  );
                if (good_seen.exists(s + m) || (in_gap.exists(s + m) && !lost_range))
                  $fatal(1, "message %0d cut short after its delivery or gap", s + m);
                cut_short[s+m] = 1;
                expected_next  = s + m + 1;
              end else if (!good) begin
                bad_seen[s+m] = 1;
                bad_delivered++;
              end else begin
                if (s + m != expected_next && !(s + m > expected_next && gap_covers(
                        expected_next, s + m
                    )))
                  $fatal(
                      1,
                      "message %0d delivered, expected %0d (packet %0d+%0d skip %0d) at %0d",
                      s + m,
                      expected_next,
                      s,
                      c,
                      skip,
                      cyc
                  );
                if (good_seen.exists(s + m) || (in_gap.exists(s + m) && !lost_range))
                  $fatal(1, "message %0d delivered twice or after its gap", s + m);
                good_seen[s+m] = 1;
                expected_next  = s + m + 1;
                delivered++;
              end
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (ad_valid_feed1 != ad_valid || dup_feed1 != dup || ovf_feed1 != ovf ||
          next_seq_feed1 != next_seq_out || stale_feed1 != stale || stale_gen_feed1 != stale_gen ||
          dead_feed1 != dead || gap_feed1 != gap || gap_first_feed1 != gap_first ||
          gap_last_feed1 != gap_last || ev_valid_feed1 != ev_valid)
        $fatal(1, "feed 1 arbiter diverged at %0d", cyc);
      if (ad_valid && (ad_feed1[AD_PORT_LSB+:PORT_W] != ad[AD_PORT_LSB+:PORT_W] + 3'd2 ||
                       {ad_feed1[AD_W-1:AD_PORT_LSB+PORT_W], ad_feed1[AD_PORT_LSB-1:0]} !=
                       {ad[AD_W-1:AD_PORT_LSB+PORT_W], ad[AD_PORT_LSB-1:0]}))
        $fatal(1, "feed 1 beat differs beyond its port at %0d", cyc);
      if (ev_valid && (!ev_feed1[EV_AUX_LSB+32] || ev[EV_AUX_LSB+32] ||
                       (ev_feed1 ^ ev) != (EV_W'(1) << (EV_AUX_LSB + 32))))
        $fatal(1, "feed 1 event differs beyond its feed at %0d", cyc);
    end
  end

  // A valid beat must hold until it is taken.
  logic [AD_W-1:0] held_ad;
  logic held_valid = 0;
  always @(posedge clk) begin
    if (rst_n && held_valid && (!ad_valid || ad != held_ad))
      $fatal(1, "AD beat changed while stalled at %0d", cyc);
    held_valid <= ad_valid && !ad_ready;
    held_ad <= ad;
  end

  // The decoder stalls in bursts, but never while a packet passes the
  // bypass. stall_percent is the chance per cycle that a stall of 1 to
  // stall_max cycles begins.
  int stall_percent = 0;
  int stall_max = 1;
  int stall_left = 0;

  task automatic set_traffic(input int gaps, input int stalls, input int stall_length);
    gap_percent   = gaps;
    stall_percent = stalls;
    stall_max     = stall_length;
  endtask
  always @(negedge clk) begin
    if (dut.ab_out_state_q == 2'd1) begin
      ad_ready = 1'b1;
    end else if (stall_left > 0) begin
      ad_ready = 1'b0;
      stall_left--;
    end else if ($urandom_range(99) < stall_percent) begin
      ad_ready   = 1'b0;
      stall_left = $urandom_range(stall_max - 1);
    end else begin
      ad_ready = 1'b1;
    end
  end

  initial begin
    repeat (3000000) @(posedge clk);
    $fatal(1, "watchdog expired at message %0d", expected_next);
  end

  // --------------------------------------------------------------------------
  // Event monitor
  // --------------------------------------------------------------------------
  // Every gap_o pulse is one reported range. Its record follows in order,
  // and the next record is its stale record with the same cause and the
  // cause's generation, also when the feed was stale before.
  typedef struct {
    int kind;
    int reason;
    int first;
    int last;
    int count;
    int line;
    int cyc;
  } ev_rec_t;

  ev_rec_t ev_log[$];
  int range_first[$];
  int range_last[$];
  int gen_ref = 0;
  int gen_rec = 0;
  int stale_pending = -1;
  int stale_reason;
  int gap_pulses = 0;
  int gap_cyc[$];
  // The range of a lost copy is reported when its verdict arrives, while
  // its messages may still be read from its buffer.
  bit lost_range = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      gen_ref = 0;
      gen_rec = 0;
      stale_pending = -1;
      range_first = {};
      range_last = {};
    end else begin
      if (gap) begin
        gen_ref++;
        gap_pulses++;
        gap_cyc.push_back(cyc);
        range_first.push_back(gap_first);
        range_last.push_back(gap_last);
        if (!stale) $fatal(1, "cause without stale at %0d", cyc);
      end
      if (stale_gen != GEN_W'(gen_ref))
        $fatal(1, "generation %0d, expected %0d at %0d", stale_gen, GEN_W'(gen_ref), cyc);
      if (ev_valid) begin
        ev_rec_t r;
        r.kind   = ev[EV_TYPE_LSB+:4];
        r.reason = ev[EV_REASON_LSB+:4];
        r.first  = ev[EV_SEQ_LSB+:SEQ_W];
        r.last   = ev[EV_AUX_LSB+:32];
        r.count  = ev[EV_COUNT_LSB+:16];
        r.line   = ev[EV_AUX_LSB+33];
        r.cyc    = cyc;
        ev_log.push_back(r);
        if ($test$plusargs("trace"))
          $display(
              "%0d EV kind %0d reason %0d first %0d last %0d count %0d line %0d",
              cyc,
              r.kind,
              r.reason,
              r.first,
              r.last,
              r.count,
              r.line
          );
        if (ev[EV_STRAT_LSB+:4] != 0 || ev[EV_SOF_LSB+:32] != 0 || ev[EV_AUX_LSB+32] != 1'b0)
          $fatal(1, "event fields out of place at %0d", cyc);
        if (stale_pending >= 0 && r.kind != EV_STALE)
          $fatal(1, "stale record missing after its gap at %0d", cyc);
        if (r.kind == EV_GAP) begin
          if (range_first.size() == 0) $fatal(1, "gap record without a reported range at %0d", cyc);
          if (r.first != range_first[0] || r.last != range_last[0])
            $fatal(
                1,
                "gap record %0d..%0d, GAP_FIRST/LAST %0d..%0d",
                r.first,
                r.last,
                range_first[0],
                range_last[0]
            );
          void'(range_first.pop_front());
          void'(range_last.pop_front());
          gen_rec++;
          // the generation goes in the stale record only
          if (r.count != 0) $fatal(1, "gap record count %0d, expected 0", r.count);
          if (r.reason < GC_PASSED || r.reason > GC_BAD) $fatal(1, "gap cause %0d", r.reason);
          if (r.last < r.first || r.last - r.first > 100000)
            $fatal(1, "gap range %0d..%0d", r.first, r.last);
          for (int m = r.first; m <= r.last; m++) begin
            if (r.reason == GC_BAD) begin
              in_bad[m] = 1;
            end else begin
              if (good_seen.exists(m) && !(lost_range && r.reason == GC_FULL))
                $fatal(1, "gap reports delivered message %0d", m);
              in_gap[m] = 1;
            end
          end
          stale_pending = gen_rec & 8'hFF;
          stale_reason  = r.reason;
        end else if (r.kind == EV_STALE) begin
          if (stale_pending < 0 || r.count != stale_pending || r.reason != stale_reason)
            $fatal(1, "unexpected stale record at %0d", cyc);
          stale_pending = -1;
        end else if (r.kind == EV_DEAD) begin
          if (r.reason != GC_BEHIND) $fatal(1, "dead record reason %0d", r.reason);
        end else begin
          $fatal(1, "event kind %0d", r.kind);
        end
      end
    end
  end

  int base = 0;

  // first message of the case under way
  int case_from;

  // Every message below committed H was delivered from a good frame or
  // reported in a gap, and every message of a bad frame was reported bad.
  task automatic check_settled(input int first, input int last_excl);
    if (next_seq_out != last_excl)
      $fatal(1, "committed H %0d, expected %0d", next_seq_out, last_excl);
    for (int m = first; m < last_excl; m++)
      if (!good_seen.exists(m) && !in_gap.exists(m) && !cut_short.exists(m))
        $fatal(1, "message %0d below H neither delivered, cut short nor reported", m);
    foreach (bad_seen[m]) if (!in_bad.exists(m)) $fatal(1, "bad message %0d not reported", m);
    if (range_first.size() != 0 || stale_pending >= 0)
      $fatal(1, "reported range without its records");
  endtask

  // Every message of the case is settled, and the next case starts at next.
  task automatic case_end(input int next);
    base = next;
    check_settled(case_from, base);
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  // Splits messages [first, first + total) into packets of 1 to max_count.
  task automatic packetize(ref pkt_t q[$], input int first, input int total, input int max_count);
    int s = first;
    while (s < first + total) begin
      pkt_t pk;
      pk.seq   = s;
      pk.count = $urandom_range(1, max_count);
      if (s + pk.count > first + total) pk.count = first + total - s;
      pk.delay = $urandom_range(0, 3);
      pk.bad   = 0;
      q.push_back(pk);
      s += pk.count;
    end
  endtask

  // Runs both lines, then waits for the backlog to drain towards target.
  task automatic run_plan(input int target);
    fork
      drive_line(0);
      drive_line(1);
    join
    for (int i = 0; i < 20000 && expected_next < target; i++) @(posedge clk);
    repeat (200) @(posedge clk);
  endtask

  // Same packets on both lines, one line late by offset cycles, each packet
  // lost on at most one line with probability loss percent.
  task automatic scenario_ab(input int total, input int late_line, input int offset,
                             input int loss);
    pkt_t q[$];
    case_from = expected_next;
    packetize(q, base, total, 4);
    plan[0] = {};
    plan[1] = {};
    foreach (q[i]) begin
      pkt_t a;
      pkt_t b;
      int   lost;
      a = q[i];
      b = q[i];
      lost = ($urandom_range(99) < loss) ? $urandom_range(1) : 2;
      if (lost != 0) plan[0].push_back(a);
      if (lost != 1) plan[1].push_back(b);
    end
    if (plan[late_line].size() > 0) plan[late_line][0].delay += offset;
    // runts stop short of the count field
    add_junk(plan[0], hdr_len == 16 ? 9 : (hdr_len == 12 ? 10 : 5), base);
    add_junk(plan[1], hdr_len == 16 ? 9 : (hdr_len == 12 ? 10 : 5), base);
    run_plan(base + total);
    base += total;
    if (expected_next != base) begin
      $display("out %0d cur %0d order %b/%0d want %b rd %0d %0d rdv %b", dut.ab_out_state_q,
               dut.ab_cur_line_q, dut.ab_order_valid, dut.ab_order_line, dut.ab_rd_want,
               dut.g_line[0].u_line.rd_state_q, dut.g_line[1].u_line.rd_state_q, dut.ab_rd_valid);
      $display("adv %b rdy %b send %b eof %b busy %b H %0d", ad_valid, ad_ready, dut.ab_send,
               dut.ab_src_beat[BT_EOF], dut.ab_dec_busy_q, dut.ab_next_q);
      $display("hd %b seq %0d %0d ahead %b hold %b dup %b drop %b known %b dead %b vs %0d %0d",
               dut.ab_hd_valid, dut.ab_hd_seq[31:0], dut.ab_hd_seq[63:32], dut.ab_ahead,
               dut.ab_hold, dut.ab_dup, dut.ab_drop, dut.ab_hd_known, dead,
               dut.g_line[0].u_line.vs_state_q, dut.g_line[1].u_line.vs_state_q);
      $fatal(1, "delivered up to %0d, expected %0d", expected_next, base);
    end
    check_settled(case_from, base);
  endtask

  // Runts and empty packets, which must deliver nothing. An empty packet has
  // a good verdict, so its sequence number stays near H: a good frame's
  // header is genuine, and a far one would move its line's position.
  task automatic add_junk(ref pkt_t q[$], input int runt_max, input int near);
    for (int i = 0; i < q.size(); i++) begin
      if ($urandom_range(19) == 0) begin
        pkt_t pk;
        pk.seq   = near + $urandom_range(40) - 20;
        pk.count = $urandom_range(1) ? 0 : -$urandom_range(1, runt_max);
        pk.delay = $urandom_range(0, 3);
        pk.bad   = 0;
        q.insert(i, pk);
        i++;
      end
    end
  endtask

  // Different packet boundaries on the two lines.
  task automatic scenario_overlap(input int total);
    case_from = expected_next;
    packetize(plan[0], base, total, 5);
    packetize(plan[1], base, total, 3);
    run_plan(base + total);
    base += total;
    if (expected_next != base) $fatal(1, "delivered up to %0d, expected %0d", expected_next, base);
    check_settled(case_from, base);
  endtask

  // --------------------------------------------------------------------------
  // Scheduled packets
  // --------------------------------------------------------------------------
  // Packets placed at fixed cycles on each line, with their verdicts. A beat
  // marked check must leave one cycle after it arrives.
  typedef struct {
    logic valid;
    logic [BT_W-1:0] beat;
    bit check;
    bit message;
  } slot_t;

  typedef struct {
    logic [7:0] tag;
    bit good;
  } slot_vd_t;

  typedef struct {
    bit good;
    int seq;
    int count;
    int bytes;
    bit lost;
  } slot_frame_t;

  slot_t line_slots[2][int];
  slot_vd_t line_vds[2][int];
  slot_frame_t slot_frames[2][int];

  // cycle of the beat that completes the header fields of the last packet
  // placed
  int placed_header_done;

  function automatic int header_fields_end();
    if (layout == 0) return 9;
    if (layout == 2) return 10;
    return 5;
  endfunction

  // A length of 0 or more cuts the packet to that many bytes.
  task automatic place_packet(input int ln, input int start, input int seq, input int count,
                              input bit check, output int finish, input bit good = 1,
                              input int vd_delay = 3, input int length = -1, input bit lost = 0);
    byte unsigned p[$];
    int n;
    int words;
    int t = start;
    int fields_end;
    slot_vd_t v;
    slot_frame_t fr;
    make_packet(p, seq, count, length);
    n = p.size();
    words = (n + 2 + 3) / 4;
    fields_end = header_fields_end();
    for (int w = 0; w < words; w++) begin
      slot_t sl;
      if (w > 0) while ($urandom_range(99) < gap_percent) t++;
      sl.valid   = 1'b1;
      sl.message = carries_message(w, n);
      sl.check   = check && sl.message;
      sl.beat    = '0;
      for (int l = 0; l < 4; l++) begin
        int o = 4 * w + l - 2;
        if (o >= 0 && o < n) begin
          sl.beat[8*l+:8] = p[o];
          sl.beat[BT_BE_LSB+l] = 1'b1;
        end
        if (o == fields_end) placed_header_done = t;
      end
      sl.beat[BT_SOF] = (w == 0);
      sl.beat[BT_EOF] = (w == words - 1);
      sl.beat[BT_TAG_LSB+:8] = line_tag[ln];
      if (line_slots[ln].exists(t)) $fatal(1, "placed packets overlap on line %0d", ln);
      line_slots[ln][t] = sl;
      if (w == 0) begin
        fr.good = good;
        fr.seq = seq;
        fr.count = count;
        fr.bytes = (n > hdr_len) ? n - hdr_len : 0;
        fr.lost = lost;
        slot_frames[ln][t] = fr;
      end
      t++;
    end
    v.tag = line_tag[ln];
    v.good = good;
    line_vds[ln][t-1+vd_delay] = v;
    line_tag[ln] += 8'd2;
    finish = t;
  endtask

  // Marks the message beats of a placed packet as first arrival beats.
  task automatic mark_first_arrival(input int ln, input int start, input int finish);
    for (int t = start; t < finish; t++)
      if (line_slots[ln].exists(t) && line_slots[ln][t].message) line_slots[ln][t].check = 1'b1;
  endtask

  // Plays the placed packets from cycle -4 to last and clears them.
  task automatic play_slots(input int last);
    for (int t = -4; t <= last; t++) begin
      @(negedge clk);
      for (int ln = 0; ln < 2; ln++) begin
        if (line_vds[ln].exists(t)) post_verdict(ln, line_vds[ln][t].tag, line_vds[ln][t].good, 0);
        if (line_slots[ln].exists(t)) begin
          if (line_slots[ln][t].beat[BT_SOF]) begin
            line_tag[ln] = line_slots[ln][t].beat[BT_TAG_LSB+:8];
            start_frame(ln, slot_frames[ln][t].good, slot_frames[ln][t].seq,
                        slot_frames[ln][t].count, slot_frames[ln][t].bytes,
                        slot_frames[ln][t].lost);
          end
          ln_valid[ln] = 1'b1;
          ln_beat[ln*BT_W+:BT_W] = line_slots[ln][t].beat;
          if (line_slots[ln][t].check) exp_cyc.push_back(cyc + 1);
        end else begin
          ln_valid[ln] = 1'b0;
        end
      end
    end
    @(negedge clk) ln_valid = 2'b00;
    // tags continue after the last placed packet
    for (int ln = 0; ln < 2; ln++) begin
      if (line_slots[ln].size() > 0) line_tag[ln] += 8'd2;
    end
    line_slots[0].delete();
    line_slots[1].delete();
    line_vds[0].delete();
    line_vds[1].delete();
    slot_frames[0].delete();
    slot_frames[1].delete();
  endtask

  // Both lines carry the same packets. The copy on the lagging line starts
  // a skew after the leading copy, drawn from skew_min to skew_max cycles,
  // plus one whole packet (its beats and the spacing) when whole is set, so
  // that it meets the leading line's next packet. A skew_max of -1 draws
  // the skew from skew_min to one whole packet. The copy whose header fields
  // complete first, line A on a tie, is the first arrival, and each of its
  // message beats must leave in the next cycle. lead 0 or 1 names the
  // leading line, 2 draws it per packet and 3 swaps it every packet. Line A
  // loses its copies of misses packets from packet miss_at on.
  localparam int SPACING = 10;

  task automatic scenario_skew(input int packets, input int lead, input int skew_min,
                               input int skew_max, input bit whole = 1'b0, input int miss_at = -1,
                               input int misses = 1);
    int free_at  [2];
    int s = base;
    int t = 0;
    int last = 0;
    case_from  = expected_next;
    free_at[0] = 0;
    free_at[1] = 0;
    for (int i = 0; i < packets; i++) begin
      int count;
      int first;
      int beats;
      int skew;
      int start[2];
      int finish[2];
      int done[2];
      bit present[2];
      int winner;
      count = $urandom_range(1, 4);
      first = (lead < 2) ? lead : ((lead == 2) ? $urandom_range(1) : i % 2);
      beats = (hdr_len + count * MSG_LEN + 2 + 3) / 4;
      if (skew_max < 0) skew = skew_min + $urandom_range(0, beats + SPACING - skew_min);
      else skew = skew_min + $urandom_range(0, skew_max - skew_min) + (whole ? beats + SPACING : 0);
      if (skew < 0) skew = 0;
      present[0] = (miss_at < 0) || (i < miss_at) || (i >= miss_at + misses);
      present[1] = 1'b1;
      start[first] = (t > free_at[first]) ? t : free_at[first];
      start[1-first] = start[first] + skew;
      if (start[1-first] < free_at[1-first]) start[1-first] = free_at[1-first];
      done[0]   = 1 << 30;
      done[1]   = 1 << 30;
      finish[0] = start[0];
      finish[1] = start[1];
      for (int ln = 0; ln < 2; ln++) begin
        if (present[ln]) begin
          place_packet(ln, start[ln], s, count, 1'b0, finish[ln]);
          done[ln] = placed_header_done;
          free_at[ln] = finish[ln] + 3;
        end
      end
      winner = (done[1] < done[0]) ? 1 : 0;
      mark_first_arrival(winner, start[winner], finish[winner]);
      t = finish[winner] + SPACING;
      for (int ln = 0; ln < 2; ln++) if (finish[ln] > last) last = finish[ln];
      s += count;
    end

    set_traffic(gap_percent, 0, 1);
    check_latency = 1;
    play_slots(last + 8);
    repeat (20) @(posedge clk);
    check_latency = 0;
    base = s;
    if (expected_next != base || exp_cyc.size() != 0)
      $fatal(
          1,
          "first-arrival phase delivered up to %0d of %0d, %0d beats missing",
          expected_next,
          base,
          exp_cyc.size()
      );
    check_settled(case_from, base);
  endtask

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------
  localparam int SPACE = 14;

  // Places one packet on a line at time t and moves t past it.
  task automatic put(input int ln, inout int t, input int seq, input int count, input bit good = 1,
                     input int vd_delay = 3);
    int finish;
    place_packet(ln, t, seq, count, 1'b0, finish, good, vd_delay);
    t = finish + SPACE;
  endtask

  task automatic drain();
    int last_count;
    last_count = -1;
    while (last_count != packets_out) begin
      last_count = packets_out;
      repeat (300) @(posedge clk);
    end
  endtask

  // A CLEAR naming the current generation of a stale feed clears stale in
  // the next cycle unless a cause arrives with it.
  task automatic host_clear(input logic [31:0] value);
    bit clears;
    @(negedge clk);
    clears = value[8] && stale && value[7:0] == stale_gen;
    clear_valid = 1'b1;
    clear = value;
    @(negedge clk);
    if (clears && stale && !gap) $fatal(1, "stale still set the cycle after its CLEAR at %0d", cyc);
    clear_valid = 1'b0;
    clear = '0;
    repeat (2) @(negedge clk);
  endtask

  task automatic expect_event(input int idx, input int kind, input int reason, input int first,
                              input int last, input int count);
    if (ev_log.size() <= idx) $fatal(1, "event %0d missing (%0d logged)", idx, ev_log.size());
    if (ev_log[idx].kind != kind || ev_log[idx].reason != reason ||
        (first >= 0 && ev_log[idx].first != first) || (last >= 0 && ev_log[idx].last != last) ||
        (count >= 0 && ev_log[idx].count != count))
      $fatal(
          1,
          "event %0d is kind %0d reason %0d %0d..%0d count %0d, expected %0d %0d %0d..%0d %0d",
          idx,
          ev_log[idx].kind,
          ev_log[idx].reason,
          ev_log[idx].first,
          ev_log[idx].last,
          ev_log[idx].count,
          kind,
          reason,
          first,
          last,
          count
      );
  endtask

  // Clears stale with the current generation so a case starts clean.
  task automatic clean_start();
    if (stale) host_clear(32'h100 | stale_gen);
    if (stale) $fatal(1, "CLEAR with the current generation left the feed stale");
    ev_log = {};
    case_from = expected_next;
  endtask

  task automatic play_and_drain(input int last);
    play_slots(last);
    drain();
  endtask

  // Line A's first packet after reset waits past a hole and is then the
  // first read of its buffer, which no seek has set up.
  task automatic case_held_first_read();
    int ta = 0;
    int tb = 4;
    int s = base;
    int replays_before;
    case_from = expected_next;
    replays_before = replays;
    put(0, ta, s + 2, 2);
    put(1, tb, s, 2);
    put(1, tb, s + 2, 2);
    play_and_drain(ta > tb ? ta : tb);
    case_end(s + 4);
    if (replays == replays_before) $fatal(1, "held packet was not read from its buffer");
    // B's first packet is bypassed before its verdict, A's is read after it
    if (!settled_of.exists(s) || settled_of[s] || buffered_of[s])
      $fatal(1, "packet %0d on the bypass before its verdict was settled or buffered", s);
    if (!settled_of.exists(s + 2) || !settled_of[s+2] || !buffered_of[s+2])
      $fatal(1, "held packet %0d read from its buffer was not settled", s + 2);
  endtask

  // The decoder stalls under two packets of line A. The first is queued
  // instead of bypassed and granted at once, and the second is decided behind
  // it while its frame still arrives. Both verdicts come good during the
  // stall, so the first packet's flag rises and the second is read settled.
  task automatic case_queued_verdict();
    int ta = 0;
    int s = base;
    clean_start();
    force ad_ready = 1'b0;
    put(0, ta, s, 12);
    put(0, ta, s + 12, 12);
    play_slots(ta + 40);
    release ad_ready;
    drain();
    case_end(s + 24);
    if (!settled_of.exists(s) || settled_of[s] || !buffered_of[s] || !rose_in.exists(s))
      $fatal(1, "stalled packet %0d: settled %b buffered %b rose %b", s, settled_of[s],
             buffered_of[s], rose_in.exists(s));
    if (!settled_of.exists(s + 12) || !settled_of[s+12] || !buffered_of[s+12])
      $fatal(1, "packet %0d decided before its verdict and read after it was not settled", s + 12);
  endtask

  // Line A loses packet 2, line B supplies it, line A later sends it again.
  task automatic case_b_fills_gap();
    int ta = 0;
    int tb = 5;
    int s = base;
    int dups_before;
    clean_start();
    dups_before = dups;
    for (int i = 0; i < 6; i++) begin
      if (i != 2) put(0, ta, s + 2 * i, 2);
      put(1, tb, s + 2 * i, 2);
      if (i == 4) put(0, ta, s + 4, 2);
    end
    play_and_drain(ta > tb ? ta : tb);
    case_end(s + 12);
    if (ev_log.size() != 0 || stale) $fatal(1, "gap reported for a hole that line B filled");
    if (dups - dups_before != 6) $fatal(1, "%0d duplicates, expected 6", dups - dups_before);
  endtask

  // Packet 2 is lost on both lines. Line B passes the hole, so H moves to
  // packet 3. CLEAR with an old generation is ignored.
  task automatic case_lost_on_both();
    int ta = 0;
    int tb = 4;
    int s = base;
    int g;
    clean_start();
    g = stale_gen;
    for (int i = 0; i < 5; i++) begin
      if (i != 2) begin
        put(0, ta, s + 3 * i, 3);
        put(1, tb, s + 3 * i, 3);
      end
    end
    play_and_drain(ta > tb ? ta : tb);
    expect_event(0, EV_GAP, GC_PASSED, s + 6, s + 8, 0);
    expect_event(1, EV_STALE, GC_PASSED, -1, -1, (g + 1) & 255);
    if (ev_log.size() != 2 || !stale || stale_gen != GEN_W'(g + 1) || gap_first != s + 6 ||
        gap_last != s + 8)
      $fatal(
          1,
          "lost packet: stale %b generation %0d range %0d..%0d",
          stale,
          stale_gen,
          gap_first,
          gap_last
      );
    host_clear(32'h100 | ((g) & 255));
    if (!stale) $fatal(1, "CLEAR with an old generation cleared stale");

    // a second cause while stale writes its gap and stale records, and the
    // generation it replaced no longer clears
    ev_log = {};
    s = s + 15;
    ta = 0;
    tb = 4;
    put(0, ta, s, 2);
    put(1, tb, s, 2);
    put(0, ta, s + 4, 2);
    put(1, tb, s + 4, 2);
    play_and_drain(ta > tb ? ta : tb);
    expect_event(0, EV_GAP, GC_PASSED, s + 2, s + 3, 0);
    expect_event(1, EV_STALE, GC_PASSED, -1, -1, (g + 2) & 255);
    if (ev_log.size() != 2) $fatal(1, "second cause: %0d events, expected 2", ev_log.size());
    host_clear(32'h100 | ((g + 1) & 255));
    if (!stale) $fatal(1, "CLEAR naming the generation before the last cause cleared stale");
    host_clear(32'h100 | ((g + 2) & 255));
    if (stale) $fatal(1, "CLEAR with the current generation left the feed stale");
    case_end(s + 6);
  endtask

  // Three stale causes with no CLEAR between them: line A's bad copies of
  // two decoded packets, which line B repairs, and a hole that the timer
  // closes. Each cause writes its gap record and in the next cycle its stale
  // record with the generation after the previous one.
  task automatic case_stale_causes();
    int ta = 0;
    int tb = 4;
    int s = base;
    int g;
    clean_start();
    g = stale_gen;
    hole_timeout = 300;
    for (int i = 0; i < 3; i++) begin
      put(0, ta, s + 3 * i, 3, i == 0);
      put(1, tb, s + 3 * i, 3);
    end
    put(0, ta, s + 12, 3);
    play_and_drain(ta + 10);
    hole_timeout = 0;
    expect_event(0, EV_GAP, GC_BAD, s + 3, s + 5, 0);
    expect_event(1, EV_STALE, GC_BAD, -1, -1, (g + 1) & 255);
    expect_event(2, EV_GAP, GC_BAD, s + 6, s + 8, 0);
    expect_event(3, EV_STALE, GC_BAD, -1, -1, (g + 2) & 255);
    expect_event(4, EV_GAP, GC_TIMEOUT, s + 9, s + 11, 0);
    expect_event(5, EV_STALE, GC_TIMEOUT, -1, -1, (g + 3) & 255);
    for (int i = 0; i < 6; i += 2)
      if (ev_log[i+1].cyc != ev_log[i].cyc + 1)
        $fatal(1, "stale record of cause %0d not in the cycle after its gap record", i / 2);
    if (ev_log.size() != 6 || !stale || stale_gen != GEN_W'(g + 3))
      $fatal(
          1, "three causes: %0d events, stale %b, generation %0d", ev_log.size(), stale, stale_gen
      );
    host_clear(32'h100 | ((g + 3) & 255));
    if (stale) $fatal(1, "CLEAR with the newest stale record's generation left stale set");
    case_end(s + 15);
  endtask

  // Line B stays silent. Line A holds a packet past a hole that the timer
  // closes after HOLE_TIMEOUT cycles. B's late copy is then a duplicate.
  task automatic case_hole_timeout();
    int ta = 0;
    int tb = 0;
    int s = base;
    int tag_held;
    clean_start();
    hole_timeout = 300;
    put(0, ta, s, 2);
    put(1, tb, s, 2);
    put(0, ta, s + 2, 2);
    put(1, tb, s + 2, 2);
    tag_held = line_tag[0];
    put(0, ta, s + 6, 2);
    play_and_drain(ta + 10);
    expect_event(0, EV_GAP, GC_TIMEOUT, s + 4, s + 5, -1);
    if (gap_cyc.size() == 0 || gap_cyc[$] < vd_cyc[0][tag_held] + 300 ||
        gap_cyc[$] > vd_cyc[0][tag_held] + 304)
      $fatal(
          1,
          "timeout gap at %0d, verdict of the held packet at %0d",
          gap_cyc[$],
          vd_cyc[0][tag_held]
      );

    // B's copy of the lost packet comes after the gap
    ta = 0;
    tb = 0;
    put(1, tb, s + 4, 2);
    put(1, tb, s + 6, 2);
    play_and_drain(tb);
    hole_timeout = 0;
    case_end(s + 8);
    if (good_seen.exists(s + 4)) $fatal(1, "message of a reported gap delivered");
  endtask

  // Line A fills its buffer with packets past a hole, which is then a gap.
  task automatic case_buffer_full();
    int ta = 0;
    int tb = 0;
    int s = base;
    clean_start();
    put(0, ta, s, 1);
    put(1, tb, s, 1);
    for (int i = 2; i < 34; i++) put(0, ta, s + i, 1);
    play_and_drain(ta + 10);
    expect_event(0, EV_GAP, GC_FULL, s + 1, s + 1, -1);

    // B catches up with copies of what A sent
    tb = 0;
    put(1, tb, s + 1, 33);
    play_and_drain(tb);
    case_end(s + 34);
  endtask

  // One line goes silent until it is 4,096 messages behind and dead. A hole
  // is then a gap at once, its packets are dropped, and CLEAR returns it.
  task automatic case_dead_line(input int late);
    int live = 1 - late;
    int tl = 0;
    int td = 0;
    int s = base;
    int dups_before;
    int out_before;
    clean_start();
    put(live, tl, s, 4);
    put(late, td, s, 4);
    play_and_drain(tl);
    // the late line's position is now s + 4
    tl = 0;
    for (int i = 0; i < 257; i++) put(live, tl, s + 4 + 16 * i, 16);
    play_and_drain(tl);
    if (dead != 2'(1 << late)) $fatal(1, "dead lines %b, expected line %0d only", dead, late);
    expect_event(0, EV_DEAD, GC_BEHIND, s + 4 + 4096, -1, -1);
    if (ev_log[0].line != late) $fatal(1, "dead record for line %0d", ev_log[0].line);
    s  = s + 4 + 16 * 257;

    // hole with the other line dead: gap at once on the verdict
    tl = 0;
    put(live, tl, s + 2, 2);
    play_and_drain(tl);
    expect_event(1, EV_GAP, GC_DEAD, s, s + 1, -1);
    expect_event(2, EV_STALE, GC_DEAD, -1, -1, -1);

    // packets of the dead line are dropped
    dups_before = dups;
    out_before = packets_out;
    td = 0;
    put(late, td, s + 4, 2);
    play_and_drain(td);
    if (dups != dups_before || packets_out != out_before || next_seq_out != s + 4)
      $fatal(1, "dead line's packet was taken");

    // CLEAR bit 16 or 17 returns the line at committed H
    host_clear(32'h1_0000 << late);
    if (dead != 2'b00) $fatal(1, "line %0d still dead after CLEAR", late);
    tl = 0;
    td = 3;
    for (int i = 0; i < 4; i++) begin
      put(live, tl, s + 4 + 2 * i, 2);
      put(late, td, s + 4 + 2 * i, 2);
    end
    play_and_drain(tl > td ? tl : td);
    if (ev_log.size() != 3 || dead != 2'b00) $fatal(1, "events after the line returned");
    case_end(s + 12);
  endtask

  // Line A's copy of packet 1 is decoded and fails. H goes back, the range
  // is reported bad, and line B's copy repairs it.
  task automatic case_bad_after_decode();
    int ta = 0;
    int tb = 4;
    int s = base;
    int bad_before;
    clean_start();
    bad_before = bad_delivered;
    for (int i = 0; i < 4; i++) begin
      put(0, ta, s + 3 * i, 3, i != 1);
      put(1, tb, s + 3 * i, 3);
    end
    play_and_drain(ta > tb ? ta : tb);
    expect_event(0, EV_GAP, GC_BAD, s + 3, s + 5, -1);
    expect_event(1, EV_STALE, GC_BAD, -1, -1, -1);
    if (ev_log.size() != 2 || bad_delivered - bad_before != 3)
      $fatal(
          1,
          "bad decode: %0d events, %0d bad messages decoded",
          ev_log.size(),
          bad_delivered - bad_before
      );
    case_end(s + 12);
  endtask

  // Line A's copy is bad and decoded first, and line B's good copy starts
  // lag cycles later. With a lag of 0 both header fields complete in one
  // cycle and line A wins. B's message bytes arrive while A's copy is
  // decoding or waiting for its verdict, so B's copy is read from its buffer
  // after the rollback. Its beats leave no earlier than the cycle after A's
  // verdict and no later than a few cycles after it.
  task automatic case_bad_copy_ahead(input int count, input int lag);
    int s = base;
    int finish_a;
    int finish_b;
    int first_msg_b;
    int replays_before;
    int lives_before;
    int bad_before;
    clean_start();
    replays_before = replays;
    lives_before = lives;
    bad_before = bad_delivered;
    place_packet(0, 0, s, count, 1'b0, finish_a, 1'b0, 3);
    place_packet(1, lag, s, count, 1'b0, finish_b, 1'b1, 3);
    first_msg_b = lag + 4;
    behind_worst = -1;
    behind_first = -1;
    behind_measure = 1;
    play_slots(finish_b + 4);
    // a long copy read from the buffer outlasts one drain window
    for (int i = 0; i < 4000 && expected_next < s + count; i++) @(posedge clk);
    drain();
    behind_measure = 0;
    expect_event(0, EV_GAP, GC_BAD, s, s + count - 1, -1);
    expect_event(1, EV_STALE, GC_BAD, -1, -1, -1);
    if (ev_log.size() != 2 || bad_delivered - bad_before != count)
      $fatal(
          1,
          "bad copy ahead: %0d events, %0d bad messages decoded",
          ev_log.size(),
          bad_delivered - bad_before
      );
    if (replays - replays_before != 1 || lives - lives_before != 1)
      $fatal(
          1,
          "bad copy ahead: %0d buffer reads and %0d bypasses, expected 1 and 1",
          replays - replays_before,
          lives - lives_before
      );
    // A's verdict reaches the arbiter 3 cycles after its last beat
    if (behind_first < finish_a + 3 - first_msg_b || behind_first > finish_a + 3 - first_msg_b + 4)
      $fatal(
          1,
          "bad copy ahead: B's first beat %0d cycles late, A ended at %0d, B began at %0d",
          behind_first,
          finish_a,
          lag
      );
    if (behind_worst > behind_case_worst) behind_case_worst = behind_worst;
    case_end(s + count);
  endtask

  // Both copies arrive in one cycle and line A's good copy is decoded. Line
  // B's bad copy waits for A's verdict. A B verdict in the same cycle as A's
  // drops B's copy as bad, and a B verdict one cycle later leaves it to be
  // dropped as a duplicate first.
  task automatic case_dup_verdict(input int later);
    int s = base;
    int finish_a;
    int finish_b;
    int dups_before;
    clean_start();
    dups_before = dups;
    place_packet(0, 0, s, 3, 1'b0, finish_a, 1'b1, 3);
    place_packet(1, 0, s, 3, 1'b0, finish_b, 1'b0, 3 + later);
    play_and_drain(finish_a + 8);
    if (ev_log.size() != 0) $fatal(1, "duplicate with a bad verdict caused a cause");
    if (dups - dups_before != later)
      $fatal(
          1,
          "B verdict %0d cycles after A's: %0d duplicates counted, expected %0d",
          later,
          dups - dups_before,
          later
      );
    case_end(s + 3);
  endtask

  // Line A loses packet 1 and holds packet 2, whose verdict is bad. It is
  // discarded, so no hole opens and the timer closes nothing.
  task automatic case_held_bad();
    int ta = 0;
    int tb = 150;
    int s = base;
    clean_start();
    hole_timeout = 20;
    put(0, ta, s, 2);
    put(0, ta, s + 4, 2, 1'b0);
    for (int i = 0; i < 3; i++) put(1, tb, s + 2 * i, 2);
    play_and_drain(tb);
    hole_timeout = 0;
    if (ev_log.size() != 0) $fatal(1, "held bad packet caused a gap");
    case_end(s + 6);
  endtask

  // A held packet whose verdict is late never causes a gap, even with a
  // short timer. The gap follows its good verdict.
  task automatic case_held_pending();
    int ta = 0;
    int tb = 0;
    int s = base;
    int tag_held;
    clean_start();
    hole_timeout = 5;
    put(0, ta, s, 2);
    put(1, tb, s, 2);
    tag_held = line_tag[0];
    put(0, ta, s + 4, 2, 1'b1, 300);
    play_and_drain(ta + 320);
    hole_timeout = 0;
    expect_event(0, EV_GAP, GC_TIMEOUT, s + 2, s + 3, -1);
    if (gap_cyc[$] < vd_cyc[0][tag_held] + 5)
      $fatal(
          1, "gap at %0d before the held packet's verdict at %0d", gap_cyc[$], vd_cyc[0][tag_held]
      );
    case_end(s + 6);
  endtask

  // Seeded random run: drops on each line, packets swapped on their line,
  // bad verdicts on both lines, stalls and a hole timer. The last packets
  // reach both lines so that H ends at the last message.
  task automatic case_random(input int total);
    pkt_t q[$];
    clean_start();
    hole_timeout = 400;
    packetize(q, base, total, 4);
    plan[0] = {};
    plan[1] = {};
    foreach (q[i]) begin
      for (int ln = 0; ln < 2; ln++) begin
        pkt_t pk;
        pk = q[i];
        pk.bad = (i < q.size() - 3) && ($urandom_range(99) < 6);
        if (i >= q.size() - 3 || $urandom_range(99) >= 12) plan[ln].push_back(pk);
      end
    end
    for (int ln = 0; ln < 2; ln++) begin
      for (int i = 0; i + 4 < plan[ln].size(); i++) begin
        if ($urandom_range(99) < 5) begin
          pkt_t t;
          t = plan[ln][i];
          plan[ln][i] = plan[ln][i+1];
          plan[ln][i+1] = t;
          i++;
        end
      end
    end
    plan[1][0].delay += $urandom_range(0, 60);
    // a line that holds packets behind a long hole may fill its buffer
    allow_overflow = 1;
    run_plan(base + total);
    drain();
    allow_overflow = 0;
    hole_timeout   = 0;
    case_end(base + total);
  endtask

  // Line A's copy of a 3-message packet is cut to length bytes after its
  // header fields, and line B's whole copy starts two cycles after A's last
  // beat. A's copy holds H and is decided in the beat after its fields. When
  // its last beat arrives in that cycle, as with 7 to 9 bytes of layout 1
  // and 7 to 10 of layout 3, it passes at once as a packet of one beat
  // holding the message bytes that arrived. H moves past all three
  // messages, the messages A lacks are never delivered, and B's copy is a
  // duplicate. A's next packet then passes with no added delay. With 6 bytes
  // of layout 1 the last beat is that of the fields, so the copy is read
  // from its buffer instead, with the same outcome. When A's verdict is bad,
  // H goes back, the range is reported bad and B's copy is decoded.
  task automatic case_cut_short(input int which, input int length, input bit good);
    int s = base;
    int finish_a;
    int finish_b;
    int finish_next;
    int lives_before;
    int dups_before;
    int replays_before;
    int bad_before;
    bit at_once;
    clean_start();
    set_layout(which);
    at_once = (length >= 7);
    lives_before = lives;
    dups_before = dups;
    replays_before = replays;
    bad_before = bad_delivered;
    place_packet(0, 0, s, 3, good && at_once, finish_a, good, 3, length);
    place_packet(1, finish_a + 2, s, 3, 1'b0, finish_b, 1'b1, 3);
    place_packet(0, finish_b + SPACE, s + 3, 2, good && at_once, finish_next, 1'b1, 3);
    check_latency = good && at_once;
    play_and_drain(finish_next + 8);
    check_latency = 0;
    if (exp_cyc.size() != 0) $fatal(1, "cut packet: %0d bypass beats missing", exp_cyc.size());
    if (good) begin
      if (ev_log.size() != 0 || stale) $fatal(1, "cut packet: gap or stale reported");
      if (dups - dups_before != 1)
        $fatal(1, "cut packet: %0d duplicates, expected line B's copy", dups - dups_before);
      if (lives - lives_before != (at_once ? 2 : 1) || replays - replays_before != (at_once ? 0 : 1))
        $fatal(
            1,
            "cut packet of %0d bytes: %0d bypasses and %0d buffer reads",
            length,
            lives - lives_before,
            replays - replays_before
        );
      for (int m = s + (length > hdr_len ? (length - hdr_len) / MSG_LEN : 0); m < s + 3; m++)
      if (!cut_short.exists(m)) $fatal(1, "cut packet: message %0d not passed over", m);
    end else begin
      expect_event(0, EV_GAP, GC_BAD, s, s + 2, -1);
      expect_event(1, EV_STALE, GC_BAD, -1, -1, -1);
      if (ev_log.size() != 2 || dups - dups_before != 0)
        $fatal(1, "bad cut packet: %0d events, %0d duplicates", ev_log.size(), dups - dups_before);
      for (int m = s; m < s + 3; m++)
      if (!good_seen.exists(m)) $fatal(1, "bad cut packet: line B's message %0d not delivered", m);
    end
    case_end(s + 5);
    set_layout(0);
  endtask

  // Line A's copy of a long packet passes live and line B's copy starts lag
  // cycles after it. Every message beat of A's copy leaves one cycle after
  // it arrives, nothing is reported, and A's next packet passes live too.
  // B's copy waits in its buffer for A's verdict and is then a duplicate,
  // unless it has outgrown the buffer by then and is lost.
  task automatic case_long_live(input int count, input int lag);
    int s = base;
    int finish_a;
    int finish_b;
    int finish_next;
    int lives_before;
    int dups_before;
    int replays_before;
    int overflows_before;
    bit b_lost;
    clean_start();
    lives_before = lives;
    dups_before = dups;
    replays_before = replays;
    overflows_before = overflows;
    // B's copy is decided a few cycles after A's last beat
    b_lost = (hdr_len + count * MSG_LEN) / 8 > EBUF_WORDS + (lag + 8) / 2;
    place_packet(0, 0, s, count, 1'b1, finish_a);
    place_packet(1, lag, s, count, 1'b0, finish_b);
    place_packet(0, finish_b + SPACE, s + count, 2, 1'b1, finish_next);
    allow_overflow = 1;
    check_latency  = 1;
    play_and_drain(finish_next + 8);
    check_latency  = 0;
    allow_overflow = 0;
    if (exp_cyc.size() != 0) $fatal(1, "long packet: %0d bypass beats missing", exp_cyc.size());
    if (ev_log.size() != 0 || stale) $fatal(1, "long packet: gap or stale reported");
    if (lives - lives_before != 2 || replays - replays_before != 0)
      $fatal(
          1,
          "long packet of %0d: %0d bypasses and %0d buffer reads",
          count,
          lives - lives_before,
          replays - replays_before
      );
    if (dups - dups_before != !b_lost || overflows - overflows_before != b_lost)
      $fatal(
          1,
          "long packet of %0d: B's copy gave %0d duplicates and %0d losses",
          count,
          dups - dups_before,
          overflows - overflows_before
      );
    case_end(s + count + 2);
  endtask

  // Line A loses a short packet and holds the long packet after it past the
  // hole, then sends a short one. Line B sends the short packet b_at cycles
  // after A's long copy starts, then its long copy when b_long is set. A's
  // long copy is read from its buffer while it still arrives when B comes
  // early. When B comes late, A's copy has outgrown its buffer and is lost
  // (a_lost), so B's copy is decoded, or the hole timer turns its range
  // into a gap.
  task automatic case_long_held(input int count, input int b_at, input bit b_long,
                                input bit a_lost);
    int s = base;
    int ta;
    int tb;
    int overflows_before;
    clean_start();
    overflows_before = overflows;
    hole_timeout = b_long ? 0 : 400;
    ta = 0;
    put(0, ta, s + 2, count);
    put(0, ta, s + 2 + count, 2);
    tb = b_at;
    put(1, tb, s, 2);
    if (b_long) put(1, tb, s + 2, count);
    allow_overflow = 1;
    play_and_drain((ta > tb ? ta : tb) + 8);
    for (int i = 0; i < 4000 && expected_next < s + 4 + count; i++) @(posedge clk);
    drain();
    allow_overflow = 0;
    hole_timeout   = 0;
    if (overflows - overflows_before != a_lost)
      $fatal(1, "held long packet of %0d: %0d losses", count, overflows - overflows_before);
    if (b_long || !a_lost) begin
      if (ev_log.size() != 0 || stale) $fatal(1, "held long packet: gap or stale reported");
    end else begin
      expect_event(0, EV_GAP, GC_TIMEOUT, s + 2, s + 1 + count, -1);
      expect_event(1, EV_STALE, GC_TIMEOUT, -1, -1, -1);
      if (ev_log.size() != 2) $fatal(1, "lost long packet: %0d events", ev_log.size());
    end
    if (!a_lost && !buffered_of[s+2])
      $fatal(1, "held long packet %0d not read from its buffer", s + 2);
    case_end(s + 4 + count);
  endtask

  // Line A's long copy passes live until the decoder stalls, then waits in
  // its buffer, which it outgrows. The copy ends there and the rest of its
  // frame is dropped. With a good verdict H stays past the packet, its whole
  // range is reported with cause 4 and line B's copy is a duplicate. With a
  // bad verdict H goes back, the range is reported bad and B's copy is
  // decoded.
  task automatic case_long_lost_decoded(input int count, input bit good);
    int s = base;
    int finish_a;
    int finish_b;
    int overflows_before;
    int dups_before;
    clean_start();
    overflows_before = overflows;
    dups_before = dups;
    place_packet(0, 0, s, count, 1'b0, finish_a, good, 3, -1, 1'b1);
    place_packet(1, finish_a + 2 * EBUF_WORDS * 2 + 200, s, count, 1'b0, finish_b);
    allow_overflow = 1;
    lost_range = 1;
    fork
      play_slots(finish_b + 8);
      // The decoder never stalls a bypassed packet, so the copy is queued
      // behind a stall first, then stalled again once it is being read.
      begin
        force ad_ready = 1'b0;
        repeat (40) @(negedge clk);
        release ad_ready;
        repeat (20) @(negedge clk);
        force ad_ready = 1'b0;
        repeat (finish_a) @(negedge clk);
        release ad_ready;
      end
    join
    drain();
    allow_overflow = 0;
    lost_range = 0;
    expect_event(0, EV_GAP, good ? GC_FULL : GC_BAD, s, s + count - 1, -1);
    expect_event(1, EV_STALE, good ? GC_FULL : GC_BAD, -1, -1, -1);
    if (ev_log.size() != 2 || overflows - overflows_before != 1 || dups - dups_before != good)
      $fatal(
          1,
          "lost decoded copy: %0d events, %0d losses, %0d duplicates",
          ev_log.size(),
          overflows - overflows_before,
          dups - dups_before
      );
    case_end(s + count);
  endtask

  int behind_counts[4] = '{1, 4, 12, 95};
  int long_counts  [4] = '{96, 97, 250, 562};
  int behind_lags  [4] = '{0, 1, 3, 6};

  initial begin
    set_layout(0);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // a held packet is the first read of its line after reset
    set_traffic(0, 0, 1);
    case_held_first_read();
    case_queued_verdict();

    // bypass timing, one line, no gaps, no stall
    check_latency = 1;
    packetize(plan[0], base, 40, 4);
    foreach (plan[0][i]) plan[0][i].delay = 2;
    run_plan(base + 40);
    check_latency = 0;
    base += 40;
    if (expected_next != base || latency_checked < 100)
      $fatal(1, "bypass phase delivered %0d, checked %0d beats", expected_next, latency_checked);

    // first arrivals on the bypass, without and with PCS gaps
    for (int pass = 0; pass < 2; pass++) begin
      set_traffic(pass ? 15 : 0, 0, 1);

      // either line leading by 0 cycles to a whole packet
      scenario_skew(40, 0, 0, -1);
      scenario_skew(40, 1, 0, -1);

      // close copies, and duplicates a packet behind that start up to three
      // cycles before the leading line's next packet
      scenario_skew(30, 2, 1, 2);
      scenario_skew(30, 1, -3, 0, 1'b1);
      scenario_skew(30, 0, -3, 0, 1'b1);

      // both copies start in the same cycle
      scenario_skew(30, 2, 0, 0);

      // the lead swaps every packet
      scenario_skew(40, 3, 0, -1);
      scenario_skew(30, 3, -3, 0, 1'b1);

      // line A loses a packet and keeps arriving first
      scenario_skew(20, 0, 1, -1, 1'b0, 8);
      scenario_skew(20, 0, -3, 0, 1'b1, 1);
      scenario_skew(30, 0, 0, -1, 1'b0, 3, 2);

      // line B takes the lead after A's loss
      scenario_skew(6, 0, 1, 2, 1'b0, 5);
      scenario_skew(20, 1, 1, 2);

      // line A goes silent while B catches up, then leads again
      scenario_skew(5, 1, 1, 2, 1'b0, 0, 5);
      scenario_skew(20, 0, 1, 2);
    end

    // one copy's header completes first while PCS gaps hold up the other's
    set_traffic(45, 0, 1);
    scenario_skew(60, 2, 0, 3);

    // a runt without a whole header is dropped and is no duplicate
    begin
      pkt_t pk;
      int   dups_before;
      int   out_before;

      dups_before = dups;
      out_before = packets_out;
      pk.seq = $urandom;
      pk.count = -9;
      pk.delay = 0;
      pk.bad = 0;
      plan[0].push_back(pk);
      pk.count = -2;
      plan[0].push_back(pk);
      run_plan(base);
      if (dups != dups_before || expected_next != base)
        $fatal(1, "runt counted as %0d duplicates", dups - dups_before);
      if (packets_out != out_before) $fatal(1, "runt reached the decoder");
    end

    // both lines, A ahead then B ahead
    set_traffic(10, 0, 1);
    scenario_ab(200, 1, 40, 0);
    scenario_ab(200, 0, 40, 0);
    scenario_ab(200, 1, 0, 0);

    // loss on either line
    scenario_ab(300, 1, 20, 20);
    scenario_ab(300, 0, 20, 20);
    scenario_ab(300, 1, 200, 30);

    // partial overlap
    scenario_overlap(300);

    // decoder stalls and PCS gaps
    set_traffic(25, 20, 2);
    scenario_ab(300, 1, 30, 20);
    scenario_overlap(300);
    set_traffic(25, 1, 40);
    scenario_ab(300, 0, 10, 20);

    // host sets H ahead, older packets become duplicates
    set_traffic(10, 5, 3);
    @(negedge clk);
    next_seq_wr = 1'b1;
    next_seq = base + 50;
    @(negedge clk);
    next_seq_wr   = 1'b0;
    expected_next = base + 50;
    scenario_ab(150, 1, 10, 0);

    // overflow: A fills its buffer behind a stalled decoder and drops whole
    // packets, B later supplies what A dropped
    set_traffic(0, 0, 1);
    allow_overflow = 1;
    force ad_ready = 1'b0;
    packetize(plan[0], base, 300, 1);
    foreach (plan[0][i]) plan[0][i].delay = 0;
    fork
      drive_line(0);
    join
    release ad_ready;
    repeat (2000) @(posedge clk);
    packetize(plan[1], base, 300, 4);
    run_plan(base + 300);
    allow_overflow = 0;
    base += 300;
    if (overflows == 0 || expected_next != base)
      $fatal(
          1, "overflow phase: %0d drops, delivered up to %0d of %0d", overflows, expected_next, base
      );

    // big-endian layout
    set_layout(1);
    scenario_ab(300, 0, 25, 20);
    scenario_overlap(300);

    // eight-byte sequence, one-byte count
    set_layout(2);
    scenario_ab(300, 1, 25, 20);

    // random mix
    for (int i = 0; i < 6; i++) begin
      set_traffic($urandom_range(0, 30), $urandom_range(0, 10), $urandom_range(1, 8));
      if ($urandom_range(1)) scenario_overlap($urandom_range(50, 300));
      else scenario_ab($urandom_range(50, 300), $urandom_range(1), $urandom_range(0, 100), 25);
    end

    // gaps, stale state, dead lines and verdicts
    set_layout(0);
    set_traffic(0, 0, 1);
    if (ev_log.size() != 0 || stale) $fatal(1, "gap reported while every packet reached a line");
    $display("%0d case_b_fills_gap at %0d", cyc, base);
    case_b_fills_gap();
    $display("%0d case_lost_on_both at %0d", cyc, base);
    case_lost_on_both();
    $display("%0d case_hole_timeout at %0d", cyc, base);
    case_hole_timeout();
    $display("%0d case_stale_causes at %0d", cyc, base);
    case_stale_causes();
    $display("%0d case_buffer_full at %0d", cyc, base);
    case_buffer_full();
    $display("%0d case_bad_after_decode at %0d", cyc, base);
    case_bad_after_decode();
    $display("%0d case_held_bad at %0d", cyc, base);
    case_held_bad();
    $display("%0d case_held_pending at %0d", cyc, base);
    case_held_pending();
    set_traffic(10, 3, 4);
    $display("%0d case_bad_after_decode at %0d", cyc, base);
    case_bad_after_decode();
    $display("%0d case_dead_line at %0d", cyc, base);
    case_dead_line(1);
    $display("%0d case_dead_line_a at %0d", cyc, base);
    case_dead_line(0);

    // a good copy behind the other line's bad copy, up to a 1,536-byte payload
    set_traffic(0, 0, 1);
    foreach (behind_counts[i]) begin
      foreach (behind_lags[j]) begin
        $display("%0d case_bad_copy_ahead %0d+%0d lag %0d", cyc, base, behind_counts[i],
                 behind_lags[j]);
        case_bad_copy_ahead(behind_counts[i], behind_lags[j]);
      end
    end
    $display("bad copy ahead: worst extra latency %0d cycles", behind_case_worst);

    // packets that end in the beat after their header fields, before or in
    // the beat of their first message byte, and one that ends in the beat of
    // its fields
    for (int length = 6; length <= 10; length++) begin
      $display("%0d case_cut_short layout 1, %0d bytes, at %0d", cyc, length, base);
      case_cut_short(1, length, 1'b1);
    end
    for (int length = 7; length <= 10; length++) begin
      $display("%0d case_cut_short layout 3, %0d bytes, at %0d", cyc, length, base);
      case_cut_short(3, length, 1'b1);
    end
    case_cut_short(3, 10, 1'b0);
    case_cut_short(1, 8, 1'b0);

    // packets past a 1,536-byte payload, live, held and lost
    set_traffic(0, 0, 1);
    foreach (long_counts[i]) begin
      $display("%0d case_long_live %0d at %0d", cyc, long_counts[i], base);
      case_long_live(long_counts[i], 8);
    end
    $display("%0d case_long_held at %0d", cyc, base);
    case_long_held(250, 300, 1'b1, 1'b0);
    case_long_held(562, 2400, 1'b1, 1'b1);
    case_long_held(562, 2150, 1'b0, 1'b1);
    $display("%0d case_long_lost_decoded at %0d", cyc, base);
    case_long_lost_decoded(562, 1'b1);
    case_long_lost_decoded(562, 1'b0);

    // a waiting duplicate whose own bad verdict comes with or after the
    // verdict it waits for
    $display("%0d case_dup_verdict at %0d", cyc, base);
    case_dup_verdict(0);
    case_dup_verdict(1);

    // random drops, swaps and bad verdicts on both lines
    for (int i = 0; i < 4; i++) begin
      set_traffic($urandom_range(0, 20), $urandom_range(0, 10), $urandom_range(1, 8));
      $display("%0d case_random at %0d", cyc, base);
      case_random($urandom_range(300, 600));
    end

    // reset in mid-packet, next packet in the first cycle after release
    begin
      pkt_t pk;
      pk.seq   = base;
      pk.count = 20;
      pk.delay = 0;
      pk.bad   = 0;
      set_traffic(0, 0, 1);
      plan[0].push_back(pk);
      fork
        drive_line(0);
      join_none
      repeat (30) @(negedge clk);
      rst_n = 1'b0;
      wait (line_busy[0] == 0);
      @(negedge clk);
      vd_sched[0] = {};
      vd_sched[1] = {};
      frames[0] = {};
      frames[1] = {};
      in_packet = 0;
      expected_next = 0;
      base = 0;
      good_seen.delete();
      bad_seen.delete();
      in_gap.delete();
      in_bad.delete();
      cut_short.delete();
      release_reset = 1;
      scenario_ab(100, 1, 5, 10);
    end

    if (dups == 0 || lives == 0 || skipped_msgs == 0 || holds == 0 || replays == 0 ||
        bad_delivered == 0 || gap_pulses < 10)
      $fatal(
          1,
          "scenario coverage: dups %0d live %0d skipped %0d holds %0d replays %0d bad %0d gaps %0d",
          dups,
          lives,
          skipped_msgs,
          holds,
          replays,
          bad_delivered,
          gap_pulses
      );
    if (next_seq_out != base) $fatal(1, "next_seq_o %0d, expected %0d", next_seq_out, base);
    $display("tb_arb: settled packets bypassed %0d of %0d, read from a buffer %0d of %0d",
             settled_count[0][1], settled_count[0][0] + settled_count[0][1], settled_count[1][1],
             settled_count[1][0] + settled_count[1][1]);
    $display("tb_arb: settled flag raised inside %0d packets", settled_rises);
    if (settled_count[0][0] == 0 || settled_count[1][1] == 0 || settled_rises == 0)
      $fatal(1, "no unsettled bypass, no settled buffer read or no flag raised in a packet");
    $display(
        "PASS tb_arb messages=%0d packets=%0d live=%0d dups=%0d skipped=%0d holds=%0d replays=%0d overflows=%0d bad=%0d gaps=%0d",
        delivered, packets_out, lives, dups, skipped_msgs, holds, replays, overflows,
        bad_delivered, gap_pulses);
    $finish;
  end

endmodule
