// ============================================================================
// ut_host_evt_chk.sv : event master bound assertions
// ============================================================================

module ut_host_evt_chk (
    clk,
    rst_n,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    stx_valid_i,
    lf_valid_i,
    evt_sq_ready,
    evt_capture,
    evt_take,
    evt_take_ok,
    sess_grant_i,
    evt_leave,
    evt_owed_q,
    sess_hold_o
);

`include "ut_build.vh"
`include "ut_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [3:0] m_axi_awid;
  input logic [63:0] m_axi_awaddr;
  input logic [7:0] m_axi_awlen;
  input logic [2:0] m_axi_awsize;
  input logic [1:0] m_axi_awburst;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic [127:0] m_axi_wdata;
  input logic [15:0] m_axi_wstrb;
  input logic m_axi_wlast;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [3:0] m_axi_bid;
  input logic [UT_PORTS-1:0] stx_valid_i;
  input logic [UT_PORTS-1:0] lf_valid_i;
  input logic [UT_ORDER_PORTS-1:0] evt_sq_ready;
  input logic evt_capture;
  input logic evt_take;
  input logic evt_take_ok;
  input logic [UT_SESSIONS-1:0] sess_grant_i;
  input logic [UT_SESSIONS-1:0] evt_leave;
  input logic [UT_SESSIONS*4-1:0] evt_owed_q;
  input logic [UT_SESSIONS-1:0] sess_hold_o;

  localparam int OUTSTANDING = 4;

  // ==========================================================================
  // Burst bookkeeping
  // ==========================================================================
  int unsigned aw_count;
  int unsigned last_count;
  int unsigned b_count;
  int unsigned beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count   <= 0;
      last_count <= 0;
      b_count    <= 0;
      beat       <= 0;
    end else begin
      aw_count <= aw_count + (m_axi_awvalid && m_axi_awready);
      b_count  <= b_count + (m_axi_bvalid && m_axi_bready);
      if (m_axi_wvalid && m_axi_wready) begin
        beat <= m_axi_wlast ? 0 : beat + 1;
        last_count <= last_count + m_axi_wlast;
      end
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
  else $error("ut_host_evt: AXI valid or ready in reset");

  // ==========================================================================
  // Write address and data
  // ==========================================================================
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awid))
  else $error("ut_host_evt: write address dropped or changed before awready");

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen == 8'd3 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 &&
      m_axi_awaddr[5:0] == 6'd0)
  else $error("ut_host_evt: burst other than one aligned 64-byte INCR");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wlast))
  else $error("ut_host_evt: write data dropped or changed before wready");

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> last_count < aw_count)
  else $error("ut_host_evt: write data ahead of its address");

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast == (beat == 3))
  else $error("ut_host_evt: wlast not on the fourth beat");

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == 16'hFFFF)
  else $error("ut_host_evt: partial write strobes");

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count - b_count <= OUTSTANDING)
  else $error("ut_host_evt: more than four bursts outstanding");

  // ==========================================================================
  // Responses
  // ==========================================================================
  // These check the memory in the testbench as much as the master.
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> b_count < last_count)
  else $error("ut_host_evt: write response without a completed burst");

  a_b_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> m_axi_bid == m_axi_awid)
  else $error("ut_host_evt: write response with an unknown ID");

  // ==========================================================================
  // Sources and session queues
  // ==========================================================================
  a_feed_ports_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stx_valid_i[UT_FEED_PORTS-1:0] == '0) && (lf_valid_i[UT_FEED_PORTS-1:0] == '0))
  else $error("ut_host_evt: session or late-fail record from a feed port");

  a_session_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stx_valid_i[UT_PORTS-1:UT_FEED_PORTS] & ~evt_sq_ready) == '0)
  else $error("ut_host_evt: session record arrived at a full queue");

  // Every session record follows a grant of its session, and no session owes
  // more records than its port queue and two frames in flight can hold.
  for (genvar k = 0; k < UT_SESSIONS; k++) begin : g_owed
    a_record_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
        evt_leave[k] |-> evt_owed_q[k*4+:4] != 4'd0 || sess_grant_i[k])
    else $error("ut_host_evt: session %0d record without a grant", k);

    a_owed_bound :
    assert property (@(posedge clk) disable iff (!rst_n) evt_owed_q[k*4+:4] <= 4'd6)
    else $error("ut_host_evt: session %0d owes more records than its queue holds", k);
  end

  a_take_captures :
  assert property (@(posedge clk) disable iff (!rst_n) evt_take_ok |-> evt_take && evt_capture)
  else $error("ut_host_evt: strategy record taken without capture");

endmodule

bind ut_host_evt ut_host_evt_chk ut_host_evt_chk_i (.*);
