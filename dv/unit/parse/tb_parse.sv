// ============================================================================
// tb_parse.sv : frame parser unit test
// ============================================================================

module tb_parse;

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Clock, reset and ports
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_rst = 1'b0;
  logic rx_valid = 1'b0;
  logic [BT_W-1:0] rx_beat = '0;
  logic rx_vd_valid = 1'b0;
  logic [VD_W-1:0] rx_vd = '0;
  logic [31:0] match_group = 32'hE000_1234;
  logic [15:0] match_udp = 16'd31001;
  logic match_en = 1'b1;

  logic feed_valid;
  logic [BT_W-1:0] feed_beat;
  logic host_valid;
  logic [BT_W-1:0] host_beat;
  logic vd_valid;
  logic [VD_W-1:0] vd;
  logic drop;

  always #5 clk = ~clk;

  ut_parse #(
      .PORT(0)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_rst_i   (soft_rst),
      .rx_valid_i   (rx_valid),
      .rx_beat_i    (rx_beat),
      .rx_vd_valid_i(rx_vd_valid),
      .rx_vd_i      (rx_vd),
      .match_group_i(match_group),
      .match_udp_i  (match_udp),
      .match_en_i   (match_en),
      .feed_valid_o (feed_valid),
      .feed_beat_o  (feed_beat),
      .host_valid_o (host_valid),
      .host_beat_o  (host_beat),
      .vd_valid_o   (vd_valid),
      .vd_o         (vd),
      .drop_o       (drop)
  );

  // --------------------------------------------------------------------------
  // Reference records
  // --------------------------------------------------------------------------
  typedef struct {
    int cyc;
    logic [31:0] data;
    logic [3:0] be;
    bit sof;
    bit eof;
    logic [7:0] tag;
  } beat_t;

  typedef struct {
    int cyc;
    bit good;
    logic [7:0] tag;
  } verdict_t;

  beat_t feed_exp[$];
  beat_t host_exp[$];
  verdict_t vd_exp[$];
  verdict_t rx_vd_sched[$];
  int cyc = 0;
  int drops_expected = 0;
  int drops_seen = 0;
  int feed_frames = 0;
  int host_frames = 0;
  int drop_frames = 0;
  int good_frames = 0;
  int bad_frames = 0;
  logic [7:0] ref_tag = 8'd0;
  int gap_percent = 20;
  // extra cycles between a frame's last beat and its receive verdict
  int vd_lag_max = 0;

  localparam int ROUTE_HOST = 0;
  localparam int ROUTE_FEED = 1;
  localparam int ROUTE_DROP = 2;

  // --------------------------------------------------------------------------
  // Frame construction
  // --------------------------------------------------------------------------
  typedef struct {
    bit vlan;
    bit double_vlan;
    logic [15:0] ether_type;
    logic [7:0] ver_ihl;
    logic [15:0] frag;
    logic [7:0] proto;
    logic [31:0] dst_ip;
    logic [15:0] dst_port;
    int payload;
    bit bad_ip_sum;
    bit bad_udp_sum;
    bit zero_udp_sum;
    int ulen_delta;
    int total_delta;
    int extra_tail;
    int truncate;
  } spec_t;

  function automatic spec_t default_spec();
    spec_t s;
    s.vlan = 0;
    s.double_vlan = 0;
    s.ether_type = 16'h0800;
    s.ver_ihl = 8'h45;
    s.frag = 16'h4000;
    s.proto = 8'd17;
    s.dst_ip = match_group;
    s.dst_port = match_udp;
    s.payload = $urandom_range(1, 200);
    s.bad_ip_sum = 0;
    s.bad_udp_sum = 0;
    s.zero_udp_sum = 0;
    s.ulen_delta = 0;
    s.total_delta = 0;
    s.extra_tail = 0;
    s.truncate = 0;
    return s;
  endfunction

  function automatic logic [15:0] ones_add(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] t = {1'b0, a} + {1'b0, b};
    return t[15:0] + {15'd0, t[16]};
  endfunction

  function automatic logic [15:0] ones_sum(input byte unsigned f[$], input int first,
                                           input int count);
    logic [15:0] sum = 16'd0;
    for (int i = 0; i < count; i += 2) begin
      logic [15:0] word = {f[first+i], (i + 1 < count) ? f[first+i+1] : 8'd0};
      sum = ones_add(sum, word);
    end
    return sum;
  endfunction

  function automatic void put16(ref byte unsigned f[$], input int at, input logic [15:0] v);
    f[at]   = v[15:8];
    f[at+1] = v[7:0];
  endfunction

  function automatic void build(input spec_t s, output byte unsigned f[$]);
    int ip;
    int udp;
    int ulen;
    int total;
    logic [15:0] sum;
    f = {};
    for (int i = 0; i < 12; i++) f.push_back(byte'($urandom));
    if (s.vlan || s.double_vlan) begin
      f.push_back(8'h81);
      f.push_back(8'h00);
      f.push_back(byte'($urandom_range(15)));
      f.push_back(byte'($urandom));
    end
    if (s.double_vlan) begin
      f.push_back(8'h81);
      f.push_back(8'h00);
      f.push_back(8'h00);
      f.push_back(8'h05);
    end
    f.push_back(s.ether_type[15:8]);
    f.push_back(s.ether_type[7:0]);
    ip = f.size();
    ulen = 8 + s.payload + s.ulen_delta;
    total = 20 + 8 + s.payload + s.total_delta;
    for (int i = 0; i < 28 + s.payload; i++) f.push_back(byte'($urandom));
    udp = ip + 20;
    f[ip] = s.ver_ihl;
    f[ip+1] = 8'h00;
    put16(f, ip + 2, 16'(total));
    put16(f, ip + 6, s.frag);
    f[ip+8] = 8'd64;
    f[ip+9] = s.proto;
    put16(f, ip + 10, 16'h0000);
    f[ip+16] = s.dst_ip[31:24];
    f[ip+17] = s.dst_ip[23:16];
    f[ip+18] = s.dst_ip[15:8];
    f[ip+19] = s.dst_ip[7:0];
    sum = ~ones_sum(f, ip, 20);
    if (s.bad_ip_sum) sum = sum ^ 16'h0100;
    put16(f, ip + 10, sum);
    put16(f, udp + 2, s.dst_port);
    put16(f, udp + 4, 16'(ulen));
    put16(f, udp + 6, 16'h0000);
    if (!s.zero_udp_sum) begin
      byte unsigned pseudo[$];
      for (int i = 0; i < 8; i++) pseudo.push_back(f[ip+12+i]);
      pseudo.push_back(8'h00);
      pseudo.push_back(8'd17);
      pseudo.push_back(8'(ulen >> 8));
      pseudo.push_back(8'(ulen));
      for (int i = 0; i < 8 + s.payload; i++) pseudo.push_back(f[udp+i]);
      sum = ~ones_sum(pseudo, 0, pseudo.size());
      if (sum == 16'h0000) sum = 16'hFFFF;
      if (s.bad_udp_sum) sum = sum ^ 16'h0040;
      put16(f, udp + 6, sum);
    end
    for (int i = 0; i < s.extra_tail; i++) f.push_back(byte'($urandom));
    while (f.size() < 60) f.push_back(8'h00);
    for (int i = 0; i < 4; i++) f.push_back(byte'($urandom));
    if (s.truncate > 0) f = f[0:s.truncate-1];
  endfunction

  // --------------------------------------------------------------------------
  // Reference parser
  // --------------------------------------------------------------------------
  function automatic logic [15:0] get16(input byte unsigned f[$], input int at);
    return {f[at], f[at+1]};
  endfunction

  // Returns the route and fills the payload window and frame check.
  function automatic int ref_parse(input byte unsigned f[$], output int pstart, output int pend,
                                   output bit ok);
    int hdr;
    int ip;
    int len = f.size();
    int total;
    int ulen;
    int exp_len;
    int min_len;
    bit ip_pass;
    bit len_ok;
    bit udp_ok;
    logic [15:0] sum;
    pstart = 0;
    pend = 0;
    ok = 1;
    hdr = 14;
    if (len < 14) return ROUTE_HOST;
    if (get16(f, 12) == 16'h8100) begin
      hdr = 18;
      if (len < 18) return ROUTE_HOST;
    end
    if (get16(f, hdr - 2) != 16'h0800) return ROUTE_HOST;
    ip = hdr;
    // a frame dropped by the IPv4 checks is no frame error
    if (len < ip + 20) return ROUTE_DROP;
    ip_pass = f[ip] == 8'h45 && (f[ip+6] & 8'h3F) == 0 && f[ip+7] == 0 &&
        ones_sum(f, ip, 20) == 16'hFFFF;
    if (!ip_pass) return ROUTE_DROP;
    ok = 0;
    total = get16(f, ip + 2);
    exp_len = hdr + total + 4;
    min_len = (hdr == 18) ? 68 : 64;
    len_ok = (len == exp_len) || (len > exp_len && exp_len < min_len && len <= min_len);
    if (f[ip+9] != 8'd17) begin
      ok = len_ok;
      return ROUTE_HOST;
    end
    udp_ok = 0;
    ulen   = (len >= ip + 26) ? get16(f, ip + 24) : 0;
    if (len > ip + 28 && ulen >= 8 && ulen == total - 20) begin
      if (get16(f, ip + 26) == 16'h0000) begin
        udp_ok = 1;
      end else begin
        byte unsigned pseudo[$];
        int avail = (len - (ip + 20) < ulen) ? len - (ip + 20) : ulen;
        for (int i = 0; i < 8; i++) pseudo.push_back(f[ip+12+i]);
        pseudo.push_back(8'h00);
        pseudo.push_back(8'd17);
        pseudo.push_back(8'(ulen >> 8));
        pseudo.push_back(8'(ulen));
        for (int i = 0; i < avail; i++) pseudo.push_back(f[ip+20+i]);
        udp_ok = ones_sum(pseudo, 0, pseudo.size()) == 16'hFFFF;
      end
    end
    ok = len_ok && udp_ok;
    if (len < ip + 28 - 2) return ROUTE_HOST;
    if (!(match_en && {f[ip+16], f[ip+17], f[ip+18], f[ip+19]} == match_group && get16(
            f, ip + 22
        ) == match_udp && ulen >= 8))
      return ROUTE_HOST;
    pstart = ip + 28;
    pend   = ip + 20 + ulen;
    return ROUTE_FEED;
  endfunction

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------
  task automatic idle_gaps();
    while ($urandom_range(
        99
    ) < gap_percent) begin
      @(negedge clk);
      rx_valid = 1'b0;
      rx_beat  = {$urandom, $urandom};
    end
  endtask

  always @(negedge clk) begin
    rx_vd_valid = 1'b0;
    if (rx_vd_sched.size() > 0 && rx_vd_sched[0].cyc == cyc) begin
      verdict_t v;
      v = rx_vd_sched.pop_front();
      rx_vd_valid = 1'b1;
      rx_vd[VD_GOOD] = v.good;
      rx_vd[VD_TAG_LSB+:8] = v.tag;
    end
  end

  bit release_soft = 0;
  bit release_reset = 0;

  task automatic push_beat(ref beat_t q[$], input int at, input logic [31:0] data,
                           input logic [3:0] be, input bit sof, input bit eof);
    beat_t b;
    b.cyc  = at;
    b.data = data;
    b.be   = be;
    b.sof  = sof;
    b.eof  = eof;
    b.tag  = ref_tag;
    q.push_back(b);
  endtask

  // Sends a frame as the receive MAC would present it. A frame with cut_at
  // >= 0 is ended by a soft reset held for hold cycles after that many beats.
  task automatic send(input byte unsigned f[$], input bit rx_good, input int cut_at,
                      input int hold);
    int pstart, pend, route;
    bit ok;
    int len = f.size();
    int words = len / 4 + 1;
    bit feed_started = 0;
    bit feed_done = 0;
    bit cut;
    int lag = 0;
    verdict_t v;

    if (vd_lag_max > 0) lag = $urandom_range(0, vd_lag_max);
    route = ref_parse(f, pstart, pend, ok);
    cut   = (cut_at >= 0);
    if ($test$plusargs("trace"))
      $display(
          "frame %0d len %0d route %0d ok %b cut %0d hold %0d",
          ref_tag,
          len,
          route,
          ok,
          cut_at,
          hold
      );
    if (cut) words = cut_at;
    for (int w = 0; w < words; w++) begin
      logic [31:0] data = {$urandom};
      logic [3:0] be = 4'h0;
      logic [3:0] pmask = 4'h0;
      bit eof = !cut && (w == words - 1);
      bit feed_eof;
      for (int l = 0; l < 4; l++) begin
        int o = 4 * w + l;
        if (o < len) begin
          data[8*l+:8] = f[o];
          be[l] = 1'b1;
          if (route == ROUTE_FEED && o >= pstart && o < pend) pmask[l] = 1'b1;
        end
      end
      if (w == 0 && release_reset) begin
        @(negedge clk);
        rst_n = 1'b1;
        release_reset = 0;
      end else if (w == 0 && release_soft) begin
        @(negedge clk);
        soft_rst = 1'b0;
        release_soft = 0;
      end else begin
        idle_gaps();
        @(negedge clk);
      end
      rx_valid = 1'b1;
      rx_beat = {$urandom, $urandom};
      rx_beat[BT_DATA_LSB+:32] = data;
      rx_beat[BT_BE_LSB+:4] = be;
      rx_beat[BT_SOF] = (w == 0);
      rx_beat[BT_EOF] = eof;
      rx_beat[BT_TAG_LSB+:8] = ref_tag;
      if (route == ROUTE_FEED && !feed_done && (pmask != 0 || (eof && feed_started))) begin
        feed_eof = eof;
        for (int l = 0; l < 4; l++) if (pmask[l] && 4 * w + l == pend - 1) feed_eof = 1;
        push_beat(feed_exp, cyc + 1, data, pmask, !feed_started, feed_eof);
        feed_started = 1;
        feed_done = feed_eof;
      end
      if (route == ROUTE_HOST && (!cut || ref_decided(f, words)))
        push_beat(host_exp, 0, data, be, w == 0, eof);
      if (eof) begin
        v.cyc  = cyc + 1 + lag;
        v.good = rx_good;
        v.tag  = ref_tag;
        rx_vd_sched.push_back(v);
        v.cyc  = cyc + 2 + lag;
        v.good = rx_good && ok;
        vd_exp.push_back(v);
      end
    end

    if (cut && hold == 0) begin
      // the caller ends this frame with a reset
    end else if (cut) begin
      @(negedge clk);
      rx_valid = 1'b0;
      soft_rst = 1'b1;
      if (route == ROUTE_FEED && feed_started && !feed_done)
        push_beat(feed_exp, cyc + 1, 32'h0, 4'h0, 1'b0, 1'b1);
      if (route == ROUTE_HOST && ref_decided(f, words))
        push_beat(host_exp, 0, 32'h0, 4'h0, 1'b0, 1'b1);
      if (route == ROUTE_DROP && ref_decided(f, words)) drops_expected++;
      v.cyc  = cyc + 2;
      v.good = 1'b0;
      v.tag  = ref_tag;
      rx_vd_sched.push_back(v);
      v.cyc = cyc + 3;
      vd_exp.push_back(v);
      @(negedge clk);
      soft_rst = (hold > 1);
      rx_valid = 1'b1;
      rx_beat[BT_BE_LSB+:4] = 4'h0;
      rx_beat[BT_SOF] = 1'b0;
      rx_beat[BT_EOF] = 1'b1;
      for (int i = 2; i < hold; i++) begin
        @(negedge clk);
        rx_valid = 1'b0;
      end
      release_soft = (hold > 1);
      if (hold == 1) begin
        @(negedge clk);
        rx_valid = 1'b0;
      end
    end else begin
      case (route)
        ROUTE_FEED: feed_frames++;
        ROUTE_HOST: host_frames++;
        default: begin
          drop_frames++;
          drops_expected++;
        end
      endcase
      if (rx_good && ok) good_frames++;
      else bad_frames++;
    end
    ref_tag++;
  endtask

  // The route of a cut frame is visible only once the word that decides it
  // has been received.
  function automatic bit ref_decided(input byte unsigned f[$], input int words_sent);
    int hdr = (get16(f, 12) == 16'h8100) ? 18 : 14;
    int ip_end_word = (hdr + 19) / 4;
    if (get16(f, hdr - 2) != 16'h0800) return words_sent > (hdr - 2) / 4;
    if (f[hdr] != 8'h45 || (f[hdr+6] & 8'h3F) != 0 || f[hdr+7] != 0 || ones_sum(
            f, hdr, 20
        ) != 16'hFFFF || f[hdr+9] != 8'd17)
      return words_sent > ip_end_word;
    return words_sent > (hdr + 22) / 4;
  endfunction

  task automatic gap_cycles(input int n);
    for (int i = 0; i < n; i++) begin
      @(negedge clk);
      rx_valid = 1'b0;
      if (release_soft) begin
        soft_rst = 1'b0;
        release_soft = 0;
      end
    end
  endtask

  // Frames sit at least two cycles apart on the wire (start and preamble).
  task automatic frame_gap();
    if (!release_soft) gap_cycles(2 + $urandom_range(2));
  endtask

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  task automatic check_beat(input string name, input beat_t e, input logic [BT_W-1:0] b);
    if (b[BT_BE_LSB+:4] != e.be || b[BT_SOF] != e.sof || b[BT_EOF] != e.eof ||
        b[BT_TAG_LSB+:8] != e.tag)
      $fatal(
          1,
          "%s beat at %0d: be %h sof %b eof %b tag %0d, expected %h %b %b %0d",
          name,
          cyc,
          b[BT_BE_LSB+:4],
          b[BT_SOF],
          b[BT_EOF],
          b[BT_TAG_LSB+:8],
          e.be,
          e.sof,
          e.eof,
          e.tag
      );
    for (int l = 0; l < 4; l++)
      if (e.be[l] && b[8*l+:8] != e.data[8*l+:8])
        $fatal(
            1, "%s data lane %0d at %0d: %h, expected %h", name, l, cyc, b[8*l+:8], e.data[8*l+:8]
        );
  endtask

  int feed_beats = 0;
  int host_beats = 0;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst_n) begin
      if (feed_exp.size() > 0 && feed_exp[0].cyc < cyc)
        $fatal(1, "missing feed beat due at %0d", feed_exp[0].cyc);
      if (feed_valid) begin
        beat_t e;
        if (feed_exp.size() == 0) $fatal(1, "unexpected feed beat at %0d", cyc);
        e = feed_exp.pop_front();
        if (e.cyc != cyc) $fatal(1, "feed beat at %0d, expected at %0d", cyc, e.cyc);
        check_beat("feed", e, feed_beat);
        feed_beats++;
      end
      if (host_valid) begin
        beat_t e;
        if (host_exp.size() == 0) $fatal(1, "unexpected host beat at %0d", cyc);
        e = host_exp.pop_front();
        check_beat("host", e, host_beat);
        host_beats++;
      end
      if (vd_exp.size() > 0 && vd_exp[0].cyc < cyc)
        $fatal(1, "missing verdict due at %0d", vd_exp[0].cyc);
      if (vd_valid) begin
        verdict_t v;
        if (vd_exp.size() == 0) $fatal(1, "unexpected verdict at %0d", cyc);
        v = vd_exp.pop_front();
        if (v.cyc != cyc || vd[VD_GOOD] != v.good || vd[VD_TAG_LSB+:8] != v.tag)
          $fatal(
              1,
              "verdict at %0d good %b tag %0d, expected at %0d good %b tag %0d",
              cyc,
              vd[VD_GOOD],
              vd[VD_TAG_LSB+:8],
              v.cyc,
              v.good,
              v.tag
          );
      end
      if (drop) drops_seen++;
    end
  end

  initial begin
    repeat (300000) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  task automatic run(input spec_t s, input bit rx_good, input int cut_at = -1, input int hold = 0);
    byte unsigned f[$];
    build(s, f);
    send(f, rx_good, cut_at, hold);
    frame_gap();
  endtask

  initial begin
    spec_t s;
    byte unsigned f[$];

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    gap_cycles(3);

    // matching frames, every payload length to 40
    for (int p = 0; p <= 40; p++) begin
      s = default_spec();
      s.payload = p;
      s.vlan = p % 2;
      run(s, 1);
    end

    // feed with checksum zero and bad, bad receive verdict
    s = default_spec();
    s.zero_udp_sum = 1;
    run(s, 1);
    s = default_spec();
    s.bad_udp_sum = 1;
    run(s, 1);
    s = default_spec();
    run(s, 0);

    // host traffic
    s = default_spec();
    s.dst_port = match_udp + 1;
    run(s, 1);
    s = default_spec();
    s.dst_ip = match_group ^ 32'h1;
    run(s, 1);
    s = default_spec();
    s.dst_ip = match_group ^ 32'h0001_0000;
    run(s, 1);
    s = default_spec();
    s.proto = 8'd6;
    run(s, 1);
    s = default_spec();
    s.ether_type = 16'h0806;
    run(s, 1);
    s = default_spec();
    s.ether_type = 16'h86DD;
    s.vlan = 1;
    run(s, 1);
    s = default_spec();
    s.double_vlan = 1;
    run(s, 1);
    match_en = 1'b0;
    s = default_spec();
    run(s, 1);
    match_en = 1'b1;

    // IPv4 failures
    s = default_spec();
    s.ver_ihl = 8'h46;
    run(s, 1);
    s = default_spec();
    s.ver_ihl = 8'h65;
    run(s, 1);
    s = default_spec();
    s.frag = 16'h2000;
    run(s, 1);
    s = default_spec();
    s.frag = 16'h0001;
    s.vlan = 1;
    run(s, 1);
    s = default_spec();
    s.bad_ip_sum = 1;
    run(s, 1);

    // length consistency
    s = default_spec();
    s.ulen_delta = -2;
    run(s, 1);
    s = default_spec();
    s.total_delta = 4;
    s.payload = 100;
    run(s, 1);
    s = default_spec();
    s.extra_tail = 3;
    s.payload = 80;
    run(s, 1);
    s = default_spec();
    s.payload = 2;
    s.extra_tail = 20;
    run(s, 1);
    s = default_spec();
    s.payload = 2;
    s.extra_tail = 10;
    run(s, 1);
    s = default_spec();
    s.payload = 100;
    s.truncate = 90;
    run(s, 1);
    s = default_spec();
    s.truncate = 30;
    run(s, 1);
    s = default_spec();
    s.truncate = 12;
    run(s, 1);

    // receive verdicts up to three cycles late, so that the checks wait
    vd_lag_max = 3;
    for (int i = 0; i < 48; i++) begin
      s = default_spec();
      s.vlan = i % 2;
      s.payload = 20 + $urandom_range(0, 60);
      case (i % 6)
        1: s.bad_udp_sum = 1;
        2: s.ulen_delta = -2;
        3: s.proto = 8'd6;
        4: s.bad_ip_sum = 1;
        default: ;
      endcase
      run(s, (i % 8) != 7);
    end
    vd_lag_max = 0;

    // soft reset on each path, next frame right after
    s = default_spec();
    s.payload = 100;
    run(s, 1, 15, 2);
    s = default_spec();
    run(s, 1);
    s = default_spec();
    s.proto = 8'd6;
    s.payload = 100;
    run(s, 1, 12, 1);
    s = default_spec();
    s.payload = 100;
    run(s, 1, 7, 3);
    s = default_spec();
    s.ether_type = 16'h0806;
    s.payload = 100;
    run(s, 1, 9, 1);
    s = default_spec();
    s.vlan = 1;
    run(s, 1);

    // reset in mid-frame, next frame in the first cycle after release
    s = default_spec();
    s.payload = 200;
    build(s, f);
    send(f, 1, 20, 0);
    @(negedge clk);
    rst_n = 1'b0;
    soft_rst = 1'b0;
    release_soft = 0;
    rx_valid = 1'b1;
    feed_exp = {};
    host_exp = {};
    vd_exp = {};
    rx_vd_sched = {};
    repeat (3) @(negedge clk);
    release_reset = 1;
    s = default_spec();
    run(s, 1);
    s = default_spec();
    s.proto = 8'd6;
    run(s, 1);

    // random mix
    for (int i = 0; i < 600; i++) begin
      s = default_spec();
      gap_percent = $urandom_range(30);
      s.vlan = $urandom_range(1);
      s.payload = $urandom_range(0, 300);
      case ($urandom_range(
          15
      ))
        0: s.dst_port = 16'($urandom);
        1: s.proto = 8'd6;
        2: s.ether_type = 16'h0806;
        3: s.bad_ip_sum = 1;
        4: s.frag = 16'h2000;
        5: s.bad_udp_sum = 1;
        6: s.zero_udp_sum = 1;
        7: s.ulen_delta = $urandom_range(1, 3);
        8: s.truncate = $urandom_range(20, 60);
        9: s.extra_tail = $urandom_range(1, 30);
        default: ;
      endcase
      build(s, f);
      if ($urandom_range(40) == 0) begin
        send(f, 1, $urandom_range(1, f.size() / 4), $urandom_range(1, 3));
      end else begin
        send(f, $urandom_range(9) != 0, -1, 0);
      end
      frame_gap();
    end

    gap_cycles(40);
    if (feed_exp.size() != 0 || host_exp.size() != 0 || vd_exp.size() != 0)
      $fatal(
          1,
          "expected records left over: feed %0d host %0d verdict %0d",
          feed_exp.size(),
          host_exp.size(),
          vd_exp.size()
      );
    if (drops_seen != drops_expected)
      $fatal(1, "drop pulses %0d, expected %0d", drops_seen, drops_expected);
    if (feed_frames < 100 || host_frames < 100 || drop_frames < 20 || bad_frames < 50)
      $fatal(1, "too few frames of a kind");
    $display(
        "PASS tb_parse feed=%0d host=%0d drop=%0d good=%0d bad=%0d feed_beats=%0d host_beats=%0d",
        feed_frames, host_frames, drop_frames, good_frames, bad_frames, feed_beats, host_beats);
    $finish;
  end

endmodule
