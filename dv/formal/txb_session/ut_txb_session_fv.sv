// ============================================================================
// ut_txb_session_fv.sv : session reservation and rollback properties
// ============================================================================

module ut_txb_session_fv #(
    parameter PORT = 0
) (
    clk,
    rst_n,
    take,
    issue,
    aborted_q,
    commit,
    rollback,
    session_write,
    write_local,
    write_mask,
    write_data,
    snd_nxt,
    clord,
    ipid
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam SESSIONS_PER_PORT = UT_SESSIONS / UT_ORDER_PORTS;
  localparam LOCAL_W = (SESSIONS_PER_PORT > 1) ? $clog2(SESSIONS_PER_PORT) : 1;

  input wire clk;
  input wire rst_n;
  input wire take;
  input wire issue;
  input wire aborted_q;
  input wire commit;
  input wire rollback;
  input wire session_write;
  input wire [LOCAL_W-1:0] write_local;
  input wire [SS_MASK_W-1:0] write_mask;
  input wire [CFG_DATA_W-1:0] write_data;
  input wire [SESSIONS_PER_PORT*SEQ_W-1:0] snd_nxt;
  input wire [SESSIONS_PER_PORT*32-1:0] clord;
  input wire [SESSIONS_PER_PORT*16-1:0] ipid;

  // ==========================================================================
  // Frame tracking
  // ==========================================================================
  reg fv_open_q;
  reg fv_committed_q;
  reg [SESSIONS_PER_PORT*SEQ_W-1:0] fv_snd_q;
  reg [SESSIONS_PER_PORT*32-1:0] fv_clord_q;
  reg [SESSIONS_PER_PORT*16-1:0] fv_ipid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_open_q      <= 1'b0;
      fv_committed_q <= 1'b0;
    end else begin
      if (take) begin
        fv_open_q <= 1'b1;
      end else if (issue) begin
        fv_open_q <= 1'b0;
      end

      if (take) begin
        fv_committed_q <= 1'b0;
      end else if (commit) begin
        fv_committed_q <= 1'b1;
      end
    end
  end

  // session registers as the frame found them
  always @(posedge clk) begin
    if (take) begin
      fv_snd_q   <= snd_nxt;
      fv_clord_q <= clord;
      fv_ipid_q  <= ipid;
    end
  end

  // ==========================================================================
  // Host write tracking
  // ==========================================================================
  reg fv_write_q;
  reg [LOCAL_W-1:0] fv_write_local_q;
  reg [SS_MASK_W-1:0] fv_write_mask_q;
  reg [SEQ_W-1:0] fv_write_snd_q;
  reg [31:0] fv_write_clord_q;
  reg [15:0] fv_write_ipid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_write_q <= 1'b0;
    end else begin
      fv_write_q <= session_write;
    end
  end

  always @(posedge clk) begin
    fv_write_local_q <= write_local;
    fv_write_mask_q  <= write_mask;
    fv_write_snd_q   <= write_data[SS_SND_NXT_LSB+:SEQ_W];
    fv_write_clord_q <= write_data[SS_CLORD_LSB+:32];
    fv_write_ipid_q  <= write_data[SS_IPID_LSB+:16];
  end

  wire [SEQ_W-1:0] fv_snd_written = snd_nxt[fv_write_local_q*SEQ_W+:SEQ_W];
  wire [31:0] fv_clord_written = clord[fv_write_local_q*32+:32];
  wire [15:0] fv_ipid_written = ipid[fv_write_local_q*16+:16];

  wire fv_abort_end = rst_n && issue && aborted_q;

  reg fv_abort_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_abort_seen_q <= 1'b0;
    end else if (take) begin
      fv_abort_seen_q <= 1'b0;
    end else if (fv_abort_end && fv_committed_q) begin
      fv_abort_seen_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Rollback restores every session
  // ==========================================================================
  a_abort_snd_nxt :
  assert property (@(posedge clk) !fv_abort_end || (snd_nxt == fv_snd_q));

  a_abort_clord :
  assert property (@(posedge clk) !fv_abort_end || (clord == fv_clord_q));

  a_abort_ipid :
  assert property (@(posedge clk) !fv_abort_end || (ipid == fv_ipid_q));

  // ==========================================================================
  // Host writes and rollbacks never overlap
  // ==========================================================================
  a_write_outside_frame :
  assert property (@(posedge clk) !rst_n || !(session_write && fv_open_q));

  a_write_snd_nxt :
  assert property (@(posedge clk)
      !rst_n || !fv_write_q || !fv_write_mask_q[0] || (fv_snd_written == fv_write_snd_q));

  a_write_clord :
  assert property (@(posedge clk)
      !rst_n || !fv_write_q || !fv_write_mask_q[3] || (fv_clord_written == fv_write_clord_q));

  a_write_ipid :
  assert property (@(posedge clk)
      !rst_n || !fv_write_q || !fv_write_mask_q[4] || (fv_ipid_written == fv_write_ipid_q));

  // ==========================================================================
  // One reservation at a time
  // ==========================================================================
  a_take_closed :
  assert property (@(posedge clk) !rst_n || !(take && fv_open_q));

  a_commit_once :
  assert property (@(posedge clk) !rst_n || !(commit && (fv_committed_q || !fv_open_q)));

  a_rollback_committed :
  assert property (@(posedge clk) !rst_n || !(rollback && !fv_committed_q));

  // ==========================================================================
  // Reachability
  // ==========================================================================
  c_abort_committed :
  cover property (@(posedge clk) fv_abort_end && fv_committed_q);

  c_write_after_abort :
  cover property (@(posedge clk) session_write && fv_abort_seen_q);

endmodule

// The session arrays of one port, highest session first. The CI task builds
// two sessions per port and defines FV_TWO_SESSIONS.
`ifdef FV_TWO_SESSIONS
`define FV_PORT_SESSIONS(name) {u_session.g_session.name[1], u_session.g_session.name[0]}
`else
`define FV_PORT_SESSIONS(name) \
  {u_session.g_session.name[3], u_session.g_session.name[2], \
   u_session.g_session.name[1], u_session.g_session.name[0]}
`endif

bind ut_txb ut_txb_session_fv #(
    .PORT(PORT)
) ut_txb_session_fv_i (
    .clk          (clk),
    .rst_n        (rst_n),
    .take         (txb_take),
    .issue        (txb_issue),
    .aborted_q    (txb_aborted_q),
    .commit       (txb_commit),
    .rollback     (txb_rollback),
    .session_write(txb_session_write),
    .write_local  (u_session.txb_cfg_local),
    .write_mask   (u_session.txb_cfg_mask),
    .write_data   (u_session.txb_cfg_data),
    .snd_nxt      (`FV_PORT_SESSIONS(snd_nxt_q)),
    .clord        (`FV_PORT_SESSIONS(clord_q)),
    .ipid         (`FV_PORT_SESSIONS(ipid_q))
);
