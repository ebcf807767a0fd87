// ============================================================================
// ut_txb_chk.sv : transmit builder port assertions
// ============================================================================

module ut_txb_chk #(
    parameter PORT = 0
) (
    clk,
    rst_n,
    soft_rst_i,
    gr_valid_i,
    gr_i,
    ready_o,
    xg_txd_o,
    xg_txc_o,
    xg_tx_ready_i,
    cfg_req_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    stx_valid_o,
    stx_o,
    rel_valid_o,
    tx_frame_o,
    txb_reserve_open_q,
    txb_take
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic soft_rst_i;
  input logic gr_valid_i;
  input logic [GR_W-1:0] gr_i;
  input logic ready_o;
  input logic [31:0] xg_txd_o;
  input logic [3:0] xg_txc_o;
  input logic xg_tx_ready_i;
  input logic cfg_req_i;
  input logic cfg_ack_o;
  input logic cfg_err_o;
  input logic [CFG_DATA_W-1:0] cfg_rdata_o;
  input logic stx_valid_o;
  input logic [STX_W-1:0] stx_o;
  input logic rel_valid_o;
  input logic tx_frame_o;
  input logic txb_reserve_open_q;
  input logic txb_take;

  localparam SPP = UT_SESSIONS / UT_ORDER_PORTS;
  localparam SBASE = (PORT >= UT_FEED_PORTS) ? (PORT - UT_FEED_PORTS) * SPP : 0;

  wire [SESSION_W-1:0] chk_session = gr_i[GR_SESSION_LSB+:SESSION_W];

  // --------------------------------------------------------------------------
  // Grant handshake
  // --------------------------------------------------------------------------
  // The scheduler grants only a port that shows ready.
  a_grant_ready :
  assert property (@(posedge clk) disable iff (!rst_n) gr_valid_i |-> ready_o);

  a_ready_falls :
  assert property (@(posedge clk) disable iff (!rst_n) gr_valid_i |=> !ready_o);

  a_grant_session :
  assert property (@(posedge clk) disable iff (!rst_n)
      gr_valid_i |-> (chk_session >= SBASE) && (chk_session < SBASE + SPP));

  a_ready_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rst_i |-> !ready_o);

  generate
    if (PORT < UT_FEED_PORTS) begin : g_feed_port
      a_ready_feed_port :
      assert property (@(posedge clk) disable iff (!rst_n) !ready_o);
    end
  endgenerate

  // one reservation open at a time
  a_one_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) txb_take |-> !txb_reserve_open_q);

  // --------------------------------------------------------------------------
  // Transmit pins
  // --------------------------------------------------------------------------
  a_hold_word :
  assert property (@(posedge clk) disable iff (!rst_n) !xg_tx_ready_i |=> $stable(
      xg_txd_o
  ) && $stable(
      xg_txc_o
  ));

  a_ready_idle_pins :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_o |-> (xg_txc_o == 4'hF) && (xg_txd_o == {4{XG_IDLE}}));

  genvar lane;
  generate
    for (lane = 1; lane < LANES; lane = lane + 1) begin : g_lane
      a_start_lane0 :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(xg_txc_o[lane] && xg_txd_o[8*lane+:8] == XG_START));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  a_release_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid_o |-> stx_valid_o && stx_o[STX_ABORT]);

  a_frame_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_frame_o |-> stx_valid_o && !stx_o[STX_ABORT]);

  a_record_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) stx_valid_o |-> (rel_valid_o != tx_frame_o));

  // --------------------------------------------------------------------------
  // Configuration bus
  // --------------------------------------------------------------------------
  a_cfg_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack_o |=> !cfg_ack_o);

  a_cfg_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack_o |-> cfg_req_i);

  a_cfg_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg_ack_o |-> !cfg_err_o && (cfg_rdata_o == '0));

endmodule

bind ut_txb ut_txb_chk #(
    .PORT(PORT)
) ut_txb_chk_i (
    .clk               (clk),
    .rst_n             (rst_n),
    .soft_rst_i        (soft_rst_i),
    .gr_valid_i        (gr_valid_i),
    .gr_i              (gr_i),
    .ready_o           (ready_o),
    .xg_txd_o          (xg_txd_o),
    .xg_txc_o          (xg_txc_o),
    .xg_tx_ready_i     (xg_tx_ready_i),
    .cfg_req_i         (cfg_req_i),
    .cfg_ack_o         (cfg_ack_o),
    .cfg_err_o         (cfg_err_o),
    .cfg_rdata_o       (cfg_rdata_o),
    .stx_valid_o       (stx_valid_o),
    .stx_o             (stx_o),
    .rel_valid_o       (rel_valid_o),
    .tx_frame_o        (tx_frame_o),
    .txb_reserve_open_q(txb_reserve_open_q),
    .txb_take          (txb_take)
);
