// ============================================================================
// ut_dec_table.v : decoder layout tables and type lookup
// ============================================================================

module ut_dec_table (
    clk,
    rst_n,
    cfg_req_i,
    cfg_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    frame_o,
    len_end_o,
    lookup_byte_i,
    lookup_hit_o,
    lookup_slot_o,
    lookup_lowest_o,
    row_select_i,
    row_desc_o,
    row_end_o,
    row_book_last_o,
    row_instr_o,
    row_has_book_o,
    info_select_i,
    info_instr_o,
    info_instr_end_o,
    info_instr_form_o,
    info_has_book_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  // Declared after the includes, so that the counts default to the build's.
  parameter FEED = 0;
  parameter TYPE_COUNT = TYPES;
  parameter FIELD_COUNT = FIELDS;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam SLOT_W = TYPE_COUNT > 1 ? $clog2(TYPE_COUNT) : 1;
  localparam ENTRY_W = DT_FIELD_LSB + FIELD_COUNT * DT_FIELD_W;
  localparam END_W = 8;
  localparam FORM_W = 5;
  localparam CODE_W = 8;
  localparam INDEX_W = 16;
  localparam [INDEX_W-1:0] INDEX_TYPES = TYPE_COUNT[INDEX_W-1:0];
  localparam TABLE_W = 4;
  localparam UNIT_W = 5;
  localparam [UNIT_W-1:0] DEC_UNIT = CFG_UNIT_DEC + FEED;

  localparam CFG_STATE_W = 2;
  localparam [CFG_STATE_W-1:0] CFG_IDLE = 2'd0;
  localparam [CFG_STATE_W-1:0] CFG_CALC = 2'd1;
  localparam [CFG_STATE_W-1:0] CFG_LOAD = 2'd2;
  localparam [CFG_STATE_W-1:0] CFG_DONE = 2'd3;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire cfg_req_i;
  input wire [CFG_W-1:0] cfg_i;
  output reg cfg_ack_o;
  output reg cfg_err_o;
  output reg [CFG_DATA_W-1:0] cfg_rdata_o;
  output wire [DF_W-1:0] frame_o;
  output reg [END_W-1:0] len_end_o;
  input wire [LANES*CODE_W-1:0] lookup_byte_i;
  output reg [LANES-1:0] lookup_hit_o;
  output reg [LANES*SLOT_W-1:0] lookup_slot_o;
  output reg [LANES*TYPE_COUNT-1:0] lookup_lowest_o;
  input wire [TYPE_COUNT-1:0] row_select_i;
  output reg [FIELD_COUNT*DT_FIELD_W-1:0] row_desc_o;
  output reg [FIELD_COUNT*END_W-1:0] row_end_o;
  output reg [FIELD_COUNT-1:0] row_book_last_o;
  output reg [FIELD_COUNT-1:0] row_instr_o;
  output reg row_has_book_o;
  input wire [TYPE_COUNT-1:0] info_select_i;
  output reg info_instr_o;
  output reg [END_W-1:0] info_instr_end_o;
  output reg [FORM_W-1:0] info_instr_form_o;
  output reg info_has_book_o;

  // --------------------------------------------------------------------------
  // Request decode
  // --------------------------------------------------------------------------
  wire [UNIT_W-1:0] dec_cfg_unit = cfg_i[CFG_UNIT_LSB+:UNIT_W];
  wire [TABLE_W-1:0] dec_cfg_table = cfg_i[CFG_TABLE_LSB+:TABLE_W];
  wire [INDEX_W-1:0] dec_cfg_index = cfg_i[CFG_INDEX_LSB+:INDEX_W];
  wire [CFG_DATA_W-1:0] dec_cfg_data = cfg_i[CFG_DATA_LSB+:CFG_DATA_W];
  wire dec_cfg_write = cfg_i[CFG_WRITE];
  wire dec_cfg_admin = cfg_i[CFG_ADMIN];
  wire [SLOT_W-1:0] dec_cfg_slot = dec_cfg_index[SLOT_W-1:0];

  wire dec_cfg_mine = cfg_req_i && (dec_cfg_unit == DEC_UNIT);
  wire dec_cfg_frame = (dec_cfg_table == TBL_DEC_FRAME) && (dec_cfg_index == 0);
  wire dec_cfg_type = (dec_cfg_table == TBL_DEC_TYPE) && (dec_cfg_index < TYPES);
  // A reduced type count refuses the type numbers it leaves out, so that they
  // never alias a built entry.
  wire dec_cfg_absent = (TYPE_COUNT < TYPES) && (dec_cfg_index >= INDEX_TYPES);
  wire dec_cfg_refuse = !dec_cfg_admin || !(dec_cfg_frame || dec_cfg_type) || dec_cfg_absent;

  // --------------------------------------------------------------------------
  // Field summary of a type write
  // --------------------------------------------------------------------------
  reg [FIELD_COUNT*END_W-1:0] dec_calc_end;
  reg [FIELD_COUNT-1:0] dec_calc_book;
  reg [FIELD_COUNT-1:0] dec_calc_instr;
  reg dec_calc_instr_seen;
  reg [END_W-1:0] dec_calc_instr_end;
  reg [FORM_W-1:0] dec_calc_instr_form;
  reg [DT_FIELD_W-1:0] dec_calc_fd;
  integer k;

  always @(*) begin
    dec_calc_end = {FIELD_COUNT * END_W{1'b0}};
    dec_calc_book = {FIELD_COUNT{1'b0}};
    dec_calc_instr = {FIELD_COUNT{1'b0}};
    dec_calc_instr_seen = 1'b0;
    dec_calc_instr_end = {END_W{1'b0}};
    dec_calc_instr_form = {FORM_W{1'b0}};
    dec_calc_fd = {DT_FIELD_W{1'b0}};
    for (k = 0; k < FIELD_COUNT; k = k + 1) begin
      dec_calc_fd = dec_cfg_data[DT_FIELD_LSB+k*DT_FIELD_W+:DT_FIELD_W];
      dec_calc_end[k*END_W+:END_W] = {1'b0, dec_calc_fd[FD_OFF_LSB+:FD_OFF_W]} +
          {5'd0, dec_calc_fd[FD_WM1_LSB+:3]};
      dec_calc_book[k] = dec_calc_fd[FD_ENABLE] && (dec_calc_fd[FD_ROLE_LSB+:ROLE_W] >= ROLE_BID_PX);
      if (dec_calc_fd[FD_ENABLE] && (dec_calc_fd[FD_ROLE_LSB+:ROLE_W] == ROLE_INSTR) &&
          !dec_calc_instr_seen) begin
        dec_calc_instr[k]   = 1'b1;
        dec_calc_instr_seen = 1'b1;
        dec_calc_instr_end  = dec_calc_end[k*END_W+:END_W];
        dec_calc_instr_form = dec_calc_fd[FD_WM1_LSB+:FORM_W];
      end
    end
  end

  reg [FIELD_COUNT*END_W-1:0] dec_calc_end_q;
  reg [FIELD_COUNT-1:0] dec_calc_book_q;
  reg [FIELD_COUNT-1:0] dec_calc_instr_q;
  reg [END_W-1:0] dec_calc_instr_end_q;
  reg [FORM_W-1:0] dec_calc_instr_form_q;

  always @(posedge clk) begin
    dec_calc_end_q        <= dec_calc_end;
    dec_calc_book_q       <= dec_calc_book;
    dec_calc_instr_q      <= dec_calc_instr;
    dec_calc_instr_end_q  <= dec_calc_instr_end;
    dec_calc_instr_form_q <= dec_calc_instr_form;
  end

  // Pairwise compares instead of a max search keep the last book field to one
  // comparator deep.
  reg [FIELD_COUNT-1:0] dec_load_book_last;
  integer j;
  always @(*) begin
    for (k = 0; k < FIELD_COUNT; k = k + 1) begin
      dec_load_book_last[k] = dec_calc_book_q[k];
      for (j = 0; j < FIELD_COUNT; j = j + 1) begin
        if (dec_calc_book_q[j] &&
            (dec_calc_end_q[j*END_W+:END_W] > dec_calc_end_q[k*END_W+:END_W])) begin
          dec_load_book_last[k] = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request sequencing
  // --------------------------------------------------------------------------
  reg [CFG_STATE_W-1:0] dec_cfg_state_q;
  reg [DF_W-1:0] dec_frame_q;
  wire dec_type_load = (dec_cfg_state_q == CFG_LOAD);
  reg [CFG_DATA_W-1:0] dec_cfg_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_cfg_state_q <= CFG_IDLE;
      cfg_ack_o <= 1'b0;
      cfg_err_o <= 1'b0;
      cfg_rdata_o <= {CFG_DATA_W{1'b0}};
      dec_frame_q <= {DF_W{1'b0}};
      len_end_o <= {END_W{1'b0}};
    end else begin
      cfg_ack_o   <= 1'b0;
      cfg_err_o   <= 1'b0;
      cfg_rdata_o <= {CFG_DATA_W{1'b0}};
      case (dec_cfg_state_q)
        CFG_IDLE: begin
          if (dec_cfg_mine) begin
            if (dec_cfg_refuse) begin
              cfg_ack_o <= 1'b1;
              cfg_err_o <= 1'b1;
              dec_cfg_state_q <= CFG_DONE;
            end else if (!dec_cfg_write) begin
              cfg_ack_o <= 1'b1;
              cfg_rdata_o <= dec_cfg_read;
              dec_cfg_state_q <= CFG_DONE;
            end else if (dec_cfg_frame) begin
              dec_frame_q <= dec_cfg_data[DF_W-1:0];
              len_end_o <= dec_cfg_data[DF_LEN_OFF_LSB+:END_W] +
                  {5'd0, dec_cfg_data[DF_LEN_WM1_LSB+:3]};
              cfg_ack_o <= 1'b1;
              dec_cfg_state_q <= CFG_DONE;
            end else begin
              dec_cfg_state_q <= CFG_CALC;
            end
          end
        end
        CFG_CALC: begin
          dec_cfg_state_q <= CFG_LOAD;
        end
        CFG_LOAD: begin
          cfg_ack_o <= 1'b1;
          dec_cfg_state_q <= CFG_DONE;
        end
        default: begin
          dec_cfg_state_q <= CFG_IDLE;
        end
      endcase
    end
  end

  assign frame_o = dec_frame_q;

  // --------------------------------------------------------------------------
  // Type entries
  // --------------------------------------------------------------------------
  wire [TYPE_COUNT*ENTRY_W-1:0] dec_type_flat;
  wire [TYPE_COUNT*FIELD_COUNT*END_W-1:0] dec_end_flat;
  wire [TYPE_COUNT*FIELD_COUNT-1:0] dec_book_last_flat;
  wire [TYPE_COUNT*FIELD_COUNT-1:0] dec_instr_flat;
  wire [TYPE_COUNT-1:0] dec_has_book_flat;
  wire [TYPE_COUNT-1:0] dec_has_instr_flat;
  wire [TYPE_COUNT*END_W-1:0] dec_instr_end_flat;
  wire [TYPE_COUNT*FORM_W-1:0] dec_instr_form_flat;

  genvar s;
  generate
    for (s = 0; s < TYPE_COUNT; s = s + 1) begin : g_slot
      reg [ENTRY_W-1:0] dec_type_q;
      reg [FIELD_COUNT*END_W-1:0] dec_end_q;
      reg [FIELD_COUNT-1:0] dec_book_last_q;
      reg [FIELD_COUNT-1:0] dec_instr_q;
      reg dec_has_book_q;
      reg dec_has_instr_q;
      reg [END_W-1:0] dec_instr_end_q;
      reg [FORM_W-1:0] dec_instr_form_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dec_type_q <= {ENTRY_W{1'b0}};
          dec_end_q <= {FIELD_COUNT * END_W{1'b0}};
          dec_book_last_q <= {FIELD_COUNT{1'b0}};
          dec_instr_q <= {FIELD_COUNT{1'b0}};
          dec_has_book_q <= 1'b0;
          dec_has_instr_q <= 1'b0;
          dec_instr_end_q <= {END_W{1'b0}};
          dec_instr_form_q <= {FORM_W{1'b0}};
        end else if (dec_type_load && (dec_cfg_slot == s)) begin
          dec_type_q <= dec_cfg_data[ENTRY_W-1:0];
          dec_end_q <= dec_calc_end_q;
          dec_book_last_q <= dec_load_book_last;
          dec_instr_q <= dec_calc_instr_q;
          dec_has_book_q <= |dec_calc_book_q;
          dec_has_instr_q <= |dec_calc_instr_q;
          dec_instr_end_q <= dec_calc_instr_end_q;
          dec_instr_form_q <= dec_calc_instr_form_q;
        end
      end

      assign dec_type_flat[s*ENTRY_W+:ENTRY_W] = dec_type_q;
      assign dec_end_flat[s*FIELD_COUNT*END_W+:FIELD_COUNT*END_W] = dec_end_q;
      assign dec_book_last_flat[s*FIELD_COUNT+:FIELD_COUNT] = dec_book_last_q;
      assign dec_instr_flat[s*FIELD_COUNT+:FIELD_COUNT] = dec_instr_q;
      assign dec_has_book_flat[s] = dec_has_book_q;
      assign dec_has_instr_flat[s] = dec_has_instr_q;
      assign dec_instr_end_flat[s*END_W+:END_W] = dec_instr_end_q;
      assign dec_instr_form_flat[s*FORM_W+:FORM_W] = dec_instr_form_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  always @(*) begin
    dec_cfg_read = {CFG_DATA_W{1'b0}};
    if (dec_cfg_frame) begin
      dec_cfg_read[DF_W-1:0] = dec_frame_q;
    end else begin
      dec_cfg_read[ENTRY_W-1:0] = dec_type_flat[dec_cfg_slot*ENTRY_W+:ENTRY_W];
    end
  end

  // --------------------------------------------------------------------------
  // Code match per lane
  // --------------------------------------------------------------------------
  // The lowest enabled entry with a matching code wins. The winner is isolated
  // with one masked OR per entry so that the encoder stays a tree.
  reg [TYPE_COUNT-1:0] dec_match;
  reg [TYPE_COUNT-1:0] dec_lowest;
  integer p;
  integer t;
  always @(*) begin
    lookup_hit_o = {LANES{1'b0}};
    lookup_slot_o = {LANES * SLOT_W{1'b0}};
    lookup_lowest_o = {LANES * TYPE_COUNT{1'b0}};
    for (p = 0; p < LANES; p = p + 1) begin
      for (t = 0; t < TYPE_COUNT; t = t + 1) begin
        dec_match[t] = dec_type_flat[t*ENTRY_W+DT_ENABLE] &&
            (dec_type_flat[t*ENTRY_W+DT_CODE_LSB+:CODE_W] == lookup_byte_i[p*CODE_W+:CODE_W]);
      end
      for (t = 0; t < TYPE_COUNT; t = t + 1) begin
        dec_lowest[t] = dec_match[t] && !(|(dec_match & ~({TYPE_COUNT{1'b1}} << t)));
      end
      lookup_hit_o[p] = |dec_match;
      lookup_lowest_o[p*TYPE_COUNT+:TYPE_COUNT] = dec_lowest;
      for (t = 0; t < TYPE_COUNT; t = t + 1) begin
        lookup_slot_o[p*SLOT_W+:SLOT_W] = lookup_slot_o[p*SLOT_W+:SLOT_W] |
            ({SLOT_W{dec_lowest[t]}} & t[SLOT_W-1:0]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Row read
  // --------------------------------------------------------------------------
  // The row is chosen by a one-hot select, an AND-OR that is shallower than a
  // binary mux behind the encoder.
  always @(*) begin
    row_desc_o = {FIELD_COUNT * DT_FIELD_W{1'b0}};
    row_end_o = {FIELD_COUNT * END_W{1'b0}};
    row_book_last_o = {FIELD_COUNT{1'b0}};
    row_instr_o = {FIELD_COUNT{1'b0}};
    row_has_book_o = 1'b0;
    for (t = 0; t < TYPE_COUNT; t = t + 1) begin
      row_desc_o = row_desc_o | ({FIELD_COUNT * DT_FIELD_W{row_select_i[t]}} &
          dec_type_flat[t*ENTRY_W+DT_FIELD_LSB+:FIELD_COUNT*DT_FIELD_W]);
      row_end_o = row_end_o | ({FIELD_COUNT * END_W{row_select_i[t]}} &
          dec_end_flat[t*FIELD_COUNT*END_W+:FIELD_COUNT*END_W]);
      row_book_last_o = row_book_last_o | ({FIELD_COUNT{row_select_i[t]}} &
          dec_book_last_flat[t*FIELD_COUNT+:FIELD_COUNT]);
      row_instr_o = row_instr_o | ({FIELD_COUNT{row_select_i[t]}} &
          dec_instr_flat[t*FIELD_COUNT+:FIELD_COUNT]);
      row_has_book_o = row_has_book_o | (row_select_i[t] & dec_has_book_flat[t]);
    end
  end

  // --------------------------------------------------------------------------
  // Instrument field of the selected type
  // --------------------------------------------------------------------------
  always @(*) begin
    info_instr_o = 1'b0;
    info_instr_end_o = {END_W{1'b0}};
    info_instr_form_o = {FORM_W{1'b0}};
    info_has_book_o = 1'b0;
    for (t = 0; t < TYPE_COUNT; t = t + 1) begin
      info_instr_o = info_instr_o | (info_select_i[t] & dec_has_instr_flat[t]);
      info_instr_end_o = info_instr_end_o | ({END_W{info_select_i[t]}} &
          dec_instr_end_flat[t*END_W+:END_W]);
      info_instr_form_o = info_instr_form_o | ({FORM_W{info_select_i[t]}} &
          dec_instr_form_flat[t*FORM_W+:FORM_W]);
      info_has_book_o = info_has_book_o | (info_select_i[t] & dec_has_book_flat[t]);
    end
  end

endmodule
