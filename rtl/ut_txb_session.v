// ============================================================================
// ut_txb_session.v : transmit tables access and session registers
// ============================================================================

module ut_txb_session (
    clk,
    rst_n,
    cfg_req_i,
    cfg_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    read_issue_i,
    tmpl_rdata_i,
    tmpl_go_o,
    busy_i,
    take_i,
    cfg_wait_o,
    session_write_o,
    take_local_i,
    snd_nxt_o,
    ack_o,
    window_o,
    clord_o,
    ipid_o,
    commit_i,
    rollback_i,
    frame_local_i,
    frame_snd_i,
    frame_clord_i,
    frame_ipid_i,
    advance_i,
    advance_snd_i,
    advance_clord_i,
    advance_ipid_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  parameter PORT = 0;
  parameter SESSION_COUNT = UT_SESSIONS;

  localparam integer SESSIONS_PER_PORT = SESSION_COUNT / UT_ORDER_PORTS;
  localparam LOCAL_W = (SESSIONS_PER_PORT > 1) ? $clog2(SESSIONS_PER_PORT) : 1;
  localparam CHUNK_BITS = 256;

  input wire clk;
  input wire rst_n;
  input wire cfg_req_i;
  /* verilator lint_off UNUSEDSIGNAL */  // strategy and upper data bits: both tables are admin only
  input wire [CFG_W-1:0] cfg_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg cfg_ack_o;
  output reg cfg_err_o;
  output reg [CFG_DATA_W-1:0] cfg_rdata_o;
  input wire read_issue_i;
  input wire [CHUNK_BITS-1:0] tmpl_rdata_i;
  output wire tmpl_go_o;
  input wire busy_i;
  input wire take_i;
  output wire cfg_wait_o;
  output wire session_write_o;
  /* verilator lint_off UNUSEDSIGNAL */  // unread on feed ports, which have no sessions
  input wire [LOCAL_W-1:0] take_local_i;
  input wire commit_i;
  input wire rollback_i;
  input wire [LOCAL_W-1:0] frame_local_i;
  input wire [SEQ_W-1:0] frame_snd_i;
  input wire [31:0] frame_clord_i;
  input wire [15:0] frame_ipid_i;
  input wire [15:0] advance_i;
  input wire advance_snd_i;
  input wire advance_clord_i;
  input wire advance_ipid_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [SEQ_W-1:0] snd_nxt_o;
  output wire [SEQ_W-1:0] ack_o;
  output wire [15:0] window_o;
  output wire [31:0] clord_o;
  output wire [15:0] ipid_o;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam ORDER_PORT = (PORT >= UT_FEED_PORTS) ? 1 : 0;
  localparam ORDER_INDEX = ORDER_PORT ? (PORT - UT_FEED_PORTS) : 0;
  localparam integer SESSION_FIRST = ORDER_INDEX * SESSIONS_PER_PORT;
  localparam [SESSION_W-1:0] SESSION_BASE = SESSION_FIRST[SESSION_W-1:0];
  localparam [15:0] SESSION_LIMIT = SESSIONS_PER_PORT[15:0];
  localparam integer UNIT_NUMBER = {27'd0, CFG_UNIT_TXB} + PORT;
  localparam [4:0] UNIT_SELF = UNIT_NUMBER[4:0];
  localparam TMEM_DEPTH = UT_TEMPLATES * UT_TEMPLATE_BYTES / 32;

  localparam SS_MASK_SND = 0;
  localparam SS_MASK_ACK = 1;
  localparam SS_MASK_WIN = 2;
  localparam SS_MASK_CLORD = 3;
  localparam SS_MASK_IPID = 4;

  localparam CFG_ST_W = 2;
  localparam [CFG_ST_W-1:0] CFG_IDLE = 2'd0;
  localparam [CFG_ST_W-1:0] CFG_READ = 2'd1;
  localparam [CFG_ST_W-1:0] CFG_DONE = 2'd2;

  // ==========================================================================
  // Configuration bus
  // ==========================================================================
  reg [CFG_ST_W-1:0] txb_cfg_state_q;

  wire txb_cfg_write = cfg_i[CFG_WRITE];
  wire [15:0] txb_cfg_index = cfg_i[CFG_INDEX_LSB+:16];
  wire [CFG_DATA_W-1:0] txb_session_rdata;

  wire [4:0] txb_cfg_unit = cfg_i[CFG_UNIT_LSB+:5];
  wire [3:0] txb_cfg_table = cfg_i[CFG_TABLE_LSB+:4];
  wire txb_cfg_admin = cfg_i[CFG_ADMIN];
  wire [15:0] txb_cfg_session_offset = txb_cfg_index - {{(16 - SESSION_W) {1'b0}}, SESSION_BASE};
  /* verilator lint_off UNUSEDSIGNAL */  // unread on feed ports, which have no templates or sessions
  wire [LOCAL_W-1:0] txb_cfg_local = txb_cfg_session_offset[LOCAL_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire txb_cfg_hit = cfg_req_i && (txb_cfg_unit == UNIT_SELF) && (txb_cfg_state_q == CFG_IDLE);
  wire txb_cfg_is_tmpl = ORDER_PORT && txb_cfg_admin && (txb_cfg_table == TBL_TXB_TEMPLATE) &&
      (txb_cfg_index < TMEM_DEPTH);
  wire txb_cfg_is_session = ORDER_PORT && txb_cfg_admin && (txb_cfg_table == TBL_TXB_SESSION) &&
      (txb_cfg_session_offset < SESSION_LIMIT);

  // Session accesses wait while a frame of the port is granted or on the
  // wire, and hold off the next grant meanwhile so that they cannot starve.
  wire txb_session_free = !busy_i && !take_i;
  wire txb_cfg_session_go = txb_cfg_hit && txb_cfg_is_session && txb_session_free;
  wire txb_cfg_bad = txb_cfg_hit && !txb_cfg_is_tmpl && !txb_cfg_is_session;

  assign cfg_wait_o = txb_cfg_hit && txb_cfg_is_session;
  assign tmpl_go_o  = txb_cfg_hit && txb_cfg_is_tmpl && !read_issue_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txb_cfg_state_q <= CFG_IDLE;
      cfg_ack_o       <= 1'b0;
      cfg_err_o       <= 1'b0;
      cfg_rdata_o     <= {CFG_DATA_W{1'b0}};
    end else begin
      cfg_ack_o   <= 1'b0;
      cfg_err_o   <= 1'b0;
      cfg_rdata_o <= {CFG_DATA_W{1'b0}};
      case (txb_cfg_state_q)
        CFG_IDLE: begin
          if (txb_cfg_bad) begin
            cfg_ack_o       <= 1'b1;
            cfg_err_o       <= 1'b1;
            txb_cfg_state_q <= CFG_DONE;
          end else if (tmpl_go_o) begin
            cfg_ack_o       <= txb_cfg_write;
            txb_cfg_state_q <= txb_cfg_write ? CFG_DONE : CFG_READ;
          end else if (txb_cfg_session_go) begin
            cfg_ack_o       <= 1'b1;
            cfg_rdata_o     <= txb_cfg_write ? {CFG_DATA_W{1'b0}} : txb_session_rdata;
            txb_cfg_state_q <= CFG_DONE;
          end
        end
        CFG_READ: begin
          cfg_ack_o                   <= 1'b1;
          cfg_rdata_o[CHUNK_BITS-1:0] <= tmpl_rdata_i;
          txb_cfg_state_q             <= CFG_DONE;
        end
        default: begin
          txb_cfg_state_q <= CFG_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Session registers (order ports only)
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // the session layout leaves gaps
  wire [CFG_DATA_W-1:0] txb_cfg_data = cfg_i[CFG_DATA_LSB+:CFG_DATA_W];
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // unread on feed ports, which have no sessions
  wire [ SS_MASK_W-1:0] txb_cfg_mask = txb_cfg_data[SS_MASK_LSB+:SS_MASK_W];
  /* verilator lint_on UNUSEDSIGNAL */

  assign session_write_o = txb_cfg_session_go && txb_cfg_write;

  generate
    if (ORDER_PORT) begin : g_session
      reg [SEQ_W-1:0] snd_nxt_q[0:SESSIONS_PER_PORT-1];
      reg [SEQ_W-1:0] ack_q[0:SESSIONS_PER_PORT-1];
      reg [15:0] window_q[0:SESSIONS_PER_PORT-1];
      reg [31:0] clord_q[0:SESSIONS_PER_PORT-1];
      reg [15:0] ipid_q[0:SESSIONS_PER_PORT-1];
      integer session;

      // A frame's commit or rollback never meets a host write, which waits
      // until the frame's record has left.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (session = 0; session < SESSIONS_PER_PORT; session = session + 1) begin
            snd_nxt_q[session] <= {SEQ_W{1'b0}};
            ack_q[session]     <= {SEQ_W{1'b0}};
            window_q[session]  <= 16'd0;
            clord_q[session]   <= 32'd0;
            ipid_q[session]    <= 16'd0;
          end
        end else if (commit_i) begin
          if (advance_snd_i) begin
            snd_nxt_q[frame_local_i] <= frame_snd_i + {16'd0, advance_i};
          end
          if (advance_clord_i) begin
            clord_q[frame_local_i] <= frame_clord_i + 1'b1;
          end
          if (advance_ipid_i) begin
            ipid_q[frame_local_i] <= frame_ipid_i + 1'b1;
          end
        end else if (rollback_i) begin
          if (advance_snd_i) begin
            snd_nxt_q[frame_local_i] <= frame_snd_i;
          end
          if (advance_clord_i) begin
            clord_q[frame_local_i] <= frame_clord_i;
          end
          if (advance_ipid_i) begin
            ipid_q[frame_local_i] <= frame_ipid_i;
          end
        end else if (session_write_o) begin
          if (txb_cfg_mask[SS_MASK_SND]) begin
            snd_nxt_q[txb_cfg_local] <= txb_cfg_data[SS_SND_NXT_LSB+:SEQ_W];
          end
          if (txb_cfg_mask[SS_MASK_ACK]) begin
            ack_q[txb_cfg_local] <= txb_cfg_data[SS_ACK_LSB+:SEQ_W];
          end
          if (txb_cfg_mask[SS_MASK_WIN]) begin
            window_q[txb_cfg_local] <= txb_cfg_data[SS_WINDOW_LSB+:16];
          end
          if (txb_cfg_mask[SS_MASK_CLORD]) begin
            clord_q[txb_cfg_local] <= txb_cfg_data[SS_CLORD_LSB+:32];
          end
          if (txb_cfg_mask[SS_MASK_IPID]) begin
            ipid_q[txb_cfg_local] <= txb_cfg_data[SS_IPID_LSB+:16];
          end
        end
      end

      assign snd_nxt_o = snd_nxt_q[take_local_i];
      assign ack_o = ack_q[take_local_i];
      assign window_o = window_q[take_local_i];
      assign clord_o = clord_q[take_local_i];
      assign ipid_o = ipid_q[take_local_i];

      assign txb_session_rdata[SS_SND_NXT_LSB+:SEQ_W] = snd_nxt_q[txb_cfg_local];
      assign txb_session_rdata[SS_ACK_LSB+:SEQ_W] = ack_q[txb_cfg_local];
      assign txb_session_rdata[SS_WINDOW_LSB+:32] = {16'd0, window_q[txb_cfg_local]};
      assign txb_session_rdata[SS_CLORD_LSB+:32] = clord_q[txb_cfg_local];
      assign txb_session_rdata[SS_IPID_LSB-1:SS_MASK_LSB] = {(SS_IPID_LSB - SS_MASK_LSB) {1'b0}};
      assign txb_session_rdata[SS_IPID_LSB+:16] = ipid_q[txb_cfg_local];
      assign txb_session_rdata[CFG_DATA_W-1:SS_IPID_LSB+16] =
          {(CFG_DATA_W - SS_IPID_LSB - 16) {1'b0}};
    end else begin : g_no_session
      assign snd_nxt_o         = {SEQ_W{1'b0}};
      assign ack_o             = {SEQ_W{1'b0}};
      assign window_o          = 16'd0;
      assign clord_o           = 32'd0;
      assign ipid_o            = 16'd0;
      assign txb_session_rdata = {CFG_DATA_W{1'b0}};
    end
  endgenerate

endmodule
