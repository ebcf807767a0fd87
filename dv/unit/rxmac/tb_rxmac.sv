// ============================================================================
// tb_rxmac.sv : receive MAC unit test
// ============================================================================

module tb_rxmac;

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Clock, reset and pins
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_rst = 1'b0;
  logic [31:0] xg_rxd = 32'h0707_0707;
  logic [3:0] xg_rxc = 4'hF;
  logic xg_rx_valid = 1'b0;
  logic [15:0] max_len = 16'd1522;

  logic rx_valid;
  logic [BT_W-1:0] rx_beat;
  logic rx_vd_valid;
  logic [VD_W-1:0] rx_vd;
  logic rx_frame;
  logic rx_bad;
  logic [STAMP_W-1:0] stamp = '0;
  logic [4*STAMP_W-1:0] sof_stamp;
  logic [STAMP_W-1:0] start_stamp = '0;
  int stamps_checked = 0;

  always #5 clk = ~clk;

  ut_rxmac #(
      .PORT(0)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_rst_i   (soft_rst),
      .xg_rxd_i     (xg_rxd),
      .xg_rxc_i     (xg_rxc),
      .xg_rx_valid_i(xg_rx_valid),
      .max_len_i    (max_len),
      .rx_valid_o   (rx_valid),
      .rx_beat_o    (rx_beat),
      .rx_vd_valid_o(rx_vd_valid),
      .rx_vd_o      (rx_vd),
      .rx_frame_o   (rx_frame),
      .rx_bad_o     (rx_bad),
      .stamp_i      (stamp),
      .sof_stamp_o  (sof_stamp)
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
    int deadline;
    bit good;
    logic [7:0] tag;
  } verdict_t;

  beat_t exp_beats[$];
  verdict_t exp_verdicts[$];
  int cyc = 0;
  int beats_seen = 0;
  int verdicts_seen = 0;
  int good_seen = 0;
  logic [7:0] ref_tag = 8'd0;
  int gap_percent = 20;

  localparam int END_TERM = 0;
  localparam int END_IDLE = 1;
  localparam int END_START = 2;
  localparam int END_SOFT = 3;

  // bitwise reflected CRC-32, written apart from the design
  function automatic logic [31:0] ref_crc(input byte unsigned bytes[$]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      crc = crc ^ {24'd0, bytes[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic void make_frame(output byte unsigned frame[$], input int len,
                                     input bit bad_fcs);
    logic [31:0] fcs;
    frame = {};
    for (int i = 0; i < len - 4; i++) frame.push_back(byte'($urandom));
    fcs = ref_crc(frame);
    if (bad_fcs) fcs = fcs ^ (32'h1 << $urandom_range(31));
    for (int i = 0; i < 4; i++) frame.push_back(fcs[8*i+:8]);
  endfunction

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------
  task automatic idle_gaps();
    while ($urandom_range(
        99
    ) < gap_percent) begin
      @(negedge clk);
      xg_rx_valid = 1'b0;
      xg_rxd = $urandom;
      xg_rxc = 4'($urandom);
    end
  endtask

  bit release_soft = 0;

  bit release_reset = 0;

  task automatic put_word(input logic [31:0] data, input logic [3:0] ctl);
    if (!release_soft && !release_reset) idle_gaps();
    @(negedge clk);
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 0;
    end
    if (release_soft) begin
      soft_rst = 1'b0;
      release_soft = 0;
    end
    xg_rx_valid = 1'b1;
    xg_rxd = data;
    xg_rxc = ctl;
    if ($test$plusargs("trace")) $display("%0d drive %h ctl %b", cyc, data, ctl);
  endtask

  task automatic put_idle(input int words);
    for (int i = 0; i < words; i++) put_word(32'h0707_0707, 4'hF);
  endtask

  task automatic expect_beat(input logic [31:0] data, input logic [3:0] be, input bit sof,
                             input bit eof);
    beat_t b;
    b.cyc  = cyc + 1;
    b.data = data;
    b.be   = be;
    b.sof  = sof;
    b.eof  = eof;
    b.tag  = ref_tag;
    exp_beats.push_back(b);
  endtask

  task automatic expect_verdict(input bit good);
    verdict_t v;
    v.deadline = cyc + 2;
    v.good = good;
    v.tag = ref_tag;
    exp_verdicts.push_back(v);
    ref_tag = ref_tag + 8'd1;
  endtask

  bit abort_pending = 0;
  bit abort_sof = 0;

  // A start word ends a frame cut by END_START with an empty last beat and
  // a bad verdict.
  task automatic put_start();
    put_word({XG_PRE, XG_PRE, XG_PRE, XG_START}, 4'b0001);
    if (abort_pending) begin
      expect_beat(32'h0, 4'h0, abort_sof, 1'b1);
      expect_verdict(1'b0);
      abort_pending = 0;
    end
  endtask

  // Sends one frame. cut is the number of bytes sent when the frame is ended
  // early; error_at marks a byte replaced by an error character.
  task automatic send_frame(input byte unsigned frame[$], input int end_kind, input int cut,
                            input int error_at, input bit good);
    int sent;
    int words;
    logic [31:0] data;
    logic [3:0] ctl;
    int lanes;

    put_start();
    put_word({XG_SFD, XG_PRE, XG_PRE, XG_PRE}, 4'b0000);

    sent  = (end_kind == END_TERM) ? frame.size() : cut;
    words = sent / 4;
    for (int w = 0; w < words; w++) begin
      data = 32'h0;
      ctl  = 4'h0;
      for (int l = 0; l < 4; l++) begin
        data[8*l+:8] = frame[4*w+l];
        if (4 * w + l == error_at) begin
          data[8*l+:8] = XG_ERROR;
          ctl[l] = 1'b1;
        end
      end
      put_word(data, ctl);
      expect_beat(data, 4'hF, w == 0, 1'b0);
    end

    if (end_kind == END_TERM || end_kind == END_IDLE) begin
      lanes = sent % 4;
      data  = 32'h0707_0707;
      ctl   = 4'hF;
      for (int l = 0; l < lanes; l++) begin
        data[8*l+:8] = frame[4*words+l];
        ctl[l] = 1'b0;
        if (4 * words + l == error_at) begin
          data[8*l+:8] = XG_ERROR;
          ctl[l] = 1'b1;
        end
      end
      if (end_kind == END_TERM) data[8*lanes+:8] = XG_TERM;
      put_word(data, ctl);
      expect_beat(data, 4'((1 << lanes) - 1), words == 0, 1'b1);
      expect_verdict(good);
    end

    if (end_kind == END_START) begin
      abort_pending = 1;
      abort_sof = (sent == 0);
    end
  endtask

  task automatic send_new_frame(input int len, input bit bad_fcs, input int end_kind, input int cut,
                                input int error_at, input bit good);
    byte unsigned frame[$];
    make_frame(frame, len, bad_fcs);
    send_frame(frame, end_kind, cut, error_at, good);
  endtask

  // Soft reset asserted at the next falling edge, which ends the frame in
  // flight. The line is valid, or valid at random.
  task automatic assert_soft_reset(input bit random_valid);
    @(negedge clk);
    soft_rst = 1'b1;
    xg_rx_valid = random_valid ? 1'($urandom_range(1)) : 1'b1;
    xg_rxd = $urandom;
    xg_rxc = 4'h0;
    expect_beat(32'h0, 4'h0, 1'b0, 1'b1);
    expect_verdict(1'b0);
  endtask

  // Soft reset in mid-frame. The frame must have been sent with END_SOFT.
  task automatic soft_reset(input int hold, input int leftover_words);
    assert_soft_reset(1'b1);
    for (int i = 1; i < hold; i++) begin
      @(negedge clk);
      xg_rx_valid = 1'b1;
      xg_rxd = {XG_PRE, XG_PRE, XG_PRE, XG_START};
      xg_rxc = 4'b0001;
    end
    @(negedge clk);
    soft_rst = 1'b0;
    xg_rx_valid = 1'b0;
    for (int i = 0; i < leftover_words; i++) begin
      @(negedge clk);
      xg_rx_valid = 1'b1;
      xg_rxd = $urandom;
      xg_rxc = (i == leftover_words - 1) ? 4'b1110 : 4'b0000;
      if (i == leftover_words - 1) xg_rxd[31:8] = 24'h0707FD;
    end
  endtask

  // Start word presented in the very first cycle after the soft reset falls.
  task automatic soft_reset_then_frame(input int hold);
    assert_soft_reset(1'b0);
    for (int i = 1; i < hold; i++) @(negedge clk);
    release_soft = 1;
    send_new_frame(80, 0, END_TERM, 0, -1, 1);
  endtask

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  // start stamps: the slot of each frame's tag holds the stamp of its Start
  always @(posedge clk) begin
    stamp <= stamp + 1'b1;
    if (rst_n && !soft_rst && xg_rx_valid && xg_rxc[0] && xg_rxd[7:0] == XG_START)
      start_stamp <= stamp;
    if (rst_n && rx_valid && rx_beat[BT_SOF] && rx_beat[BT_BE_LSB+:4] != 4'h0) begin
      if (sof_stamp[rx_beat[BT_TAG_LSB+:2]*STAMP_W+:STAMP_W] != start_stamp)
        $fatal(
            1,
            "start stamp of tag %0d: %0d, expected %0d",
            rx_beat[BT_TAG_LSB+:8],
            sof_stamp[rx_beat[BT_TAG_LSB+:2]*STAMP_W+:STAMP_W],
            start_stamp
        );
      stamps_checked++;
    end
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst_n) begin
      if (exp_beats.size() > 0 && exp_beats[0].cyc < cyc)
        $fatal(1, "missing beat due at %0d (now %0d)", exp_beats[0].cyc, cyc);
      if (rx_valid && $test$plusargs("trace"))
        $display("%0d got beat be %b eof %b", cyc, rx_beat[BT_BE_LSB+:4], rx_beat[BT_EOF]);
      if (rx_valid) begin
        beat_t e;
        if (exp_beats.size() == 0) $fatal(1, "unexpected beat at %0d", cyc);
        e = exp_beats.pop_front();
        if (e.cyc != cyc) $fatal(1, "beat at %0d, expected at %0d", cyc, e.cyc);
        if (rx_beat[BT_BE_LSB+:4] != e.be || rx_beat[BT_SOF] != e.sof ||
            rx_beat[BT_EOF] != e.eof || rx_beat[BT_TAG_LSB+:8] != e.tag)
          $fatal(
              1,
              "beat flags at %0d: be %h sof %b eof %b tag %0d, expected %h %b %b %0d",
              cyc,
              rx_beat[BT_BE_LSB+:4],
              rx_beat[BT_SOF],
              rx_beat[BT_EOF],
              rx_beat[BT_TAG_LSB+:8],
              e.be,
              e.sof,
              e.eof,
              e.tag
          );
        for (int l = 0; l < 4; l++)
        if (e.be[l] && rx_beat[8*l+:8] != e.data[8*l+:8])
          $fatal(
              1,
              "beat data lane %0d at %0d: %h, expected %h",
              l,
              cyc,
              rx_beat[8*l+:8],
              e.data[8*l+:8]
          );
        beats_seen++;
      end
      if (exp_verdicts.size() > 0 && exp_verdicts[0].deadline < cyc)
        $fatal(1, "missing verdict due by %0d", exp_verdicts[0].deadline);
      if (rx_vd_valid) begin
        verdict_t v;
        if (exp_verdicts.size() == 0) $fatal(1, "unexpected verdict at %0d", cyc);
        v = exp_verdicts.pop_front();
        if (rx_vd[VD_GOOD] != v.good || rx_vd[VD_TAG_LSB+:8] != v.tag)
          $fatal(
              1,
              "verdict at %0d: good %b tag %0d, expected %b %0d",
              cyc,
              rx_vd[VD_GOOD],
              rx_vd[VD_TAG_LSB+:8],
              v.good,
              v.tag
          );
        if (!rx_frame || rx_bad != !v.good) $fatal(1, "frame counters wrong at %0d", cyc);
        verdicts_seen++;
        if (v.good) good_seen++;
      end else if (rx_frame || rx_bad) begin
        $fatal(1, "counter pulse without verdict at %0d", cyc);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    byte unsigned frame[$];
    int len;
    int kind;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    put_idle(3);

    // good frames, every terminate lane
    for (int i = 0; i < 24; i++) begin
      send_new_frame(64 + i, 0, END_TERM, 0, -1, 1);
      put_idle($urandom_range(3));
    end

    // length limits
    send_new_frame(63, 0, END_TERM, 0, -1, 0);
    send_new_frame(60, 0, END_TERM, 0, -1, 0);
    send_new_frame(1522, 0, END_TERM, 0, -1, 1);
    send_new_frame(1523, 0, END_TERM, 0, -1, 0);
    put_idle(2);
    max_len = 16'd200;
    send_new_frame(200, 0, END_TERM, 0, -1, 1);
    send_new_frame(201, 0, END_TERM, 0, -1, 0);
    send_new_frame(900, 0, END_TERM, 0, -1, 0);
    put_idle(2);
    max_len = 16'd1522;

    // bad FCS and error characters
    send_new_frame(100, 1, END_TERM, 0, -1, 0);
    send_new_frame(100, 0, END_TERM, 0, 37, 0);
    send_new_frame(101, 0, END_TERM, 0, 100, 0);
    send_new_frame(66, 0, END_TERM, 0, 0, 0);

    // frames cut by idle and by a new start
    send_new_frame(120, 0, END_IDLE, 53, -1, 0);
    send_new_frame(120, 0, END_IDLE, 52, -1, 0);
    send_new_frame(120, 0, END_START, 48, -1, 0);
    send_new_frame(70, 0, END_TERM, 0, -1, 1);

    // whole frame with a valid FCS but no terminate
    send_new_frame(101, 0, END_IDLE, 101, -1, 0);
    send_new_frame(100, 0, END_START, 100, -1, 0);
    send_new_frame(100, 0, END_SOFT, 100, -1, 0);
    soft_reset(1, 0);

    // start followed by idle only
    put_word({XG_PRE, XG_PRE, XG_PRE, XG_START}, 4'b0001);
    put_idle(2);

    // soft reset mid-frame, line keeps sending the old frame
    send_new_frame(200, 0, END_SOFT, 40, -1, 0);
    soft_reset(3, 4);
    put_idle(2);
    send_new_frame(64, 0, END_TERM, 0, -1, 1);

    // soft reset mid-frame, next start in the first cycle after it
    send_new_frame(200, 0, END_SOFT, 60, -1, 0);
    soft_reset_then_frame(2);
    send_new_frame(200, 0, END_SOFT, 12, -1, 0);
    soft_reset_then_frame(1);

    // reset in mid-frame, start word in the first cycle after release
    send_new_frame(300, 0, END_SOFT, 100, -1, 0);
    @(negedge clk);
    rst_n = 1'b0;
    xg_rx_valid = 1'b1;
    xg_rxd = 32'h1234_5678;
    xg_rxc = 4'h0;
    exp_beats = {};
    exp_verdicts = {};
    ref_tag = 8'd0;
    repeat (3) @(negedge clk);
    release_reset = 1;
    send_new_frame(90, 0, END_TERM, 0, -1, 1);

    // random mix
    for (int i = 0; i < 400; i++) begin
      kind = $urandom_range(9);
      len = $urandom_range(40, 400);
      gap_percent = $urandom_range(40);
      make_frame(frame, len, kind == 0);
      case (kind)
        0: send_frame(frame, END_TERM, 0, -1, 0);
        1: send_frame(frame, END_TERM, 0, $urandom_range(len - 1), 0);
        2: send_frame(frame, END_IDLE, $urandom_range(1, len - 1), -1, 0);
        3: send_frame(frame, END_START, 4 * $urandom_range(1, (len - 1) / 4), -1, 0);
        default: send_frame(frame, END_TERM, 0, -1, len >= 64);
      endcase
      if (kind != 3) put_idle($urandom_range(2));
    end
    // a start word closes a frame left open by the last random case
    put_start();
    put_idle(8);

    repeat (10) @(posedge clk);
    if (exp_beats.size() != 0 || exp_verdicts.size() != 0) $fatal(1, "expected records left over");
    if (stamps_checked < 300) $fatal(1, "too few start stamps checked: %0d", stamps_checked);
    if (good_seen < 100 || verdicts_seen - good_seen < 100)
      $fatal(
          1, "too few frames of a kind: %0d good, %0d bad", good_seen, verdicts_seen - good_seen
      );
    $display("PASS tb_rxmac beats=%0d frames=%0d good=%0d bad=%0d", beats_seen, verdicts_seen,
             good_seen, verdicts_seen - good_seen);
    $finish;
  end

endmodule
