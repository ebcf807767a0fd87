// ============================================================================
// ut_host_fv_top.sv : host unit under one writing strategy
// ============================================================================

module ut_host_fv_top (
    clk,
    attacker_i,
    victim_i,
    s_axil_awvalid,
    s_axil_awaddr,
    s_axil_awuser,
    s_axil_wvalid,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bready,
    s_axil_arvalid,
    s_axil_araddr,
    s_axil_aruser,
    s_axil_rready,
    m_axi_awready,
    m_axi_wready,
    m_axi_bvalid,
    m_axi_bid,
    m_axi_bresp,
    cfg_ack_i,
    cfg_err_i,
    cfg_rdata_i,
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
    lf_valid_i,
    lf_i,
    strat_extra_i,
    strat_leg_miss_i,
    sess_grant_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam WIN_W = AXIL_ADDR_W - WINDOW_SHIFT;
  localparam RINGS = UT_STRATS + UT_SESSIONS;

  input wire clk;
  input wire [STRAT_W-1:0] attacker_i;
  input wire [STRAT_W-1:0] victim_i;
  input wire s_axil_awvalid;
  input wire [AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire [AXIL_USER_W-1:0] s_axil_awuser;
  input wire s_axil_wvalid;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_bready;
  input wire s_axil_arvalid;
  input wire [AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire [AXIL_USER_W-1:0] s_axil_aruser;
  input wire s_axil_rready;
  input wire m_axi_awready;
  input wire m_axi_wready;
  input wire m_axi_bvalid;
  input wire [3:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire cfg_ack_i;
  input wire cfg_err_i;
  input wire [CFG_DATA_W-1:0] cfg_rdata_i;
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
  input wire [UT_FEEDS-1:0] feed_stale_i;
  input wire [UT_FEEDS*GEN_W-1:0] feed_gen_i;
  input wire [UT_FEEDS*2-1:0] feed_dead_i;
  input wire [UT_FEEDS-1:0] feed_gap_i;
  input wire [UT_FEEDS*SEQ_W-1:0] feed_gap_first_i;
  input wire [UT_FEEDS*SEQ_W-1:0] feed_gap_last_i;
  input wire [UT_FEEDS-1:0] feed_unknown_i;
  input wire [UT_FEEDS-1:0] feed_trunc_i;
  input wire [UT_FEEDS-1:0] feed_age_i;
  input wire [UT_FEEDS-1:0] feed_ev_valid_i;
  input wire [UT_FEEDS*EV_W-1:0] feed_ev_i;
  input wire [UT_PORTS-1:0] port_rx_drop_i;
  input wire [UT_PORTS-1:0] port_tx_refused_i;
  input wire [UT_STRATS*UT_FEEDS-1:0] risk_rj_valid_i;
  input wire [UT_STRATS*UT_FEEDS*RJ_W-1:0] risk_rj_i;
  input wire [UT_STRATS-1:0] sched_rj_valid_i;
  input wire [UT_STRATS*RJ_W-1:0] sched_rj_i;
  input wire [UT_PORTS-1:0] stx_valid_i;
  input wire [UT_PORTS*STX_W-1:0] stx_i;
  input wire [UT_PORTS-1:0] lf_valid_i;
  input wire [UT_PORTS*EV_W-1:0] lf_i;
  input wire [UT_FEEDS*UT_STRATS*WAY_CNT_W-1:0] strat_extra_i;
  input wire [UT_FEEDS*UT_STRATS*WAY_CNT_W-1:0] strat_leg_miss_i;
  input wire [UT_SESSIONS-1:0] sess_grant_i;

  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire [1:0] s_axil_bresp;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire m_axi_awvalid;
  wire [3:0] m_axi_awid;
  wire [63:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_wvalid;
  wire [127:0] m_axi_wdata;
  wire [15:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_bready;
  wire cfg_req_o;
  wire [CFG_W-1:0] cfg_o;
  wire [UT_PORTS-1:0] port_soft_rst_o;
  wire [UT_PORTS*16-1:0] port_max_len_o;
  wire [UT_PORTS*32-1:0] port_group_o;
  wire [UT_PORTS*16-1:0] port_udp_o;
  wire [UT_PORTS-1:0] port_match_en_o;
  wire [UT_FEEDS-1:0] feed_next_seq_wr_o;
  wire [SEQ_W-1:0] feed_next_seq_o;
  wire [UT_FEEDS-1:0] feed_clear_valid_o;
  wire [31:0] feed_clear_o;
  wire [UT_FEEDS*16-1:0] feed_age_limit_o;
  wire [UT_FEEDS*32-1:0] feed_hole_timeout_o;
  wire [UT_STRATS*SESSION_W-1:0] strat_session_o;
  wire [UT_STRATS*3-1:0] strat_weight_o;
  wire [UT_STRATS*ROW_W-1:0] strat_row_base_o;
  wire [UT_STRATS*(ROW_W+1)-1:0] strat_row_count_o;
  wire [UT_STRATS*32-1:0] strat_max_qty_o;
  wire [UT_STRATS*64-1:0] strat_max_notional_o;
  wire [UT_STRATS*32-1:0] strat_band_o;
  wire [UT_STRATS*32-1:0] strat_max_exposure_o;
  wire [UT_STRATS*32-1:0] strat_max_position_o;
  wire [UT_STRATS*32-1:0] strat_bucket_rate_o;
  wire [UT_STRATS*16-1:0] strat_bucket_depth_o;
  wire [UT_STRATS-1:0] strat_kill_o;
  wire [UT_STRATS*16-1:0] strat_ttl_o;
  wire [UT_STRATS*32-1:0] strat_share_rate_o;
  wire [UT_STRATS*16-1:0] strat_share_depth_o;
  wire [UT_SESSIONS*32-1:0] sess_rate_o;
  wire [UT_SESSIONS*16-1:0] sess_depth_o;
  wire [UT_SESSIONS-1:0] sess_hold_o;
  wire [UT_STRATS-1:0] bank_req_o;
  wire [31:0] time_incr_o;
  wire time_adjust_valid_o;
  wire [63:0] time_adjust_o;
  // ==========================================================================
  // Reset and the two strategies
  // ==========================================================================
  // The strategy IDs are sampled in the first cycle and held, so every pair
  // is covered by one run.
  reg fv_rst_n = 1'b0;
  reg fv_started_q = 1'b0;
  reg [STRAT_W-1:0] fv_attacker_q;
  reg [STRAT_W-1:0] fv_victim_q;

  always @(posedge clk) begin
    fv_rst_n     <= 1'b1;
    fv_started_q <= 1'b1;
    if (!fv_started_q) begin
      fv_attacker_q <= attacker_i;
      fv_victim_q   <= victim_i;
    end
  end

  wire [STRAT_W-1:0] fv_attacker = fv_started_q ? fv_attacker_q : attacker_i;
  wire [STRAT_W-1:0] fv_victim = fv_started_q ? fv_victim_q : victim_i;

  m_victim_exists :
  assume property (@(posedge clk) fv_victim < UT_STRATS);

  m_victim_other :
  assume property (@(posedge clk) fv_victim != fv_attacker);

  // ==========================================================================
  // Host traffic
  // ==========================================================================
  // Every write carries the attacker's ID without the admin bit. Reads may
  // carry any ID, so that the victim and the admin can look, one at a time.
  m_write_user :
  assume property (@(posedge clk) !s_axil_awvalid || (s_axil_awuser == {1'b0, fv_attacker}));

  reg fv_rd_pending_q;
  reg [WIN_W-1:0] fv_rd_window_q;
  reg [WINDOW_SHIFT-1:0] fv_rd_offset_q;
  reg [AXIL_USER_W-1:0] fv_rd_user_q;

  wire fv_ar_take = s_axil_arvalid && s_axil_arready;
  wire fv_r_take = s_axil_rvalid && s_axil_rready;

  always @(posedge clk or negedge fv_rst_n) begin
    if (!fv_rst_n) begin
      fv_rd_pending_q <= 1'b0;
    end else if (fv_ar_take) begin
      fv_rd_pending_q <= 1'b1;
    end else if (fv_r_take) begin
      fv_rd_pending_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fv_ar_take) begin
      fv_rd_window_q <= s_axil_araddr[AXIL_ADDR_W-1:WINDOW_SHIFT];
      fv_rd_offset_q <= {s_axil_araddr[WINDOW_SHIFT-1:2], 2'b00};
      fv_rd_user_q   <= s_axil_aruser;
    end
  end

  m_one_read :
  assume property (@(posedge clk) !s_axil_arvalid || !fv_rd_pending_q);

  // ==========================================================================
  // Event ring memory
  // ==========================================================================
  // A write response comes only for a burst whose address and last beat have
  // both been sent.
  reg [3:0] fv_aw_open_q;
  reg [3:0] fv_w_open_q;

  wire fv_aw_sent = m_axi_awvalid && m_axi_awready;
  wire fv_w_sent = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  wire fv_b_taken = m_axi_bvalid && m_axi_bready;

  always @(posedge clk or negedge fv_rst_n) begin
    if (!fv_rst_n) begin
      fv_aw_open_q <= 4'd0;
      fv_w_open_q  <= 4'd0;
    end else begin
      fv_aw_open_q <= fv_aw_open_q + fv_aw_sent - fv_b_taken;
      fv_w_open_q  <= fv_w_open_q + fv_w_sent - fv_b_taken;
    end
  end

  m_response_owed :
  assume property (@(posedge clk)
      !m_axi_bvalid || ((fv_aw_open_q != 4'd0) && (fv_w_open_q != 4'd0) && (m_axi_bid == 4'd0)));

  // ==========================================================================
  // Victim's own traffic is quiet
  // ==========================================================================
  // Records that name the victim, and feed events, which reach every
  // strategy's ring and counters, are held off. Every other record is free.
  reg fv_victim_quiet;
  integer p;
  integer f;

  always @(*) begin
    fv_victim_quiet = !sched_rj_valid_i[fv_victim] && (feed_ev_valid_i == {UT_FEEDS{1'b0}});
    for (f = 0; f < UT_FEEDS; f = f + 1) begin
      fv_victim_quiet = fv_victim_quiet && !risk_rj_valid_i[fv_victim*UT_FEEDS+f] &&
          !bank_i[f*UT_STRATS+fv_victim] &&
          (strat_extra_i[(f*UT_STRATS+fv_victim)*WAY_CNT_W+:WAY_CNT_W] == {WAY_CNT_W{1'b0}}) &&
          (strat_leg_miss_i[(f*UT_STRATS+fv_victim)*WAY_CNT_W+:WAY_CNT_W] == {WAY_CNT_W{1'b0}});
    end
    for (p = 0; p < UT_PORTS; p = p + 1) begin
      if (stx_valid_i[p] && (stx_i[p*STX_W+STX_STRAT_LSB+:STRAT_W] == fv_victim)) begin
        fv_victim_quiet = 1'b0;
      end
      if (lf_valid_i[p] && (lf_i[p*EV_W+EV_STRAT_LSB+:STRAT_W] == fv_victim)) begin
        fv_victim_quiet = 1'b0;
      end
    end
  end

  m_victim_quiet :
  assume property (@(posedge clk) fv_victim_quiet);

  // ==========================================================================
  // Host unit
  // ==========================================================================
  ut_host u_host (
      .clk(clk),
      .rst_n(fv_rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awuser(s_axil_awuser),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bready(s_axil_bready),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_aruser(s_axil_aruser),
      .s_axil_rready(s_axil_rready),
      .m_axi_awready(m_axi_awready),
      .m_axi_wready(m_axi_wready),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .cfg_ack_i(cfg_ack_i),
      .cfg_err_i(cfg_err_i),
      .cfg_rdata_i(cfg_rdata_i),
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
      .feed_stale_i(feed_stale_i),
      .feed_gen_i(feed_gen_i),
      .feed_dead_i(feed_dead_i),
      .feed_gap_i(feed_gap_i),
      .feed_gap_first_i(feed_gap_first_i),
      .feed_gap_last_i(feed_gap_last_i),
      .feed_unknown_i(feed_unknown_i),
      .feed_trunc_i(feed_trunc_i),
      .feed_age_i(feed_age_i),
      .feed_ev_valid_i(feed_ev_valid_i),
      .feed_ev_i(feed_ev_i),
      .port_rx_drop_i(port_rx_drop_i),
      .port_tx_refused_i(port_tx_refused_i),
      .risk_rj_valid_i(risk_rj_valid_i),
      .risk_rj_i(risk_rj_i),
      .sched_rj_valid_i(sched_rj_valid_i),
      .sched_rj_i(sched_rj_i),
      .stx_valid_i(stx_valid_i),
      .stx_i(stx_i),
      .lf_valid_i(lf_valid_i),
      .lf_i(lf_i),
      .strat_extra_i(strat_extra_i),
      .strat_leg_miss_i(strat_leg_miss_i),
      .sess_grant_i(sess_grant_i),
      .s_axil_awready(s_axil_awready),
      .s_axil_wready(s_axil_wready),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arready(s_axil_arready),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bready(m_axi_bready),
      .cfg_req_o(cfg_req_o),
      .cfg_o(cfg_o),
      .port_soft_rst_o(port_soft_rst_o),
      .port_max_len_o(port_max_len_o),
      .port_group_o(port_group_o),
      .port_udp_o(port_udp_o),
      .port_match_en_o(port_match_en_o),
      .feed_next_seq_wr_o(feed_next_seq_wr_o),
      .feed_next_seq_o(feed_next_seq_o),
      .feed_clear_valid_o(feed_clear_valid_o),
      .feed_clear_o(feed_clear_o),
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
      .strat_ttl_o(strat_ttl_o),
      .strat_share_rate_o(strat_share_rate_o),
      .strat_share_depth_o(strat_share_depth_o),
      .sess_rate_o(sess_rate_o),
      .sess_depth_o(sess_depth_o),
      .sess_hold_o(sess_hold_o),
      .bank_req_o(bank_req_o),
      .time_incr_o(time_incr_o),
      .time_adjust_valid_o(time_adjust_valid_o),
      .time_adjust_o(time_adjust_o)
  );
  // ==========================================================================
  // Victim's registers as reset
  // ==========================================================================
  localparam integer ROWS_EACH = UT_SLOT_ROWS / UT_STRATS;

  wire [WINDOW_SHIFT-1:0] fv_block_base = REG_STRAT_BASE + fv_victim * STRAT_STRIDE;
  wire [WINDOW_SHIFT-1:0] fv_block_offset = fv_rd_offset_q - fv_block_base;
  wire [31:0] fv_row_base = fv_victim * ROWS_EACH;
  reg [31:0] fv_block_reset;

  always @(*) begin
    case (fv_block_offset)
      16'h0000: fv_block_reset = {{(32 - STRAT_W) {1'b0}}, fv_victim};
      16'h0004: fv_block_reset = 32'd1;
      16'h0008: fv_block_reset = fv_row_base;
      16'h000C: fv_block_reset = ROWS_EACH;
      default:  fv_block_reset = 32'd0;
    endcase
  end

  wire fv_read_window = (fv_rd_window_q == fv_victim + 1'b1) &&
      (fv_rd_user_q[STRAT_W-1:0] == fv_victim);
  wire fv_read_block = (fv_rd_window_q == {WIN_W{1'b0}}) && fv_rd_user_q[AXIL_USER_ADMIN] &&
      (fv_rd_offset_q >= fv_block_base) && (fv_block_offset < STRAT_STRIDE);
  wire fv_check = fv_rst_n && fv_r_take;

  // window registers, counters and ring state all read 0
  a_window_reset :
  assert property (@(posedge clk) !(fv_check && fv_read_window) || (s_axil_rdata == 32'd0));

  a_block_reset :
  assert property (@(posedge clk)
      !(fv_check && fv_read_block) || (s_axil_rdata == fv_block_reset));

  a_controls_reset :
  assert property (@(posedge clk) !fv_rst_n ||
      ((strat_session_o[fv_victim*SESSION_W+:SESSION_W] == fv_victim) &&
       (strat_weight_o[fv_victim*3+:3] == 3'd1) &&
       (strat_row_base_o[fv_victim*ROW_W+:ROW_W] == fv_row_base[ROW_W-1:0]) &&
       (strat_row_count_o[fv_victim*(ROW_W+1)+:ROW_W+1] == ROWS_EACH) &&
       (strat_max_qty_o[fv_victim*32+:32] == 32'd0) &&
       (strat_max_notional_o[fv_victim*64+:64] == 64'd0) &&
       (strat_band_o[fv_victim*32+:32] == 32'd0) &&
       (strat_max_exposure_o[fv_victim*32+:32] == 32'd0) &&
       (strat_max_position_o[fv_victim*32+:32] == 32'd0) &&
       (strat_bucket_rate_o[fv_victim*32+:32] == 32'd0) &&
       (strat_bucket_depth_o[fv_victim*16+:16] == 16'd0) &&
       !strat_kill_o[fv_victim] &&
       (strat_ttl_o[fv_victim*16+:16] == 16'd0) &&
       (strat_share_rate_o[fv_victim*32+:32] == 32'd0) &&
       (strat_share_depth_o[fv_victim*16+:16] == 16'd0) &&
       !bank_req_o[fv_victim]));

  // PORT_RESET takes its write a cycle early, from the channel inputs
  a_port_reset :
  assert property (@(posedge clk) !fv_rst_n || (port_soft_rst_o == {UT_PORTS{1'b0}}));

  // tables: every command is the attacker's own
  a_command_owner :
  assert property (@(posedge clk) !fv_rst_n || !cfg_req_o ||
      (!cfg_o[CFG_ADMIN] && (cfg_o[CFG_STRAT_LSB+:STRAT_W] == fv_attacker)));

  // ==========================================================================
  // Reachability
  // ==========================================================================
  c_command :
  cover property (@(posedge clk) fv_rst_n && cfg_req_o && cfg_ack_i);

  c_read_window :
  cover property (@(posedge clk) fv_check && fv_read_window && (fv_rd_offset_q == REG_DATA0));

  c_attacker_record :
  cover property (@(posedge clk) fv_rst_n && fv_b_taken);

  wire fv_port_reset_try = u_host.u_axil.host_wr_go_d &&
      (u_host.u_axil.host_awaddr_d[AXIL_ADDR_W-1:2] == REG_PORT_RESET[15:2]) &&
      u_host.host_wr_next_strb && (u_host.host_wr_next_data != {UT_PORTS{1'b0}});

  c_port_reset_try :
  cover property (@(posedge clk) fv_rst_n && fv_port_reset_try);

  c_read_block :
  cover property (@(posedge clk) fv_check && fv_read_block && (fv_block_offset == 16'h0008));

  // victim reads its window after a record of the attacker's ring retires
  reg fv_recorded_q;

  wire [UT_STRATS-1:0] fv_attacker_bit = {{(UT_STRATS - 1) {1'b0}}, 1'b1} << fv_attacker;
  wire fv_attacker_retire = |(u_host.host_ring_retire[UT_STRATS-1:0] & fv_attacker_bit);

  always @(posedge clk or negedge fv_rst_n) begin
    if (!fv_rst_n) begin
      fv_recorded_q <= 1'b0;
    end else if (fv_attacker_retire) begin
      fv_recorded_q <= 1'b1;
    end
  end

  c_attacker_ring_record :
  cover property (@(posedge clk) fv_rst_n && fv_attacker_retire);

  c_read_after_record :
  cover property (@(posedge clk) fv_check && fv_read_window && fv_recorded_q);

endmodule
