// ============================================================================
// ut_host_rx_chk.sv : host receive stream assertions
// ============================================================================

module ut_host_rx_chk (
    clk,
    rst_n,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    hr_inflight_q,
    hr_out_ready
);

`include "ut_build.vh"
`include "ut_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic [63:0] m_axis_tdata;
  input logic [7:0] m_axis_tkeep;
  input logic m_axis_tlast;
  input logic [HR_W-1:0] m_axis_tuser;
  input logic hr_inflight_q;
  input logic hr_out_ready;

  // first beat of a frame still to come
  logic chk_first_q;
  logic [HR_W-1:0] chk_user_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_first_q <= 1'b1;
      chk_user_q  <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      chk_first_q <= m_axis_tlast;
      chk_user_q  <= m_axis_tuser;
    end
  end

  // --------------------------------------------------------------------------
  // AXI4-Stream handshake
  // --------------------------------------------------------------------------
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=>
      $stable(m_axis_tdata) && $stable(m_axis_tkeep) && $stable(m_axis_tlast) &&
      $stable(m_axis_tuser));

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axis_tvalid));

  // --------------------------------------------------------------------------
  // Frames
  // --------------------------------------------------------------------------
  a_user_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !chk_first_q |-> m_axis_tuser == chk_user_q);

  a_full_inner_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == 8'hFF);

  a_keep_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> ((m_axis_tkeep + 8'd1) & m_axis_tkeep) == 8'd0);

  a_output_room :
  assert property (@(posedge clk) disable iff (!rst_n) hr_inflight_q |-> hr_out_ready);

endmodule

bind ut_host_rx ut_host_rx_chk ut_host_rx_chk_i (.*);
