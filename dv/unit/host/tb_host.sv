// ============================================================================
// tb_host.sv : ut_host unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_host;

`include "ut_build.vh"
`include "ut_defs.vh"

  // The register map is taken from the software header. The RTL's own
  // UT_ID_VALUE shadows the imported name, so that one is named in full.
  import ut_regs::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int WINDOWS = UT_STRATS + 1;
  localparam int ROWS_PER_STRAT = UT_SLOT_ROWS / UT_STRATS;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [3:0] FAKE_BAD_TABLE = 4'hF;
  localparam int RINGS = UT_STRATS + UT_SESSIONS;
  localparam int FP = UT_FEED_PORTS;
  localparam int OP = UT_ORDER_PORTS;
  localparam int SESS_PER_PORT = UT_SESSIONS / UT_ORDER_PORTS;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #1.5515 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_host: watchdog expired at cycle %0d", cycle);
    end
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                                  s_axil_awvalid = 1'b0;
  logic                                  s_axil_awready;
  logic [               AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic [               AXIL_USER_W-1:0] s_axil_awuser = '0;
  logic                                  s_axil_wvalid = 1'b0;
  logic                                  s_axil_wready;
  logic [                          31:0] s_axil_wdata = '0;
  logic [                           3:0] s_axil_wstrb = '0;
  logic                                  s_axil_bvalid;
  logic                                  s_axil_bready = 1'b0;
  logic [                           1:0] s_axil_bresp;
  logic                                  s_axil_arvalid = 1'b0;
  logic                                  s_axil_arready;
  logic [               AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic [               AXIL_USER_W-1:0] s_axil_aruser = '0;
  logic                                  s_axil_rvalid;
  logic                                  s_axil_rready = 1'b0;
  logic [                          31:0] s_axil_rdata;
  logic [                           1:0] s_axil_rresp;

  logic                                  cfg_req_o;
  logic [                     CFG_W-1:0] cfg_o;
  logic                                  cfg_ack_i = 1'b0;
  logic                                  cfg_err_i = 1'b0;
  logic [                CFG_DATA_W-1:0] cfg_rdata_i = '0;

  logic [                  UT_PORTS-1:0] port_soft_rst_o;
  logic [               UT_PORTS*16-1:0] port_max_len_o;
  logic [               UT_PORTS*32-1:0] port_group_o;
  logic [               UT_PORTS*16-1:0] port_udp_o;
  logic [                  UT_PORTS-1:0] port_match_en_o;
  logic [                  UT_FEEDS-1:0] feed_next_seq_wr_o;
  logic [                     SEQ_W-1:0] feed_next_seq_o;
  logic [                  UT_FEEDS-1:0] feed_clear_valid_o;
  logic [                          31:0] feed_clear_o;
  logic [               UT_FEEDS*16-1:0] feed_age_limit_o;
  logic [               UT_FEEDS*32-1:0] feed_hole_timeout_o;
  logic [       UT_STRATS*SESSION_W-1:0] strat_session_o;
  logic [               UT_STRATS*3-1:0] strat_weight_o;
  logic [           UT_STRATS*ROW_W-1:0] strat_row_base_o;
  logic [       UT_STRATS*(ROW_W+1)-1:0] strat_row_count_o;
  logic [              UT_STRATS*32-1:0] strat_max_qty_o;
  logic [              UT_STRATS*64-1:0] strat_max_notional_o;
  logic [              UT_STRATS*32-1:0] strat_band_o;
  logic [              UT_STRATS*32-1:0] strat_max_exposure_o;
  logic [              UT_STRATS*32-1:0] strat_max_position_o;
  logic [              UT_STRATS*32-1:0] strat_bucket_rate_o;
  logic [              UT_STRATS*16-1:0] strat_bucket_depth_o;
  logic [                 UT_STRATS-1:0] strat_kill_o;
  logic [              UT_STRATS*16-1:0] strat_ttl_o;
  logic [              UT_STRATS*32-1:0] strat_share_rate_o;
  logic [              UT_STRATS*16-1:0] strat_share_depth_o;
  logic [            UT_SESSIONS*32-1:0] sess_rate_o;
  logic [            UT_SESSIONS*16-1:0] sess_depth_o;
  logic [               UT_SESSIONS-1:0] sess_hold_o;
  logic [                 UT_STRATS-1:0] bank_req_o;
  logic [                          31:0] time_incr_o;
  logic                                  time_adjust_valid_o;
  logic [                          63:0] time_adjust_o;

  logic [        UT_FEEDS*UT_STRATS-1:0] bank_i = '0;
  logic [            UT_FEEDS*SEQ_W-1:0] feed_next_seq_i = '0;
  logic [                          63:0] time_now_i = '0;
  logic [                   STAMP_W-1:0] time_stamp_i = '0;

  logic [                  UT_PORTS-1:0] rx_frame_i = '0;
  logic [                  UT_PORTS-1:0] rx_bad_i = '0;
  logic [                  UT_PORTS-1:0] tx_frame_i = '0;
  logic [                  UT_FEEDS-1:0] feed_msg_i = '0;
  logic [                  UT_FEEDS-1:0] feed_dup_i = '0;
  logic [                  UT_FEEDS-1:0] feed_oor_i = '0;
  logic [                  UT_FEEDS-1:0] feed_stale_i = '0;
  logic [            UT_FEEDS*GEN_W-1:0] feed_gen_i = '0;
  logic [                UT_FEEDS*2-1:0] feed_dead_i = '0;
  logic [                  UT_FEEDS-1:0] feed_gap_i = '0;
  logic [            UT_FEEDS*SEQ_W-1:0] feed_gap_first_i = '0;
  logic [            UT_FEEDS*SEQ_W-1:0] feed_gap_last_i = '0;
  logic [                  UT_FEEDS-1:0] feed_unknown_i = '0;
  logic [                  UT_FEEDS-1:0] feed_trunc_i = '0;
  logic [                  UT_FEEDS-1:0] feed_age_i = '0;
  logic [                  UT_FEEDS-1:0] feed_ev_valid_i = '0;
  logic [             UT_FEEDS*EV_W-1:0] feed_ev_i = '0;
  logic [                  UT_PORTS-1:0] port_rx_drop_i = '0;
  logic [                  UT_PORTS-1:0] port_tx_refused_i = '0;
  logic [                 UT_STRATS-1:0] risk_rj_valid_i = '0;
  logic [            UT_STRATS*RJ_W-1:0] risk_rj_i = '0;

  // each strategy's rejects on its first risk lane, the other lanes idle
  logic [         UT_STRATS*UT_FEEDS-1:0] risk_lane_valid;
  logic [    UT_STRATS*UT_FEEDS*RJ_W-1:0] risk_lane;
  always_comb begin
    risk_lane_valid = '0;
    risk_lane       = '0;
    for (int s = 0; s < UT_STRATS; s++) begin
      risk_lane_valid[s*UT_FEEDS] = risk_rj_valid_i[s];
      risk_lane[s*UT_FEEDS*RJ_W+:RJ_W] = risk_rj_i[s*RJ_W+:RJ_W];
    end
  end
  logic [                 UT_STRATS-1:0] sched_rj_valid_i = '0;
  logic [            UT_STRATS*RJ_W-1:0] sched_rj_i = '0;
  logic [                  UT_PORTS-1:0] stx_valid_i = '0;
  logic [               UT_SESSIONS-1:0] sess_grant_i = '0;
  logic [            UT_PORTS*STX_W-1:0] stx_i = '0;
  logic [                  UT_PORTS-1:0] lf_valid_i = '0;
  logic [             UT_PORTS*EV_W-1:0] lf_i = '0;
  logic [UT_FEEDS*UT_STRATS*WAY_CNT_W-1:0] strat_extra_i = '0;
  logic [UT_FEEDS*UT_STRATS*WAY_CNT_W-1:0] strat_leg_miss_i = '0;

  logic                                  m_axi_awvalid;
  logic                                  m_axi_awready = 1'b0;
  logic [                           3:0] m_axi_awid;
  logic [                          63:0] m_axi_awaddr;
  logic [                           7:0] m_axi_awlen;
  logic [                           2:0] m_axi_awsize;
  logic [                           1:0] m_axi_awburst;
  logic                                  m_axi_wvalid;
  logic                                  m_axi_wready = 1'b0;
  logic [                         127:0] m_axi_wdata;
  logic [                          15:0] m_axi_wstrb;
  logic                                  m_axi_wlast;
  logic                                  m_axi_bvalid = 1'b0;
  logic                                  m_axi_bready;
  logic [                           3:0] m_axi_bid = '0;
  logic [                           1:0] m_axi_bresp = '0;

  ut_host dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awuser       (s_axil_awuser),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_aruser       (s_axil_aruser),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .cfg_req_o           (cfg_req_o),
      .cfg_o               (cfg_o),
      .cfg_ack_i           (cfg_ack_i),
      .cfg_err_i           (cfg_err_i),
      .cfg_rdata_i         (cfg_rdata_i),
      .port_soft_rst_o     (port_soft_rst_o),
      .port_max_len_o      (port_max_len_o),
      .port_group_o        (port_group_o),
      .port_udp_o          (port_udp_o),
      .port_match_en_o     (port_match_en_o),
      .feed_next_seq_wr_o  (feed_next_seq_wr_o),
      .feed_next_seq_o     (feed_next_seq_o),
      .feed_clear_valid_o  (feed_clear_valid_o),
      .feed_clear_o        (feed_clear_o),
      .feed_age_limit_o    (feed_age_limit_o),
      .feed_hole_timeout_o (feed_hole_timeout_o),
      .strat_session_o     (strat_session_o),
      .strat_weight_o      (strat_weight_o),
      .strat_row_base_o    (strat_row_base_o),
      .strat_row_count_o   (strat_row_count_o),
      .strat_max_qty_o     (strat_max_qty_o),
      .strat_max_notional_o(strat_max_notional_o),
      .strat_band_o        (strat_band_o),
      .strat_max_exposure_o(strat_max_exposure_o),
      .strat_max_position_o(strat_max_position_o),
      .strat_bucket_rate_o (strat_bucket_rate_o),
      .strat_bucket_depth_o(strat_bucket_depth_o),
      .strat_kill_o        (strat_kill_o),
      .strat_ttl_o         (strat_ttl_o),
      .strat_share_rate_o  (strat_share_rate_o),
      .strat_share_depth_o (strat_share_depth_o),
      .sess_rate_o         (sess_rate_o),
      .sess_depth_o        (sess_depth_o),
      .sess_hold_o         (sess_hold_o),
      .bank_req_o          (bank_req_o),
      .time_incr_o         (time_incr_o),
      .time_adjust_valid_o (time_adjust_valid_o),
      .time_adjust_o       (time_adjust_o),
      .bank_i              (bank_i),
      .feed_next_seq_i     (feed_next_seq_i),
      .time_now_i          (time_now_i),
      .time_stamp_i        (time_stamp_i),
      .rx_frame_i          (rx_frame_i),
      .rx_bad_i            (rx_bad_i),
      .tx_frame_i          (tx_frame_i),
      .feed_msg_i          (feed_msg_i),
      .feed_dup_i          (feed_dup_i),
      .feed_oor_i          (feed_oor_i),
      .feed_stale_i        (feed_stale_i),
      .feed_gen_i          (feed_gen_i),
      .feed_dead_i         (feed_dead_i),
      .feed_gap_i          (feed_gap_i),
      .feed_gap_first_i    (feed_gap_first_i),
      .feed_gap_last_i     (feed_gap_last_i),
      .feed_unknown_i      (feed_unknown_i),
      .feed_trunc_i        (feed_trunc_i),
      .feed_age_i          (feed_age_i),
      .feed_ev_valid_i     (feed_ev_valid_i),
      .feed_ev_i           (feed_ev_i),
      .port_rx_drop_i      (port_rx_drop_i),
      .port_tx_refused_i   (port_tx_refused_i),
      .risk_rj_valid_i     (risk_lane_valid),
      .risk_rj_i           (risk_lane),
      .sched_rj_valid_i    (sched_rj_valid_i),
      .sched_rj_i          (sched_rj_i),
      .stx_valid_i         (stx_valid_i),
      .stx_i               (stx_i),
      .sess_grant_i        (sess_grant_i),
      .lf_valid_i          (lf_valid_i),
      .lf_i                (lf_i),
      .strat_extra_i       (strat_extra_i),
      .strat_leg_miss_i    (strat_leg_miss_i)
  );

  // ==========================================================================
  // Failure reporting
  // ==========================================================================
  int checks = 0;

  function automatic void expect_eq(string what, logic [63:0] got, logic [63:0] want);
    checks++;
    if (got !== want) begin
      $fatal(1, "tb_host: %s: got %h, expected %h (cycle %0d)", what, got, want, cycle);
    end
  endfunction

  // ==========================================================================
  // Register model
  // ==========================================================================
  // Values, writable bits and counters are keyed by window << 16 | offset.
  logic [31:0] rw_value[int];
  logic [31:0] rw_mask[int];
  logic [31:0] count_value[int];
  logic [31:0] fw_count_model;
  logic [UT_STRATS-1:0] bank_model;
  logic [31:0] now_hi_model;
  logic [31:0] cmd_model[WINDOWS];
  logic [2:0] status_model[WINDOWS];
  bit ring_enable_model[RINGS];
  bit ring_error_model[RINGS];
  logic [15:0] ring_head_model[RINGS];

  function automatic int key(int window, int offset);
    return (window << 16) | offset;
  endfunction

  // Addresses, AxUSER values and register offsets come from the software
  // register header, compiled into the bench (ut_regs_dpi.cpp).
  function automatic logic [AXIL_ADDR_W-1:0] address(int window, int offset);
    int unsigned base = (window == 0) ? UT_GLOBAL_WINDOW : UT_STRAT_WINDOW(window - 1);
    return AXIL_ADDR_W'(base | offset);
  endfunction

  function automatic logic [AXIL_USER_W-1:0] user(int id, bit admin);
    return AXIL_USER_W'(UT_AXUSER_STRAT(id) | (admin ? UT_AXUSER_ADMIN : 0));
  endfunction

  function automatic int port_reg(int p, int r);
    return UT_REG_PORT(p, r);
  endfunction

  function automatic int feed_reg(int f, int r);
    return UT_REG_FEED(f, r);
  endfunction

  function automatic int strat_reg(int s, int r);
    return UT_REG_STRAT(s, r);
  endfunction

  function automatic int sess_reg(int k, int r);
    return UT_REG_SESS(k, r);
  endfunction

  function automatic int time_reg(int r);
    return UT_REG_TIME(r);
  endfunction

  function automatic void add_rw(int window, int offset, logic [31:0] reset, logic [31:0] mask);
    rw_value[key(window, offset)] = reset;
    rw_mask[key(window, offset)]  = mask;
  endfunction

  // 8.24 nanoseconds per cycle at 322.265625 MHz
  function automatic logic [31:0] nominal_incr();
    real ns;
    ns = 1.0e9 / 322265625.0;
    return 32'($rtoi(ns * 16777216.0 + 0.5));
  endfunction

  function automatic void model_reset();
    rw_value.delete();
    rw_mask.delete();
    count_value.delete();
    fw_count_model = 0;
    bank_model = '0;
    now_hi_model = 0;
    add_rw(0, UT_REG_PORT_RESET, 0, (32'd1 << UT_PORTS) - 1);
    for (int p = 0; p < UT_PORTS; p++) begin
      add_rw(0, port_reg(p, UT_PR_MAX_LEN), 1522, UT_PR_MAX_LEN_MASK);
      add_rw(0, port_reg(p, UT_PR_GROUP), 0, 32'hFFFF_FFFF);
      add_rw(0, port_reg(p, UT_PR_UDP), 0, UT_PR_UDP_PORT_MASK | UT_PR_UDP_MATCH_EN);
      count_value[key(0, port_reg(p, UT_PR_RX_FRAMES))] = 0;
      count_value[key(0, port_reg(p, UT_PR_RX_BAD))] = 0;
      count_value[key(0, port_reg(p, UT_PR_TX_FRAMES))] = 0;
      count_value[key(0, port_reg(p, UT_PR_RX_DROP))] = 0;
      count_value[key(0, port_reg(p, UT_PR_TX_REFUSED))] = 0;
    end
    for (int f = 0; f < UT_FEEDS; f++) begin
      add_rw(0, feed_reg(f, UT_FR_HOLE_TIMEOUT), 0, 32'hFFFF_FFFF);
      add_rw(0, feed_reg(f, UT_FR_AGE_LIMIT), 0, UT_FR_AGE_LIMIT_MASK);
      count_value[key(0, feed_reg(f, UT_FR_OOR_COUNT))] = 0;
      count_value[key(0, feed_reg(f, UT_FR_MSG_COUNT))] = 0;
      count_value[key(0, feed_reg(f, UT_FR_DUP_COUNT))] = 0;
      count_value[key(0, feed_reg(f, UT_FR_GAP_COUNT))] = 0;
      count_value[key(0, feed_reg(f, UT_FR_UNKNOWN))] = 0;
      count_value[key(0, feed_reg(f, UT_FR_TRUNC))] = 0;
      count_value[key(0, feed_reg(f, UT_FR_AGE_COUNT))] = 0;
      count_value[key(0, feed_reg(f, UT_FR_GAP_FIRST))] = 0;
      count_value[key(0, feed_reg(f, UT_FR_GAP_LAST))] = 0;
    end
    for (int s = 0; s < UT_STRATS; s++) begin
      add_rw(0, strat_reg(s, UT_SR_SESSION), s, UT_SR_SESSION_MASK);
      add_rw(0, strat_reg(s, UT_SR_WEIGHT), 1, UT_SR_WEIGHT_MASK);
      add_rw(0, strat_reg(s, UT_SR_ROW_BASE), s * ROWS_PER_STRAT, UT_SR_ROW_BASE_MASK);
      add_rw(0, strat_reg(s, UT_SR_ROW_COUNT), ROWS_PER_STRAT, UT_SR_ROW_COUNT_MASK);
      add_rw(0, strat_reg(s, UT_SR_MAX_QTY), 0, 32'hFFFF_FFFF);
      add_rw(0, strat_reg(s, UT_SR_NOTIONAL_LO), 0, 32'hFFFF_FFFF);
      add_rw(0, strat_reg(s, UT_SR_NOTIONAL_HI), 0, 32'hFFFF_FFFF);
      add_rw(0, strat_reg(s, UT_SR_BAND), 0, 32'hFFFF_FFFF);
      add_rw(0, strat_reg(s, UT_SR_MAX_EXPOSURE), 0, 32'hFFFF_FFFF);
      add_rw(0, strat_reg(s, UT_SR_MAX_POSITION), 0, 32'hFFFF_FFFF);
      add_rw(0, strat_reg(s, UT_SR_BUCKET_RATE), 0, 32'hFFFF_FFFF);
      add_rw(0, strat_reg(s, UT_SR_BUCKET_DEPTH), 0, UT_SR_BUCKET_DEPTH_MASK);
      add_rw(0, strat_reg(s, UT_SR_KILL), 0, UT_SR_KILL_BIT | UT_SR_KILL_ON_LATE_FAIL);
      add_rw(0, strat_reg(s, UT_SR_TTL), 0, 32'h0000_FFFF);
      add_rw(0, strat_reg(s, UT_SR_SHARE_RATE), 0, 32'hFFFF_FFFF);
      add_rw(0, strat_reg(s, UT_SR_SHARE_DEPTH), 0, 32'h0000_FFFF);
      count_value[key(s + 1, UT_REG_S_ORDERS)] = 0;
      count_value[key(s + 1, UT_REG_S_REJECTS)] = 0;
      count_value[key(s + 1, UT_REG_S_EXTRA)] = 0;
      count_value[key(s + 1, UT_REG_S_LEG_MISS)] = 0;
      count_value[key(s + 1, UT_REG_S_ABORTED)] = 0;
      count_value[key(s + 1, UT_REG_S_LATE_FAIL)] = 0;
      count_value[key(s + 1, UT_REG_S_RING_DROP)] = 0;
      for (int r = 1; r <= 10; r++) count_value[key(s + 1, UT_REG_S_REASON(r))] = 0;
      add_rw(s + 1, UT_REG_S_RING_LO, 0, 32'hFFFF_FFC0);
      add_rw(s + 1, UT_REG_S_RING_HI, 0, 32'hFFFF_FFFF);
      add_rw(s + 1, UT_REG_S_RING_SIZE, 0, 32'h0000_001F);
      add_rw(s + 1, UT_REG_S_RING_TAIL, 0, 32'h0000_FFFF);
    end
    for (int k = 0; k < UT_SESSIONS; k++) begin
      add_rw(0, sess_reg(k, UT_SE_RATE), 0, 32'hFFFF_FFFF);
      add_rw(0, sess_reg(k, UT_SE_DEPTH), 0, 32'h0000_FFFF);
      add_rw(0, sess_reg(k, UT_SE_RING_LO), 0, 32'hFFFF_FFC0);
      add_rw(0, sess_reg(k, UT_SE_RING_HI), 0, 32'hFFFF_FFFF);
      add_rw(0, sess_reg(k, UT_SE_RING_SIZE), 0, 32'h0000_001F);
      add_rw(0, sess_reg(k, UT_SE_RING_TAIL), 0, 32'h0000_FFFF);
    end
    for (int r = 0; r < RINGS; r++) begin
      ring_enable_model[r] = 0;
      ring_error_model[r] = 0;
      ring_head_model[r] = 0;
    end
    add_rw(0, time_reg(UT_TR_INCR), nominal_incr(), 32'hFFFF_FFFF);
    add_rw(0, time_reg(UT_TR_ADJUST_LO), 0, 32'hFFFF_FFFF);
    add_rw(0, time_reg(UT_TR_ADJUST_HI), 0, 32'hFFFF_FFFF);
    for (int w = 0; w < WINDOWS; w++) begin
      for (int i = 0; i < 10; i++) begin
        add_rw(w, UT_REG_DATA(i), 0, 32'hFFFF_FFFF);
      end
      add_rw(w, UT_REG_INDEX, 0, 32'h0000_FFFF);
      cmd_model[w] = 0;
      status_model[w] = 0;
    end
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] build_value();
    return 32'(UT_FEEDS) | (32'(UT_ORDER_PORTS) << 4) | (32'(UT_STRATS) << 8) |
        (32'(UT_SESSIONS) << 13) | (32'(UT_SPREAD) << 18);
  endfunction

  function automatic bit pending_model(int s);
    for (int f = 0; f < UT_FEEDS; f++) begin
      if (bank_i[f*UT_STRATS+s] != bank_model[s]) return 1;
    end
    return 0;
  endfunction

  // ring r is strategy r below UT_STRATS and session r - UT_STRATS above
  function automatic int ring_key(int r, int word);
    if (r < UT_STRATS) return key(r + 1, UT_REG_S_RING_LO + 4 * word);
    return key(0, sess_reg(r - UT_STRATS, UT_SE_RING_LO + 4 * word));
  endfunction

  function automatic int ring_log2(int r);
    int size = rw_value[ring_key(r, 2)] & 32'h1F;
    if (size == 0) return 1;
    if (size > 16) return 16;
    return size;
  endfunction

  // records a ring holds, 65,535 for a ring of 65,536
  function automatic int ring_room(int r);
    return (ring_log2(r) == 16) ? 65535 : (1 << ring_log2(r));
  endfunction

  function automatic bit ring_full_model(int r);
    logic [15:0] used = ring_head_model[r] - 16'(rw_value[ring_key(r, 4)]);
    return (int'(used) >= (1 << ring_log2(r))) || (used == 16'hFFFF);
  endfunction

  function automatic logic [31:0] ring_status_model(int r);
    return (ring_enable_model[r] ? UT_RG_ENABLE : 0) | (ring_error_model[r] ? UT_RG_ERROR : 0) |
        (ring_full_model(r) ? UT_RG_FULL : 0);
  endfunction

  // expected read data of an allowed access
  function automatic logic [31:0] expect_read(int window, int offset);
    int k = key(window, offset);
    for (int r = 0; r < RINGS; r++) begin
      if (k == ring_key(r, 3)) return 32'(ring_head_model[r]);
      if (k == ring_key(r, 5)) return ring_status_model(r);
    end
    if (rw_value.exists(k)) return rw_value[k];
    if (count_value.exists(k)) return count_value[k];
    if (offset == UT_REG_CMD) return cmd_model[window];
    if (offset == UT_REG_CMD_STATUS) return 32'(status_model[window]);
    if (window == 0) begin
      if (offset == UT_REG_ID) return ut_regs::UT_ID_VALUE;
      if (offset == UT_REG_BUILD) return build_value();
      if (offset == UT_REG_FW_COUNT) return fw_count_model;
      for (int f = 0; f < UT_FEEDS; f++) begin
        if (offset == feed_reg(f, UT_FR_NEXT_SEQ)) return feed_next_seq_i[f*SEQ_W+:SEQ_W];
        if (offset == feed_reg(f, UT_FR_STATUS)) begin
          return 32'(feed_stale_i[f]) | (32'(feed_gen_i[f*GEN_W+:GEN_W]) << FS_GEN_LSB) |
              (32'(feed_dead_i[f*2+:2]) << FS_DEAD_LSB);
        end
      end
      if (offset == time_reg(UT_TR_NOW_HI)) return now_hi_model;
      if (offset == time_reg(UT_TR_CYCLE)) return 32'(time_stamp_i);
      return 0;
    end
    if (offset == UT_REG_S_STATUS) begin
      logic [31:0] status = 0;
      if (bank_model[window-1]) status |= UT_SS_BANK;
      if (pending_model(window - 1)) status |= UT_SS_PENDING;
      if (rw_value[key(0, strat_reg(window - 1, UT_SR_KILL))] & UT_SR_KILL_BIT) status |= UT_SS_KILLED;
      return status;
    end
    return 0;
  endfunction

  // ==========================================================================
  // AXI4-Lite master
  // ==========================================================================
  // One process drives each channel pair and the test tasks queue accesses to
  // it, so the handshake code exists once instead of at every call site.
  // Stimulus changes with non-blocking assignments after a rising edge and
  // handshakes are sampled at the next rising edge.
  localparam int ACT_RAW = 0;
  localparam int ACT_OKAY = 1;
  localparam int ACT_CHECK = 2;
  localparam int ACT_REFUSED = 3;

  typedef struct {
    int window;
    int offset;
    logic [AXIL_USER_W-1:0] id;
    logic [31:0] data;
    logic [3:0] strb;
    int order;
    int action;
  } access_t;

  access_t write_queue[$];
  access_t read_queue[$];

  // allowed writes of plain registers, with the cycles that bound them
  typedef struct {
    int key;
    logic [31:0] value;
    longint start;
    longint finish;
  } write_log_t;

  write_log_t write_log[$];
  int write_queued = 0;
  int write_done = 0;
  int read_queued = 0;
  int read_done = 0;
  access_t write_current;
  logic [1:0] write_resp;
  logic [1:0] read_resp;
  logic [31:0] read_data;
  int order_seen[3] = '{0, 0, 0};

  // An access in flight when reset is asserted is abandoned without
  // touching the bus again, because the test then drives the bus itself.
  int reset_epoch = 0;

  always @(negedge rst_n) reset_epoch++;

  function automatic logic [AXIL_USER_W-1:0] owner(int window);
    return (window == 0) ? user($urandom_range(15), 1) : user(window - 1, $urandom_range(1));
  endfunction

  function automatic void count_refused();
    if (fw_count_model != 32'hFFFF_FFFF) fw_count_model++;
  endfunction

  // write channel
  initial forever begin
    access_t a;
    int epoch;
    longint write_start;
    int aw_delay;
    int w_delay;
    bit aw_done;
    bit w_done;
    wait (write_queued != write_done);
    a = write_queue.pop_front();
    write_current = a;
    write_start = cycle;
    epoch = reset_epoch;
    order_seen[a.order]++;
    aw_delay = (a.order == 2) ? $urandom_range(1, 3) : 0;
    w_delay  = (a.order == 1) ? $urandom_range(1, 3) : 0;
    aw_done  = 0;
    w_done   = 0;
    for (int t = 0; !(aw_done && w_done) && epoch == reset_epoch; t++) begin
      if (t == aw_delay) begin
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr  <= address(a.window, a.offset);
        s_axil_awuser  <= a.id;
      end
      if (t == w_delay) begin
        s_axil_wvalid <= 1'b1;
        s_axil_wdata  <= a.data;
        s_axil_wstrb  <= a.strb;
      end
      @(posedge clk);
      if (epoch != reset_epoch) break;
      if (!aw_done && t >= aw_delay && s_axil_awready) begin
        aw_done = 1;
        s_axil_awvalid <= 1'b0;
        s_axil_awaddr  <= 'x;
      end
      if (!w_done && t >= w_delay && s_axil_wready) begin
        w_done = 1;
        s_axil_wvalid <= 1'b0;
        s_axil_wdata  <= 'x;
      end
    end
    while (epoch == reset_epoch) begin
      bit ready_now;
      ready_now = ($urandom_range(3) != 0);
      s_axil_bready <= ready_now;
      @(posedge clk);
      if (s_axil_bvalid && ready_now) begin
        write_resp = s_axil_bresp;
        s_axil_bready <= 1'b0;
        break;
      end
    end

    // checks and model update for the allowed and refused kinds
    if (epoch == reset_epoch) begin
      int k;
      k = key(a.window, a.offset);
      if (a.action == ACT_OKAY) begin
        expect_eq($sformatf("bresp w%0d %h", a.window, a.offset), write_resp, OKAY);
        if (rw_value.exists(k)) begin
          rw_value[k] = ((rw_value[k] & ~byte_mask(a.strb)) | (a.data & byte_mask(a.strb))) & rw_mask[k];
          write_log.push_back('{k, rw_value[k], write_start, cycle});
        end
      end else if (a.action == ACT_REFUSED) begin
        expect_eq($sformatf("refused bresp w%0d id %h", a.window, a.id), write_resp, SLVERR);
        count_refused();
      end
    end
    write_done++;
  end

  // read channel
  initial forever begin
    access_t a;
    int epoch;
    wait (read_queued != read_done);
    a = read_queue.pop_front();
    epoch = reset_epoch;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= address(a.window, a.offset);
    s_axil_aruser  <= a.id;
    do @(posedge clk); while (!s_axil_arready && epoch == reset_epoch);
    if (epoch == reset_epoch) begin
      s_axil_arvalid <= 1'b0;
      s_axil_araddr  <= 'x;
    end
    while (epoch == reset_epoch) begin
      bit ready_now;
      ready_now = ($urandom_range(3) != 0);
      s_axil_rready <= ready_now;
      @(posedge clk);
      if (s_axil_rvalid && ready_now) begin
        read_data = s_axil_rdata;
        read_resp = s_axil_rresp;
        s_axil_rready <= 1'b0;
        break;
      end
    end

    if (epoch == reset_epoch) begin
      if (a.action == ACT_OKAY || a.action == ACT_CHECK) begin
        expect_eq($sformatf("rresp w%0d %h", a.window, a.offset), read_resp, OKAY);
      end
      if (a.action == ACT_CHECK) begin
        expect_eq($sformatf("rdata w%0d %h", a.window, a.offset), read_data,
                  expect_read(a.window, a.offset));
      end
      if (a.action == ACT_REFUSED) begin
        expect_eq($sformatf("refused rresp w%0d id %h", a.window, a.id), read_resp, SLVERR);
        expect_eq("refused rdata", read_data, 0);
        count_refused();
      end
    end
    read_done++;
  end

  function automatic int queue_write(int window, int offset, logic [AXIL_USER_W-1:0] id,
                                     logic [31:0] data, logic [3:0] strb, int order, int action);
    access_t a;
    a.window = window;
    a.offset = offset;
    a.id = id;
    a.data = data;
    a.strb = strb;
    a.order = (order < 0) ? $urandom_range(2) : order;
    a.action = action;
    write_queue.push_back(a);
    write_queued++;
    return write_queued;
  endfunction

  function automatic int queue_read(int window, int offset, logic [AXIL_USER_W-1:0] id,
                                    int action);
    access_t a;
    a.window = window;
    a.offset = offset;
    a.id = id;
    a.data = '0;
    a.strb = '0;
    a.order = 0;
    a.action = action;
    read_queue.push_back(a);
    read_queued++;
    return read_queued;
  endfunction

  task automatic axi_write(input int window, input int offset, input logic [AXIL_USER_W-1:0] id,
                           input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp, input int order = -1);
    int ticket = queue_write(window, offset, id, data, strb, order, ACT_RAW);
    wait (write_done >= ticket);
    resp = write_resp;
  endtask

  task automatic axi_read(input int window, input int offset, input logic [AXIL_USER_W-1:0] id,
                          output logic [31:0] data, output logic [1:0] resp);
    int ticket = queue_read(window, offset, id, ACT_RAW);
    wait (read_done >= ticket);
    data = read_data;
    resp = read_resp;
  endtask

  // allowed write, with the model updated for plain registers
  task automatic write_ok(int window, int offset, logic [31:0] data, logic [3:0] strb = 4'hF);
    int ticket = queue_write(window, offset, owner(window), data, strb, -1, ACT_OKAY);
    wait (write_done >= ticket);
  endtask

  task automatic read_check(int window, int offset);
    int ticket = queue_read(window, offset, owner(window), ACT_CHECK);
    wait (read_done >= ticket);
  endtask

  task automatic read_value(int window, int offset, output logic [31:0] data);
    int ticket = queue_read(window, offset, owner(window), ACT_OKAY);
    wait (read_done >= ticket);
    data = read_data;
  endtask

  task automatic refused_write(int window, int offset, logic [AXIL_USER_W-1:0] id);
    int ticket = queue_write(window, offset, id, $urandom, 4'hF, -1, ACT_REFUSED);
    wait (write_done >= ticket);
  endtask

  task automatic refused_read(int window, int offset, logic [AXIL_USER_W-1:0] id);
    int ticket = queue_read(window, offset, id, ACT_REFUSED);
    wait (read_done >= ticket);
  endtask

  // ==========================================================================
  // Fake configuration unit
  // ==========================================================================
  typedef struct {
    logic write;
    logic [3:0] table_id;
    logic [15:0] index;
    logic [3:0] strat;
    logic admin;
    logic [4:0] unit;
    logic [CFG_DATA_W-1:0] data;
  } request_t;

  request_t request_log[$];
  logic [CFG_DATA_W-1:0] fake_mem[longint];
  int fake_latency = 3;
  int fake_count;
  bit fake_busy;
  int fake_acked;
  logic [CFG_W-1:0] fake_held;

  function automatic longint fake_key(logic [4:0] unit, logic [3:0] table_id, logic [15:0] index);
    return {unit, table_id, index};
  endfunction

  function automatic logic [CFG_DATA_W-1:0] fake_pattern(longint k);
    logic [CFG_DATA_W-1:0] value;
    for (int i = 0; i < CFG_DATA_W / 32; i++) value[i*32+:32] = 32'(k) * 32'h9E37_79B9 + i;
    return value;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ack_i   <= 1'b0;
      cfg_err_i   <= 1'b0;
      cfg_rdata_i <= '0;
      fake_busy = 0;
      fake_acked = 0;
    end else begin
      cfg_ack_i   <= 1'b0;
      cfg_err_i   <= 1'b0;
      cfg_rdata_i <= '0;
      // The request must drop in the cycle after the acknowledge.
      if (fake_acked == 2) begin
        fake_acked = 1;
      end else if (fake_acked == 1) begin
        expect_eq("cfg_req dropped after ack", cfg_req_o, 1'b0);
        fake_acked = 0;
      end else if (fake_busy) begin
        expect_eq("cfg_req held", cfg_req_o, 1'b1);
        expect_eq("cfg held", cfg_o == fake_held, 1'b1);
        if (fake_count == 0) begin
          request_t r;
          longint k;
          r.write = cfg_o[CFG_WRITE];
          r.table_id = cfg_o[CFG_TABLE_LSB+:4];
          r.index = cfg_o[CFG_INDEX_LSB+:16];
          r.strat = cfg_o[CFG_STRAT_LSB+:STRAT_W];
          r.admin = cfg_o[CFG_ADMIN];
          r.unit = cfg_o[CFG_UNIT_LSB+:5];
          r.data = cfg_o[CFG_DATA_LSB+:CFG_DATA_W];
          request_log.push_back(r);
          k = fake_key(r.unit, r.table_id, r.index);
          cfg_ack_i <= 1'b1;
          if (r.table_id == FAKE_BAD_TABLE) begin
            cfg_err_i <= 1'b1;
          end else if (r.write) begin
            fake_mem[k] = r.data;
          end else begin
            cfg_rdata_i <= fake_mem.exists(k) ? fake_mem[k] : fake_pattern(k);
          end
          fake_busy  = 0;
          fake_acked = 2;
        end else begin
          fake_count--;
        end
      end else if (cfg_req_o) begin
        fake_held  = cfg_o;
        fake_count = fake_latency;
        fake_busy  = 1;
      end
    end
  end

  // ==========================================================================
  // Soft reset timing
  // ==========================================================================
  // A PORT_RESET write must show on port_soft_rst_o in the cycle after the
  // handshake that completes it (the later of AW and W).
  bit soft_aw_seen;
  bit soft_w_seen;
  logic [AXIL_ADDR_W-1:0] soft_awaddr;
  logic [AXIL_USER_W-1:0] soft_awuser;
  logic [31:0] soft_wdata;
  logic [3:0] soft_wstrb;
  bit soft_due = 0;
  logic [UT_PORTS-1:0] soft_want;
  int soft_checks = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      soft_aw_seen = 0;
      soft_w_seen  = 0;
      soft_due     = 0;
    end else begin
      bit aw_now;
      bit w_now;
      if (soft_due) begin
        expect_eq("port_soft_rst_o in the cycle after the write", port_soft_rst_o, soft_want);
        soft_checks++;
      end
      soft_due = 0;
      aw_now = s_axil_awvalid && s_axil_awready;
      w_now = s_axil_wvalid && s_axil_wready;
      if (aw_now) begin
        soft_aw_seen = 1;
        soft_awaddr  = s_axil_awaddr;
        soft_awuser  = s_axil_awuser;
      end
      if (w_now) begin
        soft_w_seen = 1;
        soft_wdata  = s_axil_wdata;
        soft_wstrb  = s_axil_wstrb;
      end
      if ((aw_now || w_now) && soft_aw_seen && soft_w_seen) begin
        if (soft_awaddr[AXIL_ADDR_W-1:2] == address(0, UT_REG_PORT_RESET) >> 2 &&
            (soft_awuser & UT_AXUSER_ADMIN) != 0) begin
          soft_due  = 1;
          soft_want = soft_wstrb[0] ? soft_wdata[UT_PORTS-1:0] : port_soft_rst_o;
        end
        soft_aw_seen = 0;
        soft_w_seen  = 0;
      end
    end
  end

  task automatic soft_reset_test();
    int start_count = soft_checks;
    for (int i = 0; i < 24; i++) begin
      write_ok(0, UT_REG_PORT_RESET, $urandom, 4'($urandom_range(15)));
      if ($urandom_range(1)) repeat ($urandom_range(3)) @(posedge clk);
    end
    refused_write(0, UT_REG_PORT_RESET, user(0, 0));
    expect_eq("soft reset writes checked", soft_checks - start_count >= 24, 1'b1);
    expect_eq("port_soft_rst_o after the writes", port_soft_rst_o, rw_value[key(0, UT_REG_PORT_RESET)]);
  endtask

  // ==========================================================================
  // Pulse monitors and counter stimulus
  // ==========================================================================
  int adjust_pulses = 0;
  logic [63:0] adjust_seen;
  int next_seq_pulses[UT_FEEDS];
  logic [SEQ_W-1:0] next_seq_seen;
  bit count_enable = 0;
  bit count_every_cycle = 0;
  bit count_ways = 0;
  logic [UT_FEEDS*UT_STRATS*WAY_CNT_W-1:0] way_extra;
  logic [UT_FEEDS*UT_STRATS*WAY_CNT_W-1:0] way_leg_miss;

  initial for (int f = 0; f < UT_FEEDS; f++) next_seq_pulses[f] = 0;

  always @(posedge clk) begin
    if (rst_n && time_adjust_valid_o) begin
      adjust_pulses++;
      adjust_seen = time_adjust_o;
    end
    for (int f = 0; f < UT_FEEDS; f++) begin
      if (rst_n && feed_next_seq_wr_o[f]) begin
        next_seq_pulses[f]++;
        next_seq_seen = feed_next_seq_o;
      end
    end
  end

  always @(posedge clk) begin
    logic [UT_PORTS-1:0] rf, rb, tf, rd, tr;
    logic [UT_FEEDS-1:0] fm, fd, fo, fg, fu, ft, fa;
    logic [UT_FEEDS*UT_STRATS*WAY_CNT_W-1:0] se, sl;
    logic [UT_FEEDS*SEQ_W-1:0] gap_first, gap_last;
    if (count_enable) begin
      rf = UT_PORTS'($urandom); rb = UT_PORTS'($urandom); tf = UT_PORTS'($urandom);
      rd = UT_PORTS'($urandom); tr = UT_PORTS'($urandom);
      fm = UT_FEEDS'($urandom); fd = UT_FEEDS'($urandom); fo = UT_FEEDS'($urandom);
      fg = UT_FEEDS'($urandom); fu = UT_FEEDS'($urandom); ft = UT_FEEDS'($urandom);
      fa = UT_FEEDS'($urandom);
      for (int k = 0; k < UT_FEEDS * UT_STRATS; k++) begin
        se[k*WAY_CNT_W+:WAY_CNT_W] = WAY_CNT_W'($urandom_range(UT_WAYS));
        sl[k*WAY_CNT_W+:WAY_CNT_W] = WAY_CNT_W'($urandom_range(UT_WAYS));
      end
      for (int f = 0; f < UT_FEEDS; f++) begin
        gap_first[f*SEQ_W+:SEQ_W] = $urandom;
        gap_last[f*SEQ_W+:SEQ_W] = $urandom;
      end
    end else if (count_every_cycle) begin
      rf = '1; rb = '1; tf = '1; rd = '1; tr = '1; fm = '1; fd = '1; fo = '1;
      fg = '1; fu = '1; ft = '1; fa = '1;
      // every way of every feed
      for (int k = 0; k < UT_FEEDS * UT_STRATS; k++) begin
        se[k*WAY_CNT_W+:WAY_CNT_W] = WAY_CNT_W'(UT_WAYS);
        sl[k*WAY_CNT_W+:WAY_CNT_W] = WAY_CNT_W'(UT_WAYS);
      end
      gap_first = feed_gap_first_i; gap_last = feed_gap_last_i;
    end else if (count_ways) begin
      rf = '0; rb = '0; tf = '0; rd = '0; tr = '0; fm = '0; fd = '0; fo = '0;
      fg = '0; fu = '0; ft = '0; fa = '0; se = way_extra; sl = way_leg_miss;
      gap_first = feed_gap_first_i; gap_last = feed_gap_last_i;
    end else begin
      rf = '0; rb = '0; tf = '0; rd = '0; tr = '0; fm = '0; fd = '0; fo = '0;
      fg = '0; fu = '0; ft = '0; fa = '0; se = '0; sl = '0;
      gap_first = feed_gap_first_i; gap_last = feed_gap_last_i;
    end
    rx_frame_i <= rf;
    rx_bad_i <= rb;
    tx_frame_i <= tf;
    port_rx_drop_i <= rd;
    port_tx_refused_i <= tr;
    feed_msg_i <= fm;
    feed_dup_i <= fd;
    feed_oor_i <= fo;
    feed_gap_i <= fg;
    feed_gap_first_i <= gap_first;
    feed_gap_last_i <= gap_last;
    feed_unknown_i <= fu;
    feed_trunc_i <= ft;
    feed_age_i <= fa;
    strat_extra_i <= se;
    strat_leg_miss_i <= sl;
    for (int p = 0; p < UT_PORTS; p++) begin
      if (rf[p]) count_value[key(0, port_reg(p, UT_PR_RX_FRAMES))]++;
      if (rb[p]) count_value[key(0, port_reg(p, UT_PR_RX_BAD))]++;
      if (tf[p]) count_value[key(0, port_reg(p, UT_PR_TX_FRAMES))]++;
      if (rd[p]) count_value[key(0, port_reg(p, UT_PR_RX_DROP))]++;
      if (tr[p]) count_value[key(0, port_reg(p, UT_PR_TX_REFUSED))]++;
    end
    for (int f = 0; f < UT_FEEDS; f++) begin
      if (fm[f]) count_value[key(0, feed_reg(f, UT_FR_MSG_COUNT))]++;
      if (fd[f]) count_value[key(0, feed_reg(f, UT_FR_DUP_COUNT))]++;
      if (fo[f]) count_value[key(0, feed_reg(f, UT_FR_OOR_COUNT))]++;
      if (fu[f]) count_value[key(0, feed_reg(f, UT_FR_UNKNOWN))]++;
      if (ft[f]) count_value[key(0, feed_reg(f, UT_FR_TRUNC))]++;
      if (fa[f]) count_value[key(0, feed_reg(f, UT_FR_AGE_COUNT))]++;
      if (fg[f]) begin
        count_value[key(0, feed_reg(f, UT_FR_GAP_COUNT))]++;
        count_value[key(0, feed_reg(f, UT_FR_GAP_FIRST))] = gap_first[f*SEQ_W+:SEQ_W];
        count_value[key(0, feed_reg(f, UT_FR_GAP_LAST))] = gap_last[f*SEQ_W+:SEQ_W];
      end
    end
    for (int f = 0; f < UT_FEEDS; f++) begin
      for (int s = 0; s < UT_STRATS; s++) begin
        count_value[key(s + 1, UT_REG_S_EXTRA)] += 32'(se[(f*UT_STRATS+s)*WAY_CNT_W+:WAY_CNT_W]);
        count_value[key(s + 1, UT_REG_S_LEG_MISS)] += 32'(sl[(f*UT_STRATS+s)*WAY_CNT_W+:WAY_CNT_W]);
      end
    end
  end

  // ==========================================================================
  // Event sources
  // ==========================================================================
  // Items wait in one queue per source and are driven in the first cycle at
  // or after their due cycle. Stamps are given as ages in cycles, so the
  // absolute cycle of every stamp is known.
  typedef struct {
    longint due;
    logic [EV_W-1:0] ev;
    logic [STX_W-1:0] stx;
    logic [RJ_W-1:0] rj;
    int sof_age;
    int txc_age;
  } src_t;

  typedef struct {
    int port;
    longint sof;
    longint txc;
    logic [EV_W-1:0] ev;
    logic [STX_W-1:0] stx;
    logic [RJ_W-1:0] rj;
  } seen_t;

  src_t lf_q[OP][$];
  src_t stx_q[OP][$];
  src_t risk_q[UT_STRATS][$];
  src_t sched_q[UT_STRATS][$];
  src_t fev_q[UT_FEEDS][$];
  seen_t lf_seen[$];
  seen_t stx_seen[$];
  seen_t rj_seen[UT_STRATS][$];
  seen_t fev_seen[$];

  function automatic src_t empty_item(longint due);
    src_t item;
    item.due = due;
    item.ev = '0;
    item.stx = '0;
    item.rj = '0;
    item.sof_age = 0;
    item.txc_age = 0;
    return item;
  endfunction

  function automatic bit sources_busy();
    for (int o = 0; o < OP; o++) if (lf_q[o].size() || stx_q[o].size()) return 1;
    for (int s = 0; s < UT_STRATS; s++) if (risk_q[s].size() || sched_q[s].size()) return 1;
    for (int f = 0; f < UT_FEEDS; f++) if (fev_q[f].size()) return 1;
    return 0;
  endfunction

  // Every session record follows a grant of its session. Grants come as the
  // scheduler gives them, at most one in two cycles per session and none
  // while the session is held, and a record waits for its grant.
  int grant_pending[UT_SESSIONS];
  int grant_open[UT_SESSIONS];

  initial begin
    for (int k = 0; k < UT_SESSIONS; k++) begin
      grant_pending[k] = 0;
      grant_open[k] = 0;
    end
  end

  always @(posedge clk) begin
    for (int k = 0; k < UT_SESSIONS; k++) begin
      if (rst_n && grant_pending[k] > 0 && !sess_hold_o[k] && !sess_grant_i[k]) begin
        sess_grant_i[k] <= 1'b1;
        grant_pending[k]--;
        grant_open[k]++;
      end else begin
        sess_grant_i[k] <= 1'b0;
        if (!rst_n) begin
          grant_pending[k] = 0;
          grant_open[k] = 0;
        end
      end
    end
  end

  function automatic void send_frame(int k, src_t item);
    longint earliest = longint'(cycle) + 3 + 2 * grant_pending[k];
    if (item.due < earliest) item.due = earliest;
    grant_pending[k]++;
    stx_q[k/SESS_PER_PORT].push_back(item);
  endfunction

  function automatic void count_reject(logic [RJ_W-1:0] rj, int s);
    int r = int'(rj[RJ_REASON_LSB+:4]);
    count_value[key(s + 1, UT_REG_S_REJECTS)]++;
    count_value[key(s + 1, UT_REG_S_REASON(r))]++;
  endfunction

  always @(posedge clk) begin
    longint now;
    now = longint'(cycle) + 1;
    for (int o = 0; o < OP; o++) begin
      if (rst_n && lf_q[o].size() && lf_q[o][0].due <= longint'(cycle)) begin
        src_t item;
        seen_t seen;
        int s;
        item = lf_q[o].pop_front();
        s = int'(item.ev[EV_STRAT_LSB+:STRAT_W]);
        item.ev[EV_SOF_LSB+:16] = 16'(now - item.sof_age);
        item.ev[EV_TXC_LSB+:16] = 16'(now - item.txc_age);
        lf_valid_i[FP+o] <= 1'b1;
        lf_i[(FP+o)*EV_W+:EV_W] <= item.ev;
        seen.sof = now - item.sof_age;
        seen.txc = now - item.txc_age;
        seen.ev = item.ev;
        lf_seen.push_back(seen);
        count_value[key(s + 1, UT_REG_S_LATE_FAIL)]++;
        if (rw_value[key(0, strat_reg(s, UT_SR_KILL))] & UT_SR_KILL_ON_LATE_FAIL) begin
          rw_value[key(0, strat_reg(s, UT_SR_KILL))] |= UT_SR_KILL_BIT;
        end
      end else begin
        lf_valid_i[FP+o] <= 1'b0;
      end
      if (rst_n && stx_q[o].size() && stx_q[o][0].due <= longint'(cycle) &&
          grant_open[int'(stx_q[o][0].stx[STX_SESSION_LSB+:4])] > 0) begin
        src_t item;
        seen_t seen;
        int s;
        item = stx_q[o].pop_front();
        s = int'(item.stx[STX_STRAT_LSB+:STRAT_W]);
        grant_open[int'(item.stx[STX_SESSION_LSB+:4])]--;
        item.stx[STX_SOF_LSB+:16] = 16'(now - item.sof_age);
        item.stx[STX_TXC_LSB+:16] = 16'(now - item.txc_age);
        stx_valid_i[FP+o] <= 1'b1;
        stx_i[(FP+o)*STX_W+:STX_W] <= item.stx;
        seen.sof = now - item.sof_age;
        seen.txc = now - item.txc_age;
        seen.stx = item.stx;
        stx_seen.push_back(seen);
        if (item.stx[STX_KIND_LSB+:2] == KIND_ORDER) begin
          if (item.stx[STX_ABORT]) count_value[key(s + 1, UT_REG_S_ABORTED)]++;
          else count_value[key(s + 1, UT_REG_S_ORDERS)]++;
        end
      end else begin
        stx_valid_i[FP+o] <= 1'b0;
      end
    end
    for (int s = 0; s < UT_STRATS; s++) begin
      if (rst_n && risk_q[s].size() && risk_q[s][0].due <= longint'(cycle)) begin
        src_t item;
        seen_t seen;
        item = risk_q[s].pop_front();
        item.rj[RJ_SOF_LSB+:16] = 16'(now - item.sof_age);
        risk_rj_valid_i[s] <= 1'b1;
        risk_rj_i[s*RJ_W+:RJ_W] <= item.rj;
        seen.sof = now - item.sof_age;
        seen.rj = item.rj;
        rj_seen[s].push_back(seen);
        count_reject(item.rj, s);
      end else begin
        risk_rj_valid_i[s] <= 1'b0;
      end
      if (rst_n && sched_q[s].size() && sched_q[s][0].due <= longint'(cycle)) begin
        src_t item;
        seen_t seen;
        item = sched_q[s].pop_front();
        item.rj[RJ_SOF_LSB+:16] = 16'(now - item.sof_age);
        sched_rj_valid_i[s] <= 1'b1;
        sched_rj_i[s*RJ_W+:RJ_W] <= item.rj;
        seen.sof = now - item.sof_age;
        seen.rj = item.rj;
        rj_seen[s].push_back(seen);
        count_reject(item.rj, s);
      end else begin
        sched_rj_valid_i[s] <= 1'b0;
      end
    end
    for (int f = 0; f < UT_FEEDS; f++) begin
      if (rst_n && fev_q[f].size() && fev_q[f][0].due <= longint'(cycle)) begin
        src_t item;
        seen_t seen;
        item = fev_q[f].pop_front();
        item.ev[EV_SOF_LSB+:16] = 16'(now - item.sof_age);
        feed_ev_valid_i[f] <= 1'b1;
        feed_ev_i[f*EV_W+:EV_W] <= item.ev;
        seen.port = f;
        seen.sof = now - item.sof_age;
        seen.ev = item.ev;
        fev_seen.push_back(seen);
      end else begin
        feed_ev_valid_i[f] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Linear time for stamp checks
  // ==========================================================================
  bit time_linear = 0;
  longint unsigned time_base_ns = 64'h0000_0123_0000_0000;
  logic [31:0] time_incr_tb = 32'h0300_0000;

  always @(posedge clk) begin
    if (time_linear) begin
      longint unsigned next;
      next = longint'(cycle) + 1;
      time_stamp_i <= 16'(next);
      time_now_i <= time_base_ns + ((next * longint'(time_incr_tb)) >> 24);
    end
  end

  function automatic logic [63:0] ns_at(longint stamp_cycle);
    return time_base_ns + ((longint'(stamp_cycle) * longint'(time_incr_tb)) >> 24);
  endfunction

  // ==========================================================================
  // AXI4 slave memory
  // ==========================================================================
  typedef struct {
    logic [63:0] addr;
    int beats;
    logic [511:0] data;
  } burst_t;

  typedef struct {
    logic [1:0] resp;
    longint due;
  } bresp_t;

  burst_t aw_pend[$];
  bresp_t b_pend[$];
  logic [127:0] mem[longint];
  int aw_stall = 30;
  int w_stall = 30;
  int b_stall = 30;

  function automatic void set_stalls(int aw, int w, int b);
    aw_stall = aw;
    w_stall  = w;
    b_stall  = b;
  endfunction
  logic [63:0] err_lo = '1;
  logic [63:0] err_hi = '0;
  bit err_addr[logic [63:0]];
  int bursts_ok = 0;
  int bursts_failed = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_pend.delete();
      b_pend.delete();
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_bvalid <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t b;
        b.addr = m_axi_awaddr;
        b.beats = 0;
        b.data = '0;
        aw_pend.push_back(b);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (aw_pend.size() == 0) $fatal(1, "tb_host: write data before its address");
        aw_pend[0].data[aw_pend[0].beats*128+:128] = m_axi_wdata;
        aw_pend[0].beats++;
        if (m_axi_wlast != (aw_pend[0].beats == 4)) $fatal(1, "tb_host: wlast on beat %0d", aw_pend[0].beats);
        if (aw_pend[0].beats == 4) begin
          burst_t b;
          bresp_t r;
          b = aw_pend.pop_front();
          r.due = longint'(cycle) + $urandom_range(5);
          r.resp = ((b.addr >= err_lo && b.addr < err_hi) || err_addr.exists(b.addr)) ? SLVERR : OKAY;
          if (r.resp == OKAY) begin
            for (int i = 0; i < 4; i++) mem[longint'(b.addr >> 4) + i] = b.data[i*128+:128];
            bursts_ok++;
          end else begin
            bursts_failed++;
          end
          b_pend.push_back(r);
        end
      end
      if (m_axi_bvalid && m_axi_bready) void'(b_pend.pop_front());
      m_axi_awready <= ($urandom_range(99) >= aw_stall);
      m_axi_wready <= ($urandom_range(99) >= w_stall);
      if (m_axi_bvalid && !m_axi_bready) begin
        m_axi_bvalid <= 1'b1;
      end else if (b_pend.size() && b_pend[0].due <= longint'(cycle) && $urandom_range(99) >= b_stall) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bresp <= b_pend[0].resp;
      end else begin
        m_axi_bvalid <= 1'b0;
      end
    end
  end

  // quiet when no source, burst or staged record has moved for a while
  task automatic wait_quiet();
    int idle = 0;
    while (idle < 80) begin
      @(posedge clk);
      if (sources_busy() || m_axi_awvalid || m_axi_wvalid || m_axi_bvalid || aw_pend.size() ||
          b_pend.size()) idle = 0;
      else idle++;
    end
  endtask

  // ==========================================================================
  // Ring helpers
  // ==========================================================================
  logic [63:0] ring_base[RINGS];

  function automatic int ring_window(int r);
    return (r < UT_STRATS) ? r + 1 : 0;
  endfunction

  function automatic int ring_offset(int r, int word);
    if (r < UT_STRATS) return UT_REG_S_RING_LO + 4 * word;
    return sess_reg(r - UT_STRATS, UT_SE_RING_LO + 4 * word);
  endfunction

  task automatic ring_status_write(int r, logic [31:0] value);
    write_ok(ring_window(r), ring_offset(r, 5), value);
    ring_enable_model[r] = (value & UT_RG_ENABLE) != 0;
    if (value & UT_RG_ERROR) ring_error_model[r] = 0;
  endtask

  task automatic ring_tail_write(int r, logic [15:0] tail);
    write_ok(ring_window(r), ring_offset(r, 4), {16'd0, tail});
  endtask

  task automatic ring_head_read(int r, output logic [15:0] head);
    logic [31:0] data;
    read_value(ring_window(r), ring_offset(r, 3), data);
    head = data[15:0];
  endtask

  // program a ring empty at its current head and enable it
  task automatic ring_setup(int r, int log2);
    logic [63:0] base = {32'($urandom_range(15)), $urandom} & ~64'h3F;
    logic [15:0] head;
    ring_base[r] = base;
    write_ok(ring_window(r), ring_offset(r, 0), base[31:0]);
    write_ok(ring_window(r), ring_offset(r, 1), base[63:32]);
    write_ok(ring_window(r), ring_offset(r, 2), 32'(log2));
    ring_head_read(r, head);
    expect_eq($sformatf("ring %0d head before setup", r), head, ring_head_model[r]);
    ring_tail_write(r, head);
    ring_status_write(r, 32'h1);
  endtask

  function automatic logic [511:0] ring_record(int r, int index);
    logic [511:0] data;
    int log2 = ring_log2(r);
    longint slot = longint'(index) & ((longint'(1) << log2) - 1);
    longint line = longint'((ring_base[r] + 64 * slot) >> 4);
    for (int i = 0; i < 4; i++) begin
      data[i*128+:128] = mem.exists(line + i) ? mem[line+i] : 'x;
    end
    return data;
  endfunction

  function automatic bit ring_phase(int r, int index);
    return !((index >> ring_log2(r)) & 1);
  endfunction

  function automatic logic [511:0] strat_rec(bit phase, int kind, int reason, int strat, int count,
                                             logic [31:0] first, logic [31:0] last, int session,
                                             bit feed, bit line, logic [63:0] rx, logic [63:0] tx,
                                             logic [31:0] price, logic [31:0] qty,
                                             logic [31:0] clord, logic [31:0] tcp_seq);
    logic [511:0] rec = '0;
    rec[0] = phase;
    rec[7:4] = 4'(kind);
    rec[11:8] = 4'(reason);
    rec[15:12] = 4'(strat);
    rec[31:16] = 16'(count);
    rec[63:32] = first;
    rec[95:64] = last;
    rec[99:96] = 4'(session);
    rec[104] = feed;
    rec[105] = line;
    rec[191:128] = rx;
    rec[255:192] = tx;
    rec[287:256] = price;
    rec[319:288] = qty;
    rec[351:320] = clord;
    rec[383:352] = tcp_seq;
    return rec;
  endfunction

  function automatic logic [511:0] sess_rec(bit phase, int frame_kind, bit aborted, int strat, int length,
                                            logic [31:0] tcp_seq, logic [31:0] clord, int session,
                                            logic [63:0] tx, logic [63:0] rx, logic [31:0] price,
                                            logic [31:0] qty);
    logic [511:0] rec = '0;
    rec[0] = phase;
    rec[5:4] = 2'(frame_kind);
    rec[8] = aborted;
    rec[15:12] = 4'(strat);
    rec[31:16] = 16'(length);
    rec[63:32] = tcp_seq;
    rec[95:64] = clord;
    rec[99:96] = 4'(session);
    rec[191:128] = tx;
    rec[255:192] = rx;
    rec[287:256] = price;
    rec[319:288] = qty;
    return rec;
  endfunction

  function automatic void expect_record(string what, logic [511:0] got, logic [511:0] want);
    checks++;
    if (got !== want) begin
      $fatal(1, "tb_host: %s:\n  got  %h\n  want %h", what, got, want);
    end
  endfunction

  // ==========================================================================
  // Source items
  // ==========================================================================
  // A late-fail event uses neither its reason field nor the high half of
  // its auxiliary field, so the items put values there that no record shows.
  function automatic src_t late_fail_item(int s, int reason, longint due);
    src_t item = empty_item(due);
    item.ev[EV_TYPE_LSB+:4] = EV_LATEFAIL;
    item.ev[EV_STRAT_LSB+:4] = 4'(s);
    item.ev[EV_REASON_LSB+:4] = 4'(reason);
    item.ev[EV_SEQ_LSB+:32] = $urandom;
    item.ev[EV_AUX_LSB+:64] = {$urandom, $urandom};
    item.sof_age = $urandom_range(40, 3000);
    item.txc_age = $urandom_range(0, 30);
    return item;
  endfunction

  function automatic logic [511:0] late_fail_rec(seen_t seen, bit phase);
    int s = int'(seen.ev[EV_STRAT_LSB+:4]);
    return strat_rec(phase, EV_LATEFAIL, 0, s, 0, seen.ev[EV_SEQ_LSB+:32], 0, 0, 0, 0, ns_at(seen.sof),
                     ns_at(seen.txc), 0, 0, 0, seen.ev[EV_LF_TCPSEQ_LSB+:32]);
  endfunction

  task automatic wait_head(int r, int want);
    logic [15:0] head;
    int tries = 0;
    do begin
      ring_head_read(r, head);
      tries++;
      if (tries > 200) $fatal(1, "tb_host: ring %0d head stuck at %0d, expected %0d", r, head, want);
    end while (head != 16'(want));
  endtask

  task automatic use_linear_time(logic [31:0] incr);
    time_incr_tb = incr;
    write_ok(0, time_reg(UT_TR_INCR), incr);
    time_linear = 1;
    repeat (2) @(posedge clk);
  endtask

  // ==========================================================================
  // Event tests
  // ==========================================================================
  // Kill bit 0 follows a late fail only when bit 1 is set.
  task automatic kill_test();
    int s = $urandom_range(UT_STRATS - 1);
    int o = $urandom_range(OP - 1);
    logic [UT_STRATS-1:0] others;
    write_ok(0, strat_reg(s, UT_SR_KILL), 32'h0);
    lf_q[o].push_back(late_fail_item(s, 0, 0));
    wait_quiet();
    read_check(0, strat_reg(s, UT_SR_KILL));
    expect_eq("no kill without bit 1", strat_kill_o[s], 1'b0);
    others = strat_kill_o;
    write_ok(0, strat_reg(s, UT_SR_KILL), 32'h2);
    lf_q[o].push_back(late_fail_item(s, 0, 0));
    wait_quiet();
    read_check(0, strat_reg(s, UT_SR_KILL));
    expect_eq("kill on late fail", rw_value[key(0, strat_reg(s, UT_SR_KILL))], 32'h3);
    expect_eq("strat_kill_o after late fail", strat_kill_o[s], 1'b1);
    expect_eq("other strategies not killed", strat_kill_o & ~(1 << s), others & ~(1 << s));
    read_check(s + 1, UT_REG_S_STATUS);
    read_check(s + 1, UT_REG_S_LATE_FAIL);
    write_ok(0, strat_reg(s, UT_SR_KILL), 32'h0);
    read_check(s + 1, UT_REG_S_STATUS);

    // the ring is off, so both records were dropped
    count_value[key(s + 1, UT_REG_S_RING_DROP)] += 2;
    read_check(s + 1, UT_REG_S_RING_DROP);
  endtask

  // wrap with the phase bit, then fill the ring and count the drops
  task automatic ring_wrap_test();
    int s = $urandom_range(UT_STRATS - 1);
    int o = $urandom_range(OP - 1);
    int log2 = 2;
    int start;
    ring_setup(s, log2);
    start = ring_head_model[s];
    for (int i = 0; i < 11; i++) begin
      seen_t seen;
      lf_q[o].push_back(late_fail_item(s, $urandom_range(15), 0));
      wait_head(s, start + i + 1);
      seen = lf_seen[$];
      ring_head_model[s]++;
      expect_record($sformatf("late-fail record %0d", i), ring_record(s, start + i),
                    late_fail_rec(seen, ring_phase(s, start + i)));
      ring_tail_write(s, 16'(start + i + 1));
    end
    read_check(s + 1, UT_REG_S_RING_STATUS);

    // four fit, two are dropped
    for (int i = 0; i < 6; i++) lf_q[o].push_back(late_fail_item(s, 1, longint'(cycle) + 30 * i));
    wait_quiet();
    ring_head_model[s] += 4;
    count_value[key(s + 1, UT_REG_S_RING_DROP)] += 2;
    read_check(s + 1, UT_REG_S_RING_HEAD);
    read_check(s + 1, UT_REG_S_RING_STATUS);
    expect_eq("ring full bit", ring_full_model(s), 1'b1);
    read_check(s + 1, UT_REG_S_RING_DROP);
    for (int i = 0; i < 4; i++) begin
      seen_t seen = lf_seen[lf_seen.size()-6+i];
      expect_record($sformatf("fill record %0d", i), ring_record(s, start + 11 + i),
                    late_fail_rec(seen, ring_phase(s, start + 11 + i)));
    end
    ring_tail_write(s, ring_head_model[s]);
    ring_status_write(s, 32'h0);
  endtask

  // an error response disables a strategy ring and holds a session
  task automatic error_test();
    int s = $urandom_range(UT_STRATS - 1);
    int t = (s + 1 + $urandom_range(UT_STRATS - 2)) % UT_STRATS;
    int k = $urandom_range(UT_SESSIONS - 1);
    int r = UT_STRATS + k;
    int o = k / SESS_PER_PORT;
    seen_t seen;
    src_t item;
    ring_setup(s, 4);
    ring_setup(t, 4);
    err_lo = ring_base[s];
    err_hi = ring_base[s] + 64 * 16;
    lf_q[0].push_back(late_fail_item(s, 2, 0));
    lf_q[OP-1].push_back(late_fail_item(t, 3, 0));
    wait_quiet();
    ring_head_model[s]++;
    ring_head_model[t]++;
    ring_error_model[s] = 1;
    ring_enable_model[s] = 0;
    count_value[key(s + 1, UT_REG_S_RING_DROP)]++;
    read_check(s + 1, UT_REG_S_RING_STATUS);
    read_check(s + 1, UT_REG_S_RING_HEAD);
    read_check(s + 1, UT_REG_S_RING_DROP);
    read_check(t + 1, UT_REG_S_RING_STATUS);
    read_check(t + 1, UT_REG_S_RING_DROP);
    seen = (int'(lf_seen[$].ev[EV_STRAT_LSB+:4]) == t) ? lf_seen[$] : lf_seen[lf_seen.size()-2];
    expect_record("record of the healthy ring", ring_record(t, ring_head_model[t] - 1),
                  late_fail_rec(seen, ring_phase(t, ring_head_model[t] - 1)));

    // a disabled ring drops without a write
    lf_q[0].push_back(late_fail_item(s, 2, 0));
    wait_quiet();
    count_value[key(s + 1, UT_REG_S_RING_DROP)]++;
    read_check(s + 1, UT_REG_S_RING_DROP);
    read_check(s + 1, UT_REG_S_RING_HEAD);

    // cleared and enabled again, the ring takes records
    err_lo = '1;
    err_hi = '0;
    ring_tail_write(s, ring_head_model[s]);
    ring_status_write(s, 32'h3);
    read_check(s + 1, UT_REG_S_RING_STATUS);
    lf_q[0].push_back(late_fail_item(s, 2, 0));
    wait_head(s, ring_head_model[s] + 1);
    ring_head_model[s]++;
    expect_record("record after recovery", ring_record(s, ring_head_model[s] - 1),
                  late_fail_rec(lf_seen[$], ring_phase(s, ring_head_model[s] - 1)));

    // session ring: the error holds the session until it is cleared
    ring_setup(r, 4);
    err_lo = ring_base[r];
    err_hi = ring_base[r] + 64 * 16;
    item = session_item(k, KIND_HOST, s, 0);
    send_frame(k, item);
    wait_quiet();
    ring_error_model[r] = 1;
    read_check(0, sess_reg(k, UT_SE_RING_STATUS));
    read_check(0, sess_reg(k, UT_SE_RING_HEAD));
    expect_eq("session held after write error", sess_hold_o[k], 1'b1);
    err_lo = '1;
    err_hi = '0;
    ring_status_write(r, 32'h3);
    wait_head(r, ring_head_model[r] + 1);
    ring_head_model[r]++;
    expect_record("session record written again", ring_record(r, ring_head_model[r] - 1),
                  session_rec(stx_seen[$], ring_phase(r, ring_head_model[r] - 1)));
    ring_tail_write(r, ring_head_model[r]);
    repeat (3) @(posedge clk);
    expect_eq("session released after clear", sess_hold_o[k], 1'b0);
    ring_status_write(r, 32'h0);
    ring_status_write(s, 32'h0);
    ring_status_write(t, 32'h0);
  endtask

  // ==========================================================================
  // Session ring write errors and absent stamps
  // ==========================================================================
  function automatic logic [511:0] last_session_rec(int back, int r, int index);
    return session_rec(stx_seen[stx_seen.size()-back], ring_phase(r, index));
  endfunction

  // slots of one ring's bursts in address order
  int aw_log_ring = -1;
  int aw_log[$];

  always @(posedge clk) begin
    if (rst_n && aw_log_ring >= 0 && m_axi_awvalid && m_axi_awready) begin
      logic [63:0] offset;
      offset = m_axi_awaddr - ring_base[aw_log_ring];
      if (offset < 64 * 16) aw_log.push_back(int'(offset >> 6));
    end
  end

  function automatic void expect_slots(string what, int start, int count);
    expect_eq($sformatf("%s: bursts", what), aw_log.size(), count);
    foreach (aw_log[i]) expect_eq($sformatf("%s: slot of burst %0d", what, i), aw_log[i], (start + i) % 16);
    aw_log.delete();
  endfunction

  // frames of session k with every write response held back until all of
  // their bursts have been written
  task automatic session_burst(int k, int count);
    int target = b_pend.size() + count;
    int stall = b_stall;
    b_stall = 100;
    for (int i = 0; i < count; i++) begin
      send_frame(k, session_item(k, KIND_HOST, 0, longint'(cycle) + 4 * i));
    end
    while (b_pend.size() < target) @(posedge clk);
    b_stall = stall;
    wait_quiet();
  endtask

  // Slot start+1 of session k's ring fails, with the next two records
  // written behind it. The head stops before the failed slot and the session
  // is held. A clear while the slot still fails parks them again, and a clear
  // after it is mended writes all three to their own slots.
  task automatic session_error_test();
    int k = $urandom_range(UT_SESSIONS - 1);
    int r = UT_STRATS + k;
    int start;
    ring_setup(r, 4);
    start = ring_head_model[r];
    err_lo = ring_base[r] + 64 * ((start + 1) % 16);
    err_hi = err_lo + 64;
    session_burst(k, 4);
    ring_head_model[r] = 16'(start + 1);
    ring_error_model[r] = 1;
    read_check(0, sess_reg(k, UT_SE_RING_HEAD));
    read_check(0, sess_reg(k, UT_SE_RING_STATUS));
    expect_eq("session held after write error", sess_hold_o[k], 1'b1);
    expect_record("record before the failed slot", ring_record(r, start),
                  last_session_rec(4, r, start));
    expect_record("record written behind the failed slot", ring_record(r, start + 2),
                  last_session_rec(2, r, start + 2));

    // cleared while the slot still fails
    ring_status_write(r, 32'h3);
    wait_quiet();
    ring_error_model[r] = 1;
    read_check(0, sess_reg(k, UT_SE_RING_HEAD));
    read_check(0, sess_reg(k, UT_SE_RING_STATUS));
    expect_eq("session held after a failed rewrite", sess_hold_o[k], 1'b1);

    // cleared after the slot is mended
    err_lo = '1;
    err_hi = '0;
    aw_log_ring = r;
    aw_log.delete();
    ring_status_write(r, 32'h3);
    wait_head(r, start + 4);
    wait_quiet();
    expect_slots("rewrite in slot order", start + 1, 3);
    ring_head_model[r] = 16'(start + 4);
    for (int i = 1; i < 4; i++) begin
      expect_record($sformatf("rewritten record %0d", i), ring_record(r, start + i),
                    last_session_rec(4 - i, r, start + i));
    end
    read_check(0, sess_reg(k, UT_SE_RING_STATUS));
    repeat (3) @(posedge clk);
    expect_eq("session released after the rewrite", sess_hold_o[k], 1'b0);

    // cleared while the three records behind the failed one are in flight
    start = ring_head_model[r];
    err_lo = ring_base[r] + 64 * (start % 16);
    err_hi = err_lo + 64;
    b_stall = 100;
    for (int i = 0; i < 4; i++) begin
      send_frame(k, session_item(k, KIND_HOST, 0, longint'(cycle) + 4 * i));
    end
    while (b_pend.size() < 4) @(posedge clk);
    @(negedge clk);
    foreach (b_pend[i]) b_pend[i].due = longint'(cycle) + 100000;
    b_pend[0].due = longint'(cycle);
    b_stall = 0;
    begin
      logic [31:0] status;
      do read_value(0, sess_reg(k, UT_SE_RING_STATUS), status); while (!(status & UT_RG_ERROR));
    end
    err_lo = '1;
    err_hi = '0;
    aw_log.delete();
    ring_status_write(r, 32'h3);
    read_check(0, sess_reg(k, UT_SE_RING_HEAD));
    @(negedge clk);
    foreach (b_pend[i]) b_pend[i].due = longint'(cycle);
    b_stall = 30;
    wait_head(r, start + 4);
    wait_quiet();
    expect_slots("rewrite after a clear with records in flight", start, 4);
    ring_head_model[r] = 16'(start + 4);
    for (int i = 0; i < 4; i++) begin
      expect_record($sformatf("record %0d in flight at the clear", i), ring_record(r, start + i),
                    last_session_rec(4 - i, r, start + i));
    end
    aw_log_ring = -1;

    // parked records of a ring turned off are discarded and give back their slots
    err_lo = ring_base[r] + 64 * ((start + 4) % 16);
    err_hi = err_lo + 64;
    session_burst(k, 2);
    ring_error_model[r] = 1;
    read_check(0, sess_reg(k, UT_SE_RING_HEAD));
    ring_status_write(r, 32'h0);
    repeat (8) @(posedge clk);
    err_lo = '1;
    err_hi = '0;
    ring_status_write(r, 32'h3);
    session_burst(k, 3);
    ring_head_model[r] = 16'(start + 7);
    read_check(0, sess_reg(k, UT_SE_RING_HEAD));
    read_check(0, sess_reg(k, UT_SE_RING_STATUS));
    for (int i = 0; i < 3; i++) begin
      expect_record($sformatf("record %0d after the ring was turned off", i),
                    ring_record(r, start + 4 + i), last_session_rec(3 - i, r, start + 4 + i));
    end
    ring_tail_write(r, ring_head_model[r]);
    ring_status_write(r, 32'h0);
  endtask

  // An aborted frame without a Start has a transmit stamp of 0, while one
  // that started in a cycle stamped 0 keeps its stamp.
  task automatic absent_stamp_test();
    int k = $urandom_range(UT_SESSIONS - 1);
    int r = UT_STRATS + k;
    ring_setup(r, 4);
    for (int i = 0; i < 4; i++) begin
      longint due = longint'(cycle) + 50;
      src_t item = session_item(k, (i < 2) ? KIND_HOST : KIND_RETX, 0, due);
      item.stx[STX_ABORT] = 1'b1;
      item.stx[STX_STARTED] = i[0];
      item.txc_age = int'((due + 1) & 16'hFFFF);
      send_frame(k, item);
      wait_head(r, ring_head_model[r] + 1);
      ring_head_model[r]++;
      expect_eq("transmit stamp field 0", stx_seen[$].stx[STX_TXC_LSB+:16], 16'd0);
      expect_record($sformatf("aborted frame %0d, started %0d", i, i[0]),
                    ring_record(r, ring_head_model[r] - 1), last_session_rec(1, r, ring_head_model[r] - 1));
    end
    ring_tail_write(r, ring_head_model[r]);
    ring_status_write(r, 32'h0);
  endtask

  // ==========================================================================
  // Write errors beside other sessions
  // ==========================================================================
  int held_count[UT_SESSIONS];

  initial for (int k = 0; k < UT_SESSIONS; k++) held_count[k] = 0;

  always @(posedge clk) begin
    for (int k = 0; k < UT_SESSIONS; k++) begin
      if (rst_n && sess_hold_o[k]) held_count[k]++;
    end
  end

  function automatic logic [63:0] slot_addr(int r, int index);
    return ring_base[r] + 64 * (longint'(index) & ((longint'(1) << ring_log2(r)) - 1));
  endfunction

  // A scheduler of session k alone: one frame every gap cycles while the
  // session is not held, until count frames or the stop cycle.
  task automatic paced_frames(int k, int count, int gap, longint stop, output int sent);
    sent = 0;
    while (sent < count && longint'(cycle) < stop) begin
      @(posedge clk);
      if (!sess_hold_o[k]) begin
        send_frame(k, session_item(k, KIND_HOST, 0, longint'(cycle) + 3));
        sent++;
        repeat (gap - 1) @(posedge clk);
      end
    end
  endtask

  // ring of session k from slot start against the session's frames driven
  // from stx_seen index first on
  function automatic void check_session_ring(string what, int k, int first, int start, int count);
    int r = UT_STRATS + k;
    int n = first;
    for (int i = 0; i < count; i++) begin
      while (n < stx_seen.size() && int'(stx_seen[n].stx[STX_SESSION_LSB+:4]) != k) n++;
      if (n >= stx_seen.size()) $fatal(1, "tb_host: %s: session %0d frame %0d was never sent", what, k, i);
      expect_record($sformatf("%s: session %0d record %0d", what, k, i), ring_record(r, start + i),
                    session_rec(stx_seen[n], ring_phase(r, start + i)));
      n++;
    end
  endfunction

  task automatic wait_ring_error(int r);
    logic [31:0] status;
    int tries = 0;
    do begin
      read_value(ring_window(r), ring_offset(r, 5), status);
      tries++;
      if (tries > 200) $fatal(1, "tb_host: ring %0d write error never reported", r);
    end while (!(status & UT_RG_ERROR));
  endtask

  task automatic ring_close(int r);
    ring_tail_write(r, ring_head_model[r]);
    ring_status_write(r, 32'h0);
  endtask

  // Session k sends eight frames, is never held, and its ring holds all
  // eight records from slot start.
  task automatic unheld_frames(int k, int first, int start, string what);
    int sent;
    held_count[k] = 0;
    paced_frames(k, 8, 20, longint'(cycle) + 8 * 20 + 400, sent);
    wait_quiet();
    expect_eq($sformatf("%s: frames granted", what), sent, 8);
    expect_eq($sformatf("%s: session never held", what), held_count[k], 0);
    ring_head_model[UT_STRATS+k] = 16'(start + 8);
    read_check(0, sess_reg(k, UT_SE_RING_HEAD));
    read_check(0, sess_reg(k, UT_SE_RING_STATUS));
    check_session_ring(what, k, first, start, 8);
  endtask

  // The first record of session a fails while its second frame's record is
  // still to come. Another session of the same order port then sends eight
  // frames, which are never held and all reach its ring, while session a
  // waits for the host.
  task automatic mate_error_test();
    int a = $urandom_range(UT_SESSIONS - 1);
    int m = (a / SESS_PER_PORT) * SESS_PER_PORT + (a % SESS_PER_PORT + 1) % SESS_PER_PORT;
    int ra = UT_STRATS + a;
    int rm = UT_STRATS + m;
    int start_a;
    int start_m;
    int first;
    longint second_due;
    set_stalls(0, 0, 0);
    ring_setup(ra, 4);
    ring_setup(rm, 4);
    start_a = ring_head_model[ra];
    start_m = ring_head_model[rm];
    err_addr[slot_addr(ra, start_a)] = 1;
    first = stx_seen.size();
    second_due = longint'(cycle) + 120;
    send_frame(a, session_item(a, KIND_HOST, 0, longint'(cycle) + 3));
    send_frame(a, session_item(a, KIND_HOST, 0, second_due));
    wait_ring_error(ra);
    expect_eq("error reported before the second record", longint'(cycle) < second_due, 1'b1);
    while (longint'(cycle) < second_due + 4) @(posedge clk);

    unheld_frames(m, first, start_m, "beside a failed session of its port");
    ring_error_model[ra] = 1;
    read_check(0, sess_reg(a, UT_SE_RING_HEAD));
    read_check(0, sess_reg(a, UT_SE_RING_STATUS));
    expect_eq("failed session held", sess_hold_o[a], 1'b1);

    err_addr.delete();
    ring_status_write(ra, 32'h3);
    wait_head(ra, start_a + 2);
    wait_quiet();
    ring_head_model[ra] = 16'(start_a + 2);
    read_check(0, sess_reg(a, UT_SE_RING_STATUS));
    check_session_ring("failed session after the clear", a, first, start_a, 2);
    ring_close(ra);
    ring_close(rm);
    set_stalls(30, 30, 30);
  endtask

  // Four records of session a are in flight when the first fails, so all
  // four are parked. A session of another order port then sends eight frames,
  // which are never held and all reach its ring.
  task automatic far_error_test();
    int a = $urandom_range(UT_SESSIONS - 1);
    int b = (a + SESS_PER_PORT) % UT_SESSIONS;
    int ra = UT_STRATS + a;
    int rb = UT_STRATS + b;
    int start_a;
    int start_b;
    int first;
    ring_setup(ra, 4);
    ring_setup(rb, 4);
    start_a = ring_head_model[ra];
    start_b = ring_head_model[rb];
    err_addr[slot_addr(ra, start_a)] = 1;
    first = stx_seen.size();
    session_burst(a, 4);
    ring_error_model[ra] = 1;
    read_check(0, sess_reg(a, UT_SE_RING_HEAD));
    read_check(0, sess_reg(a, UT_SE_RING_STATUS));

    unheld_frames(b, first, start_b, "beside four parked records");
    read_check(0, sess_reg(a, UT_SE_RING_HEAD));
    expect_eq("session with parked records held", sess_hold_o[a], 1'b1);

    err_addr.delete();
    aw_log_ring = ra;
    aw_log.delete();
    ring_status_write(ra, 32'h3);
    wait_head(ra, start_a + 4);
    wait_quiet();
    expect_slots("four parked records written again", start_a, 4);
    aw_log_ring = -1;
    ring_head_model[ra] = 16'(start_a + 4);
    read_check(0, sess_reg(a, UT_SE_RING_STATUS));
    check_session_ring("parked records after the clear", a, first, start_a, 4);
    ring_close(ra);
    ring_close(rb);
  endtask

  // Sessions x and y both fail, x on its second record and y on its third,
  // while each sends eight frames. The host clears x first, and y stays held
  // until its own clear.
  task automatic two_errors_test();
    int x = $urandom_range(UT_SESSIONS - 1);
    int y = (x + $urandom_range(1, UT_SESSIONS - 1)) % UT_SESSIONS;
    int rx = UT_STRATS + x;
    int ry = UT_STRATS + y;
    int start_x;
    int start_y;
    int first;
    int sent_x;
    int sent_y;
    longint stop;
    ring_setup(rx, 4);
    ring_setup(ry, 4);
    start_x = ring_head_model[rx];
    start_y = ring_head_model[ry];
    err_addr[slot_addr(rx, start_x + 1)] = 1;
    err_addr[slot_addr(ry, start_y + 2)] = 1;
    first = stx_seen.size();
    stop = longint'(cycle) + 6000;
    fork
      paced_frames(x, 8, 12, stop, sent_x);
      paced_frames(y, 8, 12, stop, sent_y);
      begin
        logic [15:0] head;
        wait_ring_error(rx);
        wait_ring_error(ry);
        repeat (200) @(posedge clk);
        ring_error_model[rx] = 1;
        ring_error_model[ry] = 1;
        ring_head_model[rx] = 16'(start_x + 1);
        ring_head_model[ry] = 16'(start_y + 2);
        read_check(0, sess_reg(x, UT_SE_RING_HEAD));
        read_check(0, sess_reg(y, UT_SE_RING_HEAD));
        read_check(0, sess_reg(x, UT_SE_RING_STATUS));
        read_check(0, sess_reg(y, UT_SE_RING_STATUS));
        expect_eq("first failed session held", sess_hold_o[x], 1'b1);
        expect_eq("second failed session held", sess_hold_o[y], 1'b1);

        err_addr.delete(slot_addr(rx, start_x + 1));
        ring_status_write(rx, 32'h3);
        repeat (600) @(posedge clk);
        read_check(0, sess_reg(x, UT_SE_RING_STATUS));
        read_check(0, sess_reg(y, UT_SE_RING_STATUS));
        read_check(0, sess_reg(y, UT_SE_RING_HEAD));
        ring_head_read(rx, head);
        expect_eq("first session written on after its clear", 16'(head - start_x) > 16'd1, 1'b1);
        expect_eq("second session still held", sess_hold_o[y], 1'b1);

        err_addr.delete(slot_addr(ry, start_y + 2));
        ring_status_write(ry, 32'h3);
      end
    join
    wait_quiet();
    expect_eq("first session frames", sent_x, 8);
    expect_eq("second session frames", sent_y, 8);
    ring_head_model[rx] = 16'(start_x + 8);
    ring_head_model[ry] = 16'(start_y + 8);
    read_check(0, sess_reg(x, UT_SE_RING_HEAD));
    read_check(0, sess_reg(y, UT_SE_RING_HEAD));
    read_check(0, sess_reg(x, UT_SE_RING_STATUS));
    read_check(0, sess_reg(y, UT_SE_RING_STATUS));
    check_session_ring("first of two failed sessions", x, first, start_x, 8);
    check_session_ring("second of two failed sessions", y, first, start_y, 8);
    ring_close(rx);
    ring_close(ry);
  endtask

  // Four records are parked after the first fails. The host clears the error
  // while the second slot fails, so the first is written and the rest wait
  // again. A clear after the slot is mended writes the other three in order.
  task automatic rewrite_error_test();
    int k = $urandom_range(UT_SESSIONS - 1);
    int r = UT_STRATS + k;
    int start;
    int first;
    ring_setup(r, 4);
    start = ring_head_model[r];
    err_addr[slot_addr(r, start)] = 1;
    first = stx_seen.size();
    session_burst(k, 4);
    ring_error_model[r] = 1;
    read_check(0, sess_reg(k, UT_SE_RING_HEAD));

    err_addr.delete();
    err_addr[slot_addr(r, start + 1)] = 1;
    ring_status_write(r, 32'h3);
    wait_head(r, start + 1);
    wait_quiet();
    ring_head_model[r] = 16'(start + 1);
    ring_error_model[r] = 1;
    read_check(0, sess_reg(k, UT_SE_RING_HEAD));
    read_check(0, sess_reg(k, UT_SE_RING_STATUS));
    expect_eq("session held after its rewrite failed", sess_hold_o[k], 1'b1);
    check_session_ring("record before the slot that failed again", k, first, start, 1);

    err_addr.delete();
    aw_log_ring = r;
    aw_log.delete();
    ring_status_write(r, 32'h3);
    wait_head(r, start + 4);
    wait_quiet();
    expect_slots("records behind a failed rewrite", start + 1, 3);
    aw_log_ring = -1;
    ring_head_model[r] = 16'(start + 4);
    read_check(0, sess_reg(k, UT_SE_RING_STATUS));
    check_session_ring("records after a failed rewrite", k, first, start, 4);
    ring_close(r);
  endtask

  // ==========================================================================
  // Ring turned off and on again behind a failed record
  // ==========================================================================
  // slots of ring r forgotten, so that slot_written shows what a case wrote
  function automatic void ring_forget(int r);
    for (int i = 0; i < (1 << ring_log2(r)); i++) begin
      for (int j = 0; j < 4; j++) mem.delete(longint'(slot_addr(r, i) >> 4) + j);
    end
  endfunction

  function automatic bit slot_written(int r, int index);
    longint line = longint'(slot_addr(r, index) >> 4);
    for (int j = 0; j < 4; j++) if (!mem.exists(line + j)) return 0;
    return 1;
  endfunction

  // The oldest count write responses are given now and the rest held back.
  task automatic give_responses(int count);
    int left = b_pend.size() - count;
    @(negedge clk);
    foreach (b_pend[i]) b_pend[i].due = longint'(cycle) + ((i < count) ? 0 : 100000);
    while (b_pend.size() > left) @(posedge clk);
  endtask

  // Three records of session k are written, the first to a failing slot,
  // and their responses are held back. The ring is turned off and on again
  // before the last response, either after the error response (late) or
  // before it, with the second response given while the ring is off. The
  // ring is enabled when the host clears the error, so all three are written
  // again to their own slots, and two new records follow them. Every burst
  // of the ring is logged, so a record written over a retired one is seen
  // even if a later write hides it.
  task automatic ring_reenable_test(bit late);
    int k = $urandom_range(UT_SESSIONS - 1);
    int r = UT_STRATS + k;
    string what = late ? "ring turned off after the error" : "ring turned off before the error";
    int start;
    int first;
    logic [15:0] head;
    set_stalls(0, 0, 0);
    ring_setup(r, 4);
    start = ring_head_model[r];
    ring_forget(r);
    err_addr[slot_addr(r, start)] = 1;
    aw_log_ring = r;
    aw_log.delete();
    first = stx_seen.size();

    // three bursts out, no response
    b_stall = 100;
    for (int i = 0; i < 3; i++) send_frame(k, session_item(k, KIND_HOST, 0, longint'(cycle) + 4 * i));
    while (b_pend.size() < 3) @(posedge clk);
    give_responses(0);
    b_stall = 0;
    expect_slots($sformatf("%s: first writes", what), start, 3);

    // off and on again with responses still held back
    if (late) begin
      give_responses(1);
      wait_ring_error(r);
      ring_error_model[r] = 1;
      err_addr.delete();
      ring_status_write(r, 32'h0);
      repeat (8) @(posedge clk);
      ring_status_write(r, 32'h1);
      read_check(0, sess_reg(k, UT_SE_RING_HEAD));
      read_check(0, sess_reg(k, UT_SE_RING_STATUS));
      expect_eq($sformatf("%s: session held", what), sess_hold_o[k], 1'b1);
      ring_status_write(r, 32'h3);
      give_responses(2);
    end else begin
      ring_status_write(r, 32'h0);
      give_responses(2);
      wait_ring_error(r);
      ring_error_model[r] = 1;
      err_addr.delete();
      repeat (8) @(posedge clk);
      ring_status_write(r, 32'h1);
      read_check(0, sess_reg(k, UT_SE_RING_HEAD));
      read_check(0, sess_reg(k, UT_SE_RING_STATUS));
      give_responses(1);
      read_check(0, sess_reg(k, UT_SE_RING_HEAD));
      expect_eq($sformatf("%s: session held", what), sess_hold_o[k], 1'b1);
      ring_status_write(r, 32'h3);
    end
    wait_quiet();
    set_stalls(30, 30, 30);

    // The head has passed only slots that hold their own records, and it
    // has passed all three.
    ring_head_read(r, head);
    for (int i = 0; i < int'(16'(head - start)); i++) begin
      expect_eq($sformatf("%s: slot %0d behind RING_HEAD written", what, start + i),
                slot_written(r, start + i), 1'b1);
    end
    check_session_ring($sformatf("%s: slots behind RING_HEAD", what), k, first, start, int'(16'(head - start)));
    expect_eq($sformatf("%s: RING_HEAD after the clear", what), head, 16'(start + 3));
    expect_slots($sformatf("%s: records written again", what), start, 3);
    ring_head_model[r] = 16'(start + 3);
    read_check(0, sess_reg(k, UT_SE_RING_STATUS));
    expect_eq($sformatf("%s: session released", what), sess_hold_o[k], 1'b0);

    // new records after the three, none over a retired one
    for (int i = 0; i < 2; i++) send_frame(k, session_item(k, KIND_HOST, 0, longint'(cycle) + 4 * i));
    wait_quiet();
    expect_slots($sformatf("%s: new records", what), start + 3, 2);
    ring_head_model[r] = 16'(start + 5);
    read_check(0, sess_reg(k, UT_SE_RING_HEAD));
    check_session_ring($sformatf("%s: ring after new records", what), k, first, start, 5);
    aw_log_ring = -1;
    ring_close(r);
  endtask

  task automatic session_ring_cases();
    $display("tb_host: session_error_test at cycle %0d", cycle);
    session_error_test();
    $display("tb_host: absent_stamp_test at cycle %0d", cycle);
    absent_stamp_test();
    $display("tb_host: mate_error_test at cycle %0d", cycle);
    mate_error_test();
    $display("tb_host: far_error_test at cycle %0d", cycle);
    far_error_test();
    $display("tb_host: two_errors_test at cycle %0d", cycle);
    two_errors_test();
    $display("tb_host: rewrite_error_test at cycle %0d", cycle);
    rewrite_error_test();
    $display("tb_host: ring_reenable_test at cycle %0d", cycle);
    ring_reenable_test(1'b1);
    ring_reenable_test(1'b0);
  endtask

  // rejects from both sources of every strategy in every cycle
  // A reason that the lane can carry: the risk lane every reason but 9, the
  // scheduler 7, 9 and 10. The narrow choice favours 7 and 10, which both
  // lanes carry, so that one record often takes both lanes in a cycle.
  function automatic logic [3:0] lane_reason(int source, bit wide);
    logic [15:0] allowed;
    logic [3:0] reason;
    if (source == 0) allowed = wide ? RJ_RISK_REASONS : 16'h0482;
    else allowed = wide ? RJ_SCHED_REASONS : 16'h0480;
    do reason = 4'($urandom_range(1, 10)); while (!allowed[reason]);
    return reason;
  endfunction

  // one reject on the risk lane (source 0) or the scheduler lane of a strategy
  task automatic queue_reject(int s, int source, longint due, logic [3:0] reason,
                              logic [31:0] seq);
    src_t item = empty_item(due);
    item.rj[RJ_STRAT_LSB+:4] = 4'(s);
    item.rj[RJ_REASON_LSB+:4] = reason;
    item.rj[RJ_SEQ_LSB+:32] = seq;
    item.rj[RJ_QTY_LSB+:32] = $urandom;
    item.rj[RJ_PRICE_LSB+:32] = $urandom;
    item.sof_age = $urandom_range(5, 500);
    if (source == 0) risk_q[s].push_back(item);
    else sched_q[s].push_back(item);
  endtask

  task automatic coalesce_test();
    int cycles = 150;
    int start[UT_STRATS];
    int first_seen[UT_STRATS];
    longint begin_cycle;
    for (int s = 0; s < UT_STRATS; s++) begin
      ring_setup(s, 10);
      start[s] = ring_head_model[s];
      first_seen[s] = rj_seen[s].size();
    end
    begin_cycle = longint'(cycle) + 4;
    for (int c = 0; c < cycles; c++) begin
      for (int s = 0; s < UT_STRATS; s++) begin
        for (int source = 0; source < 2; source++) begin
          queue_reject(s, source, begin_cycle + c, lane_reason(source, c % 7 == 3),
                       32'(1000 + 2 * c + source));
        end
      end
    end
    wait_quiet();

    for (int s = 0; s < UT_STRATS; s++) begin
      logic [15:0] head;
      int position[11];
      seen_t by_reason[11][$];
      for (int i = first_seen[s]; i < rj_seen[s].size(); i++) begin
        by_reason[int'(rj_seen[s][i].rj[RJ_REASON_LSB+:4])].push_back(rj_seen[s][i]);
      end
      foreach (position[r]) position[r] = 0;
      ring_head_read(s, head);
      for (int index = start[s]; index != int'(head); index = (index + 1) & 16'hFFFF) begin
        logic [511:0] rec = ring_record(s, index);
        int reason = int'(rec[11:8]);
        int count = int'(rec[31:16]);
        seen_t first;
        expect_eq("reject record kind", rec[7:4], EV_REJECT);
        expect_eq("reject record phase", rec[0], ring_phase(s, index));
        if (reason < 1 || reason > 10 || count < 1 ||
            position[reason] + count > by_reason[reason].size()) begin
          $fatal(1, "tb_host: strategy %0d reason %0d record of %0d rejects past the %0d sent",
                 s, reason, count, by_reason[reason].size());
        end
        first = by_reason[reason][position[reason]];
        expect_record($sformatf("coalesced record s%0d r%0d", s, reason), rec,
                      strat_rec(ring_phase(s, index), EV_REJECT, reason, s, count,
                                first.rj[RJ_SEQ_LSB+:32],
                                by_reason[reason][position[reason]+count-1].rj[RJ_SEQ_LSB+:32],
                                0, 0, 0, ns_at(first.sof), 0, first.rj[RJ_PRICE_LSB+:32],
                                first.rj[RJ_QTY_LSB+:32], 0, 0));
        position[reason] += count;
      end
      for (int r = 1; r <= 10; r++) begin
        expect_eq($sformatf("every reject of s%0d r%0d in a record", s, r), position[r],
                  by_reason[r].size());
      end
      ring_head_model[s] = head;
      read_check(s + 1, UT_REG_S_REJECTS);
      for (int r = 1; r <= 10; r++) read_check(s + 1, UT_REG_S_REASON(r));
      read_check(s + 1, UT_REG_S_RING_DROP);
    end
  endtask

  // A record held behind a stalled event master stops at 65,535 rejects, and
  // every later reject of its reason is dropped and counted. The rejects come
  // on one lane or on two lanes in every cycle.
  task automatic coalesce_saturation_test(input int lanes);
    int rejects = 66000;
    int s = $urandom_range(UT_STRATS - 1);
    int reason = (lanes == 2) ? int'(lane_reason(1, 0)) : int'(lane_reason(0, 1));
    int start;
    int first_seen;
    int position = 0;
    int largest = 0;
    int dropped;
    longint begin_cycle;
    longint release_cycle;
    int unstamped = 0;
    logic [15:0] head;
    seen_t sent[$];
    ring_setup(s, 10);
    start = ring_head_model[s];
    first_seen = rj_seen[s].size();

    aw_stall = 100;
    begin_cycle = longint'(cycle) + 4;
    for (int c = 0; c < rejects / lanes; c++) begin
      for (int source = 0; source < lanes; source++) begin
        queue_reject(s, source, begin_cycle + c, 4'(reason), 32'(20000 + lanes * c + source));
      end
    end
    while (sources_busy()) @(posedge clk);
    repeat (20) @(posedge clk);
    release_cycle = longint'(cycle);
    aw_stall = 30;
    wait_quiet();

    for (int i = first_seen; i < rj_seen[s].size(); i++) sent.push_back(rj_seen[s][i]);
    ring_head_read(s, head);
    for (int index = start; index != int'(head); index = (index + 1) & 16'hFFFF) begin
      logic [511:0] rec = ring_record(s, index);
      logic [511:0] want;
      int count = int'(rec[31:16]);
      if (int'(rec[11:8]) != reason || count < 1 || position + count > sent.size()) begin
        $fatal(1, "tb_host: strategy %0d record of reason %0d and %0d rejects, %0d of %0d sent taken",
               s, rec[11:8], count, position, sent.size());
      end
      // The receive stamp is left out where the first reject's Start lies
      // more than 65,536 cycles before the master resumed, because the
      // 16-bit stamp is then converted in a cycle that the bench does not know.
      want = strat_rec(ring_phase(s, index), EV_REJECT, reason, s, count,
                       sent[position].rj[RJ_SEQ_LSB+:32],
                       sent[position+count-1].rj[RJ_SEQ_LSB+:32], 0, 0, 0,
                       ns_at(sent[position].sof), 0, sent[position].rj[RJ_PRICE_LSB+:32],
                       sent[position].rj[RJ_QTY_LSB+:32], 0, 0);
      if (release_cycle - sent[position].sof >= 65536) begin
        want[191:128] = rec[191:128];
        unstamped++;
      end
      expect_record($sformatf("saturating record s%0d r%0d", s, reason), rec, want);
      position += count;
      if (count > largest) largest = count;
    end
    ring_head_model[s] = head;
    dropped = sent.size() - position;
    $display("tb_host: s%0d r%0d %0d rejects on %0d lanes, largest record %0d, %0d dropped, %0d unstamped",
             s, reason, sent.size(), lanes, largest, dropped, unstamped);
    expect_eq("rejects sent behind the stalled master", sent.size(), rejects);
    expect_eq("rejects dropped past the count", dropped > 0, 1'b1);

    expect_eq("largest record count", largest, 65535);
    count_value[key(s + 1, UT_REG_S_RING_DROP)] += dropped;
    read_check(s + 1, UT_REG_S_RING_DROP);
    read_check(s + 1, UT_REG_S_REJECTS);
    read_check(s + 1, UT_REG_S_REASON(reason));
  endtask

  // gap, stale and dead events reach every strategy
  task automatic feed_event_test();
    int start[UT_STRATS];
    int first_seen = fev_seen.size();
    for (int s = 0; s < UT_STRATS; s++) start[s] = ring_head_model[s];
    for (int f = 0; f < UT_FEEDS; f++) begin
      for (int kind = 0; kind < 3; kind++) begin
        src_t item = empty_item(longint'(cycle) + 2 + kind);
        item.ev[EV_TYPE_LSB+:4] = (kind == 0) ? EV_GAP : (kind == 1) ? EV_STALE : EV_DEAD;
        item.ev[EV_REASON_LSB+:4] = (kind == 0) ? GC_TIMEOUT : 4'd0;
        item.ev[EV_COUNT_LSB+:16] = (kind == 1) ? 16'($urandom_range(255)) : 16'd0;
        item.ev[EV_SEQ_LSB+:32] = (kind == 0) ? $urandom : 32'd0;
        item.ev[EV_AUX_LSB+:32] = (kind == 0) ? $urandom : 32'd0;
        item.ev[EV_FD_FEED] = f[0];
        item.ev[EV_FD_LINE] = (kind == 2) ? 1'($urandom) : 1'b0;
        item.sof_age = $urandom_range(1, 100);
        fev_q[f].push_back(item);
      end
    end
    wait_quiet();
    for (int s = 0; s < UT_STRATS; s++) begin
      logic [15:0] head;
      bit found[$];
      ring_head_read(s, head);
      expect_eq($sformatf("feed records of s%0d", s), 16'(head - start[s]), 16'(3 * UT_FEEDS));
      for (int e = first_seen; e < fev_seen.size(); e++) found.push_back(0);
      for (int index = start[s]; index != int'(head); index = (index + 1) & 16'hFFFF) begin
        logic [511:0] rec = ring_record(s, index);
        bit matched = 0;
        for (int e = first_seen; e < fev_seen.size(); e++) begin
          seen_t seen = fev_seen[e];
          int f = seen.port;
          logic [511:0] want = strat_rec(ring_phase(s, index), int'(seen.ev[EV_TYPE_LSB+:4]),
                                         int'(seen.ev[EV_REASON_LSB+:4]), s,
                                         int'(seen.ev[EV_COUNT_LSB+:16]), seen.ev[EV_SEQ_LSB+:32],
                                         seen.ev[EV_AUX_LSB+:32], 0, f[0], seen.ev[EV_FD_LINE],
                                         0, 0, 0, 0, 0, 0);
          if (!found[e-first_seen] && rec === want) begin
            found[e-first_seen] = 1;
            matched = 1;
          end
        end
        checks++;
        if (!matched) $fatal(1, "tb_host: s%0d feed record %h matches no event", s, rec);
      end
      ring_head_model[s] = head;
      ring_tail_write(s, head);
      ring_status_write(s, 32'h0);
    end
  endtask

  // a full ring that is flooded drops its own records and delays nobody
  task automatic isolation_test();
    int a = $urandom_range(UT_STRATS - 1);
    int b = (a + 1 + $urandom_range(UT_STRATS - 2)) % UT_STRATS;
    int start_b;
    int n;
    int floods = 60;
    ring_setup(a, 1);
    ring_setup(b, 8);
    start_b = ring_head_model[b];
    for (int i = 0; i < floods; i++) lf_q[0].push_back(late_fail_item(a, 0, longint'(cycle) + 2 + i));
    for (int i = 0; i < 5; i++) lf_q[OP-1].push_back(late_fail_item(b, 5, longint'(cycle) + 3 + 12 * i));
    wait_quiet();
    ring_head_model[a] += 2;
    ring_head_model[b] += 5;
    count_value[key(a + 1, UT_REG_S_RING_DROP)] += floods - 2;
    read_check(a + 1, UT_REG_S_RING_DROP);
    read_check(b + 1, UT_REG_S_RING_DROP);
    read_check(a + 1, UT_REG_S_RING_HEAD);
    read_check(b + 1, UT_REG_S_RING_HEAD);
    n = 0;
    for (int i = 0; i < lf_seen.size() && n < 5; i++) begin
      if (int'(lf_seen[lf_seen.size()-1-i].ev[EV_STRAT_LSB+:4]) == b) begin
        int index = start_b + 4 - n;
        expect_record("record beside a flooded ring", ring_record(b, index),
                      late_fail_rec(lf_seen[lf_seen.size()-1-i], ring_phase(b, index)));
        n++;
      end
    end
    ring_tail_write(a, ring_head_model[a]);
    ring_status_write(a, 32'h0);
    ring_status_write(b, 32'h0);
  endtask

  // fractional increment: stamps within a nanosecond of the exact time
  task automatic stamp_fraction_test();
    int s = $urandom_range(UT_STRATS - 1);
    use_linear_time(nominal_incr());
    ring_setup(s, 6);
    for (int i = 0; i < 8; i++) begin
      logic [511:0] rec;
      seen_t seen;
      real exact_rx, exact_tx;
      lf_q[i % OP].push_back(late_fail_item(s, 0, 0));
      wait_head(s, ring_head_model[s] + 1);
      ring_head_model[s]++;
      seen = lf_seen[$];
      rec = ring_record(s, ring_head_model[s] - 1);
      exact_rx = real'(time_base_ns) + real'(seen.sof) * real'(time_incr_tb) / 16777216.0;
      exact_tx = real'(time_base_ns) + real'(seen.txc) * real'(time_incr_tb) / 16777216.0;
      expect_eq("rx stamp within 1 ns", (real'(rec[191:128]) > exact_rx - 1.5) && (real'(rec[191:128]) < exact_rx + 1.0), 1'b1);
      expect_eq("tx stamp within 1 ns", (real'(rec[255:192]) > exact_tx - 1.5) && (real'(rec[255:192]) < exact_tx + 1.0), 1'b1);
    end
    ring_tail_write(s, ring_head_model[s]);
    ring_status_write(s, 32'h0);
    use_linear_time(32'h0300_0000);
  endtask

  // ==========================================================================
  // Event staging: record slots and record fields
  // ==========================================================================
  function automatic logic [511:0] order_rec(seen_t seen, bit phase);
    logic [STX_W-1:0] stx = seen.stx;
    return strat_rec(phase, stx[STX_ABORT] ? EV_ABORT : EV_SENT, 0, int'(stx[STX_STRAT_LSB+:4]), 0,
                     stx[STX_MSEQ_LSB+:32], 0, int'(stx[STX_SESSION_LSB+:4]), stx[STX_FEED], 0,
                     ns_at(seen.sof), ns_at(seen.txc), stx[STX_PRICE_LSB+:32], stx[STX_QTY_LSB+:32],
                     stx[STX_CLORD_LSB+:32], stx[STX_SEQ_LSB+:32]);
  endfunction

  // one order frame of strategy s on session k, sent or aborted
  function automatic logic [31:0] stage_order(int s, int k, bit aborted, longint due);
    src_t item = session_item(k, KIND_ORDER, s, due);
    item.stx[STX_ABORT] = aborted;
    item.stx[STX_FEED] = (UT_FEEDS > 1) ? 1'($urandom) : 1'b0;
    send_frame(k, item);
    return item.stx[STX_MSEQ_LSB+:32];
  endfunction

  // gap, stale and dead events of feed f from cycle due on
  task automatic stage_feed_events(int f, longint due);
    for (int kind = 0; kind < 3; kind++) begin
      src_t item = empty_item(due + kind);
      item.ev[EV_TYPE_LSB+:4] = (kind == 0) ? EV_GAP : (kind == 1) ? EV_STALE : EV_DEAD;
      item.ev[EV_REASON_LSB+:4] = (kind == 2) ? GC_BEHIND : GC_BAD;
      item.ev[EV_COUNT_LSB+:16] = (kind == 1) ? 16'($urandom_range(1, 255)) : 16'd0;
      item.ev[EV_SEQ_LSB+:32] = $urandom;
      item.ev[EV_AUX_LSB+:32] = (kind == 0) ? $urandom : 32'd0;
      fev_q[f].push_back(item);
    end
  endtask

  // The ring of strategy s from index start holds the feed records given
  // and exactly the sent, aborted and late-fail records of s seen since the
  // marks, less the record that a later one replaced. Sent and aborted
  // records of one port are in the order of the wire.
  task automatic stage_check_orders(int s, int start, int feed_records, int stx_first, int lf_first,
                                    logic [31:0] replaced_mseq);
    logic [15:0] head;
    logic [511:0] want[$];
    int want_port[$];
    int found_at[$];
    int feeds = 0;
    ring_head_read(s, head);
    for (int e = stx_first; e < stx_seen.size(); e++) begin
      logic [STX_W-1:0] stx = stx_seen[e].stx;
      if (int'(stx[STX_STRAT_LSB+:4]) == s && stx[STX_KIND_LSB+:2] == KIND_ORDER &&
          stx[STX_MSEQ_LSB+:32] != replaced_mseq) begin
        want.push_back(order_rec(stx_seen[e], 1'b0));
        want_port.push_back(int'(stx[STX_SESSION_LSB+:4]) / SESS_PER_PORT);
      end
    end
    for (int e = lf_first; e < lf_seen.size(); e++) begin
      if (int'(lf_seen[e].ev[EV_STRAT_LSB+:4]) == s) begin
        want.push_back(late_fail_rec(lf_seen[e], 1'b0));
        want_port.push_back(-1);
      end
    end
    foreach (want[w]) found_at.push_back(-1);
    expect_eq($sformatf("s%0d records staged", s), 16'(head - 16'(start)), 16'(feed_records + want.size()));
    for (int index = start; index != int'(head); index = (index + 1) & 16'hFFFF) begin
      logic [511:0] rec = ring_record(s, index);
      int kind = int'(rec[7:4]);
      expect_eq($sformatf("s%0d record %0d phase", s, index), rec[0], ring_phase(s, index));
      if (kind == EV_GAP || kind == EV_STALE || kind == EV_DEAD) begin
        feeds++;
      end else begin
        bit matched = 0;
        foreach (want[w]) begin
          if (!matched && found_at[w] < 0 && rec[511:1] === want[w][511:1]) begin
            found_at[w] = index - start;
            matched = 1;
          end
        end
        checks++;
        if (!matched) $fatal(1, "tb_host: s%0d record %h matches no staged order", s, rec);
      end
    end
    expect_eq($sformatf("s%0d feed records", s), feeds, feed_records);
    foreach (want[w]) begin
      for (int v = w + 1; v < want.size(); v++) begin
        if (want_port[w] >= 0 && want_port[w] == want_port[v]) begin
          expect_eq($sformatf("s%0d port %0d records in wire order", s, want_port[w]),
                    found_at[w] < found_at[v], 1'b1);
        end
      end
    end
    ring_head_model[s] = head;
  endtask

  // Strategies a and b take turns on one port with every kind of order
  // record, while the feed records of a bad frame fill every strategy's
  // staging ahead of them. Strategy c shares the port with its ring off.
  // Only the second sent record of a on the port replaces one of its own.
  task automatic order_slot_test();
    int o = $urandom_range(OP - 1);
    int o2 = (o + 1) % OP;
    int k = o * SESS_PER_PORT + $urandom_range(SESS_PER_PORT - 1);
    int k2 = o2 * SESS_PER_PORT + $urandom_range(SESS_PER_PORT - 1);
    int a = $urandom_range(UT_STRATS - 1);
    int b = (a + 1 + $urandom_range(UT_STRATS - 2)) % UT_STRATS;
    int c;
    int start[UT_STRATS];
    int stx_first = stx_seen.size();
    int lf_first = lf_seen.size();
    longint base;
    logic [31:0] replaced;
    do c = $urandom_range(UT_STRATS - 1); while (c == a || c == b);
    ring_status_write(UT_STRATS + k, 32'h0);
    ring_status_write(UT_STRATS + k2, 32'h0);
    for (int s = 0; s < UT_STRATS; s++) begin
      if (s == c) ring_status_write(s, 32'h0);
      else ring_setup(s, 6);
      start[s] = ring_head_model[s];
    end

    base = longint'(cycle) + 4;
    stage_feed_events(0, base);
    void'(stage_order(a, k, 1, base + 4));
    void'(stage_order(b, k, 0, base + 5));
    void'(stage_order(c, k, 0, base + 6));
    replaced = stage_order(a, k, 0, base + 7);
    void'(stage_order(b, k, 1, base + 8));
    lf_q[o].push_back(late_fail_item(a, 0, base + 9));
    lf_q[o].push_back(late_fail_item(b, 0, base + 10));
    void'(stage_order(a, k, 0, base + 11));
    if (OP > 1) begin
      void'(stage_order(a, k2, 0, base + 5));
      void'(stage_order(a, k2, 1, base + 8));
      void'(stage_order(b, k2, 0, base + 10));
    end
    wait_quiet();

    count_value[key(a + 1, UT_REG_S_RING_DROP)] += 1;
    count_value[key(c + 1, UT_REG_S_RING_DROP)] += 4;
    stage_check_orders(a, start[a], 3, stx_first, lf_first, replaced);
    stage_check_orders(b, start[b], 3, stx_first, lf_first, 32'hFFFF_FFFF);
    for (int s = 0; s < UT_STRATS; s++) begin
      if (s != a && s != b && s != c) begin
        stage_check_orders(s, start[s], 3, stx_first, lf_first, 32'hFFFF_FFFF);
      end
      read_check(s + 1, UT_REG_S_RING_HEAD);
      read_check(s + 1, UT_REG_S_RING_DROP);
      ring_tail_write(s, ring_head_model[s]);
      ring_status_write(s, 32'h0);
    end
  endtask

  // A late-fail record carries the TCP sequence sent in bytes 44..47, and
  // 0 in the client order ID and session, on every order port.
  task automatic late_fail_field_test();
    int s = $urandom_range(UT_STRATS - 1);
    ring_setup(s, 4);
    for (int o = 0; o < OP; o++) begin
      logic [511:0] rec;
      seen_t seen;
      src_t item;
      item = late_fail_item(s, 0, 0);
      item.ev[EV_AUX_LSB+32+:32] = 32'd0;
      lf_q[o].push_back(item);
      wait_head(s, ring_head_model[s] + 1);
      ring_head_model[s]++;
      seen = lf_seen[$];
      rec = ring_record(s, ring_head_model[s] - 1);
      expect_eq("late-fail TCP sequence, bytes 44..47", rec[383:352], seen.ev[EV_LF_TCPSEQ_LSB+:32]);
      expect_eq("late-fail client order ID, bytes 40..43", rec[351:320], 0);
      expect_eq("late-fail session", rec[99:96], 0);
      expect_record("late-fail record", rec, late_fail_rec(seen, ring_phase(s, ring_head_model[s] - 1)));
    end
    ring_tail_write(s, ring_head_model[s]);
    ring_status_write(s, 32'h0);
  endtask

  // One feed event with the fields that the arbiter gives it. Driven at its
  // due cycle, it has a stamp field of 0.
  function automatic src_t feed_item(int f, logic [3:0] kind, bit line, longint due);
    src_t item = empty_item(due);
    item.ev[EV_TYPE_LSB+:4] = kind;
    item.ev[EV_REASON_LSB+:4] = (kind == EV_DEAD) ? GC_BEHIND : GC_TIMEOUT;
    item.ev[EV_COUNT_LSB+:16] = (kind == EV_STALE) ? 16'($urandom_range(1, 255)) : 16'd0;
    item.ev[EV_SEQ_LSB+:32] = $urandom;
    item.ev[EV_AUX_LSB+:32] = (kind == EV_GAP) ? $urandom : 32'd0;
    item.ev[EV_FD_FEED] = f[0];
    item.ev[EV_FD_LINE] = line;
    item.sof_age = int'(due + 1);
    return item;
  endfunction

  function automatic logic [511:0] feed_rec(seen_t seen, int s, bit phase);
    return strat_rec(phase, int'(seen.ev[EV_TYPE_LSB+:4]), int'(seen.ev[EV_REASON_LSB+:4]), s,
                     int'(seen.ev[EV_COUNT_LSB+:16]), seen.ev[EV_SEQ_LSB+:32], seen.ev[EV_AUX_LSB+:32],
                     0, seen.port[0], seen.ev[EV_FD_LINE], 0, 0, 0, 0, 0, 0);
  endfunction

  // Gap, stale and dead records of every feed in every ring, the line bit
  // set only in the dead record of line B, and no receive stamp
  task automatic feed_record_test();
    for (int s = 0; s < UT_STRATS; s++) ring_setup(s, 6);
    for (int round = 0; round < 2; round++) begin
      int first_seen = fev_seen.size();
      longint base = longint'(cycle) + 4;
      for (int f = 0; f < UT_FEEDS; f++) begin
        if (round == 0) begin
          fev_q[f].push_back(feed_item(f, EV_GAP, 0, base));
          fev_q[f].push_back(feed_item(f, EV_STALE, 0, base + 1));
        end
        fev_q[f].push_back(feed_item(f, EV_DEAD, round[0], base + 2));
      end
      wait_quiet();
      for (int s = 0; s < UT_STRATS; s++) begin
        logic [15:0] head;
        ring_head_read(s, head);
        expect_eq($sformatf("s%0d feed records, round %0d", s, round), 16'(head - ring_head_model[s]),
                  16'(fev_seen.size() - first_seen));
        for (int index = int'(ring_head_model[s]); index != int'(head); index = (index + 1) & 16'hFFFF) begin
          logic [511:0] rec = ring_record(s, index);
          bit matched = 0;
          for (int e = first_seen; e < fev_seen.size(); e++) begin
            matched = matched || (rec === feed_rec(fev_seen[e], s, ring_phase(s, index)));
          end
          checks++;
          if (!matched) $fatal(1, "tb_host: s%0d feed record %h matches no event", s, rec);
          expect_eq($sformatf("s%0d line bit, kind %0d", s, rec[7:4]), rec[105],
                    rec[7:4] == EV_DEAD && round == 1);
          expect_eq($sformatf("s%0d receive stamp, kind %0d", s, rec[7:4]), rec[191:128], 64'd0);
        end
        ring_head_model[s] = head;
      end
    end
    for (int s = 0; s < UT_STRATS; s++) begin
      read_check(s + 1, UT_REG_S_RING_DROP);
      ring_tail_write(s, ring_head_model[s]);
      ring_status_write(s, 32'h0);
    end
  endtask

  task automatic staging_test();
    $display("tb_host: staging_test at cycle %0d", cycle);
    order_slot_test();
    late_fail_field_test();
    feed_record_test();
  endtask

  // ==========================================================================
  // Session rings
  // ==========================================================================
  function automatic src_t session_item(int k, int frame_kind, int strat, longint due);
    src_t item = empty_item(due);
    item.stx[STX_SESSION_LSB+:4] = 4'(k);
    item.stx[STX_SEQ_LSB+:32] = $urandom;
    item.stx[STX_LEN_LSB+:16] = 16'($urandom_range(0, 1400));
    item.stx[STX_STRAT_LSB+:4] = 4'(strat);
    item.stx[STX_KIND_LSB+:2] = 2'(frame_kind);
    item.stx[STX_ABORT] = ($urandom_range(9) == 0);
    item.stx[STX_STARTED] = 1'b1;
    item.stx[STX_PRICE_LSB+:32] = $urandom;
    item.stx[STX_QTY_LSB+:32] = $urandom;
    item.stx[STX_CLORD_LSB+:32] = $urandom;
    item.stx[STX_DEC_LSB+:16] = 16'($urandom);
    item.stx[STX_MSEQ_LSB+:32] = $urandom;
    item.sof_age = $urandom_range(20, 2000);
    item.txc_age = $urandom_range(5, 15);
    return item;
  endfunction

  function automatic logic [511:0] session_rec(seen_t seen, bit phase);
    logic [STX_W-1:0] stx = seen.stx;
    bit order = (stx[STX_KIND_LSB+:2] == KIND_ORDER);
    return sess_rec(phase, int'(stx[STX_KIND_LSB+:2]), stx[STX_ABORT], int'(stx[STX_STRAT_LSB+:4]),
                    int'(stx[STX_LEN_LSB+:16]), stx[STX_SEQ_LSB+:32], stx[STX_CLORD_LSB+:32],
                    int'(stx[STX_SESSION_LSB+:4]), stx[STX_STARTED] ? ns_at(seen.txc) : 64'd0,
                    order ? ns_at(seen.sof) : 64'd0,
                    stx[STX_PRICE_LSB+:32], stx[STX_QTY_LSB+:32]);
  endfunction

  // The testbench grants frames of session k while sess_hold_o is low, one
  // at a time on the port, with the record up to 30 cycles after the grant
  // and the port free again up to three cycles before that record.
  task automatic session_test();
    int k = $urandom_range(UT_SESSIONS - 1);
    int r = UT_STRATS + k;
    int o = k / SESS_PER_PORT;
    int other = (k + SESS_PER_PORT) % UT_SESSIONS;
    int strat = $urandom_range(UT_STRATS - 1);
    int run = 4000;
    int granted = 0;
    int checked = 0;
    int orders = 0;
    int first_seen = stx_seen.size();
    int start;
    bit hold_seen = 0;
    bit free_seen = 0;
    longint port_free = 0;
    longint stop_cycle;
    logic [15:0] tail;
    ring_tail_write(strat, ring_head_model[strat]);
    ring_status_write(strat, 32'h0);
    ring_setup(r, 3);
    start = ring_head_model[r];
    tail = 16'(start);
    stop_cycle = longint'(cycle) + run;
    fork
      // scheduler of session k's port
      while (longint'(cycle) < stop_cycle) begin
        @(posedge clk);
        if (sess_hold_o[k]) hold_seen = 1;
        else free_seen = 1;
        if (!sess_hold_o[k] && longint'(cycle) >= port_free) begin
          int delay = $urandom_range(2, 30);
          int kind = $urandom_range(2);
          src_t item = session_item(k, kind, strat, longint'(cycle) + delay);
          send_frame(k, item);
          if (kind == KIND_ORDER) orders++;
          port_free = longint'(cycle) + ((delay > 5) ? delay - $urandom_range(0, 3) : 2);
          granted++;
        end
      end
      // records of a session with no ring, on another port when there is one
      for (int i = 0; i < 20; i++) begin
        int other_port = other / SESS_PER_PORT;
        src_t item;
        repeat ($urandom_range(60, 150)) @(posedge clk);
        if (other_port == o) continue;
        item = session_item(other, KIND_HOST, strat, 0);
        send_frame(other, item);
      end
      // host reading the ring now and then
      while (longint'(cycle) < stop_cycle + 200) begin
        logic [15:0] head;
        repeat ($urandom_range(100, 300)) @(posedge clk);
        ring_head_read(r, head);
        expect_eq("session ring within its size", (16'(head - tail) <= 16'd8), 1'b1);
        while (tail != head) begin
          int index = int'(tail);
          seen_t seen;
          while (first_seen < stx_seen.size() &&
                 int'(stx_seen[first_seen].stx[STX_SESSION_LSB+:4]) != k) first_seen++;
          seen = stx_seen[first_seen];
          first_seen++;
          expect_record($sformatf("session record %0d", checked), ring_record(r, index),
                        session_rec(seen, ring_phase(r, index)));
          tail++;
          checked++;
        end
        ring_tail_write(r, tail);
      end
    join
    wait_quiet();
    ring_head_model[r] = 16'(start + checked);
    expect_eq("every granted frame has its record", checked, granted);
    expect_eq("session was held", hold_seen, 1'b1);
    expect_eq("session was released", free_seen, 1'b1);
    read_check(0, sess_reg(k, UT_SE_RING_HEAD));
    read_check(0, sess_reg(k, UT_SE_RING_STATUS));
    count_value[key(strat + 1, UT_REG_S_RING_DROP)] += orders;
    read_check(strat + 1, UT_REG_S_ORDERS);
    read_check(strat + 1, UT_REG_S_ABORTED);
    read_check(strat + 1, UT_REG_S_RING_DROP);
    ring_status_write(r, 32'h0);
  endtask

  // ==========================================================================
  // Exact session hold
  // ==========================================================================
  // The monitor rebuilds the hold of each watched session from the grants it
  // has seen and the tail writes as the host sees them answered. The hold
  // must equal it in every cycle, so a ring takes exactly as many records as
  // its size and a tail write that frees space releases it in the cycle of
  // its write response.
  bit hold_watch[UT_SESSIONS];
  int hold_used[UT_SESSIONS];
  int hold_peak[UT_SESSIONS];
  int hold_cycles[UT_SESSIONS];
  int hold_releases[UT_SESSIONS];
  bit bvalid_seen = 0;
  int hold_next_seen[UT_SESSIONS];
  logic [15:0] hold_tail[UT_SESSIONS];
  int hold_checked[UT_SESSIONS];
  logic [15:0] hold_tail_seen[UT_SESSIONS];

  initial begin
    for (int k = 0; k < UT_SESSIONS; k++) begin
      hold_watch[k] = 0;
      hold_used[k] = 0;
      hold_peak[k] = 0;
      hold_cycles[k] = 0;
      hold_releases[k] = 0;
    end
  end

  always @(posedge clk) begin
    bit tail_answered;
    tail_answered = rst_n && s_axil_bvalid && !bvalid_seen;
    for (int k = 0; k < UT_SESSIONS; k++) begin
      if (hold_watch[k]) begin
        int r;
        bit want;
        r = UT_STRATS + k;
        if (tail_answered && write_current.window == 0 &&
            write_current.offset == sess_reg(k, UT_SE_RING_TAIL)) begin
          int freed;
          freed = int'(16'(write_current.data[15:0] - hold_tail_seen[k]));
          if (hold_used[k] >= ring_room(r) && freed > 0) hold_releases[k]++;
          hold_used[k] -= freed;
          hold_tail_seen[k] = write_current.data[15:0];
        end
        want = (hold_used[k] >= ring_room(r));
        expect_eq($sformatf("session %0d hold with %0d of %0d records", k, hold_used[k], ring_room(r)),
                  sess_hold_o[k], want);
        if (sess_hold_o[k]) hold_cycles[k]++;
        hold_used[k] += sess_grant_i[k];
        expect_eq($sformatf("session %0d ring over its size", k), hold_used[k] <= ring_room(r), 1'b1);
        if (hold_used[k] > hold_peak[k]) hold_peak[k] = hold_used[k];
      end
    end
    bvalid_seen = rst_n && s_axil_bvalid;
  end

  // check the records of session k from index tail up to head, in grant order
  task automatic session_records(int k, logic [15:0] head);
    int r = UT_STRATS + k;
    while (hold_tail[k] != head) begin
      seen_t seen;
      int n = hold_next_seen[k];
      while (n < stx_seen.size() && int'(stx_seen[n].stx[STX_SESSION_LSB+:4]) != k) n++;
      if (n >= stx_seen.size()) $fatal(1, "tb_host: session %0d record %0d was never sent", k, hold_tail[k]);
      seen = stx_seen[n];
      hold_next_seen[k] = n + 1;
      expect_record($sformatf("session %0d record %0d", k, hold_tail[k]), ring_record(r, int'(hold_tail[k])),
                    session_rec(seen, ring_phase(r, int'(hold_tail[k]))));
      hold_tail[k]++;
      hold_checked[k]++;
    end
  endtask

  // Session k runs on a ring of 2^log2 records that the host drains at
  // random, beside a session of the same port and one of another port on
  // large rings. Grants follow the scheduler's rule of one decision in two
  // cycles per port and at most two frames without their record, and the
  // records of a port are a short frame time (16 cycles) apart.
  task automatic session_hold_test(int k, int log2, int run);
    int o = k / SESS_PER_PORT;
    int mate = (SESS_PER_PORT > 1) ? o * SESS_PER_PORT + (k % SESS_PER_PORT + 1) % SESS_PER_PORT : k;
    int far = (k + SESS_PER_PORT) % UT_SESSIONS;
    int watched[$];
    int granted[UT_SESSIONS];
    longint port_next[OP];
    longint port_end[OP];
    longint stop_cycle;
    int strat = $urandom_range(UT_STRATS - 1);
    int orders = 0;
    ring_tail_write(strat, ring_head_model[strat]);
    ring_status_write(strat, 32'h0);
    watched.push_back(k);
    if (mate != k) watched.push_back(mate);
    if (far != k && far != mate) watched.push_back(far);
    set_stalls(0, 0, 0);
    foreach (watched[i]) begin
      int w = watched[i];
      ring_setup(UT_STRATS + w, (w == k) ? log2 : 10);
      granted[w] = 0;
      hold_checked[w] = 0;
      hold_next_seen[w] = stx_seen.size();
      hold_tail[w] = ring_head_model[UT_STRATS + w];
      hold_tail_seen[w] = hold_tail[w];
      hold_used[w] = 0;
      hold_peak[w] = 0;
      hold_cycles[w] = 0;
      hold_releases[w] = 0;
    end
    foreach (port_next[p]) port_next[p] = 0;
    foreach (port_end[p]) port_end[p] = 0;
    @(posedge clk);
    foreach (watched[i]) hold_watch[watched[i]] = 1;
    stop_cycle = longint'(cycle) + run;
    fork
      // scheduler of the watched sessions' ports
      while (longint'(cycle) < stop_cycle) begin
        @(posedge clk);
        watched.shuffle();
        foreach (watched[i]) begin
          int w = watched[i];
          int p = w / SESS_PER_PORT;
          if (!sess_hold_o[w] && longint'(cycle) >= port_next[p] && stx_q[p].size() < 2 &&
              $urandom_range(3) != 0) begin
            longint due = longint'(cycle) + $urandom_range(3, 30);
            int kind = $urandom_range(2);
            if (due < port_end[p] + 16) due = port_end[p] + 16;
            send_frame(w, session_item(w, kind, strat, due));
            if (kind == KIND_ORDER) orders++;
            port_next[p] = longint'(cycle) + 2;
            port_end[p] = due;
            granted[w]++;
          end
        end
      end
      // host draining the rings at random
      while (longint'(cycle) < stop_cycle + 400) begin
        repeat ($urandom_range(10, 120)) @(posedge clk);
        foreach (watched[i]) begin
          int w = watched[i];
          logic [15:0] head;
          logic [15:0] upto;
          ring_head_read(UT_STRATS + w, head);
          upto = hold_tail[w] + 16'($urandom_range(0, int'(16'(head - hold_tail[w]))));
          if (longint'(cycle) >= stop_cycle) upto = head;
          session_records(w, upto);
          write_ok(0, sess_reg(w, UT_SE_RING_TAIL), {16'd0, hold_tail[w]});
        end
      end
    join
    wait_quiet();
    repeat (4) @(posedge clk);
    foreach (watched[i]) hold_watch[watched[i]] = 0;
    foreach (watched[i]) begin
      int w = watched[i];
      logic [15:0] head;
      ring_head_read(UT_STRATS + w, head);
      session_records(w, head);
      write_ok(0, sess_reg(w, UT_SE_RING_TAIL), {16'd0, hold_tail[w]});
      ring_head_model[UT_STRATS + w] = head;
      expect_eq($sformatf("session %0d records written", w), hold_checked[w], granted[w]);
      if (w != k) expect_eq($sformatf("session %0d beside a held one never waited", w), hold_cycles[w], 0);
      ring_status_write(UT_STRATS + w, 32'h0);
    end
    // the strategy's ring is off, so its sent and aborted records are dropped
    count_value[key(strat + 1, UT_REG_S_RING_DROP)] += orders;
    read_check(strat + 1, UT_REG_S_RING_DROP);
    read_check(strat + 1, UT_REG_S_ORDERS);
    $display("tb_host: session %0d ring of %0d: %0d frames, peak %0d records, held %0d cycles, %0d releases",
             k, 1 << log2, granted[k], hold_peak[k], hold_cycles[k], hold_releases[k]);
    if (log2 <= 3) begin
      expect_eq("small ring filled to its size", hold_peak[k], ring_room(UT_STRATS + k));
      expect_eq("small ring held and released", hold_releases[k] > 0, 1'b1);
    end
    set_stalls(30, 30, 30);
  endtask

  // strategy record of every sent and aborted order
  task automatic order_record_test();
    int k = $urandom_range(UT_SESSIONS - 1);
    int o = k / SESS_PER_PORT;
    int s = $urandom_range(UT_STRATS - 1);
    int start;
    ring_setup(s, 5);
    start = ring_head_model[s];
    for (int i = 0; i < 6; i++) begin
      send_frame(k, session_item(k, KIND_ORDER, s, longint'(cycle) + 25 * i));
    end
    wait_quiet();
    for (int i = 0; i < 6; i++) begin
      seen_t seen = stx_seen[stx_seen.size()-6+i];
      logic [STX_W-1:0] stx = seen.stx;
      expect_record($sformatf("order record %0d", i), ring_record(s, start + i),
                    strat_rec(ring_phase(s, start + i), stx[STX_ABORT] ? EV_ABORT : EV_SENT, 0, s, 0,
                              stx[STX_MSEQ_LSB+:32], 0, k, 0, 0, ns_at(seen.sof), ns_at(seen.txc), stx[STX_PRICE_LSB+:32],
                              stx[STX_QTY_LSB+:32], stx[STX_CLORD_LSB+:32], stx[STX_SEQ_LSB+:32]));
    end
    ring_head_model[s] += 6;
    read_check(s + 1, UT_REG_S_RING_HEAD);
    read_check(s + 1, UT_REG_S_ORDERS);
    read_check(s + 1, UT_REG_S_ABORTED);
    ring_tail_write(s, ring_head_model[s]);
    ring_status_write(s, 32'h0);
  endtask

  // reset with bursts and staged records in flight, then a record in the
  // first cycles after it
  task automatic event_reset_test();
    int s = $urandom_range(UT_STRATS - 1);
    int k = $urandom_range(UT_SESSIONS - 1);
    ring_setup(s, 4);
    ring_setup(UT_STRATS + k, 4);
    for (int i = 0; i < 20; i++) begin
      lf_q[i % OP].push_back(late_fail_item(s, 0, longint'(cycle) + 2 + 3 * i));
      if (i % 4 == 0) send_frame(k, session_item(k, KIND_HOST, s, longint'(cycle) + 2 + 3 * i));
    end
    repeat (25) @(posedge clk);
    expect_eq("bursts in flight at reset", (aw_pend.size() + b_pend.size() > 0) || m_axi_awvalid || m_axi_wvalid, 1'b1);
    #0.5 rst_n = 1'b0;
    for (int o = 0; o < OP; o++) begin
      lf_q[o].delete();
      stx_q[o].delete();
    end
    repeat (2) @(posedge clk);
    expect_eq("no burst in reset", m_axi_awvalid || m_axi_wvalid || m_axi_bready, 1'b0);
    expect_eq("no hold in reset", sess_hold_o, '0);
    reset_with_access();
    time_linear = 0;
    repeat (2) @(posedge clk);
    check_all_reads();
    check_outputs();
    use_linear_time(time_incr_tb);
    ring_setup(s, 4);
    lf_q[0].push_back(late_fail_item(s, 0, 0));
    wait_head(s, 1);
    ring_head_model[s] = 1;
    expect_record("first record after reset", ring_record(s, 0), late_fail_rec(lf_seen[$], 1'b1));
    read_check(s + 1, UT_REG_S_LATE_FAIL);
    ring_status_write(s, 32'h0);
    time_linear = 0;
    repeat (2) @(posedge clk);
  endtask

  // feed status, clear requests and the feed counters
  // Fields that only the header's extractors and masks name
  task automatic header_field_test();
    logic [31:0] value;
    read_value(0, UT_REG_BUILD, value);
    expect_eq("BUILD feeds", UT_BUILD_FEEDS(value), UT_FEEDS);
    expect_eq("BUILD order ports", UT_BUILD_ORDER_PORTS(value), UT_ORDER_PORTS);
    expect_eq("BUILD strategies", UT_BUILD_STRATS(value), UT_STRATS);
    expect_eq("BUILD sessions", UT_BUILD_SESSIONS(value), UT_SESSIONS);
    expect_eq("BUILD spread", UT_BUILD_SPREAD(value), UT_SPREAD);
    read_value(0, UT_REG_ID, value);
    expect_eq("ID", value, ut_regs::UT_ID_VALUE);
    expect_eq("nominal increment", UT_TR_INCR_NOMINAL, nominal_incr());
    for (int f = 0; f < UT_FEEDS; f++) begin
      read_value(0, feed_reg(f, UT_FR_STATUS), value);
      expect_eq("feed stale", (value & UT_FS_STALE) != 0, feed_stale_i[f]);
      expect_eq("feed generation", UT_FS_GEN(value), feed_gen_i[f*GEN_W+:GEN_W]);
      expect_eq("feed dead lines", UT_FS_DEAD(value), feed_dead_i[f*2+:2]);
    end
  endtask

  task automatic feed_status_test();
    int clear_pulses[UT_FEEDS];
    for (int f = 0; f < UT_FEEDS; f++) begin
      feed_stale_i[f] <= 1'($urandom);
      feed_gen_i[f*GEN_W+:GEN_W] <= GEN_W'($urandom);
      feed_dead_i[f*2+:2] <= 2'($urandom);
    end
    @(posedge clk);
    for (int f = 0; f < UT_FEEDS; f++) read_check(0, feed_reg(f, UT_FR_STATUS));
    header_field_test();
    for (int f = 0; f < UT_FEEDS; f++) begin
      logic [31:0] value = $urandom;
      int pulses = 0;
      logic [31:0] seen;
      fork
        write_ok(0, feed_reg(f, UT_FR_CLEAR), value, 4'b0011);
        while (pulses == 0) begin
          @(posedge clk);
          for (int g = 0; g < UT_FEEDS; g++) begin
            if (feed_clear_valid_o[g]) begin
              expect_eq("clear goes to its feed", g, f);
              pulses++;
              seen = feed_clear_o;
            end
          end
        end
      join
      repeat (2) @(posedge clk);
      expect_eq("one clear pulse", pulses, 1);
      expect_eq("clear data", seen, value & 32'h0000_FFFF);
      read_check(0, feed_reg(f, UT_FR_CLEAR));
    end
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Valid is already high during reset; every ready must stay low, and the
  // first edge with rst_n high must take the write and the read.
  task automatic reset_with_access();
    logic [1:0] resp;
    logic [31:0] data;
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= address(0, UT_REG_PORT_RESET);
    s_axil_awuser  <= user(0, 1);
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= 32'h0000_0001;
    s_axil_wstrb   <= 4'hF;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= address(0, UT_REG_ID);
    s_axil_aruser  <= user(0, 1);
    s_axil_bready  <= 1'b1;
    s_axil_rready  <= 1'b1;
    repeat (4) begin
      @(posedge clk);
      expect_eq("awready in reset", s_axil_awready, 1'b0);
      expect_eq("wready in reset", s_axil_wready, 1'b0);
      expect_eq("arready in reset", s_axil_arready, 1'b0);
      expect_eq("bvalid in reset", s_axil_bvalid, 1'b0);
      expect_eq("rvalid in reset", s_axil_rvalid, 1'b0);
      expect_eq("cfg_req in reset", cfg_req_o, 1'b0);
    end
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    @(posedge clk);
    expect_eq("awready first cycle", s_axil_awready, 1'b1);
    expect_eq("wready first cycle", s_axil_wready, 1'b1);
    expect_eq("arready first cycle", s_axil_arready, 1'b1);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    fork
      begin
        do @(posedge clk); while (!s_axil_bvalid);
        expect_eq("first-cycle bresp", s_axil_bresp, OKAY);
      end
      begin
        do @(posedge clk); while (!s_axil_rvalid);
        expect_eq("first-cycle rresp", s_axil_rresp, OKAY);
        expect_eq("first-cycle rdata", s_axil_rdata, ut_regs::UT_ID_VALUE);
      end
    join
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    @(posedge clk);
    rw_value[key(0, UT_REG_PORT_RESET)] = 1;
    expect_eq("port_soft_rst_o after first write", port_soft_rst_o, 1);
  endtask

  // ==========================================================================
  // Register checks
  // ==========================================================================
  int all_offsets[$];

  // every mapped offset of one window, plus holes that must read 0
  function automatic void window_offsets(int window);
    all_offsets.delete();
    for (int i = 0; i < 10; i++) all_offsets.push_back(UT_REG_DATA(i));
    all_offsets.push_back(UT_REG_DATA(UT_DATA_WORDS));
    all_offsets.push_back(UT_REG_INDEX);
    all_offsets.push_back(UT_REG_CMD);
    all_offsets.push_back(UT_REG_CMD_STATUS);
    all_offsets.push_back(UT_REG_CMD_STATUS + 4);
    all_offsets.push_back(16'hFFFC);
    if (window == 0) begin
      for (int o = 0; o < 16'h14; o += 4) all_offsets.push_back(o);
      for (int p = 0; p < UT_PORTS + 1; p++) begin
        for (int r = 0; r < UT_PORT_STRIDE; r += 4) all_offsets.push_back(port_reg(p, r));
      end
      for (int f = 0; f < UT_FEEDS + 1; f++) begin
        for (int r = 0; r < UT_FEED_STRIDE; r += 4) all_offsets.push_back(feed_reg(f, r));
      end
      for (int s = 0; s < UT_STRATS + 1; s++) begin
        for (int r = 0; r < UT_STRAT_STRIDE; r += 4) all_offsets.push_back(strat_reg(s, r));
      end
      for (int r = 0; r < 16'h20; r += 4) begin
        if (r != UT_TR_NOW_LO) all_offsets.push_back(time_reg(r));
      end
      for (int k = 0; k < UT_SESSIONS + 1; k++) begin
        for (int r = 0; r < UT_SESS_STRIDE; r += 4) all_offsets.push_back(sess_reg(k, r));
      end
    end else begin
      for (int o = 0; o < 16'h40; o += 4) all_offsets.push_back(o);
      for (int o = 16'h200; o < 16'h280; o += 4) all_offsets.push_back(o);
      all_offsets.push_back(UT_REG_STRAT_BASE + 16'h10);
    end
  endfunction

  // Every counter input is high in every cycle while counter reads follow
  // each other as fast as the bench issues them, so that the pending counts
  // reach their longest time between two flushes.
  task automatic counter_rate_test();
    count_every_cycle = 1;
    repeat (400) begin
      void'(queue_read(0, port_reg($urandom_range(UT_PORTS - 1), UT_PR_RX_FRAMES), owner(0), ACT_OKAY));
    end
    wait (read_done == read_queued);
    count_every_cycle = 0;
    repeat (3) @(posedge clk);
    check_all_reads();
  endtask

  // ==========================================================================
  // Overlapping reads
  // ==========================================================================
  // Reads are issued back to back here: each address is presented as soon as
  // the previous one is taken, so it waits while the response before it is
  // pending. A response is taken in its first cycle or after RREADY has been
  // held low for up to six cycles.
  typedef struct {
    int window;
    int offset;
    longint start;
    longint finish;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] data;
    logic [1:0] resp;
  } overlap_read_t;

  overlap_read_t overlap_reads[$];
  int overlap_first_cycle = 0;
  int overlap_held = 0;

  // Counter bounds are the model's counts when the address is presented and
  // when the response is taken; other registers leave them unused. Each side
  // drives its signals once a cycle at most, so that no two non-blocking
  // assignments of one cycle compete.
  function automatic int overlap_hold();
    return ($urandom_range(2) == 0) ? 0 : $urandom_range(1, 6);
  endfunction

  task automatic overlap_reads_run(int windows[$], int offsets[$], bit counters);
    int count = offsets.size();
    overlap_read_t started[$];
    overlap_reads.delete();
    fork
      begin : address_side
        for (int i = 0; i < count; i++) begin
          overlap_read_t r;
          r.window = windows[i];
          r.offset = offsets[i];
          r.start  = cycle;
          if (counters) r.low = count_value[key(r.window, r.offset)];
          started.push_back(r);
          s_axil_arvalid <= 1'b1;
          s_axil_araddr  <= address(r.window, r.offset);
          s_axil_aruser  <= owner(r.window);
          do @(posedge clk); while (!s_axil_arready);
        end
        s_axil_arvalid <= 1'b0;
        s_axil_araddr  <= 'x;
      end
      begin : response_side
        int hold = overlap_hold();
        s_axil_rready <= (hold == 0);
        for (int i = 0; i < count; i++) begin
          overlap_read_t r;
          logic [31:0] first_data;
          do @(posedge clk); while (!s_axil_rvalid);
          if (hold == 0) begin
            overlap_first_cycle++;
          end else begin
            first_data = s_axil_rdata;
            repeat (hold - 1) @(posedge clk);
            s_axil_rready <= 1'b1;
            @(posedge clk);
            expect_eq("rvalid held while rready is low", s_axil_rvalid, 1'b1);
            expect_eq("rdata held while rready is low", s_axil_rdata, first_data);
            overlap_held++;
          end
          wait (started.size() > 0);
          r = started.pop_front();
          r.finish = cycle;
          r.data = s_axil_rdata;
          r.resp = s_axil_rresp;
          if (counters) r.high = count_value[key(r.window, r.offset)];
          overlap_reads.push_back(r);
          hold = overlap_hold();
          s_axil_rready <= (i + 1 < count) && (hold == 0);
        end
      end
    join
  endtask

  // A read of a register that a write changes while the read is in flight
  // returns the value before or after that write.
  function automatic bit overlap_possible(int k, logic [31:0] first_value, overlap_read_t r,
                                          logic [31:0] data, output bit met);
    write_log_t writes[$];
    bit possible = 0;
    met = 0;
    foreach (write_log[i]) if (write_log[i].key == k) writes.push_back(write_log[i]);
    if ((writes.size() == 0 || writes[0].finish >= r.start) && data == first_value) possible = 1;
    foreach (writes[i]) begin
      bit later_done = (i + 1 < writes.size()) && (writes[i+1].finish < r.start);
      if (writes[i].start <= r.finish && writes[i].finish >= r.start) met = 1;
      if (writes[i].start <= r.finish && !later_done && data == writes[i].value) possible = 1;
    end
    return possible;
  endfunction

  task automatic read_overlap_test();
    int windows[$];
    int offsets[$];
    int keys[3];
    int plain[3] = '{UT_REG_DATA(0), UT_REG_DATA(1), UT_REG_INDEX};
    logic [31:0] first_value[3];
    int window;
    int met_count = 0;

    // plain registers of every window, read back to back
    $display("tb_host: read_overlap_test at cycle %0d", cycle);
    for (int n = 0; n < 240; n++) begin
      int w = $urandom_range(WINDOWS - 1);
      window_offsets(w);
      windows.push_back(w);
      offsets.push_back(all_offsets[$urandom_range(all_offsets.size() - 1)]);
    end
    overlap_reads_run(windows, offsets, 0);
    foreach (overlap_reads[i]) begin
      expect_eq($sformatf("overlap rresp w%0d %h", overlap_reads[i].window, overlap_reads[i].offset),
                overlap_reads[i].resp, OKAY);
      expect_eq($sformatf("overlap rdata w%0d %h", overlap_reads[i].window, overlap_reads[i].offset),
                overlap_reads[i].data, expect_read(overlap_reads[i].window, overlap_reads[i].offset));
    end

    // counters counting in every cycle, read back to back
    windows.delete();
    offsets.delete();
    for (int n = 0; n < 240; n++) begin
      int pick = $urandom_range(2);
      if (pick == 0) begin
        windows.push_back(0);
        offsets.push_back(port_reg($urandom_range(UT_PORTS - 1), UT_PR_RX_FRAMES));
      end else if (pick == 1) begin
        windows.push_back(0);
        offsets.push_back(feed_reg($urandom_range(UT_FEEDS - 1), UT_FR_MSG_COUNT));
      end else begin
        windows.push_back($urandom_range(1, UT_STRATS));
        offsets.push_back(UT_REG_S_EXTRA);
      end
    end
    $display("tb_host: overlapping counter reads at cycle %0d", cycle);
    count_every_cycle = 1;
    overlap_reads_run(windows, offsets, 1);
    count_every_cycle = 0;
    foreach (overlap_reads[i]) begin
      overlap_read_t r = overlap_reads[i];
      expect_eq($sformatf("counter rresp w%0d %h", r.window, r.offset), r.resp, OKAY);
      expect_eq($sformatf("counter w%0d %h %0d within %0d to %0d", r.window, r.offset, r.data,
                          r.low, r.high), (r.data >= r.low) && (r.data <= r.high), 1'b1);
    end
    repeat (3) @(posedge clk);
    check_all_reads();

    // writes and back-to-back reads of one window in the same cycles
    $display("tb_host: overlapping reads and writes at cycle %0d", cycle);
    window = $urandom_range(WINDOWS - 1);
    foreach (plain[i]) begin
      keys[i] = key(window, plain[i]);
      first_value[i] = rw_value[keys[i]];
    end
    write_log.delete();
    windows.delete();
    offsets.delete();
    for (int n = 0; n < 120; n++) begin
      windows.push_back(window);
      offsets.push_back(plain[$urandom_range(2)]);
    end
    for (int n = 0; n < 40; n++) begin
      void'(queue_write(window, plain[$urandom_range(2)], owner(window), $urandom,
                        4'($urandom_range(1, 15)), -1, ACT_OKAY));
    end
    overlap_reads_run(windows, offsets, 0);
    wait (write_done == write_queued);
    foreach (overlap_reads[i]) begin
      overlap_read_t r = overlap_reads[i];
      int index = (r.offset == plain[0]) ? 0 : (r.offset == plain[1]) ? 1 : 2;
      bit met;
      expect_eq($sformatf("mixed rresp w%0d %h", r.window, r.offset), r.resp, OKAY);
      expect_eq($sformatf("mixed rdata w%0d %h %h", r.window, r.offset, r.data),
                overlap_possible(keys[index], first_value[index], r, r.data, met), 1'b1);
      met_count += met;
    end
    expect_eq("reads met writes of their register", met_count > 0, 1'b1);
    window_offsets(window);
    foreach (all_offsets[i]) read_check(window, all_offsets[i]);

    expect_eq("responses taken in their first cycle", overlap_first_cycle > 0, 1'b1);
    expect_eq("responses held by rready", overlap_held > 0, 1'b1);
  endtask

  // One cycle with several ways of one strategy on every feed. EXTRA and
  // LEG_MISS must take the sum of the ways, not one per strategy or cycle.
  task automatic way_count_test();
    int s;
    int other;
    int extra_sum;
    int leg_sum;
    logic [31:0] extra_before, leg_before, other_before;
    logic [31:0] extra_after, leg_after, other_after;
    s = $urandom_range(UT_STRATS - 1);
    other = (s + 1) % UT_STRATS;
    way_extra = '0;
    way_leg_miss = '0;
    extra_sum = 0;
    leg_sum = 0;
    for (int f = 0; f < UT_FEEDS; f++) begin
      way_extra[(f*UT_STRATS+s)*WAY_CNT_W+:WAY_CNT_W] = WAY_CNT_W'(2 + f);
      way_leg_miss[(f*UT_STRATS+s)*WAY_CNT_W+:WAY_CNT_W] = WAY_CNT_W'(UT_WAYS - f);
      extra_sum += 2 + f;
      leg_sum += UT_WAYS - f;
    end
    read_value(s + 1, UT_REG_S_EXTRA, extra_before);
    read_value(s + 1, UT_REG_S_LEG_MISS, leg_before);
    read_value(other + 1, UT_REG_S_EXTRA, other_before);

    @(posedge clk);
    count_ways <= 1'b1;
    @(posedge clk);
    count_ways <= 1'b0;
    repeat (3) @(posedge clk);

    read_value(s + 1, UT_REG_S_EXTRA, extra_after);
    read_value(s + 1, UT_REG_S_LEG_MISS, leg_after);
    read_value(other + 1, UT_REG_S_EXTRA, other_after);
    expect_eq("EXTRA after one cycle of several ways", extra_after - extra_before, extra_sum);
    expect_eq("LEG_MISS after one cycle of several ways", leg_after - leg_before, leg_sum);
    expect_eq("EXTRA of another strategy", other_after - other_before, 0);
    check_all_reads();
  endtask

  task automatic check_all_reads();
    for (int w = 0; w < WINDOWS; w++) begin
      window_offsets(w);
      foreach (all_offsets[i]) read_check(w, all_offsets[i]);
    end
  endtask

  task automatic check_outputs();
    for (int p = 0; p < UT_PORTS; p++) begin
      expect_eq("port_max_len_o", port_max_len_o[p*16+:16], rw_value[key(0, port_reg(p, UT_PR_MAX_LEN))]);
      expect_eq("port_group_o", port_group_o[p*32+:32], rw_value[key(0, port_reg(p, UT_PR_GROUP))]);
      expect_eq("port_udp_o", port_udp_o[p*16+:16], rw_value[key(0, port_reg(p, UT_PR_UDP))] & UT_PR_UDP_PORT_MASK);
      expect_eq("port_match_en_o", port_match_en_o[p], (rw_value[key(0, port_reg(p, UT_PR_UDP))] & UT_PR_UDP_MATCH_EN) != 0);
    end
    expect_eq("port_soft_rst_o", port_soft_rst_o, rw_value[key(0, UT_REG_PORT_RESET)]);
    for (int f = 0; f < UT_FEEDS; f++) begin
      expect_eq("feed_hole_timeout_o", feed_hole_timeout_o[f*32+:32], rw_value[key(0, feed_reg(f, UT_FR_HOLE_TIMEOUT))]);
      expect_eq("feed_age_limit_o", feed_age_limit_o[f*16+:16], rw_value[key(0, feed_reg(f, UT_FR_AGE_LIMIT))]);
    end
    for (int s = 0; s < UT_STRATS; s++) begin
      expect_eq("strat_session_o", strat_session_o[s*SESSION_W+:SESSION_W], rw_value[key(0, strat_reg(s, UT_SR_SESSION))]);
      expect_eq("strat_weight_o", strat_weight_o[s*3+:3], rw_value[key(0, strat_reg(s, UT_SR_WEIGHT))]);
      expect_eq("strat_row_base_o", strat_row_base_o[s*ROW_W+:ROW_W], rw_value[key(0, strat_reg(s, UT_SR_ROW_BASE))]);
      expect_eq("strat_row_count_o", strat_row_count_o[s*(ROW_W+1)+:ROW_W+1], rw_value[key(0, strat_reg(s, UT_SR_ROW_COUNT))]);
      expect_eq("strat_max_qty_o", strat_max_qty_o[s*32+:32], rw_value[key(0, strat_reg(s, UT_SR_MAX_QTY))]);
      expect_eq("strat_max_notional_o", strat_max_notional_o[s*64+:64],
                {rw_value[key(0, strat_reg(s, UT_SR_NOTIONAL_HI))], rw_value[key(0, strat_reg(s, UT_SR_NOTIONAL_LO))]});
      expect_eq("strat_band_o", strat_band_o[s*32+:32], rw_value[key(0, strat_reg(s, UT_SR_BAND))]);
      expect_eq("strat_max_exposure_o", strat_max_exposure_o[s*32+:32], rw_value[key(0, strat_reg(s, UT_SR_MAX_EXPOSURE))]);
      expect_eq("strat_max_position_o", strat_max_position_o[s*32+:32], rw_value[key(0, strat_reg(s, UT_SR_MAX_POSITION))]);
      expect_eq("strat_bucket_rate_o", strat_bucket_rate_o[s*32+:32], rw_value[key(0, strat_reg(s, UT_SR_BUCKET_RATE))]);
      expect_eq("strat_bucket_depth_o", strat_bucket_depth_o[s*16+:16], rw_value[key(0, strat_reg(s, UT_SR_BUCKET_DEPTH))]);
      expect_eq("strat_kill_o", strat_kill_o[s], rw_value[key(0, strat_reg(s, UT_SR_KILL))][0]);
      expect_eq("strat_ttl_o", strat_ttl_o[s*16+:16], rw_value[key(0, strat_reg(s, UT_SR_TTL))]);
      expect_eq("strat_share_rate_o", strat_share_rate_o[s*32+:32], rw_value[key(0, strat_reg(s, UT_SR_SHARE_RATE))]);
      expect_eq("strat_share_depth_o", strat_share_depth_o[s*16+:16], rw_value[key(0, strat_reg(s, UT_SR_SHARE_DEPTH))]);
    end
    for (int k = 0; k < UT_SESSIONS; k++) begin
      int r = UT_STRATS + k;
      logic [15:0] used = ring_head_model[r] - 16'(rw_value[ring_key(r, 4)]);
      bit hold = ring_enable_model[r] && (ring_error_model[r] || (int'(used) >= ring_room(r)));
      expect_eq("sess_rate_o", sess_rate_o[k*32+:32], rw_value[key(0, sess_reg(k, UT_SE_RATE))]);
      expect_eq("sess_depth_o", sess_depth_o[k*16+:16], rw_value[key(0, sess_reg(k, UT_SE_DEPTH))]);
      expect_eq($sformatf("sess_hold_o %0d at rest", k), sess_hold_o[k], hold);
    end
    expect_eq("bank_req_o", bank_req_o, bank_model);
    expect_eq("time_incr_o", time_incr_o, rw_value[key(0, time_reg(UT_TR_INCR))]);
  endtask

  // every writable register with full words, then with random strobes
  task automatic write_all_rw();
    int keys[$];
    foreach (rw_value[k]) keys.push_back(k);
    for (int pass = 0; pass < 2; pass++) begin
      keys.shuffle();
      foreach (keys[i]) begin
        int window = keys[i] >> 16;
        int offset = keys[i] & 16'hFFFF;
        logic [3:0] strb = (pass == 0) ? 4'hF : 4'($urandom);
        write_ok(window, offset, $urandom, strb);
        read_check(window, offset);
      end
    end
  endtask

  // read-only and absent registers take the write and keep their value
  task automatic write_read_only();
    int offsets[$] = '{UT_REG_ID, UT_REG_BUILD, UT_REG_FW_COUNT, 16'h0010, 16'h2400, 16'hFFFC};
    for (int p = 0; p < UT_PORTS; p++) begin
      offsets.push_back(port_reg(p, UT_PR_RX_FRAMES));
      offsets.push_back(port_reg(p, UT_PR_TX_FRAMES));
    end
    for (int f = 0; f < UT_FEEDS; f++) begin
      offsets.push_back(feed_reg(f, UT_FR_STATUS));
      offsets.push_back(feed_reg(f, UT_FR_CLEAR));
      offsets.push_back(feed_reg(f, UT_FR_MSG_COUNT));
      offsets.push_back(feed_reg(f, UT_FR_GAP_FIRST));
    end
    for (int k = 0; k < UT_SESSIONS; k++) offsets.push_back(sess_reg(k, UT_SE_RING_HEAD));
    offsets.push_back(time_reg(UT_TR_NOW_HI));
    offsets.push_back(time_reg(UT_TR_CYCLE));
    offsets.push_back(UT_REG_CMD_STATUS);
    foreach (offsets[i]) begin
      write_ok(0, offsets[i], 32'hA5A5_5A5A);
      read_check(0, offsets[i]);
    end
    for (int s = 0; s < UT_STRATS; s++) begin
      write_ok(s + 1, UT_REG_S_ORDERS, 32'hFFFF_FFFF);
      write_ok(s + 1, UT_REG_S_RING_HEAD, 32'hFFFF_FFFF);
      write_ok(s + 1, UT_REG_S_REASON($urandom_range(1, 10)), 32'hFFFF_FFFF);
      read_check(s + 1, UT_REG_S_RING_HEAD);
      write_ok(s + 1, UT_REG_S_STATUS, 32'hFFFF_FFFF);
      write_ok(s + 1, UT_REG_CMD_STATUS, 32'hFFFF_FFFF);
      read_check(s + 1, UT_REG_S_ORDERS);
      read_check(s + 1, UT_REG_S_STATUS);
    end
  endtask

  // ==========================================================================
  // Firewall checks
  // ==========================================================================
  task automatic firewall_test();
    int log_size = request_log.size();
    // global window without the admin bit
    for (int id = 0; id < 16; id++) begin
      refused_write(0, port_reg(0, UT_PR_GROUP), user(id, 0));
      refused_write(0, UT_REG_PORT_RESET, user(id, 0));
      refused_write(0, UT_REG_CMD, user(id, 0));
      refused_read(0, UT_REG_ID, user(id, 0));
      refused_read(0, strat_reg(id % UT_STRATS, UT_SR_MAX_QTY), user(id, 0));
      refused_read(0, sess_reg(id % UT_SESSIONS, UT_SE_RING_HEAD), user(id, 0));
      refused_write(0, sess_reg(id % UT_SESSIONS, UT_SE_RING_STATUS), user(id, 0));
      refused_write(0, feed_reg(0, UT_FR_CLEAR), user(id, 0));
    end
    // strategy windows with every wrong ID, admin bit or not
    for (int w = 1; w < WINDOWS; w++) begin
      for (int id = 0; id < 16; id++) begin
        if (id == w - 1) continue;
        refused_write(w, UT_REG_DATA0, user(id, id[0]));
        refused_write(w, UT_REG_S_SWITCH, user(id, 1));
        refused_read(w, UT_REG_DATA0, user(id, !id[0]));
        refused_read(w, UT_REG_S_ORDERS, user(id, 1));
        refused_read(w, UT_REG_S_RING_LO, user(id, id[1]));
        refused_read(w, UT_REG_S_RING_DROP, user(id, 1));
        refused_read(w, UT_REG_S_REASON(1 + id % 10), user(id, 0));
        refused_write(w, UT_REG_S_RING_STATUS, user(id, 1));
        refused_write(w, UT_REG_S_RING_TAIL, user(id, 0));
      end
      refused_write(w, UT_REG_CMD, user((w % 16), 1));
    end
    // windows that do not exist
    for (int w = WINDOWS; w < (1 << (UT_AXIL_ADDR_W - UT_WINDOW_SHIFT)); w++) begin
      refused_write(w, UT_REG_DATA0, user(w - 1, 1));
      refused_read(w, UT_REG_DATA0, user(w - 1, 1));
      refused_read(w, UT_REG_S_STATUS, user($urandom_range(15), 0));
    end
    repeat (4) @(posedge clk);
    expect_eq("no command from refused writes", request_log.size(), log_size);
    check_all_reads();
    check_outputs();
  endtask

  // a read and a write refused in the same cycle count twice
  task automatic firewall_same_cycle();
    logic [1:0] wresp, rresp;
    logic [31:0] data;
    fork
      axi_write(0, UT_REG_PORT_RESET, user(3, 0), 32'hF, 4'hF, wresp, 0);
      axi_read(0, UT_REG_ID, user(3, 0), data, rresp);
    join
    expect_eq("same-cycle refused bresp", wresp, SLVERR);
    expect_eq("same-cycle refused rresp", rresp, SLVERR);
    fw_count_model += 2;
    read_check(0, UT_REG_FW_COUNT);
  endtask

  // The counter saturates. The count is preset near the top to reach it.
  task automatic firewall_saturation();
    @(negedge clk);
    dut.u_regs.host_fw_count_q = 32'hFFFF_FFFD;
    fw_count_model = 32'hFFFF_FFFD;
    repeat (4) refused_read(1, UT_REG_DATA0, user(5, 1));
    read_check(0, UT_REG_FW_COUNT);
    expect_eq("firewall count saturated", fw_count_model, 32'hFFFF_FFFF);
  endtask

  // ==========================================================================
  // Time and feed sequence checks
  // ==========================================================================
  bit time_run = 0;
  bit time_load = 0;
  logic [63:0] time_load_value;

  always @(posedge clk) begin
    if (time_load) time_now_i <= time_load_value;
    else if (time_run) time_now_i <= time_now_i + 64'd1;
  end

  task automatic set_time(logic [63:0] value);
    time_load_value = value;
    time_load = 1;
    @(posedge clk);
    time_load = 0;
  endtask

  task automatic time_test();
    logic [31:0] low, high;
    logic [63:0] start, stop, seen;
    logic [1:0] resp;
    expect_eq("time_incr_o", time_incr_o, rw_value[key(0, time_reg(UT_TR_INCR))]);
    time_stamp_i <= STAMP_W'($urandom);
    @(posedge clk);
    read_check(0, time_reg(UT_TR_CYCLE));

    // latched high half across a carry
    set_time(64'h0000_0007_FFFF_FFF0);
    time_run = 1;
    for (int n = 0; n < 12; n++) begin
      @(posedge clk);
      start = time_now_i;
      read_value(0, time_reg(UT_TR_NOW_LO), low);
      stop = time_now_i;
      seen = 64'hx;
      for (logic [63:0] t = start; t <= stop; t++) begin
        if (t[31:0] == low) seen = t;
      end
      expect_eq("UT_TR_NOW_LO within read", seen !== 64'hx, 1'b1);
      repeat ($urandom_range(5)) @(posedge clk);
      read_value(0, time_reg(UT_TR_NOW_HI), high);
      expect_eq("UT_TR_NOW_HI latched with UT_TR_NOW_LO", {high, low}, seen);
      now_hi_model = high;
    end

    // a refused UT_TR_NOW_LO read latches nothing
    time_run = 0;
    set_time(64'h0000_0123_0000_0000);
    @(posedge clk);
    refused_read(0, time_reg(UT_TR_NOW_LO), user(2, 0));
    read_check(0, time_reg(UT_TR_NOW_HI));
    time_run = 0;

    // adjustment applies once, on the high half
    adjust_pulses = 0;
    write_ok(0, time_reg(UT_TR_ADJUST_LO), 32'h8765_4321);
    repeat (3) @(posedge clk);
    expect_eq("no adjust on low half", adjust_pulses, 0);
    write_ok(0, time_reg(UT_TR_ADJUST_HI), 32'hFFFF_FFF0);
    repeat (3) @(posedge clk);
    expect_eq("one adjust pulse", adjust_pulses, 1);
    expect_eq("adjust value", adjust_seen, 64'hFFFF_FFF0_8765_4321);
    axi_write(0, time_reg(UT_TR_ADJUST_HI), user(1, 0), 32'h1, 4'hF, resp);
    expect_eq("refused adjust", resp, SLVERR);
    fw_count_model++;
    repeat (3) @(posedge clk);
    expect_eq("no adjust from refused write", adjust_pulses, 1);
    write_ok(0, time_reg(UT_TR_INCR), 32'h0310_0000);
    @(posedge clk);
    check_outputs();
  endtask

  task automatic next_seq_test();
    for (int f = 0; f < UT_FEEDS; f++) begin
      feed_next_seq_i[f*SEQ_W+:SEQ_W] <= SEQ_W'($urandom);
    end
    @(posedge clk);
    for (int f = 0; f < UT_FEEDS; f++) begin
      logic [31:0] value = $urandom;
      logic [31:0] current = feed_next_seq_i[f*SEQ_W+:SEQ_W];
      int earlier[UT_FEEDS];
      foreach (earlier[g]) earlier[g] = next_seq_pulses[g];
      read_check(0, feed_reg(f, UT_FR_NEXT_SEQ));
      write_ok(0, feed_reg(f, UT_FR_NEXT_SEQ), value);
      repeat (2) @(posedge clk);
      foreach (earlier[g]) expect_eq("next seq pulses", next_seq_pulses[g], earlier[g] + (g == f));
      expect_eq("next seq value", next_seq_seen, value);
      // bytes left out of a partial write keep the feed's value
      write_ok(0, feed_reg(f, UT_FR_NEXT_SEQ), value, 4'b0101);
      repeat (2) @(posedge clk);
      expect_eq("partial next seq", next_seq_seen, (value & 32'h00FF_00FF) | (current & 32'hFF00_FF00));
      expect_eq("partial next seq pulse", next_seq_pulses[f], earlier[f] + 2);
    end
  endtask

  // ==========================================================================
  // Command checks
  // ==========================================================================
  function automatic logic [31:0] cmd_word(int unit, int table_id, bit write);
    return UT_CMD(unit, table_id, write);
  endfunction

  function automatic bit unit_valid(int unit);
    if (unit >= UT_UNIT_DEC(0) && unit < UT_UNIT_DEC(0) + UT_FEEDS) return 1;
    if (unit >= UT_UNIT_BOOK(0) && unit < UT_UNIT_BOOK(0) + UT_FEEDS) return 1;
    if (unit >= UT_UNIT_TRG(0) && unit < UT_UNIT_TRG(0) + UT_FEEDS) return 1;
    if (unit == UT_UNIT_RISK || unit == UT_UNIT_TIME) return 1;
    return unit >= UT_UNIT_TXB(0) + UT_FEED_PORTS && unit < UT_UNIT_TXB(0) + UT_PORTS;
  endfunction

  // rights of a window, from the rules for strategy windows
  function automatic bit command_allowed(int window, int unit, int table_id, bit write);
    bit trg = unit >= UT_UNIT_TRG(0) && unit < UT_UNIT_TRG(0) + UT_FEEDS;
    if (!unit_valid(unit)) return 0;
    if (window == 0) return 1;
    if (trg && table_id == UT_TBL_TRG_SLOT && write && pending_model(window - 1)) return 0;
    if (trg) return table_id == UT_TBL_TRG_SLOT || table_id == UT_TBL_TRG_ARM;
    if (unit == UT_UNIT_TIME) return table_id == UT_TBL_TIME_HIST;
    return unit == UT_UNIT_RISK && table_id == UT_TBL_RISK_SLOT;
  endfunction

  task automatic wait_done(int window);
    logic [31:0] status;
    do begin
      read_value(window, UT_REG_CMD_STATUS, status);
    end while (status & UT_CS_BUSY);
    status_model[window] = status[2:0];
  endtask

  task automatic stage(int window, logic [CFG_DATA_W-1:0] data, logic [15:0] index);
    for (int i = 0; i < 10; i++) write_ok(window, UT_REG_DATA(i), data[i*32+:32]);
    write_ok(window, UT_REG_INDEX, {16'd0, index});
  endtask

  function automatic logic [CFG_DATA_W-1:0] staged_data(int window);
    logic [CFG_DATA_W-1:0] data;
    for (int i = 0; i < 10; i++) data[i*32+:32] = rw_value[key(window, UT_REG_DATA(i))];
    return data;
  endfunction

  function automatic logic [CFG_DATA_W-1:0] random_data();
    logic [CFG_DATA_W-1:0] data;
    for (int i = 0; i < 10; i++) data[i*32+:32] = $urandom;
    return data;
  endfunction

  // one command from start to finish, checked against the rules and the bus
  task automatic run_command(int window, int unit, int table_id, bit write);
    int log_size = request_log.size();
    bit allowed = command_allowed(window, unit, table_id, write);
    logic [CFG_DATA_W-1:0] data = staged_data(window);
    logic [15:0] index = rw_value[key(window, UT_REG_INDEX)][15:0];
    longint k = fake_key(5'(unit), 4'(table_id), index);
    logic [CFG_DATA_W-1:0] earlier = fake_mem.exists(k) ? fake_mem[k] : fake_pattern(k);
    logic [31:0] status;
    write_ok(window, UT_REG_CMD, cmd_word(unit, table_id, write));
    cmd_model[window] = cmd_word(unit, table_id, write);
    wait_done(window);
    if (!allowed) begin
      expect_eq($sformatf("refused command w%0d u%0d t%0d", window, unit, table_id), status_model[window],
                3'(UT_CS_DONE | UT_CS_ERROR));
      expect_eq("refused command stays off the bus", request_log.size(), log_size);
      return;
    end
    expect_eq("one bus request", request_log.size(), log_size + 1);
    begin
      request_t r = request_log[$];
      expect_eq("cfg write", r.write, write);
      expect_eq("cfg table", r.table_id, table_id);
      expect_eq("cfg unit", r.unit, unit);
      expect_eq("cfg index", r.index, index);
      expect_eq("cfg admin", r.admin, window == 0);
      expect_eq("cfg strat", r.strat, window == 0 ? 0 : window - 1);
      if (write) expect_eq("cfg data", r.data == data, 1'b1);
    end
    expect_eq("command status", status_model[window],
              3'(UT_CS_DONE | ((table_id == FAKE_BAD_TABLE) ? UT_CS_ERROR : 0)));
    if (!write && table_id != FAKE_BAD_TABLE) begin
      for (int i = 0; i < 10; i++) rw_value[key(window, UT_REG_DATA(i))] = earlier[i*32+:32];
    end
    for (int i = 0; i < 10; i++) read_check(window, UT_REG_DATA(i));
    read_check(window, UT_REG_CMD);
  endtask

  task automatic command_test();
    int units[$];
    for (int u = 0; u < 32; u++) units.push_back(u);

    // admin round trip through the fake unit
    stage(0, random_data(), 16'h0123);
    run_command(0, UT_UNIT_TRG(0), UT_TBL_TRG_SLOT, 1);
    stage(0, random_data(), 16'h0123);
    run_command(0, UT_UNIT_TRG(0), UT_TBL_TRG_SLOT, 0);
    run_command(0, UT_UNIT_TXB(0) + UT_FEED_PORTS, FAKE_BAD_TABLE, 0);

    // every unit number from the admin window and from one strategy
    foreach (units[i]) begin
      stage(0, random_data(), 16'($urandom));
      run_command(0, units[i], $urandom_range(2), $urandom_range(1));
    end
    for (int s = 0; s < UT_STRATS; s++) begin
      foreach (units[i]) begin
        if (s != 3 && units[i] % 5 != s % 5) continue;
        for (int t = 0; t < 4; t++) begin
          stage(s + 1, random_data(), 16'($urandom));
          run_command(s + 1, units[i], t, $urandom_range(1));
        end
      end
    end

    // strategy writes and reads its own slot and risk rows
    stage(4, random_data(), 16'h0042);
    run_command(4, UT_UNIT_TRG(0) + UT_FEEDS - 1, UT_TBL_TRG_SLOT, 1);
    run_command(4, UT_UNIT_TRG(0) + UT_FEEDS - 1, UT_TBL_TRG_SLOT, 0);
    run_command(4, UT_UNIT_RISK, UT_TBL_RISK_SLOT, 1);
    run_command(4, UT_UNIT_RISK, UT_TBL_RISK_SLOT, 0);

    // partial write of UT_REG_CMD keeps the other bytes of the last command
    begin
      logic [31:0] last = cmd_model[2];
      logic [31:0] next = cmd_word(UT_UNIT_RISK, UT_TBL_RISK_SLOT, 1);
      write_ok(2, UT_REG_CMD, cmd_word(UT_UNIT_TRG(0), UT_TBL_TRG_ARM, 1));
      cmd_model[2] = cmd_word(UT_UNIT_TRG(0), UT_TBL_TRG_ARM, 1);
      wait_done(2);
      last = cmd_model[2];
      write_ok(2, UT_REG_CMD, next, 4'b0001);
      cmd_model[2] = (last & 32'hFFFF_FF00) | (next & 32'h0000_00FF);
      wait_done(2);
      read_check(2, UT_REG_CMD);
    end
  endtask

  // A command to a busy window is refused, and staging written while busy
  // does not reach the command in flight.
  task automatic busy_test();
    logic [1:0] resp;
    logic [CFG_DATA_W-1:0] data = random_data();
    logic [31:0] status;
    int log_size;
    fake_latency = 40;
    for (int w = 0; w < 3; w++) begin
      int window = (w == 0) ? 0 : (w == 1) ? 1 : UT_STRATS;
      int unit = (window == 0) ? UT_UNIT_BOOK(0) : UT_UNIT_RISK;
      int table_id = (window == 0) ? UT_TBL_BOOK_ENTRY : UT_TBL_RISK_SLOT;
      log_size = request_log.size();
      stage(window, data, 16'h0777);
      write_ok(window, UT_REG_CMD, cmd_word(unit, table_id, 1));
      cmd_model[window] = cmd_word(unit, table_id, 1);
      read_value(window, UT_REG_CMD_STATUS, status);
      expect_eq("busy after start", status, UT_CS_BUSY);
      axi_write(window, UT_REG_CMD, owner(window), cmd_word(UT_UNIT_TRG(0), UT_TBL_TRG_ARM, 0), 4'hF, resp);
      expect_eq("command while busy", resp, SLVERR);
      read_check(window, UT_REG_CMD);
      stage(window, ~data, 16'h0888);
      read_check(window, UT_REG_DATA0);
      wait_done(window);
      expect_eq("busy status done", status_model[window], 3'(UT_CS_DONE));
      expect_eq("one request", request_log.size(), log_size + 1);
      expect_eq("snapshot data", request_log[$].data == data, 1'b1);
      expect_eq("snapshot index", request_log[$].index, 16'h0777);
      expect_eq("snapshot table", request_log[$].table_id, table_id);
    end
    fake_latency = 3;
  endtask

  task automatic switch_test();
    int s = UT_STRATS - 2;
    logic [1:0] resp;
    logic [31:0] status;
    read_check(s + 1, UT_REG_S_STATUS);

    // switch, pending until every feed follows
    write_ok(s + 1, UT_REG_S_SWITCH, 32'h1);
    bank_model[s] = !bank_model[s];
    @(posedge clk);
    expect_eq("bank_req_o toggled", bank_req_o, bank_model);
    read_check(s + 1, UT_REG_S_STATUS);
    stage(s + 1, random_data(), 16'h0010);
    run_command(s + 1, UT_UNIT_TRG(0), UT_TBL_TRG_SLOT, 1);
    expect_eq("slot write refused while pending", (status_model[s + 1] & UT_CS_ERROR) != 0, 1'b1);
    run_command(s + 1, UT_UNIT_TRG(0), UT_TBL_TRG_SLOT, 0);
    run_command(s + 1, UT_UNIT_TRG(0), UT_TBL_TRG_ARM, 1);
    run_command(0, UT_UNIT_TRG(0), UT_TBL_TRG_SLOT, 1);

    // a second switch while pending is ignored
    write_ok(s + 1, UT_REG_S_SWITCH, 32'h1);
    @(posedge clk);
    expect_eq("switch ignored while pending", bank_req_o, bank_model);

    // feeds follow one by one
    for (int f = 0; f < UT_FEEDS; f++) begin
      read_check(s + 1, UT_REG_S_STATUS);
      bank_i[f*UT_STRATS+s] <= bank_model[s];
      @(posedge clk);
    end
    read_check(s + 1, UT_REG_S_STATUS);
    run_command(s + 1, UT_UNIT_TRG(0), UT_TBL_TRG_SLOT, 1);
    expect_eq("slot write after switch", (status_model[s + 1] & UT_CS_ERROR) != 0, 1'b0);

    // a switch written while this window's slot write is in flight is ignored
    fake_latency = 30;
    write_ok(s + 1, UT_REG_CMD, cmd_word(UT_UNIT_TRG(0), UT_TBL_TRG_SLOT, 1));
    cmd_model[s + 1] = cmd_word(UT_UNIT_TRG(0), UT_TBL_TRG_SLOT, 1);
    write_ok(s + 1, UT_REG_S_SWITCH, 32'h1);
    @(posedge clk);
    expect_eq("switch held during slot write", bank_req_o, bank_model);
    wait_done(s + 1);
    fake_latency = 3;

    // a switch bit written without its byte strobe does nothing
    write_ok(s + 1, UT_REG_S_SWITCH, 32'h1, 4'b1110);
    @(posedge clk);
    expect_eq("switch needs byte 0", bank_req_o, bank_model);
    write_ok(s + 1, UT_REG_S_SWITCH, 32'h1);
    bank_model[s] = !bank_model[s];
    for (int f = 0; f < UT_FEEDS; f++) bank_i[f*UT_STRATS+s] <= bank_model[s];
    @(posedge clk);
    read_check(s + 1, UT_REG_S_STATUS);
    expect_eq("bank_req_o back", bank_req_o, bank_model);

    // killed strategy shows in its status
    write_ok(0, strat_reg(s, UT_SR_KILL), 32'h1);
    read_check(s + 1, UT_REG_S_STATUS);
    write_ok(0, strat_reg(s, UT_SR_KILL), 32'h0);
  endtask

  // Every window starts a command while the bus is held by a slow unit. The
  // commands must all complete, in round-robin order from the first.
  task automatic contention_test();
    int first_log = request_log.size();
    int order[$];
    int expected[$];
    int pointer;
    bit waiting[WINDOWS];
    fake_latency = 300;
    for (int w = 0; w < WINDOWS; w++) begin
      stage(w, random_data(), 16'(w));
    end
    // the first command occupies the bus while the others queue
    write_ok(3, UT_REG_CMD, cmd_word(UT_UNIT_RISK, UT_TBL_RISK_SLOT, 1));
    cmd_model[3] = cmd_word(UT_UNIT_RISK, UT_TBL_RISK_SLOT, 1);
    for (int n = 0; n < WINDOWS; n++) begin
      int w = (n * 5 + 1) % WINDOWS;
      if (w == 3) continue;
      write_ok(w, UT_REG_CMD, cmd_word(UT_UNIT_RISK, UT_TBL_RISK_SLOT, 1));
      cmd_model[w] = cmd_word(UT_UNIT_RISK, UT_TBL_RISK_SLOT, 1);
      waiting[w] = 1;
    end
    for (int w = 0; w < WINDOWS; w++) wait_done(w);
    fake_latency = 3;
    // reference round robin: lowest waiting window above the last served
    expected.push_back(3);
    pointer = 4;
    for (int n = 1; n < WINDOWS; n++) begin
      for (int j = 0; j < WINDOWS; j++) begin
        int w = (pointer + j) % WINDOWS;
        if (waiting[w]) begin
          expected.push_back(w);
          waiting[w] = 0;
          pointer = w + 1;
          break;
        end
      end
    end
    expect_eq("contention requests", request_log.size(), first_log + WINDOWS);
    for (int n = 0; n < WINDOWS; n++) begin
      request_t r = request_log[first_log+n];
      int w = r.admin ? 0 : r.strat + 1;
      expect_eq($sformatf("round robin slot %0d", n), w, expected[n]);
      expect_eq("window index", r.index, w);
      expect_eq("window data", r.data == staged_data(w), 1'b1);
    end
  endtask

  // AW and W in every order on one register
  task automatic order_test();
    logic [1:0] resp;
    for (int order = 0; order < 3; order++) begin
      for (int n = 0; n < 4; n++) begin
        logic [31:0] value = $urandom;
        axi_write(0, port_reg(1, UT_PR_GROUP), user(0, 1), value, 4'hF, resp, order);
        expect_eq("ordered bresp", resp, OKAY);
        rw_value[key(0, port_reg(1, UT_PR_GROUP))] = value;
        read_check(0, port_reg(1, UT_PR_GROUP));
      end
    end
  endtask

  // reset in the middle of a command and an AXI write
  task automatic mid_traffic_reset();
    logic [1:0] resp;
    fake_latency = 20;
    stage(0, random_data(), 16'h0055);
    write_ok(0, UT_REG_CMD, cmd_word(UT_UNIT_DEC(0), UT_TBL_DEC_TYPE, 1));
    repeat (6) @(posedge clk);
    fork
      axi_write(0, strat_reg(0, UT_SR_BAND), user(0, 1), 32'h1234_5678, 4'hF, resp, 1);
      begin
        @(posedge clk);
        #0.5 rst_n = 1'b0;
      end
    join_any
    disable fork;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_bready  <= 1'b0;
    repeat (2) @(posedge clk);
    expect_eq("cfg_req cleared by reset", cfg_req_o, 1'b0);
    fake_latency = 3;
    reset_with_access();
  endtask

  // A command that the unit answers with an error is refused, so it ends
  // with DONE and ERROR and leaves DATA0 to DATA9 and INDEX as staged. A
  // staging write made while it runs stays too.
  task automatic unit_refusal_test();
    logic [31:0] status;
    int units[$];
    units.push_back(CFG_UNIT_RISK);
    units.push_back(CFG_UNIT_DEC);
    units.push_back(CFG_UNIT_TXB + UT_FEED_PORTS);
    foreach (units[n]) begin
      for (int write = 0; write < 2; write++) begin
        int log_size = request_log.size();
        stage(0, random_data(), 16'h0123);
        write_ok(0, UT_REG_CMD, cmd_word(units[n], FAKE_BAD_TABLE, write[0]));
        cmd_model[0] = cmd_word(units[n], FAKE_BAD_TABLE, write[0]);
        wait_done(0);
        expect_eq($sformatf("unit %0d error status", units[n]), status_model[0],
                  (3'b1 << CS_DONE) | (3'b1 << CS_ERROR));
        expect_eq("answered on the bus", request_log.size(), log_size + 1);
        for (int i = 0; i < 10; i++) read_check(0, UT_REG_DATA(i));
        read_check(0, UT_REG_INDEX);
        read_check(0, UT_REG_CMD);
      end
    end

    // staging written while the refused read waits on a slow unit
    fake_latency = 40;
    stage(0, random_data(), 16'h0321);
    write_ok(0, UT_REG_CMD, cmd_word(CFG_UNIT_RISK, FAKE_BAD_TABLE, 1'b0));
    cmd_model[0] = cmd_word(CFG_UNIT_RISK, FAKE_BAD_TABLE, 1'b0);
    write_ok(0, UT_REG_DATA(3), 32'h5A5A_0303);
    write_ok(0, UT_REG_DATA(9), 32'hA5A5_0909);
    read_value(0, UT_REG_CMD_STATUS, status);
    expect_eq("refused read still busy", status, 32'h1 << CS_BUSY);
    wait_done(0);
    fake_latency = 3;
    expect_eq("slow refused read status", status_model[0], (3'b1 << CS_DONE) | (3'b1 << CS_ERROR));
    for (int i = 0; i < 10; i++) read_check(0, UT_REG_DATA(i));

    // a good read afterwards still returns its result
    stage(0, random_data(), 16'h0123);
    run_command(0, CFG_UNIT_RISK, TBL_RISK_SLOT, 0);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    $display("tb_host: seed %0d, %0d strategies", seed, UT_STRATS);
    #0.2 rst_n = 1'b0;

    reset_with_access();
    check_all_reads();
    check_outputs();

    write_all_rw();
    check_all_reads();
    check_outputs();
    write_read_only();

    count_enable = 1;
    repeat (300) @(posedge clk);
    count_enable = 0;
    repeat (3) @(posedge clk);
    check_all_reads();
    counter_rate_test();
    read_overlap_test();
    way_count_test();
    feed_status_test();

    firewall_test();
    firewall_same_cycle();
    soft_reset_test();
    time_test();
    next_seq_test();
    order_test();
    command_test();
    unit_refusal_test();
    busy_test();
    switch_test();
    contention_test();
    check_all_reads();
    firewall_saturation();

    use_linear_time(32'h0300_0000);
    $display("tb_host: event tests at cycle %0d", cycle);
    $display("tb_host: kill_test at cycle %0d", cycle);
    kill_test();
    $display("tb_host: ring_wrap_test at cycle %0d", cycle);
    ring_wrap_test();
    $display("tb_host: error_test at cycle %0d", cycle);
    error_test();
    session_ring_cases();
    $display("tb_host: order_record_test at cycle %0d", cycle);
    order_record_test();
    $display("tb_host: isolation_test at cycle %0d", cycle);
    isolation_test();
    $display("tb_host: coalesce_test at cycle %0d", cycle);
    coalesce_test();
    $display("tb_host: feed_event_test at cycle %0d", cycle);
    feed_event_test();
    $display("tb_host: session_test at cycle %0d", cycle);
    session_test();
    set_stalls(0, 0, 0);
    $display("tb_host: coalesce_test at cycle %0d", cycle);
    coalesce_test();
    set_stalls(80, 60, 70);
    $display("tb_host: ring_wrap_test at cycle %0d", cycle);
    ring_wrap_test();
    $display("tb_host: session_test at cycle %0d", cycle);
    session_test();
    set_stalls(30, 30, 30);
    $display("tb_host: session_hold_test at cycle %0d", cycle);
    session_hold_test($urandom_range(UT_SESSIONS - 1), 1, 3000);
    session_hold_test($urandom_range(UT_SESSIONS - 1), 2, 3000);
    session_hold_test($urandom_range(UT_SESSIONS - 1), 10, 3000);
    set_stalls(30, 30, 30);
    $display("tb_host: stamp_fraction_test at cycle %0d", cycle);
    stamp_fraction_test();
    staging_test();
    $display("tb_host: coalesce_saturation_test at cycle %0d", cycle);
    coalesce_saturation_test(1);
    coalesce_saturation_test(2);
    time_linear = 0;
    repeat (2) @(posedge clk);
    check_all_reads();
    check_outputs();

    mid_traffic_reset();
    check_all_reads();
    check_outputs();

    use_linear_time(time_incr_tb);
    $display("tb_host: event_reset_test at cycle %0d", cycle);
    event_reset_test();

    expect_eq("AW/W orders used", (order_seen[0] > 0) && (order_seen[1] > 0) && (order_seen[2] > 0), 1'b1);
    expect_eq("error responses injected", bursts_failed > 0, 1'b1);
    $display("PASS tb_host: %0d checks, %0d commands, %0d cycles", checks, request_log.size(), cycle);
    $finish;
  end

endmodule
