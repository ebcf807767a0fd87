// ============================================================================
// ut_fifo.v : first-word fall-through FIFO
// ============================================================================

module ut_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   wr_valid_i,
    output wire                   wr_ready_o,
    input  wire [      WIDTH-1:0] wr_data_i,
    output wire                   rd_valid_o,
    input  wire                   rd_ready_i,
    output wire [      WIDTH-1:0] rd_data_o,
    output wire [$clog2(DEPTH):0] level_o
);

  localparam PTR_W = $clog2(DEPTH);
  localparam [PTR_W:0] FIFO_FULL = DEPTH;

  reg  [WIDTH-1:0] fifo_mem                             [0:DEPTH-1];
  reg  [  PTR_W:0] fifo_wr_q;
  reg  [  PTR_W:0] fifo_rd_q;

  wire [  PTR_W:0] fifo_level = fifo_wr_q - fifo_rd_q;
  wire             fifo_push = wr_valid_i && wr_ready_o;
  wire             fifo_pop = rd_valid_o && rd_ready_i;

  // pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_q <= {(PTR_W + 1) {1'b0}};
      fifo_rd_q <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_q <= fifo_wr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_q <= fifo_rd_q + 1'b1;
      end
    end
  end

  // storage
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_q[PTR_W-1:0]] <= wr_data_i;
    end
  end

  assign wr_ready_o = rst_n && (fifo_level != FIFO_FULL);
  assign rd_valid_o = (fifo_level != {(PTR_W + 1) {1'b0}});
  assign rd_data_o  = fifo_mem[fifo_rd_q[PTR_W-1:0]];
  assign level_o    = fifo_level;

endmodule
