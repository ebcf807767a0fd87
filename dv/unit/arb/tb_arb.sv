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
  logic [1:0] ln_vd_valid = 2'b00;
  logic [2*VD_W-1:0] ln_vd = '0;
  logic [DF_W-1:0] frame = '0;
  logic [STAMP_W-1:0] stamp = '0;
  logic next_seq_wr = 1'b0;
  logic [SEQ_W-1:0] next_seq = '0;
  logic ad_valid;
  logic ad_ready = 1'b1;
  logic [AD_W-1:0] ad;
  logic [SEQ_W-1:0] next_seq_out;
  logic dup;
  logic ovf;

  always #5 clk = ~clk;

  ut_arb #(
      .FEED(0)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ln_valid_i   (ln_valid),
      .ln_beat_i    (ln_beat),
      .ln_vd_valid_i(ln_vd_valid),
      .ln_vd_i      (ln_vd),
      .frame_i      (frame),
      .stamp_i      (stamp),
      .next_seq_wr_i(next_seq_wr),
      .next_seq_i   (next_seq),
      .ad_valid_o   (ad_valid),
      .ad_ready_i   (ad_ready),
      .ad_o         (ad),
      .next_seq_o   (next_seq_out),
      .dup_o        (dup),
      .ovf_o        (ovf)
  );

  // The same arbiter as feed 1 must differ only in the port numbers.
  logic ad_valid_feed1;
  logic [AD_W-1:0] ad_feed1;
  logic [SEQ_W-1:0] next_seq_feed1;
  logic dup_feed1;
  logic ovf_feed1;

  ut_arb #(
      .FEED(1)
  ) dut_feed1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .ln_valid_i   (ln_valid),
      .ln_beat_i    (ln_beat),
      .ln_vd_valid_i(ln_vd_valid),
      .ln_vd_i      (ln_vd),
      .frame_i      (frame),
      .stamp_i      (stamp),
      .next_seq_wr_i(next_seq_wr),
      .next_seq_i   (next_seq),
      .ad_valid_o   (ad_valid_feed1),
      .ad_ready_i   (ad_ready),
      .ad_o         (ad_feed1),
      .next_seq_o   (next_seq_feed1),
      .dup_o        (dup_feed1),
      .ovf_o        (ovf_feed1)
  );

  // --------------------------------------------------------------------------
  // Feed layout
  // --------------------------------------------------------------------------
  // Layout 0: 16-byte header, sequence u32 at 4 and count u16 at 8, little
  // endian. Layout 1: 10-byte header, sequence u32 at 0 and count u16 at 4,
  // big endian. Messages are 16 bytes and carry their own sequence number.
  int layout = 0;
  int hdr_len = 16;
  localparam int MSG_LEN = 16;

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
      hdr_len = 10;
      frame[DF_HDR_LEN_LSB+:8] = 8'd10;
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

  // A negative count makes a runt of -count bytes with no whole header.
  function automatic void make_packet(output byte unsigned p[$], input int seq, input int count);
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
  endfunction

  // --------------------------------------------------------------------------
  // Line drivers
  // --------------------------------------------------------------------------
  typedef struct {
    int seq;
    int count;
    int delay;
  } pkt_t;

  pkt_t plan[2][$];
  int gap_percent = 10;
  logic [7:0] line_tag[2] = '{8'd0, 8'd1};
  int cyc = 0;
  bit line_busy[2];

  // expected bypass timing: beat driven in cycle c leaves in c + 1
  bit check_latency = 0;
  bit release_reset = 0;
  int latency_checked = 0;
  int exp_cyc[$];

  task automatic drive_line(input int ln);
    byte unsigned p[$];
    while (plan[ln].size() > 0) begin
      pkt_t pk;
      int   n;
      int   words;
      pk = plan[ln].pop_front();
      line_busy[ln] = 1;
      repeat (pk.delay) @(negedge clk) ln_valid[ln] = 1'b0;
      make_packet(p, pk.seq, pk.count);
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
        if (check_latency) exp_cyc.push_back(cyc + 1);
      end
      @(negedge clk) ln_valid[ln] = 1'b0;
      line_tag[ln] += 8'd2;
      repeat (3) @(negedge clk);
    end
    line_busy[ln] = 0;
  endtask

  // --------------------------------------------------------------------------
  // Reference decoder: exactly once, in order
  // --------------------------------------------------------------------------
  int expected_next = 0;
  int delivered = 0;
  int aborted = 0;
  int skipped_msgs = 0;
  int packets_out = 0;
  int dups = 0;
  int overflows = 0;
  bit allow_overflow = 0;
  int holds = 0;
  int fallbacks = 0;
  int replays = 0;
  byte unsigned rx_bytes[$];
  bit in_packet = 0;
  logic [7:0] pkt_tag;
  logic [PORT_W-1:0] pkt_port;
  logic [15:0] last_stamp;

  always @(posedge clk) begin
    cyc   <= cyc + 1;
    stamp <= stamp + 1'b1;
    if (rst_n) begin
      if (dup) dups++;
      if (dut.ab_decide && dut.ab_ahead) holds++;
      if (dut.ab_decide && $test$plusargs("trace"))
        $display(
            "%0d decide line %0d seq %0d count %0d ok %b H %0d dup %b ahead %b cur %b keep %b",
            cyc,
            dut.ab_sel,
            dut.ab_seq,
            dut.ab_count,
            dut.ab_ok,
            dut.ab_next_q,
            dut.ab_dup,
            dut.ab_ahead,
            dut.ab_is_cur,
            dut.ab_cur_keep
        );
      if (dut.ab_fallback != 0) fallbacks++;
      if (dut.ab_grant) replays++;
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
          rx_bytes  = {};
          in_packet = 1;
          pkt_tag   = ad[AD_TAG_LSB+:8];
          pkt_port  = ad[AD_PORT_LSB+:PORT_W];
        end else if (!in_packet) begin
          $fatal(1, "beat outside a packet at %0d", cyc);
        end else if (ad[AD_TAG_LSB+:8] != pkt_tag || ad[AD_PORT_LSB+:PORT_W] != pkt_port) begin
          $fatal(1, "tag or port changed inside a packet at %0d", cyc);
        end
        // line A frames carry even tags, line B frames odd ones
        if (pkt_port[0] != pkt_tag[0])
          $fatal(1, "tag %0d did not come from line %0d", pkt_tag, pkt_port);
        if (ad[AD_PORT_LSB+:PORT_W] > 1) $fatal(1, "bad port %0d", ad[AD_PORT_LSB+:PORT_W]);
        if (16'(stamp - ad[AD_STAMP_LSB+:16]) > 16'd4000)
          $fatal(1, "stamp %0d implausible at stamp %0d", ad[AD_STAMP_LSB+:16], stamp);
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
        for (int l = 0; l < 4; l++) if (be[l]) rx_bytes.push_back(ad[8*l+:8]);
        if (ad[AD_EOP]) begin
          in_packet = 0;
          packets_out++;
          if (skip == 16'hFFFF) begin
            aborted++;
          end else begin
            int s;
            int c;
            if (rx_bytes.size() < hdr_len) $fatal(1, "short packet at %0d", cyc);
            if (layout == 0) begin
              s = {rx_bytes[7], rx_bytes[6], rx_bytes[5], rx_bytes[4]};
              c = {rx_bytes[9], rx_bytes[8]};
            end else if (layout == 2) begin
              s = {rx_bytes[6], rx_bytes[7], rx_bytes[8], rx_bytes[9]};
              c = rx_bytes[10];
            end else begin
              s = {rx_bytes[0], rx_bytes[1], rx_bytes[2], rx_bytes[3]};
              c = {rx_bytes[4], rx_bytes[5]};
            end
            if (rx_bytes.size() != hdr_len + c * MSG_LEN)
              $fatal(1, "packet length %0d, expected %0d", rx_bytes.size(), hdr_len + c * MSG_LEN);
            if (skip >= c) $fatal(1, "skip %0d of %0d messages delivers nothing", skip, c);
            skipped_msgs += skip;
            for (int m = skip; m < c; m++) begin
              if (s + m != expected_next)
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
              for (int k = 0; k < MSG_LEN; k++)
              if (rx_bytes[hdr_len+m*MSG_LEN+k] != msg_byte(s + m, k))
                $fatal(1, "message %0d byte %0d corrupted", s + m, k);
              expected_next++;
              delivered++;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (ad_valid_feed1 != ad_valid || dup_feed1 != dup || ovf_feed1 != ovf ||
          next_seq_feed1 != next_seq_out)
        $fatal(1, "feed 1 arbiter diverged at %0d", cyc);
      if (ad_valid && (ad_feed1[AD_PORT_LSB+:PORT_W] != ad[AD_PORT_LSB+:PORT_W] + 3'd2 ||
                       {ad_feed1[AD_W-1:AD_PORT_LSB+PORT_W], ad_feed1[AD_PORT_LSB-1:0]} !=
                       {ad[AD_W-1:AD_PORT_LSB+PORT_W], ad[AD_PORT_LSB-1:0]}))
        $fatal(1, "feed 1 beat differs beyond its port at %0d", cyc);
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

  // The decoder stalls in bursts. stall_percent is the chance per cycle that
  // a stall of 1 to stall_max cycles begins.
  int stall_percent = 0;
  int stall_max = 1;
  int stall_left = 0;
  always @(negedge clk) begin
    if (stall_left > 0) begin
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
    repeat (2000000) @(posedge clk);
    $fatal(1, "watchdog expired at message %0d", expected_next);
  end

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

  int base = 0;

  // Same packets on both lines, one line late by offset cycles, each packet
  // lost on at most one line with probability loss percent.
  task automatic scenario_ab(input int total, input int late_line, input int offset,
                             input int loss);
    pkt_t q[$];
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
    add_junk(plan[0], hdr_len == 16 ? 9 : (hdr_len == 12 ? 10 : 5));
    add_junk(plan[1], hdr_len == 16 ? 9 : (hdr_len == 12 ? 10 : 5));
    run_plan(base + total);
    base += total;
    if (expected_next != base) begin
      $display("out %0d cur %0d order %b/%0d want %b rd %0d %0d rdv %b", dut.ab_out_state_q,
               dut.ab_cur_line_q, dut.ab_order_valid, dut.ab_order_line, dut.ab_rd_want,
               dut.g_line[0].u_line.rd_state_q, dut.g_line[1].u_line.rd_state_q, dut.ab_rd_valid);
      $display("adv %b rdy %b send %b eof %b decided %b", ad_valid, ad_ready, dut.ab_send,
               dut.ab_src_beat[BT_EOF], dut.ab_cur_decided_q);
      $display("eb1 rp %0d slot %0d w0v %b w1v %b commit %0d wr %0d start %0d",
               dut.g_line[1].u_line.u_ebuf.eb_rp_word_q, dut.g_line[1].u_line.u_ebuf.eb_rp_slot_q,
               dut.g_line[1].u_line.u_ebuf.eb_w0_valid_q,
               dut.g_line[1].u_line.u_ebuf.eb_w1_valid_q, dut.g_line[1].u_line.u_ebuf.eb_commit,
               dut.g_line[1].u_line.u_ebuf.eb_wr_word_q, dut.g_line[1].u_line.rd_start_q);
      $fatal(1, "delivered up to %0d, expected %0d", expected_next, base);
    end
  endtask

  // Runts and empty packets, which must deliver nothing.
  task automatic add_junk(ref pkt_t q[$], input int runt_max);
    for (int i = 0; i < q.size(); i++) begin
      if ($urandom_range(19) == 0) begin
        pkt_t pk;
        pk.seq   = $urandom;
        pk.count = $urandom_range(1) ? 0 : -$urandom_range(1, runt_max);
        pk.delay = $urandom_range(0, 3);
        q.insert(i, pk);
        i++;
      end
    end
  endtask

  // Different packet boundaries on the two lines.
  task automatic scenario_overlap(input int total);
    packetize(plan[0], base, total, 5);
    packetize(plan[1], base, total, 3);
    run_plan(base + total);
    base += total;
    if (expected_next != base) $fatal(1, "delivered up to %0d, expected %0d", expected_next, base);
  endtask

  // Both lines carry the same packets on a fixed schedule. The winning copy
  // of each packet is its first arrival, and every one of its beats must
  // leave in the next cycle with no abort in between. With lead 0 the other
  // copy follows by 1 or 2 cycles. With lead 1 the other line is one packet
  // behind and its duplicate starts 0 to 3 cycles before the winner's next
  // packet. winner_line -1 picks the winning line per packet.
  typedef struct {
    logic valid;
    logic [BT_W-1:0] beat;
    bit check;
  } slot_t;

  slot_t line_slots[2][int];

  task automatic place_packet(input int ln, input int start, input int seq, input int count,
                              input bit check, output int finish);
    byte unsigned p[$];
    int n;
    int words;
    int t = start;
    make_packet(p, seq, count);
    n = p.size();
    words = (n + 2 + 3) / 4;
    for (int w = 0; w < words; w++) begin
      slot_t sl;
      if (w > 0) while ($urandom_range(99) < gap_percent) t++;
      sl.valid = 1'b1;
      sl.check = check;
      sl.beat  = '0;
      for (int l = 0; l < 4; l++) begin
        int o = 4 * w + l - 2;
        if (o >= 0 && o < n) begin
          sl.beat[8*l+:8] = p[o];
          sl.beat[BT_BE_LSB+l] = 1'b1;
        end
      end
      sl.beat[BT_SOF] = (w == 0);
      sl.beat[BT_EOF] = (w == words - 1);
      sl.beat[BT_TAG_LSB+:8] = line_tag[ln];
      line_slots[ln][t] = sl;
      t++;
    end
    line_tag[ln] += 8'd2;
    finish = t;
  endtask

  task automatic scenario_first_arrival(input int packets, input int lead, input int winner_line,
                                        input bit both_lines = 1'b1);
    int seqs[$];
    int counts[$];
    int winners[$];
    int s = base;
    int start = 0;
    int last = 0;
    line_slots[0].delete();
    line_slots[1].delete();
    for (int i = 0; i < packets; i++) begin
      seqs.push_back(s);
      counts.push_back($urandom_range(1, 4));
      winners.push_back(winner_line < 0 ? $urandom_range(1) : winner_line);
      s += counts[i];
    end
    // the first packet comes from the line that is in step
    if (winner_line < 0) winners[0] = 0;

    for (int i = 0; i < packets + lead; i++) begin
      int w;
      int finish_win = start;
      int finish_lose = start;
      w = winners[i<packets?i : packets-1];
      if (i < packets) place_packet(w, start, seqs[i], counts[i], 1'b1, finish_win);
      if (i >= lead && both_lines) begin
        int offset = (lead == 0) ? $urandom_range(1, 2) : -$urandom_range(0, 3);
        int k = i - lead;
        int lose = 1 - winners[k];
        place_packet(lose, start + offset, seqs[k], counts[k], 1'b0, finish_lose);
      end
      last  = (finish_win > finish_lose) ? finish_win : finish_lose;
      start = last + 10;
    end

    stall_percent = 0;
    check_latency = 1;
    for (int t = -4; t <= last; t++) begin
      @(negedge clk);
      for (int ln = 0; ln < 2; ln++) begin
        if (line_slots[ln].exists(t)) begin
          ln_valid[ln] = 1'b1;
          ln_beat[ln*BT_W+:BT_W] = line_slots[ln][t].beat;
          if (line_slots[ln][t].check) exp_cyc.push_back(cyc + 1);
        end else begin
          ln_valid[ln] = 1'b0;
        end
      end
    end
    @(negedge clk) ln_valid = 2'b00;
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
  endtask

  initial begin
    set_layout(0);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // bypass timing, one line, no gaps, no stall
    gap_percent   = 0;
    check_latency = 1;
    packetize(plan[0], 0, 40, 4);
    foreach (plan[0][i]) plan[0][i].delay = 2;
    run_plan(40);
    check_latency = 0;
    base = 40;
    if (expected_next != base || latency_checked < 100)
      $fatal(1, "bypass phase delivered %0d, checked %0d beats", expected_next, latency_checked);

    // first arrival bypassed while the other line sends close copies or
    // duplicates a packet behind
    gap_percent = 0;
    scenario_first_arrival(30, 0, -1);
    scenario_first_arrival(30, 1, 1);
    scenario_first_arrival(30, 1, 0);
    gap_percent = 15;
    scenario_first_arrival(60, 0, -1);
    scenario_first_arrival(40, 1, 1);
    scenario_first_arrival(40, 1, 0);

    // line A leads, goes silent while B catches up, then leads again
    scenario_first_arrival(5, 0, 1, 1'b0);
    scenario_first_arrival(20, 0, 0);

    // a runt without a whole header is dropped and is no duplicate
    begin
      pkt_t pk;
      int   dups_before;
      int   out_before;
      int   aborted_before;
      dups_before = dups;
      out_before = packets_out;
      aborted_before = aborted;
      pk.seq = $urandom;
      pk.count = -9;
      pk.delay = 0;
      plan[0].push_back(pk);
      pk.count = -2;
      plan[0].push_back(pk);
      run_plan(base);
      if (dups != dups_before || expected_next != base)
        $fatal(1, "runt counted as %0d duplicates", dups - dups_before);
      if (packets_out - out_before != aborted - aborted_before)
        $fatal(1, "runt reached the decoder unaborted");
    end

    // both lines, A ahead then B ahead
    gap_percent = 10;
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
    stall_percent = 20;
    stall_max = 2;
    gap_percent = 25;
    scenario_ab(300, 1, 30, 20);
    scenario_overlap(300);
    stall_percent = 1;
    stall_max = 40;
    scenario_ab(300, 0, 10, 20);

    // host sets H ahead, older packets become duplicates
    stall_percent = 5;
    stall_max = 3;
    gap_percent = 10;
    @(negedge clk);
    next_seq_wr = 1'b1;
    next_seq = base + 50;
    @(negedge clk);
    next_seq_wr   = 1'b0;
    expected_next = base + 50;
    scenario_ab(150, 1, 10, 0);

    // overflow: A fills its buffer behind a stalled decoder and drops whole
    // packets, B later supplies what A dropped
    stall_percent = 0;
    gap_percent = 0;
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
      stall_percent = $urandom_range(0, 10);
      stall_max = $urandom_range(1, 8);
      gap_percent = $urandom_range(0, 30);
      if ($urandom_range(1)) scenario_overlap($urandom_range(50, 300));
      else scenario_ab($urandom_range(50, 300), $urandom_range(1), $urandom_range(0, 100), 25);
    end

    // reset in mid-packet, next packet in the first cycle after release
    begin
      pkt_t pk;
      pk.seq = base;
      pk.count = 20;
      pk.delay = 0;
      stall_percent = 0;
      gap_percent = 0;
      plan[0].push_back(pk);
      fork
        drive_line(0);
      join_none
      repeat (30) @(negedge clk);
      rst_n = 1'b0;
      wait (line_busy[0] == 0);
      @(negedge clk);
      in_packet = 0;
      expected_next = 0;
      base = 0;
      release_reset = 1;
      scenario_ab(100, 1, 5, 10);
    end

    if (dups == 0 || aborted == 0 || skipped_msgs == 0 || holds == 0 || fallbacks == 0 ||
        replays == 0)
      $fatal(
          1,
          "scenario coverage: dups %0d aborted %0d skipped %0d holds %0d fallbacks %0d replays %0d",
          dups,
          aborted,
          skipped_msgs,
          holds,
          fallbacks,
          replays
      );
    if (next_seq_out != base) $fatal(1, "next_seq_o %0d, expected %0d", next_seq_out, base);
    $display(
        "PASS tb_arb messages=%0d packets=%0d aborted=%0d dups=%0d skipped=%0d holds=%0d replays=%0d overflows=%0d",
        delivered, packets_out, aborted, dups, skipped_msgs, holds, replays, overflows);
    $finish;
  end

endmodule
