// ============================================================================
// ut_host.v : host registers, event rings and configuration bus
// ============================================================================

module ut_host (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awuser,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_aruser,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    cfg_req_o,
    cfg_o,
    cfg_ack_i,
    cfg_err_i,
    cfg_rdata_i,
    port_soft_rst_o,
    port_max_len_o,
    port_group_o,
    port_udp_o,
    port_match_en_o,
    feed_next_seq_wr_o,
    feed_next_seq_o,
    feed_clear_valid_o,
    feed_clear_o,
    feed_age_limit_o,
    feed_hole_timeout_o,
    strat_session_o,
    strat_weight_o,
    strat_row_base_o,
    strat_row_count_o,
    strat_max_qty_o,
    strat_max_notional_o,
    strat_band_o,
    strat_max_exposure_o,
    strat_max_position_o,
    strat_bucket_rate_o,
    strat_bucket_depth_o,
    strat_kill_o,
    strat_ttl_o,
    strat_share_rate_o,
    strat_share_depth_o,
    sess_rate_o,
    sess_depth_o,
    sess_hold_o,
    bank_req_o,
    time_incr_o,
    time_adjust_valid_o,
    time_adjust_o,
    bank_i,
    feed_next_seq_i,
    time_now_i,
    time_stamp_i,
    rx_frame_i,
    rx_bad_i,
    tx_frame_i,
    feed_msg_i,
    feed_dup_i,
    feed_oor_i,
    feed_stale_i,
    feed_gen_i,
    feed_dead_i,
    feed_gap_i,
    feed_gap_first_i,
    feed_gap_last_i,
    feed_unknown_i,
    feed_trunc_i,
    feed_age_i,
    feed_ev_valid_i,
    feed_ev_i,
    port_rx_drop_i,
    port_tx_refused_i,
    risk_rj_valid_i,
    risk_rj_i,
    sched_rj_valid_i,
    sched_rj_i,
    stx_valid_i,
    stx_i,
    sess_grant_i,
    lf_valid_i,
    lf_i,
    strat_extra_i,
    strat_leg_miss_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // Declared after the includes, so that the counts default to the build's.
  // Counts may be reduced for layout, never raised, because the records and
  // the register map keep the widths of the build.
  parameter STRAT_COUNT = UT_STRATS;
  parameter SESSION_COUNT = UT_SESSIONS;
  parameter FEED_COUNT = UT_FEEDS;
  parameter FEED_PORT_COUNT = UT_FEED_PORTS;
  parameter ORDER_PORT_COUNT = UT_ORDER_PORTS;
  parameter REASON_COUNT = 10;
  parameter BURST_COUNT = 4;

  localparam PORT_COUNT = FEED_PORT_COUNT + ORDER_PORT_COUNT;
  localparam WIN_W = AXIL_ADDR_W - WINDOW_SHIFT;
  localparam WORD_W = WINDOW_SHIFT - 2;
  localparam RINGS = STRAT_COUNT + SESSION_COUNT;
  localparam DROP_W = 5;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire [AXIL_USER_W-1:0] s_axil_awuser;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire [AXIL_USER_W-1:0] s_axil_aruser;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;

  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [3:0] m_axi_awid;
  output wire [63:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [127:0] m_axi_wdata;
  output wire [15:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [3:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;

  output wire cfg_req_o;
  output wire [CFG_W-1:0] cfg_o;
  input wire cfg_ack_i;
  input wire cfg_err_i;
  input wire [CFG_DATA_W-1:0] cfg_rdata_i;

  output wire [PORT_COUNT-1:0] port_soft_rst_o;
  output wire [PORT_COUNT*16-1:0] port_max_len_o;
  output wire [PORT_COUNT*32-1:0] port_group_o;
  output wire [PORT_COUNT*16-1:0] port_udp_o;
  output wire [PORT_COUNT-1:0] port_match_en_o;
  output wire [FEED_COUNT-1:0] feed_next_seq_wr_o;
  output wire [SEQ_W-1:0] feed_next_seq_o;
  output wire [FEED_COUNT-1:0] feed_clear_valid_o;
  output wire [31:0] feed_clear_o;
  output wire [FEED_COUNT*16-1:0] feed_age_limit_o;
  output wire [FEED_COUNT*32-1:0] feed_hole_timeout_o;
  output wire [STRAT_COUNT*SESSION_W-1:0] strat_session_o;
  output wire [STRAT_COUNT*3-1:0] strat_weight_o;
  output wire [STRAT_COUNT*ROW_W-1:0] strat_row_base_o;
  output wire [STRAT_COUNT*(ROW_W+1)-1:0] strat_row_count_o;
  output wire [STRAT_COUNT*32-1:0] strat_max_qty_o;
  output wire [STRAT_COUNT*64-1:0] strat_max_notional_o;
  output wire [STRAT_COUNT*32-1:0] strat_band_o;
  output wire [STRAT_COUNT*32-1:0] strat_max_exposure_o;
  output wire [STRAT_COUNT*32-1:0] strat_max_position_o;
  output wire [STRAT_COUNT*32-1:0] strat_bucket_rate_o;
  output wire [STRAT_COUNT*16-1:0] strat_bucket_depth_o;
  output wire [STRAT_COUNT-1:0] strat_kill_o;
  output wire [STRAT_COUNT*16-1:0] strat_ttl_o;
  output wire [STRAT_COUNT*32-1:0] strat_share_rate_o;
  output wire [STRAT_COUNT*16-1:0] strat_share_depth_o;
  output wire [SESSION_COUNT*32-1:0] sess_rate_o;
  output wire [SESSION_COUNT*16-1:0] sess_depth_o;
  output wire [SESSION_COUNT-1:0] sess_hold_o;
  output wire [STRAT_COUNT-1:0] bank_req_o;
  output wire [31:0] time_incr_o;
  output wire time_adjust_valid_o;
  output wire [63:0] time_adjust_o;

  input wire [FEED_COUNT*STRAT_COUNT-1:0] bank_i;
  input wire [FEED_COUNT*SEQ_W-1:0] feed_next_seq_i;
  input wire [63:0] time_now_i;
  input wire [STAMP_W-1:0] time_stamp_i;

  input wire [PORT_COUNT-1:0] rx_frame_i;
  input wire [PORT_COUNT-1:0] rx_bad_i;
  input wire [PORT_COUNT-1:0] tx_frame_i;
  input wire [FEED_COUNT-1:0] feed_msg_i;
  input wire [FEED_COUNT-1:0] feed_dup_i;
  input wire [FEED_COUNT-1:0] feed_oor_i;
  input wire [FEED_COUNT-1:0] feed_stale_i;
  input wire [FEED_COUNT*GEN_W-1:0] feed_gen_i;
  input wire [FEED_COUNT*2-1:0] feed_dead_i;
  input wire [FEED_COUNT-1:0] feed_gap_i;
  input wire [FEED_COUNT*SEQ_W-1:0] feed_gap_first_i;
  input wire [FEED_COUNT*SEQ_W-1:0] feed_gap_last_i;
  input wire [FEED_COUNT-1:0] feed_unknown_i;
  input wire [FEED_COUNT-1:0] feed_trunc_i;
  input wire [FEED_COUNT-1:0] feed_age_i;
  input wire [FEED_COUNT-1:0] feed_ev_valid_i;
  input wire [FEED_COUNT*EV_W-1:0] feed_ev_i;
  input wire [PORT_COUNT-1:0] port_rx_drop_i;
  input wire [PORT_COUNT-1:0] port_tx_refused_i;
  input wire [STRAT_COUNT*FEED_COUNT-1:0] risk_rj_valid_i;
  input wire [STRAT_COUNT*FEED_COUNT*RJ_W-1:0] risk_rj_i;
  input wire [STRAT_COUNT-1:0] sched_rj_valid_i;
  input wire [STRAT_COUNT*RJ_W-1:0] sched_rj_i;
  input wire [PORT_COUNT-1:0] stx_valid_i;
  input wire [PORT_COUNT*STX_W-1:0] stx_i;
  input wire [SESSION_COUNT-1:0] sess_grant_i;
  input wire [PORT_COUNT-1:0] lf_valid_i;
  input wire [PORT_COUNT*EV_W-1:0] lf_i;
  input wire [FEED_COUNT*STRAT_COUNT*WAY_CNT_W-1:0] strat_extra_i;
  input wire [FEED_COUNT*STRAT_COUNT*WAY_CNT_W-1:0] strat_leg_miss_i;

  // ==========================================================================
  // Internal access bus
  // ==========================================================================
  wire                        host_wr_en;
  wire [           WIN_W-1:0] host_wr_window;
  wire [          WORD_W-1:0] host_wr_word;
  wire [                31:0] host_wr_data;
  wire [                 3:0] host_wr_strb;
  wire                        host_wr_err;
  wire                        host_wr_next_en;
  wire [           WIN_W-1:0] host_wr_next_window;
  wire [          WORD_W-1:0] host_wr_next_word;
  wire [        PORT_COUNT-1:0] host_wr_next_data;
  wire                        host_wr_next_strb;
  wire                        host_rd_en;
  wire [           WIN_W-1:0] host_rd_window;
  wire [          WORD_W-1:0] host_rd_word;
  wire [                31:0] host_regs_rd_data_s1;
  wire [                31:0] host_limits_rd_data_s1;
  wire [                31:0] host_cmd_rd_data_s1;
  wire [                31:0] host_cnt_rd_data_s1;
  wire [                31:0] host_ring_rd_data_s1;
  wire [       STRAT_COUNT-1:0] host_strat_late_fail;
  wire [STRAT_COUNT*DROP_W-1:0] host_ring_drop;
  wire [           RINGS-1:0] host_ring_retire;
  wire [           RINGS-1:0] host_ring_error_set;
  wire [           RINGS-1:0] host_ring_full;
  wire [        RINGS*64-1:0] host_ring_base;
  wire [         RINGS*5-1:0] host_ring_log2;
  // The event master works from the next state of every tail, so the tails
  // themselves are read only by the bound isolation properties.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        RINGS*16-1:0] host_ring_tail;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        RINGS*16-1:0] host_ring_tail_next;
  wire [         RINGS*5-1:0] host_ring_log2_next;
  wire [           RINGS-1:0] host_ring_enable;
  wire [           RINGS-1:0] host_ring_error;
  wire [                 1:0] host_fw_refused;
  wire [       STRAT_COUNT-1:0] host_strat_pending;
  wire [       STRAT_COUNT-1:0] host_strat_slot_busy;

  // ==========================================================================
  // AXI4-Lite slave and firewall
  // ==========================================================================
  ut_host_axil #(
      .STRAT_COUNT(STRAT_COUNT),
      .PORT_COUNT (PORT_COUNT)
  ) u_axil (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awuser(s_axil_awuser),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_aruser(s_axil_aruser),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .wr_en_o(host_wr_en),
      .wr_window_o(host_wr_window),
      .wr_word_o(host_wr_word),
      .wr_data_o(host_wr_data),
      .wr_strb_o(host_wr_strb),
      .wr_err_i(host_wr_err),
      .wr_next_en_o(host_wr_next_en),
      .wr_next_window_o(host_wr_next_window),
      .wr_next_word_o(host_wr_next_word),
      .wr_next_data_o(host_wr_next_data),
      .wr_next_strb_o(host_wr_next_strb),
      .rd_en_o(host_rd_en),
      .rd_window_o(host_rd_window),
      .rd_word_o(host_rd_word),
      .rd_data_i(host_regs_rd_data_s1 | host_limits_rd_data_s1 | host_cmd_rd_data_s1 |
                 host_cnt_rd_data_s1 | host_ring_rd_data_s1),
      .fw_refused_o(host_fw_refused)
  );

  // ==========================================================================
  // Global, port, feed and time registers
  // ==========================================================================
  ut_host_regs #(
      .FEED_COUNT(FEED_COUNT),
      .PORT_COUNT(PORT_COUNT)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .wr_en_i            (host_wr_en),
      .wr_window_i        (host_wr_window),
      .wr_word_i          (host_wr_word),
      .wr_data_i          (host_wr_data),
      .wr_strb_i          (host_wr_strb),
      .wr_next_en_i       (host_wr_next_en),
      .wr_next_window_i   (host_wr_next_window),
      .wr_next_word_i     (host_wr_next_word),
      .wr_next_data_i     (host_wr_next_data),
      .wr_next_strb_i     (host_wr_next_strb),
      .rd_en_i            (host_rd_en),
      .rd_window_i        (host_rd_window),
      .rd_word_i          (host_rd_word),
      .rd_data_o          (host_regs_rd_data_s1),
      .fw_refused_i       (host_fw_refused),
      .port_soft_rst_o    (port_soft_rst_o),
      .port_max_len_o     (port_max_len_o),
      .port_group_o       (port_group_o),
      .port_udp_o         (port_udp_o),
      .port_match_en_o    (port_match_en_o),
      .feed_next_seq_wr_o (feed_next_seq_wr_o),
      .feed_next_seq_o    (feed_next_seq_o),
      .feed_clear_valid_o (feed_clear_valid_o),
      .feed_clear_o       (feed_clear_o),
      .feed_age_limit_o   (feed_age_limit_o),
      .feed_hole_timeout_o(feed_hole_timeout_o),
      .time_incr_o        (time_incr_o),
      .time_adjust_valid_o(time_adjust_valid_o),
      .time_adjust_o      (time_adjust_o),
      .feed_next_seq_i    (feed_next_seq_i),
      .time_now_i         (time_now_i),
      .time_stamp_i       (time_stamp_i),
      .feed_stale_i       (feed_stale_i),
      .feed_gen_i         (feed_gen_i),
      .feed_dead_i        (feed_dead_i),
      .feed_gap_i         (feed_gap_i),
      .feed_gap_first_i   (feed_gap_first_i),
      .feed_gap_last_i    (feed_gap_last_i)
  );

  // ==========================================================================
  // Strategy limits, kill switches and banks
  // ==========================================================================
  ut_host_limits #(
      .STRAT_COUNT(STRAT_COUNT),
      .FEED_COUNT (FEED_COUNT)
  ) u_limits (
      .clk                 (clk),
      .rst_n               (rst_n),
      .wr_en_i             (host_wr_en),
      .wr_window_i         (host_wr_window),
      .wr_word_i           (host_wr_word),
      .wr_data_i           (host_wr_data),
      .wr_strb_i           (host_wr_strb),
      .rd_en_i             (host_rd_en),
      .rd_window_i         (host_rd_window),
      .rd_word_i           (host_rd_word),
      .rd_data_o           (host_limits_rd_data_s1),
      .strat_slot_busy_i   (host_strat_slot_busy),
      .strat_late_fail_i   (host_strat_late_fail),
      .bank_i              (bank_i),
      .strat_pending_o     (host_strat_pending),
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
      .bank_req_o          (bank_req_o)
  );

  // ==========================================================================
  // Counters
  // ==========================================================================
  ut_host_cnt #(
      .STRAT_COUNT     (STRAT_COUNT),
      .FEED_COUNT      (FEED_COUNT),
      .FEED_PORT_COUNT (FEED_PORT_COUNT),
      .ORDER_PORT_COUNT(ORDER_PORT_COUNT)
  ) u_cnt (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_en_i          (host_rd_en),
      .rd_window_i      (host_rd_window),
      .rd_word_i        (host_rd_word),
      .rd_data_o        (host_cnt_rd_data_s1),
      .stx_valid_i      (stx_valid_i),
      .stx_i            (stx_i),
      .lf_valid_i       (lf_valid_i),
      .lf_i             (lf_i),
      .risk_rj_valid_i  (risk_rj_valid_i),
      .risk_rj_i        (risk_rj_i),
      .sched_rj_valid_i (sched_rj_valid_i),
      .sched_rj_i       (sched_rj_i),
      .strat_extra_i    (strat_extra_i),
      .strat_leg_miss_i (strat_leg_miss_i),
      .ring_drop_i      (host_ring_drop),
      .rx_frame_i       (rx_frame_i),
      .rx_bad_i         (rx_bad_i),
      .tx_frame_i       (tx_frame_i),
      .port_rx_drop_i   (port_rx_drop_i),
      .port_tx_refused_i(port_tx_refused_i),
      .feed_oor_i       (feed_oor_i),
      .feed_msg_i       (feed_msg_i),
      .feed_dup_i       (feed_dup_i),
      .feed_gap_i       (feed_gap_i),
      .feed_unknown_i   (feed_unknown_i),
      .feed_trunc_i     (feed_trunc_i),
      .feed_age_i       (feed_age_i),
      .strat_late_fail_o(host_strat_late_fail)
  );

  // ==========================================================================
  // Ring and session registers
  // ==========================================================================
  ut_host_evt_regs #(
      .STRAT_COUNT  (STRAT_COUNT),
      .SESSION_COUNT(SESSION_COUNT)
  ) u_evt_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_en_i      (host_wr_en),
      .wr_window_i  (host_wr_window),
      .wr_word_i    (host_wr_word),
      .wr_data_i    (host_wr_data),
      .wr_strb_i    (host_wr_strb),
      .rd_en_i      (host_rd_en),
      .rd_window_i  (host_rd_window),
      .rd_word_i    (host_rd_word),
      .rd_data_o    (host_ring_rd_data_s1),
      .ring_retire_i(host_ring_retire),
      .ring_error_i (host_ring_error_set),
      .ring_full_i  (host_ring_full),
      .ring_base_o  (host_ring_base),
      .ring_log2_o  (host_ring_log2),
      .ring_tail_o  (host_ring_tail),
      .ring_tail_next_o(host_ring_tail_next),
      .ring_log2_next_o(host_ring_log2_next),
      .ring_enable_o(host_ring_enable),
      .ring_error_o (host_ring_error),
      .sess_rate_o  (sess_rate_o),
      .sess_depth_o (sess_depth_o)
  );

  // ==========================================================================
  // Event master
  // ==========================================================================
  ut_host_evt #(
      .STRAT_COUNT     (STRAT_COUNT),
      .SESSION_COUNT   (SESSION_COUNT),
      .FEED_COUNT      (FEED_COUNT),
      .FEED_PORT_COUNT (FEED_PORT_COUNT),
      .ORDER_PORT_COUNT(ORDER_PORT_COUNT),
      .REASON_COUNT    (REASON_COUNT),
      .BURST_COUNT     (BURST_COUNT)
  ) u_evt (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .risk_rj_valid_i (risk_rj_valid_i),
      .risk_rj_i       (risk_rj_i),
      .sched_rj_valid_i(sched_rj_valid_i),
      .sched_rj_i      (sched_rj_i),
      .stx_valid_i     (stx_valid_i),
      .stx_i           (stx_i),
      .lf_valid_i      (lf_valid_i),
      .lf_i            (lf_i),
      .feed_ev_valid_i (feed_ev_valid_i),
      .feed_ev_i       (feed_ev_i),
      .time_now_i      (time_now_i),
      .time_stamp_i    (time_stamp_i),
      .time_incr_i     (time_incr_o),
      .ring_base_i     (host_ring_base),
      .ring_log2_i     (host_ring_log2),
      .ring_tail_next_i(host_ring_tail_next),
      .ring_log2_next_i(host_ring_log2_next),
      .ring_enable_i   (host_ring_enable),
      .ring_error_i    (host_ring_error),
      .ring_retire_o   (host_ring_retire),
      .ring_error_o    (host_ring_error_set),
      .ring_full_o     (host_ring_full),
      .ring_drop_o     (host_ring_drop),
      .sess_grant_i    (sess_grant_i),
      .sess_hold_o     (sess_hold_o)
  );

  // ==========================================================================
  // Staging, commands and configuration bus
  // ==========================================================================
  ut_host_cmd #(
      .STRAT_COUNT     (STRAT_COUNT),
      .FEED_COUNT      (FEED_COUNT),
      .FEED_PORT_COUNT (FEED_PORT_COUNT),
      .ORDER_PORT_COUNT(ORDER_PORT_COUNT)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en_i(host_wr_en),
      .wr_window_i(host_wr_window),
      .wr_word_i(host_wr_word),
      .wr_data_i(host_wr_data),
      .wr_strb_i(host_wr_strb),
      .wr_err_o(host_wr_err),
      .rd_en_i(host_rd_en),
      .rd_window_i(host_rd_window),
      .rd_word_i(host_rd_word),
      .rd_data_o(host_cmd_rd_data_s1),
      .strat_pending_i(host_strat_pending),
      .strat_slot_busy_o(host_strat_slot_busy),
      .cfg_req_o(cfg_req_o),
      .cfg_o(cfg_o),
      .cfg_ack_i(cfg_ack_i),
      .cfg_err_i(cfg_err_i),
      .cfg_rdata_i(cfg_rdata_i)
  );

endmodule
