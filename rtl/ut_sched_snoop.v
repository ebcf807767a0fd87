// ============================================================================
// ut_sched_snoop.v : frame verdict snoop for one order
// ============================================================================

module ut_sched_snoop (
    ord_i,
    vd_valid_i,
    vd_i,
    ord_o,
    bad_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  parameter PORT_COUNT = UT_PORTS;

  input wire [ORD_W-1:0] ord_i;
  input wire [PORT_COUNT-1:0] vd_valid_i;
  input wire [PORT_COUNT*VD_W-1:0] vd_i;
  output reg [ORD_W-1:0] ord_o;
  output wire bad_o;

  // --------------------------------------------------------------------------
  // Deciding and leg frames
  // --------------------------------------------------------------------------
  // A verdict once known is never taken again, so a later frame that reuses
  // the tag cannot change it.
  reg [PORT_W-1:0] snp_port_id;
  integer port;

  always @(*) begin
    ord_o = ord_i;
    for (port = 0; port < PORT_COUNT; port = port + 1) begin
      snp_port_id = port[PORT_W-1:0];
      if (vd_valid_i[port] && !ord_i[ORD_VD_KNOWN] && ord_i[ORD_PORT_LSB+:PORT_W] == snp_port_id &&
          ord_i[ORD_TAG_LSB+:TAG_W] == vd_i[port*VD_W+VD_TAG_LSB+:TAG_W]) begin
        ord_o[ORD_VD_KNOWN] = 1'b1;
        ord_o[ORD_VD_BAD]   = !vd_i[port*VD_W+VD_GOOD];
      end
      if (vd_valid_i[port] && ord_i[ORD_LEG_DEP] && !ord_i[ORD_LEG_KNOWN] &&
          ord_i[ORD_LEG_PORT_LSB+:PORT_W] == snp_port_id &&
          ord_i[ORD_LEG_TAG_LSB+:TAG_W] == vd_i[port*VD_W+VD_TAG_LSB+:TAG_W]) begin
        ord_o[ORD_LEG_KNOWN] = 1'b1;
        ord_o[ORD_LEG_BAD]   = !vd_i[port*VD_W+VD_GOOD];
      end
    end
  end

  assign bad_o = (ord_o[ORD_VD_KNOWN] && ord_o[ORD_VD_BAD]) ||
      (ord_o[ORD_LEG_DEP] && ord_o[ORD_LEG_KNOWN] && ord_o[ORD_LEG_BAD]);

endmodule
