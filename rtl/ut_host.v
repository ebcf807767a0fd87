// ============================================================================
// ut_host.v : host registers, firewall and configuration bus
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
    strat_sent_i,
    strat_reject_i,
    strat_extra_i,
    strat_leg_miss_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam WIN_W = AXIL_ADDR_W - WINDOW_SHIFT;
  localparam WORD_W = WINDOW_SHIFT - 2;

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

  output wire cfg_req_o;
  output wire [CFG_W-1:0] cfg_o;
  input wire cfg_ack_i;
  input wire cfg_err_i;
  input wire [CFG_DATA_W-1:0] cfg_rdata_i;

  output wire [UT_PORTS-1:0] port_soft_rst_o;
  output wire [UT_PORTS*16-1:0] port_max_len_o;
  output wire [UT_PORTS*32-1:0] port_group_o;
  output wire [UT_PORTS*16-1:0] port_udp_o;
  output wire [UT_PORTS-1:0] port_match_en_o;
  output wire [UT_FEEDS-1:0] feed_next_seq_wr_o;
  output wire [SEQ_W-1:0] feed_next_seq_o;
  output wire [UT_FEEDS*16-1:0] feed_age_limit_o;
  output wire [UT_FEEDS*32-1:0] feed_hole_timeout_o;
  output wire [UT_STRATS*SESSION_W-1:0] strat_session_o;
  output wire [UT_STRATS*3-1:0] strat_weight_o;
  output wire [UT_STRATS*ROW_W-1:0] strat_row_base_o;
  output wire [UT_STRATS*(ROW_W+1)-1:0] strat_row_count_o;
  output wire [UT_STRATS*32-1:0] strat_max_qty_o;
  output wire [UT_STRATS*64-1:0] strat_max_notional_o;
  output wire [UT_STRATS*32-1:0] strat_band_o;
  output wire [UT_STRATS*32-1:0] strat_max_exposure_o;
  output wire [UT_STRATS*32-1:0] strat_max_position_o;
  output wire [UT_STRATS*32-1:0] strat_bucket_rate_o;
  output wire [UT_STRATS*16-1:0] strat_bucket_depth_o;
  output wire [UT_STRATS-1:0] strat_kill_o;
  output wire [UT_STRATS-1:0] bank_req_o;
  output wire [31:0] time_incr_o;
  output wire time_adjust_valid_o;
  output wire [63:0] time_adjust_o;

  input wire [UT_FEEDS*UT_STRATS-1:0] bank_i;
  input wire [UT_FEEDS*SEQ_W-1:0] feed_next_seq_i;
  input wire [63:0] time_now_i;
  input wire [STAMP_W-1:0] time_stamp_i;

  input wire [UT_PORTS-1:0] rx_frame_i;
  input wire [UT_PORTS-1:0] rx_bad_i;
  input wire [UT_PORTS-1:0] tx_frame_i;
  input wire [UT_FEEDS-1:0] feed_msg_i;
  input wire [UT_FEEDS-1:0] feed_dup_i;
  input wire [UT_FEEDS-1:0] feed_oor_i;
  input wire [UT_STRATS-1:0] strat_sent_i;
  input wire [UT_STRATS-1:0] strat_reject_i;
  input wire [UT_STRATS-1:0] strat_extra_i;
  input wire [UT_STRATS-1:0] strat_leg_miss_i;

  // ==========================================================================
  // Internal access bus
  // ==========================================================================
  wire                 host_wr_en;
  wire [    WIN_W-1:0] host_wr_window;
  wire [   WORD_W-1:0] host_wr_word;
  wire [         31:0] host_wr_data;
  wire [          3:0] host_wr_strb;
  wire                 host_wr_err;
  wire                 host_rd_en;
  wire [    WIN_W-1:0] host_rd_window;
  wire [   WORD_W-1:0] host_rd_word;
  wire [         31:0] host_regs_rd_data_s1;
  wire [         31:0] host_cmd_rd_data_s1;
  wire [          1:0] host_fw_refused;
  wire [UT_STRATS-1:0] host_strat_pending;
  wire [UT_STRATS-1:0] host_strat_slot_busy;

  // ==========================================================================
  // AXI4-Lite slave and firewall
  // ==========================================================================
  ut_host_axil u_axil (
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
      .rd_en_o(host_rd_en),
      .rd_window_o(host_rd_window),
      .rd_word_o(host_rd_word),
      .rd_data_i(host_regs_rd_data_s1 | host_cmd_rd_data_s1),
      .fw_refused_o(host_fw_refused)
  );

  // ==========================================================================
  // Registers and counters
  // ==========================================================================
  ut_host_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en_i(host_wr_en),
      .wr_window_i(host_wr_window),
      .wr_word_i(host_wr_word),
      .wr_data_i(host_wr_data),
      .wr_strb_i(host_wr_strb),
      .rd_en_i(host_rd_en),
      .rd_window_i(host_rd_window),
      .rd_word_i(host_rd_word),
      .rd_data_o(host_regs_rd_data_s1),
      .fw_refused_i(host_fw_refused),
      .strat_slot_busy_i(host_strat_slot_busy),
      .strat_pending_o(host_strat_pending),
      .port_soft_rst_o(port_soft_rst_o),
      .port_max_len_o(port_max_len_o),
      .port_group_o(port_group_o),
      .port_udp_o(port_udp_o),
      .port_match_en_o(port_match_en_o),
      .feed_next_seq_wr_o(feed_next_seq_wr_o),
      .feed_next_seq_o(feed_next_seq_o),
      .feed_age_limit_o(feed_age_limit_o),
      .feed_hole_timeout_o(feed_hole_timeout_o),
      .strat_session_o(strat_session_o),
      .strat_weight_o(strat_weight_o),
      .strat_row_base_o(strat_row_base_o),
      .strat_row_count_o(strat_row_count_o),
      .strat_max_qty_o(strat_max_qty_o),
      .strat_max_notional_o(strat_max_notional_o),
      .strat_band_o(strat_band_o),
      .strat_max_exposure_o(strat_max_exposure_o),
      .strat_max_position_o(strat_max_position_o),
      .strat_bucket_rate_o(strat_bucket_rate_o),
      .strat_bucket_depth_o(strat_bucket_depth_o),
      .strat_kill_o(strat_kill_o),
      .bank_req_o(bank_req_o),
      .time_incr_o(time_incr_o),
      .time_adjust_valid_o(time_adjust_valid_o),
      .time_adjust_o(time_adjust_o),
      .bank_i(bank_i),
      .feed_next_seq_i(feed_next_seq_i),
      .time_now_i(time_now_i),
      .time_stamp_i(time_stamp_i),
      .rx_frame_i(rx_frame_i),
      .rx_bad_i(rx_bad_i),
      .tx_frame_i(tx_frame_i),
      .feed_msg_i(feed_msg_i),
      .feed_dup_i(feed_dup_i),
      .feed_oor_i(feed_oor_i),
      .strat_sent_i(strat_sent_i),
      .strat_reject_i(strat_reject_i),
      .strat_extra_i(strat_extra_i),
      .strat_leg_miss_i(strat_leg_miss_i)
  );

  // ==========================================================================
  // Staging, commands and configuration bus
  // ==========================================================================
  ut_host_cmd u_cmd (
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
