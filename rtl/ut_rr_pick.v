// ============================================================================
// ut_rr_pick.v : round-robin pick from a pointer
// ============================================================================

module ut_rr_pick #(
    parameter integer N = 4,
    parameter integer W = 2
) (
    input  wire [N-1:0] req_i,
    input  wire [W-1:0] ptr_i,
    output reg  [W-1:0] pick_o,
    output reg          found_o
);

  integer k;

  // lowest request at or above the pointer, else the lowest overall
  always @(*) begin
    found_o = 1'b0;
    pick_o  = ptr_i;
    for (k = N - 1; k >= 0; k = k - 1) begin
      if (req_i[k]) begin
        found_o = 1'b1;
        pick_o  = k[W-1:0];
      end
    end
    for (k = N - 1; k >= 0; k = k - 1) begin
      if (req_i[k] && k >= ptr_i) begin
        pick_o = k[W-1:0];
      end
    end
  end

endmodule
