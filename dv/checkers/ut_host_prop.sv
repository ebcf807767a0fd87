// ============================================================================
// ut_host_prop.sv : strategy isolation at the register port
// ============================================================================

module ut_host_prop (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awuser,
    host_wr_en,
    host_wr_window,
    host_wr_word,
    host_ring_base,
    host_ring_log2,
    host_ring_tail,
    host_ring_enable,
    host_ring_error_set,
    host_strat_late_fail,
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
    strat_ttl_o,
    strat_share_rate_o,
    strat_share_depth_o,
    strat_kill_o,
    bank_req_o,
    port_soft_rst_o,
    cfg_req_o,
    cfg_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam WIN_W = AXIL_ADDR_W - WINDOW_SHIFT;
  localparam RINGS = UT_STRATS + UT_SESSIONS;
  localparam WORD_W = WINDOW_SHIFT - 2;

  input logic clk;
  input logic rst_n;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  input logic [AXIL_USER_W-1:0] s_axil_awuser;
  input logic host_wr_en;
  input logic [WIN_W-1:0] host_wr_window;
  input logic [WORD_W-1:0] host_wr_word;
  input logic [RINGS*64-1:0] host_ring_base;
  input logic [RINGS*5-1:0] host_ring_log2;
  input logic [RINGS*16-1:0] host_ring_tail;
  input logic [RINGS-1:0] host_ring_enable;
  input logic [RINGS-1:0] host_ring_error_set;
  input logic [UT_STRATS-1:0] host_strat_late_fail;
  input logic [UT_STRATS*SESSION_W-1:0] strat_session_o;
  input logic [UT_STRATS*3-1:0] strat_weight_o;
  input logic [UT_STRATS*ROW_W-1:0] strat_row_base_o;
  input logic [UT_STRATS*(ROW_W+1)-1:0] strat_row_count_o;
  input logic [UT_STRATS*32-1:0] strat_max_qty_o;
  input logic [UT_STRATS*64-1:0] strat_max_notional_o;
  input logic [UT_STRATS*32-1:0] strat_band_o;
  input logic [UT_STRATS*32-1:0] strat_max_exposure_o;
  input logic [UT_STRATS*32-1:0] strat_max_position_o;
  input logic [UT_STRATS*32-1:0] strat_bucket_rate_o;
  input logic [UT_STRATS*16-1:0] strat_bucket_depth_o;
  input logic [UT_STRATS*16-1:0] strat_ttl_o;
  input logic [UT_STRATS*32-1:0] strat_share_rate_o;
  input logic [UT_STRATS*16-1:0] strat_share_depth_o;
  input logic [UT_STRATS-1:0] strat_kill_o;
  input logic [UT_STRATS-1:0] bank_req_o;
  input logic [UT_PORTS-1:0] port_soft_rst_o;
  input logic cfg_req_o;
  input logic [CFG_W-1:0] cfg_o;

  // --------------------------------------------------------------------------
  // Address and user of the write in flight
  // --------------------------------------------------------------------------
  logic [WIN_W-1:0] prop_aw_window_q;
  logic [AXIL_USER_W-1:0] prop_aw_user_q;
  logic [UT_STRATS-1:0] prop_cmd_written_q;

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      prop_aw_window_q <= s_axil_awaddr[AXIL_ADDR_W-1:WINDOW_SHIFT];
      prop_aw_user_q   <= s_axil_awuser;
    end
  end

  // Comparisons with the last cycle start in the second cycle after reset,
  // so that no history reaches back into reset.
  logic [1:0] prop_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prop_live_q <= 2'b00;
    end else begin
      prop_live_q <= {prop_live_q[0], 1'b1};
    end
  end

  wire prop_live = prop_live_q[1];
  wire prop_admin = prop_aw_user_q[AXIL_USER_ADMIN];
  wire [STRAT_W-1:0] prop_id = prop_aw_user_q[STRAT_W-1:0];
  wire prop_global_write = host_wr_en && (host_wr_window == {WIN_W{1'b0}});

  // --------------------------------------------------------------------------
  // Firewall
  // --------------------------------------------------------------------------
  a_write_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_wr_en |-> (host_wr_window == prop_aw_window_q));

  a_write_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_wr_en |-> (host_wr_window == {WIN_W{1'b0}}) ? prop_admin :
          ({1'b0, host_wr_window} <= UT_STRATS) && (host_wr_window == prop_id + 1'b1));

  // --------------------------------------------------------------------------
  // Each strategy's own state
  // --------------------------------------------------------------------------
  genvar s;
  generate
    for (s = 0; s < UT_STRATS; s = s + 1) begin : g_strat
      wire own_write = host_wr_en && (host_wr_window == s + 1);
      wire own_command = own_write && (host_wr_word == REG_CMD[WINDOW_SHIFT-1:2]);
      wire [SESSION_W+3+ROW_W+ROW_W+1+32*8+64+16*3-1:0] config_now = {
        strat_session_o[s*SESSION_W+:SESSION_W],
        strat_weight_o[s*3+:3],
        strat_row_base_o[s*ROW_W+:ROW_W],
        strat_row_count_o[s*(ROW_W+1)+:ROW_W+1],
        strat_max_qty_o[s*32+:32],
        strat_max_notional_o[s*64+:64],
        strat_band_o[s*32+:32],
        strat_max_exposure_o[s*32+:32],
        strat_max_position_o[s*32+:32],
        strat_bucket_rate_o[s*32+:32],
        strat_bucket_depth_o[s*16+:16],
        strat_ttl_o[s*16+:16],
        strat_share_rate_o[s*32+:32],
        strat_share_depth_o[s*16+:16]
      };

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prop_cmd_written_q[s] <= 1'b0;
        end else if (own_command) begin
          prop_cmd_written_q[s] <= 1'b1;
        end
      end

      // history of the last cycle
      logic [84:0] ring_q;
      logic enable_q;
      logic bank_q;
      logic [$bits(config_now)-1:0] config_q;
      logic kill_q;
      logic own_write_q;
      logic error_q;
      logic global_write_q;
      logic late_fail_q;

      always_ff @(posedge clk) begin
        ring_q         <= {host_ring_base[s*64+:64], host_ring_log2[s*5+:5], host_ring_tail[s*16+:16]};
        enable_q       <= host_ring_enable[s];
        bank_q         <= bank_req_o[s];
        config_q       <= config_now;
        kill_q         <= strat_kill_o[s];
        own_write_q    <= own_write;
        error_q        <= host_ring_error_set[s];
        global_write_q <= prop_global_write;
        late_fail_q    <= host_strat_late_fail[s];
      end

      a_ring_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          prop_live && ({host_ring_base[s*64+:64], host_ring_log2[s*5+:5], host_ring_tail[s*16+:16]}
          != ring_q) |-> own_write_q);

      a_ring_enable_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          prop_live && (host_ring_enable[s] != enable_q) |-> own_write_q || error_q);

      a_bank_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          prop_live && (bank_req_o[s] != bank_q) |-> own_write_q);

      a_config_admin :
      assert property (@(posedge clk) disable iff (!rst_n)
          prop_live && (config_now != config_q) |-> global_write_q);

      a_kill_admin :
      assert property (@(posedge clk) disable iff (!rst_n)
          prop_live && (strat_kill_o[s] != kill_q) |-> global_write_q || late_fail_q);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Port soft resets
  // --------------------------------------------------------------------------
  // PORT_RESET loads a cycle early, so it changes in the cycle its write is
  // performed.
  logic [UT_PORTS-1:0] prop_port_reset_q;

  always_ff @(posedge clk) begin
    prop_port_reset_q <= port_soft_rst_o;
  end

  a_port_reset_admin :
  assert property (@(posedge clk) disable iff (!rst_n)
      prop_live && (port_soft_rst_o != prop_port_reset_q) |->
      prop_global_write && prop_admin && (host_wr_word == REG_PORT_RESET[WINDOW_SHIFT-1:2]));

  // --------------------------------------------------------------------------
  // Table commands carry their window's ID
  // --------------------------------------------------------------------------
  a_command_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_req_o && !cfg_o[CFG_ADMIN] |->
      (cfg_o[CFG_STRAT_LSB+:STRAT_W] < UT_STRATS) &&
      prop_cmd_written_q[cfg_o[CFG_STRAT_LSB+:STRAT_W]]);

endmodule

bind ut_host ut_host_prop ut_host_prop_i (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axil_awvalid      (s_axil_awvalid),
    .s_axil_awready      (s_axil_awready),
    .s_axil_awaddr       (s_axil_awaddr),
    .s_axil_awuser       (s_axil_awuser),
    .host_wr_en          (host_wr_en),
    .host_wr_window      (host_wr_window),
    .host_wr_word        (host_wr_word),
    .host_ring_base      (host_ring_base),
    .host_ring_log2      (host_ring_log2),
    .host_ring_tail      (host_ring_tail),
    .host_ring_enable    (host_ring_enable),
    .host_ring_error_set (host_ring_error_set),
    .host_strat_late_fail(host_strat_late_fail),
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
    .strat_ttl_o         (strat_ttl_o),
    .strat_share_rate_o  (strat_share_rate_o),
    .strat_share_depth_o (strat_share_depth_o),
    .strat_kill_o        (strat_kill_o),
    .bank_req_o          (bank_req_o),
    .port_soft_rst_o     (port_soft_rst_o),
    .cfg_req_o           (cfg_req_o),
    .cfg_o               (cfg_o)
);
