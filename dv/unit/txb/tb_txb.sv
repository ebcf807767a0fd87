// ============================================================================
// tb_txb.sv : order and host frame transmit unit test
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
  localparam MAXF = 4096;
  localparam WATCHDOG = 600000;
  localparam MIN_IPG = 12;
  localparam LIST_DEPTH = 32;

  // frame kinds as the testbench sees them
  localparam FK_ORDER = 0;
  localparam FK_HOST = 1;
  localparam FK_RETX = 2;
  localparam FK_PLAIN = 3;

  // host frame shapes
  localparam HF_TCP = 0;
  localparam HF_RETX = 1;
  localparam HF_ARP = 2;
  localparam HF_UDP = 3;
  localparam HF_PLAIN = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_rst = 1'b0;
  logic [STAMP_W-1:0] stamp = '0;
  logic gr_valid = 1'b0;
  logic [GR_W-1:0] gr = '0;
  logic tx_ready = 1'b1;
  logic cfg_req = 1'b0;
  logic [CFG_W-1:0] cfg = '0;
  logic [UT_PORTS-1:0] vd_valid = '0;
  logic [UT_PORTS*VD_W-1:0] vd = '0;

  logic s_tvalid = 1'b0;
  logic [63:0] s_tdata = '0;
  logic [7:0] s_tkeep = '0;
  logic s_tlast = 1'b0;
  logic [15:0] s_tuser = '0;
  wire s_tready;
  wire [UT_PORTS-1:0] hs_valid;
  wire [63:0] hs_data;
  wire [7:0] hs_keep;
  wire hs_last;
  wire [HT_W-1:0] hs_user;
  wire [UT_PORTS-1:0] hs_ready;

  wire ready;
  wire [31:0] txd;
  wire [3:0] txc;
  wire dut_hs_ready;
  wire host_req;
  wire [SESSION_W-1:0] host_session;
  wire host_on_session;
  wire host_retx;
  wire refused;
  wire cfg_ack;
  wire cfg_err;
  wire [CFG_DATA_W-1:0] cfg_rdata;
  wire stx_valid;
  wire [STX_W-1:0] stx;
  wire rel_valid;
  wire [REL_W-1:0] rel;
  wire lf_valid;
  wire [EV_W-1:0] lf;
  wire tx_frame;

  always #5 clk = ~clk;

  ut_host_tx u_host_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_tvalid),
      .s_axis_tready(s_tready),
      .s_axis_tdata (s_tdata),
      .s_axis_tkeep (s_tkeep),
      .s_axis_tlast (s_tlast),
      .s_axis_tuser (s_tuser),
      .hs_valid_o   (hs_valid),
      .hs_data_o    (hs_data),
      .hs_keep_o    (hs_keep),
      .hs_last_o    (hs_last),
      .hs_user_o    (hs_user),
      .hs_ready_i   (hs_ready)
  );

  ut_txb #(
      .PORT(PORT)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_rst_i       (soft_rst),
      .stamp_i          (stamp),
      .gr_valid_i       (gr_valid),
      .gr_i             (gr),
      .ready_o          (ready),
      .vd_valid_i       (vd_valid),
      .vd_i             (vd),
      .xg_txd_o         (txd),
      .xg_txc_o         (txc),
      .xg_tx_ready_i    (tx_ready),
      .hs_valid_i       (hs_valid[PORT]),
      .hs_ready_o       (dut_hs_ready),
      .hs_data_i        (hs_data),
      .hs_keep_i        (hs_keep),
      .hs_last_i        (hs_last),
      .hs_user_i        (hs_user),
      .host_req_o       (host_req),
      .host_session_o   (host_session),
      .host_on_session_o(host_on_session),
      .host_retx_o      (host_retx),
      .refused_o        (refused),
      .cfg_req_i        (cfg_req),
      .cfg_i            (cfg),
      .cfg_ack_o        (cfg_ack),
      .cfg_err_o        (cfg_err),
      .cfg_rdata_o      (cfg_rdata),
      .stx_valid_o      (stx_valid),
      .stx_o            (stx),
      .rel_valid_o      (rel_valid),
      .rel_o            (rel),
      .lf_valid_o       (lf_valid),
      .lf_o             (lf),
      .tx_frame_o       (tx_frame)
  );

  // A feed line port on the same configuration bus holds no templates or
  // sessions and sends only host frames, without a scheduler.
  wire feed_ready;
  wire [31:0] feed_txd;
  wire [3:0] feed_txc;
  wire feed_hs_ready;
  wire feed_host_req;
  wire [SESSION_W-1:0] feed_host_session;
  wire feed_host_on_session;
  wire feed_host_retx;
  wire feed_refused_pulse;
  wire feed_cfg_ack;
  wire feed_cfg_err;
  wire [CFG_DATA_W-1:0] feed_cfg_rdata;
  wire feed_stx_valid;
  wire [STX_W-1:0] feed_stx;
  wire feed_rel_valid;
  wire [REL_W-1:0] feed_rel;
  wire feed_lf_valid;
  wire [EV_W-1:0] feed_lf;
  wire feed_tx_frame;

  ut_txb #(
      .PORT(0)
  ) feed_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_rst_i       (1'b0),
      .stamp_i          (stamp),
      .gr_valid_i       (1'b0),
      .gr_i             (gr),
      .ready_o          (feed_ready),
      .vd_valid_i       (vd_valid),
      .vd_i             (vd),
      .xg_txd_o         (feed_txd),
      .xg_txc_o         (feed_txc),
      .xg_tx_ready_i    (tx_ready),
      .hs_valid_i       (hs_valid[0]),
      .hs_ready_o       (feed_hs_ready),
      .hs_data_i        (hs_data),
      .hs_keep_i        (hs_keep),
      .hs_last_i        (hs_last),
      .hs_user_i        (hs_user),
      .host_req_o       (feed_host_req),
      .host_session_o   (feed_host_session),
      .host_on_session_o(feed_host_on_session),
      .host_retx_o      (feed_host_retx),
      .refused_o        (feed_refused_pulse),
      .cfg_req_i        (cfg_req),
      .cfg_i            (cfg),
      .cfg_ack_o        (feed_cfg_ack),
      .cfg_err_o        (feed_cfg_err),
      .cfg_rdata_o      (feed_cfg_rdata),
      .stx_valid_o      (feed_stx_valid),
      .stx_o            (feed_stx),
      .rel_valid_o      (feed_rel_valid),
      .rel_o            (feed_rel),
      .lf_valid_o       (feed_lf_valid),
      .lf_o             (feed_lf),
      .tx_frame_o       (feed_tx_frame)
  );

  // every other port of the stream is a sink that counts its beats
  genvar hp;
  generate
    for (hp = 0; hp < UT_PORTS; hp++) begin : g_hs_ready
      if (hp == PORT) begin : g_dut
        assign hs_ready[hp] = dut_hs_ready;
      end else if (hp == 0) begin : g_feed
        assign hs_ready[hp] = feed_hs_ready;
      end else begin : g_sink
        assign hs_ready[hp] = 1'b1;
      end
    end
  endgenerate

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

  // IPv4 header checksum from scratch, field zeroed first
  task automatic ip_checksum_fill();
    logic [15:0] sum;
    frame_buf[IP_SUM_OFF] = 8'h00;
    frame_buf[IP_SUM_OFF+1] = 8'h00;
    sum = ~buf_sum(0, 14, 20);
    frame_buf[IP_SUM_OFF] = sum[15:8];
    frame_buf[IP_SUM_OFF+1] = sum[7:0];
  endtask

  // TCP checksum from scratch over pseudo header and segment
  task automatic tcp_checksum_fill(input int tcp_len);
    logic [15:0] sum;
    frame_buf[TCP_SUM_OFF] = 8'h00;
    frame_buf[TCP_SUM_OFF+1] = 8'h00;
    sum = ~buf_sum({16'd0, pseudo_sum(tcp_len)}, 34, tcp_len);
    frame_buf[TCP_SUM_OFF] = sum[15:8];
    frame_buf[TCP_SUM_OFF+1] = sum[7:0];
  endtask

  task automatic put32(input int offset, input logic [31:0] value);
    frame_buf[offset]   = value[31:24];
    frame_buf[offset+1] = value[23:16];
    frame_buf[offset+2] = value[15:8];
    frame_buf[offset+3] = value[7:0];
  endtask

  function automatic logic [31:0] get32(input int offset);
    return {frame_buf[offset], frame_buf[offset+1], frame_buf[offset+2], frame_buf[offset+3]};
  endfunction

  function automatic logic [15:0] stamp_of(input int c);
    return 16'(c * 3 + 11);
  endfunction

  // ==========================================================================
  // Templates
  // ==========================================================================
  logic [7:0] tmpl_mem[0:UT_TEMPLATES-1][0:UT_TEMPLATE_BYTES-1];

  // The identification bytes are random and the checksum fields hold the
  // partial sums, so the builder must overwrite and complete them.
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
    frame_buf[20] = 8'h40;
    frame_buf[21] = 8'h00;
    frame_buf[22] = 8'h40;
    frame_buf[23] = 8'h06;
    put32(26, {8'd10, 8'd0, 8'd0, 8'(PORT)});
    put32(30, {8'd10, 8'd1, 8'(t), 8'd1});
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

    // IPv4 partial sum with identification and checksum as zero
    frame_buf[IP_ID_OFF] = 8'h00;
    frame_buf[IP_ID_OFF+1] = 8'h00;
    frame_buf[IP_SUM_OFF] = 8'h00;
    frame_buf[IP_SUM_OFF+1] = 8'h00;
    sum = buf_sum(0, 14, 20);
    tmpl_mem[t][IP_SUM_OFF] = sum[15:8];
    tmpl_mem[t][IP_SUM_OFF+1] = sum[7:0];

    // TCP partial sum with the patched fields as zero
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
  logic [15:0] m_ipid[0:UT_SESSIONS-1];

  logic [7:0] exp_bytes[0:MAXF-1][0:135];
  int exp_kind[MAXF];
  bit exp_record[MAXF];
  bit exp_check_ip[MAXF];
  int exp_tcp_len[MAXF];
  int exp_len[MAXF];
  int exp_session[MAXF];
  logic [31:0] exp_seq[MAXF];
  int exp_rec_len[MAXF];
  logic [31:0] exp_clord[MAXF];
  logic [31:0] exp_price[MAXF];
  logic [31:0] exp_qty[MAXF];
  logic [31:0] exp_msg_seq[MAXF];
  logic [15:0] exp_sof[MAXF];
  logic [15:0] exp_dec[MAXF];
  logic [15:0] exp_txc[MAXF];
  int exp_strat[MAXF];
  int exp_rslot[MAXF];
  bit exp_side[MAXF];
  bit exp_abort[MAXF];
  bit exp_no_start[MAXF];
  int exp_error_cycle[MAXF];
  bit exp_dropped[MAXF];
  logic [31:0] before_snd[MAXF];
  logic [31:0] before_clord[MAXF];
  logic [15:0] before_ipid[MAXF];
  int rec_cycle[MAXF];
  int n_grants = 0;
  int grant_cycle[MAXF];

  task automatic save_before(input int g, input int session);
    if (g >= MAXF) fail("too many grants for the expectation arrays");
    exp_session[g]  = session;
    before_snd[g]   = m_snd[session];
    before_clord[g] = m_clord[session];
    before_ipid[g]  = m_ipid[session];
    rec_cycle[g]    = -1;
    exp_txc[g]      = 16'd0;
  endtask

  task automatic store_expected(input int g, input int len);
    logic [31:0] fcs;
    fcs = fcs_of(len);
    for (int i = 0; i < len; i++) exp_bytes[g][i] = frame_buf[i];
    for (int i = 0; i < 4; i++) exp_bytes[g][len+i] = fcs[8*i+:8];
    exp_len[g] = len;
  endtask

  task automatic build_expected(input int g, input int t, input int session);
    int len;
    len = tmpl_mem[t][TD_LEN];
    save_before(g, session);
    for (int i = 0; i < len; i++) frame_buf[i] = tmpl_mem[t][i];
    frame_buf[IP_ID_OFF]   = m_ipid[session][15:8];
    frame_buf[IP_ID_OFF+1] = m_ipid[session][7:0];
    ip_checksum_fill();
    put32(TCP_SEQ_OFF, m_snd[session]);
    put32(TCP_ACK_OFF, m_ack[session]);
    frame_buf[TCP_WIN_OFF]   = m_win[session][15:8];
    frame_buf[TCP_WIN_OFF+1] = m_win[session][7:0];
    put32(tmpl_mem[t][TD_PRICE_OFF], exp_price[g]);
    put32(tmpl_mem[t][TD_QTY_OFF], exp_qty[g]);
    put32(tmpl_mem[t][TD_CLORD_OFF], m_clord[session]);
    tcp_checksum_fill(len - 34);
    store_expected(g, len);
    exp_kind[g]      = FK_ORDER;
    exp_record[g]    = 1;
    exp_check_ip[g]  = 1;
    exp_tcp_len[g]   = len - 34;
    exp_seq[g]       = m_snd[session];
    exp_rec_len[g]   = len - TCP_PAYLOAD_OFF;
    exp_clord[g]     = m_clord[session];

    // reservation
    m_snd[session]   = m_snd[session] + 32'(len - TCP_PAYLOAD_OFF);
    m_clord[session] = m_clord[session] + 1;
    m_ipid[session]  = m_ipid[session] + 1;
  endtask

  // ==========================================================================
  // Cycle driver
  // ==========================================================================
  // Every input is driven at the falling edge. ready_o is a register, so a
  // grant is taken whenever it shows high.
  int cyc = 0;
  int ready_mode = 0;  // 0 always, 1 random, 2 held low, 3 low in listed cycles
  bit stall_at[int];
  bit sched_timing = 0;
  bit sched_decided = 0;
  int ready_low_pct = 25;
  int soft_from = -1;
  int soft_until = -1;
  bit req_pending = 0;
  bit req_host = 0;
  logic [GR_W-1:0] req_gr;
  int req_cycle;
  bit prev_tx_ready = 1'b1;
  bit prev_soft_rst = 1'b0;
  logic [31:0] prev_txd;
  logic [3:0] prev_txc;
  int start_wait_grant = -1;
  int adv_count = 0;
  int first_cycle_after_reset = -1;
  bit prev_rst_n = 1'b0;

  // verdicts to drive: one per port and cycle
  int vd_cycle_q[$];
  int vd_port_q[$];
  logic [7:0] vd_tag_q[$];
  bit vd_good_q[$];
  bit vd_at_grant = 0;
  int vd_at_grant_port;
  logic [7:0] vd_at_grant_tag;

  task automatic fail(input string msg);
    $display("FAIL tb_txb cycle %0d: %s", cyc, msg);
    $fatal(1, msg);
  endtask

  task automatic send_verdict(input int at_cycle, input int port, input logic [7:0] tag,
                              input bit good);
    vd_cycle_q.push_back(at_cycle);
    vd_port_q.push_back(port);
    vd_tag_q.push_back(tag);
    vd_good_q.push_back(good);
  endtask

  always @(negedge clk) begin
    cyc++;
    if (cyc > WATCHDOG) fail("watchdog");
    stamp <= stamp_of(cyc);
    soft_rst <= (cyc >= soft_from) && (cyc < soft_until);
    case (ready_mode)
      0: tx_ready <= 1'b1;
      1: tx_ready <= ($urandom_range(99) >= ready_low_pct);
      3: tx_ready <= !stall_at.exists(cyc);
      default: tx_ready <= 1'b0;
    endcase
    #1;
    if (rst_n && !prev_rst_n) first_cycle_after_reset = cyc;
    prev_rst_n = rst_n;
    adv_count += int'(prev_tx_ready);

    // pins hold while the PCS is not ready
    if (rst_n && !prev_tx_ready && (txd !== prev_txd || txc !== prev_txc))
      fail("word changed while not taken");
    if (soft_rst && prev_soft_rst && ready) fail("ready in the second cycle of a soft reset");
    if (!rst_n && (ready || host_req)) fail("ready or request during reset");
    if (!rst_n && (txd !== 32'h0707_0707 || txc !== 4'hF)) fail("pins not idle in reset");
    if (!rst_n && (s_tready || hs_valid != '0)) fail("stream ready during reset");
    if (feed_ready || feed_host_req || feed_stx_valid || feed_rel_valid || feed_lf_valid)
      fail("feed port shows order activity");
    if (feed_host_on_session) fail("feed port frame on a session");
    prev_soft_rst = soft_rst;

    // verdicts
    vd_valid <= '0;
    for (int i = vd_cycle_q.size() - 1; i >= 0; i--) begin
      if (vd_cycle_q[i] == cyc) begin
        vd_valid[vd_port_q[i]] <= 1'b1;
        vd[vd_port_q[i]*VD_W+VD_GOOD] <= vd_good_q[i];
        vd[vd_port_q[i]*VD_W+VD_TAG_LSB+:TAG_W] <= vd_tag_q[i];
        vd_cycle_q.delete(i);
        vd_port_q.delete(i);
        vd_tag_q.delete(i);
        vd_good_q.delete(i);
      end
    end

    // Grant. In scheduler timing the grant is decided in a cycle with ready
    // high and driven from the next cycle until it is taken, as the
    // scheduler's grant register does; otherwise it is taken at once.
    gr_valid <= 1'b0;
    if (!rst_n) sched_decided = 0;
    if (sched_decided || (!sched_timing && req_pending && ready && rst_n && (!req_host || host_req)))
    begin
      gr_valid <= 1'b1;
      gr       <= req_gr;
    end
    if (req_pending && ready && rst_n && (sched_decided || !sched_timing) &&
        (!req_host || host_req)) begin
      req_cycle     = cyc;
      req_pending   = 0;
      adv_count     = 0;
      sched_decided = 0;
      if (vd_at_grant) begin
        vd_valid[vd_at_grant_port] <= 1'b1;
        vd[vd_at_grant_port*VD_W+VD_GOOD] <= 1'b0;
        vd[vd_at_grant_port*VD_W+VD_TAG_LSB+:TAG_W] <= vd_at_grant_tag;
        vd_at_grant = 0;
      end
    end else if (sched_timing && req_pending && ready && rst_n && (!req_host || host_req)) begin
      sched_decided = 1;
    end
    monitor_word();
    prev_tx_ready = tx_ready;
    prev_txd = txd;
    prev_txc = txc;
  end

  // verdict fields of the next order grant
  bit nv_known = 1;
  bit nv_bad = 0;
  int nv_port = 0;
  logic [7:0] nv_tag = 0;
  bit nv_leg = 0;
  int nv_leg_port = 0;
  logic [7:0] nv_leg_tag = 0;
  bit nv_leg_known = 0;
  bit nv_leg_bad = 0;

  task automatic nv_default();
    nv_known = 1;
    nv_bad = 0;
    nv_port = $urandom_range(UT_PORTS - 1);
    nv_tag = 8'($urandom);
    nv_leg = 0;
    nv_leg_known = 0;
    nv_leg_bad = 0;
  endtask

  task automatic wait_grant(input int g);
    req_pending = 1;
    while (req_pending) @(posedge clk);
    grant_cycle[g]   = req_cycle;
    start_wait_grant = g;
  endtask

  task automatic do_grant(input int t, input int session, output int g);
    g = n_grants;
    n_grants++;
    exp_price[g] = $urandom;
    exp_qty[g] = $urandom_range(1, 100000);
    exp_strat[g] = $urandom_range(UT_STRATS - 1);
    exp_rslot[g] = $urandom_range(UT_RISK_SLOTS - 1);
    exp_side[g] = 1'($urandom);
    exp_msg_seq[g] = 32'h4000_0000 + 32'(g);
    exp_sof[g] = 16'($urandom);
    exp_dec[g] = 16'($urandom);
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
    req_gr[GR_ORD_LSB+ORD_MID_LSB+:32] = $urandom;
    req_gr[GR_ORD_LSB+ORD_SEQ_LSB+:SEQ_W] = exp_msg_seq[g];
    req_gr[GR_ORD_LSB+ORD_STAMP_LSB+:STAMP_W] = exp_dec[g];
    req_gr[GR_ORD_LSB+ORD_SOF_LSB+:STAMP_W] = exp_sof[g];
    req_gr[GR_ORD_LSB+ORD_PORT_LSB+:PORT_W] = 3'(nv_port);
    req_gr[GR_ORD_LSB+ORD_TAG_LSB+:TAG_W] = nv_tag;
    req_gr[GR_ORD_LSB+ORD_VD_KNOWN] = nv_known;
    req_gr[GR_ORD_LSB+ORD_VD_BAD] = nv_bad;
    req_gr[GR_ORD_LSB+ORD_LEG_DEP] = nv_leg;
    req_gr[GR_ORD_LSB+ORD_LEG_PORT_LSB+:PORT_W] = 3'(nv_leg_port);
    req_gr[GR_ORD_LSB+ORD_LEG_TAG_LSB+:TAG_W] = nv_leg_tag;
    req_gr[GR_ORD_LSB+ORD_LEG_KNOWN] = nv_leg_known;
    req_gr[GR_ORD_LSB+ORD_LEG_BAD] = nv_leg_bad;
    req_gr[GR_SESSION_LSB+:SESSION_W] = 4'(session);
    req_gr[GR_KIND_LSB+:2] = KIND_ORDER;
    req_host = 0;
    build_expected(g, t, session);
    wait_grant(g);
    if ($test$plusargs("trace"))
      $display(
          "grant %0d cycle %0d tmpl %0d session %0d seq %08x len %0d",
          g,
          grant_cycle[g],
          t,
          session,
          exp_seq[g],
          exp_len[g]
      );
  endtask

  // roll the model back for an aborted frame
  task automatic expect_abort(input int g, input int error_cycle);
    exp_abort[g] = 1;
    exp_error_cycle[g] = error_cycle;
    m_snd[exp_session[g]] = before_snd[g];
    m_clord[exp_session[g]] = before_clord[g];
    m_ipid[exp_session[g]] = before_ipid[g];
  endtask

  // a known bad verdict at the grant: no Start, nothing reserved
  task automatic expect_no_start(input int g);
    exp_no_start[g] = 1;
    expect_abort(g, -1);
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
  int start_first = -1;
  int post_words = 3;  // words taken since the last frame byte or Error character
  int start_cyc[MAXF];
  bit pcs_stall[int];

  // words taken by the PCS, for exact checks
  bit word_log_on = 0;
  int word_log_cyc[$];
  logic [31:0] word_log_txd[$];
  logic [3:0] word_log_txc[$];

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

      // the received headers must also check out on their own
      for (int i = 0; i < rx_len; i++) frame_buf[i] = rx_bytes[i];
      if (exp_tcp_len[g] > 0 && buf_sum(
              {16'd0, pseudo_sum(exp_tcp_len[g])}, 34, exp_tcp_len[g]
          ) != 16'hFFFF)
        fail($sformatf("frame %0d TCP checksum does not verify", g));
      if (exp_check_ip[g] && buf_sum(0, 14, 20) != 16'hFFFF)
        fail($sformatf("frame %0d IPv4 checksum does not verify", g));
      frames_good++;
    end
    rx_frame = g + 1;
  endtask

  task automatic monitor_word();
    logic [7:0] lane_byte;
    bit lane_ctrl;
    int g;
    if (!rst_n) begin
      mon_state   = 0;
      ipg_count   = 100;
      start_first = -1;
      post_words  = 3;
      return;
    end

    // start character due one cycle after the grant was taken, once the
    // three words of the gap have left
    if (start_wait_grant >= 0 && mon_state == 0 && prev_tx_ready && post_words >= 3 &&
        cyc > grant_cycle[start_wait_grant] && !exp_no_start[start_wait_grant] &&
        !exp_dropped[start_wait_grant]) begin
      if (!(txc[0] && txd[7:0] == XG_START))
        fail($sformatf("start of grant %0d missing in cycle %0d", start_wait_grant, cyc));
    end

    // the transmit stamp is that of the first cycle the Start is on the pins
    if (mon_state == 0 && txc[0] && txd[7:0] == XG_START && start_first < 0) begin
      start_first = cyc;
      g = next_wire_frame(rx_frame);
      if (g < n_grants) begin
        exp_txc[g]   = stamp_of(cyc);
        start_cyc[g] = cyc;
      end
    end
    if (!tx_ready) pcs_stall[cyc] = 1;
    if (!tx_ready) return;
    if (word_log_on) begin
      word_log_cyc.push_back(cyc);
      word_log_txd.push_back(txd);
      word_log_txc.push_back(txc);
    end

    post_words++;
    for (int lane = 0; lane < 4; lane++) begin
      lane_byte = txd[8*lane+:8];
      lane_ctrl = txc[lane];
      if (lane_ctrl && lane_byte == XG_START && lane != 0) fail("start outside lane 0");
      if ((mon_state >= 1 && !lane_ctrl) || (lane_ctrl && lane_byte == XG_ERROR)) post_words = 0;
    end

    case (mon_state)
      0: begin
        if (txc[0] && txd[7:0] == XG_START) begin
          if (txc[3:1] != 3'b000 || txd[31:8] != 24'h555555) fail("bad start word");
          if (ipg_count < MIN_IPG) fail($sformatf("gap of %0d bytes", ipg_count));
          mon_state = 1;
          rx_len = 0;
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
        start_first = -1;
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
  // Feed port pins
  // ==========================================================================
  logic [7:0] feed_exp[0:15][0:135];
  int feed_exp_len[16];
  int feed_expected = 0;
  int feed_seen = 0;
  int feed_state = 0;
  logic [7:0] feed_bytes[0:255];
  int feed_len;

  always @(negedge clk) begin
    #1;
    if (rst_n && tx_ready) begin
      case (feed_state)
        0: begin
          if (feed_txc[0] && feed_txd[7:0] == XG_START) feed_state = 1;
          else if (feed_txc != 4'hF) fail("feed port data outside a frame");
        end
        1: begin
          if (feed_txc != 4'h0 || feed_txd != 32'hD555_5555) fail("feed port preamble");
          feed_state = 2;
          feed_len   = 0;
        end
        default: begin
          for (int lane = 0; lane < 4; lane++) begin
            if (feed_state == 2 && !feed_txc[lane]) begin
              feed_bytes[feed_len] = feed_txd[8*lane+:8];
              feed_len++;
            end else if (feed_state == 2) begin
              if (feed_txd[8*lane+:8] != XG_TERM) fail("feed port frame not terminated");
              if (feed_seen >= feed_expected) fail("feed port frame not expected");
              if (feed_len != feed_exp_len[feed_seen] + 4) fail("feed port frame length");
              for (int i = 0; i < feed_len; i++)
              if (feed_bytes[i] !== feed_exp[feed_seen][i])
                fail($sformatf("feed port frame %0d byte %0d", feed_seen, i));
              feed_seen++;
              feed_state = 3;
            end
          end
          if (feed_state == 3) feed_state = 0;
        end
      endcase
    end
  end

  // ==========================================================================
  // Record monitor
  // ==========================================================================
  int stx_next = 0;
  int stx_count = 0;
  int rel_count = 0;
  int tx_frame_count = 0;

  function automatic int next_record(input int from);
    int g = from;
    while (g < n_grants && (exp_dropped[g] || !exp_record[g])) g++;
    return g;
  endfunction

  always @(negedge clk) begin
    int g;
    logic [1:0] kind;
    if (rst_n && stx_valid) begin
      g = next_record(stx_next);
      if (g >= n_grants) fail("session record without a grant");
      kind = (exp_kind[g] == FK_ORDER) ? KIND_ORDER : (exp_kind[g] == FK_RETX) ? KIND_RETX :
          KIND_HOST;
      if (stx[STX_SESSION_LSB+:SESSION_W] != 4'(exp_session[g])) fail("record session");
      if (stx[STX_SEQ_LSB+:SEQ_W] != exp_seq[g])
        fail($sformatf(
             "record %0d sequence %08x, expected %08x", g, stx[STX_SEQ_LSB+:SEQ_W], exp_seq[g]));
      if (stx[STX_LEN_LSB+:16] != 16'(exp_rec_len[g])) fail($sformatf("record %0d length", g));
      if (stx[STX_KIND_LSB+:2] != kind) fail($sformatf("record %0d kind", g));
      if (stx[STX_ABORT] != exp_abort[g]) fail($sformatf("record %0d abort flag", g));
      if (exp_kind[g] == FK_ORDER) begin
        if (stx[STX_STRAT_LSB+:STRAT_W] != 4'(exp_strat[g])) fail("record strategy");
        if (stx[STX_PRICE_LSB+:PRICE_W] != exp_price[g]) fail("record price");
        if (stx[STX_QTY_LSB+:QTY_W] != exp_qty[g]) fail("record quantity");
        if (stx[STX_CLORD_LSB+:32] != exp_clord[g]) fail("record client order ID");
        if (stx[STX_SOF_LSB+:STAMP_W] != exp_sof[g]) fail("record receive stamp");
        if (stx[STX_DEC_LSB+:STAMP_W] != exp_dec[g]) fail("record decision stamp");
      end else begin
        if (stx[STX_STRAT_LSB+:STRAT_W] != 0 || stx[STX_PRICE_LSB+:PRICE_W] != 0 ||
            stx[STX_QTY_LSB+:QTY_W] != 0 || stx[STX_CLORD_LSB+:32] != 0 ||
            stx[STX_SOF_LSB+:STAMP_W] != 0 || stx[STX_DEC_LSB+:STAMP_W] != 0)
          fail($sformatf("host record %0d carries order fields", g));
      end
      if (stx[STX_TXC_LSB+:STAMP_W] != (exp_no_start[g] ? 16'd0 : exp_txc[g]))
        fail($sformatf(
             "record %0d transmit stamp %04x, expected %04x",
             g,
             stx[STX_TXC_LSB+:STAMP_W],
             exp_txc[g]
             ));
      if (stx[STX_MSEQ_LSB+:SEQ_W] != (exp_kind[g] == FK_ORDER ? exp_msg_seq[g] : 32'd0))
        fail($sformatf(
             "record %0d message sequence %08x, expected %08x",
             g,
             stx[STX_MSEQ_LSB+:SEQ_W],
             exp_msg_seq[g]
             ));
      if (stx[STX_STARTED] != !exp_no_start[g])
        fail($sformatf("record %0d started flag %0d", g, stx[STX_STARTED]));
      if (((stx & ~(STX_W'(1) << STX_STARTED)) >> (STX_MSEQ_LSB + SEQ_W)) != 0)
        fail("record upper bits");
      if (rel_valid != (exp_abort[g] && exp_kind[g] == FK_ORDER))
        fail("release does not match the abort flag");
      if (tx_frame == exp_abort[g]) fail("frame pulse does not match the abort flag");
      if (rel_valid) begin
        if (rel[REL_STRAT_LSB+:STRAT_W] != 4'(exp_strat[g])) fail("release strategy");
        if (rel[REL_RSLOT_LSB+:RSLOT_W] != 10'(exp_rslot[g])) fail("release risk slot");
        if (rel[REL_SIDE] != exp_side[g]) fail("release side");
        if (rel[REL_QTY_LSB+:QTY_W] != exp_qty[g]) fail("release quantity");
        rel_count++;
      end
      rec_cycle[g] = cyc;
      stx_next = g + 1;
      stx_count++;
    end else if (rst_n && rel_valid) begin
      fail("release without a record");
    end
    if (rst_n && tx_frame) tx_frame_count++;
  end

  // ==========================================================================
  // Late-fail monitor
  // ==========================================================================
  // Several entries may fail on one verdict, and they leave in entry order,
  // so expected events are matched by message sequence number.
  bit lf_expected [int];
  int lf_seen = 0;

  always @(negedge clk) begin
    int g;
    if (rst_n && lf_valid) begin
      g = int'(lf[EV_SEQ_LSB+:SEQ_W] - 32'h4000_0000);
      if (g < 0 || g >= n_grants || !lf_expected.exists(g))
        fail($sformatf("late fail for message %08x not expected", lf[EV_SEQ_LSB+:SEQ_W]));
      lf_expected.delete(g);
      if (lf[EV_TYPE_LSB+:4] != EV_LATEFAIL) fail("late fail type");
      if (lf[EV_STRAT_LSB+:4] != 4'(exp_strat[g])) fail("late fail strategy");
      if (lf[EV_AUX_LSB+:32] != exp_seq[g]) fail("late fail TCP sequence");
      if (lf[EV_SOF_LSB+:16] != exp_sof[g]) fail("late fail receive stamp");
      if (lf[EV_TXC_LSB+:16] != exp_txc[g]) fail("late fail transmit stamp");
      if (lf[EV_REASON_LSB+:4] != 0 || lf[EV_COUNT_LSB+:16] != 0 || lf[EV_AUX_LSB+32+:32] != 0)
        fail("late fail unused fields");
      lf_seen++;
    end
  end

  task automatic wait_late_fails();
    int guard = 0;
    while (lf_expected.size() != 0) begin
      @(posedge clk);
      if (++guard > 500) fail($sformatf("%0d late fails missing", lf_expected.size()));
    end
    repeat (8) @(posedge clk);
  endtask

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
      if (wait_cycles > 600) begin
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
  task automatic feed_cfg_refused(input bit write, input logic [3:0] table_id, input int index);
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

  task automatic write_session(input int s, input logic [4:0] mask, input logic [31:0] snd,
                               input logic [31:0] ack, input logic [15:0] win,
                               input logic [31:0] clord, input logic [15:0] ipid);
    bit err;
    logic [CFG_DATA_W-1:0] data = '0;
    logic [CFG_DATA_W-1:0] rdata;
    data[SS_SND_NXT_LSB+:32] = snd;
    data[SS_ACK_LSB+:32] = ack;
    data[SS_WINDOW_LSB+:16] = win;
    data[SS_CLORD_LSB+:32] = clord;
    data[SS_IPID_LSB+:16] = ipid;
    data[SS_MASK_LSB+:SS_MASK_W] = mask;
    cfg_access(1, TBL_TXB_SESSION, s, 1, CFG_UNIT_TXB + PORT, data, err, rdata);
    if (err) fail("session write refused");
    if (mask[0]) m_snd[s] = snd;
    if (mask[1]) m_ack[s] = ack;
    if (mask[2]) m_win[s] = win;
    if (mask[3]) m_clord[s] = clord;
    if (mask[4]) m_ipid[s] = ipid;
  endtask

  task automatic check_session(input int s);
    bit err;
    logic [CFG_DATA_W-1:0] rdata;
    logic [CFG_DATA_W-1:0] expect_data = '0;
    cfg_access(0, TBL_TXB_SESSION, s, 1, CFG_UNIT_TXB + PORT, '0, err, rdata);
    if (err) fail("session read refused");
    expect_data[SS_SND_NXT_LSB+:32] = m_snd[s];
    expect_data[SS_ACK_LSB+:32] = m_ack[s];
    expect_data[SS_WINDOW_LSB+:16] = m_win[s];
    expect_data[SS_CLORD_LSB+:32] = m_clord[s];
    expect_data[SS_IPID_LSB+:16] = m_ipid[s];
    if (rdata != expect_data)
      fail($sformatf(
           "session %0d read back %08x %08x %04x %08x %04x",
           s,
           rdata[31:0],
           rdata[63:32],
           rdata[79:64],
           rdata[127:96],
           rdata[159:144]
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
  // Host frames
  // ==========================================================================
  logic [7:0] hf_bytes[0:255];
  int hf_len;
  logic [15:0] hf_user;
  int hf_shape;
  int stream_target = -1;
  int sink_beats[UT_PORTS];
  int refused_count = 0;
  int feed_refused_count = 0;
  int stream_gap_pct = 0;

  // A TCP or UDP frame over IPv4 with correct checksums, or an ARP request.
  task automatic build_host(input int shape, input int session, input int payload,
                            input int options, input int line_port);
    int tcp_len;
    int total;
    hf_shape = shape;
    for (int i = 0; i < 256; i++) frame_buf[i] = 8'($urandom);
    put32(0, 32'h0200_0000 | (32'(session) << 8));
    frame_buf[4] = 8'h11;
    frame_buf[5] = 8'h22;
    put32(6, 32'h02CC_DDEE);
    frame_buf[10] = 8'h01;
    frame_buf[11] = 8'h02;
    if (shape == HF_ARP) begin
      frame_buf[12] = 8'h08;
      frame_buf[13] = 8'h06;
      hf_len = 42;
    end else begin
      tcp_len = (shape == HF_UDP) ? 8 + payload : 20 + 4 * options + payload;
      total = 20 + tcp_len;
      frame_buf[12] = 8'h08;
      frame_buf[13] = 8'h00;
      frame_buf[14] = 8'h45;
      frame_buf[15] = 8'h00;
      frame_buf[16] = 8'(total >> 8);
      frame_buf[17] = 8'(total);
      frame_buf[20] = 8'h40;
      frame_buf[21] = 8'h00;
      frame_buf[22] = 8'h40;
      frame_buf[23] = (shape == HF_UDP) ? 8'h11 : 8'h06;
      put32(26, 32'h0A00_0001);
      put32(30, 32'h0A01_0002);
      ip_checksum_fill();
      if (shape == HF_UDP) begin
        frame_buf[38] = 8'(tcp_len >> 8);
        frame_buf[39] = 8'(tcp_len);
        frame_buf[40] = 8'h00;
        frame_buf[41] = 8'h00;
      end else begin
        frame_buf[46] = {4'(5 + options), 4'h0};
        tcp_checksum_fill(tcp_len);
      end
      hf_len = 14 + total;
    end
    for (int i = 0; i < hf_len; i++) hf_bytes[i] = frame_buf[i];
    hf_user = '0;
    if (shape == HF_PLAIN) begin
      hf_user[HT_PORT_LSB+:3] = 3'(line_port);
      hf_user[HT_SESSION_LSB+:4] = 4'($urandom);
    end else begin
      hf_user[HT_SESSION_LSB+:4] = 4'(session);
      hf_user[HT_ON_SESSION] = 1'b1;
      hf_user[HT_RETX] = (shape == HF_RETX);
      hf_user[HT_PORT_LSB+:3] = 3'($urandom);
    end
  endtask

  // a frame of any length and content for routing and refusal tests
  task automatic build_raw(input int len, input logic [15:0] user);
    for (int i = 0; i < len; i++) hf_bytes[i] = 8'($urandom);
    hf_len   = len;
    hf_user  = user;
    hf_shape = HF_PLAIN;
  endtask

  task automatic send_stream(input int target);
    int beats;
    int guard = 0;
    int stall;
    beats = (hf_len + 7) / 8;
    stream_target = target;
    for (int b = 0; b < beats; b++) begin
      @(negedge clk);
      while ($urandom_range(
          99
      ) < stream_gap_pct) begin
        s_tvalid <= 1'b0;
        s_tuser  <= 16'($urandom);
        @(negedge clk);
      end
      s_tvalid <= 1'b1;
      s_tlast  <= (b == beats - 1);
      s_tuser  <= (b == 0) ? hf_user : 16'($urandom);
      for (int i = 0; i < 8; i++) begin
        s_tdata[8*i+:8] <= (8 * b + i < hf_len) ? hf_bytes[8*b+i] : 8'($urandom);
        s_tkeep[i] <= (8 * b + i < hf_len);
      end
      #2;
      stall = 0;
      while (!s_tready) begin
        @(negedge clk);
        #2;
        if (++stall > 3000) fail("host stream held");
      end
    end
    @(negedge clk);
    s_tvalid <= 1'b0;
    s_tlast  <= 1'b0;
    @(posedge clk);
    stream_target = -1;
    while (stream_port_q.size() != 0) begin
      @(posedge clk);
      if (++guard > 3000) fail("stream beats not delivered");
    end
  endtask

  // Beats reach exactly the port the frame names, whole and in order, after
  // any number of cycles. A frame for no port is taken and dropped.
  localparam BEAT_BITS = 64 + 8 + 1 + HT_W;
  logic [BEAT_BITS-1:0] stream_beat_q[$];
  int stream_port_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_beat_q.delete();
      stream_port_q.delete();
    end else begin
      if (s_tvalid && s_tready && stream_target >= 0) begin
        stream_beat_q.push_back({s_tuser[HT_W-1:0], s_tlast, s_tkeep, s_tdata});
        stream_port_q.push_back(stream_target);
      end
      if (!$onehot0(hs_valid)) fail("stream beat on two ports");
      for (int p = 0; p < UT_PORTS; p++) begin
        if (hs_valid[p] && hs_ready[p]) begin
          if (stream_port_q.size() == 0) fail($sformatf("stream beat on port %0d not sent", p));
          if (stream_port_q[0] != p)
            fail($sformatf("stream beat on port %0d, sent to port %0d", p, stream_port_q[0]));
          if ({hs_user, hs_last, hs_keep, hs_data} !== stream_beat_q[0])
            fail($sformatf("stream beat to port %0d changed on the way", p));
          void'(stream_beat_q.pop_front());
          void'(stream_port_q.pop_front());
          if (p != PORT && p != 0) sink_beats[p]++;
        end
      end
      if (refused) refused_count++;
      if (feed_refused_pulse) feed_refused_count++;
    end
  end

  // expected frame of a host grant, applied to the session model
  task automatic build_host_expected(input int g, input int session);
    int len;
    int tcp_len;
    int payload;
    bit ipv4;
    bit tcp;
    bit retx;
    len = hf_len;
    save_before(g, session);
    for (int i = 0; i < 256; i++) frame_buf[i] = (i < hf_len) ? hf_bytes[i] : 8'h00;
    ipv4 = hf_user[HT_ON_SESSION] && hf_shape != HF_ARP;
    tcp = ipv4 && hf_shape != HF_UDP;
    retx = hf_user[HT_RETX];
    tcp_len = {frame_buf[16], frame_buf[17]} - 20;
    payload = tcp ? tcp_len - 4 * frame_buf[46][7:4] : 0;
    exp_seq[g] = m_snd[session];
    if (ipv4) begin
      frame_buf[IP_ID_OFF]   = m_ipid[session][15:8];
      frame_buf[IP_ID_OFF+1] = m_ipid[session][7:0];
      ip_checksum_fill();
      m_ipid[session] = m_ipid[session] + 1;
    end
    if (tcp && retx) exp_seq[g] = get32(TCP_SEQ_OFF);
    if (tcp && !retx) begin
      put32(TCP_SEQ_OFF, m_snd[session]);
      tcp_checksum_fill(tcp_len);
      m_snd[session] = m_snd[session] + 32'(payload);
    end
    if (len < 60) len = 60;
    store_expected(g, len);
    exp_kind[g] = !ipv4 ? FK_PLAIN : retx ? FK_RETX : FK_HOST;
    exp_record[g] = hf_user[HT_ON_SESSION];
    exp_check_ip[g] = ipv4;
    exp_tcp_len[g] = tcp ? tcp_len : 0;
    exp_rec_len[g] = payload;
    exp_clord[g] = 0;
    exp_strat[g] = 0;
    exp_price[g] = 0;
    exp_qty[g] = 0;
    exp_sof[g] = 0;
    exp_dec[g] = 0;
  endtask

  // the port requests the frame in hf_*
  task automatic host_wait_request();
    int guard = 0;
    while (!host_req) begin
      @(posedge clk);
      if (++guard > 3000) fail("host frame never requested");
    end
    if (host_on_session != hf_user[HT_ON_SESSION] || host_retx != hf_user[HT_RETX] ||
        host_session != hf_user[HT_SESSION_LSB+:4])
      fail("host request fields");
  endtask

  // grant the requested frame as the scheduler would
  task automatic host_grant(input int session, output int g);
    g = n_grants;
    n_grants++;
    exp_abort[g] = 0;
    exp_no_start[g] = 0;
    exp_error_cycle[g] = -1;
    exp_dropped[g] = 0;
    exp_msg_seq[g] = 32'hFFFF_FFFF;
    build_host_expected(g, session);
    req_gr = '0;
    req_gr[GR_ORD_LSB+ORD_VD_KNOWN] = 1'b1;
    req_gr[GR_ORD_LSB+ORD_VD_BAD] = 1'b1;
    req_gr[GR_SESSION_LSB+:SESSION_W] = hf_user[HT_SESSION_LSB+:4];
    req_gr[GR_KIND_LSB+:2] = hf_user[HT_RETX] ? KIND_RETX : KIND_HOST;
    req_host = 1;
    wait_grant(g);
    req_host = 0;
  endtask

  task automatic host_frame(input int session, output int g);
    send_stream(PORT);
    host_wait_request();
    host_grant(session, g);
  endtask

  // a host frame on the feed port goes out without a grant
  task automatic feed_frame();
    int len;
    for (int i = 0; i < 136; i++) frame_buf[i] = (i < hf_len) ? hf_bytes[i] : 8'h00;
    len = (hf_len < 60) ? 60 : hf_len;
    begin
      logic [31:0] fcs;
      fcs = fcs_of(len);
      for (int i = 0; i < len; i++) feed_exp[feed_expected][i] = frame_buf[i];
      for (int i = 0; i < 4; i++) feed_exp[feed_expected][len+i] = fcs[8*i+:8];
    end
    feed_exp_len[feed_expected] = len;
    feed_expected++;
    send_stream(0);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  localparam NT = 5;
  int tmpl_ids[NT] = '{0, 5, 77, UT_TEMPLATES - 1, 100};
  int sessions[ 2] = '{SBASE, SBASE + SPP - 1};

  task automatic wait_idle();
    int guard = 0;
    while (next_record(
        stx_next
    ) < n_grants || req_pending || next_wire_frame(
        rx_frame
    ) < n_grants) begin
      @(posedge clk);
      guard++;
      if (guard > 5000) fail("frames did not drain");
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic random_grant(output int g);
    nv_default();
    do_grant(tmpl_ids[$urandom_range(NT-2)], sessions[$urandom_range(1)], g);
  endtask

  bit host_busy = 0;

  // index of the word that holds the Terminate of frame g, counted from its
  // Start word, so a cut can take its place up to this word
  function automatic int term_word(input int g);
    return 2 + (exp_len[g] + 4) / 4;
  endfunction

  // Soft reset from cycle `from` for `dur` cycles against grant g. The
  // outcome follows from how many words the PCS took since the grant: none
  // means the start never left, up to the Terminate word means an abort.
  task automatic soft_reset_at(input int g, input int from, input int dur);
    soft_from  = from;
    soft_until = from + dur;
    while (cyc < from - 1) @(posedge clk);
    @(negedge clk);
    #2;
    if (cyc != from) fail("soft reset scheduling");
    if (adv_count == 0) begin
      expect_no_start(g);
    end else if (adv_count <= term_word(g)) begin
      expect_abort(g, ready_mode == 0 ? from + 1 : -2);
    end
  endtask

  task automatic host_traffic(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      build_template(100, $urandom_range(72, 124), 54 + 2 * $urandom_range(0, 1),
                     60 + 2 * $urandom_range(0, 1), 66 + 2 * $urandom_range(0, 1));
      write_template(100);
      check_template(100);
      write_session(SBASE + 1, 5'($urandom), $urandom, $urandom, 16'($urandom), $urandom,
                    16'($urandom));
      check_session(SBASE + 1);
    end
  endtask

  // A bad verdict k cycles after the grant, on the deciding frame or on the
  // leg frame. With the PCS always ready the word holding the Terminate is
  // placed term_word cycles after the grant, so a verdict up to one cycle
  // before that aborts the frame and a later one is a late fail.
  task automatic verdict_sweep(input bit leg);
    int g;
    int base;
    for (int k = 0; k < 32; k++) begin
      nv_default();
      if (leg) begin
        nv_leg = 1;
        nv_leg_port = $urandom_range(UT_PORTS - 1);
        nv_leg_tag = 8'(k + 100);
      end else begin
        nv_known = 0;
        nv_tag   = 8'(k);
      end
      if (k == 0) begin
        vd_at_grant = 1;
        vd_at_grant_port = leg ? nv_leg_port : nv_port;
        vd_at_grant_tag = leg ? nv_leg_tag : nv_tag;
      end
      do_grant(tmpl_ids[k%4], sessions[k%2], g);
      if (k > 0)
        send_verdict(grant_cycle[g] + k, leg ? nv_leg_port : nv_port, leg ? nv_leg_tag : nv_tag, 0);
      if (k < term_word(g)) begin
        expect_abort(g, grant_cycle[g] + k + 2);
      end else begin
        lf_expected[g] = 1;
      end
      wait_idle();
      wait_late_fails();

      // the next frame reuses an aborted frame's numbers
      base = g;
      nv_default();
      do_grant(tmpl_ids[(k+1)%4], exp_session[base], g);
      if (exp_abort[base] && (exp_seq[g] != exp_seq[base] || exp_clord[g] != exp_clord[base] ||
                              before_ipid[g] != before_ipid[base]))
        fail("frame after an abort does not reuse its numbers");
      wait_idle();
    end
  endtask

  // Isolation: maximum frames of an aggressor leave back to back, and a
  // victim grant presented at a random point of an aggressor frame goes
  // next. Its Start follows the aggressor's by one maximum frame and the gap
  // (37 cycles) plus the cycles the PCS held the pins, and its wait from the
  // grant to its Start rises by no more than that over the single cycle of an
  // idle port.
  localparam MAX_FRAME_CYCLES = 37;
  int iso_worst = 0;

  function automatic int stalls_between(input int from, input int to);
    int count = 0;
    for (int c = from; c < to; c++) count += int'(pcs_stall.exists(c));
    return count;
  endfunction

  task automatic isolation_rounds(input int rounds);
    int ga[$];
    int gv[$];
    int arrive[$];
    int g;
    for (int i = 0; i < rounds; i++) begin
      nv_default();
      do_grant(tmpl_ids[1], sessions[0], g);
      ga.push_back(g);
      repeat ($urandom_range(0, MAX_FRAME_CYCLES - 2)) @(posedge clk);
      arrive.push_back(cyc + 1);
      nv_default();
      do_grant(tmpl_ids[(i%3==0)?0 : (i%3==1)?2 : 3], sessions[i%2], g);
      gv.push_back(g);
    end
    wait_idle();
    for (int i = 0; i < rounds; i++) begin
      int spacing;
      int stalls;
      int rise;
      spacing = start_cyc[gv[i]] - start_cyc[ga[i]];
      stalls  = stalls_between(start_cyc[ga[i]], start_cyc[gv[i]]);
      if (spacing != MAX_FRAME_CYCLES + stalls)
        fail($sformatf(
             "isolation: Starts %0d cycles apart with %0d stalls, expected %0d",
             spacing,
             stalls,
             MAX_FRAME_CYCLES + stalls
             ));
      rise = start_cyc[gv[i]] - arrive[i] - 1 - stalls_between(arrive[i], start_cyc[gv[i]]);
      if (rise > iso_worst) iso_worst = rise;
      if (rise > MAX_FRAME_CYCLES)
        fail($sformatf(
             "isolation: victim grant %0d waits %0d cycles beyond an idle port", gv[i], rise));
    end
  endtask

  // ==========================================================================
  // Cuts at each word
  // ==========================================================================
  // An order is cut in place of its word p, counted from the Start word (1 is
  // the preamble), up to the word that holds its Terminate, and one word
  // later it must go out whole. The ready gaps sit around the cycle in which
  // the Error word is placed: none, one with the verdict acting in it, one
  // with the verdict arriving in it, one after it that holds the Error word
  // on the pins, and one on each side.
  localparam CUT_PATTERNS = 5;
  localparam logic [31:0] WORD_CUT = 32'h0707_FDFE;
  localparam logic [31:0] WORD_IDLE_ALL = 32'h0707_0707;
  int cut_cases = 0;
  int cut_count = 0;

  // word k of frame g on the pins: Start, preamble, then bytes and FCS, the
  // Terminate and Idle
  task automatic frame_word(input int g, input int k, output logic [31:0] data,
                            output logic [3:0] ctrl);
    int b;
    if (k == 0) begin
      data = 32'h5555_55FB;
      ctrl = 4'b0001;
    end else if (k == 1) begin
      data = 32'hD555_5555;
      ctrl = 4'b0000;
    end else begin
      for (int lane = 0; lane < 4; lane++) begin
        b = 4 * (k - 2) + lane;
        if (b < exp_len[g] + 4) begin
          data[8*lane+:8] = exp_bytes[g][b];
          ctrl[lane] = 1'b0;
        end else begin
          data[8*lane+:8] = (b == exp_len[g] + 4) ? 8'hFD : 8'h07;
          ctrl[lane] = 1'b1;
        end
      end
    end
  endtask

  task automatic cut_case(input int t, input int p, input int pattern, input int session);
    int g;
    int g2;
    int len;
    int term_at;
    int term_lane;
    bit gap_before;
    bit gap_after;
    bit acts_in_gap;
    bit cut;
    int offset;
    int place;
    int i;
    int idle;
    int gap_bytes;
    logic [31:0] data;
    logic [3:0] ctrl;

    len = tmpl_mem[t][TD_LEN];
    term_at = 2 + (len + 4) / 4;
    term_lane = (len + 4) % 4;
    gap_before = (pattern == 1) || (pattern == 2) || (pattern == 4);
    gap_after = (pattern == 3) || (pattern == 4);
    acts_in_gap = (pattern == 1) || (pattern == 4);
    cut = (p <= term_at);

    // Word p is placed in the p-th cycle after the grant that the PCS takes,
    // and a verdict on the bus acts from the next cycle.
    offset = p + int'(gap_before) - 1 - int'(acts_in_gap);
    nv_default();
    nv_known = 0;
    nv_tag   = 8'(cut_cases);
    if (offset == 0) begin
      vd_at_grant = 1;
      vd_at_grant_port = nv_port;
      vd_at_grant_tag = nv_tag;
    end
    stall_at.delete();
    ready_mode = 3;
    word_log_cyc.delete();
    word_log_txd.delete();
    word_log_txc.delete();
    word_log_on = 1;
    do_grant(t, session, g);
    place = grant_cycle[g] + p + int'(gap_before);
    if (gap_before) stall_at[place-1] = 1;
    if (gap_after) stall_at[place+1] = 1;
    if (offset > 0) send_verdict(grant_cycle[g] + offset, nv_port, nv_tag, 0);
    if (cut) expect_abort(g, place + 1 + int'(gap_after));
    else lf_expected[g] = 1;

    // the next order waits for the port
    nv_default();
    do_grant(tmpl_ids[0], session, g2);
    if (cut && (exp_seq[g2] != exp_seq[g] || exp_clord[g2] != exp_clord[g]))
      fail("order after a cut does not reuse its numbers");
    wait_idle();
    wait_late_fails();
    word_log_on = 0;
    ready_mode = 0;

    // the words taken, from the Start of the cut order to the next Start
    i = 0;
    while (i < word_log_cyc.size() && !(word_log_cyc[i] > grant_cycle[g] &&
                                         word_log_txc[i][0] && word_log_txd[i][7:0] == 8'hFB))
      i++;
    for (int k = 0; k < (cut ? p : term_at + 1); k++) begin
      frame_word(g, k, data, ctrl);
      if (i >= word_log_cyc.size()) fail($sformatf("cut t%0d p%0d: word %0d not seen", t, p, k));
      if (word_log_txd[i] !== data || word_log_txc[i] !== ctrl)
        fail($sformatf(
             "cut t%0d p%0d pattern %0d: word %0d is %08x/%h, expected %08x/%h",
             t,
             p,
             pattern,
             k,
             word_log_txd[i],
             word_log_txc[i],
             data,
             ctrl
             ));
      i++;
    end
    if (cut) begin
      if (word_log_txd[i] !== WORD_CUT || word_log_txc[i] !== 4'hF)
        fail($sformatf(
             "cut t%0d p%0d pattern %0d: cut word is %08x/%h, expected %08x/f",
             t,
             p,
             pattern,
             word_log_txd[i],
             word_log_txc[i],
             WORD_CUT
             ));
      gap_bytes = 3;
      i++;
    end else begin
      gap_bytes = 4 - term_lane;
    end
    idle = 0;
    while (i < word_log_cyc.size() && word_log_txd[i] === WORD_IDLE_ALL &&
           word_log_txc[i] === 4'hF) begin
      idle++;
      i++;
    end
    if (i >= word_log_cyc.size() || word_log_txd[i] !== 32'h5555_55FB || word_log_txc[i] !== 4'h1)
      fail($sformatf("cut t%0d p%0d pattern %0d: no Start after %0d Idle words", t, p, pattern, idle
           ));
    if (word_log_cyc[i] != start_cyc[g2])
      fail($sformatf("cut t%0d p%0d: next Start is not the next order's", t, p));
    gap_bytes += 4 * idle;
    if (gap_bytes < MIN_IPG)
      fail($sformatf(
           "cut t%0d p%0d pattern %0d: %0d bytes before the next Start", t, p, pattern, gap_bytes));
    cut_cases++;
    cut_count += int'(cut);
  endtask

  initial begin
    int g;
    int g2;
    int no_start_count;
    int orders_aborted;
    int off;
    int dur;
    int words;
    int ack_cycle;
    int held_port;
    bit err;
    logic [CFG_DATA_W-1:0] rdata;
    logic [31:0] write_snd;
    int list_g[LIST_DEPTH];

    // reference self-test: CRC-32 of "123456789"
    for (int i = 0; i < 9; i++) frame_buf[i] = 8'h31 + 8'(i);
    if (fcs_of(9) != 32'hCBF4_3926) fail("reference CRC");

    for (int s = 0; s < UT_SESSIONS; s++) begin
      m_snd[s]   = 0;
      m_ack[s]   = 0;
      m_win[s]   = 0;
      m_clord[s] = 0;
      m_ipid[s]  = 0;
    end
    for (int p = 0; p < UT_PORTS; p++) sink_beats[p] = 0;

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
    write_session(sessions[0], 5'h1F, 32'hFFFF_FFC0, 32'h1234_5678, 16'hFFFF, 32'd1000, 16'hFFFE);
    write_session(sessions[1], 5'h1F, 32'h0000_1000, 32'h8765_4321, 16'h0200, 32'hFFFF_FFFE,
                  16'h1234);
    write_session(SBASE + 1, 5'b00101, 32'hAAAA_5555, 32'h0, 16'h1234, 32'h0, 16'h0);
    write_session(SBASE + 2, 5'b10000, 32'h0, 32'h0, 16'h0, 32'h0, 16'h8000);
    for (int s = SBASE; s < SBASE + SPP; s++) check_session(s);

    // refused requests
    expect_refused(1, TBL_TXB_SESSION, SBASE, 0);
    expect_refused(0, TBL_TXB_TEMPLATE, 0, 0);
    expect_refused(0, TBL_TXB_SESSION, (SBASE + SPP) % UT_SESSIONS, 1);
    expect_refused(0, TBL_TXB_TEMPLATE, UT_TEMPLATES * 4, 1);
    expect_refused(0, 4'd7, 0, 1);
    cfg_access(0, TBL_TXB_SESSION, SBASE, 1, CFG_UNIT_TXB + PORT + 1, '0, err, rdata, 0);
    for (int s = SBASE; s < SBASE + SPP; s++) check_session(s);
    feed_cfg_refused(0, TBL_TXB_TEMPLATE, 0);
    feed_cfg_refused(1, TBL_TXB_SESSION, 0);

    // back-to-back grants, PCS always ready, identification wraps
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
    for (int i = 0; i < 6; i++) begin
      nv_default();
      do_grant(100, sessions[i%2], g);
    end
    wait_idle();
    for (int s = SBASE; s < SBASE + SPP; s++) check_session(s);

    // isolation, with the PCS always ready and with ready gaps
    sched_timing = 1;
    isolation_rounds(40);
    ready_mode = 1;
    isolation_rounds(40);
    ready_mode   = 0;
    sched_timing = 0;
    $display("   isolation: worst rise of a victim's wait %0d cycles (limit %0d)", iso_worst,
             MAX_FRAME_CYCLES);

    // ------------------------------------------------------------------------
    // Verdicts
    // ------------------------------------------------------------------------
    // known bad at the grant: no Start, nothing reserved, exposure released
    nv_default();
    nv_known = 1;
    nv_bad   = 1;
    do_grant(tmpl_ids[1], sessions[0], g);
    expect_no_start(g);
    wait_idle();
    nv_default();
    nv_leg = 1;
    nv_leg_known = 1;
    nv_leg_bad = 1;
    do_grant(tmpl_ids[2], sessions[1], g);
    expect_no_start(g);
    wait_idle();
    for (int s = SBASE; s < SBASE + SPP; s++) check_session(s);

    // bad while the grant waits for the PCS: still before the Start
    ready_mode = 2;
    nv_default();
    nv_known = 0;
    nv_tag   = 8'hC3;
    do_grant(tmpl_ids[0], sessions[0], g);
    expect_no_start(g);
    send_verdict(grant_cycle[g] + 3, nv_port, 8'hC3, 0);
    repeat (8) @(posedge clk);
    ready_mode = 0;
    wait_idle();
    check_session(sessions[0]);

    // bad on the wire and after the end, deciding frame and leg frame
    verdict_sweep(0);
    verdict_sweep(1);
    for (int s = SBASE; s < SBASE + SPP; s++) check_session(s);

    // cuts at each word, the last byte in each lane, with ready gaps around
    for (int i = 0; i < 4; i++) begin
      int len;
      len = tmpl_mem[tmpl_ids[i]][TD_LEN];
      for (int p = 1; p <= 3 + (len + 4) / 4; p++)
      for (int pattern = 0; pattern < CUT_PATTERNS; pattern++)
      cut_case(tmpl_ids[i], p, pattern, sessions[p%2]);
    end
    for (int s = SBASE; s < SBASE + SPP; s++) check_session(s);
    $display("   cuts: %0d cases, %0d cut", cut_cases, cut_count);

    // A known good verdict is kept: the same tag turning bad later (a reused
    // tag) changes nothing, on the wire or in the late-fail list.
    nv_default();
    nv_port = 1;
    nv_tag  = 8'h55;
    do_grant(tmpl_ids[1], sessions[0], g);
    for (int k = 1; k < 30; k += 4) send_verdict(grant_cycle[g] + k, 1, 8'h55, 0);
    wait_idle();
    nv_default();
    nv_known = 0;
    nv_port = 2;
    nv_tag = 8'h66;
    nv_leg = 1;
    nv_leg_port = 3;
    nv_leg_tag = 8'h77;
    do_grant(tmpl_ids[0], sessions[1], g);
    send_verdict(grant_cycle[g] + 60, 2, 8'h66, 1);
    send_verdict(grant_cycle[g] + 70, 2, 8'h66, 0);
    send_verdict(grant_cycle[g] + 80, 3, 8'h77, 1);
    send_verdict(grant_cycle[g] + 90, 3, 8'h77, 0);
    repeat (120) @(posedge clk);
    wait_idle();
    wait_late_fails();
    if (lf_seen == 0) fail("no late fail seen in the sweeps");

    // Late-fail list: 32 sent orders with open verdicts, four sharing one
    // deciding frame. The 33rd grant waits until a verdict frees an entry.
    for (int i = 0; i < LIST_DEPTH; i++) begin
      nv_default();
      nv_known = 0;
      nv_port  = 3;
      nv_tag   = (i < 4) ? 8'hA0 : 8'(i);
      do_grant(tmpl_ids[i%4], sessions[i%2], g);
      list_g[i] = g;
    end
    wait_idle();
    nv_default();
    fork
      do_grant(tmpl_ids[0], sessions[0], g2);
      begin
        repeat (200) @(posedge clk);
        if (!req_pending || ready) fail("grant taken with the late-fail list full");
        send_verdict(cyc + 2, 3, 8'(10), 1);
      end
    join
    wait_idle();
    for (int i = 0; i < 4; i++) lf_expected[list_g[i]] = 1;
    send_verdict(cyc + 3, 3, 8'hA0, 0);
    for (int i = 4; i < LIST_DEPTH; i++) begin
      if (i == 10) continue;
      if (i % 5 == 0) lf_expected[list_g[i]] = 1;
      send_verdict(cyc + 5 + i, 3, 8'(i), i % 5 != 0);
    end
    repeat (60) @(posedge clk);
    wait_late_fails();

    // the list is empty again: 32 more open orders are taken without a stall
    for (int i = 0; i < LIST_DEPTH; i++) begin
      nv_default();
      nv_known = 0;
      nv_port  = 0;
      nv_tag   = 8'(i + 64);
      do_grant(tmpl_ids[i%4], sessions[i%2], g);
    end
    wait_idle();
    for (int i = 0; i < LIST_DEPTH; i++) send_verdict(cyc + 3 + i, 0, 8'(i + 64), 1);
    repeat (50) @(posedge clk);

    // open verdicts that turn out good at random times, with PCS gaps
    ready_mode = 1;
    for (int i = 0; i < 80; i++) begin
      nv_default();
      nv_known = 0;
      nv_tag   = 8'(i + 128);
      if (i % 3 == 0) begin
        nv_known = 1;
        nv_leg = 1;
        nv_leg_port = $urandom_range(UT_PORTS - 1);
        nv_leg_tag = 8'(i + 128);
      end
      do_grant(tmpl_ids[i%4], sessions[i%2], g);
      send_verdict(grant_cycle[g] + $urandom_range(1, 90), (i % 3 == 0) ? nv_leg_port : nv_port,
                   8'(i + 128), 1);
    end
    ready_mode = 0;
    wait_idle();
    repeat (100) @(posedge clk);

    // ------------------------------------------------------------------------
    // Session writes during a frame
    // ------------------------------------------------------------------------
    // The write waits for the frame's record, so a rollback never overwrites
    // it. Once with the frame sent and once with the frame aborted on a bad
    // verdict.
    for (int r = 0; r < 2; r++) begin
      nv_default();
      nv_known = (r == 0);
      nv_port  = 2;
      nv_tag   = 8'hE0 + 8'(r);
      do_grant(tmpl_ids[1], sessions[0], g);
      if (r == 1) begin
        send_verdict(grant_cycle[g] + 12, 2, nv_tag, 0);
        expect_abort(g, grant_cycle[g] + 14);
      end
      write_snd = 32'h7000_0000 + 32'(r);
      write_session(sessions[0], 5'b11001, write_snd, 0, 0, 32'h5000 + 32'(r), 16'h0F0F);
      ack_cycle = cyc - 1;
      if (rec_cycle[g] < 0 || ack_cycle <= rec_cycle[g])
        fail("session write not held until the frame ended");
      wait_idle();
      check_session(sessions[0]);
      nv_default();
      do_grant(tmpl_ids[0], sessions[0], g);
      if (exp_seq[g] != write_snd) fail("frame after a session write");
      wait_idle();
    end

    // ------------------------------------------------------------------------
    // Soft resets
    // ------------------------------------------------------------------------
    // soft reset inside a frame at every word position, PCS ready
    for (int i = 0; i < 40; i++) begin
      nv_default();
      do_grant(tmpl_ids[i%4], sessions[i%2], g);
      words = (exp_len[g] + 3) / 4;
      off   = i % (words + 2);
      dur   = (i % 3 == 0) ? 1 + $urandom_range(3) : 6 + $urandom_range(4);
      soft_reset_at(g, grant_cycle[g] + 1 + off, dur);
      if (!exp_abort[g]) fail("soft reset scenario expected an abort");
      if (dur >= 6) begin
        // ready returns in the first cycle after the soft reset falls
        while (cyc < soft_until - 1) @(posedge clk);
        nv_default();
        do_grant(tmpl_ids[(i+1)%4], sessions[i%2], g);
        if (grant_cycle[g] != soft_until + 1)
          fail($sformatf(
               "grant after soft reset taken in cycle %0d, not %0d", grant_cycle[g], soft_until + 1
               ));
      end
      wait_idle();
    end

    // a grant in the first cycle of a soft reset never starts
    @(posedge clk);
    soft_from  = cyc + 1;
    soft_until = cyc + 4;
    nv_default();
    do_grant(tmpl_ids[2], sessions[1], g);
    if (grant_cycle[g] != soft_from) fail("grant in the first soft reset cycle not taken");
    expect_no_start(g);
    wait_idle();

    // soft reset while the tail word leaves: no abort
    nv_default();
    do_grant(tmpl_ids[0], sessions[0], g);
    words = (exp_len[g] + 3) / 4;
    soft_reset_at(g, grant_cycle[g] + 3 + words, 2);
    if (exp_abort[g]) fail("tail soft reset scenario");
    wait_idle();

    // soft reset while the grant waits for the PCS: nothing reaches the wire
    ready_mode = 2;
    nv_default();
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
    for (int s = SBASE; s < SBASE + SPP; s++) check_session(s);

    // ------------------------------------------------------------------------
    // Host frames
    // ------------------------------------------------------------------------
    // new TCP frames are patched, a retransmission keeps its sequence number
    for (int i = 0; i < 6; i++) begin
      build_host(HF_TCP, sessions[i%2], $urandom_range(0, 60), i % 3, 0);
      host_frame(sessions[i%2], g);
    end
    wait_idle();
    build_host(HF_RETX, sessions[0], 20, 0, 0);
    host_frame(sessions[0], g);
    wait_idle();
    build_host(HF_RETX, sessions[1], 0, 2, 0);
    host_frame(sessions[1], g);
    wait_idle();

    // ARP on a session and a frame off any session pass unpatched
    build_host(HF_ARP, sessions[0], 0, 0, 0);
    host_frame(sessions[0], g);
    build_host(HF_PLAIN, sessions[0], 30, 0, PORT);
    host_frame(sessions[0], g);
    build_host(HF_UDP, sessions[1], 17, 0, 0);
    host_frame(sessions[1], g);
    wait_idle();
    if (exp_record[g] != 1 || exp_rec_len[g] != 0) fail("UDP host frame expectation");

    // exactly 128 bytes is taken, 129 bytes is refused whole
    build_host(HF_TCP, sessions[0], 128 - 54, 0, 0);
    if (hf_len != 128) fail("128-byte frame build");
    host_frame(sessions[0], g);
    wait_idle();
    build_raw(129, 16'(PORT) << HT_PORT_LSB);
    send_stream(PORT);
    repeat (10) @(posedge clk);
    if (refused_count != 1 || host_req) fail("129-byte frame not refused");
    build_raw(HOST_FRAME_MAX + 40, 16'h0010 | 16'(SBASE + 2));
    send_stream(PORT);
    repeat (10) @(posedge clk);
    if (refused_count != 2 || host_req) fail("168-byte frame not refused");
    build_host(HF_TCP, sessions[1], 10, 1, 0);
    host_frame(sessions[1], g);
    wait_idle();

    // orders and host frames interleaved, with PCS gaps and stream gaps
    ready_mode = 1;
    stream_gap_pct = 30;
    for (int i = 0; i < 20; i++) begin
      random_grant(g);
      build_host((i % 4 == 3) ? HF_RETX : HF_TCP, sessions[i%2], $urandom_range(0, 70), 0, 0);
      host_frame(sessions[i%2], g);
    end
    wait_idle();
    ready_mode = 0;
    stream_gap_pct = 0;
    for (int s = SBASE; s < SBASE + SPP; s++) check_session(s);

    // soft reset on the wire aborts a host frame and rolls its numbers back
    for (int i = 0; i < 4; i++) begin
      build_host((i == 3) ? HF_RETX : HF_TCP, sessions[0], 40, 0, 0);
      host_frame(sessions[0], g);
      soft_reset_at(g, grant_cycle[g] + 4 + 3 * i, 3);
      if (!exp_abort[g]) fail("host soft reset scenario expected an abort");
      wait_idle();
      build_host(HF_TCP, sessions[0], 12, 0, 0);
      host_frame(sessions[0], g2);
      if (exp_seq[g2] != exp_seq[g] && i != 3) fail("host frame after an abort");
      wait_idle();
    end
    check_session(sessions[0]);

    // soft reset on the wire of an ARP and a UDP frame on a session
    for (int i = 0; i < 2; i++) begin
      build_host((i == 0) ? HF_ARP : HF_UDP, sessions[0], 30, 0, 0);
      host_frame(sessions[0], g);
      soft_reset_at(g, grant_cycle[g] + 5 + 2 * i, 3);
      if (!exp_abort[g]) fail("soft reset of a session frame without TCP expected an abort");
      wait_idle();
      check_session(sessions[0]);
    end

    // An order aborted in its take cycle on a verdict known bad, right after
    // a host frame, leaves the next host frame in the buffer and requested.
    build_host(HF_TCP, sessions[0], 24, 0, 0);
    host_frame(sessions[0], g);
    wait_idle();
    build_host(HF_TCP, sessions[0], 36, 1, 0);
    send_stream(PORT);
    host_wait_request();
    nv_default();
    nv_known = 1;
    nv_bad   = 1;
    do_grant(tmpl_ids[1], sessions[0], g);
    expect_no_start(g);
    repeat (4) @(posedge clk);
    if (!host_req || dut_hs_ready) fail("host frame dropped by an aborted order");
    host_grant(sessions[0], g2);
    wait_idle();
    if (rec_cycle[g] < 0 || rec_cycle[g2] < 0) fail("records after an aborted order");
    check_session(sessions[0]);

    // A host frame granted in the first cycle of a soft reset aborts in its
    // take cycle, once after an order and once after a host frame. Its buffer
    // is freed at once, its record is marked aborted, and the next host frame
    // is requested and sent.
    for (int i = 0; i < 2; i++) begin
      if (i == 0) begin
        nv_default();
        do_grant(tmpl_ids[0], sessions[1], g);
      end else begin
        build_host(HF_TCP, sessions[1], 16, 0, 0);
        host_frame(sessions[1], g);
      end
      wait_idle();
      build_host((i == 0) ? HF_TCP : HF_RETX, sessions[1], 20 + 8 * i, 0, 0);
      send_stream(PORT);
      host_wait_request();
      @(posedge clk);
      soft_from  = cyc + 1;
      soft_until = cyc + 4;
      host_grant(sessions[1], g);
      if (grant_cycle[g] != soft_from) fail("host grant in the first soft reset cycle not taken");
      expect_no_start(g);
      repeat (3) @(posedge clk);
      if (host_req || !dut_hs_ready) fail("host frame aborted in its take cycle holds the buffer");
      build_host(HF_TCP, sessions[1], 28, 0, 0);
      host_frame(sessions[1], g2);
      wait_idle();
      if (rec_cycle[g] < 0) fail("host frame aborted in its take cycle left no record");
    end
    check_session(sessions[1]);

    // feed port: sent as soon as the port is idle, unpatched, no records
    for (int i = 0; i < 3; i++) begin
      build_raw(40 + 30 * i, 16'h0000);
      feed_frame();
    end
    build_raw(130, 16'h0000);
    send_stream(0);
    repeat (300) @(posedge clk);
    if (feed_seen != 3) fail("feed port host frames not sent");
    if (feed_refused_count != 1) fail("feed port long frame not refused");

    // stream routing to the other line ports, and to a port that does not exist
    for (int p = 1; p < UT_PORTS; p++) begin
      if (p == PORT) continue;
      held_port = sink_beats[p];
      build_raw(50, 16'(p) << HT_PORT_LSB);
      send_stream(p);
      if (sink_beats[p] != held_port + 7) fail($sformatf("stream to port %0d", p));
    end
    if (UT_SESSIONS / SPP + UT_FEED_PORTS > UT_PORTS || UT_PORTS < 8) begin
      build_raw(64, (UT_PORTS < 8) ? (16'(UT_PORTS) << HT_PORT_LSB) : 16'h0);
      send_stream(-1);
    end
    if (UT_SESSIONS < 16) begin
      build_raw(64, 16'h0010 | 16'(UT_SESSIONS));
      send_stream(-1);
    end
    repeat (20) @(posedge clk);
    if (host_req) fail("dropped stream frame reached the order port");

    // ------------------------------------------------------------------------
    // Hard reset
    // ------------------------------------------------------------------------
    // hard reset in mid-frame, then a grant as soon as ready returns
    nv_default();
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
      m_ipid[s]  = 0;
    end
    stx_next = g + 1;
    rx_frame = g + 1;
    start_wait_grant = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #2;
    if (!s_tready) fail("stream not ready in the first cycle after reset");
    nv_default();
    do_grant(tmpl_ids[2], sessions[1], g);
    if (grant_cycle[g] != first_cycle_after_reset + 1)
      fail("grant not taken in the second cycle after reset");
    wait_idle();
    for (int i = 0; i < 5; i++) random_grant(g);
    build_host(HF_TCP, sessions[1], 33, 0, 0);
    host_frame(sessions[1], g);
    wait_idle();

    // final session state
    no_start_count = 0;
    for (int i = 0; i < n_grants; i++) no_start_count += int'(exp_no_start[i] && !exp_dropped[i]);
    for (int s = SBASE; s < SBASE + SPP; s++) check_session(s);
    if (tx_frame_count != frames_good) fail("frame pulses do not match frames");
    orders_aborted = 0;
    for (int i = 0; i < n_grants; i++)
    orders_aborted += int'(exp_abort[i] && !exp_dropped[i] && exp_kind[i] == FK_ORDER);
    if (rel_count != orders_aborted)
      fail($sformatf("%0d releases for %0d aborted orders", rel_count, orders_aborted));
    if (lf_expected.size() != 0) fail("late fails missing");

    $display(
        "PASS tb_txb frames %0d aborted %0d no-start %0d records %0d releases %0d late-fails %0d feed %0d cycles %0d",
        frames_good, frames_aborted, no_start_count, stx_count, rel_count, lf_seen, feed_seen, cyc);
    $finish;
  end

endmodule
