// ============================================================================
// ut_ram_1p_cut.v : one-port RAM cut open for the mutant proofs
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

  // The proof script turns this wire into an input shared by both copies.
  (* keep *) wire [WIDTH-1:0] cut_rdata;

  assign rdata_o = cut_rdata;

  // requests as the RAM acts on them
  (* keep *) wire cut_en = en_i;
  (* keep *) wire cut_we = en_i && we_i;
  (* keep *) wire [ADDR_W-1:0] cut_addr = en_i ? addr_i : {ADDR_W{1'b0}};
  (* keep *) wire [WIDTH-1:0] cut_wdata = (en_i && we_i) ? wdata_i : {WIDTH{1'b0}};

endmodule
