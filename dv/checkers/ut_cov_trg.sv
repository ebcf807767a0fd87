// ============================================================================
// ut_cov_trg.sv : bank switch and trigger verdict cover points
// ============================================================================

module ut_cov_trg_msg (
    clk,
    rst_n,
    dec_idle_i,
    trg_pkt_first,
    trg_bank_switch,
    trg_bank_pending
);

`include "ut_build.vh"

  input logic clk;
  input logic rst_n;
  input logic dec_idle_i;
  input logic trg_pkt_first;
  input logic trg_bank_switch;
  input logic [UT_STRATS-1:0] trg_bank_pending;

  wire cov_pending = trg_bank_pending != '0;

  // A request made inside a packet waits for the first message of the next.
  // The group is sampled with arguments from the block below. A group that
  // names module signals itself reads them from one instance only, in the
  // present simulator release, whatever instance it belongs to.
  covergroup cg_bank_switch with function sample (
      logic switched, logic first, logic deferred, logic idle
  );
    cp_switch: coverpoint first iff (switched) {
      bins at_packet_start = {1'b1};
      bins while_idle = {1'b0};
    }
    cp_deferred: coverpoint idle iff (deferred) {bins in_packet = {1'b0};}
  endgroup

  cg_bank_switch cov_bank_switch = new;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cov_bank_switch.sample(trg_bank_switch && cov_pending, trg_pkt_first,
                             cov_pending && !trg_bank_switch, dec_idle_i);
    end
  end

endmodule

module ut_cov_trg (
    input logic clk,
    input logic rst_n,
    input logic trg_valid_s6,
    input logic trg_vd_known_s6,
    input logic trg_vd_bad_s6
);

  localparam int STAGE_TRIGGER = 0;

  covergroup cg_verdict_stage with function sample (int stage);
    cp_stage: coverpoint stage {bins trigger = {STAGE_TRIGGER};}
  endgroup

  cg_verdict_stage cov_verdict_stage = new;

  always_ff @(posedge clk) begin
    if (rst_n && trg_valid_s6 && trg_vd_known_s6 && trg_vd_bad_s6) cov_verdict_stage.sample(STAGE_TRIGGER);
  end

endmodule

bind ut_trg_msg ut_cov_trg_msg ut_cov_trg_msg_i (.*);
bind ut_trg ut_cov_trg ut_cov_trg_i (.*);
