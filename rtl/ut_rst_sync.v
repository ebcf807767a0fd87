// ============================================================================
// ut_rst_sync.v : reset synchronizer, asynchronous assert
// ============================================================================

module ut_rst_sync (
    input  wire clk,
    input  wire rst_n_i,
    output wire rst_n_o
);

  // The flops are reset asynchronously and their output is used as a reset
  // downstream, which is the purpose of the block.
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_n_o = sync_q[1];

endmodule
