// ============================================================================
// ut_host_evt.v : AXI4 event master for strategy and session rings
// ============================================================================

module ut_host_evt (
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
    m_axi_bresp,
    risk_rj_valid_i,
    risk_rj_i,
    sched_rj_valid_i,
    sched_rj_i,
    stx_valid_i,
    stx_i,
    lf_valid_i,
    lf_i,
    feed_ev_valid_i,
    feed_ev_i,
    time_now_i,
    time_stamp_i,
    time_incr_i,
    ring_base_i,
    ring_log2_i,
    ring_tail_next_i,
    ring_log2_next_i,
    ring_enable_i,
    ring_error_i,
    ring_retire_o,
    ring_error_o,
    ring_full_o,
    ring_drop_o,
    sess_grant_i,
    sess_hold_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // Declared after the includes, so that the counts default to the build's.
  parameter STRAT_COUNT = UT_STRATS;
  parameter SESSION_COUNT = UT_SESSIONS;
  parameter FEED_COUNT = UT_FEEDS;
  parameter FEED_PORT_COUNT = UT_FEED_PORTS;
  parameter ORDER_PORT_COUNT = UT_ORDER_PORTS;
  parameter REASON_COUNT = 10;
  // The burst count must be a power of two, because the low bits of the
  // pointers index the entries.
  parameter BURST_COUNT = 4;

  localparam S = STRAT_COUNT;
  localparam K = SESSION_COUNT;
  localparam F = FEED_COUNT;
  localparam OP = ORDER_PORT_COUNT;
  localparam FP = FEED_PORT_COUNT;
  localparam P = FP + OP;
  localparam RINGS = S + K;
  localparam RING_IDX_W = $clog2(RINGS);
  localparam STRAT_IDX_W = $clog2(S);
  localparam SESS_IDX_W = $clog2(K);
  localparam SESS_PER_PORT = K / OP;
  localparam DROP_W = 5;

  // Bursts from capture to write response, and the entries that hold them.
  localparam OUTSTANDING = BURST_COUNT;
  localparam ENT_IDX_W = $clog2(BURST_COUNT);
  localparam PTR_W = ENT_IDX_W + 1;

  // session fields of a parked record
  localparam PARK_W = 2 + 1 + 4 + 16 + 4 * 32;

  // Session records wait in one queue per session.
  localparam SESS_QUEUE = 4;
  localparam LEVEL_W = 3;
  localparam OUT_W = 4;

  // capture to stamp written into the entry
  localparam STAMP_LAT = 5;
  localparam DONE_LAT = STAMP_LAT + 1;

  // An entry keeps the record without its stamps, which the stamp pipeline
  // takes at capture. A session record carries its frame kind, abort flag
  // and length in the kind, reason and count fields.
  localparam ENT_LOW_W = RC_SOF_LSB;
  localparam ENT_HIGH_W = RC_TCPSEQ_LSB + 32 - RC_PRICE_LSB;
  localparam ENT_W = ENT_LOW_W + ENT_HIGH_W;

  localparam [3:0] AXI_ID = 4'd0;
  localparam [7:0] AXI_LEN = 8'd3;
  localparam [2:0] AXI_SIZE = 3'd4;
  localparam [1:0] AXI_INCR = 2'b01;
  localparam [1:0] RESP_OKAY = 2'b00;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [3:0] m_axi_awid;
  output wire [63:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [127:0] m_axi_wdata;
  output wire [15:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output reg m_axi_bready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [3:0] m_axi_bid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] m_axi_bresp;

  input wire [S*F-1:0] risk_rj_valid_i;
  input wire [S*F*RJ_W-1:0] risk_rj_i;
  input wire [S-1:0] sched_rj_valid_i;
  input wire [S*RJ_W-1:0] sched_rj_i;
  input wire [P-1:0] stx_valid_i;
  input wire [P*STX_W-1:0] stx_i;
  input wire [P-1:0] lf_valid_i;
  input wire [P*EV_W-1:0] lf_i;
  input wire [F-1:0] feed_ev_valid_i;
  input wire [F*EV_W-1:0] feed_ev_i;

  input wire [63:0] time_now_i;
  input wire [STAMP_W-1:0] time_stamp_i;
  input wire [31:0] time_incr_i;

  input wire [RINGS*64-1:0] ring_base_i;
  input wire [RINGS*5-1:0] ring_log2_i;
  input wire [RINGS*16-1:0] ring_tail_next_i;
  input wire [RINGS*5-1:0] ring_log2_next_i;
  input wire [RINGS-1:0] ring_enable_i;
  input wire [RINGS-1:0] ring_error_i;
  output reg [RINGS-1:0] ring_retire_o;
  output reg [RINGS-1:0] ring_error_o;
  output wire [RINGS-1:0] ring_full_o;
  output wire [S*DROP_W-1:0] ring_drop_o;
  input wire [K-1:0] sess_grant_i;
  output reg [K-1:0] sess_hold_o;

  integer i;
  genvar g;

  // Stamp fields and the session-only fields are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [ENT_W-1:0] entry_of;
    input [RC_W-1:0] rec;
    begin
      entry_of = {rec[RC_PRICE_LSB+:ENT_HIGH_W], rec[0+:ENT_LOW_W]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // records owed after one grant and one record in a cycle
  function automatic [OUT_W-1:0] owed_step;
    input [OUT_W-1:0] owed;
    input grant;
    input record;
    begin
      owed_step = owed + {{(OUT_W - 1) {1'b0}}, grant} - {{(OUT_W - 1) {1'b0}}, record};
    end
  endfunction

  // session fields of a record, for the park stores
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [PARK_W-1:0] park_of;
    input [RC_W-1:0] rec;
    begin
      park_of = {
        rec[RC_KIND_LSB+:2],
        rec[RC_REASON_LSB],
        rec[RC_STRAT_LSB+:4],
        rec[RC_COUNT_LSB+:16],
        rec[RC_TCPSEQ_LSB+:32],
        rec[RC_CLORD_LSB+:32],
        rec[RC_PRICE_LSB+:32],
        rec[RC_QTY_LSB+:32]
      };
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic [RC_W-1:0] parked_record;
    input [PARK_W-1:0] keep;
    input [SESS_IDX_W-1:0] session;
    begin
      parked_record = {RC_W{1'b0}};
      {parked_record[RC_KIND_LSB+:2], parked_record[RC_REASON_LSB], parked_record[RC_STRAT_LSB+:4],
       parked_record[RC_COUNT_LSB+:16], parked_record[RC_TCPSEQ_LSB+:32],
       parked_record[RC_CLORD_LSB+:32], parked_record[RC_PRICE_LSB+:32],
       parked_record[RC_QTY_LSB+:32]} = keep;
      parked_record[RC_SESSION_LSB+:SESS_IDX_W] = session;
    end
  endfunction

  function automatic [RC_W-1:0] record_of;
    input [ENT_W-1:0] entry;
    begin
      record_of = {RC_W{1'b0}};
      record_of[0+:ENT_LOW_W] = entry[0+:ENT_LOW_W];
      record_of[RC_PRICE_LSB+:ENT_HIGH_W] = entry[ENT_LOW_W+:ENT_HIGH_W];
    end
  endfunction

  // ==========================================================================
  // Ring occupancy
  // ==========================================================================
  // The allocation pointer counts records taken for writing; bit 16 is kept
  // for the phase of a 65,536-record ring, which then holds 65,535 at most.
  //
  // The full flags are registered from the next state of the pointers and the
  // size, so that the capture pick starts from flops. Both outcomes of the
  // pick are compared ahead of it, and the pick only selects.
  reg  [RINGS*17-1:0] evt_alloc_q;
  reg  [   RINGS-1:0] evt_full_q;
  wire [RINGS*16-1:0] evt_used;
  wire [RINGS*16-1:0] evt_used_step;
  wire [RINGS*17-1:0] evt_size;
  wire [   RINGS-1:0] evt_alloc_step;
  wire [   RINGS-1:0] evt_alloc_back;
  wire [   RINGS-1:0] evt_full_stay;
  wire [   RINGS-1:0] evt_full_step;
  wire [   RINGS-1:0] evt_full_back;

  generate
    for (g = 0; g < RINGS; g = g + 1) begin : g_ring
      wire [ 4:0] log2 = ring_log2_i[g*5+:5];
      wire [16:0] size_next = 17'd1 << ring_log2_next_i[g*5+:5];
      wire [15:0] alloc = evt_alloc_q[g*17+:16];
      wire [15:0] tail_next = ring_tail_next_i[g*16+:16];

      assign evt_size[g*17+:17] = 17'd1 << log2;
      assign evt_used[g*16+:16] = alloc - tail_next;
      assign evt_used_step[g*16+:16] = (alloc + 16'd1) - tail_next;
      assign evt_full_stay[g] = ({1'b0, evt_used[g*16+:16]} >= size_next) || (&evt_used[g*16+:16]);
      assign evt_full_step[g] = ({1'b0, evt_used_step[g*16+:16]} >= size_next) ||
          (&evt_used_step[g*16+:16]);

      if (g >= S) begin : g_back
        wire [15:0] used_back = (alloc - 16'd1) - tail_next;
        assign evt_full_back[g] = ({1'b0, used_back} >= size_next) || (&used_back);
      end else begin : g_no_back
        assign evt_full_back[g] = 1'b0;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          evt_full_q[g] <= 1'b0;
        end else if (evt_alloc_step[g]) begin
          evt_full_q[g] <= evt_full_step[g];
        end else if (evt_alloc_back[g]) begin
          evt_full_q[g] <= evt_full_back[g];
        end else begin
          evt_full_q[g] <= evt_full_stay[g];
        end
      end
    end
  endgenerate

  assign ring_full_o = evt_full_q;

  // ==========================================================================
  // Strategy staging
  // ==========================================================================
  wire [          S-1:0] evt_cand_valid;
  wire [          S-1:0] evt_ring_ok = ring_enable_i[S-1:0] & ~evt_full_q[S-1:0];
  reg  [          S-1:0] evt_error_drop;
  reg                    evt_take;
  reg  [STRAT_IDX_W-1:0] evt_take_strat;
  wire                   evt_take_ok;
  wire [       RC_W-1:0] evt_strat_rec;

  ut_host_evt_stage #(
      .STRAT_COUNT     (S),
      .FEED_COUNT      (F),
      .FEED_PORT_COUNT (FP),
      .ORDER_PORT_COUNT(OP),
      .REASON_COUNT    (REASON_COUNT)
  ) u_stage (
      .clk             (clk),
      .rst_n           (rst_n),
      .risk_rj_valid_i (risk_rj_valid_i),
      .risk_rj_i       (risk_rj_i),
      .sched_rj_valid_i(sched_rj_valid_i),
      .sched_rj_i      (sched_rj_i),
      .stx_valid_i     (stx_valid_i),
      .stx_i           (stx_i),
      .lf_valid_i      (lf_valid_i),
      .lf_i            (lf_i),
      .feed_ev_valid_i (feed_ev_valid_i),
      .feed_ev_i       (feed_ev_i),
      .ring_ok_i       (evt_ring_ok),
      .error_drop_i    (evt_error_drop),
      .take_i          (evt_take),
      .take_strat_i    (evt_take_strat),
      .cand_valid_o    (evt_cand_valid),
      .take_ok_o       (evt_take_ok),
      .rec_o           (evt_strat_rec),
      .drop_o          (ring_drop_o)
  );

  // ==========================================================================
  // Session record queues, one per session
  // ==========================================================================
  // A session record uses every transmit field but the decoder stamp, the
  // message sequence and the feed, so the queues hold the rest.
  localparam SQ_LOW_W = STX_DEC_LSB;
  localparam SQ_W = SQ_LOW_W + 17;

  wire [        K-1:0] evt_sq_arrive;
  wire [        K-1:0] evt_sq_valid;
  wire [   K*SQ_W-1:0] evt_sq_data;
  // The hold keeps every queue from filling, which the bound checker asserts.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        K-1:0] evt_sq_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [K*LEVEL_W-1:0] evt_sq_level;
  reg  [        K-1:0] evt_sq_pop;

  generate
    for (g = 0; g < K; g = g + 1) begin : g_sq
      localparam integer PORT = FP + g / SESS_PER_PORT;
      localparam [3:0] SESSION = g;
      wire [STX_W-1:0] stx = stx_i[PORT*STX_W+:STX_W];

      assign evt_sq_arrive[g] = stx_valid_i[PORT] && (stx[STX_SESSION_LSB+:4] == SESSION);

      ut_fifo #(
          .WIDTH(SQ_W),
          .DEPTH(SESS_QUEUE)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .wr_valid_i(evt_sq_arrive[g]),
          .wr_ready_o(evt_sq_ready[g]),
          .wr_data_i ({stx[STX_STARTED], stx[STX_TXC_LSB+:16], stx[0+:SQ_LOW_W]}),
          .rd_valid_o(evt_sq_valid[g]),
          .rd_ready_i(evt_sq_pop[g]),
          .rd_data_o (evt_sq_data[g*SQ_W+:SQ_W]),
          .level_o   (evt_sq_level[g*LEVEL_W+:LEVEL_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Parked session records
  // ==========================================================================
  // A session record whose write gets an error response is parked in its
  // session's store, and so is every later response of the session until the
  // host has cleared the error and nothing of the session is in flight. Only
  // records in flight are parked, and a session with parked records captures
  // no new one, so a store of one record per burst never overflows. The
  // parked records are then written again, oldest first, to their own slots,
  // and each leaves its store when written with OKAY. A ring turned off
  // discards its waiting records from the tail and takes their slots back,
  // but only once none of the session's records is in flight, because until
  // then the newest slots of the ring belong to records still being written.
  reg  [     PTR_W-1:0] evt_cap_ptr_q;
  reg  [     PTR_W-1:0] evt_b_ptr_q;
  wire [     PTR_W-1:0] evt_inflight = evt_cap_ptr_q - evt_b_ptr_q;
  wire                  evt_can_capture = (evt_inflight < OUTSTANDING);

  reg  [         K-1:0] evt_keep_q;
  reg  [         K-1:0] evt_sess_flying;
  wire [         K-1:0] evt_park_empty;
  // A full store takes no record, which the bound checker asserts.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         K-1:0] evt_park_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         K-1:0] evt_park_waiting;
  reg  [         K-1:0] evt_park_write;
  reg  [         K-1:0] evt_park_append;
  reg  [         K-1:0] evt_park_issue;
  reg  [         K-1:0] evt_park_pop;
  reg  [         K-1:0] evt_park_drop;
  reg  [         K-1:0] evt_park_ready;
  wire [  K*PARK_W-1:0] evt_park_rec;
  wire [      K*16-1:0] evt_park_slot;
  wire [         K-1:0] evt_park_phase;
  wire [      K*64-1:0] evt_park_rx_ns;
  wire [      K*64-1:0] evt_park_tx_ns;
  reg                   evt_park_any;
  reg  [SESS_IDX_W-1:0] evt_park_pick;
  wire                  evt_rewrite = evt_park_any && evt_can_capture;

  // response of the oldest burst, for the stores
  wire [    PARK_W-1:0] evt_b_park_rec;
  wire [          15:0] evt_b_slot;
  wire                  evt_b_phase;
  wire [          63:0] evt_b_rx_ns;
  wire [          63:0] evt_b_tx_ns;
  wire [ ENT_IDX_W-1:0] evt_b_idx;
  wire                  evt_b_fire;
  wire                  evt_b_session;
  wire                  evt_b_fresh;
  wire                  evt_b_rewrite;
  wire                  evt_b_kept;
  wire [SESS_IDX_W-1:0] evt_b_sess_idx;

  generate
    for (g = 0; g < K; g = g + 1) begin : g_park
      ut_host_evt_park #(
          .DEPTH(BURST_COUNT),
          .REC_W(PARK_W)
      ) u_park (
          .clk      (clk),
          .rst_n    (rst_n),
          .write_i  (evt_park_write[g]),
          .append_i (evt_park_append[g]),
          .record_i (evt_b_park_rec),
          .slot_i   (evt_b_slot),
          .phase_i  (evt_b_phase),
          .rx_ns_i  (evt_b_rx_ns),
          .tx_ns_i  (evt_b_tx_ns),
          .issue_i  (evt_park_issue[g]),
          .pop_i    (evt_park_pop[g]),
          .drop_i   (evt_park_drop[g]),
          .keep_i   (evt_keep_q[g]),
          .empty_o  (evt_park_empty[g]),
          .full_o   (evt_park_full[g]),
          .waiting_o(evt_park_waiting[g]),
          .record_o (evt_park_rec[g*PARK_W+:PARK_W]),
          .slot_o   (evt_park_slot[g*16+:16]),
          .phase_o  (evt_park_phase[g]),
          .rx_ns_o  (evt_park_rx_ns[g*64+:64]),
          .tx_ns_o  (evt_park_tx_ns[g*64+:64])
      );
    end
  endgenerate

  // The tail slot is written at every response of a new session record,
  // kept or not, which keeps the response code out of the store enables.
  // Only the tail pointer waits for it.
  always @* begin : p_park_control
    for (i = 0; i < K; i = i + 1) begin
      evt_park_write[i] = evt_b_fresh && (evt_b_sess_idx == i[SESS_IDX_W-1:0]);
      evt_park_append[i] = evt_park_write[i] && evt_b_kept;
      evt_park_pop[i] = evt_b_fire && evt_b_session && evt_b_rewrite && !evt_b_kept &&
          (evt_b_sess_idx == i[SESS_IDX_W-1:0]);
      evt_park_issue[i] = evt_rewrite && (evt_park_pick == i[SESS_IDX_W-1:0]);
      evt_park_drop[i] = !ring_enable_i[S+i] && evt_park_waiting[i] && !evt_sess_flying[i];
      evt_park_ready[i] = evt_park_waiting[i] && ring_enable_i[S+i] && !evt_keep_q[i];
    end
  end

  // lowest session with a record to write again
  always @* begin : p_park_pick
    evt_park_any  = 1'b0;
    evt_park_pick = {SESS_IDX_W{1'b0}};
    for (i = K - 1; i >= 0; i = i - 1) begin
      if (evt_park_ready[i]) begin
        evt_park_any  = 1'b1;
        evt_park_pick = i[SESS_IDX_W-1:0];
      end
    end
  end

  wire [     PARK_W-1:0] evt_park_pick_rec = evt_park_rec[evt_park_pick*PARK_W+:PARK_W];
  wire [           15:0] evt_park_pick_slot = evt_park_slot[evt_park_pick*16+:16];
  wire                   evt_park_pick_phase = evt_park_phase[evt_park_pick];
  wire [           63:0] evt_park_pick_rx_ns = evt_park_rx_ns[evt_park_pick*64+:64];
  wire [           63:0] evt_park_pick_tx_ns = evt_park_tx_ns[evt_park_pick*64+:64];

  // ==========================================================================
  // Capture: parked records, then new session records, then strategies
  // ==========================================================================
  reg  [ SESS_IDX_W-1:0] evt_sq_ptr_q;
  reg  [STRAT_IDX_W-1:0] evt_st_ptr_q;
  reg  [          K-1:0] evt_sq_ready_to_go;
  wire                   evt_sq_found;
  wire [ SESS_IDX_W-1:0] evt_sq_pick;
  wire                   evt_sq_any = evt_sq_found && !evt_rewrite;
  wire [ SESS_IDX_W-1:0] evt_sq_session = evt_sq_pick;
  wire                   evt_sq_write = evt_sq_any && ring_enable_i[S+evt_sq_session];
  reg  [      STX_W-1:0] evt_sq_head;
  reg                    evt_st_any;
  reg                    evt_capture;
  reg  [ RING_IDX_W-1:0] evt_cap_ring;
  reg  [       RC_W-1:0] evt_cap_rec;
  reg                    evt_cap_session;

  // A session head goes when its ring has room, or is discarded when its
  // ring is off. It waits while its session keeps responses or has parked
  // records, and parked records go ahead of every queue.
  always @* begin : p_sq_ready
    for (i = 0; i < K; i = i + 1) begin
      evt_sq_ready_to_go[i] = evt_sq_valid[i] && (!ring_enable_i[S+i] ||
          (!evt_full_q[S+i] && evt_can_capture && evt_park_empty[i] && !evt_keep_q[i]));
    end
  end

  ut_rr_pick #(
      .N(K),
      .W(SESS_IDX_W)
  ) u_sq_pick (
      .req_i  (evt_sq_ready_to_go),
      .ptr_i  (evt_sq_ptr_q),
      .pick_o (evt_sq_pick),
      .found_o(evt_sq_found)
  );

  always @* begin : p_sq_head
    evt_sq_head = {STX_W{1'b0}};
    for (i = 0; i < K; i = i + 1) begin
      if (evt_sq_pick == i[SESS_IDX_W-1:0]) begin
        evt_sq_head[0+:SQ_LOW_W]     = evt_sq_data[i*SQ_W+:SQ_LOW_W];
        evt_sq_head[STX_TXC_LSB+:16] = evt_sq_data[i*SQ_W+SQ_LOW_W+:16];
        evt_sq_head[STX_STARTED]     = evt_sq_data[i*SQ_W+SQ_LOW_W+16];
      end
      evt_sq_pop[i] = evt_sq_any && (evt_sq_pick == i[SESS_IDX_W-1:0]);
    end
  end

  always @* begin : p_st_pick
    reg [STRAT_IDX_W-1:0] strat;
    evt_st_any     = 1'b0;
    evt_take_strat = {STRAT_IDX_W{1'b0}};
    for (i = S - 1; i >= 0; i = i - 1) begin
      strat = i[STRAT_IDX_W-1:0] + evt_st_ptr_q;
      if (evt_cand_valid[strat] && evt_ring_ok[strat]) begin
        evt_st_any     = 1'b1;
        evt_take_strat = strat;
      end
    end
    evt_take = evt_st_any && !evt_sq_any && evt_can_capture && !evt_rewrite;
  end

  // session record in the common layout
  always @* begin
    evt_cap_rec = {RC_W{1'b0}};
    evt_cap_rec[RC_KIND_LSB+:2] = evt_sq_head[STX_KIND_LSB+:2];
    evt_cap_rec[RC_REASON_LSB] = evt_sq_head[STX_ABORT];
    evt_cap_rec[RC_STRAT_LSB+:4] = evt_sq_head[STX_STRAT_LSB+:4];
    evt_cap_rec[RC_COUNT_LSB+:16] = evt_sq_head[STX_LEN_LSB+:16];
    evt_cap_rec[RC_TCPSEQ_LSB+:32] = evt_sq_head[STX_SEQ_LSB+:32];
    evt_cap_rec[RC_CLORD_LSB+:32] = evt_sq_head[STX_CLORD_LSB+:32];
    evt_cap_rec[RC_SESSION_LSB+:4] = evt_sq_head[STX_SESSION_LSB+:4];
    evt_cap_rec[RC_TXC_LSB+:16] = evt_sq_head[STX_TXC_LSB+:16];
    evt_cap_rec[RC_TXC_EN] = evt_sq_head[STX_STARTED];
    evt_cap_rec[RC_SOF_LSB+:16] = evt_sq_head[STX_SOF_LSB+:16];
    evt_cap_rec[RC_SOF_EN] = (evt_sq_head[STX_KIND_LSB+:2] == KIND_ORDER);
    evt_cap_rec[RC_PRICE_LSB+:32] = evt_sq_head[STX_PRICE_LSB+:32];
    evt_cap_rec[RC_QTY_LSB+:32] = evt_sq_head[STX_QTY_LSB+:32];

    evt_capture = evt_rewrite || evt_sq_write || evt_take_ok;
    evt_cap_session = evt_rewrite || evt_sq_write;
    if (evt_rewrite) begin
      evt_cap_ring = S[RING_IDX_W-1:0] + {{(RING_IDX_W - SESS_IDX_W) {1'b0}}, evt_park_pick};
      evt_cap_rec  = parked_record(evt_park_pick_rec, evt_park_pick);
    end else if (evt_sq_write) begin
      evt_cap_ring = S[RING_IDX_W-1:0] + {{(RING_IDX_W - SESS_IDX_W) {1'b0}}, evt_sq_session};
    end else begin
      evt_cap_ring = {{(RING_IDX_W - STRAT_IDX_W) {1'b0}}, evt_take_strat};
      evt_cap_rec  = evt_strat_rec;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_sq_ptr_q <= {SESS_IDX_W{1'b0}};
      evt_st_ptr_q <= {STRAT_IDX_W{1'b0}};
    end else begin
      if (evt_sq_any) begin
        evt_sq_ptr_q <= evt_sq_pick + 1'b1;
      end
      if (evt_take) begin
        evt_st_ptr_q <= evt_take_strat + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Session hold
  // ==========================================================================
  // A session owes its ring one record for every granted frame, from the
  // grant until the record is written. The hold is registered from the next
  // state of every count, so the scheduler sees it in the first cycle in
  // which it could grant the session again, and a tail write releases it in
  // the following cycle.
  //
  // The capture pick settles late, so each count is compared for both of its
  // outcomes and the pick only selects. A record that leaves the queue of an
  // enabled ring is always written, so its allocation and its owed count move
  // together, and a disabled ring is never held.
  reg  [K*OUT_W-1:0] evt_owed_q;
  reg  [K*OUT_W-1:0] evt_arrive_owed_q;
  reg  [      K-1:0] evt_hold_d;
  reg  [      K-1:0] evt_queue_hold_d;
  wire [      K-1:0] evt_leave = evt_sq_pop;

  generate
    for (g = 0; g < K; g = g + 1) begin : g_hold
      localparam integer RING = S + g;

      wire [OUT_W-1:0] owed = evt_owed_q[g*OUT_W+:OUT_W];
      wire [OUT_W-1:0] owed_next = owed_step(owed, sess_grant_i[g], evt_leave[g]);

      // record stays queued
      wire [OUT_W-1:0] owed_stay = owed_step(owed, sess_grant_i[g], 1'b0);
      wire [15:0] used_stay = evt_used[RING*16+:16];
      wire [17:0] total_stay = {2'd0, used_stay} + {{(18 - OUT_W) {1'b0}}, owed_stay};

      // record leaves and is written
      wire [OUT_W-1:0] owed_leave = owed_step(owed, sess_grant_i[g], 1'b1);
      wire [15:0] used_leave = evt_used_step[RING*16+:16];
      wire [17:0] total_leave = {2'd0, used_leave} + {{(18 - OUT_W) {1'b0}}, owed_leave};

      // a ring of 65,536 records holds 65,535
      wire [17:0] room = (ring_log2_i[RING*5+:5] == 5'd16) ? 18'd65535 :
          {1'b0, evt_size[RING*17+:17]};
      wire over_stay = (total_stay >= room);
      wire over_leave = (total_leave >= room);

      // Records wait in the queue while the master is busy, so the session
      // is also held when its queue could not take every frame granted on it.
      wire [OUT_W-1:0] arrive_owed = evt_arrive_owed_q[g*OUT_W+:OUT_W];
      wire [OUT_W-1:0] arrive_owed_next = owed_step(arrive_owed, sess_grant_i[g], evt_sq_arrive[g]);
      wire [OUT_W-1:0] level_in = {{(OUT_W - LEVEL_W) {1'b0}}, evt_sq_level[g*LEVEL_W+:LEVEL_W]} +
          {{(OUT_W - 1) {1'b0}}, evt_sq_arrive[g]};
      wire [OUT_W:0] queue_total = {1'b0, level_in} + {1'b0, arrive_owed_next};
      wire queue_over_stay = (queue_total >= SESS_QUEUE);
      wire queue_over_leave = (queue_total > SESS_QUEUE);

      always @* begin
        evt_hold_d[g] = ring_enable_i[RING] &&
            (ring_error_i[RING] || (evt_leave[g] ? over_leave : over_stay));
        evt_queue_hold_d[g] = evt_leave[g] ? queue_over_leave : queue_over_stay;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          evt_owed_q[g*OUT_W+:OUT_W] <= {OUT_W{1'b0}};
          evt_arrive_owed_q[g*OUT_W+:OUT_W] <= {OUT_W{1'b0}};
        end else begin
          evt_owed_q[g*OUT_W+:OUT_W] <= owed_next;
          evt_arrive_owed_q[g*OUT_W+:OUT_W] <= arrive_owed_next;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sess_hold_o <= {K{1'b0}};
    end else begin
      sess_hold_o <= evt_hold_d | evt_queue_hold_d;
    end
  end

  // ==========================================================================
  // Entries: record, address and stamps of each burst in flight
  // ==========================================================================
  reg [OUTSTANDING*ENT_W-1:0] ent_rec_q;
  reg [OUTSTANDING*RING_IDX_W-1:0] ent_ring_q;
  reg [OUTSTANDING-1:0] ent_session_q;
  reg [OUTSTANDING*SESS_IDX_W-1:0] ent_sess_idx_q;
  reg [OUTSTANDING-1:0] ent_rewrite_q;
  reg [OUTSTANDING-1:0] ent_busy_q;
  reg [OUTSTANDING-1:0] ent_phase_q;
  reg [OUTSTANDING*16-1:0] ent_slot_q;
  reg [OUTSTANDING*64-1:0] ent_addr_q;
  reg [OUTSTANDING*64-1:0] ent_rx_ns_q;
  reg [OUTSTANDING*64-1:0] ent_tx_ns_q;
  reg [OUTSTANDING-1:0] ent_ready_q;

  wire [ENT_IDX_W-1:0] ent_cap_idx = evt_cap_ptr_q[ENT_IDX_W-1:0];
  wire [16:0] evt_cap_alloc = evt_alloc_q[evt_cap_ring*17+:17];
  wire [4:0] evt_cap_log2 = ring_log2_i[evt_cap_ring*5+:5];
  wire [15:0] evt_cap_mask = evt_size[evt_cap_ring*17+:16] - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_cap_ptr_q <= {PTR_W{1'b0}};
    end else if (evt_capture) begin
      evt_cap_ptr_q <= evt_cap_ptr_q + 1'b1;
    end
  end

  // Every ring increments its own pointer, which keeps the late capture pick
  // out of the adders. A parked record already owns its slot.
  generate
    for (g = 0; g < RINGS; g = g + 1) begin : g_alloc
      assign evt_alloc_step[g] = evt_capture && !evt_rewrite && (evt_cap_ring == g);
      if (g >= S) begin : g_back
        assign evt_alloc_back[g] = evt_park_drop[g-S];
      end else begin : g_no_back
        assign evt_alloc_back[g] = 1'b0;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          evt_alloc_q[g*17+:17] <= 17'd0;
        end else if (evt_alloc_step[g]) begin
          evt_alloc_q[g*17+:17] <= evt_alloc_q[g*17+:17] + 1'b1;
        end else if (evt_alloc_back[g]) begin
          evt_alloc_q[g*17+:17] <= evt_alloc_q[g*17+:17] - 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (evt_capture) begin
      ent_ring_q[ent_cap_idx*RING_IDX_W+:RING_IDX_W] <= evt_cap_ring;
      ent_session_q[ent_cap_idx] <= evt_cap_session;
      ent_sess_idx_q[ent_cap_idx*SESS_IDX_W+:SESS_IDX_W] <= evt_rewrite ? evt_park_pick : evt_sq_session;
      ent_rewrite_q[ent_cap_idx] <= evt_rewrite;
      if (evt_rewrite) begin
        ent_phase_q[ent_cap_idx] <= evt_park_pick_phase;
        ent_slot_q[ent_cap_idx*16+:16] <= evt_park_pick_slot;
      end else begin
        ent_phase_q[ent_cap_idx] <= !evt_cap_alloc[evt_cap_log2];
        ent_slot_q[ent_cap_idx*16+:16] <= evt_cap_alloc[15:0] & evt_cap_mask;
      end
    end
  end

  // one load enable per entry
  wire [ENT_W-1:0] ent_cap_entry = entry_of(evt_cap_rec);
  integer e;

  always @(posedge clk) begin
    for (e = 0; e < OUTSTANDING; e = e + 1) begin
      if (evt_capture && ent_cap_idx == e[ENT_IDX_W-1:0]) begin
        ent_rec_q[e*ENT_W+:ENT_W] <= ent_cap_entry;
      end
    end
  end

  // capture to completion, one step a cycle
  reg [DONE_LAT-1:0] pipe_valid_q;
  reg [DONE_LAT*ENT_IDX_W-1:0] pipe_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= {DONE_LAT{1'b0}};
      pipe_idx_q   <= {(DONE_LAT * ENT_IDX_W) {1'b0}};
    end else begin
      pipe_valid_q <= {pipe_valid_q[DONE_LAT-2:0], evt_capture};
      pipe_idx_q   <= {pipe_idx_q[(DONE_LAT-1)*ENT_IDX_W-1:0], ent_cap_idx};
    end
  end

  // stamps, taken at capture
  wire [ENT_IDX_W-1:0] pipe_idx_s1 = pipe_idx_q[0+:ENT_IDX_W];
  reg pipe_sof_en_s1;
  reg [15:0] pipe_sof_s1;
  reg pipe_txc_en_s1;
  reg [15:0] pipe_txc_s1;
  wire [63:0] pipe_rx_ns;
  wire [63:0] pipe_tx_ns;

  always @(posedge clk) begin
    pipe_sof_en_s1 <= evt_cap_rec[RC_SOF_EN];
    pipe_sof_s1    <= evt_cap_rec[RC_SOF_LSB+:16];
    pipe_txc_en_s1 <= evt_cap_rec[RC_TXC_EN];
    pipe_txc_s1    <= evt_cap_rec[RC_TXC_LSB+:16];
  end

  ut_host_evt_stamp u_stamp (
      .clk     (clk),
      .enable_i({pipe_txc_en_s1, pipe_sof_en_s1}),
      .stamp_i ({pipe_txc_s1, pipe_sof_s1}),
      .cycle_i (time_stamp_i),
      .now_i   (time_now_i),
      .incr_i  (time_incr_i),
      .ns_o    ({pipe_tx_ns, pipe_rx_ns})
  );

  // address, low half then high half
  wire [RING_IDX_W-1:0] pipe_ring_s1 = ent_ring_q[pipe_idx_s1*RING_IDX_W+:RING_IDX_W];
  wire [63:0] pipe_base_s1 = ring_base_i[pipe_ring_s1*64+:64];
  reg [32:0] pipe_addr_lo_s2;
  reg [31:0] pipe_base_hi_s2;
  reg [31:0] pipe_addr_lo_s3;
  reg [31:0] pipe_addr_hi_s3;

  always @(posedge clk) begin
    pipe_addr_lo_s2 <= {1'b0, pipe_base_s1[31:0]} + {11'd0, ent_slot_q[pipe_idx_s1*16+:16], 6'd0};
    pipe_base_hi_s2 <= pipe_base_s1[63:32];
    pipe_addr_lo_s3 <= pipe_addr_lo_s2[31:0];
    pipe_addr_hi_s3 <= pipe_base_hi_s2 + {31'd0, pipe_addr_lo_s2[32]};
  end

  wire [ENT_IDX_W-1:0] pipe_done_idx = pipe_idx_q[(DONE_LAT-1)*ENT_IDX_W+:ENT_IDX_W];
  wire pipe_done = pipe_valid_q[DONE_LAT-1];

  // The address waits in the entry's own register until the stamps arrive.
  // A parked record brings its stamps from its store.
  wire pipe_done_new = pipe_done && !ent_rewrite_q[pipe_done_idx];

  always @(posedge clk) begin
    if (pipe_valid_q[2]) begin
      ent_addr_q[pipe_idx_q[2*ENT_IDX_W+:ENT_IDX_W]*64+:64] <= {pipe_addr_hi_s3, pipe_addr_lo_s3};
    end
    if (evt_rewrite) begin
      ent_rx_ns_q[ent_cap_idx*64+:64] <= evt_park_pick_rx_ns;
      ent_tx_ns_q[ent_cap_idx*64+:64] <= evt_park_pick_tx_ns;
    end
    if (pipe_done_new) begin
      ent_rx_ns_q[pipe_done_idx*64+:64] <= pipe_rx_ns;
      ent_tx_ns_q[pipe_done_idx*64+:64] <= pipe_tx_ns;
    end
  end

  // ==========================================================================
  // AXI4 write address, data and response
  // ==========================================================================
  reg  [    PTR_W-1:0] evt_aw_ptr_q;
  reg  [    PTR_W-1:0] evt_w_ptr_q;
  reg  [          1:0] evt_beat_q;
  wire [ENT_IDX_W-1:0] evt_aw_idx = evt_aw_ptr_q[ENT_IDX_W-1:0];
  wire [ENT_IDX_W-1:0] evt_w_idx = evt_w_ptr_q[ENT_IDX_W-1:0];
  wire                 evt_aw_fire = m_axi_awvalid && m_axi_awready;
  wire                 evt_w_fire = m_axi_wvalid && m_axi_wready;

  assign evt_b_idx  = evt_b_ptr_q[ENT_IDX_W-1:0];
  assign evt_b_fire = m_axi_bvalid && m_axi_bready;

  assign m_axi_awvalid = (evt_aw_ptr_q != evt_cap_ptr_q) && ent_ready_q[evt_aw_idx];
  assign m_axi_awid    = AXI_ID;
  assign m_axi_awaddr  = ent_addr_q[evt_aw_idx*64+:64];
  assign m_axi_awlen   = AXI_LEN;
  assign m_axi_awsize  = AXI_SIZE;
  assign m_axi_awburst = AXI_INCR;
  assign m_axi_wvalid  = (evt_w_ptr_q != evt_aw_ptr_q);
  assign m_axi_wstrb   = 16'hFFFF;
  assign m_axi_wlast   = (evt_beat_q == 2'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_aw_ptr_q <= {PTR_W{1'b0}};
      evt_w_ptr_q  <= {PTR_W{1'b0}};
      evt_b_ptr_q  <= {PTR_W{1'b0}};
      evt_beat_q   <= 2'd0;
      ent_ready_q  <= {OUTSTANDING{1'b0}};
      ent_busy_q   <= {OUTSTANDING{1'b0}};
      m_axi_bready <= 1'b0;
    end else begin
      m_axi_bready <= 1'b1;
      if (evt_aw_fire) begin
        evt_aw_ptr_q <= evt_aw_ptr_q + 1'b1;
      end
      if (evt_w_fire) begin
        evt_beat_q <= evt_beat_q + 1'b1;
        if (m_axi_wlast) begin
          evt_w_ptr_q <= evt_w_ptr_q + 1'b1;
        end
      end
      if (evt_b_fire) begin
        evt_b_ptr_q <= evt_b_ptr_q + 1'b1;
        ent_ready_q[evt_b_idx] <= 1'b0;
        ent_busy_q[evt_b_idx] <= 1'b0;
      end
      if (pipe_done) begin
        ent_ready_q[pipe_done_idx] <= 1'b1;
      end
      if (evt_capture) begin
        ent_busy_q[ent_cap_idx] <= 1'b1;
      end
    end
  end

  // Retire in order, with the ring of the oldest burst. A session record
  // retires only when written with OKAY and nothing before it is parked.
  wire [RING_IDX_W-1:0] evt_b_ring = ent_ring_q[evt_b_idx*RING_IDX_W+:RING_IDX_W];
  wire evt_b_error = (m_axi_bresp != RESP_OKAY);
  wire [ENT_W-1:0] evt_b_entry = ent_rec_q[evt_b_idx*ENT_W+:ENT_W];

  assign evt_b_session  = ent_session_q[evt_b_idx];
  assign evt_b_sess_idx = ent_sess_idx_q[evt_b_idx*SESS_IDX_W+:SESS_IDX_W];
  assign evt_b_rewrite  = ent_rewrite_q[evt_b_idx];
  assign evt_b_kept     = evt_b_session && (evt_b_error || evt_keep_q[evt_b_sess_idx]);
  assign evt_b_fresh    = evt_b_fire && evt_b_session && !evt_b_rewrite;
  assign evt_b_park_rec = park_of(record_of(evt_b_entry));
  assign evt_b_slot     = ent_slot_q[evt_b_idx*16+:16];
  assign evt_b_phase    = ent_phase_q[evt_b_idx];
  assign evt_b_rx_ns    = ent_rx_ns_q[evt_b_idx*64+:64];
  assign evt_b_tx_ns    = ent_tx_ns_q[evt_b_idx*64+:64];

  // sessions with a burst in flight
  always @* begin : p_flying
    evt_sess_flying = {K{1'b0}};
    for (i = 0; i < OUTSTANDING; i = i + 1) begin
      if (ent_busy_q[i] && ent_session_q[i]) begin
        evt_sess_flying[ent_sess_idx_q[i*SESS_IDX_W+:SESS_IDX_W]] = 1'b1;
      end
    end
  end

  // A session keeps its responses from its first error until the host has
  // cleared the error and none of its records is in flight. The keep flag is
  // set before RING_STATUS bit 1 and cleared after it, so it alone gates the
  // session's records.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_keep_q <= {K{1'b0}};
    end else begin
      for (i = 0; i < K; i = i + 1) begin
        if (evt_b_fire && evt_b_session && evt_b_error && evt_b_sess_idx == i[SESS_IDX_W-1:0]) begin
          evt_keep_q[i] <= 1'b1;
        end else if (!ring_error_i[S+i] && !ring_error_o[S+i] && !evt_sess_flying[i]) begin
          evt_keep_q[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_retire_o  <= {RINGS{1'b0}};
      ring_error_o   <= {RINGS{1'b0}};
      evt_error_drop <= {S{1'b0}};
    end else begin
      ring_retire_o  <= {RINGS{1'b0}};
      ring_error_o   <= {RINGS{1'b0}};
      evt_error_drop <= {S{1'b0}};
      if (evt_b_fire) begin
        ring_retire_o[evt_b_ring] <= !evt_b_kept;
        ring_error_o[evt_b_ring]  <= evt_b_error;
        if (evt_b_ring < S) begin
          evt_error_drop[evt_b_ring[STRAT_IDX_W-1:0]] <= evt_b_error;
        end
      end
    end
  end

  // ==========================================================================
  // Record layout
  // ==========================================================================
  reg [ENT_W-1:0] evt_w_entry;

  always @* begin
    evt_w_entry = {ENT_W{1'b0}};
    for (i = 0; i < OUTSTANDING; i = i + 1) begin
      if (evt_w_idx == i[ENT_IDX_W-1:0]) begin
        evt_w_entry = ent_rec_q[i*ENT_W+:ENT_W];
      end
    end
  end

  wire [RC_W-1:0] evt_w_rec = record_of(evt_w_entry);
  wire evt_w_phase = ent_phase_q[evt_w_idx];
  wire [63:0] evt_w_rx = ent_rx_ns_q[evt_w_idx*64+:64];
  wire [63:0] evt_w_tx = ent_tx_ns_q[evt_w_idx*64+:64];
  reg [511:0] evt_w_record;

  always @* begin
    evt_w_record = 512'd0;
    if (ent_session_q[evt_w_idx]) begin
      evt_w_record[0] = evt_w_phase;
      evt_w_record[5:4] = evt_w_rec[RC_KIND_LSB+:2];
      evt_w_record[8] = evt_w_rec[RC_REASON_LSB];
      evt_w_record[15:12] = evt_w_rec[RC_STRAT_LSB+:4];
      evt_w_record[31:16] = evt_w_rec[RC_COUNT_LSB+:16];
      evt_w_record[63:32] = evt_w_rec[RC_TCPSEQ_LSB+:32];
      evt_w_record[95:64] = evt_w_rec[RC_CLORD_LSB+:32];
      evt_w_record[99:96] = evt_w_rec[RC_SESSION_LSB+:4];
      evt_w_record[191:128] = evt_w_tx;
      evt_w_record[255:192] = evt_w_rx;
      evt_w_record[287:256] = evt_w_rec[RC_PRICE_LSB+:32];
      evt_w_record[319:288] = evt_w_rec[RC_QTY_LSB+:32];
    end else begin
      evt_w_record[0] = evt_w_phase;
      evt_w_record[7:4] = evt_w_rec[RC_KIND_LSB+:4];
      evt_w_record[11:8] = evt_w_rec[RC_REASON_LSB+:4];
      evt_w_record[15:12] = evt_w_rec[RC_STRAT_LSB+:4];
      evt_w_record[31:16] = evt_w_rec[RC_COUNT_LSB+:16];
      evt_w_record[63:32] = evt_w_rec[RC_FIRST_LSB+:32];
      evt_w_record[95:64] = evt_w_rec[RC_LAST_LSB+:32];
      evt_w_record[99:96] = evt_w_rec[RC_SESSION_LSB+:4];
      evt_w_record[104] = evt_w_rec[RC_FEED];
      evt_w_record[105] = evt_w_rec[RC_LINE];
      evt_w_record[191:128] = evt_w_rx;
      evt_w_record[255:192] = evt_w_tx;
      evt_w_record[287:256] = evt_w_rec[RC_PRICE_LSB+:32];
      evt_w_record[319:288] = evt_w_rec[RC_QTY_LSB+:32];
      evt_w_record[351:320] = evt_w_rec[RC_CLORD_LSB+:32];
      evt_w_record[383:352] = evt_w_rec[RC_TCPSEQ_LSB+:32];
    end
  end

  assign m_axi_wdata = evt_w_record[evt_beat_q*128+:128];

endmodule
