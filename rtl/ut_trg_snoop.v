// ============================================================================
// ut_trg_snoop.v : frame verdict match for one held frame
// ============================================================================

module ut_trg_snoop (
    vd_valid_i,
    vd_i,
    port_i,
    tag_i,
    hit_o,
    bad_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // Only feed ports carry frames that a trigger can depend on.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [UT_PORTS-1:0] vd_valid_i;
  input wire [UT_PORTS*VD_W-1:0] vd_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PORT_W-1:0] port_i;
  input wire [TAG_W-1:0] tag_i;
  output reg hit_o;
  output reg bad_o;

  integer port;

  always @* begin
    hit_o = 1'b0;
    bad_o = 1'b0;
    for (port = 0; port < UT_FEED_PORTS; port = port + 1) begin
      if (vd_valid_i[port] && port_i == port[PORT_W-1:0] &&
          vd_i[port*VD_W+VD_TAG_LSB+:TAG_W] == tag_i) begin
        hit_o = 1'b1;
        bad_o = !vd_i[port*VD_W+VD_GOOD];
      end
    end
  end

endmodule
