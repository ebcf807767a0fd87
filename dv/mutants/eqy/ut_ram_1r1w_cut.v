// ============================================================================
// ut_ram_1r1w_cut.v : 1R1W RAM cut open for the mutant proofs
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

  // The proof script turns this wire into an input shared by both copies.
  (* keep *) wire [WIDTH-1:0] cut_rdata;

  assign rdata_o = cut_rdata;

  // requests as the RAM acts on them
  (* keep *) wire cut_re = re_i;
  (* keep *) wire [ADDR_W-1:0] cut_raddr = re_i ? raddr_i : {ADDR_W{1'b0}};
  (* keep *) wire cut_we = we_i;
  (* keep *) wire [ADDR_W-1:0] cut_waddr = we_i ? waddr_i : {ADDR_W{1'b0}};
  (* keep *) wire [WIDTH-1:0] cut_wdata = we_i ? wdata_i : {WIDTH{1'b0}};

endmodule
