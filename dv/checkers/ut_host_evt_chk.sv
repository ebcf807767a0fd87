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
    stx_i,
    evt_sq_arrive,
    evt_sq_ready,
    evt_capture,
    evt_cap_ring,
    evt_b_ring,
    evt_b_slot,
    evt_take_ok,
    sess_grant_i,
    evt_leave,
    evt_owed_q,
    evt_alloc_q,
    evt_queue_hold_d,
    ring_log2_i,
    ring_tail_next_i,
    ring_enable_i,
    ring_error_i,
    ring_full_o,
    ring_retire_o,
    ring_error_o,
    evt_sq_write,
    evt_rewrite,
    evt_park_write,
    evt_park_issue,
    evt_park_full,
    evt_park_empty,
    evt_keep_q,
    evt_sq_session,
    sess_hold_o
);

`include "ut_build.vh"
`include "ut_defs.vh"

  parameter int BURST_COUNT = 4;
  parameter int SESS_QUEUE = 4;

  localparam int RINGS = UT_STRATS + UT_SESSIONS;
  localparam int RING_IDX_W = $clog2(RINGS);
  localparam int SESS_PER_PORT = UT_SESSIONS / UT_ORDER_PORTS;
  localparam int OUTSTANDING = BURST_COUNT;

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
  input logic [UT_PORTS*STX_W-1:0] stx_i;
  input logic [UT_SESSIONS-1:0] evt_sq_arrive;
  input logic [UT_SESSIONS-1:0] evt_sq_ready;
  input logic evt_capture;
  input logic [RING_IDX_W-1:0] evt_cap_ring;
  input logic [RING_IDX_W-1:0] evt_b_ring;
  input logic [15:0] evt_b_slot;
  input logic evt_take_ok;
  input logic [UT_SESSIONS-1:0] sess_grant_i;
  input logic [UT_SESSIONS-1:0] evt_leave;
  input logic [UT_SESSIONS*4-1:0] evt_owed_q;
  input logic [RINGS*17-1:0] evt_alloc_q;
  input logic [UT_SESSIONS-1:0] evt_queue_hold_d;
  input logic [RINGS*5-1:0] ring_log2_i;
  input logic [RINGS*16-1:0] ring_tail_next_i;
  input logic [RINGS-1:0] ring_enable_i;
  input logic [RINGS-1:0] ring_error_i;
  input logic [RINGS-1:0] ring_full_o;
  input logic [RINGS-1:0] ring_retire_o;
  input logic [RINGS-1:0] ring_error_o;
  input logic evt_sq_write;
  input logic evt_rewrite;
  input logic [UT_SESSIONS-1:0] evt_park_write;
  input logic [UT_SESSIONS-1:0] evt_park_issue;
  input logic [UT_SESSIONS-1:0] evt_park_full;
  input logic [UT_SESSIONS-1:0] evt_park_empty;
  input logic [UT_SESSIONS-1:0] evt_keep_q;
  input logic [$clog2(UT_SESSIONS)-1:0] evt_sq_session;
  input logic [UT_SESSIONS-1:0] sess_hold_o;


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
  else $error("ut_host_evt: more than %0d bursts outstanding", OUTSTANDING);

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

  // The sessions of an order port are its own, so each record of the port
  // lands in the queue of the session that it names.
  for (genvar p = 0; p < UT_ORDER_PORTS; p++) begin : g_port_sessions
    a_port_session :
    assert property (@(posedge clk) disable iff (!rst_n)
        stx_valid_i[UT_FEED_PORTS+p] |->
        int'(stx_i[(UT_FEED_PORTS+p)*STX_W+STX_SESSION_LSB+:4]) / SESS_PER_PORT == p &&
        int'(stx_i[(UT_FEED_PORTS+p)*STX_W+STX_SESSION_LSB+:4]) < UT_SESSIONS)
    else $error("ut_host_evt: order port %0d record names a session of another port", p);
  end

  a_session_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) (evt_sq_arrive & ~evt_sq_ready) == '0)
  else $error("ut_host_evt: session record arrived at a full queue");

  // Every session record follows a grant of its session. The queue hold
  // rises when the records owed reach the queue depth, and a held session
  // gets no grant, so no session owes more records than its queue holds.
  for (genvar k = 0; k < UT_SESSIONS; k++) begin : g_owed
    a_record_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
        evt_leave[k] |-> evt_owed_q[k*4+:4] != 4'd0 || sess_grant_i[k])
    else $error("ut_host_evt: session %0d record without a grant", k);

    a_owed_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(evt_owed_q[k*4+:4]) <= SESS_QUEUE)
    else $error("ut_host_evt: session %0d owes more records than its queue holds", k);
  end

  // ==========================================================================
  // Full flags and session hold against their reference
  // ==========================================================================
  // Both are registered from next-state values, so each is compared with the
  // same rule applied to the registers a cycle later.
  logic [RINGS*16-1:0] ref_tail_q;
  logic [RINGS*5-1:0] ref_log2_q;
  logic [RINGS-1:0] ref_enable_q;
  logic [RINGS-1:0] ref_error_q;
  logic [UT_SESSIONS-1:0] ref_queue_hold_q;
  logic ref_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_tail_q <= '0;
      ref_live_q <= 1'b0;
    end else begin
      ref_tail_q <= ring_tail_next_i;
      ref_live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    ref_log2_q       <= ring_log2_i;
    ref_enable_q     <= ring_enable_i;
    ref_error_q      <= ring_error_i;
    ref_queue_hold_q <= evt_queue_hold_d;
  end

  for (genvar r = 0; r < RINGS; r++) begin : g_full
    logic [15:0] used;
    logic [16:0] size;
    logic full;

    assign used = evt_alloc_q[r*17+:16] - ref_tail_q[r*16+:16];
    assign size = 17'd1 << ring_log2_i[r*5+:5];
    assign full = ({1'b0, used} >= size) || (used == 16'hFFFF);

    a_full_reference :
    assert property (@(posedge clk) disable iff (!rst_n) ring_full_o[r] == full)
    else $error("ut_host_evt: ring %0d full flag differs from its pointers", r);
  end

  for (genvar k = 0; k < UT_SESSIONS; k++) begin : g_hold
    localparam int RING = UT_STRATS + k;
    logic [15:0] used;
    logic [17:0] total;
    logic [17:0] room;
    logic ring_hold;

    assign used = evt_alloc_q[RING*17+:16] - ref_tail_q[RING*16+:16];
    assign total = {2'd0, used} + {14'd0, evt_owed_q[k*4+:4]};
    assign room = (ref_log2_q[RING*5+:5] == 5'd16) ? 18'd65535 :
        (18'd1 << ref_log2_q[RING*5+:5]);
    assign ring_hold = ref_enable_q[RING] && (ref_error_q[RING] || (total >= room));

    a_hold_reference :
    assert property (@(posedge clk) disable iff (!rst_n)
        ref_live_q |-> (sess_hold_o[k] == (ring_hold || ref_queue_hold_q[k])))
    else $error("ut_host_evt: session %0d hold differs from its ring and queue counts", k);
  end

  // ==========================================================================
  // Retired slots against RING_HEAD
  // ==========================================================================
  // RING_HEAD counts the records retired on a ring, so every record that
  // retires must have been written to the slot at that count. A record keeps
  // the slot of the size that it was allocated with, so a ring whose size
  // changes is left out until nothing of it is in flight or parked.
  logic b_fire_q;
  logic [RING_IDX_W-1:0] b_ring_q;
  logic [15:0] b_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_fire_q <= 1'b0;
    end else begin
      b_fire_q <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    b_ring_q <= evt_b_ring;
    b_slot_q <= evt_b_slot;
  end

  for (genvar r = 0; r < RINGS; r++) begin : g_slot
    int unsigned inflight;
    logic [15:0] retired;
    logic [4:0] log2_seen;
    logic resized_q;
    logic resized;
    logic idle;
    logic [15:0] mask;

    if (r >= UT_STRATS) begin : g_session
      assign idle = (inflight == 0) && evt_park_empty[r-UT_STRATS];
    end else begin : g_strategy
      assign idle = (inflight == 0);
    end
    assign resized = resized_q || (ring_log2_i[r*5+:5] != log2_seen);
    assign mask = 16'((17'd1 << ring_log2_i[r*5+:5]) - 17'd1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight  <= 0;
        retired   <= '0;
        log2_seen <= '0;
        resized_q <= 1'b1;
      end else begin
        inflight <= inflight + ((evt_capture && evt_cap_ring == r) ? 1 : 0) -
            ((m_axi_bvalid && m_axi_bready && evt_b_ring == r) ? 1 : 0);
        retired <= retired + {15'd0, ring_retire_o[r]};
        log2_seen <= ring_log2_i[r*5+:5];
        resized_q <= resized && !idle;
      end
    end

    a_retire_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_retire_o[r] && !resized |->
        b_fire_q && b_ring_q == r && b_slot_q == (retired & mask))
    else $error("ut_host_evt: ring %0d retired slot %0d, RING_HEAD at %0d", r, b_slot_q, retired);
  end

  // ==========================================================================
  // Kept session records
  // ==========================================================================
  a_session_no_retire_on_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ring_retire_o[RINGS-1:UT_STRATS] & ring_error_o[RINGS-1:UT_STRATS]) == '0)
  else $error("ut_host_evt: session ring head advanced past a failed write");

  // Only records in flight are parked, and a session with parked records
  // captures no new one, so a store never takes a record when full.
  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) (evt_park_write & evt_park_full) == '0)
  else $error("ut_host_evt: session record parked in a full store");

  a_parked_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_sq_write |-> evt_park_empty[evt_sq_session] && !evt_keep_q[evt_sq_session] && !evt_rewrite)
  else $error("ut_host_evt: session record captured while its session has parked records");

  a_rewrite_released :
  assert property (@(posedge clk) disable iff (!rst_n) (evt_park_issue & evt_keep_q) == '0)
  else $error("ut_host_evt: parked record written again while its session keeps responses");

  for (genvar k = 0; k < UT_SESSIONS; k++) begin : g_keep
    a_error_keeps :
    assert property (@(posedge clk) disable iff (!rst_n) ring_error_i[UT_STRATS+k] |-> evt_keep_q[k])
    else $error("ut_host_evt: session %0d error set without its keep flag", k);
  end

  // A strategy record taken beside a session capture would be lost.
  a_take_alone :
  assert property (@(posedge clk) disable iff (!rst_n) evt_take_ok |-> !evt_rewrite && !evt_sq_write)
  else $error("ut_host_evt: strategy record taken in a cycle that captures a session record");

endmodule

bind ut_host_evt ut_host_evt_chk #(
    .BURST_COUNT(BURST_COUNT),
    .SESS_QUEUE (SESS_QUEUE)
) ut_host_evt_chk_i (.*);
