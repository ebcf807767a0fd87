// ============================================================================
// ut_book_cfg.v : host access to the book table
// ============================================================================

module ut_book_cfg #(
    parameter FEED   = 0,
    parameter INSTRS = 0
) (
    clk,
    rst_n,
    cfg_req_i,
    cfg_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    refused_o,
    rd_req_o,
    rd_grant_i,
    index_o,
    fwd_entry_i,
    snoop_write_i,
    snoop_instr_i,
    snoop_seq_i,
    merge_req_o,
    merge_grant_i,
    write_o,
    entry_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam CFG_TABLE_W = CFG_INDEX_LSB - CFG_TABLE_LSB;
  localparam CFG_INDEX_W = CFG_STRAT_LSB - CFG_INDEX_LSB;
  localparam CFG_UNIT_W = CFG_DATA_LSB - CFG_UNIT_LSB;
  localparam [CFG_UNIT_W-1:0] BOOK_UNIT = CFG_UNIT_BOOK + FEED;
  localparam BOOK_FORCE = CFG_DATA_LSB + BK_W;
  localparam BOOK_INSTRS = INSTRS > 0 ? INSTRS : UT_INSTRS;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_READ = 3'd1;
  localparam [STATE_W-1:0] ST_CAPTURE = 3'd2;
  localparam [STATE_W-1:0] ST_MERGE = 3'd3;
  localparam [STATE_W-1:0] ST_DONE = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire cfg_req_i;
  /* verilator lint_off UNUSEDSIGNAL */  // strategy field and data above FORCE unused
  input wire [CFG_W-1:0] cfg_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg cfg_ack_o;
  output reg cfg_err_o;
  output reg [CFG_DATA_W-1:0] cfg_rdata_o;
  output reg refused_o;
  output wire rd_req_o;
  input wire rd_grant_i;
  output wire [INSTR_W-1:0] index_o;
  input wire [BK_W-1:0] fwd_entry_i;
  input wire snoop_write_i;
  input wire [INSTR_W-1:0] snoop_instr_i;
  input wire [SEQ_W-1:0] snoop_seq_i;
  output wire merge_req_o;
  input wire merge_grant_i;
  output wire write_o;
  output wire [BK_W-1:0] entry_o;

  // --------------------------------------------------------------------------
  // Request decode
  // --------------------------------------------------------------------------
  reg [STATE_W-1:0] cfg_state_q;
  reg [SEQ_W-1:0] cfg_stored_seq_q;
  reg cfg_refuse_q;
  reg cfg_settled_q;

  wire cfg_mine = cfg_req_i && cfg_i[CFG_UNIT_LSB+:CFG_UNIT_W] == BOOK_UNIT;
  wire cfg_write = cfg_i[CFG_WRITE];
  wire [CFG_INDEX_W-1:0] cfg_index = cfg_i[CFG_INDEX_LSB+:CFG_INDEX_W];
  wire cfg_bad = !cfg_i[CFG_ADMIN] ||
                 cfg_i[CFG_TABLE_LSB+:CFG_TABLE_W] != TBL_BOOK_ENTRY ||
                 cfg_index >= BOOK_INSTRS;

  assign index_o = cfg_index[INSTR_W-1:0];
  assign entry_o = cfg_i[CFG_DATA_LSB+:BK_W];
  assign rd_req_o = cfg_state_q == ST_READ;
  assign merge_req_o = cfg_state_q == ST_MERGE && cfg_settled_q;

  // sequence check, newer when (stored - written) is positive as signed
  wire [SEQ_W-1:0] cfg_seq_diff = cfg_stored_seq_q - entry_o[BK_SEQ+:SEQ_W];
  wire cfg_refuse = !cfg_i[BOOK_FORCE] && !cfg_seq_diff[SEQ_W-1] && cfg_seq_diff != {SEQ_W{1'b0}};
  wire cfg_seq_update = cfg_state_q == ST_CAPTURE || (snoop_write_i && snoop_instr_i == index_o);

  assign write_o = !cfg_refuse_q;

  // --------------------------------------------------------------------------
  // Access sequence
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_state_q <= ST_IDLE;
      cfg_ack_o   <= 1'b0;
      cfg_err_o   <= 1'b0;
      cfg_rdata_o <= {CFG_DATA_W{1'b0}};
      refused_o   <= 1'b0;
    end else begin
      cfg_ack_o   <= 1'b0;
      cfg_err_o   <= 1'b0;
      cfg_rdata_o <= {CFG_DATA_W{1'b0}};
      refused_o   <= 1'b0;
      case (cfg_state_q)
        ST_IDLE: begin
          if (cfg_mine && cfg_bad) begin
            cfg_ack_o   <= 1'b1;
            cfg_err_o   <= 1'b1;
            cfg_state_q <= ST_DONE;
          end else if (cfg_mine) begin
            cfg_state_q <= ST_READ;
          end
        end
        ST_READ: begin
          if (rd_grant_i) begin
            cfg_state_q <= ST_CAPTURE;
          end
        end
        ST_CAPTURE: begin
          if (cfg_write) begin
            cfg_state_q <= ST_MERGE;
          end else begin
            cfg_ack_o <= 1'b1;
            cfg_rdata_o[BK_W-1:0] <= fwd_entry_i;
            cfg_state_q <= ST_DONE;
          end
        end
        ST_MERGE: begin
          if (merge_grant_i) begin
            cfg_ack_o   <= 1'b1;
            cfg_err_o   <= cfg_refuse_q;
            refused_o   <= cfg_refuse_q;
            cfg_state_q <= ST_DONE;
          end
        end
        default: begin
          cfg_state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Stored sequence
  // --------------------------------------------------------------------------
  // The sequence compare is registered to keep it out of the merge and
  // forwarding path. The write merges only once the registered verdict
  // matches the stored sequence, which costs a cycle after every change.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_settled_q <= 1'b0;
    end else begin
      cfg_settled_q <= !cfg_seq_update;
    end
  end

  always @(posedge clk) begin
    if (cfg_state_q == ST_CAPTURE) begin
      cfg_stored_seq_q <= fwd_entry_i[BK_SEQ+:SEQ_W];
    end else if (cfg_seq_update) begin
      cfg_stored_seq_q <= snoop_seq_i;
    end
    cfg_refuse_q <= cfg_refuse;
  end

endmodule
