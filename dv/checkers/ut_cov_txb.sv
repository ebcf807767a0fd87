// ============================================================================
// ut_cov_txb.sv : transmit verdict cover points
// ============================================================================

module ut_cov_txb (
    input logic clk,
    input logic rst_n,
    input logic take_bad_o,
    input logic abort_i,
    input logic lf_valid_o
);

  localparam int STAGE_GRANT = 3;
  localparam int STAGE_WIRE = 4;
  localparam int STAGE_AFTER_END = 5;

  covergroup cg_verdict_stage with function sample (int stage);
    cp_stage: coverpoint stage {
      bins grant = {STAGE_GRANT};
      bins on_wire = {STAGE_WIRE};
      bins after_end = {STAGE_AFTER_END};
    }
  endgroup

  cg_verdict_stage cov_verdict_stage = new;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (take_bad_o) cov_verdict_stage.sample(STAGE_GRANT);
      if (abort_i) cov_verdict_stage.sample(STAGE_WIRE);
      if (lf_valid_o) cov_verdict_stage.sample(STAGE_AFTER_END);
    end
  end

endmodule

bind ut_txb_vd ut_cov_txb ut_cov_txb_i (.*);
