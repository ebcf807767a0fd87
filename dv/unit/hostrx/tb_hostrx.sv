// ============================================================================
// tb_hostrx.sv : host receive stream unit test
// ============================================================================

module tb_hostrx;

`include "ut_build.vh"
`include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int FRAME_BYTES = 2048;
  localparam int BUFFERS = 2;
  localparam int WATCHDOG = 2000000;

  // frame states: must come out, may be dropped for room (with a pulse), may
  // be lost to a soft reset (without one), dropped, sent
  localparam int FS_PENDING = 0;
  localparam int FS_ROOM = 1;
  localparam int FS_DISCARD = 2;
  localparam int FS_DROPPED = 3;
  localparam int FS_SENT = 4;

  // --------------------------------------------------------------------------
  // Clock, reset and ports
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [UT_PORTS-1:0] soft_rst;
  logic [UT_PORTS-1:0] hrx_valid;
  logic [UT_PORTS*BT_W-1:0] hrx_beat;
  logic [UT_PORTS-1:0] vd_valid;
  logic [UT_PORTS*VD_W-1:0] vd;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [63:0] m_axis_tdata;
  logic [7:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic [HR_W-1:0] m_axis_tuser;
  logic [UT_PORTS-1:0] drop;

  ut_host_rx dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_rst_i   (soft_rst),
      .hrx_valid_i  (hrx_valid),
      .hrx_beat_i   (hrx_beat),
      .vd_valid_i   (vd_valid),
      .vd_i         (vd),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .drop_o       (drop)
  );

  // ==========================================================================
  // Frames sent and expected
  // ==========================================================================
  // A frame leaves whole, in port order, after its verdict. It may be dropped
  // only when it is too long, or when two earlier frames of its port were
  // still undelivered at its first beat. Soft reset drops without a count.
  class frame_c;
    int id;
    int port;
    int tag;
    bit good;
    byte data[$];
    int state;
    int vd_edge;
    int eof_edge;
    int drops;
  endclass

  frame_c frames[$];
  frame_c expect_q[UT_PORTS][$];
  frame_c beat_frame[UT_PORTS];
  frame_c last_beat_frame[UT_PORTS];

  int edge_count;
  int next_id;
  int tag_next[UT_PORTS];
  int vd_last_edge[UT_PORTS];
  int vd_time_q[UT_PORTS][$];
  int vd_tag_q[UT_PORTS][$];
  bit vd_good_q[UT_PORTS][$];
  frame_c vd_frame_q[UT_PORTS][$];

  int ready_pct;
  int delivered;
  int dropped_room;
  int dropped_long;
  int bad_sent;
  int early_verdicts;

  // output stream assembly
  byte out_bytes[$];
  logic [HR_W-1:0] out_user;
  bit out_open;
  int out_first_edge;

  function automatic int undelivered(int port);
    int n = 0;
    foreach (expect_q[port][k]) begin
      if (expect_q[port][k].state <= FS_DISCARD) n++;
    end
    return n;
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      if (m_axis_tvalid !== 1'b0) $fatal(1, "tvalid in reset");
    end else begin
      edge_count++;
      if (edge_count > WATCHDOG) $fatal(1, "watchdog: test did not finish");

      // drop pulses belong to the beat of the previous cycle
      for (int p = 0; p < UT_PORTS; p++) begin
        if (drop[p] === 1'b1) begin
          frame_c f;
          f = last_beat_frame[p];
          if (f == null) $fatal(1, "port %0d: drop with no frame at edge %0d", p, edge_count);
          f.drops++;
          if (f.drops > 1) $fatal(1, "frame %0d dropped twice", f.id);
          if (f.data.size() > FRAME_BYTES) begin
            dropped_long++;
          end else if (f.state != FS_ROOM) begin
            $fatal(1, "port %0d: frame %0d dropped with room in the buffers", p, f.id);
          end else begin
            dropped_room++;
          end
          f.state = FS_DROPPED;
        end else if (drop[p] !== 1'b0) begin
          $fatal(1, "drop_o unknown");
        end
        last_beat_frame[p] = (hrx_valid[p] && !soft_rst[p]) ? beat_frame[p] : null;
      end

      // frames on the stream
      if (m_axis_tvalid && m_axis_tready) begin
        if (!out_open) begin
          out_user = m_axis_tuser;
          out_first_edge = edge_count;
        end
        if (m_axis_tuser !== out_user) $fatal(1, "tuser changed inside a frame");
        out_open = 1;
        for (int b = 0; b < 8; b++) begin
          if (m_axis_tkeep[b]) out_bytes.push_back(m_axis_tdata[b*8+:8]);
        end
        if (m_axis_tlast) begin
          check_frame();
          out_bytes.delete();
          out_open = 0;
        end
      end
    end
  end

  task automatic check_frame();
    int port = int'(out_user[HR_PORT_LSB+:3]);
    frame_c f;
    if (port >= UT_PORTS) $fatal(1, "frame from port %0d", port);
    forever begin
      if (expect_q[port].size() == 0) $fatal(1, "port %0d: frame out that was never sent", port);
      f = expect_q[port].pop_front();
      if (f.state == FS_DROPPED) continue;
      if (f.state != FS_DISCARD) break;
      if (out_bytes.size() == f.data.size() && out_bytes == f.data) break;
    end
    if (f.data.size() > FRAME_BYTES) $fatal(1, "frame %0d longer than a buffer came out", f.id);
    if (out_bytes.size() != f.data.size() || out_bytes != f.data) begin
      $fatal(1, "port %0d frame %0d: %0d bytes out, %0d sent, or data differs", port, f.id,
             out_bytes.size(), f.data.size());
    end
    if (out_user[HR_GOOD] !== f.good) $fatal(1, "frame %0d: verdict bit %b", f.id, out_user[HR_GOOD]);
    if (out_user[HR_W-1:4] !== '0) $fatal(1, "frame %0d: tuser spare bits set", f.id);
    if (f.vd_edge < 0 || f.vd_edge >= out_first_edge) begin
      $fatal(1, "frame %0d left before its verdict", f.id);
    end
    f.state = FS_SENT;
    delivered++;
    if (!f.good) bad_sent++;
  endtask

  // ==========================================================================
  // Drivers
  // ==========================================================================
  always @(posedge clk) begin
    #1;
    m_axis_tready = ($urandom_range(0, 99) < ready_pct);
    for (int p = 0; p < UT_PORTS; p++) begin
      vd_valid[p] = 1'b0;
      if (vd_time_q[p].size() > 0 && vd_time_q[p][0] <= edge_count + 1) begin
        vd_valid[p] = 1'b1;
        vd[p*VD_W+:VD_W] = '0;
        vd[p*VD_W+VD_GOOD] = vd_good_q[p][0];
        vd[p*VD_W+VD_TAG_LSB+:TAG_W] = vd_tag_q[p][0][TAG_W-1:0];
        if (vd_frame_q[p][0] != null) vd_frame_q[p][0].vd_edge = edge_count + 1;
        void'(vd_time_q[p].pop_front());
        void'(vd_tag_q[p].pop_front());
        void'(vd_good_q[p].pop_front());
        void'(vd_frame_q[p].pop_front());
      end
    end
  end

  task automatic schedule_verdict(int port, int at, int tag, bit good, frame_c f);
    if (at <= vd_last_edge[port]) at = vd_last_edge[port] + 1;
    if (at <= edge_count + 1) at = edge_count + 1;
    vd_last_edge[port] = at;
    vd_time_q[port].push_back(at);
    vd_tag_q[port].push_back(tag & 255);
    vd_good_q[port].push_back(good);
    vd_frame_q[port].push_back(f);
  endtask

  // a frame of another path: its tag is used and its verdict given
  task automatic other_frame(int port);
    schedule_verdict(port, edge_count + $urandom_range(1, 4), tag_next[port], $urandom_range(0, 1),
                     null);
    tag_next[port]++;
  endtask

  function automatic frame_c new_frame(int port, int len, bit good);
    frame_c f = new;
    f.id = next_id++;
    f.port = port;
    f.tag = tag_next[port] & 255;
    tag_next[port]++;
    f.good = good;
    f.state = FS_PENDING;
    f.vd_edge = -1;
    f.eof_edge = -1;
    for (int k = 0; k < len; k++) begin
      case (k)
        0: f.data.push_back(byte'(port));
        1: f.data.push_back(byte'(f.id));
        2: f.data.push_back(byte'(f.id >> 8));
        default: f.data.push_back(byte'($urandom));
      endcase
    end
    frames.push_back(f);
    return f;
  endfunction

  // One frame on one port. Gaps between beats stand for PCS gap cycles, and
  // the verdict comes at an offset from the last beat, earlier when negative.
  task automatic send_frame(int port, int len, bit good = 1'b1, int gap_pct = 0,
                            int vd_min = 1, int vd_max = 6, bit empty_end = 1'b0);
    frame_c f = new_frame(port, len, good);
    int beats = (len + 3) / 4;
    int gaps[$];
    int total = 0;
    if (len == 0 || (empty_end && len % 4 == 0)) beats++;
    for (int b = 0; b < beats; b++) begin
      int g = ($urandom_range(0, 99) < gap_pct) ? 1 : 0;
      gaps.push_back(g);
      total += g + 1;
    end
    f.eof_edge = edge_count + total;
    schedule_verdict(port, f.eof_edge + $urandom_range(0, vd_max - vd_min) + vd_min, f.tag, good, f);
    if (vd_min < 0) early_verdicts++;

    for (int b = 0; b < beats; b++) begin
      logic [BT_W-1:0] beat;
      int first = b * 4;
      repeat (gaps[b]) begin
        @(posedge clk);
        #1;
        hrx_valid[port] = 1'b0;
      end
      beat = '0;
      for (int lane = 0; lane < 4; lane++) begin
        if (first + lane < len) begin
          beat[BT_DATA_LSB+lane*8+:8] = f.data[first+lane];
          beat[BT_BE_LSB+lane] = 1'b1;
        end else begin
          beat[BT_DATA_LSB+lane*8+:8] = 8'($urandom);
        end
      end
      beat[BT_SOF] = (b == 0);
      beat[BT_EOF] = (b == beats - 1);
      beat[BT_TAG_LSB+:TAG_W] = f.tag[TAG_W-1:0];
      if (b == 0) begin
        // at most the filling frame and one before it may still hold buffers
        f.state = (undelivered(port) >= BUFFERS || len > FRAME_BYTES) ? FS_ROOM : FS_PENDING;
        expect_q[port].push_back(f);
      end
      hrx_valid[port] = 1'b1;
      hrx_beat[port*BT_W+:BT_W] = beat;
      beat_frame[port] = f;
      @(posedge clk);
      #1;
      hrx_valid[port] = 1'b0;
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic wait_empty();
    int guard = 0;
    forever begin
      bit open = 0;
      for (int p = 0; p < UT_PORTS; p++) begin
        foreach (expect_q[p][k]) begin
          if (expect_q[p][k].state == FS_PENDING || expect_q[p][k].state == FS_ROOM) open = 1;
        end
        if (vd_time_q[p].size() > 0) open = 1;
      end
      if (!open && !m_axis_tvalid && !out_open) break;
      idle(1);
      guard++;
      if (guard > 50000) $fatal(1, "frames never came out");
    end
    idle(20);
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  task automatic test_basic();
    ready_pct = 100;
    for (int p = 0; p < UT_PORTS; p++) begin
      send_frame(p, 60 + p);
      idle(3);
    end
    // every length from 0 to 20, and whole words ending in an empty beat
    for (int len = 0; len <= 20; len++) begin
      send_frame(1, len);
      idle(40);
    end
    send_frame(2, 64, 1'b1, 0, 1, 6, 1'b1);
    idle(40);
    send_frame(2, 68, 1'b1, 0, 1, 6, 1'b1);
    wait_empty();
  endtask

  // all ports at once with back-to-back short frames and random stalls
  task automatic test_ports_at_once(int frames_per_port, int ready, int bad_pct);
    ready_pct = ready;
    for (int p = 0; p < UT_PORTS; p++) begin
      automatic int port = p;
      fork
        begin
          for (int k = 0; k < frames_per_port; k++) begin
            int len = ($urandom_range(0, 3) == 0) ? $urandom_range(60, 1600) :
                $urandom_range(60, 72);
            if ($urandom_range(0, 9) == 0) other_frame(port);
            send_frame(port, len, $urandom_range(0, 99) >= bad_pct, 3, -2, 8);
            idle($urandom_range(2, 4));
          end
        end
      join_none
    end
    wait fork;
    ready_pct = 100;
    wait_empty();
  endtask

  // Stream stalled: two frames fill a port and the third is dropped whole.
  task automatic test_full();
    int drops_at_start = dropped_room;
    frame_c third;
    ready_pct = 0;
    send_frame(3, 100);
    idle(3);
    send_frame(3, 200, 1'b0);
    idle(3);
    send_frame(3, 300);
    third = frames[$];
    idle(10);
    if (dropped_room != drops_at_start + 1 || third.state != FS_DROPPED) begin
      $fatal(1, "third frame on a full port was not dropped");
    end
    ready_pct = 100;
    wait_empty();
    // the port takes frames again
    send_frame(3, 90);
    wait_empty();
  endtask

  // 2,048 bytes fit, 2,049 do not, in either beat pattern
  task automatic test_long();
    int drops_at_start = dropped_long;
    ready_pct = 70;
    send_frame(0, FRAME_BYTES);
    idle(5);
    send_frame(0, FRAME_BYTES + 1);
    idle(5);
    send_frame(0, FRAME_BYTES, 1'b0, 0, 1, 6, 1'b1);
    idle(5);
    send_frame(1, FRAME_BYTES + 4, 1'b1, 10);
    idle(5);
    send_frame(0, 64);
    wait_empty();
    if (dropped_long != drops_at_start + 2) $fatal(1, "long frames: %0d dropped", dropped_long - drops_at_start);
    foreach (frames[k]) begin
      if (frames[k].data.size() == FRAME_BYTES && frames[k].state != FS_SENT) begin
        $fatal(1, "a frame of exactly 2,048 bytes was not delivered");
      end
    end
  endtask

  // verdicts well before the frame leaves the parser, and tags of other frames
  task automatic test_early_verdicts();
    ready_pct = 100;
    for (int k = 0; k < 40; k++) begin
      int p = k % UT_PORTS;
      other_frame(p);
      send_frame(p, $urandom_range(1, 12), $urandom_range(0, 1), 0, -6, -1);
      idle(2);
    end
    wait_empty();
  endtask

  // Soft reset with frames stored and in mid-frame. The frame on the stream
  // is finished, the one stored behind it and the one cut are lost.
  task automatic cut_frame(int port, int beats, frame_c f, bit reset_last = 1'b0);
    for (int b = 0; b < beats; b++) begin
      hrx_valid[port] = 1'b1;
      hrx_beat[port*BT_W+:BT_W] = '0;
      hrx_beat[port*BT_W+BT_DATA_LSB+:BT_DATA_W] = {f.data[4*b+3], f.data[4*b+2], f.data[4*b+1],
                                                    f.data[4*b]};
      hrx_beat[port*BT_W+BT_BE_LSB+:BT_BE_W] = 4'hF;
      hrx_beat[port*BT_W+BT_SOF] = (b == 0);
      hrx_beat[port*BT_W+BT_TAG_LSB+:TAG_W] = f.tag[TAG_W-1:0];
      beat_frame[port] = f;
      if (reset_last && b == beats - 1) soft_rst[port] = 1'b1;
      idle(1);
    end
    hrx_valid[port] = 1'b0;
  endtask

  task automatic soft_reset_port(int port, int tag);
    soft_rst[port] = 1'b1;
    idle(2);
    // the parser closes a cut frame with an empty last beat during reset
    hrx_valid[port] = 1'b1;
    hrx_beat[port*BT_W+:BT_W] = '0;
    hrx_beat[port*BT_W+BT_EOF] = 1'b1;
    hrx_beat[port*BT_W+BT_TAG_LSB+:TAG_W] = tag[TAG_W-1:0];
    idle(1);
    hrx_valid[port] = 1'b0;
    schedule_verdict(port, edge_count + 2, tag, 1'b0, null);
    idle(4);
    soft_rst[port] = 1'b0;
  endtask

  task automatic test_soft_reset();
    int port = 2;
    int first_id = next_id;
    int drops_before = dropped_room + dropped_long;
    frame_c sending;
    frame_c stored;
    frame_c cut;
    frame_c cut_in_reset;
    ready_pct = 0;
    send_frame(port, 120);
    sending = frames[$];
    idle(2);
    send_frame(port, 121);
    stored = frames[$];
    idle(10);
    sending.state = FS_DISCARD;
    stored.state = FS_DISCARD;
    soft_reset_port(port, tag_next[port] - 1);

    // a frame cut in its fourth beat, in the buffer left free
    cut = new_frame(port, 40, 1'b1);
    cut.state = FS_DISCARD;
    expect_q[port].push_back(cut);
    cut_frame(port, 3, cut);
    soft_reset_port(port, cut.tag);

    // a frame whose third beat arrives in the first cycle of the soft reset
    cut_in_reset = new_frame(port, 40, 1'b1);
    cut_in_reset.state = FS_DISCARD;
    expect_q[port].push_back(cut_in_reset);
    cut_frame(port, 3, cut_in_reset, 1'b1);
    soft_reset_port(port, cut_in_reset.tag);

    // a frame in the first cycle after the reset is taken
    send_frame(port, 77);
    ready_pct = 100;
    idle(300);
    if (sending.state != FS_SENT) $fatal(1, "the frame on the stream was not finished");
    if (stored.state == FS_SENT) $fatal(1, "soft reset kept a stored frame");
    if (cut.state == FS_SENT) $fatal(1, "the frame cut by soft reset came out");
    if (cut_in_reset.state == FS_SENT) $fatal(1, "the frame cut in the first reset cycle came out");
    if (dropped_room + dropped_long != drops_before) $fatal(1, "soft reset counted a drop");
    foreach (frames[k]) begin
      if (frames[k].id >= first_id && frames[k].state == FS_DISCARD) begin
        frames[k].state = FS_DROPPED;
      end
    end
    wait_empty();
  endtask

  // soft reset with a frame streaming out under backpressure on another port
  task automatic test_soft_reset_streaming();
    ready_pct = 30;
    send_frame(1, 1500);
    idle(40);
    soft_rst[2] = 1'b1;
    idle(3);
    soft_rst[2] = 1'b0;
    send_frame(2, 64);
    wait_empty();
  endtask

  // reset in mid-traffic, then a frame in the first cycle after it
  task automatic test_reset();
    ready_pct = 50;
    fork
      send_frame(0, 700);
      send_frame(1, 300);
      begin
        idle(120);
        rst_n = 1'b0;
        idle(3);
        for (int p = 0; p < UT_PORTS; p++) begin
          foreach (expect_q[p][k]) expect_q[p][k].state = FS_DROPPED;
          expect_q[p].delete();
          vd_time_q[p].delete();
          vd_tag_q[p].delete();
          vd_good_q[p].delete();
          vd_frame_q[p].delete();
          last_beat_frame[p] = null;
        end
        out_bytes.delete();
        out_open = 0;
        rst_n = 1'b1;
        // the rest of the cut frames carries no start and is ignored
        send_frame(3, 64);
      end
    join
    ready_pct = 100;
    wait_empty();
    if (frames[$].state != FS_SENT) $fatal(1, "frame after reset not delivered");
  endtask

  // ==========================================================================
  // Host transmit stream
  // ==========================================================================
  // ut_host_tx shares this bench: frames split by port, with every beat
  // checked at its port and the outputs held under backpressure.
  localparam int SESSIONS_PER_PORT = UT_SESSIONS / UT_ORDER_PORTS;
  // a line port number without a port exists only in the quote build
  localparam int TX_KINDS = (UT_PORTS < (1 << PORT_W)) ? 3 : 2;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0] keep;
    logic last;
    logic [HT_W-1:0] user;
  } hs_beat_t;

  logic tx_tvalid;
  wire tx_tready;
  logic [63:0] tx_tdata;
  logic [7:0] tx_tkeep;
  logic tx_tlast;
  logic [15:0] tx_tuser;
  wire [UT_PORTS-1:0] hs_valid;
  wire [63:0] hs_data;
  wire [7:0] hs_keep;
  wire hs_last;
  wire [HT_W-1:0] hs_user;
  logic [UT_PORTS-1:0] hs_ready;

  ut_host_tx u_host_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(tx_tvalid),
      .s_axis_tready(tx_tready),
      .s_axis_tdata (tx_tdata),
      .s_axis_tkeep (tx_tkeep),
      .s_axis_tlast (tx_tlast),
      .s_axis_tuser (tx_tuser),
      .hs_valid_o   (hs_valid),
      .hs_data_o    (hs_data),
      .hs_keep_o    (hs_keep),
      .hs_last_o    (hs_last),
      .hs_user_o    (hs_user),
      .hs_ready_i   (hs_ready)
  );

  hs_beat_t tx_expect[UT_PORTS][$];
  hs_beat_t tx_held_beat;
  int tx_held_port = -1;
  bit tx_in_frame = 0;
  int tx_frame_port = 0;
  bit tx_taken = 0;
  int tx_accepted = 0;
  int tx_delivered = 0;
  int tx_dropped = 0;
  int tx_stalled_beats = 0;
  int tx_ready_mode = 0;
  int tx_ready_pct = 100;
  int tx_gap_pct = 0;
  bit tx_ready_seen;
  bit tx_reset_edge = 0;

  function automatic int tx_port_of(logic [15:0] user);
    if (user[HT_ON_SESSION]) return UT_FEED_PORTS + user[HT_SESSION_LSB+:SESSION_W] / SESSIONS_PER_PORT;
    return user[HT_PORT_LSB+:PORT_W];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      // the flops start random and take the reset at the first edge
      if (tx_reset_edge && (tx_tready || hs_valid != '0)) $fatal(1, "host transmit stream active in reset");
      tx_reset_edge = 1;
      tx_in_frame  = 0;
      tx_held_port = -1;
      tx_taken     = 0;
    end else begin
      tx_reset_edge = 0;
      // delivered beats, one port at a time, held while not ready
      if ($countones(hs_valid) > 1) $fatal(1, "host transmit beat on two ports");
      if (tx_held_port >= 0) begin
        if (!hs_valid[tx_held_port] || hs_data != tx_held_beat.data || hs_keep != tx_held_beat.keep ||
            hs_last != tx_held_beat.last || hs_user != tx_held_beat.user)
          $fatal(1, "host transmit beat changed under backpressure");
      end
      tx_held_port = -1;
      for (int p = 0; p < UT_PORTS; p++) begin
        if (hs_valid[p]) begin
          hs_beat_t want;
          if (tx_expect[p].size() == 0) $fatal(1, "host transmit beat on port %0d not sent", p);
          want = tx_expect[p][0];
          if (hs_data != want.data || hs_keep != want.keep || hs_last != want.last || hs_user != want.user)
            $fatal(1, "host transmit beat on port %0d differs", p);
          if (hs_ready[p]) begin
            void'(tx_expect[p].pop_front());
            tx_delivered++;
          end else begin
            tx_held_port = p;
            tx_held_beat = want;
            tx_stalled_beats++;
          end
        end
      end

      // accepted beats, the port taken from the first beat of a frame
      tx_taken = tx_tvalid && tx_tready;
      if (tx_taken) begin
        hs_beat_t beat;
        if (!tx_in_frame) tx_frame_port = tx_port_of(tx_tuser);
        beat.data = tx_tdata;
        beat.keep = tx_tkeep;
        beat.last = tx_tlast;
        beat.user = tx_tuser[HT_W-1:0];
        if (tx_frame_port < UT_PORTS) tx_expect[tx_frame_port].push_back(beat);
        else tx_dropped++;
        tx_in_frame = !tx_tlast;
        tx_accepted++;
      end
    end
  end

  // Ready changes in mid-cycle. s_axis_tready must not follow it before the
  // next edge, because it comes from the skid entry alone.
  always @(negedge clk) begin
    tx_ready_seen = tx_tready;
    for (int p = 0; p < UT_PORTS; p++) begin
      case (tx_ready_mode)
        1: hs_ready[p] <= 1'b0;
        2: hs_ready[p] <= ($urandom_range(2) == 0);
        default: hs_ready[p] <= ($urandom_range(99) < tx_ready_pct);
      endcase
    end
    #1;
    if (rst_n && tx_tready !== tx_ready_seen) $fatal(1, "s_axis_tready follows hs_ready");
  end

  task automatic tx_frame(int beats, logic [15:0] user);
    for (int b = 0; b < beats; b++) begin
      @(negedge clk);
      while ($urandom_range(99) < tx_gap_pct) begin
        tx_tvalid <= 1'b0;
        tx_tuser  <= 16'($urandom);
        @(negedge clk);
      end
      tx_tvalid <= 1'b1;
      tx_tdata  <= {$urandom, $urandom};
      tx_tkeep  <= (b == beats - 1) ? 8'($urandom_range(1, 255)) : 8'hFF;
      tx_tlast  <= (b == beats - 1);
      tx_tuser  <= (b == 0) ? user : 16'($urandom);
      do @(negedge clk); while (!tx_taken);
    end
    tx_tvalid <= 1'b0;
    tx_tlast  <= 1'b0;
  endtask

  function automatic logic [15:0] tx_user(int kind);
    logic [15:0] user = 16'($urandom);
    user[HT_ON_SESSION] = (kind == 0);
    if (kind == 2) user[HT_PORT_LSB+:PORT_W] = PORT_W'($urandom_range(UT_PORTS, (1 << PORT_W) - 1));
    return user;
  endfunction

  task automatic tx_drain();
    int guard = 0;
    tx_ready_mode = 0;
    tx_ready_pct = 100;
    while (hs_valid != '0 || tx_taken) begin
      @(posedge clk);
      if (++guard > 100) $fatal(1, "host transmit stream does not drain");
    end
    repeat (2) @(posedge clk);
    for (int p = 0; p < UT_PORTS; p++)
      if (tx_expect[p].size() != 0) $fatal(1, "host transmit beats lost on port %0d", p);
  endtask

  task automatic test_host_tx();
    int start_count;

    // back to back at full rate, then random gaps and ready
    for (int i = 0; i < 20; i++) tx_frame($urandom_range(1, 16), tx_user($urandom_range(1)));
    tx_drain();
    if (tx_stalled_beats != 0) $fatal(1, "host transmit stalled with every port ready");
    tx_gap_pct = 30;
    tx_ready_pct = 50;
    for (int i = 0; i < 40; i++) tx_frame($urandom_range(1, 16), tx_user($urandom_range(TX_KINDS - 1)));
    tx_drain();
    tx_gap_pct = 0;

    // backpressure in every cycle of a frame: ports ready one cycle in three
    // on average, so every beat waits
    tx_ready_mode = 2;
    for (int i = 0; i < 20; i++) tx_frame($urandom_range(2, 16), tx_user($urandom_range(1)));
    tx_drain();

    // no port ready: the output register and the skid entry take two beats
    tx_ready_mode = 1;
    repeat (2) @(posedge clk);
    start_count = tx_accepted;
    fork
      tx_frame(8, tx_user(0));
      begin
        repeat (12) @(posedge clk);
        if (tx_accepted - start_count != 2) $fatal(1, "host transmit took %0d beats without ready", tx_accepted - start_count);
        tx_ready_mode = 0;
        tx_ready_pct = 100;
      end
    join
    tx_drain();

    if (TX_KINDS == 3 && tx_dropped == 0) $fatal(1, "no host transmit frame named a missing port");
    $display("tb_hostrx: host transmit accepted=%0d delivered=%0d dropped=%0d stalled=%0d",
             tx_accepted, tx_delivered, tx_dropped, tx_stalled_beats);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    soft_rst = '0;
    hrx_valid = '0;
    hrx_beat = '0;
    vd_valid = '0;
    vd = '0;
    m_axis_tready = 1'b0;
    ready_pct = 100;
    tx_tvalid = 1'b0;
    tx_tdata = '0;
    tx_tkeep = '0;
    tx_tlast = 1'b0;
    tx_tuser = '0;
    hs_ready = '0;
    for (int p = 0; p < UT_PORTS; p++) begin
      tag_next[p] = $urandom_range(0, 255);
      vd_last_edge[p] = 0;
    end

    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    test_host_tx();
    test_basic();
    test_ports_at_once(30, 100, 0);
    test_ports_at_once(40, 60, 30);
    test_ports_at_once(40, 15, 20);
    test_full();
    test_long();
    test_early_verdicts();
    test_soft_reset();
    test_soft_reset_streaming();
    test_ports_at_once(60, 40, 25);
    test_reset();

    if (dropped_room == 0) $fatal(1, "no frame found the buffers full");
    if (bad_sent == 0) $fatal(1, "no bad frame was delivered");
    $display("PASS tb_hostrx delivered=%0d dropped_full=%0d dropped_long=%0d bad=%0d early=%0d",
             delivered, dropped_room, dropped_long, bad_sent, early_verdicts);
    $finish;
  end

endmodule
