// ============================================================================
// ut_cov_arb.sv : A/B arrival cover points
// ============================================================================

module ut_cov_arb (
    clk,
    rst_n,
    ab_decide,
    ab_sel,
    ab_sel_hold,
    ab_sel_dup,
    ab_sel_fin,
    ab_rollback,
    ab_gap,
    ab_gap_cause,
    ab_vd_done,
    ab_vd_good,
    ab_dec_busy_q,
    ab_dec_line_q,
    dead_o
);

`include "ut_build.vh"
`include "ut_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic ab_decide;
  input logic ab_sel;
  input logic ab_sel_hold;
  input logic ab_sel_dup;
  input logic [SEQ_W-1:0] ab_sel_fin;
  input logic ab_rollback;
  input logic ab_gap;
  input logic [3:0] ab_gap_cause;
  input logic [1:0] ab_vd_done;
  input logic [1:0] ab_vd_good;
  input logic ab_dec_busy_q;
  input logic ab_dec_line_q;
  input logic [1:0] dead_o;

  localparam int SKEW_SLOTS = 64;

  // --------------------------------------------------------------------------
  // First arrival of each packet
  // --------------------------------------------------------------------------
  // The cycle of each first arrival is kept by its end sequence, so that the
  // duplicate finds its own first copy among packets in flight.
  logic [31:0] cov_cycle_q;
  logic [31:0] cov_first_q[SKEW_SLOTS];
  logic [31:0] cov_skew;

  wire cov_first = ab_decide && ab_sel_hold;
  wire cov_dup = ab_decide && ab_sel_dup;
  wire [5:0] cov_slot = ab_sel_fin[5:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_cycle_q <= 32'd0;
    end else begin
      cov_cycle_q <= cov_cycle_q + 32'd1;
      if (cov_first) cov_first_q[cov_slot] <= cov_cycle_q;
    end
  end

  assign cov_skew = cov_cycle_q - cov_first_q[cov_slot];

  // --------------------------------------------------------------------------
  // Verdicts
  // --------------------------------------------------------------------------
  logic [1:0] cov_bad_other;
  logic [1:0] cov_dead_q;

  always_comb begin
    for (int line = 0; line < 2; line++) begin
      cov_bad_other[line] = ab_vd_done[line] && !ab_vd_good[line] &&
          !(ab_dec_busy_q && ab_dec_line_q == line[0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cov_dead_q <= 2'b00;
    else cov_dead_q <= dead_o;
  end

  // --------------------------------------------------------------------------
  // Cover groups
  // --------------------------------------------------------------------------
  // The group is sampled with arguments from the block below. A group that
  // names module signals itself reads them from one instance only, in the
  // present simulator release, whatever instance it belongs to.
  covergroup cg_ab_arrival with function sample (
      logic first, logic lead, logic dup, logic [31:0] skew, logic gap, logic [3:0] cause,
      logic [1:0] dead_edge, logic [1:0] dead, logic rollback, logic line, logic [1:0] bad_other
  );
    cp_lead: coverpoint lead iff (first) {
      bins line_a = {1'b0};
      bins line_b = {1'b1};
    }
    cp_skew: coverpoint skew iff (dup) {
      bins aligned = {[0 : 7]};
      bins near = {[8 : 127]};
      bins far = {[128 : 2047]};
      bins distant = {[2048 : $]};
    }
    cp_loss: coverpoint cause iff (gap) {
      bins passed = {GC_PASSED};
      bins dead = {GC_DEAD};
      bins timeout = {GC_TIMEOUT};
      bins full = {GC_FULL};
    }
    cp_dead_a: coverpoint dead[0] iff (dead_edge[0]) {
      bins declared = {1'b1};
      bins returned = {1'b0};
    }
    cp_dead_b: coverpoint dead[1] iff (dead_edge[1]) {
      bins declared = {1'b1};
      bins returned = {1'b0};
    }
    cp_bad_first: coverpoint line iff (rollback) {
      bins line_a = {1'b0};
      bins line_b = {1'b1};
    }
    cp_bad_copy: coverpoint bad_other iff (bad_other != 2'b00) {
      bins line_a = {2'b01};
      bins line_b = {2'b10};
    }
  endgroup

  cg_ab_arrival cov_ab_arrival = new;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cov_ab_arrival.sample(cov_first, ab_sel, cov_dup, cov_skew, ab_gap, ab_gap_cause,
                            dead_o ^ cov_dead_q, dead_o, ab_rollback, ab_dec_line_q,
                            cov_bad_other);
    end
  end

endmodule

bind ut_arb ut_cov_arb ut_cov_arb_i (.*);
