// ============================================================================
// ut_txb_chk.sv : transmit builder port assertions
// ============================================================================

module ut_txb_chk #(
    parameter PORT = 0
) (
    clk,
    rst_n,
    soft_rst_i,
    gr_valid_i,
    gr_i,
    ready_o,
    xg_txd_o,
    xg_txc_o,
    xg_tx_ready_i,
    cfg_req_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    stx_valid_o,
    stx_o,
    rel_valid_o,
    tx_frame_o,
    lf_valid_o,
    lf_o,
    host_req_o,
    hs_ready_o,
    txb_reserve_open_q,
    txb_take,
    txb_busy_q,
    txb_list_full,
    txb_session_write,
    txb_commit,
    txb_rollback,
    txb_take_host,
    txb_done_now,
    txb_abort_now,
    txb_host_free,
    txb_host_taken_q
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic soft_rst_i;
  input logic gr_valid_i;
  input logic [GR_W-1:0] gr_i;
  input logic ready_o;
  input logic [31:0] xg_txd_o;
  input logic [3:0] xg_txc_o;
  input logic xg_tx_ready_i;
  input logic cfg_req_i;
  input logic cfg_ack_o;
  input logic cfg_err_o;
  input logic [CFG_DATA_W-1:0] cfg_rdata_o;
  input logic stx_valid_o;
  input logic [STX_W-1:0] stx_o;
  input logic rel_valid_o;
  input logic tx_frame_o;
  input logic lf_valid_o;
  input logic [EV_W-1:0] lf_o;
  input logic host_req_o;
  input logic hs_ready_o;
  input logic txb_reserve_open_q;
  input logic txb_take;
  input logic txb_busy_q;
  input logic txb_list_full;
  input logic txb_session_write;
  input logic txb_commit;
  input logic txb_rollback;
  input logic txb_take_host;
  input logic txb_done_now;
  input logic txb_abort_now;
  input logic txb_host_free;
  input logic txb_host_taken_q;

  localparam SPP = UT_SESSIONS / UT_ORDER_PORTS;
  localparam SBASE = (PORT >= UT_FEED_PORTS) ? (PORT - UT_FEED_PORTS) * SPP : 0;

  wire [SESSION_W-1:0] chk_session = gr_i[GR_SESSION_LSB+:SESSION_W];
  wire chk_host_grant = gr_valid_i && (gr_i[GR_KIND_LSB+:2] != KIND_ORDER);
  wire chk_order_record = stx_valid_o && (stx_o[STX_KIND_LSB+:2] == KIND_ORDER);

  // --------------------------------------------------------------------------
  // Grant handshake
  // --------------------------------------------------------------------------
  // A grant is taken in a cycle with ready high, and the scheduler holds it
  // while ready is low.
  a_ready_falls :
  assert property (@(posedge clk) disable iff (!rst_n) gr_valid_i && ready_o |=> !ready_o);

  a_grant_session :
  assert property (@(posedge clk) disable iff (!rst_n)
      gr_valid_i && !chk_host_grant |-> (chk_session >= SBASE) && (chk_session < SBASE + SPP));

  // ready is a register, so it falls in the second cycle of a soft reset
  a_ready_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rst_i |=> !ready_o);

  a_ready_list_full :
  assert property (@(posedge clk) disable iff (!rst_n) txb_list_full |=> !ready_o);

  generate
    if (PORT < UT_FEED_PORTS) begin : g_feed_port
      a_ready_feed_port :
      assert property (@(posedge clk) disable iff (!rst_n) !ready_o && !host_req_o);

      a_feed_no_records :
      assert property (@(posedge clk) disable iff (!rst_n) !stx_valid_o && !lf_valid_o);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Host frames
  // --------------------------------------------------------------------------
  a_host_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) chk_host_grant |-> host_req_o);

  // the request stays up until its grant is taken, also while a grant waits
  a_host_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_o && !(chk_host_grant && ready_o) |=> host_req_o);

  // a waiting frame holds the buffer, so the stream slice is stalled
  a_host_buffer_full :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_o |-> !hs_ready_o);

  // Every take ends once, by its Terminate or by an abort. An abort in the
  // take cycle ends the frame being taken, which is then never open.
  logic chk_frame_open_q;
  logic chk_frame_host_q;

  wire chk_end = txb_done_now || txb_abort_now;
  wire chk_host_end = txb_take ? (txb_abort_now && txb_take_host) : (chk_end && chk_frame_host_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_frame_open_q <= 1'b0;
      chk_frame_host_q <= 1'b0;
    end else if (txb_take) begin
      chk_frame_open_q <= !txb_abort_now;
      chk_frame_host_q <= txb_take_host;
    end else if (chk_end) begin
      chk_frame_open_q <= 1'b0;
    end
  end

  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      txb_take |-> !chk_frame_open_q && !txb_done_now);

  a_end_open :
  assert property (@(posedge clk) disable iff (!rst_n) chk_end && !txb_take |-> chk_frame_open_q);

  // the buffer is freed exactly when a host frame ends
  a_host_free :
  assert property (@(posedge clk) disable iff (!rst_n) txb_host_free == chk_host_end);

  // the take flag is up exactly while a host frame is open
  a_host_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      txb_host_taken_q == (chk_frame_open_q && chk_frame_host_q));

  // --------------------------------------------------------------------------
  // Session state
  // --------------------------------------------------------------------------
  a_session_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      txb_session_write |-> !txb_busy_q && !txb_take && !txb_commit && !txb_rollback);

  a_commit_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) !(txb_commit && txb_rollback));

  // one reservation open at a time
  a_one_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) txb_take |-> !txb_reserve_open_q);

  // --------------------------------------------------------------------------
  // Transmit pins
  // --------------------------------------------------------------------------
  a_hold_word :
  assert property (@(posedge clk) disable iff (!rst_n) !xg_tx_ready_i |=> $stable(
      xg_txd_o
  ) && $stable(
      xg_txc_o
  ));

  a_ready_idle_pins :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_o |-> (xg_txc_o == 4'hF) && (xg_txd_o == {4{XG_IDLE}}));

  // Bytes of Terminate and Idle since the last frame ended, counted on the
  // words the PCS takes. A ready raised before the gap ends must still leave
  // 12 bytes before the next Start.
  wire chk_start_word = xg_txc_o[0] && (xg_txd_o[7:0] == XG_START);
  logic chk_in_frame_q;
  int chk_gap_q;
  int chk_term_bytes;

  always_comb begin
    chk_term_bytes = -1;
    for (int k = LANES - 1; k >= 0; k--) begin
      if (xg_txc_o[k] && xg_txd_o[8*k+:8] == XG_TERM) chk_term_bytes = LANES - k;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_frame_q <= 1'b0;
      chk_gap_q      <= 12;
    end else if (xg_tx_ready_i) begin
      if (chk_start_word) begin
        chk_in_frame_q <= 1'b1;
        chk_gap_q      <= 0;
      end else if (chk_in_frame_q && chk_term_bytes >= 0) begin
        chk_in_frame_q <= 1'b0;
        chk_gap_q      <= chk_term_bytes;
      end else if (!chk_in_frame_q && chk_gap_q < 12) begin
        chk_gap_q <= chk_gap_q + LANES;
      end
    end
  end

  a_min_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      xg_tx_ready_i && chk_start_word |-> chk_gap_q >= 12);

  genvar lane;
  generate
    for (lane = 1; lane < LANES; lane = lane + 1) begin : g_lane
      a_start_lane0 :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(xg_txc_o[lane] && xg_txd_o[8*lane+:8] == XG_START));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  a_release_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid_o |-> chk_order_record && stx_o[STX_ABORT]);

  a_frame_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      stx_valid_o |-> (tx_frame_o != stx_o[STX_ABORT]));

  a_record_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_order_record |-> (rel_valid_o != tx_frame_o));

  a_late_fail_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      lf_valid_o |-> (lf_o[EV_TYPE_LSB+:4] == EV_LATEFAIL));

  // --------------------------------------------------------------------------
  // Configuration bus
  // --------------------------------------------------------------------------
  a_cfg_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack_o |-> cfg_req_i);

endmodule

bind ut_txb ut_txb_chk #(
    .PORT(PORT)
) ut_txb_chk_i (
    .clk               (clk),
    .rst_n             (rst_n),
    .soft_rst_i        (soft_rst_i),
    .gr_valid_i        (gr_valid_i),
    .gr_i              (gr_i),
    .ready_o           (ready_o),
    .xg_txd_o          (xg_txd_o),
    .xg_txc_o          (xg_txc_o),
    .xg_tx_ready_i     (xg_tx_ready_i),
    .cfg_req_i         (cfg_req_i),
    .cfg_ack_o         (cfg_ack_o),
    .cfg_err_o         (cfg_err_o),
    .cfg_rdata_o       (cfg_rdata_o),
    .stx_valid_o       (stx_valid_o),
    .stx_o             (stx_o),
    .rel_valid_o       (rel_valid_o),
    .tx_frame_o        (tx_frame_o),
    .lf_valid_o        (lf_valid_o),
    .lf_o              (lf_o),
    .host_req_o        (host_req_o),
    .hs_ready_o        (hs_ready_o),
    .txb_reserve_open_q(txb_reserve_open_q),
    .txb_take          (txb_take),
    .txb_busy_q        (txb_busy_q),
    .txb_list_full     (txb_list_full),
    .txb_session_write (txb_session_write),
    .txb_commit        (txb_commit),
    .txb_rollback      (txb_rollback),
    .txb_take_host     (txb_take_host),
    .txb_done_now      (txb_done_now),
    .txb_abort_now     (txb_abort_now),
    .txb_host_free     (txb_host_free),
    .txb_host_taken_q  (txb_host_taken_q)
);
