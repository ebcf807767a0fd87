// ============================================================================
// tb_txb.sv : order frame builder unit test
// ============================================================================

module tb_txb;

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // ==========================================================================
  // Setup
  // ==========================================================================
  // The second order port is used so that its sessions do not start at 0.
  localparam PORT = UT_FEED_PORTS + 1;
  localparam SPP = UT_SESSIONS / UT_ORDER_PORTS;
  localparam SBASE = (PORT - UT_FEED_PORTS) * SPP;
  localparam MAXF = 1024;
  localparam WATCHDOG = 400000;
  localparam MIN_IPG = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_rst = 1'b0;
  logic gr_valid = 1'b0;
  logic [GR_W-1:0] gr = '0;
  logic tx_ready = 1'b1;
  logic cfg_req = 1'b0;
  logic [CFG_W-1:0] cfg = '0;

  wire ready;
  wire [31:0] txd;
  wire [3:0] txc;
  wire cfg_ack;
  wire cfg_err;
  wire [CFG_DATA_W-1:0] cfg_rdata;
  wire stx_valid;
  wire [STX_W-1:0] stx;
  wire rel_valid;
  wire [REL_W-1:0] rel;
  wire tx_frame;

  always #5 clk = ~clk;

  ut_txb #(
      .PORT(PORT)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_rst_i   (soft_rst),
      .gr_valid_i   (gr_valid),
      .gr_i         (gr),
      .ready_o      (ready),
      .xg_txd_o     (txd),
      .xg_txc_o     (txc),
      .xg_tx_ready_i(tx_ready),
      .cfg_req_i    (cfg_req),
      .cfg_i        (cfg),
      .cfg_ack_o    (cfg_ack),
      .cfg_err_o    (cfg_err),
      .cfg_rdata_o  (cfg_rdata),
      .stx_valid_o  (stx_valid),
      .stx_o        (stx),
      .rel_valid_o  (rel_valid),
      .rel_o        (rel),
      .tx_frame_o   (tx_frame)
  );

  // A feed line port on the same configuration bus holds no templates or
  // sessions and stays idle.
  wire feed_ready;
  wire [31:0] feed_txd;
  wire [3:0] feed_txc;
  wire feed_cfg_ack;
  wire feed_cfg_err;
  wire [CFG_DATA_W-1:0] feed_cfg_rdata;
  wire feed_stx_valid;
  wire [STX_W-1:0] feed_stx;
  wire feed_rel_valid;
  wire [REL_W-1:0] feed_rel;
  wire feed_tx_frame;

  ut_txb #(
      .PORT(0)
  ) feed_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_rst_i   (1'b0),
      .gr_valid_i   (1'b0),
      .gr_i         (gr),
      .ready_o      (feed_ready),
      .xg_txd_o     (feed_txd),
      .xg_txc_o     (feed_txc),
      .xg_tx_ready_i(tx_ready),
      .cfg_req_i    (cfg_req),
      .cfg_i        (cfg),
      .cfg_ack_o    (feed_cfg_ack),
      .cfg_err_o    (feed_cfg_err),
      .cfg_rdata_o  (feed_cfg_rdata),
      .stx_valid_o  (feed_stx_valid),
      .stx_o        (feed_stx),
      .rel_valid_o  (feed_rel_valid),
      .rel_o        (feed_rel),
      .tx_frame_o   (feed_tx_frame)
  );

  // ==========================================================================
  // Reference arithmetic
  // ==========================================================================
  // CRC-32 in its MSB-first form on bit-reversed input, a different
  // formulation from the design's reflected one.
  function automatic logic [31:0] reflect32(input logic [31:0] value);
    logic [31:0] result;
    for (int i = 0; i < 32; i++) result[i] = value[31-i];
    return result;
  endfunction

  function automatic logic [31:0] crc_step(input logic [31:0] crc, input logic [7:0] data);
    logic feedback;
    for (int i = 0; i < 8; i++) begin
      feedback = crc[31] ^ data[i];
      crc = {crc[30:0], 1'b0};
      if (feedback) crc = crc ^ 32'h04C1_1DB7;
    end
    return crc;
  endfunction

  logic [7:0] frame_buf[0:255];

  function automatic logic [31:0] fcs_of(input int len);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < len; i++) crc = crc_step(crc, frame_buf[i]);
    return reflect32(crc) ^ 32'hFFFF_FFFF;
  endfunction

  function automatic logic [31:0] ones_add(input logic [31:0] sum, input logic [15:0] word);
    sum = sum + word;
    sum = (sum & 32'hFFFF) + (sum >> 16);
    return sum;
  endfunction

  // ones-complement sum of frame_buf[first .. first+len-1], odd byte padded
  function automatic logic [15:0] buf_sum(input logic [31:0] start, input int first, input int len);
    logic [31:0] sum = start;
    for (int i = 0; i < len; i += 2) begin
      sum = ones_add(sum, {frame_buf[first+i], (i + 1 < len) ? frame_buf[first+i+1] : 8'h00});
    end
    return sum[15:0];
  endfunction

  // TCP pseudo header from the IPv4 header in frame_buf
  function automatic logic [15:0] pseudo_sum(input int tcp_len);
    logic [31:0] sum = 0;
    for (int i = 26; i < 34; i += 2) sum = ones_add(sum, {frame_buf[i], frame_buf[i+1]});
    sum = ones_add(sum, 16'h0006);
    sum = ones_add(sum, tcp_len[15:0]);
    return sum[15:0];
  endfunction

  // ==========================================================================
  // Templates
  // ==========================================================================
  logic [7:0] tmpl_mem[0:UT_TEMPLATES-1][0:UT_TEMPLATE_BYTES-1];

  task automatic put32(input int offset, input logic [31:0] value);
    frame_buf[offset]   = value[31:24];
    frame_buf[offset+1] = value[23:16];
    frame_buf[offset+2] = value[15:8];
    frame_buf[offset+3] = value[7:0];
  endtask

  task automatic build_template(input int t, input int len, input int price_off, input int qty_off,
                                input int clord_off);
    logic [15:0] sum;
    for (int i = 0; i < UT_TEMPLATE_BYTES; i++) frame_buf[i] = 8'($urandom);
    put32(0, 32'h0200_0000);
    frame_buf[4] = 8'h00;
    frame_buf[5] = 8'(t);
    put32(6, 32'h02AA_BBCC);
    frame_buf[10] = 8'hDD;
    frame_buf[11] = 8'(PORT);
    frame_buf[12] = 8'h08;
    frame_buf[13] = 8'h00;
    frame_buf[14] = 8'h45;
    frame_buf[15] = 8'h00;
    frame_buf[16] = 8'((len - 14) >> 8);
    frame_buf[17] = 8'(len - 14);
    frame_buf[18] = 8'h12;
    frame_buf[19] = 8'(t);
    frame_buf[20] = 8'h40;
    frame_buf[21] = 8'h00;
    frame_buf[22] = 8'h40;
    frame_buf[23] = 8'h06;
    frame_buf[24] = 8'h00;
    frame_buf[25] = 8'h00;
    put32(26, {8'd10, 8'd0, 8'd0, 8'(PORT)});
    put32(30, {8'd10, 8'd1, 8'(t), 8'd1});
    sum = buf_sum(0, 14, 20);
    frame_buf[24] = ~sum[15:8];
    frame_buf[25] = ~sum[7:0];
    frame_buf[34] = 8'h40;
    frame_buf[35] = 8'(t);
    frame_buf[36] = 8'h1F;
    frame_buf[37] = 8'h90;
    frame_buf[46] = 8'h50;
    frame_buf[47] = 8'h18;
    frame_buf[52] = 8'h00;
    frame_buf[53] = 8'h00;
    frame_buf[TD_LEN] = 8'(len);
    frame_buf[TD_PRICE_OFF] = 8'(price_off);
    frame_buf[TD_QTY_OFF] = 8'(qty_off);
    frame_buf[TD_CLORD_OFF] = 8'(clord_off);
    for (int i = 0; i < UT_TEMPLATE_BYTES; i++) tmpl_mem[t][i] = frame_buf[i];

    // Partial sum with the patched fields as zero. The template itself keeps
    // random bytes there, which the builder must overwrite.
    put32(TCP_SEQ_OFF, 0);
    put32(TCP_ACK_OFF, 0);
    frame_buf[TCP_WIN_OFF]   = 8'h00;
    frame_buf[TCP_WIN_OFF+1] = 8'h00;
    frame_buf[TCP_SUM_OFF]   = 8'h00;
    frame_buf[TCP_SUM_OFF+1] = 8'h00;
    put32(price_off, 0);
    put32(qty_off, 0);
    put32(clord_off, 0);
    sum = buf_sum({16'd0, pseudo_sum(len - 34)}, 34, len - 34);
    tmpl_mem[t][TCP_SUM_OFF] = sum[15:8];
    tmpl_mem[t][TCP_SUM_OFF+1] = sum[7:0];
  endtask

  // ==========================================================================
  // Session model and expected frames
  // ==========================================================================
  logic [31:0] m_snd[0:UT_SESSIONS-1];
  logic [31:0] m_ack[0:UT_SESSIONS-1];
  logic [15:0] m_win[0:UT_SESSIONS-1];
  logic [31:0] m_clord[0:UT_SESSIONS-1];

  logic [7:0] exp_bytes[0:MAXF-1][0:131];
  int exp_len[MAXF];
  int exp_session[MAXF];
  logic [31:0] exp_seq[MAXF];
  logic [31:0] exp_clord[MAXF];
  logic [31:0] exp_price[MAXF];
  logic [31:0] exp_qty[MAXF];
  int exp_strat[MAXF];
  int exp_rslot[MAXF];
  bit exp_side[MAXF];
  bit exp_abort[MAXF];
  bit exp_no_start[MAXF];
  int exp_error_cycle[MAXF];
  bit exp_dropped[MAXF];
  int n_grants = 0;
  int grant_cycle[MAXF];

  task automatic build_expected(input int g, input int t, input int session);
    int len;
    int price_off;
    int qty_off;
    int clord_off;
    logic [15:0] sum;
    logic [31:0] fcs;
    len = tmpl_mem[t][TD_LEN];
    price_off = tmpl_mem[t][TD_PRICE_OFF];
    qty_off = tmpl_mem[t][TD_QTY_OFF];
    clord_off = tmpl_mem[t][TD_CLORD_OFF];
    for (int i = 0; i < len; i++) frame_buf[i] = tmpl_mem[t][i];
    put32(TCP_SEQ_OFF, m_snd[session]);
    put32(TCP_ACK_OFF, m_ack[session]);
    frame_buf[TCP_WIN_OFF]   = m_win[session][15:8];
    frame_buf[TCP_WIN_OFF+1] = m_win[session][7:0];
    put32(price_off, exp_price[g]);
    put32(qty_off, exp_qty[g]);
    put32(clord_off, m_clord[session]);

    // TCP checksum from scratch over pseudo header and the whole segment
    frame_buf[TCP_SUM_OFF] = 8'h00;
    frame_buf[TCP_SUM_OFF+1] = 8'h00;
    sum = ~buf_sum({16'd0, pseudo_sum(len - 34)}, 34, len - 34);
    frame_buf[TCP_SUM_OFF] = sum[15:8];
    frame_buf[TCP_SUM_OFF+1] = sum[7:0];
    fcs = fcs_of(len);
    for (int i = 0; i < len; i++) exp_bytes[g][i] = frame_buf[i];
    for (int i = 0; i < 4; i++) exp_bytes[g][len+i] = fcs[8*i+:8];
    exp_len[g]       = len;
    exp_session[g]   = session;
    exp_seq[g]       = m_snd[session];
    exp_clord[g]     = m_clord[session];

    // reservation
    m_snd[session]   = m_snd[session] + 32'(len - TCP_PAYLOAD_OFF);
    m_clord[session] = m_clord[session] + 1;
  endtask

  // ==========================================================================
  // Cycle driver
  // ==========================================================================
  // Every input is driven at the falling edge. ready_o is read after the
  // soft reset of the cycle is applied.
  int cyc = 0;
  int ready_mode = 0;  // 0 always, 1 random, 2 held low
  int ready_low_pct = 25;
  int soft_from = -1;
  int soft_until = -1;
  bit req_pending = 0;
  int req_tmpl;
  int req_session;
  logic [GR_W-1:0] req_gr;
  int req_cycle;
  bit req_ready;
  bit prev_tx_ready = 1'b1;
  logic [31:0] prev_txd;
  logic [3:0] prev_txc;
  int start_wait_grant = -1;
  int adv_count = 0;
  int first_cycle_after_reset = -1;
  bit prev_rst_n = 1'b0;

  task automatic fail(input string msg);
    $display("FAIL tb_txb cycle %0d: %s", cyc, msg);
    $fatal(1, msg);
  endtask

  always @(negedge clk) begin
    cyc++;
    if (cyc > WATCHDOG) fail("watchdog");
    soft_rst <= (cyc >= soft_from) && (cyc < soft_until);
    case (ready_mode)
      0: tx_ready <= 1'b1;
      1: tx_ready <= ($urandom_range(99) >= ready_low_pct);
      default: tx_ready <= 1'b0;
    endcase
    #1;
    if (rst_n && !prev_rst_n) first_cycle_after_reset = cyc;
    prev_rst_n = rst_n;
    adv_count += int'(prev_tx_ready);

    // pins hold while the PCS is not ready
    if (rst_n && !prev_tx_ready && (txd !== prev_txd || txc !== prev_txc))
      fail("word changed while not taken");
    if (soft_rst && ready) fail("ready during soft reset");
    if (!rst_n && ready) fail("ready during reset");
    if (!rst_n && (txd !== 32'h0707_0707 || txc !== 4'hF)) fail("pins not idle in reset");
    if (feed_ready || feed_stx_valid || feed_rel_valid || feed_tx_frame ||
        feed_txd !== 32'h0707_0707 || feed_txc !== 4'hF)
      fail("feed port not idle");

    // grant
    gr_valid <= 1'b0;
    if (req_pending && ready && rst_n) begin
      gr_valid <= 1'b1;
      gr       <= req_gr;
      req_cycle   = cyc;
      req_ready   = tx_ready;
      req_pending = 0;
      adv_count   = 0;
    end
    monitor_word();
    prev_tx_ready = tx_ready;
    prev_txd = txd;
    prev_txc = txc;
  end

  task automatic do_grant(input int t, input int session, output int g);
    g = n_grants;
    n_grants++;
    exp_price[g] = $urandom;
    exp_qty[g] = $urandom_range(1, 100000);
    exp_strat[g] = $urandom_range(UT_STRATS - 1);
    exp_rslot[g] = $urandom_range(UT_RISK_SLOTS - 1);
    exp_side[g] = 1'($urandom);
    exp_abort[g] = 0;
    exp_no_start[g] = 0;
    exp_error_cycle[g] = -1;
    exp_dropped[g] = 0;
    req_gr = '0;
    req_gr[GR_ORD_LSB+ORD_STRAT_LSB+:STRAT_W] = 4'(exp_strat[g]);
    req_gr[GR_ORD_LSB+ORD_TMPL_LSB+:TMPL_W] = 7'(t);
    req_gr[GR_ORD_LSB+ORD_SIDE] = exp_side[g];
    req_gr[GR_ORD_LSB+ORD_PRICE_LSB+:PRICE_W] = exp_price[g];
    req_gr[GR_ORD_LSB+ORD_QTY_LSB+:QTY_W] = exp_qty[g];
    req_gr[GR_ORD_LSB+ORD_RSLOT_LSB+:RSLOT_W] = 10'(exp_rslot[g]);
    req_gr[GR_ORD_LSB+ORD_INSTR_LSB+:INSTR_W] = 14'($urandom);
    req_gr[GR_SESSION_LSB+:SESSION_W] = 4'(session);
    req_gr[GR_KIND_LSB+:2] = KIND_ORDER;
    build_expected(g, t, session);
    req_pending = 1;
    while (req_pending) @(posedge clk);
    grant_cycle[g]   = req_cycle;
    start_wait_grant = g;
  endtask

  // roll the model back for an aborted frame
  task automatic expect_abort(input int g, input int error_cycle);
    exp_abort[g] = 1;
    exp_error_cycle[g] = error_cycle;
    m_snd[exp_session[g]] = exp_seq[g];
    m_clord[exp_session[g]] = exp_clord[g];
  endtask

  // ==========================================================================
  // Pin monitor
  // ==========================================================================
  int mon_state = 0;  // 0 idle, 1 preamble, 2 data
  logic [7:0] rx_bytes[0:255];
  int rx_len;
  int rx_frame = 0;
  int ipg_count = 100;
  int frames_good = 0;
  int frames_aborted = 0;
  int start_cycle;

  function automatic int next_wire_frame(input int from);
    int g = from;
    while (g < n_grants && (exp_no_start[g] || exp_dropped[g])) g++;
    return g;
  endfunction

  task automatic frame_end(input bit aborted);
    int g;
    g = next_wire_frame(rx_frame);
    if (g >= n_grants) fail("frame on the wire without a grant");
    if (aborted != exp_abort[g])
      fail($sformatf("frame %0d abort %0d, expected %0d", g, aborted, exp_abort[g]));
    if (aborted) begin
      if (exp_error_cycle[g] != -2 && cyc != exp_error_cycle[g])
        fail($sformatf(
             "frame %0d error character in cycle %0d, expected %0d", g, cyc, exp_error_cycle[g]));
      for (int i = 0; i < rx_len; i++)
      if (rx_bytes[i] !== exp_bytes[g][i]) fail($sformatf("aborted frame %0d byte %0d", g, i));
      frames_aborted++;
    end else begin
      if (rx_len != exp_len[g] + 4)
        fail($sformatf("frame %0d length %0d, expected %0d", g, rx_len, exp_len[g] + 4));
      for (int i = 0; i < rx_len; i++)
      if (rx_bytes[i] !== exp_bytes[g][i])
        fail($sformatf(
             "frame %0d byte %0d is %02x, expected %02x", g, i, rx_bytes[i], exp_bytes[g][i]));

      // the received segment must also check out on its own
      for (int i = 0; i < rx_len; i++) frame_buf[i] = rx_bytes[i];
      if (buf_sum({16'd0, pseudo_sum(exp_len[g] - 34)}, 34, exp_len[g] - 34) != 16'hFFFF)
        fail($sformatf("frame %0d TCP checksum does not verify", g));
      if (buf_sum(0, 14, 20) != 16'hFFFF) fail("IPv4 checksum does not verify");
      frames_good++;
    end
    rx_frame = g + 1;
  endtask

  task automatic monitor_word();
    logic [7:0] lane_byte;
    bit lane_ctrl;
    if (!rst_n) begin
      mon_state = 0;
      ipg_count = 100;
      return;
    end

    // start character due one cycle after the grant was taken
    if (start_wait_grant >= 0 && mon_state == 0 && prev_tx_ready && cyc > grant_cycle[start_wait_grant] &&
        !exp_no_start[start_wait_grant] && !exp_dropped[start_wait_grant]) begin
      if (!(txc[0] && txd[7:0] == XG_START))
        fail($sformatf("start of grant %0d missing in cycle %0d", start_wait_grant, cyc));
    end
    if (!tx_ready) return;

    for (int lane = 0; lane < 4; lane++) begin
      lane_byte = txd[8*lane+:8];
      lane_ctrl = txc[lane];
      if (lane_ctrl && lane_byte == XG_START && lane != 0) fail("start outside lane 0");
    end

    case (mon_state)
      0: begin
        if (txc[0] && txd[7:0] == XG_START) begin
          if (txc[3:1] != 3'b000 || txd[31:8] != 24'h555555) fail("bad start word");
          if (ipg_count < MIN_IPG) fail($sformatf("gap of %0d bytes", ipg_count));
          mon_state = 1;
          rx_len = 0;
          start_cycle = cyc;
          start_wait_grant = -1;
        end else begin
          for (int lane = 0; lane < 4; lane++) begin
            if (!txc[lane] || (txd[8*lane+:8] != XG_IDLE && txd[8*lane+:8] != XG_TERM))
              fail("bad idle word");
          end
          ipg_count += 4;
        end
      end
      1: begin
        if (txc == 4'hF && txd[7:0] == XG_ERROR) begin
          frame_end(1);
          mon_state = 0;
          ipg_count = 3;
        end else begin
          if (txc != 4'h0 || txd != 32'hD555_5555) fail("bad preamble word");
          mon_state = 2;
        end
      end
      default: begin
        for (int lane = 0; lane < 4; lane++) begin
          lane_byte = txd[8*lane+:8];
          lane_ctrl = txc[lane];
          if (mon_state == 2) begin
            if (!lane_ctrl) begin
              rx_bytes[rx_len] = lane_byte;
              rx_len++;
              if (rx_len > 200) fail("runaway frame");
            end else if (lane_byte == XG_TERM || lane_byte == XG_ERROR) begin
              // Terminate itself counts toward the gap, an Error character does not
              frame_end(lane_byte == XG_ERROR);
              mon_state = 3;
              ipg_count = (lane_byte == XG_TERM) ? 4 - lane : 3 - lane;
            end else begin
              fail("unexpected control character in a frame");
            end
          end else begin
            if (!lane_ctrl || lane_byte != XG_IDLE) begin
              if (!(lane_byte == XG_TERM && lane == 1 && txd[7:0] == XG_ERROR))
                fail("bad character after Terminate");
            end
          end
        end
        if (mon_state == 3) mon_state = 0;
      end
    endcase
  endtask

  // ==========================================================================
  // Record monitor
  // ==========================================================================
  int stx_count = 0;
  int rel_count = 0;
  int tx_frame_count = 0;

  always @(negedge clk) begin
    int g;
    if (rst_n && stx_valid) begin
      g = stx_count;
      while (g < n_grants && exp_dropped[g]) g++;
      if (g >= n_grants) fail("session record without a grant");
      if (stx[STX_SESSION_LSB+:SESSION_W] != 4'(exp_session[g])) fail("record session");
      if (stx[STX_SEQ_LSB+:SEQ_W] != exp_seq[g])
        fail($sformatf(
             "record %0d sequence %08x, expected %08x", g, stx[STX_SEQ_LSB+:SEQ_W], exp_seq[g]));
      if (stx[STX_LEN_LSB+:16] != 16'(exp_len[g] - TCP_PAYLOAD_OFF)) fail("record length");
      if (stx[STX_STRAT_LSB+:STRAT_W] != 4'(exp_strat[g])) fail("record strategy");
      if (stx[STX_KIND_LSB+:2] != KIND_ORDER) fail("record kind");
      if (stx[STX_ABORT] != exp_abort[g]) fail($sformatf("record %0d abort flag", g));
      if (stx[STX_PRICE_LSB+:PRICE_W] != exp_price[g]) fail("record price");
      if (stx[STX_QTY_LSB+:QTY_W] != exp_qty[g]) fail("record quantity");
      if (stx[STX_CLORD_LSB+:32] != exp_clord[g]) fail("record client order ID");
      if (rel_valid != exp_abort[g]) fail("release does not match the abort flag");
      if (tx_frame == exp_abort[g]) fail("frame pulse does not match the abort flag");
      if (rel_valid) begin
        if (rel[REL_STRAT_LSB+:STRAT_W] != 4'(exp_strat[g])) fail("release strategy");
        if (rel[REL_RSLOT_LSB+:RSLOT_W] != 10'(exp_rslot[g])) fail("release risk slot");
        if (rel[REL_SIDE] != exp_side[g]) fail("release side");
        if (rel[REL_QTY_LSB+:QTY_W] != exp_qty[g]) fail("release quantity");
        rel_count++;
      end
      stx_count = g + 1;
    end else if (rst_n && (rel_valid || tx_frame)) begin
      fail("release or frame pulse without a record");
    end
    if (rst_n && tx_frame) tx_frame_count++;
  end

  // ==========================================================================
  // Host configuration
  // ==========================================================================
  task automatic cfg_access(input bit write, input logic [3:0] table_id, input int index,
                            input bit admin, input int unit, input logic [CFG_DATA_W-1:0] data,
                            output bit err, output logic [CFG_DATA_W-1:0] rdata,
                            input bit expect_ack = 1, input bit now = 0);
    int wait_cycles = 0;
    if (!now) @(negedge clk);
    cfg <= '0;
    cfg[CFG_WRITE] <= write;
    cfg[CFG_TABLE_LSB+:4] <= table_id;
    cfg[CFG_INDEX_LSB+:16] <= 16'(index);
    cfg[CFG_STRAT_LSB+:STRAT_W] <= 4'(3);
    cfg[CFG_ADMIN] <= admin;
    cfg[CFG_UNIT_LSB+:5] <= 5'(unit);
    cfg[CFG_DATA_LSB+:CFG_DATA_W] <= data;
    cfg_req <= 1'b1;
    do begin
      @(negedge clk);
      #2;
      wait_cycles++;
      if (wait_cycles > 300) begin
        if (!expect_ack) begin
          cfg_req <= 1'b0;
          err   = 0;
          rdata = '0;
          return;
        end
        fail("configuration request never acknowledged");
      end
    end while (!cfg_ack);
    if (!expect_ack) fail("request for another unit acknowledged");
    err   = cfg_err;
    rdata = cfg_rdata;
    if (write && cfg_rdata != '0) fail("read data on a write acknowledge");
    @(negedge clk);
    cfg_req <= 1'b0;
    #2;
    if (cfg_ack) fail("acknowledge longer than one cycle");
  endtask

  always @(negedge clk) begin
    #3;
    if (!cfg_ack && (cfg_err || cfg_rdata != '0)) fail("response outside acknowledge");
    if (!feed_cfg_ack && (feed_cfg_err || feed_cfg_rdata != '0))
      fail("feed port response outside acknowledge");
    if (feed_cfg_ack && cfg_ack) fail("two units acknowledged");
  end

  // every request to the feed port is refused
  task automatic feed_refused(input bit write, input logic [3:0] table_id, input int index);
    int wait_cycles = 0;
    @(negedge clk);
    cfg <= '0;
    cfg[CFG_WRITE] <= write;
    cfg[CFG_TABLE_LSB+:4] <= table_id;
    cfg[CFG_INDEX_LSB+:16] <= 16'(index);
    cfg[CFG_ADMIN] <= 1'b1;
    cfg[CFG_UNIT_LSB+:5] <= CFG_UNIT_TXB;
    cfg_req <= 1'b1;
    do begin
      @(negedge clk);
      #2;
      if (++wait_cycles > 50) fail("feed port never answered");
    end while (!feed_cfg_ack);
    if (!feed_cfg_err) fail("feed port accepted a table request");
    @(negedge clk);
    cfg_req <= 1'b0;
  endtask

  task automatic write_template(input int t);
    bit err;
    logic [CFG_DATA_W-1:0] data;
    logic [CFG_DATA_W-1:0] rdata;
    for (int chunk = 0; chunk < 4; chunk++) begin
      data = '0;
      for (int i = 0; i < 32; i++) data[8*i+:8] = tmpl_mem[t][32*chunk+i];
      cfg_access(1, TBL_TXB_TEMPLATE, t * 4 + chunk, 1, CFG_UNIT_TXB + PORT, data, err, rdata);
      if (err) fail("template write refused");
    end
  endtask

  task automatic check_template(input int t);
    bit err;
    logic [CFG_DATA_W-1:0] rdata;
    for (int chunk = 0; chunk < 4; chunk++) begin
      cfg_access(0, TBL_TXB_TEMPLATE, t * 4 + chunk, 1, CFG_UNIT_TXB + PORT, '0, err, rdata);
      if (err) fail("template read refused");
      for (int i = 0; i < 32; i++)
      if (rdata[8*i+:8] != tmpl_mem[t][32*chunk+i]) fail("template read back");
      if (rdata[CFG_DATA_W-1:256] != '0) fail("template read upper bits");
    end
  endtask

  task automatic write_session(input int s, input logic [3:0] mask, input logic [31:0] snd,
                               input logic [31:0] ack, input logic [15:0] win,
                               input logic [31:0] clord);
    bit err;
    logic [CFG_DATA_W-1:0] data = '0;
    logic [CFG_DATA_W-1:0] rdata;
    data[SS_SND_NXT_LSB+:32] = snd;
    data[SS_ACK_LSB+:32] = ack;
    data[SS_WINDOW_LSB+:16] = win;
    data[SS_CLORD_LSB+:32] = clord;
    data[SS_MASK_LSB+:4] = mask;
    cfg_access(1, TBL_TXB_SESSION, s, 1, CFG_UNIT_TXB + PORT, data, err, rdata);
    if (err) fail("session write refused");
    if (mask[0]) m_snd[s] = snd;
    if (mask[1]) m_ack[s] = ack;
    if (mask[2]) m_win[s] = win;
    if (mask[3]) m_clord[s] = clord;
  endtask

  task automatic check_session(input int s);
    bit err;
    logic [CFG_DATA_W-1:0] rdata;
    cfg_access(0, TBL_TXB_SESSION, s, 1, CFG_UNIT_TXB + PORT, '0, err, rdata);
    if (err) fail("session read refused");
    if (rdata[SS_SND_NXT_LSB+:32] != m_snd[s] || rdata[SS_ACK_LSB+:32] != m_ack[s] ||
        rdata[SS_WINDOW_LSB+:32] != {16'd0, m_win[s]} || rdata[SS_CLORD_LSB+:32] != m_clord[s] ||
        rdata[CFG_DATA_W-1:128] != '0)
      fail($sformatf(
           "session %0d read back %08x %08x %04x %08x",
           s,
           rdata[31:0],
           rdata[63:32],
           rdata[79:64],
           rdata[127:96]
           ));
  endtask

  task automatic expect_refused(input bit write, input logic [3:0] table_id, input int index,
                                input bit admin);
    bit err;
    logic [CFG_DATA_W-1:0] rdata;
    cfg_access(write, table_id, index, admin, CFG_UNIT_TXB + PORT, {CFG_DATA_W{1'b1}}, err, rdata);
    if (!err)
      fail($sformatf("request table %0d index %0d admin %0d not refused", table_id, index, admin));
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  localparam NT = 5;
  int tmpl_ids[NT] = '{0, 5, 77, UT_TEMPLATES - 1, 100};
  int sessions[ 2] = '{SBASE, SBASE + SPP - 1};

  task automatic wait_idle();
    int guard = 0;
    while (stx_count < n_grants || req_pending) begin
      @(posedge clk);
      guard++;
      if (guard > 5000) fail("frames did not drain");
    end
    repeat (6) @(posedge clk);
  endtask

  task automatic random_grant(output int g);
    do_grant(tmpl_ids[$urandom_range(NT-2)], sessions[$urandom_range(1)], g);
  endtask

  bit host_busy = 0;

  // Soft reset from cycle `from` for `dur` cycles against grant g. The
  // outcome follows from how many words the PCS took since the grant: none
  // means the start never left, up to the last data word means an abort.
  task automatic soft_reset_at(input int g, input int from, input int dur);
    int words;
    words = (exp_len[g] + 3) / 4;
    soft_from = from;
    soft_until = from + dur;
    while (cyc < from - 1) @(posedge clk);
    @(negedge clk);
    #2;
    if (cyc != from) fail("soft reset scheduling");
    if (adv_count == 0) begin
      exp_no_start[g] = 1;
      expect_abort(g, -1);
    end else if (adv_count <= words + 2) begin
      expect_abort(g, ready_mode == 0 ? from + 1 : -2);
    end
  endtask

  task automatic host_traffic(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      build_template(100, $urandom_range(72, 124), 54 + 2 * $urandom_range(0, 1),
                     60 + 2 * $urandom_range(0, 1), 66 + 2 * $urandom_range(0, 1));
      write_template(100);
      check_template(100);
      write_session(SBASE + 1, 4'($urandom), $urandom, $urandom, 16'($urandom), $urandom);
      check_session(SBASE + 1);
    end
  endtask

  initial begin
    int g;
    int no_start_count;
    int off;
    int dur;
    int words;
    bit err;
    logic [CFG_DATA_W-1:0] rdata;

    // reference self-test: CRC-32 of "123456789"
    for (int i = 0; i < 9; i++) frame_buf[i] = 8'h31 + 8'(i);
    if (fcs_of(9) != 32'hCBF4_3926) fail("reference CRC");

    for (int s = 0; s < UT_SESSIONS; s++) begin
      m_snd[s]   = 0;
      m_ack[s]   = 0;
      m_win[s]   = 0;
      m_clord[s] = 0;
    end

    // frame lengths cover every end lane, fields aligned and straddling
    build_template(tmpl_ids[0], 66, 54, 58, 62);
    build_template(tmpl_ids[1], 124, 80, 100, 120);
    build_template(tmpl_ids[2], 71, 56, 60, 64);
    build_template(tmpl_ids[3], 97, 90, 54, 70);
    build_template(tmpl_ids[4], 73, 62, 66, 54);

    repeat (4) @(negedge clk);
    rst_n <= 1'b1;

    // a request in the first cycle after reset
    cfg_access(0, TBL_TXB_SESSION, SBASE, 1, CFG_UNIT_TXB + PORT, '0, err, rdata, 1, 1);
    if (err || rdata != '0) fail("session not cleared by reset");

    for (int i = 0; i < NT; i++) write_template(tmpl_ids[i]);
    for (int i = 0; i < NT; i++) check_template(tmpl_ids[i]);
    write_session(sessions[0], 4'hF, 32'hFFFF_FFC0, 32'h1234_5678, 16'hFFFF, 32'd1000);
    write_session(sessions[1], 4'hF, 32'h0000_1000, 32'h8765_4321, 16'h0200, 32'hFFFF_FFFE);
    write_session(SBASE + 1, 4'b0101, 32'hAAAA_5555, 32'h0, 16'h1234, 32'h0);
    for (int s = SBASE; s < SBASE + SPP; s++) check_session(s);

    // refused requests
    expect_refused(1, TBL_TXB_SESSION, SBASE, 0);
    expect_refused(0, TBL_TXB_TEMPLATE, 0, 0);
    expect_refused(0, TBL_TXB_SESSION, (SBASE + SPP) % UT_SESSIONS, 1);
    expect_refused(0, TBL_TXB_TEMPLATE, UT_TEMPLATES * 4, 1);
    expect_refused(0, 4'd7, 0, 1);
    cfg_access(0, TBL_TXB_SESSION, SBASE, 1, CFG_UNIT_TXB + PORT + 1, '0, err, rdata, 0);
    for (int s = SBASE; s < SBASE + SPP; s++) check_session(s);
    feed_refused(0, TBL_TXB_TEMPLATE, 0);
    feed_refused(1, TBL_TXB_SESSION, 0);

    // back-to-back grants, PCS always ready
    for (int i = 0; i < 40; i++) random_grant(g);
    wait_idle();
    if (frames_good != 40) fail("back-to-back frames lost");

    // PCS ready gaps
    ready_mode = 1;
    for (int i = 0; i < 60; i++) random_grant(g);
    wait_idle();
    ready_mode = 0;

    // host template and session traffic while frames go out
    host_busy  = 1;
    fork
      begin
        host_traffic(12);
        host_busy = 0;
      end
      begin
        ready_mode = 1;
        while (host_busy) random_grant(g);
      end
    join
    wait_idle();
    ready_mode = 0;
    for (int i = 0; i < 6; i++) do_grant(100, sessions[i%2], g);
    wait_idle();

    // soft reset inside a frame at every word position, PCS ready
    for (int i = 0; i < 40; i++) begin
      do_grant(tmpl_ids[i%4], sessions[i%2], g);
      words = (exp_len[g] + 3) / 4;
      off   = i % (words + 2);
      dur   = (i % 3 == 0) ? 1 + $urandom_range(3) : 6 + $urandom_range(4);
      soft_reset_at(g, grant_cycle[g] + 1 + off, dur);
      if (!exp_abort[g]) fail("soft reset scenario expected an abort");
      if (dur >= 6) begin
        // grant in the first cycle after the soft reset falls
        while (cyc < soft_until - 1) @(posedge clk);
        do_grant(tmpl_ids[(i+1)%4], sessions[i%2], g);
        if (grant_cycle[g] != soft_until)
          fail($sformatf(
               "grant after soft reset taken in cycle %0d, not %0d", grant_cycle[g], soft_until));
      end
      wait_idle();
    end

    // soft reset while the tail word leaves: no abort
    do_grant(tmpl_ids[0], sessions[0], g);
    words = (exp_len[g] + 3) / 4;
    soft_reset_at(g, grant_cycle[g] + 3 + words, 2);
    if (exp_abort[g]) fail("tail soft reset scenario");
    wait_idle();

    // soft reset while the grant waits for the PCS: nothing reaches the wire
    ready_mode = 2;
    do_grant(tmpl_ids[1], sessions[1], g);
    fork
      soft_reset_at(g, grant_cycle[g] + 1, 8);
      begin
        @(posedge clk);
        @(posedge clk);
        ready_mode = 0;
      end
    join
    if (!exp_no_start[g]) fail("held grant scenario");
    wait_idle();

    // soft reset at random points with PCS gaps
    ready_mode = 1;
    for (int i = 0; i < 40; i++) begin
      random_grant(g);
      soft_reset_at(g, grant_cycle[g] + $urandom_range(1, 40), 1 + $urandom_range(8));
      wait_idle();
    end
    ready_mode = 0;

    // hard reset in mid-frame, then a grant in the first cycle after it
    do_grant(tmpl_ids[1], sessions[0], g);
    repeat (12) @(negedge clk);
    #2;
    rst_n = 1'b0;
    exp_dropped[g] = 1;
    for (int s = 0; s < UT_SESSIONS; s++) begin
      m_snd[s]   = 0;
      m_ack[s]   = 0;
      m_win[s]   = 0;
      m_clord[s] = 0;
    end
    stx_count = g + 1;
    rx_frame = g + 1;
    start_wait_grant = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    do_grant(tmpl_ids[2], sessions[1], g);
    if (grant_cycle[g] != first_cycle_after_reset)
      fail("grant not taken in the first cycle after reset");
    wait_idle();
    for (int i = 0; i < 5; i++) random_grant(g);
    wait_idle();

    // final session state
    no_start_count = 0;
    for (int i = 0; i < n_grants; i++) no_start_count += int'(exp_no_start[i]);
    for (int s = SBASE; s < SBASE + SPP; s++) check_session(s);
    if (tx_frame_count != frames_good) fail("frame pulses do not match frames");
    if (rel_count != frames_aborted + no_start_count) fail("release count");

    $display("PASS tb_txb frames %0d aborted %0d records %0d releases %0d cycles %0d", frames_good,
             frames_aborted, stx_count, rel_count, cyc);
    $finish;
  end

endmodule
