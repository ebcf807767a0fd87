// ============================================================================
// ut_sched_arb.v : rotating-priority arbiter of one order port
// ============================================================================

module ut_sched_arb #(
    parameter N = 8
) (
    clk,
    rst_n,
    req_i,
    enable_i,
    grant_o,
    grant_valid_o
);

  localparam PTR_W = $clog2(N);

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req_i;
  input wire enable_i;
  output wire [N-1:0] grant_o;
  output wire grant_valid_o;

  // --------------------------------------------------------------------------
  // First request at or after the pointer
  // --------------------------------------------------------------------------
  reg [PTR_W-1:0] arb_ptr_q;

  wire [N-1:0] arb_upper = req_i & ({N{1'b1}} << arb_ptr_q);
  wire [N-1:0] arb_pool = (arb_upper != {N{1'b0}}) ? arb_upper : req_i;
  wire [N-1:0] arb_pick = arb_pool & (~arb_pool + 1'b1);

  assign grant_valid_o = enable_i && (req_i != {N{1'b0}});
  assign grant_o = grant_valid_o ? arb_pick : {N{1'b0}};

  // --------------------------------------------------------------------------
  // Pointer moves past the winner
  // --------------------------------------------------------------------------
  reg [PTR_W-1:0] arb_next;
  integer index;

  always @(*) begin
    arb_next = arb_ptr_q;
    for (index = 0; index < N; index = index + 1) begin
      if (arb_pick[index]) begin
        arb_next = (index == N - 1) ? {PTR_W{1'b0}} : index[PTR_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_ptr_q <= {PTR_W{1'b0}};
    end else if (grant_valid_o) begin
      arb_ptr_q <= arb_next;
    end
  end

endmodule
