// ============================================================================
// ut_dec_value.v : field value assembly from a byte window
// ============================================================================

module ut_dec_value #(
    parameter OUT_W = 64
) (
    window_i,
    wm1_i,
    big_i,
    signed_i,
    value_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam WM1_W = 3;

  // window byte 7 holds the field's last byte, byte 6 the one before it
  input wire [VALUE_W-1:0] window_i;
  input wire [WM1_W-1:0] wm1_i;
  input wire big_i;
  input wire signed_i;
  output wire [OUT_W-1:0] value_o;

  // --------------------------------------------------------------------------
  // Byte order
  // --------------------------------------------------------------------------
  wire [VALUE_W-1:0] dec_mask = {VALUE_W{1'b1}} >> {~wm1_i, 3'b000};
  wire [VALUE_W-1:0] dec_little = window_i >> {~wm1_i, 3'b000};
  reg [VALUE_W-1:0] dec_reversed;
  integer b;

  always @(*) begin
    for (b = 0; b < 8; b = b + 1) begin
      dec_reversed[b*8+:8] = window_i[(7-b)*8+:8];
    end
  end

  wire [VALUE_W-1:0] dec_raw = big_i ? (dec_reversed & dec_mask) : dec_little;

  // --------------------------------------------------------------------------
  // Sign extension
  // --------------------------------------------------------------------------
  wire dec_sign = signed_i && dec_raw[{wm1_i, 3'b111}];

  /* verilator lint_off UNUSEDSIGNAL */  // narrow instances drop the upper bits
  wire [VALUE_W-1:0] dec_value = dec_sign ? (dec_raw | ~dec_mask) : dec_raw;
  /* verilator lint_on UNUSEDSIGNAL */

  assign value_o = dec_value[OUT_W-1:0];

endmodule
