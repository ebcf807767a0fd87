// ============================================================================
// ut_host_chk.sv : ut_host bound assertions
// ============================================================================

module ut_host_chk (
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
    feed_clear_valid_o,
    lf_valid_i,
    lf_i,
    risk_rj_valid_i,
    risk_rj_i,
    sched_rj_valid_i,
    sched_rj_i,
    strat_extra_i,
    strat_leg_miss_i,
    host_wr_en,
    host_rd_en,
    host_fw_refused,
    host_strat_pending,
    host_strat_slot_busy
);

`include "ut_build.vh"
`include "ut_defs.vh"

  input logic clk;
  input logic rst_n;

  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  input logic [AXIL_USER_W-1:0] s_axil_awuser;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [31:0] s_axil_wdata;
  input logic [3:0] s_axil_wstrb;
  input logic s_axil_bvalid;
  input logic s_axil_bready;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_arvalid;
  input logic s_axil_arready;
  input logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  input logic [AXIL_USER_W-1:0] s_axil_aruser;
  input logic s_axil_rvalid;
  input logic s_axil_rready;
  input logic [31:0] s_axil_rdata;
  input logic [1:0] s_axil_rresp;

  input logic cfg_req_o;
  input logic [CFG_W-1:0] cfg_o;
  input logic cfg_ack_i;
  input logic cfg_err_i;
  input logic [CFG_DATA_W-1:0] cfg_rdata_i;

  input logic [UT_PORTS-1:0] port_soft_rst_o;
  input logic [UT_PORTS*16-1:0] port_max_len_o;
  input logic [UT_PORTS*32-1:0] port_group_o;
  input logic [UT_PORTS*16-1:0] port_udp_o;
  input logic [UT_PORTS-1:0] port_match_en_o;
  input logic [UT_FEEDS-1:0] feed_next_seq_wr_o;
  input logic [SEQ_W-1:0] feed_next_seq_o;
  input logic [UT_FEEDS*16-1:0] feed_age_limit_o;
  input logic [UT_FEEDS*32-1:0] feed_hole_timeout_o;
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
  input logic [UT_STRATS-1:0] strat_kill_o;
  input logic [UT_STRATS-1:0] bank_req_o;
  input logic [31:0] time_incr_o;
  input logic time_adjust_valid_o;
  input logic [63:0] time_adjust_o;

  input logic [UT_FEEDS*UT_STRATS-1:0] bank_i;
  input logic [UT_FEEDS*SEQ_W-1:0] feed_next_seq_i;
  input logic [63:0] time_now_i;
  input logic [STAMP_W-1:0] time_stamp_i;

  input logic [UT_PORTS-1:0] rx_frame_i;
  input logic [UT_PORTS-1:0] rx_bad_i;
  input logic [UT_PORTS-1:0] tx_frame_i;
  input logic [UT_FEEDS-1:0] feed_msg_i;
  input logic [UT_FEEDS-1:0] feed_dup_i;
  input logic [UT_FEEDS-1:0] feed_oor_i;
  input logic [UT_FEEDS-1:0] feed_clear_valid_o;
  input logic [UT_PORTS-1:0] lf_valid_i;
  input logic [UT_PORTS*EV_W-1:0] lf_i;
  input logic [UT_STRATS*UT_FEEDS-1:0] risk_rj_valid_i;
  input logic [UT_STRATS*UT_FEEDS*RJ_W-1:0] risk_rj_i;
  input logic [UT_STRATS-1:0] sched_rj_valid_i;
  input logic [UT_STRATS*RJ_W-1:0] sched_rj_i;
  input logic [UT_FEEDS*UT_STRATS*WAY_CNT_W-1:0] strat_extra_i;
  input logic [UT_FEEDS*UT_STRATS*WAY_CNT_W-1:0] strat_leg_miss_i;

  input logic host_wr_en;
  input logic host_rd_en;
  input logic [1:0] host_fw_refused;
  input logic [UT_STRATS-1:0] host_strat_pending;
  input logic [UT_STRATS-1:0] host_strat_slot_busy;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ==========================================================================
  // Transfer bookkeeping
  // ==========================================================================
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + (s_axil_awvalid && s_axil_awready);
      w_count  <= w_count + (s_axil_wvalid && s_axil_wready);
      b_count  <= b_count + (s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + (s_axil_arvalid && s_axil_arready);
      r_count  <= r_count + (s_axil_rvalid && s_axil_rready);
    end
  end

  function automatic logic unit_exists(logic [4:0] unit);
    int number = int'(unit);
    return (number >= CFG_UNIT_DEC && number < CFG_UNIT_DEC + UT_FEEDS) ||
        (number >= CFG_UNIT_BOOK && number < CFG_UNIT_BOOK + UT_FEEDS) ||
        (number >= CFG_UNIT_TRG && number < CFG_UNIT_TRG + UT_FEEDS) ||
        (number == CFG_UNIT_RISK) || (number == CFG_UNIT_TIME) ||
        (number >= CFG_UNIT_TXB + UT_FEED_PORTS && number < CFG_UNIT_TXB + UT_PORTS);
  endfunction

  function automatic logic strat_may_use(logic [4:0] unit, logic [3:0] table_id);
    int number = int'(unit);
    if (number >= CFG_UNIT_TRG && number < CFG_UNIT_TRG + UT_FEEDS) begin
      return table_id == TBL_TRG_SLOT || table_id == TBL_TRG_ARM;
    end
    if (unit == CFG_UNIT_TIME) return table_id == TBL_TIME_HIST;
    return unit == CFG_UNIT_RISK && table_id == TBL_RISK_SLOT;
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("ut_host: ready high in reset");

  a_no_response_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_bvalid && !s_axil_rvalid && !cfg_req_o)
  else $error("ut_host: response or request in reset");

  // ==========================================================================
  // AXI4-Lite responses
  // ==========================================================================
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("ut_host: write response dropped or changed before bready");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp))
  else $error("ut_host: read response dropped or changed before rready");

  a_b_after_aw_and_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> (b_count < aw_count) && (b_count < w_count))
  else $error("ut_host: write response without address and data");

  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> r_count < ar_count)
  else $error("ut_host: read response without address");

  a_write_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_count - b_count <= 2) && (w_count - b_count <= 2))
  else $error("ut_host: more than one write held behind the response");

  a_read_depth :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count - r_count <= 2)
  else $error("ut_host: more than one read held behind the response");

  a_resp_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid |-> s_axil_bresp inside {RESP_OKAY, RESP_SLVERR}) and
      (s_axil_rvalid |-> s_axil_rresp inside {RESP_OKAY, RESP_SLVERR}))
  else $error("ut_host: response code other than OKAY or SLVERR");

  a_refused_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rresp == RESP_SLVERR |-> s_axil_rdata == 32'd0)
  else $error("ut_host: refused read returned data");

  a_refused_not_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(host_wr_en && host_fw_refused[0]) && !(host_rd_en && host_fw_refused[1]))
  else $error("ut_host: refused access reached the registers");

  // ==========================================================================
  // Read spacing
  // ==========================================================================
  // The counters' pending counts are sized for a host flush in at most one
  // cycle of three. The read channel gives that spacing, because a read
  // starts only after the previous response has been loaded and accepted,
  // which takes two cycles at least.
  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ut_host.u_axil.host_rd_go |->
      !$past(ut_host.u_axil.host_rd_go) && !$past(ut_host.u_axil.host_rd_go, 2))
  else $error("ut_host: register reads less than three cycles apart");

  a_counter_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ut_host.u_cnt.rd_en_i |-> !$past(ut_host.u_cnt.rd_en_i) && !$past(ut_host.u_cnt.rd_en_i, 2))
  else $error("ut_host: counter reads less than three cycles apart");

  // ==========================================================================
  // Configuration bus
  // ==========================================================================
  a_cfg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_req_o && !cfg_ack_i |=> cfg_req_o && $stable(cfg_o))
  else $error("ut_host: configuration request dropped or changed before acknowledge");

  a_cfg_drop :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_req_o && cfg_ack_i |=> !cfg_req_o)
  else $error("ut_host: configuration request held after acknowledge");

  a_cfg_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack_i |-> cfg_req_o)
  else $error("ut_host: acknowledge without request");

  a_cfg_unit_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_req_o |-> unit_exists(cfg_o[CFG_UNIT_LSB+:5]))
  else $error("ut_host: request to a unit absent from this build");

  a_cfg_strat_rights :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_req_o && !cfg_o[CFG_ADMIN] |->
      strat_may_use(cfg_o[CFG_UNIT_LSB+:5], cfg_o[CFG_TABLE_LSB+:4]) &&
      (int'(cfg_o[CFG_STRAT_LSB+:STRAT_W]) < UT_STRATS))
  else $error("ut_host: strategy request outside its rights");

  a_cfg_admin_strat :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_req_o && cfg_o[CFG_ADMIN] |-> cfg_o[CFG_STRAT_LSB+:STRAT_W] == '0)
  else $error("ut_host: admin request names a strategy");

  // ==========================================================================
  // Banks and pulses
  // ==========================================================================
  a_switch_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> ((bank_req_o ^ $past(bank_req_o)) & $past(host_strat_pending | host_strat_slot_busy)) == '0)
  else $error("ut_host: bank switch while pending or during a slot write");

  a_adjust_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) time_adjust_valid_o |=> !time_adjust_valid_o)
  else $error("ut_host: time adjustment held for more than one cycle");

  a_next_seq_one_feed :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(feed_next_seq_wr_o))
  else $error("ut_host: next sequence written to two feeds");

  a_next_seq_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) |feed_next_seq_wr_o |=> feed_next_seq_wr_o == '0)
  else $error("ut_host: next sequence write held for more than one cycle");

  a_clear_one_feed :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(feed_clear_valid_o))
  else $error("ut_host: feed clear sent to two feeds");

  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) |feed_clear_valid_o |=> feed_clear_valid_o == '0)
  else $error("ut_host: feed clear held for more than one cycle");

  // ==========================================================================
  // Reject lanes
  // ==========================================================================
  // The event staging wires the slot of a reason only to the lanes that can
  // carry it, so a reject of any other reason would be lost uncounted.
  for (genvar s = 0; s < UT_STRATS; s++) begin : g_reject_lane
    for (genvar lane = 0; lane < UT_FEEDS; lane++) begin : g_risk
      localparam logic [15:0] ALLOWED = (lane == 0) ? RJ_RISK_REASONS : RJ_EARLY_REASONS;

      a_risk_reason :
      assert property (@(posedge clk) disable iff (!rst_n)
          risk_rj_valid_i[s*UT_FEEDS+lane] |->
          ALLOWED[risk_rj_i[(s*UT_FEEDS+lane)*RJ_W+RJ_REASON_LSB+:4]])
      else $error("ut_host: strategy %0d risk lane %0d carries a reason it never gives", s, lane);
    end

    a_sched_reason :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_rj_valid_i[s] |-> RJ_SCHED_REASONS[sched_rj_i[s*RJ_W+RJ_REASON_LSB+:4]])
    else $error("ut_host: strategy %0d scheduler lane carries a reason it never gives", s);
  end

  // ==========================================================================
  // Kill on late fail
  // ==========================================================================
  for (genvar s = 0; s < UT_STRATS; s++) begin : g_kill
    logic late;
    always_comb begin
      late = 1'b0;
      for (int p = UT_FEED_PORTS; p < UT_PORTS; p++) begin
        if (lf_valid_i[p] && int'(lf_i[p*EV_W+EV_STRAT_LSB+:STRAT_W]) == s) late = 1'b1;
      end
    end

    a_kill_on_late_fail :
    assert property (@(posedge clk) disable iff (!rst_n)
        late && ut_host.u_limits.g_strat[s].kill_q[KILL_LATE_FAIL] |=> strat_kill_o[s])
    else $error("ut_host: late fail with kill on late fail left strategy %0d running", s);
  end

endmodule

bind ut_host ut_host_chk ut_host_chk_i (.*);
