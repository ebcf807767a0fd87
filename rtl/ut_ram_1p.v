// ============================================================================
// ut_ram_1p.v : one-port synchronous RAM wrapper
// ============================================================================

module ut_ram_1p #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 1024,
    parameter ADDR_W = 10
) (
    input  wire              clk,
    input  wire              en_i,
    input  wire              we_i,
    input  wire [ADDR_W-1:0] addr_i,
    input  wire [ WIDTH-1:0] wdata_i,
    output wire [ WIDTH-1:0] rdata_o
);

  // behavioural model
  reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
  reg [WIDTH-1:0] ram_rdata_q;

  always @(posedge clk) begin
    if (en_i && we_i) begin
      ram_mem[addr_i] <= wdata_i;
    end
    if (en_i && !we_i) begin
      ram_rdata_q <= ram_mem[addr_i];
    end
  end

  assign rdata_o = ram_rdata_q;

endmodule
