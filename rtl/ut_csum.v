// ============================================================================
// ut_csum.v : ones-complement add of two 16-bit words
// ============================================================================

module ut_csum (
    input  wire [15:0] sum_i,
    input  wire [31:0] data_i,
    input  wire [ 3:0] be_i,
    output wire [15:0] sum_o
);

  // network order: lane 0 is the high byte of the first word
  wire [15:0] csum_word0 = {be_i[0] ? data_i[7:0] : 8'd0, be_i[1] ? data_i[15:8] : 8'd0};
  wire [15:0] csum_word1 = {be_i[2] ? data_i[23:16] : 8'd0, be_i[3] ? data_i[31:24] : 8'd0};

  // three-input add, carries folded twice
  wire [17:0] csum_total = {2'b00, sum_i} + {2'b00, csum_word0} + {2'b00, csum_word1};
  wire [16:0] csum_fold1 = {1'b0, csum_total[15:0]} + {15'd0, csum_total[17:16]};

  assign sum_o = csum_fold1[15:0] + {15'd0, csum_fold1[16]};

endmodule
