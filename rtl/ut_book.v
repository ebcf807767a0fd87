// ============================================================================
// ut_book.v : top of book with write-back forwarding
// ============================================================================

module ut_book #(
    parameter FEED   = 0,
    parameter INSTRS = 0
) (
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
    cfg_req_i,
    cfg_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    br_valid_o,
    br_o,
    bm_valid_o,
    bm_o,
    leg_rd_valid_i,
    leg_rd_instr_i,
    leg_rd_data_o,
    leg_frame_new_o,
    leg_frame_serial_o,
    leg_frame_port_o,
    leg_frame_tag_o,
    leg_frame_settled_o,
    oor_o,
    refused_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam IDS = 1 << MSGID_W;
  // A reduced count is for layout only. Instruments at or above it alias
  // lower entries, because the RAMs take the low instrument bits.
  localparam BOOK_INSTRS = INSTRS > 0 ? INSTRS : UT_INSTRS;
  localparam BK_ADDR_W = $clog2(BOOK_INSTRS);

  input wire clk;
  input wire rst_n;
  input wire mh_valid_i;
  input wire [MH_W-1:0] mh_i;
  input wire is_valid_i;
  input wire [IS_W-1:0] is_i;
  input wire [LANES-1:0] fl_valid_i;
  input wire [LANES*FL_W-1:0] fl_i;
  input wire me_valid_i;
  input wire [ME_W-1:0] me_i;
  input wire cfg_req_i;
  input wire [CFG_W-1:0] cfg_i;
  output wire cfg_ack_o;
  output wire cfg_err_o;
  output wire [CFG_DATA_W-1:0] cfg_rdata_o;
  output reg br_valid_o;
  output reg [BE_W-1:0] br_o;
  output reg bm_valid_o;
  output reg [BE_W-1:0] bm_o;
  /* verilator lint_off UNUSEDSIGNAL */  // leg read port is idle in the quote build
  input wire leg_rd_valid_i;
  input wire [INSTR_W-1:0] leg_rd_instr_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [LEG_W-1:0] leg_rd_data_o;
  output wire leg_frame_new_o;
  output wire [SERIAL_W-1:0] leg_frame_serial_o;
  output wire [PORT_W-1:0] leg_frame_port_o;
  output wire [TAG_W-1:0] leg_frame_tag_o;
  output wire leg_frame_settled_o;
  output reg oor_o;
  output wire refused_o;

  // --------------------------------------------------------------------------
  // Read launch
  // --------------------------------------------------------------------------
  wire bk_host_rd_req;
  wire [INSTR_W-1:0] bk_host_index;

  wire bk_msg_rd_s0 = is_valid_i && is_i[IS_IN_RANGE];
  wire bk_host_rd_s0 = bk_host_rd_req && !bk_msg_rd_s0;
  wire bk_rd_en_s0 = bk_msg_rd_s0 || bk_host_rd_s0;
  wire [INSTR_W-1:0] bk_rd_instr_s0 = bk_msg_rd_s0 ? is_i[IS_INSTR_LSB+:INSTR_W] : bk_host_index;

  reg bk_msg_rd_s1;
  reg [MSGID_W-1:0] bk_rd_id_s1;
  reg [INSTR_W-1:0] bk_rd_instr_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_msg_rd_s1 <= 1'b0;
      oor_o        <= 1'b0;
    end else begin
      bk_msg_rd_s1 <= bk_msg_rd_s0;
      oor_o        <= is_valid_i && !is_i[IS_IN_RANGE];
    end
  end

  always @(posedge clk) begin
    bk_rd_id_s1    <= is_i[IS_ID_LSB+:MSGID_W];
    bk_rd_instr_s1 <= bk_rd_instr_s0;
  end

  // --------------------------------------------------------------------------
  // Book RAM
  // --------------------------------------------------------------------------
  reg bk_wb_valid;
  reg [INSTR_W-1:0] bk_wb_instr;
  reg [BK_W-1:0] bk_wb_entry;
  wire [BK_W-1:0] bk_ram_rdata_s1;

  ut_ram_1r1w #(
      .WIDTH (BK_W),
      .DEPTH (BOOK_INSTRS),
      .ADDR_W(BK_ADDR_W)
  ) u_book_ram (
      .clk    (clk),
      .re_i   (bk_rd_en_s0),
      .raddr_i(bk_rd_instr_s0[BK_ADDR_W-1:0]),
      .rdata_o(bk_ram_rdata_s1),
      .we_i   (bk_wb_valid),
      .waddr_i(bk_wb_instr[BK_ADDR_W-1:0]),
      .wdata_i(bk_wb_entry)
  );

  // --------------------------------------------------------------------------
  // Frame serial
  // --------------------------------------------------------------------------
  // Each decoded frame takes the next serial at its first message, and the
  // message carries it to the leg mirror.
  wire [SERIAL_W-1:0] bk_mh_serial;

  // --------------------------------------------------------------------------
  // Message contexts
  // --------------------------------------------------------------------------
  wire [IDS-1:0] bk_ctx_ready;
  wire [IDS-1:0] bk_ctx_write;
  wire [IDS*INSTR_W-1:0] bk_ctx_instr;
  wire [IDS*BK_W-1:0] bk_ctx_entry;
  wire [IDS*SERIAL_W-1:0] bk_ctx_serial;
  wire [IDS-1:0] bk_ctx_merge;

  wire bk_merge_write;
  wire [INSTR_W-1:0] bk_merge_instr;
  wire [BK_W-1:0] bk_merge_entry;
  reg [BK_W-1:0] bk_fwd_entry_s1;

  genvar ctx;
  generate
    for (ctx = 0; ctx < IDS; ctx = ctx + 1) begin : g_ctx
      ut_book_ctx #(
          .ID(ctx)
      ) u_ctx (
          .clk          (clk),
          .rst_n        (rst_n),
          .mh_valid_i   (mh_valid_i),
          .mh_i         (mh_i),
          .mh_serial_i  (bk_mh_serial),
          .is_valid_i   (is_valid_i),
          .is_i         (is_i),
          .fl_valid_i   (fl_valid_i),
          .fl_i         (fl_i),
          .me_valid_i   (me_valid_i),
          .me_i         (me_i),
          .capture_i    (bk_msg_rd_s1 && bk_rd_id_s1 == ctx),
          .fwd_entry_i  (bk_fwd_entry_s1),
          .snoop_write_i(bk_merge_write),
          .snoop_instr_i(bk_merge_instr),
          .snoop_entry_i(bk_merge_entry),
          .merge_i      (bk_ctx_merge[ctx]),
          .ready_o      (bk_ctx_ready[ctx]),
          .write_o      (bk_ctx_write[ctx]),
          .instr_o      (bk_ctx_instr[ctx*INSTR_W+:INSTR_W]),
          .entry_o      (bk_ctx_entry[ctx*BK_W+:BK_W]),
          .serial_o     (bk_ctx_serial[ctx*SERIAL_W+:SERIAL_W])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Merge select
  // --------------------------------------------------------------------------
  // Stream order lets only one message merge in a cycle. If two contexts are
  // ever ready together, the lower identifier merges first and the other
  // waits with its held entry still snooped. Data stay right and only the
  // later BM slips.
  wire bk_host_merge_req;
  wire bk_host_write;
  wire [BK_W-1:0] bk_host_entry;

  reg [IDS-1:0] bk_ctx_lower;
  integer id;

  always @* begin
    for (id = 0; id < IDS; id = id + 1) begin
      bk_ctx_lower[id] = |(bk_ctx_ready & ((1 << id) - 1));
    end
  end

  assign bk_ctx_merge = bk_ctx_ready & ~bk_ctx_lower;
  wire bk_msg_merge = |bk_ctx_ready;
  wire bk_host_merge = bk_host_merge_req && !bk_msg_merge;

  reg bk_sel_write;
  reg [MSGID_W-1:0] bk_sel_id;
  reg [INSTR_W-1:0] bk_sel_instr;
  reg [BK_W-1:0] bk_sel_entry;
  /* verilator lint_off UNUSEDSIGNAL */  // no leg mirror in the quote build
  reg [SERIAL_W-1:0] bk_sel_serial;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    bk_sel_write = 1'b0;
    bk_sel_id    = {MSGID_W{1'b0}};
    bk_sel_instr = {INSTR_W{1'b0}};
    bk_sel_entry = {BK_W{1'b0}};
    bk_sel_serial = {SERIAL_W{1'b0}};
    for (id = 0; id < IDS; id = id + 1) begin
      bk_sel_write = bk_sel_write | (bk_ctx_merge[id] & bk_ctx_write[id]);
      bk_sel_id = bk_sel_id | ({MSGID_W{bk_ctx_merge[id]}} & id[MSGID_W-1:0]);
      bk_sel_instr = bk_sel_instr | ({INSTR_W{bk_ctx_merge[id]}} & bk_ctx_instr[id*INSTR_W+:INSTR_W]);
      bk_sel_entry = bk_sel_entry | ({BK_W{bk_ctx_merge[id]}} & bk_ctx_entry[id*BK_W+:BK_W]);
      bk_sel_serial = bk_sel_serial | ({SERIAL_W{bk_ctx_merge[id]}} &
          bk_ctx_serial[id*SERIAL_W+:SERIAL_W]);
    end
  end

  assign bk_merge_write = bk_msg_merge ? bk_sel_write : (bk_host_merge && bk_host_write);
  assign bk_merge_instr = bk_msg_merge ? bk_sel_instr : bk_host_index;
  assign bk_merge_entry = bk_msg_merge ? bk_sel_entry : bk_host_entry;

  // --------------------------------------------------------------------------
  // Forwarding into the read
  // --------------------------------------------------------------------------
  // The RAM returns the old word for a write in the read's own cycle, so the
  // write-back register is kept one more cycle as a third source.
  reg bk_wb_valid_d;
  reg [INSTR_W-1:0] bk_wb_instr_d;
  reg [BK_W-1:0] bk_wb_entry_d;

  // Each context is compared with the read on its own, so the compare runs
  // beside the merge select instead of after it.
  reg [IDS-1:0] bk_ctx_hit_s1;

  always @* begin
    for (id = 0; id < IDS; id = id + 1) begin
      bk_ctx_hit_s1[id] = bk_ctx_write[id] && bk_ctx_instr[id*INSTR_W+:INSTR_W] == bk_rd_instr_s1;
    end
  end

  wire bk_host_hit_s1 = bk_host_write && bk_host_index == bk_rd_instr_s1;
  wire bk_merge_hit_s1 = bk_msg_merge ? |(bk_ctx_merge & bk_ctx_hit_s1) : bk_host_merge && bk_host_hit_s1;

  always @* begin
    if (bk_merge_hit_s1) begin
      bk_fwd_entry_s1 = bk_merge_entry;
    end else if (bk_wb_valid && bk_wb_instr == bk_rd_instr_s1) begin
      bk_fwd_entry_s1 = bk_wb_entry;
    end else if (bk_wb_valid_d && bk_wb_instr_d == bk_rd_instr_s1) begin
      bk_fwd_entry_s1 = bk_wb_entry_d;
    end else begin
      bk_fwd_entry_s1 = bk_ram_rdata_s1;
    end
  end

  // --------------------------------------------------------------------------
  // Write-back and records
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_wb_valid   <= 1'b0;
      bk_wb_valid_d <= 1'b0;
      br_valid_o    <= 1'b0;
      bm_valid_o    <= 1'b0;
    end else begin
      bk_wb_valid   <= bk_merge_write;
      bk_wb_valid_d <= bk_wb_valid;
      br_valid_o    <= bk_msg_rd_s1;
      bm_valid_o    <= bk_msg_merge;
    end
  end

  always @(posedge clk) begin
    bk_wb_instr <= bk_merge_instr;
    bk_wb_entry <= bk_merge_entry;
    bk_wb_instr_d <= bk_wb_instr;
    bk_wb_entry_d <= bk_wb_entry;
    br_o[BE_ID_LSB+:MSGID_W] <= bk_rd_id_s1;
    br_o[BE_ENTRY_LSB+:BK_W] <= bk_fwd_entry_s1;
    bm_o[BE_ID_LSB+:MSGID_W] <= bk_sel_id;
    bm_o[BE_ENTRY_LSB+:BK_W] <= bk_sel_entry;
  end

  // --------------------------------------------------------------------------
  // Host access
  // --------------------------------------------------------------------------
  ut_book_cfg #(
      .FEED  (FEED),
      .INSTRS(BOOK_INSTRS)
  ) u_cfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_req_i    (cfg_req_i),
      .cfg_i        (cfg_i),
      .cfg_ack_o    (cfg_ack_o),
      .cfg_err_o    (cfg_err_o),
      .cfg_rdata_o  (cfg_rdata_o),
      .refused_o    (refused_o),
      .rd_req_o     (bk_host_rd_req),
      .rd_grant_i   (!bk_msg_rd_s0),
      .index_o      (bk_host_index),
      .fwd_entry_i  (bk_fwd_entry_s1),
      .snoop_write_i(bk_merge_write),
      .snoop_instr_i(bk_merge_instr),
      .snoop_seq_i  (bk_merge_entry[BK_SEQ+:SEQ_W]),
      .merge_req_o  (bk_host_merge_req),
      .merge_grant_i(bk_host_merge),
      .write_o      (bk_host_write),
      .entry_o      (bk_host_entry)
  );

  // --------------------------------------------------------------------------
  // Leg mirror
  // --------------------------------------------------------------------------
  // A host write leaves the entry with no leg frame.
  generate
    if (UT_SPREAD != 0) begin : g_leg
      reg [SERIAL_W-1:0] leg_serial_q;
      reg leg_new_q;
      reg [PORT_W-1:0] leg_port_q;
      reg [TAG_W-1:0] leg_tag_q;
      reg leg_settled_q;
      reg leg_msg_wb;
      reg [SERIAL_W-1:0] leg_serial_wb;
      reg [LEG_W-1:0] leg_wdata;

      wire leg_pkt_first = mh_valid_i && mh_i[MH_PKT_FIRST];

      assign bk_mh_serial = leg_pkt_first ? leg_serial_q + 1'b1 : leg_serial_q;

      // last decoded frame
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          leg_serial_q  <= {SERIAL_W{1'b0}};
          leg_new_q     <= 1'b0;
          leg_port_q    <= {PORT_W{1'b0}};
          leg_tag_q     <= {TAG_W{1'b0}};
          leg_settled_q <= 1'b0;
          leg_msg_wb    <= 1'b0;
        end else begin
          leg_serial_q <= bk_mh_serial;
          leg_new_q    <= leg_pkt_first;
          if (leg_pkt_first) begin
            leg_port_q    <= mh_i[MH_PORT_LSB+:PORT_W];
            leg_tag_q     <= mh_i[MH_TAG_LSB+:TAG_W];
            leg_settled_q <= mh_i[MH_SETTLED];
          end
          leg_msg_wb <= bk_msg_merge;
        end
      end

      assign leg_frame_new_o     = leg_new_q;
      assign leg_frame_serial_o  = leg_serial_q;
      assign leg_frame_port_o    = leg_port_q;
      assign leg_frame_tag_o     = leg_tag_q;
      assign leg_frame_settled_o = leg_settled_q;

      // entry write
      always @(posedge clk) begin
        leg_serial_wb <= bk_sel_serial;
      end

      always @* begin
        leg_wdata = {LEG_W{1'b0}};
        leg_wdata[LEG_BID+:PRICE_W] = bk_wb_entry[BK_BID_PX+:PRICE_W];
        leg_wdata[LEG_ASK+:PRICE_W] = bk_wb_entry[BK_ASK_PX+:PRICE_W];
        if (leg_msg_wb) begin
          leg_wdata[LEG_FRAME] = 1'b1;
          leg_wdata[LEG_SERIAL_LSB+:SERIAL_W] = leg_serial_wb;
        end
      end

      ut_ram_1r1w #(
          .WIDTH (LEG_W),
          .DEPTH (BOOK_INSTRS),
          .ADDR_W(BK_ADDR_W)
      ) u_leg_ram (
          .clk    (clk),
          .re_i   (leg_rd_valid_i),
          .raddr_i(leg_rd_instr_i[BK_ADDR_W-1:0]),
          .rdata_o(leg_rd_data_o),
          .we_i   (bk_wb_valid),
          .waddr_i(bk_wb_instr[BK_ADDR_W-1:0]),
          .wdata_i(leg_wdata)
      );
    end else begin : g_no_leg
      assign bk_mh_serial        = {SERIAL_W{1'b0}};
      assign leg_rd_data_o       = {LEG_W{1'b0}};
      assign leg_frame_new_o     = 1'b0;
      assign leg_frame_serial_o  = {SERIAL_W{1'b0}};
      assign leg_frame_port_o    = {PORT_W{1'b0}};
      assign leg_frame_tag_o     = {TAG_W{1'b0}};
      assign leg_frame_settled_o = 1'b0;
    end
  endgenerate

endmodule
