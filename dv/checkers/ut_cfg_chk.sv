// ============================================================================
// ut_cfg_chk.sv : configuration bus reply assertions
// ============================================================================

module ut_cfg_chk (
    clk,
    rst_n,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o
);
  `include "ut_build.vh"
  `include "ut_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic cfg_ack_o;
  input logic cfg_err_o;
  input logic [CFG_DATA_W-1:0] cfg_rdata_o;

  // --------------------------------------------------------------------------
  // Reply
  // --------------------------------------------------------------------------
  a_cfg_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack_o |=> !cfg_ack_o);

  a_cfg_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg_ack_o |-> !cfg_err_o && cfg_rdata_o == '0);

  a_cfg_error_no_data :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_err_o |-> cfg_rdata_o == '0);

endmodule

bind ut_dec ut_cfg_chk ut_cfg_chk_i (.*);
bind ut_book ut_cfg_chk ut_cfg_chk_i (.*);
bind ut_trg ut_cfg_chk ut_cfg_chk_i (.*);
bind ut_risk ut_cfg_chk ut_cfg_chk_i (.*);
bind ut_txb ut_cfg_chk ut_cfg_chk_i (.*);
bind ut_time ut_cfg_chk ut_cfg_chk_i (.*);
