// ============================================================================
// ut_crc32.v : Ethernet CRC-32 update, up to four bytes
// ============================================================================

module ut_crc32 (
    input  wire [31:0] crc_i,
    input  wire [31:0] data_i,
    input  wire [ 2:0] count_i,
    output reg  [31:0] crc_o
);

  localparam [31:0] CRC_POLY = 32'hEDB8_8320;

  // one byte, reflected
  function [31:0] crc_byte;
    input [31:0] crc;
    input [7:0] data;
    integer bit_index;
    reg [31:0] value;
    begin
      value = crc ^ {24'd0, data};
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        value = value[0] ? ((value >> 1) ^ CRC_POLY) : (value >> 1);
      end
      crc_byte = value;
    end
  endfunction

  wire [31:0] crc_lane0 = crc_byte(crc_i, data_i[7:0]);
  wire [31:0] crc_lane1 = crc_byte(crc_lane0, data_i[15:8]);
  wire [31:0] crc_lane2 = crc_byte(crc_lane1, data_i[23:16]);
  wire [31:0] crc_lane3 = crc_byte(crc_lane2, data_i[31:24]);

  always @(*) begin
    case (count_i)
      3'd1:    crc_o = crc_lane0;
      3'd2:    crc_o = crc_lane1;
      3'd3:    crc_o = crc_lane2;
      3'd4:    crc_o = crc_lane3;
      default: crc_o = crc_i;
    endcase
  end

endmodule
