// ============================================================================
// ut_txb_fv_top.sv : transmit builder on its first order port
// ============================================================================

module ut_txb_fv_top (
    clk,
    soft_rst_i,
    stamp_i,
    gr_valid_i,
    gr_i,
    vd_valid_i,
    vd_i,
    xg_tx_ready_i,
    hs_valid_i,
    hs_data_i,
    hs_keep_i,
    hs_last_i,
    hs_user_i,
    cfg_req_i,
    cfg_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  input wire clk;
  input wire soft_rst_i;
  input wire [STAMP_W-1:0] stamp_i;
  input wire gr_valid_i;
  input wire [GR_W-1:0] gr_i;
  input wire [UT_PORTS-1:0] vd_valid_i;
  input wire [UT_PORTS*VD_W-1:0] vd_i;
  input wire xg_tx_ready_i;
  input wire hs_valid_i;
  input wire [63:0] hs_data_i;
  input wire [7:0] hs_keep_i;
  input wire hs_last_i;
  input wire [HT_W-1:0] hs_user_i;
  input wire cfg_req_i;
  input wire [CFG_W-1:0] cfg_i;

  // reset in the first cycle only
  reg fv_rst_n = 1'b0;

  always @(posedge clk) begin
    fv_rst_n <= 1'b1;
  end

  ut_txb #(
      .PORT(UT_FEED_PORTS)
  ) u_txb (
      .clk              (clk),
      .rst_n            (fv_rst_n),
      .soft_rst_i       (soft_rst_i),
      .stamp_i          (stamp_i),
      .gr_valid_i       (gr_valid_i),
      .gr_i             (gr_i),
      .ready_o          (),
      .vd_valid_i       (vd_valid_i),
      .vd_i             (vd_i),
      .xg_txd_o         (),
      .xg_txc_o         (),
      .xg_tx_ready_i    (xg_tx_ready_i),
      .hs_valid_i       (hs_valid_i),
      .hs_ready_o       (),
      .hs_data_i        (hs_data_i),
      .hs_keep_i        (hs_keep_i),
      .hs_last_i        (hs_last_i),
      .hs_user_i        (hs_user_i),
      .host_req_o       (),
      .host_session_o   (),
      .host_on_session_o(),
      .host_retx_o      (),
      .refused_o        (),
      .cfg_req_i        (cfg_req_i),
      .cfg_i            (cfg_i),
      .cfg_ack_o        (),
      .cfg_err_o        (),
      .cfg_rdata_o      (),
      .stx_valid_o      (),
      .stx_o            (),
      .rel_valid_o      (),
      .rel_o            (),
      .lf_valid_o       (),
      .lf_o             (),
      .tx_frame_o       ()
  );

endmodule
