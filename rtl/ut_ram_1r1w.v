// ============================================================================
// ut_ram_1r1w.v : one-read one-write synchronous RAM wrapper
// ============================================================================

module ut_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 1024,
    parameter ADDR_W = 10
) (
    input  wire              clk,
    input  wire              re_i,
    input  wire [ADDR_W-1:0] raddr_i,
    output wire [ WIDTH-1:0] rdata_o,
    input  wire              we_i,
    input  wire [ADDR_W-1:0] waddr_i,
    input  wire [ WIDTH-1:0] wdata_i
);

  // behavioural model
  reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
  reg [WIDTH-1:0] ram_rdata_q;

  // A read of the address written in the same cycle returns the old word,
  // as the register-file macros do; callers forward.
  always @(posedge clk) begin
    if (re_i) begin
      ram_rdata_q <= ram_mem[raddr_i];
    end
    if (we_i) begin
      ram_mem[waddr_i] <= wdata_i;
    end
  end

  assign rdata_o = ram_rdata_q;

endmodule
