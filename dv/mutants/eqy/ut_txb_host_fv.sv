// ============================================================================
// ut_txb_host_fv.sv : host frame take properties for transmit proofs
// ============================================================================

// ============================================================================
// Buffer and parse registers
// ============================================================================
module ut_txb_host_fv (
    input wire        rst_n,
    input wire        hb_full_q,
    input wire        hs_ready_o,
    input wire        ready_o,
    input wire        patch_ip_o,
    input wire        tcp_o,
    input wire [15:0] payload_len_o,
    input wire        hb_ipv4,
    input wire        hb_tcp,
    input wire [15:0] hb_payload_len
);

  wire [15:0] fv_payload_len = hb_tcp ? hb_payload_len : 16'd0;

  // A full buffer takes no beat, so a ready frame keeps its parse.
  always @(*) begin
    if (rst_n) begin
      assert (hs_ready_o == !hb_full_q);
      assert (!ready_o || hb_full_q);
      assert (!ready_o || (patch_ip_o == hb_ipv4 && tcp_o == hb_tcp &&
                           payload_len_o == fv_payload_len));
    end
  end

endmodule

// ============================================================================
// Host grants and takes
// ============================================================================
module ut_txb_take_fv #(
    parameter PROVE = 1
) (
    input wire       rst_n,
    input wire       gr_valid_i,
    input wire [1:0] gr_kind,
    input wire       host_req_o,
    input wire       txb_take_host,
    input wire       txb_host_ready
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // The grant assumption is a_host_grant_requested of the transmit checker.
  always @(*) begin
    if (rst_n) begin
      assume (!(gr_valid_i && gr_kind != KIND_ORDER) || host_req_o);
      if (PROVE) begin
        assert (!txb_take_host || txb_host_ready);
      end else begin
        assume (!txb_take_host || txb_host_ready);
      end
    end
  end

endmodule

`ifdef FV_PARSE
bind ut_txb_host ut_txb_host_fv u_host_fv (.*);
`endif

// The take tasks prove the take property, the miter tasks assume it.
`ifdef FV_TAKE_ASSERT
`define UT_FV_TAKE_PROVE 1
`elsif FV_TAKE_ASSUME
`define UT_FV_TAKE_PROVE 0
`endif

`ifdef UT_FV_TAKE_PROVE
bind ut_txb ut_txb_take_fv #(
    .PROVE(`UT_FV_TAKE_PROVE)
) u_take_fv (
    .rst_n         (rst_n),
    .gr_valid_i    (gr_valid_i),
    .gr_kind       (gr_i[GR_KIND_LSB+:2]),
    .host_req_o    (host_req_o),
    .txb_take_host (txb_take_host),
    .txb_host_ready(txb_host_ready)
);
`endif
