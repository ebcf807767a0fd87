// ============================================================================
// ut_txb_feed_view.sv : feed port transmit unit as its consumers read it
// ============================================================================

module ut_txb_feed_view (
    clk,
    rst_n,
    soft_rst_i,
    stamp_i,
    gr_valid_i,
    gr_i,
    ready_o,
    vd_valid_i,
    vd_i,
    xg_txd_o,
    xg_txc_o,
    xg_tx_ready_i,
    hs_valid_i,
    hs_ready_o,
    hs_data_i,
    hs_keep_i,
    hs_last_i,
    hs_user_i,
    host_req_o,
    host_session_o,
    host_on_session_o,
    host_retx_o,
    refused_o,
    cfg_req_i,
    cfg_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    stx_valid_o,
    stx_o,
    rel_valid_o,
    rel_o,
    lf_valid_o,
    lf_o,
    tx_frame_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire soft_rst_i;
  input wire [STAMP_W-1:0] stamp_i;
  input wire gr_valid_i;
  input wire [GR_W-1:0] gr_i;
  output wire ready_o;
  input wire [UT_PORTS-1:0] vd_valid_i;
  input wire [UT_PORTS*VD_W-1:0] vd_i;
  output wire [BT_DATA_W-1:0] xg_txd_o;
  output wire [LANES-1:0] xg_txc_o;
  input wire xg_tx_ready_i;
  input wire hs_valid_i;
  output wire hs_ready_o;
  input wire [63:0] hs_data_i;
  input wire [7:0] hs_keep_i;
  input wire hs_last_i;
  input wire [HT_W-1:0] hs_user_i;
  output wire host_req_o;
  output wire [SESSION_W-1:0] host_session_o;
  output wire host_on_session_o;
  output wire host_retx_o;
  output wire refused_o;
  input wire cfg_req_i;
  input wire [CFG_W-1:0] cfg_i;
  output wire cfg_ack_o;
  output wire cfg_err_o;
  output wire [CFG_DATA_W-1:0] cfg_rdata_o;
  output wire stx_valid_o;
  output wire [STX_W-1:0] stx_o;
  output wire rel_valid_o;
  output wire [REL_W-1:0] rel_o;
  output wire lf_valid_o;
  output wire [EV_W-1:0] lf_o;
  output wire tx_frame_o;

  wire [STX_W-1:0] view_stx;

  ut_txb #(
      .PORT(0)
  ) u_txb (
      .*,
      .stx_o(view_stx)
  );

  // The host and the histogram read a record only while its valid is set.
  assign stx_o = stx_valid_o ? view_stx : {STX_W{1'b0}};

endmodule
