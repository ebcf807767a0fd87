// ============================================================================
// ut_top.v : ussuri-t2t top level
// ============================================================================

module ut_top (
    clk,
    rst_n,
    xgmii_rxd,
    xgmii_rxc,
    xgmii_rx_valid,
    xgmii_txd,
    xgmii_txc,
    xgmii_tx_ready,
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
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tuser
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam P = UT_PORTS;
  localparam F = UT_FEEDS;
  localparam O = UT_ORDER_PORTS;
  localparam S = UT_STRATS;
  localparam FW = UT_FEEDS * UT_WAYS;
  localparam SES = UT_SESSIONS;
  localparam RJL = UT_FEEDS;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire [P*32-1:0] xgmii_rxd;
  input wire [P*4-1:0] xgmii_rxc;
  input wire [P-1:0] xgmii_rx_valid;
  output wire [P*32-1:0] xgmii_txd;
  output wire [P*4-1:0] xgmii_txc;
  input wire [P-1:0] xgmii_tx_ready;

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

  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [63:0] m_axis_tdata;
  output wire [7:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire [7:0] m_axis_tuser;

  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [63:0] s_axis_tdata;
  input wire [7:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire [15:0] s_axis_tuser;

  // ==========================================================================
  // Reset and time
  // ==========================================================================
  wire top_rst_n;

  ut_rst_sync u_rst_sync (
      .clk    (clk),
      .rst_n_i(rst_n),
      .rst_n_o(top_rst_n)
  );

  wire [          31:0] host_time_incr;
  wire                  host_time_adjust_valid;
  wire [          63:0] host_time_adjust;
  wire [          63:0] time_now;
  wire [   STAMP_W-1:0] time_stamp;

  wire                  cfg_req;
  wire [     CFG_W-1:0] cfg;
  wire                  cfg_ack;
  wire                  cfg_err;
  wire [CFG_DATA_W-1:0] cfg_rdata;

  wire                  time_cfg_ack;
  wire                  time_cfg_err;
  wire [CFG_DATA_W-1:0] time_cfg_rdata;

  wire [         P-1:0] stx_valid;
  wire [   P*STX_W-1:0] stx;

  ut_time u_time (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .incr_i        (host_time_incr),
      .adjust_valid_i(host_time_adjust_valid),
      .adjust_i      (host_time_adjust),
      .now_o         (time_now),
      .stamp_o       (time_stamp),
      .cfg_req_i     (cfg_req),
      .cfg_i         (cfg),
      .cfg_ack_o     (time_cfg_ack),
      .cfg_err_o     (time_cfg_err),
      .cfg_rdata_o   (time_cfg_rdata),
      .stx_valid_i   (stx_valid),
      .stx_i         (stx)
  );

  // ==========================================================================
  // Host registers and configuration bus
  // ==========================================================================
  wire [          P-1:0] host_port_soft_rst;
  wire [       P*16-1:0] host_port_max_len;
  wire [       P*32-1:0] host_port_group;
  wire [       P*16-1:0] host_port_udp;
  wire [          P-1:0] host_port_match_en;
  wire [          F-1:0] host_feed_next_seq_wr;
  wire [      SEQ_W-1:0] host_feed_next_seq;
  wire [          F-1:0] host_feed_clear_valid;
  wire [           31:0] host_feed_clear;
  wire [       F*16-1:0] host_feed_age_limit;
  wire [       F*32-1:0] host_feed_hole_timeout;
  wire [        S*3-1:0] host_strat_weight;
  wire [S*SESSION_W-1:0] host_strat_session;
  wire [    S*ROW_W-1:0] host_strat_row_base;
  wire [S*(ROW_W+1)-1:0] host_strat_row_count;
  wire [       S*32-1:0] host_strat_max_qty;
  wire [       S*64-1:0] host_strat_max_notional;
  wire [       S*32-1:0] host_strat_band;
  wire [       S*32-1:0] host_strat_max_exposure;
  wire [       S*32-1:0] host_strat_max_position;
  wire [       S*32-1:0] host_strat_bucket_rate;
  wire [       S*16-1:0] host_strat_bucket_depth;
  wire [          S-1:0] host_strat_kill;
  wire [       S*16-1:0] host_strat_ttl;
  wire [       S*32-1:0] host_strat_share_rate;
  wire [       S*16-1:0] host_strat_share_depth;
  wire [     SES*32-1:0] host_sess_rate;
  wire [     SES*16-1:0] host_sess_depth;
  wire [        SES-1:0] host_sess_hold;
  wire [          S-1:0] host_bank_req;

  // status, counters and events
  wire [        F*S-1:0] trg_bank;
  wire [    F*SEQ_W-1:0] arb_next_seq;
  wire [          P-1:0] rx_frame;
  wire [          P-1:0] rx_bad;
  wire [          P-1:0] tx_frame;
  wire [          F-1:0] dec_msg;
  wire [          F-1:0] dec_unknown;
  wire [          F-1:0] dec_trunc;
  wire [          F-1:0] dec_age;
  wire [          F-1:0] arb_dup;
  wire [          F-1:0] arb_stale;
  wire [    F*GEN_W-1:0] arb_stale_gen;
  wire [        F*2-1:0] arb_dead;
  wire [          F-1:0] arb_gap;
  wire [    F*SEQ_W-1:0] arb_gap_first;
  wire [    F*SEQ_W-1:0] arb_gap_last;
  wire [          F-1:0] arb_ev_valid;
  wire [     F*EV_W-1:0] arb_ev;
  wire [          F-1:0] book_oor;
  wire [          P-1:0] hrx_drop;
  wire [          P-1:0] txb_refused;
  wire [      S*RJL-1:0] risk_rj_valid;
  wire [ S*RJL*RJ_W-1:0] risk_rj;
  wire [      S*RJL-1:0] host_rj_valid;
  wire [ S*RJL*RJ_W-1:0] host_rj;

  // the risk unit groups its reject lanes by feed, the host by strategy
  genvar rj_strat;
  genvar rj_lane;
  generate
    for (rj_strat = 0; rj_strat < S; rj_strat = rj_strat + 1) begin : g_rj_strat
      for (rj_lane = 0; rj_lane < RJL; rj_lane = rj_lane + 1) begin : g_rj_lane
        assign host_rj_valid[rj_strat*RJL+rj_lane] = risk_rj_valid[rj_lane*S+rj_strat];
        assign host_rj[(rj_strat*RJL+rj_lane)*RJ_W+:RJ_W] =
            risk_rj[(rj_lane*S+rj_strat)*RJ_W+:RJ_W];
      end
    end
  endgenerate
  wire [     S-1:0] sched_rj_valid;
  wire [S*RJ_W-1:0] sched_rj;
  wire [   SES-1:0] sched_sess_grant;
  wire [     P-1:0] lf_valid;
  wire [P*EV_W-1:0] lf;
  wire [F*S*WAY_CNT_W-1:0] trg_extra;
  wire [F*S*WAY_CNT_W-1:0] trg_leg_miss;

  ut_host u_host (
      .clk                 (clk),
      .rst_n               (top_rst_n),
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
      .cfg_req_o           (cfg_req),
      .cfg_o               (cfg),
      .cfg_ack_i           (cfg_ack),
      .cfg_err_i           (cfg_err),
      .cfg_rdata_i         (cfg_rdata),
      .port_soft_rst_o     (host_port_soft_rst),
      .port_max_len_o      (host_port_max_len),
      .port_group_o        (host_port_group),
      .port_udp_o          (host_port_udp),
      .port_match_en_o     (host_port_match_en),
      .feed_next_seq_wr_o  (host_feed_next_seq_wr),
      .feed_next_seq_o     (host_feed_next_seq),
      .feed_clear_valid_o  (host_feed_clear_valid),
      .feed_clear_o        (host_feed_clear),
      .feed_age_limit_o    (host_feed_age_limit),
      .feed_hole_timeout_o (host_feed_hole_timeout),
      .strat_session_o     (host_strat_session),
      .strat_weight_o      (host_strat_weight),
      .strat_row_base_o    (host_strat_row_base),
      .strat_row_count_o   (host_strat_row_count),
      .strat_max_qty_o     (host_strat_max_qty),
      .strat_max_notional_o(host_strat_max_notional),
      .strat_band_o        (host_strat_band),
      .strat_max_exposure_o(host_strat_max_exposure),
      .strat_max_position_o(host_strat_max_position),
      .strat_bucket_rate_o (host_strat_bucket_rate),
      .strat_bucket_depth_o(host_strat_bucket_depth),
      .strat_kill_o        (host_strat_kill),
      .strat_ttl_o         (host_strat_ttl),
      .strat_share_rate_o  (host_strat_share_rate),
      .strat_share_depth_o (host_strat_share_depth),
      .sess_rate_o         (host_sess_rate),
      .sess_depth_o        (host_sess_depth),
      .sess_hold_o         (host_sess_hold),
      .bank_req_o          (host_bank_req),
      .time_incr_o         (host_time_incr),
      .time_adjust_valid_o (host_time_adjust_valid),
      .time_adjust_o       (host_time_adjust),
      .bank_i              (trg_bank),
      .feed_next_seq_i     (arb_next_seq),
      .time_now_i          (time_now),
      .time_stamp_i        (time_stamp),
      .rx_frame_i          (rx_frame),
      .rx_bad_i            (rx_bad),
      .tx_frame_i          (tx_frame),
      .feed_msg_i          (dec_msg),
      .feed_dup_i          (arb_dup),
      .feed_oor_i          (book_oor),
      .feed_stale_i        (arb_stale),
      .feed_gen_i          (arb_stale_gen),
      .feed_dead_i         (arb_dead),
      .feed_gap_i          (arb_gap),
      .feed_gap_first_i    (arb_gap_first),
      .feed_gap_last_i     (arb_gap_last),
      .feed_unknown_i      (dec_unknown),
      .feed_trunc_i        (dec_trunc),
      .feed_age_i          (dec_age),
      .feed_ev_valid_i     (arb_ev_valid),
      .feed_ev_i           (arb_ev),
      .port_rx_drop_i      (hrx_drop),
      .port_tx_refused_i   (txb_refused),
      .risk_rj_valid_i     (host_rj_valid),
      .risk_rj_i           (host_rj),
      .sched_rj_valid_i    (sched_rj_valid),
      .sched_rj_i          (sched_rj),
      .stx_valid_i         (stx_valid),
      .stx_i               (stx),
      .sess_grant_i        (sched_sess_grant),
      .lf_valid_i          (lf_valid),
      .lf_i                (lf),
      .strat_extra_i       (trg_extra),
      .strat_leg_miss_i    (trg_leg_miss)
  );

  // answers of every unit, zero when not addressed
  wire    [           F-1:0] dec_cfg_ack;
  wire    [           F-1:0] dec_cfg_err;
  wire    [F*CFG_DATA_W-1:0] dec_cfg_rdata;
  wire    [           F-1:0] book_cfg_ack;
  wire    [           F-1:0] book_cfg_err;
  wire    [F*CFG_DATA_W-1:0] book_cfg_rdata;
  wire    [           F-1:0] trg_cfg_ack;
  wire    [           F-1:0] trg_cfg_err;
  wire    [F*CFG_DATA_W-1:0] trg_cfg_rdata;
  wire    [           P-1:0] txb_cfg_ack;
  wire    [           P-1:0] txb_cfg_err;
  wire    [P*CFG_DATA_W-1:0] txb_cfg_rdata;
  wire                       risk_cfg_ack;
  wire                       risk_cfg_err;
  wire    [  CFG_DATA_W-1:0] risk_cfg_rdata;

  reg                        cfg_ack_any;
  reg                        cfg_err_any;
  reg     [  CFG_DATA_W-1:0] cfg_rdata_any;
  integer                    cfg_index;

  always @(*) begin
    cfg_ack_any   = risk_cfg_ack | time_cfg_ack;
    cfg_err_any   = risk_cfg_err | time_cfg_err;
    cfg_rdata_any = risk_cfg_rdata | time_cfg_rdata;
    for (cfg_index = 0; cfg_index < F; cfg_index = cfg_index + 1) begin
      cfg_ack_any   = cfg_ack_any | dec_cfg_ack[cfg_index] | book_cfg_ack[cfg_index] |
                      trg_cfg_ack[cfg_index];
      cfg_err_any   = cfg_err_any | dec_cfg_err[cfg_index] | book_cfg_err[cfg_index] |
                      trg_cfg_err[cfg_index];
      cfg_rdata_any = cfg_rdata_any | dec_cfg_rdata[cfg_index*CFG_DATA_W+:CFG_DATA_W] |
                      book_cfg_rdata[cfg_index*CFG_DATA_W+:CFG_DATA_W] |
                      trg_cfg_rdata[cfg_index*CFG_DATA_W+:CFG_DATA_W];
    end
    for (cfg_index = 0; cfg_index < P; cfg_index = cfg_index + 1) begin
      cfg_ack_any   = cfg_ack_any | txb_cfg_ack[cfg_index];
      cfg_err_any   = cfg_err_any | txb_cfg_err[cfg_index];
      cfg_rdata_any = cfg_rdata_any | txb_cfg_rdata[cfg_index*CFG_DATA_W+:CFG_DATA_W];
    end
  end

  assign cfg_ack   = cfg_ack_any;
  assign cfg_err   = cfg_err_any;
  assign cfg_rdata = cfg_rdata_any;

  // ==========================================================================
  // Line ports: receive and parse
  // ==========================================================================
  wire [          P-1:0] rx_valid;
  wire [     P*BT_W-1:0] rx_beat;
  wire [          P-1:0] rx_vd_valid;
  wire [     P*VD_W-1:0] rx_vd;
  // frame starts and the start stamps of each port's last four frames, by
  // tag; order ports carry no feed, so theirs are not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          P-1:0] rx_sof;
  wire [P*4*STAMP_W-1:0] rx_sof_stamp;
  /* verilator lint_on UNUSEDSIGNAL */

  // Order ports never carry a feed, and frames that fail the IPv4 checks
  // are counted as bad by their verdict already.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          P-1:0] pa_feed_valid;
  wire [     P*BT_W-1:0] pa_feed_beat;
  wire [          P-1:0] pa_drop;
  wire [          P-1:0] rxmac_bad;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          P-1:0] pa_host_valid;
  wire [     P*BT_W-1:0] pa_host_beat;
  wire [          P-1:0] pa_vd_valid;
  wire [     P*VD_W-1:0] pa_vd;

  genvar port;
  generate
    for (port = 0; port < P; port = port + 1) begin : g_line
      // order ports carry exchange traffic only, never a feed
      wire line_match_en = (port < UT_FEED_PORTS) ? host_port_match_en[port] : 1'b0;

      ut_rxmac #(
          .PORT(port)
      ) u_rxmac (
          .clk          (clk),
          .rst_n        (top_rst_n),
          .soft_rst_i   (host_port_soft_rst[port]),
          .xg_rxd_i     (xgmii_rxd[port*32+:32]),
          .xg_rxc_i     (xgmii_rxc[port*4+:4]),
          .xg_rx_valid_i(xgmii_rx_valid[port]),
          .max_len_i    (host_port_max_len[port*16+:16]),
          .stamp_i      (time_stamp),
          .rx_valid_o   (rx_valid[port]),
          .rx_beat_o    (rx_beat[port*BT_W+:BT_W]),
          .rx_sof_o     (rx_sof[port]),
          .rx_vd_valid_o(rx_vd_valid[port]),
          .rx_vd_o      (rx_vd[port*VD_W+:VD_W]),
          .rx_frame_o   (rx_frame[port]),
          .rx_bad_o     (rxmac_bad[port]),
          .sof_stamp_o  (rx_sof_stamp[port*4*STAMP_W+:4*STAMP_W])
      );

      ut_parse #(
          .PORT(port)
      ) u_parse (
          .clk          (clk),
          .rst_n        (top_rst_n),
          .soft_rst_i   (host_port_soft_rst[port]),
          .rx_valid_i   (rx_valid[port]),
          .rx_beat_i    (rx_beat[port*BT_W+:BT_W]),
          .rx_vd_valid_i(rx_vd_valid[port]),
          .rx_vd_i      (rx_vd[port*VD_W+:VD_W]),
          .match_group_i(host_port_group[port*32+:32]),
          .match_udp_i  (host_port_udp[port*16+:16]),
          .match_en_i   (line_match_en),
          .feed_valid_o (pa_feed_valid[port]),
          .feed_beat_o  (pa_feed_beat[port*BT_W+:BT_W]),
          .host_valid_o (pa_host_valid[port]),
          .host_beat_o  (pa_host_beat[port*BT_W+:BT_W]),
          .vd_valid_o   (pa_vd_valid[port]),
          .vd_o         (pa_vd[port*VD_W+:VD_W]),
          .vd_bad_o     (rx_bad[port]),
          .drop_o       (pa_drop[port])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Verdict bus and frame starts
  // --------------------------------------------------------------------------
  // One register stage, so that the verdict of every port reaches every
  // order holder from a flop.
  reg [     P-1:0] vd_bus_valid;
  reg [P*VD_W-1:0] vd_bus;

  always @(posedge clk or negedge top_rst_n) begin
    if (!top_rst_n) begin
      vd_bus_valid <= {P{1'b0}};
      vd_bus       <= {(P * VD_W) {1'b0}};
    end else begin
      vd_bus_valid <= pa_vd_valid;
      vd_bus       <= pa_vd;
    end
  end

  wire [      UT_FEED_PORTS-1:0] fr_sof_valid;
  wire [UT_FEED_PORTS*TAG_W-1:0] fr_sof_tag;

  generate
    for (port = 0; port < UT_FEED_PORTS; port = port + 1) begin : g_sof
      assign fr_sof_valid[port] = rx_sof[port];
      assign fr_sof_tag[port*TAG_W+:TAG_W] = rx_beat[port*BT_W+BT_TAG_LSB+:TAG_W];
    end
  endgenerate

  // ==========================================================================
  // Feeds: arbitration, decode, book, triggers
  // ==========================================================================
  wire [           F-1:0] ad_valid;
  wire [           F-1:0] ad_ready;
  wire [      F*AD_W-1:0] ad;
  wire [      F*DF_W-1:0] dec_frame;
  wire [           F-1:0] dec_idle;
  wire [           F-1:0] mh_valid;
  wire [      F*MH_W-1:0] mh;
  wire [           F-1:0] is_valid;
  wire [      F*IS_W-1:0] is_rec;
  wire [     F*LANES-1:0] fl_valid;
  wire [F*LANES*FL_W-1:0] fl;
  wire [           F-1:0] me_valid;
  wire [      F*ME_W-1:0] me;
  // overflow pulses are covered by the gap events and refused book writes
  // by the command status
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           F-1:0] book_refused;
  wire [           F-1:0] arb_ovf;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           F-1:0] br_valid;
  wire [      F*BE_W-1:0] br;
  wire [           F-1:0] bm_valid;
  wire [      F*BE_W-1:0] bm;
  wire [           F-1:0] leg_rd_valid;
  wire [   F*INSTR_W-1:0] leg_rd_instr;
  wire [     F*LEG_W-1:0] leg_rd_data;
  wire [           F-1:0] leg_frame_new;
  wire [  F*SERIAL_W-1:0] leg_frame_serial;
  wire [    F*PORT_W-1:0] leg_frame_port;
  wire [     F*TAG_W-1:0] leg_frame_tag;
  wire [           F-1:0] leg_frame_settled;
  wire [          FW-1:0] ord_valid;
  wire [    FW*ORD_W-1:0] ord;

  genvar feed;
  generate
    for (feed = 0; feed < F; feed = feed + 1) begin : g_feed
      // the other feed's leg mirror answers this feed's leg reads
      localparam OTHER = (F > 1) ? (F - 1 - feed) : feed;

      // the quote build has no other feed for legs
      wire leg_stale = (F > 1) ? arb_stale[OTHER] : 1'b0;

      ut_arb #(
          .FEED(feed)
      ) u_arb (
          .clk           (clk),
          .rst_n         (top_rst_n),
          .ln_valid_i    (pa_feed_valid[2*feed+:2]),
          .ln_beat_i     (pa_feed_beat[2*feed*BT_W+:2*BT_W]),
          .ln_sof_stamp_i(rx_sof_stamp[2*feed*4*STAMP_W+:2*4*STAMP_W]),
          .ln_vd_valid_i (pa_vd_valid[2*feed+:2]),
          .ln_vd_i       (pa_vd[2*feed*VD_W+:2*VD_W]),
          .frame_i       (dec_frame[feed*DF_W+:DF_W]),
          .stamp_i       (time_stamp),
          .next_seq_wr_i (host_feed_next_seq_wr[feed]),
          .next_seq_i    (host_feed_next_seq),
          .hole_timeout_i(host_feed_hole_timeout[feed*32+:32]),
          .clear_valid_i (host_feed_clear_valid[feed]),
          .clear_i       (host_feed_clear),
          .ad_valid_o    (ad_valid[feed]),
          .ad_ready_i    (ad_ready[feed]),
          .ad_o          (ad[feed*AD_W+:AD_W]),
          .next_seq_o    (arb_next_seq[feed*SEQ_W+:SEQ_W]),
          .dup_o         (arb_dup[feed]),
          .ovf_o         (arb_ovf[feed]),
          .stale_o       (arb_stale[feed]),
          .stale_gen_o   (arb_stale_gen[feed*GEN_W+:GEN_W]),
          .dead_o        (arb_dead[feed*2+:2]),
          .gap_o         (arb_gap[feed]),
          .gap_first_o   (arb_gap_first[feed*SEQ_W+:SEQ_W]),
          .gap_last_o    (arb_gap_last[feed*SEQ_W+:SEQ_W]),
          .ev_valid_o    (arb_ev_valid[feed]),
          .ev_o          (arb_ev[feed*EV_W+:EV_W])
      );

      ut_dec #(
          .FEED(feed)
      ) u_dec (
          .clk        (clk),
          .rst_n      (top_rst_n),
          .ad_valid_i (ad_valid[feed]),
          .ad_ready_o (ad_ready[feed]),
          .ad_i       (ad[feed*AD_W+:AD_W]),
          .stamp_i    (time_stamp),
          .age_limit_i(host_feed_age_limit[feed*16+:16]),
          .cfg_req_i  (cfg_req),
          .cfg_i      (cfg),
          .cfg_ack_o  (dec_cfg_ack[feed]),
          .cfg_err_o  (dec_cfg_err[feed]),
          .cfg_rdata_o(dec_cfg_rdata[feed*CFG_DATA_W+:CFG_DATA_W]),
          .frame_o    (dec_frame[feed*DF_W+:DF_W]),
          .idle_o     (dec_idle[feed]),
          .mh_valid_o (mh_valid[feed]),
          .mh_o       (mh[feed*MH_W+:MH_W]),
          .is_valid_o (is_valid[feed]),
          .is_o       (is_rec[feed*IS_W+:IS_W]),
          .fl_valid_o (fl_valid[feed*LANES+:LANES]),
          .fl_o       (fl[feed*LANES*FL_W+:LANES*FL_W]),
          .me_valid_o (me_valid[feed]),
          .me_o       (me[feed*ME_W+:ME_W]),
          .msg_o      (dec_msg[feed]),
          .unknown_o  (dec_unknown[feed]),
          .trunc_o    (dec_trunc[feed]),
          .age_o      (dec_age[feed])
      );

      ut_book #(
          .FEED(feed)
      ) u_book (
          .clk                (clk),
          .rst_n              (top_rst_n),
          .mh_valid_i         (mh_valid[feed]),
          .mh_i               (mh[feed*MH_W+:MH_W]),
          .is_valid_i         (is_valid[feed]),
          .is_i               (is_rec[feed*IS_W+:IS_W]),
          .fl_valid_i         (fl_valid[feed*LANES+:LANES]),
          .fl_i               (fl[feed*LANES*FL_W+:LANES*FL_W]),
          .me_valid_i         (me_valid[feed]),
          .me_i               (me[feed*ME_W+:ME_W]),
          .cfg_req_i          (cfg_req),
          .cfg_i              (cfg),
          .cfg_ack_o          (book_cfg_ack[feed]),
          .cfg_err_o          (book_cfg_err[feed]),
          .cfg_rdata_o        (book_cfg_rdata[feed*CFG_DATA_W+:CFG_DATA_W]),
          .br_valid_o         (br_valid[feed]),
          .br_o               (br[feed*BE_W+:BE_W]),
          .bm_valid_o         (bm_valid[feed]),
          .bm_o               (bm[feed*BE_W+:BE_W]),
          .leg_rd_valid_i     (leg_rd_valid[OTHER]),
          .leg_rd_instr_i     (leg_rd_instr[OTHER*INSTR_W+:INSTR_W]),
          .leg_rd_data_o      (leg_rd_data[feed*LEG_W+:LEG_W]),
          .leg_frame_new_o    (leg_frame_new[feed]),
          .leg_frame_serial_o (leg_frame_serial[feed*SERIAL_W+:SERIAL_W]),
          .leg_frame_port_o   (leg_frame_port[feed*PORT_W+:PORT_W]),
          .leg_frame_tag_o    (leg_frame_tag[feed*TAG_W+:TAG_W]),
          .leg_frame_settled_o(leg_frame_settled[feed]),
          .oor_o              (book_oor[feed]),
          .refused_o          (book_refused[feed])
      );

      ut_trg #(
          .FEED(feed)
      ) u_trg (
          .clk                (clk),
          .rst_n              (top_rst_n),
          .mh_valid_i         (mh_valid[feed]),
          .mh_i               (mh[feed*MH_W+:MH_W]),
          .is_valid_i         (is_valid[feed]),
          .is_i               (is_rec[feed*IS_W+:IS_W]),
          .fl_valid_i         (fl_valid[feed*LANES+:LANES]),
          .fl_i               (fl[feed*LANES*FL_W+:LANES*FL_W]),
          .me_valid_i         (me_valid[feed]),
          .me_i               (me[feed*ME_W+:ME_W]),
          .dec_idle_i         (dec_idle[feed]),
          .br_valid_i         (br_valid[feed]),
          .br_i               (br[feed*BE_W+:BE_W]),
          .bm_valid_i         (bm_valid[feed]),
          .bm_i               (bm[feed*BE_W+:BE_W]),
          .leg_rd_valid_o     (leg_rd_valid[feed]),
          .leg_rd_instr_o     (leg_rd_instr[feed*INSTR_W+:INSTR_W]),
          .leg_rd_data_i      (leg_rd_data[OTHER*LEG_W+:LEG_W]),
          .leg_frame_new_i    (leg_frame_new[OTHER]),
          .leg_frame_serial_i (leg_frame_serial[OTHER*SERIAL_W+:SERIAL_W]),
          .leg_frame_port_i   (leg_frame_port[OTHER*PORT_W+:PORT_W]),
          .leg_frame_tag_i    (leg_frame_tag[OTHER*TAG_W+:TAG_W]),
          .leg_frame_settled_i(leg_frame_settled[OTHER]),
          .leg_stale_i        (leg_stale),
          .stale_i            (arb_stale[feed]),
          .fr_sof_valid_i     (fr_sof_valid),
          .fr_sof_tag_i       (fr_sof_tag),
          .vd_valid_i         (vd_bus_valid),
          .vd_i               (vd_bus),
          .bank_req_i         (host_bank_req),
          .bank_o             (trg_bank[feed*S+:S]),
          .row_base_i         (host_strat_row_base),
          .row_count_i        (host_strat_row_count),
          .cfg_req_i          (cfg_req),
          .cfg_i              (cfg),
          .cfg_ack_o          (trg_cfg_ack[feed]),
          .cfg_err_o          (trg_cfg_err[feed]),
          .cfg_rdata_o        (trg_cfg_rdata[feed*CFG_DATA_W+:CFG_DATA_W]),
          .ord_valid_o        (ord_valid[feed*UT_WAYS+:UT_WAYS]),
          .ord_o              (ord[feed*UT_WAYS*ORD_W+:UT_WAYS*ORD_W]),
          .extra_o            (trg_extra[feed*S*WAY_CNT_W+:S*WAY_CNT_W]),
          .leg_miss_o         (trg_leg_miss[feed*S*WAY_CNT_W+:S*WAY_CNT_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Risk and scheduling
  // ==========================================================================
  wire [          S-1:0] pass_valid;
  wire [    S*ORD_W-1:0] pass;
  wire [            O:0] rel_valid;
  wire [(O+1)*REL_W-1:0] rel;
  wire                   rel_ready;
  wire [          S-1:0] sq_credit;
  wire [          O-1:0] txb_ready;
  wire [          O-1:0] gr_valid;
  wire [     O*GR_W-1:0] gr;
  wire [          O-1:0] host_req;
  wire [          O-1:0] host_on_session;
  wire [          O-1:0] host_retx;
  wire [O*SESSION_W-1:0] host_session;

  ut_risk u_risk (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .ord_valid_i   (ord_valid),
      .ord_i         (ord),
      .max_qty_i     (host_strat_max_qty),
      .max_notional_i(host_strat_max_notional),
      .band_i        (host_strat_band),
      .max_exposure_i(host_strat_max_exposure),
      .max_position_i(host_strat_max_position),
      .bucket_rate_i (host_strat_bucket_rate),
      .bucket_depth_i(host_strat_bucket_depth),
      .kill_i        (host_strat_kill),
      .vd_valid_i    (vd_bus_valid),
      .vd_i          (vd_bus),
      .sq_credit_i   (sq_credit),
      .rel_valid_i   (rel_valid),
      .rel_i         (rel),
      .rel_ready_o   (rel_ready),
      .cfg_req_i     (cfg_req),
      .cfg_i         (cfg),
      .cfg_ack_o     (risk_cfg_ack),
      .cfg_err_o     (risk_cfg_err),
      .cfg_rdata_o   (risk_cfg_rdata),
      .pass_valid_o  (pass_valid),
      .pass_o        (pass),
      .rj_valid_o    (risk_rj_valid),
      .rj_o          (risk_rj)
  );

  ut_sched u_sched (
      .clk              (clk),
      .rst_n            (top_rst_n),
      .pass_valid_i     (pass_valid),
      .pass_i           (pass),
      .session_i        (host_strat_session),
      .weight_i         (host_strat_weight),
      .ttl_i            (host_strat_ttl),
      .share_rate_i     (host_strat_share_rate),
      .share_depth_i    (host_strat_share_depth),
      .sess_rate_i      (host_sess_rate),
      .sess_depth_i     (host_sess_depth),
      .sess_hold_i      (host_sess_hold),
      .kill_i           (host_strat_kill),
      .stamp_i          (time_stamp),
      .vd_valid_i       (vd_bus_valid),
      .vd_i             (vd_bus),
      .host_req_i       (host_req),
      .host_on_session_i(host_on_session),
      .host_retx_i      (host_retx),
      .host_session_i   (host_session),
      .txb_ready_i      (txb_ready),
      .gr_valid_o       (gr_valid),
      .gr_o             (gr),
      .rj_valid_o       (sched_rj_valid),
      .rj_o             (sched_rj),
      .rel_valid_o      (rel_valid[O]),
      .rel_o            (rel[O*REL_W+:REL_W]),
      .rel_ready_i      (rel_ready),
      .sq_credit_o      (sq_credit),
      .sess_grant_o     (sched_sess_grant)
  );

  // ==========================================================================
  // Transmit and host frame streams
  // ==========================================================================
  wire [   P-1:0] hs_valid;
  wire [   P-1:0] hs_ready;
  wire [    63:0] hs_data;
  wire [     7:0] hs_keep;
  wire            hs_last;
  wire [HT_W-1:0] hs_user;

  ut_host_tx u_host_tx (
      .clk          (clk),
      .rst_n        (top_rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .hs_valid_o   (hs_valid),
      .hs_data_o    (hs_data),
      .hs_keep_o    (hs_keep),
      .hs_last_o    (hs_last),
      .hs_user_o    (hs_user),
      .hs_ready_i   (hs_ready)
  );

  ut_host_rx u_host_rx (
      .clk          (clk),
      .rst_n        (top_rst_n),
      .soft_rst_i   (host_port_soft_rst),
      .hrx_valid_i  (pa_host_valid),
      .hrx_beat_i   (pa_host_beat),
      .vd_valid_i   (pa_vd_valid),
      .vd_i         (pa_vd),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .drop_o       (hrx_drop)
  );

  // feed ports send host frames only, so their release, request and ready
  // are not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          P-1:0] txb_rel_valid;
  wire [    P*REL_W-1:0] txb_rel;
  wire [          P-1:0] txb_ready_all;
  wire [          P-1:0] txb_host_req;
  wire [          P-1:0] txb_host_on_session;
  wire [          P-1:0] txb_host_retx;
  wire [P*SESSION_W-1:0] txb_host_session;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (port = 0; port < P; port = port + 1) begin : g_tx
      wire            port_gr_valid;
      wire [GR_W-1:0] port_gr;

      if (port >= UT_FEED_PORTS) begin : g_order
        localparam ORDER = port - UT_FEED_PORTS;

        assign port_gr_valid = gr_valid[ORDER];
        assign port_gr = gr[ORDER*GR_W+:GR_W];
        assign txb_ready[ORDER] = txb_ready_all[port];
        assign rel_valid[ORDER] = txb_rel_valid[port];
        assign rel[ORDER*REL_W+:REL_W] = txb_rel[port*REL_W+:REL_W];
        assign host_req[ORDER] = txb_host_req[port];
        assign host_on_session[ORDER] = txb_host_on_session[port];
        assign host_retx[ORDER] = txb_host_retx[port];
        assign host_session[ORDER*SESSION_W+:SESSION_W] =
            txb_host_session[port*SESSION_W+:SESSION_W];
      end else begin : g_feed_line
        assign port_gr_valid = 1'b0;
        assign port_gr       = {GR_W{1'b0}};
      end

      ut_txb #(
          .PORT(port)
      ) u_txb (
          .clk              (clk),
          .rst_n            (top_rst_n),
          .soft_rst_i       (host_port_soft_rst[port]),
          .stamp_i          (time_stamp),
          .gr_valid_i       (port_gr_valid),
          .gr_i             (port_gr),
          .ready_o          (txb_ready_all[port]),
          .vd_valid_i       (vd_bus_valid),
          .vd_i             (vd_bus),
          .xg_txd_o         (xgmii_txd[port*32+:32]),
          .xg_txc_o         (xgmii_txc[port*4+:4]),
          .xg_tx_ready_i    (xgmii_tx_ready[port]),
          .hs_valid_i       (hs_valid[port]),
          .hs_ready_o       (hs_ready[port]),
          .hs_data_i        (hs_data),
          .hs_keep_i        (hs_keep),
          .hs_last_i        (hs_last),
          .hs_user_i        (hs_user),
          .host_req_o       (txb_host_req[port]),
          .host_session_o   (txb_host_session[port*SESSION_W+:SESSION_W]),
          .host_on_session_o(txb_host_on_session[port]),
          .host_retx_o      (txb_host_retx[port]),
          .refused_o        (txb_refused[port]),
          .cfg_req_i        (cfg_req),
          .cfg_i            (cfg),
          .cfg_ack_o        (txb_cfg_ack[port]),
          .cfg_err_o        (txb_cfg_err[port]),
          .cfg_rdata_o      (txb_cfg_rdata[port*CFG_DATA_W+:CFG_DATA_W]),
          .stx_valid_o      (stx_valid[port]),
          .stx_o            (stx[port*STX_W+:STX_W]),
          .rel_valid_o      (txb_rel_valid[port]),
          .rel_o            (txb_rel[port*REL_W+:REL_W]),
          .lf_valid_o       (lf_valid[port]),
          .lf_o             (lf[port*EV_W+:EV_W]),
          .tx_frame_o       (tx_frame[port])
      );
    end
  endgenerate

endmodule
