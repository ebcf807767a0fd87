// ============================================================================
// ut_txb_prop.sv : session reservation and rollback assertions
// ============================================================================

module ut_txb_prop #(
    parameter PORT = 0
) (
    clk,
    rst_n,
    txb_take,
    txb_issue,
    txb_aborted_q,
    txb_commit,
    txb_rollback,
    txb_session_write
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam SPP = UT_SESSIONS / UT_ORDER_PORTS;
  localparam LOCAL_W = (SPP > 1) ? $clog2(SPP) : 1;

  input logic clk;
  input logic rst_n;
  input logic txb_take;
  input logic txb_issue;
  input logic txb_aborted_q;
  input logic txb_commit;
  input logic txb_rollback;
  input logic txb_session_write;

  // --------------------------------------------------------------------------
  // Frame tracking
  // --------------------------------------------------------------------------
  logic prop_open_q;
  logic prop_committed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prop_open_q      <= 1'b0;
      prop_committed_q <= 1'b0;
    end else begin
      if (txb_take) prop_open_q <= 1'b1;
      else if (txb_issue) prop_open_q <= 1'b0;

      if (txb_take) prop_committed_q <= 1'b0;
      else if (txb_commit) prop_committed_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // One reservation at a time
  // --------------------------------------------------------------------------
  a_take_closed :
  assert property (@(posedge clk) disable iff (!rst_n) txb_take |-> !prop_open_q);

  a_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      txb_commit |-> prop_open_q && !prop_committed_q);

  a_rollback_committed :
  assert property (@(posedge clk) disable iff (!rst_n) txb_rollback |-> prop_committed_q);

  a_write_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) txb_session_write |-> !prop_open_q);

  // --------------------------------------------------------------------------
  // Session registers (order ports only)
  // --------------------------------------------------------------------------
  // The registers are reached upwards through the transmit builder that the
  // checker is bound into, because feed ports have none.
  genvar k;
  generate
    if (PORT >= UT_FEED_PORTS) begin : g_order_port
      wire [LOCAL_W-1:0] prop_local = u_session.txb_cfg_local;
      wire [SS_MASK_W-1:0] prop_mask = u_session.txb_cfg_mask;
      wire [CFG_DATA_W-1:0] prop_data = u_session.txb_cfg_data;

      for (k = 0; k < SPP; k = k + 1) begin : g_session
        wire [SEQ_W-1:0] snd = u_session.g_session.snd_nxt_q[k];
        wire [31:0] clord = u_session.g_session.clord_q[k];
        wire [15:0] ipid = u_session.g_session.ipid_q[k];
        logic [SEQ_W-1:0] snd_at_take_q;
        logic [31:0] clord_at_take_q;
        logic [15:0] ipid_at_take_q;

        always_ff @(posedge clk) begin
          if (txb_take) begin
            snd_at_take_q   <= snd;
            clord_at_take_q <= clord;
            ipid_at_take_q  <= ipid;
          end
        end

        a_abort_restores :
        assert property (@(posedge clk) disable iff (!rst_n)
            txb_issue && txb_aborted_q |->
            (snd == snd_at_take_q) && (clord == clord_at_take_q) && (ipid == ipid_at_take_q));

        a_write_snd_nxt :
        assert property (@(posedge clk) disable iff (!rst_n)
            txb_session_write && (prop_local == k) && prop_mask[0] |=>
            snd == $past(prop_data[SS_SND_NXT_LSB+:SEQ_W]));

        a_write_clord :
        assert property (@(posedge clk) disable iff (!rst_n)
            txb_session_write && (prop_local == k) && prop_mask[3] |=>
            clord == $past(prop_data[SS_CLORD_LSB+:32]));

        a_write_ipid :
        assert property (@(posedge clk) disable iff (!rst_n)
            txb_session_write && (prop_local == k) && prop_mask[4] |=>
            ipid == $past(prop_data[SS_IPID_LSB+:16]));
      end
    end
  endgenerate

endmodule

bind ut_txb ut_txb_prop #(
    .PORT(PORT)
) ut_txb_prop_i (
    .clk              (clk),
    .rst_n            (rst_n),
    .txb_take         (txb_take),
    .txb_issue        (txb_issue),
    .txb_aborted_q    (txb_aborted_q),
    .txb_commit       (txb_commit),
    .txb_rollback     (txb_rollback),
    .txb_session_write(txb_session_write)
);
