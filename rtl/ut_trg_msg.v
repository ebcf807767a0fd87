// ============================================================================
// ut_trg_msg.v : trigger message records and bank state
// ============================================================================

module ut_trg_msg (
    clk,
    rst_n,
    mh_valid_i,
    mh_i,
    is_valid_i,
    is_i,
    fl_valid_i,
    fl_i,
    me_valid_i,
    me_i,
    dec_idle_i,
    busy_i,
    bank_req_i,
    bank_o,
    bank_busy_o,
    live_o,
    rd_id_i,
    cur_id_i,
    rd_port_o,
    rd_tag_o,
    rd_settled_o,
    info_type_o,
    info_seq_o,
    info_port_o,
    info_tag_o,
    info_age_ok_o,
    info_bank_o,
    info_sof_o,
    snap_valid_o,
    snap_value_o,
    snap_stamp_o,
    snap_bl_seen_o,
    snap_bl_stamp_o,
    me_seen_o,
    bl_seen_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // Parameters
  parameter STRAT_COUNT = UT_STRATS;
  parameter FIELD_COUNT = FIELDS;
  parameter ID_COUNT = 1 << MSGID_W;

  localparam IDS = 1 << MSGID_W;
  localparam ID_INDEX_W = $clog2(ID_COUNT);
  localparam ENTRIES = ID_COUNT * FIELD_COUNT;
  // A switch blocks shadow writes for a few cycles more, until messages of the
  // previous packet have read their slot rows.
  localparam [2:0] SETTLE_CYCLES = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire mh_valid_i;
  input wire [MH_W-1:0] mh_i;
  input wire is_valid_i;
  input wire [IS_W-1:0] is_i;
  input wire [LANES-1:0] fl_valid_i;
  input wire [LANES*FL_W-1:0] fl_i;
  input wire me_valid_i;
  /* verilator lint_off UNUSEDSIGNAL */  // ME_OK: delivered fields stand
  input wire [ME_W-1:0] me_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire dec_idle_i;
  input wire busy_i;
  input wire [STRAT_COUNT-1:0] bank_req_i;
  output wire [STRAT_COUNT-1:0] bank_o;
  output wire [STRAT_COUNT-1:0] bank_busy_o;
  output wire live_o;
  input wire [MSGID_W-1:0] rd_id_i;
  input wire [MSGID_W-1:0] cur_id_i;
  output wire [PORT_W-1:0] rd_port_o;
  output wire [TAG_W-1:0] rd_tag_o;
  output wire rd_settled_o;
  output wire [TYPE_W-1:0] info_type_o;
  output wire [SEQ_W-1:0] info_seq_o;
  output wire [PORT_W-1:0] info_port_o;
  output wire [TAG_W-1:0] info_tag_o;
  output wire info_age_ok_o;
  output wire [STRAT_COUNT-1:0] info_bank_o;
  output wire [STAMP_W-1:0] info_sof_o;
  output reg [FIELD_COUNT-1:0] snap_valid_o;
  output reg [FIELD_COUNT*VALUE_W-1:0] snap_value_o;
  output reg [FIELD_COUNT*STAMP_W-1:0] snap_stamp_o;
  output reg snap_bl_seen_o;
  output reg [STAMP_W-1:0] snap_bl_stamp_o;
  output wire [IDS-1:0] me_seen_o;
  output wire [IDS-1:0] bl_seen_o;

  integer                  id;
  integer                  idx;
  integer                  lane;

  // ---------------------------------------------------------------------------
  // Input decode
  // ---------------------------------------------------------------------------
  wire    [ID_INDEX_W-1:0] trg_mh_id = mh_i[MH_ID_LSB+:ID_INDEX_W];
  wire    [ID_INDEX_W-1:0] trg_is_id = is_i[IS_ID_LSB+:ID_INDEX_W];
  wire    [ID_INDEX_W-1:0] trg_me_id = me_i[ME_ID_LSB+:ID_INDEX_W];
  wire    [ID_INDEX_W-1:0] trg_rd_id = rd_id_i[ID_INDEX_W-1:0];
  wire    [ID_INDEX_W-1:0] trg_cur_id = cur_id_i[ID_INDEX_W-1:0];
  wire                     trg_is_bl = is_valid_i && is_i[IS_BOOK_LAST];

  reg     [ID_INDEX_W-1:0] trg_lane_id                                  [0:LANES-1];
  reg     [    FIDX_W-1:0] trg_lane_idx                                 [0:LANES-1];
  reg     [   VALUE_W-1:0] trg_lane_value                               [0:LANES-1];
  reg     [   STAMP_W-1:0] trg_lane_stamp                               [0:LANES-1];
  reg     [     LANES-1:0] trg_lane_bl;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      trg_lane_id[lane]    = fl_i[lane*FL_W+FL_ID_LSB+:ID_INDEX_W];
      trg_lane_idx[lane]   = fl_i[lane*FL_W+FL_IDX_LSB+:FIDX_W];
      trg_lane_value[lane] = fl_i[lane*FL_W+FL_VALUE_LSB+:VALUE_W];
      trg_lane_stamp[lane] = fl_i[lane*FL_W+FL_STAMP_LSB+:STAMP_W];
      trg_lane_bl[lane]    = fl_valid_i[lane] && fl_i[lane*FL_W+FL_BOOK_LAST];
    end
  end

  // ---------------------------------------------------------------------------
  // Field store write
  // ---------------------------------------------------------------------------
  reg [ENTRIES-1:0] trg_fld_hit;
  reg [ENTRIES*VALUE_W-1:0] trg_fld_wvalue;
  reg [ENTRIES*STAMP_W-1:0] trg_fld_wstamp;
  reg [ID_COUNT-1:0] trg_bl_hit;
  reg [ID_COUNT*STAMP_W-1:0] trg_bl_wstamp;

  always @* begin
    trg_fld_hit    = {ENTRIES{1'b0}};
    trg_fld_wvalue = {(ENTRIES * VALUE_W) {1'b0}};
    trg_fld_wstamp = {(ENTRIES * STAMP_W) {1'b0}};
    trg_bl_hit     = {ID_COUNT{1'b0}};
    trg_bl_wstamp  = {(ID_COUNT * STAMP_W) {1'b0}};
    for (id = 0; id < ID_COUNT; id = id + 1) begin
      if (trg_is_bl && trg_is_id == id[ID_INDEX_W-1:0]) begin
        trg_bl_hit[id] = 1'b1;
        trg_bl_wstamp[id*STAMP_W+:STAMP_W] = is_i[IS_STAMP_LSB+:STAMP_W];
      end
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (trg_lane_bl[lane] && trg_lane_id[lane] == id[ID_INDEX_W-1:0]) begin
          trg_bl_hit[id] = 1'b1;
          trg_bl_wstamp[id*STAMP_W+:STAMP_W] = trg_lane_stamp[lane];
        end
        for (idx = 0; idx < FIELD_COUNT; idx = idx + 1) begin
          if (fl_valid_i[lane] && trg_lane_id[lane] == id[ID_INDEX_W-1:0] &&
              trg_lane_idx[lane] == idx[FIDX_W-1:0]) begin
            trg_fld_hit[id*FIELD_COUNT+idx] = 1'b1;
            trg_fld_wvalue[(id*FIELD_COUNT+idx)*VALUE_W+:VALUE_W] = trg_lane_value[lane];
            trg_fld_wstamp[(id*FIELD_COUNT+idx)*STAMP_W+:STAMP_W] = trg_lane_stamp[lane];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-message state
  // ---------------------------------------------------------------------------
  reg [ENTRIES-1:0] trg_fld_valid_q;
  reg [VALUE_W-1:0] trg_fld_value_q[0:ENTRIES-1];
  reg [STAMP_W-1:0] trg_fld_stamp_q[0:ENTRIES-1];
  reg [ID_COUNT-1:0] trg_bl_seen_q;
  reg [STAMP_W-1:0] trg_bl_stamp_q[0:ID_COUNT-1];
  reg [ID_COUNT-1:0] trg_me_seen_q;
  reg [ID_COUNT-1:0] trg_live_q;
  reg [TYPE_W-1:0] trg_type_q[0:ID_COUNT-1];
  reg [SEQ_W-1:0] trg_seq_q[0:ID_COUNT-1];
  reg [PORT_W-1:0] trg_port_q[0:ID_COUNT-1];
  reg [TAG_W-1:0] trg_tag_q[0:ID_COUNT-1];
  reg [STAMP_W-1:0] trg_sof_q[0:ID_COUNT-1];
  reg [ID_COUNT-1:0] trg_age_ok_q;
  reg [ID_COUNT-1:0] trg_settled_q;
  reg [STRAT_COUNT-1:0] trg_msg_bank_q[0:ID_COUNT-1];
  reg [STRAT_COUNT-1:0] trg_bank_q;
  reg [STRAT_COUNT-1:0] trg_settle_q;
  reg [2:0] trg_settle_count_q;

  wire [STRAT_COUNT-1:0] trg_bank_pending = bank_req_i ^ trg_bank_q;
  wire trg_pkt_first = mh_valid_i && mh_i[MH_PKT_FIRST];
  wire trg_idle_switch = dec_idle_i && !busy_i && !mh_valid_i;
  wire trg_bank_switch = trg_pkt_first || trg_idle_switch;

  reg [ENTRIES-1:0] trg_fld_valid_next;
  reg [ID_COUNT-1:0] trg_bl_seen_next;
  reg [ID_COUNT-1:0] trg_me_seen_next;
  reg [ID_COUNT-1:0] trg_live_next;

  // ME sets take priority over the MH clear because a short message can
  // deliver its header and its end in one beat.
  always @* begin
    trg_fld_valid_next = trg_fld_valid_q | trg_fld_hit;
    trg_bl_seen_next   = trg_bl_seen_q | trg_bl_hit;
    trg_me_seen_next   = trg_me_seen_q;
    trg_live_next      = trg_live_q;
    for (id = 0; id < ID_COUNT; id = id + 1) begin
      if (mh_valid_i && trg_mh_id == id[ID_INDEX_W-1:0]) begin
        trg_fld_valid_next[id*FIELD_COUNT+:FIELD_COUNT] = trg_fld_hit[id*FIELD_COUNT+:FIELD_COUNT];
        trg_bl_seen_next[id] = trg_bl_hit[id];
        trg_me_seen_next[id] = 1'b0;
        trg_live_next[id] = 1'b1;
      end
      if (me_valid_i && trg_me_id == id[ID_INDEX_W-1:0]) begin
        trg_me_seen_next[id] = 1'b1;
        trg_live_next[id] = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trg_fld_valid_q <= {ENTRIES{1'b0}};
      trg_bl_seen_q   <= {ID_COUNT{1'b0}};
      trg_me_seen_q   <= {ID_COUNT{1'b0}};
      trg_live_q      <= {ID_COUNT{1'b0}};
    end else begin
      trg_fld_valid_q <= trg_fld_valid_next;
      trg_bl_seen_q   <= trg_bl_seen_next;
      trg_me_seen_q   <= trg_me_seen_next;
      trg_live_q      <= trg_live_next;
    end
  end

  always @(posedge clk) begin
    for (id = 0; id < ENTRIES; id = id + 1) begin
      if (trg_fld_hit[id]) begin
        trg_fld_value_q[id] <= trg_fld_wvalue[id*VALUE_W+:VALUE_W];
        trg_fld_stamp_q[id] <= trg_fld_wstamp[id*STAMP_W+:STAMP_W];
      end
    end
    for (id = 0; id < ID_COUNT; id = id + 1) begin
      if (trg_bl_hit[id]) begin
        trg_bl_stamp_q[id] <= trg_bl_wstamp[id*STAMP_W+:STAMP_W];
      end
    end
    if (mh_valid_i) begin
      trg_type_q[trg_mh_id]     <= mh_i[MH_TYPE_LSB+:TYPE_W];
      trg_seq_q[trg_mh_id]      <= mh_i[MH_SEQ_LSB+:SEQ_W];
      trg_port_q[trg_mh_id]     <= mh_i[MH_PORT_LSB+:PORT_W];
      trg_tag_q[trg_mh_id]      <= mh_i[MH_TAG_LSB+:TAG_W];
      trg_sof_q[trg_mh_id]      <= mh_i[MH_SOF_LSB+:STAMP_W];
      trg_msg_bank_q[trg_mh_id] <= trg_pkt_first ? bank_req_i : trg_bank_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trg_age_ok_q  <= {ID_COUNT{1'b0}};
      trg_settled_q <= {ID_COUNT{1'b0}};
    end else if (mh_valid_i) begin
      trg_age_ok_q[trg_mh_id]  <= mh_i[MH_AGE_OK];
      trg_settled_q[trg_mh_id] <= mh_i[MH_SETTLED];
    end
  end

  // ---------------------------------------------------------------------------
  // Bank switch
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trg_bank_q         <= {STRAT_COUNT{1'b0}};
      trg_settle_q       <= {STRAT_COUNT{1'b0}};
      trg_settle_count_q <= 3'd0;
    end else begin
      if (trg_bank_switch) begin
        trg_bank_q <= bank_req_i;
      end
      if (trg_bank_switch && |trg_bank_pending) begin
        trg_settle_q       <= trg_settle_q | trg_bank_pending;
        trg_settle_count_q <= SETTLE_CYCLES;
      end else if (trg_settle_count_q != 3'd0) begin
        trg_settle_count_q <= trg_settle_count_q - 3'd1;
      end else begin
        trg_settle_q <= {STRAT_COUNT{1'b0}};
      end
    end
  end

  assign bank_o      = trg_bank_q;
  assign bank_busy_o = trg_bank_pending | trg_settle_q;
  assign live_o      = |trg_live_q;

  // ---------------------------------------------------------------------------
  // Snapshot of one message
  // ---------------------------------------------------------------------------
  reg [TYPE_W-1:0] trg_type_s6;
  reg [SEQ_W-1:0] trg_seq_s6;
  reg [PORT_W-1:0] trg_port_s6;
  reg [TAG_W-1:0] trg_tag_s6;
  reg [STAMP_W-1:0] trg_sof_s6;
  reg trg_age_ok_s6;
  reg [STRAT_COUNT-1:0] trg_bank_s6;
  reg [FIELD_COUNT-1:0] trg_snap_valid_s6;
  reg [FIELD_COUNT*VALUE_W-1:0] trg_snap_value_s6;
  reg [FIELD_COUNT*STAMP_W-1:0] trg_snap_stamp_s6;
  reg trg_snap_bl_seen_s6;
  reg [STAMP_W-1:0] trg_snap_bl_stamp_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trg_snap_valid_s6   <= {FIELD_COUNT{1'b0}};
      trg_snap_bl_seen_s6 <= 1'b0;
      trg_age_ok_s6       <= 1'b0;
    end else begin
      trg_snap_valid_s6 <= trg_fld_valid_q[trg_rd_id*FIELD_COUNT+:FIELD_COUNT] |
          trg_fld_hit[trg_rd_id*FIELD_COUNT+:FIELD_COUNT];
      trg_snap_bl_seen_s6 <= trg_bl_seen_q[trg_rd_id] || trg_bl_hit[trg_rd_id];
      trg_age_ok_s6 <= trg_age_ok_q[trg_rd_id];
    end
  end

  always @(posedge clk) begin
    for (idx = 0; idx < FIELD_COUNT; idx = idx + 1) begin
      if (trg_fld_hit[trg_rd_id*FIELD_COUNT+idx]) begin
        trg_snap_value_s6[idx*VALUE_W+:VALUE_W] <= trg_fld_wvalue[(trg_rd_id*FIELD_COUNT+idx)*VALUE_W+:VALUE_W];
        trg_snap_stamp_s6[idx*STAMP_W+:STAMP_W] <= trg_fld_wstamp[(trg_rd_id*FIELD_COUNT+idx)*STAMP_W+:STAMP_W];
      end else begin
        trg_snap_value_s6[idx*VALUE_W+:VALUE_W] <= trg_fld_value_q[trg_rd_id*FIELD_COUNT+idx];
        trg_snap_stamp_s6[idx*STAMP_W+:STAMP_W] <= trg_fld_stamp_q[trg_rd_id*FIELD_COUNT+idx];
      end
    end
    trg_snap_bl_stamp_s6 <= trg_bl_hit[trg_rd_id] ? trg_bl_wstamp[trg_rd_id*STAMP_W+:STAMP_W] :
        trg_bl_stamp_q[trg_rd_id];
    trg_type_s6 <= trg_type_q[trg_rd_id];
    trg_seq_s6 <= trg_seq_q[trg_rd_id];
    trg_port_s6 <= trg_port_q[trg_rd_id];
    trg_tag_s6 <= trg_tag_q[trg_rd_id];
    trg_sof_s6 <= trg_sof_q[trg_rd_id];
    trg_bank_s6 <= trg_msg_bank_q[trg_rd_id];
  end

  // fields completing in the load cycle
  always @* begin
    snap_valid_o = trg_snap_valid_s6 | trg_fld_hit[trg_cur_id*FIELD_COUNT+:FIELD_COUNT];
    snap_value_o = trg_snap_value_s6;
    snap_stamp_o = trg_snap_stamp_s6;
    snap_bl_seen_o = trg_snap_bl_seen_s6 || trg_bl_hit[trg_cur_id];
    snap_bl_stamp_o = trg_bl_hit[trg_cur_id] ? trg_bl_wstamp[trg_cur_id*STAMP_W+:STAMP_W] :
        trg_snap_bl_stamp_s6;
    for (idx = 0; idx < FIELD_COUNT; idx = idx + 1) begin
      if (trg_fld_hit[trg_cur_id*FIELD_COUNT+idx]) begin
        snap_value_o[idx*VALUE_W+:VALUE_W] = trg_fld_wvalue[(trg_cur_id*FIELD_COUNT+idx)*VALUE_W+:VALUE_W];
        snap_stamp_o[idx*STAMP_W+:STAMP_W] = trg_fld_wstamp[(trg_cur_id*FIELD_COUNT+idx)*STAMP_W+:STAMP_W];
      end
    end
  end

  assign info_type_o   = trg_type_s6;
  assign info_seq_o    = trg_seq_s6;
  assign info_port_o   = trg_port_s6;
  assign info_tag_o    = trg_tag_s6;
  assign info_age_ok_o = trg_age_ok_s6;
  assign info_bank_o   = trg_bank_s6;
  assign info_sof_o    = trg_sof_s6;
  assign rd_port_o     = trg_port_q[trg_rd_id];
  assign rd_tag_o      = trg_tag_q[trg_rd_id];
  assign rd_settled_o  = trg_settled_q[trg_rd_id];

  // A reduced count repeats its records across the identifier space.
  genvar seen;

  generate
    for (seen = 0; seen < IDS; seen = seen + 1) begin : g_seen
      assign me_seen_o[seen] = trg_me_seen_q[seen%ID_COUNT];
      assign bl_seen_o[seen] = trg_bl_seen_q[seen%ID_COUNT];
    end
  endgenerate

endmodule
