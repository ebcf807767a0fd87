// ============================================================================
// ut_book_ctx.v : pending book update of one message
// ============================================================================

module ut_book_ctx #(
    parameter ID = 0
) (
    clk,
    rst_n,
    mh_valid_i,
    mh_i,
    mh_serial_i,
    is_valid_i,
    is_i,
    fl_valid_i,
    fl_i,
    me_valid_i,
    me_i,
    capture_i,
    fwd_entry_i,
    snoop_write_i,
    snoop_instr_i,
    snoop_entry_i,
    merge_i,
    ready_o,
    write_o,
    instr_o,
    entry_o,
    serial_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // Book roles 2 to 7 map in order onto the six value fields from BK_BID_PX.
  localparam BOOK_FIELDS = 6;
  localparam BOOK_LSB = BK_BID_PX;
  localparam [MSGID_W-1:0] CTX_ID = ID;

  input wire clk;
  input wire rst_n;
  input wire mh_valid_i;
  /* verilator lint_off UNUSEDSIGNAL */  // only the identifier and sequence are used
  input wire [MH_W-1:0] mh_i;
  input wire is_valid_i;
  input wire [IS_W-1:0] is_i;  // stamp unused
  input wire [LANES-1:0] fl_valid_i;
  input wire [LANES*FL_W-1:0] fl_i;  // upper value bits and stamps unused
  input wire me_valid_i;
  input wire [ME_W-1:0] me_i;  // the book ignores ME_OK
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SERIAL_W-1:0] mh_serial_i;
  input wire capture_i;
  input wire [BK_W-1:0] fwd_entry_i;
  input wire snoop_write_i;
  input wire [INSTR_W-1:0] snoop_instr_i;
  input wire [BK_W-1:0] snoop_entry_i;
  input wire merge_i;
  output wire ready_o;
  output wire write_o;
  output wire [INSTR_W-1:0] instr_o;
  output wire [BK_W-1:0] entry_o;
  output wire [SERIAL_W-1:0] serial_o;

  // --------------------------------------------------------------------------
  // Message events
  // --------------------------------------------------------------------------
  reg ctx_live_q;
  reg ctx_read_q;
  reg ctx_held_q;
  reg ctx_last_q;
  reg ctx_write_q;
  reg [BOOK_FIELDS-1:0] ctx_mask_q;
  reg [INSTR_W-1:0] ctx_instr_q;
  reg [SEQ_W-1:0] ctx_seq_q;
  reg [SERIAL_W-1:0] ctx_serial_q;
  reg [BK_W-1:0] ctx_entry_q;

  wire ctx_alloc = mh_valid_i && mh_i[MH_ID_LSB+:MSGID_W] == CTX_ID;
  wire ctx_open = ctx_alloc || ctx_live_q;
  wire ctx_is = ctx_open && is_valid_i && is_i[IS_ID_LSB+:MSGID_W] == CTX_ID;
  wire ctx_is_read = ctx_is && is_i[IS_IN_RANGE];
  wire ctx_is_last = ctx_is && is_i[IS_BOOK_LAST];
  wire ctx_end = ctx_open && me_valid_i && me_i[ME_ID_LSB+:MSGID_W] == CTX_ID;

  // book-role lanes
  reg [BOOK_FIELDS-1:0] ctx_fl_hit;
  reg [BOOK_FIELDS*BOOKVAL_W-1:0] ctx_fl_value;
  reg ctx_fl_last;
  integer lane;
  integer field;

  always @* begin
    ctx_fl_hit   = {BOOK_FIELDS{1'b0}};
    ctx_fl_value = {BOOK_FIELDS * BOOKVAL_W{1'b0}};
    ctx_fl_last  = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (ctx_open && fl_valid_i[lane] && fl_i[lane*FL_W+FL_ID_LSB+:MSGID_W] == CTX_ID) begin
        for (field = 0; field < BOOK_FIELDS; field = field + 1) begin
          if (fl_i[lane*FL_W+FL_ROLE_LSB+:ROLE_W] == ROLE_BID_PX + field[ROLE_W-1:0]) begin
            ctx_fl_hit[field] = 1'b1;
            ctx_fl_value[field*BOOKVAL_W+:BOOKVAL_W] = fl_i[lane*FL_W+FL_VALUE_LSB+:BOOKVAL_W];
          end
        end
        if (fl_i[lane*FL_W+FL_BOOK_LAST]) begin
          ctx_fl_last = 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Context state
  // --------------------------------------------------------------------------
  wire ctx_read_base = ctx_live_q && !ctx_alloc && ctx_read_q;
  wire ctx_last_base = ctx_live_q && !ctx_alloc && ctx_last_q;
  wire ctx_write_base = ctx_live_q && !ctx_alloc && ctx_write_q;
  wire [BOOK_FIELDS-1:0] ctx_mask_base = (ctx_live_q && !ctx_alloc) ? ctx_mask_q : {BOOK_FIELDS{1'b0}};

  wire ctx_read_next = ctx_read_base || ctx_is_read;
  wire ctx_last_next = ctx_last_base || ctx_fl_last || ctx_is_last;

  // A message that ends before its instrument or its last book field has
  // arrived can never merge, so its context is released at ME.
  wire ctx_drop = ctx_end && !(ctx_read_next && ctx_last_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_live_q  <= 1'b0;
      ctx_read_q  <= 1'b0;
      ctx_held_q  <= 1'b0;
      ctx_last_q  <= 1'b0;
      ctx_write_q <= 1'b0;
      ctx_mask_q  <= {BOOK_FIELDS{1'b0}};
    end else begin
      ctx_live_q  <= ctx_open && !merge_i && !ctx_drop;
      ctx_read_q  <= ctx_read_next;
      ctx_held_q  <= capture_i || (ctx_held_q && ctx_live_q && !ctx_alloc && !merge_i && !ctx_drop);
      ctx_last_q  <= ctx_last_next;
      ctx_write_q <= ctx_write_base || ctx_fl_last;
      ctx_mask_q  <= ctx_mask_base | ctx_fl_hit;
    end
  end

  // --------------------------------------------------------------------------
  // Held entry
  // --------------------------------------------------------------------------
  // Fields the message has already set keep its own values. Every other field
  // follows the stored entry, first from the forwarded read and then from
  // each write of the same instrument until this message merges.
  wire ctx_snoop = ctx_live_q && ctx_held_q && snoop_write_i && snoop_instr_i == ctx_instr_q && !merge_i;

  always @(posedge clk) begin
    if (ctx_alloc) begin
      ctx_seq_q <= mh_i[MH_SEQ_LSB+:SEQ_W];
      ctx_serial_q <= mh_serial_i;
    end

    if (ctx_is) begin
      ctx_instr_q <= is_i[IS_INSTR_LSB+:INSTR_W];
    end

    for (field = 0; field < BOOK_FIELDS; field = field + 1) begin
      if (ctx_fl_hit[field]) begin
        ctx_entry_q[BOOK_LSB+field*BOOKVAL_W+:BOOKVAL_W] <= ctx_fl_value[field*BOOKVAL_W+:BOOKVAL_W];
      end else if (!ctx_mask_base[field] && capture_i) begin
        ctx_entry_q[BOOK_LSB+field*BOOKVAL_W+:BOOKVAL_W] <= fwd_entry_i[BOOK_LSB+field*BOOKVAL_W+:BOOKVAL_W];
      end else if (!ctx_mask_base[field] && ctx_snoop) begin
        ctx_entry_q[BOOK_LSB+field*BOOKVAL_W+:BOOKVAL_W] <= snoop_entry_i[BOOK_LSB+field*BOOKVAL_W+:BOOKVAL_W];
      end
    end

    if (capture_i) begin
      ctx_entry_q[BK_SEQ+:SEQ_W] <= fwd_entry_i[BK_SEQ+:SEQ_W];
    end else if (ctx_snoop) begin
      ctx_entry_q[BK_SEQ+:SEQ_W] <= snoop_entry_i[BK_SEQ+:SEQ_W];
    end
  end

  // --------------------------------------------------------------------------
  // Merge result
  // --------------------------------------------------------------------------
  assign ready_o  = ctx_live_q && ctx_held_q && ctx_last_q;
  assign write_o  = ctx_write_q;
  assign instr_o  = ctx_instr_q;
  assign serial_o = ctx_serial_q;

  reg [BK_W-1:0] ctx_merged;

  always @* begin
    ctx_merged = ctx_entry_q;
    if (ctx_write_q) begin
      ctx_merged[BK_SEQ+:SEQ_W] = ctx_seq_q;
    end
  end

  assign entry_o = ctx_merged;

endmodule
