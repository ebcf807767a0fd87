// ============================================================================
// ut_txb.v : order frame builder and XGMII-32 transmit
// ============================================================================

module ut_txb (
    clk,
    rst_n,
    soft_rst_i,
    stamp_i,
    gr_valid_i,
    gr_i,
    ready_o,
    vd_valid_i,
    vd_i,
    xg_txd_o,
    xg_txc_o,
    xg_tx_ready_i,
    hs_valid_i,
    hs_ready_o,
    hs_data_i,
    hs_keep_i,
    hs_last_i,
    hs_user_i,
    host_req_o,
    host_session_o,
    host_on_session_o,
    host_retx_o,
    refused_o,
    cfg_req_i,
    cfg_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    stx_valid_o,
    stx_o,
    rel_valid_o,
    rel_o,
    lf_valid_o,
    lf_o,
    tx_frame_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  // Declared after the includes, so that the counts default to the build's.
  // A count may be reduced for layout, never raised.
  parameter PORT = 0;
  parameter SESSION_COUNT = UT_SESSIONS;
  parameter FAIL_ENTRIES = 32;

  input wire clk;
  input wire rst_n;
  input wire soft_rst_i;
  input wire [STAMP_W-1:0] stamp_i;
  input wire gr_valid_i;
  /* verilator lint_off UNUSEDSIGNAL */  // mid and instrument are for other units
  input wire [GR_W-1:0] gr_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg ready_o;
  input wire [UT_PORTS-1:0] vd_valid_i;
  input wire [UT_PORTS*VD_W-1:0] vd_i;
  output wire [BT_DATA_W-1:0] xg_txd_o;
  output wire [LANES-1:0] xg_txc_o;
  input wire xg_tx_ready_i;
  input wire hs_valid_i;
  output wire hs_ready_o;
  input wire [63:0] hs_data_i;
  input wire [7:0] hs_keep_i;
  input wire hs_last_i;
  input wire [HT_W-1:0] hs_user_i;
  output reg host_req_o;
  output wire [SESSION_W-1:0] host_session_o;
  output wire host_on_session_o;
  output wire host_retx_o;
  output wire refused_o;
  input wire cfg_req_i;
  /* verilator lint_off UNUSEDSIGNAL */  // strategy and upper data bits: both tables are admin only
  input wire [CFG_W-1:0] cfg_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg cfg_ack_o;
  output reg cfg_err_o;
  output reg [CFG_DATA_W-1:0] cfg_rdata_o;
  output reg stx_valid_o;
  output reg [STX_W-1:0] stx_o;
  output reg rel_valid_o;
  output reg [REL_W-1:0] rel_o;
  output wire lf_valid_o;
  output wire [EV_W-1:0] lf_o;
  output reg tx_frame_o;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam ORDER_PORT = (PORT >= UT_FEED_PORTS) ? 1 : 0;
  localparam ORDER_INDEX = ORDER_PORT ? (PORT - UT_FEED_PORTS) : 0;
  localparam SESSIONS_PER_PORT = SESSION_COUNT / UT_ORDER_PORTS;
  localparam LOCAL_W = (SESSIONS_PER_PORT > 1) ? $clog2(SESSIONS_PER_PORT) : 1;
  localparam integer SESSION_FIRST = ORDER_INDEX * SESSIONS_PER_PORT;
  localparam [SESSION_W-1:0] SESSION_BASE = SESSION_FIRST[SESSION_W-1:0];

  localparam CHUNK_BYTES = 32;
  localparam CHUNK_BITS = 8 * CHUNK_BYTES;
  localparam CHUNKS = UT_TEMPLATE_BYTES / CHUNK_BYTES;
  localparam CHUNK_IDX_W = $clog2(CHUNKS);
  localparam TMEM_DEPTH = UT_TEMPLATES * CHUNKS;
  localparam TMEM_ADDR_W = $clog2(TMEM_DEPTH);
  localparam FRAME_BITS = 8 * UT_TEMPLATE_BYTES;
  localparam WORDS = UT_TEMPLATE_BYTES / LANES;
  localparam WORD_IDX_W = $clog2(WORDS);
  localparam WORD_IN_CHUNK_W = WORD_IDX_W - CHUNK_IDX_W;
  localparam integer DESC_CHUNK_N = TD_LEN / CHUNK_BYTES;
  localparam [CHUNK_IDX_W-1:0] DESC_CHUNK = DESC_CHUNK_N[CHUNK_IDX_W-1:0];
  localparam DESC_LEN_BIT = 8 * (TD_LEN - DESC_CHUNK_N * CHUNK_BYTES);
  localparam integer LAST_CHUNK_N = CHUNKS - 1;
  localparam [CHUNK_IDX_W-1:0] LAST_CHUNK = LAST_CHUNK_N[CHUNK_IDX_W-1:0];

  localparam COUNT_W = 3;
  localparam [7:0] PAYLOAD_OFF = TCP_PAYLOAD_OFF;

  // ==========================================================================
  // Host frame buffer
  // ==========================================================================
  wire txb_host_ready;
  wire txb_host_free;
  wire [7:0] txb_host_len;
  wire [SESSION_W-1:0] txb_host_session;
  wire txb_host_patch_ip;
  wire txb_host_tcp;
  wire [15:0] txb_host_payload_len;
  wire [15:0] txb_host_ip_id;
  wire [15:0] txb_host_ip_sum;
  wire [SEQ_W-1:0] txb_host_tcp_seq;
  wire [15:0] txb_host_tcp_sum;
  wire [WORD_IDX_W-1:0] txb_word_q;
  wire [BT_DATA_W-1:0] txb_host_word;

  ut_txb_host #(
      .PORT(PORT)
  ) u_host (
      .clk          (clk),
      .rst_n        (rst_n),
      .hs_valid_i   (hs_valid_i),
      .hs_ready_o   (hs_ready_o),
      .hs_data_i    (hs_data_i),
      .hs_keep_i    (hs_keep_i),
      .hs_last_i    (hs_last_i),
      .hs_user_i    (hs_user_i),
      .refused_o    (refused_o),
      .ready_o      (txb_host_ready),
      .free_i       (txb_host_free),
      .len_o        (txb_host_len),
      .session_o    (txb_host_session),
      .on_session_o (host_on_session_o),
      .retx_o       (host_retx_o),
      .patch_ip_o   (txb_host_patch_ip),
      .tcp_o        (txb_host_tcp),
      .payload_len_o(txb_host_payload_len),
      .ip_id_o      (txb_host_ip_id),
      .ip_sum_o     (txb_host_ip_sum),
      .tcp_seq_o    (txb_host_tcp_seq),
      .tcp_sum_o    (txb_host_tcp_sum),
      .word_index_i (txb_word_q),
      .word_o       (txb_host_word)
  );

  assign host_session_o = txb_host_session;

  // ==========================================================================
  // Grant and host frame takes
  // ==========================================================================
  reg txb_idle_q;
  reg txb_host_taken_q;

  wire txb_gr_take = gr_valid_i && ready_o;
  wire txb_gr_host = (gr_i[GR_KIND_LSB+:2] != KIND_ORDER);
  wire txb_feed_go = (ORDER_PORT == 0) && txb_host_ready && !txb_host_taken_q && txb_idle_q &&
      !soft_rst_i;
  wire txb_take_order = txb_gr_take && !txb_gr_host;
  wire txb_take_host = (txb_gr_take && txb_gr_host) || txb_feed_go;
  wire txb_take = txb_take_order || txb_take_host;

  wire [STRAT_W-1:0] txb_gr_strat = gr_i[GR_ORD_LSB+ORD_STRAT_LSB+:STRAT_W];
  wire [TMPL_W-1:0] txb_gr_tmpl = gr_i[GR_ORD_LSB+ORD_TMPL_LSB+:TMPL_W];
  wire txb_gr_side = gr_i[GR_ORD_LSB+ORD_SIDE];
  wire [PRICE_W-1:0] txb_gr_price = gr_i[GR_ORD_LSB+ORD_PRICE_LSB+:PRICE_W];
  wire [QTY_W-1:0] txb_gr_qty = gr_i[GR_ORD_LSB+ORD_QTY_LSB+:QTY_W];
  wire [RSLOT_W-1:0] txb_gr_rslot = gr_i[GR_ORD_LSB+ORD_RSLOT_LSB+:RSLOT_W];
  wire [STAMP_W-1:0] txb_gr_sof = gr_i[GR_ORD_LSB+ORD_SOF_LSB+:STAMP_W];
  wire [STAMP_W-1:0] txb_gr_dec = gr_i[GR_ORD_LSB+ORD_STAMP_LSB+:STAMP_W];
  wire [SESSION_W-1:0] txb_take_session = txb_take_host ? txb_host_session :
      gr_i[GR_SESSION_LSB+:SESSION_W];
  wire [LOCAL_W-1:0] txb_take_local = txb_take_session[LOCAL_W-1:0] - SESSION_BASE[LOCAL_W-1:0];

  // ==========================================================================
  // Frame record
  // ==========================================================================
  wire [SEQ_W-1:0] txb_session_snd_nxt;
  wire [SEQ_W-1:0] txb_session_ack;
  wire [15:0] txb_session_window;
  wire [31:0] txb_session_clord;
  wire [15:0] txb_session_ipid;

  reg txb_frame_host_q;
  reg txb_frame_record_q;
  reg txb_patch_ip_q;
  reg txb_patch_tcp_q;
  reg [SESSION_W-1:0] txb_frame_session_q;
  /* verilator lint_off UNUSEDSIGNAL */  // unread on feed ports, which have no templates or sessions
  reg [LOCAL_W-1:0] txb_frame_local_q;
  reg [SEQ_W-1:0] txb_frame_snd_q;
  reg [15:0] txb_frame_ipid_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [STRAT_W-1:0] txb_frame_strat_q;
  reg [1:0] txb_frame_kind_q;
  reg [TMPL_W-1:0] txb_frame_tmpl_q;
  reg txb_frame_side_q;
  reg [RSLOT_W-1:0] txb_frame_rslot_q;
  reg [PRICE_W-1:0] txb_frame_price_q;
  reg [QTY_W-1:0] txb_frame_qty_q;
  reg [SEQ_W-1:0] txb_frame_seq_q;
  reg [SEQ_W-1:0] txb_frame_mseq_q;
  reg txb_frame_feed_q;
  reg [SEQ_W-1:0] txb_frame_ack_q;
  reg [15:0] txb_frame_window_q;
  reg [31:0] txb_frame_clord_q;
  reg [STAMP_W-1:0] txb_frame_sof_q;
  reg [STAMP_W-1:0] txb_frame_dec_q;
  /* verilator lint_off UNUSEDSIGNAL */  // see the frame length below
  reg [7:0] txb_frame_host_len_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [15:0] txb_host_ip_base_q;
  reg [15:0] txb_host_ip_fix_q;
  reg [15:0] txb_host_tcp_base_q;
  reg [SEQ_W-1:0] txb_host_tcp_fix_q;

  // A host frame keeps its order fields at zero and brings the complements
  // of its old sequence number and checksums for the patch adders.
  always @(posedge clk) begin
    if (txb_take) begin
      txb_frame_session_q  <= txb_take_session;
      txb_frame_local_q    <= txb_take_local;
      txb_frame_tmpl_q     <= txb_gr_tmpl;
      txb_frame_side_q     <= txb_gr_side;
      txb_frame_rslot_q    <= txb_gr_rslot;
      txb_frame_snd_q      <= txb_session_snd_nxt;
      txb_frame_ipid_q     <= txb_session_ipid;
      txb_frame_host_len_q <= txb_host_len;
      txb_host_ip_base_q   <= ~txb_host_ip_sum;
      txb_host_ip_fix_q    <= txb_take_host ? ~txb_host_ip_id : 16'd0;
      txb_host_tcp_base_q  <= ~txb_host_tcp_sum;
      txb_host_tcp_fix_q   <= txb_take_host ? ~txb_host_tcp_seq : {SEQ_W{1'b0}};
      if (txb_take_host) begin
        txb_frame_strat_q <= {STRAT_W{1'b0}};
        txb_frame_kind_q <= host_retx_o ? KIND_RETX : KIND_HOST;
        txb_frame_price_q <= {PRICE_W{1'b0}};
        txb_frame_qty_q <= {QTY_W{1'b0}};
        txb_frame_seq_q <= (txb_host_tcp && host_retx_o) ? txb_host_tcp_seq : txb_session_snd_nxt;
        txb_frame_mseq_q <= {SEQ_W{1'b0}};
        txb_frame_feed_q <= 1'b0;
        txb_frame_ack_q <= {SEQ_W{1'b0}};
        txb_frame_window_q <= 16'd0;
        txb_frame_clord_q <= 32'd0;
        txb_frame_sof_q <= {STAMP_W{1'b0}};
        txb_frame_dec_q <= {STAMP_W{1'b0}};
      end else begin
        txb_frame_strat_q  <= txb_gr_strat;
        txb_frame_kind_q   <= KIND_ORDER;
        txb_frame_price_q  <= txb_gr_price;
        txb_frame_qty_q    <= txb_gr_qty;
        txb_frame_seq_q    <= txb_session_snd_nxt;
        txb_frame_mseq_q   <= gr_i[GR_ORD_LSB+ORD_SEQ_LSB+:SEQ_W];
        txb_frame_feed_q   <= gr_i[GR_ORD_LSB+ORD_FEED];
        txb_frame_ack_q    <= txb_session_ack;
        txb_frame_window_q <= txb_session_window;
        txb_frame_clord_q  <= txb_session_clord;
        txb_frame_sof_q    <= txb_gr_sof;
        txb_frame_dec_q    <= txb_gr_dec;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txb_frame_host_q   <= 1'b0;
      txb_frame_record_q <= 1'b0;
      txb_patch_ip_q     <= 1'b0;
      txb_patch_tcp_q    <= 1'b0;
      txb_host_taken_q   <= 1'b0;
    end else begin
      if (txb_take) begin
        txb_frame_host_q   <= txb_take_host;
        txb_frame_record_q <= !txb_take_host || host_on_session_o;
        txb_patch_ip_q     <= !txb_take_host || txb_host_patch_ip;
        txb_patch_tcp_q    <= !txb_take_host || (txb_host_tcp && !host_retx_o);
      end

      if (txb_host_free) begin
        txb_host_taken_q <= 1'b0;
      end else if (txb_take_host) begin
        txb_host_taken_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Template reads
  // ==========================================================================
  // Chunk 0 is read in the grant cycle and the rest follow back to back, so
  // the first frame word is on hand one cycle after the start word.
  reg txb_read_busy_q;
  reg [CHUNK_IDX_W-1:0] txb_read_chunk_q;
  reg txb_arrive_valid_q;
  reg [CHUNK_IDX_W-1:0] txb_arrive_chunk_q;

  wire txb_read_issue = txb_take_order || txb_read_busy_q;
  wire [CHUNK_IDX_W-1:0] txb_read_chunk = txb_take_order ? {CHUNK_IDX_W{1'b0}} : txb_read_chunk_q;
  wire [TMPL_W-1:0] txb_read_tmpl = txb_take_order ? txb_gr_tmpl : txb_frame_tmpl_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txb_read_busy_q <= 1'b0;
      txb_read_chunk_q <= {CHUNK_IDX_W{1'b0}};
      txb_arrive_valid_q <= 1'b0;
      txb_arrive_chunk_q <= {CHUNK_IDX_W{1'b0}};
    end else begin
      txb_arrive_valid_q <= txb_read_issue;
      txb_arrive_chunk_q <= txb_read_chunk;
      if (txb_take_order) begin
        txb_read_busy_q  <= 1'b1;
        txb_read_chunk_q <= {{(CHUNK_IDX_W - 1) {1'b0}}, 1'b1};
      end else if (txb_read_busy_q) begin
        txb_read_busy_q  <= (txb_read_chunk_q != LAST_CHUNK);
        txb_read_chunk_q <= txb_read_chunk_q + 1'b1;
      end
    end
  end

  // template memory
  wire txb_cfg_tmpl_go;
  wire txb_cfg_write = cfg_i[CFG_WRITE];
  wire [TMEM_ADDR_W-1:0] txb_cfg_addr = cfg_i[CFG_INDEX_LSB+:TMEM_ADDR_W];
  wire [CHUNK_BITS-1:0] txb_tmpl_rdata;

  /* verilator lint_off UNUSEDSIGNAL */  // unread on feed ports, which have no templates or sessions
  wire txb_tmpl_en = txb_read_issue || txb_cfg_tmpl_go;
  wire txb_tmpl_we = !txb_read_issue && txb_cfg_write;
  wire [TMEM_ADDR_W-1:0] txb_tmpl_addr = txb_read_issue ? {txb_read_tmpl, txb_read_chunk} :
      txb_cfg_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (ORDER_PORT) begin : g_template
      ut_ram_1p #(
          .WIDTH (CHUNK_BITS),
          .DEPTH (TMEM_DEPTH),
          .ADDR_W(TMEM_ADDR_W)
      ) u_template (
          .clk    (clk),
          .en_i   (txb_tmpl_en),
          .we_i   (txb_tmpl_we),
          .addr_i (txb_tmpl_addr),
          .wdata_i(cfg_i[CFG_DATA_LSB+:CHUNK_BITS]),
          .rdata_o(txb_tmpl_rdata)
      );
    end else begin : g_no_template
      assign txb_tmpl_rdata = {CHUNK_BITS{1'b0}};
    end
  endgenerate

  // frame buffer
  reg [FRAME_BITS-1:0] txb_buffer_q;
  integer chunk;

  always @(posedge clk) begin
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
      if (txb_arrive_valid_q && (txb_arrive_chunk_q == chunk[CHUNK_IDX_W-1:0])) begin
        txb_buffer_q[chunk*CHUNK_BITS+:CHUNK_BITS] <= txb_tmpl_rdata;
      end
    end
  end

  // descriptor
  wire txb_desc_arrive = txb_arrive_valid_q && (txb_arrive_chunk_q == DESC_CHUNK);
  wire [7:0] txb_desc_len = txb_tmpl_rdata[DESC_LEN_BIT+:8];
  wire [7:0] txb_price_off = txb_buffer_q[8*TD_PRICE_OFF+:8];
  wire [7:0] txb_qty_off = txb_buffer_q[8*TD_QTY_OFF+:8];
  wire [7:0] txb_clord_off = txb_buffer_q[8*TD_CLORD_OFF+:8];
  // A 128-byte frame has length 0 in seven bits, whose length minus one is
  // still right.
  wire [6:0] txb_frame_len = txb_frame_host_q ? txb_frame_host_len_q[6:0] :
      txb_buffer_q[8*TD_LEN+:7];
  wire [6:0] txb_len_minus1 = txb_frame_len - 1'b1;

  // Until the descriptor of an order is in the buffer the length there is
  // stale, so the last word is parked on an index no frame reaches by then.
  // A host frame has its length from the take on.
  reg txb_desc_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txb_desc_valid_q <= 1'b0;
    end else if (txb_take) begin
      txb_desc_valid_q <= txb_take_host;
    end else if (txb_desc_arrive) begin
      txb_desc_valid_q <= 1'b1;
    end
  end

  wire [WORD_IDX_W-1:0] txb_last_word = txb_desc_valid_q ? txb_len_minus1[2+:WORD_IDX_W] :
      {WORD_IDX_W{1'b1}};
  wire [COUNT_W-1:0] txb_last_count = {1'b0, txb_len_minus1[1:0]} + 1'b1;

  // ==========================================================================
  // Checksums and word patch
  // ==========================================================================
  wire [15:0] txb_tcp_partial = txb_frame_host_q ? txb_host_tcp_base_q :
      {txb_buffer_q[8*TCP_SUM_OFF+:8], txb_buffer_q[8*(TCP_SUM_OFF+1)+:8]};
  wire [15:0] txb_ip_partial = txb_frame_host_q ? txb_host_ip_base_q :
      {txb_buffer_q[8*IP_SUM_OFF+:8], txb_buffer_q[8*(IP_SUM_OFF+1)+:8]};

  // word source
  wire [WORD_IN_CHUNK_W-1:0] txb_word_in_chunk = txb_word_q[WORD_IN_CHUNK_W-1:0];
  wire [CHUNK_IDX_W-1:0] txb_word_chunk = txb_word_q[WORD_IDX_W-1-:CHUNK_IDX_W];

  // The first word is taken straight from the RAM output in the cycle its
  // chunk arrives, because the buffer holds it only from the next cycle.
  wire txb_word_bypass = txb_arrive_valid_q && (txb_arrive_chunk_q == txb_word_chunk);
  wire [BT_DATA_W-1:0] txb_word_ram = txb_tmpl_rdata[{txb_word_in_chunk, 5'd0}+:BT_DATA_W];
  wire [BT_DATA_W-1:0] txb_word_buffer = txb_buffer_q[{txb_word_q, 5'd0}+:BT_DATA_W];
  wire [BT_DATA_W-1:0] txb_word_tmpl = txb_frame_host_q ? txb_host_word :
      (txb_word_bypass ? txb_word_ram : txb_word_buffer);

  wire txb_patch_order = !txb_frame_host_q;
  wire [BT_DATA_W-1:0] txb_word_patched;

  ut_txb_patch u_patch (
      .clk          (clk),
      .patch_ip_i   (txb_patch_ip_q),
      .patch_tcp_i  (txb_patch_tcp_q),
      .patch_order_i(txb_patch_order),
      .seq_i        (txb_frame_seq_q),
      .ack_i        (txb_frame_ack_q),
      .window_i     (txb_frame_window_q),
      .price_i      (txb_frame_price_q),
      .qty_i        (txb_frame_qty_q),
      .clord_i      (txb_frame_clord_q),
      .ipid_i       (txb_frame_ipid_q),
      .tcp_fix_i    (txb_host_tcp_fix_q),
      .ip_fix_i     (txb_host_ip_fix_q),
      .tcp_partial_i(txb_tcp_partial),
      .ip_partial_i (txb_ip_partial),
      .price_off_i  (txb_price_off),
      .qty_off_i    (txb_qty_off),
      .clord_off_i  (txb_clord_off),
      .word_index_i (txb_word_q),
      .word_i       (txb_word_tmpl),
      .word_o       (txb_word_patched)
  );

  // ==========================================================================
  // Transmit sequencer
  // ==========================================================================
  wire txb_take_bad;
  wire txb_bad;
  wire txb_kill = txb_take ? txb_take_bad : txb_bad;
  wire txb_start_now;
  wire txb_abort_now;
  wire txb_done_now;
  wire txb_wire_idle;

  ut_txb_xgmii u_xgmii (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_rst_i   (soft_rst_i),
      .kill_i       (txb_kill),
      .take_i       (txb_take),
      .word_i       (txb_word_patched),
      .last_word_i  (txb_last_word),
      .last_count_i (txb_last_count),
      .word_o       (txb_word_q),
      .xg_txd_o     (xg_txd_o),
      .xg_txc_o     (xg_txc_o),
      .xg_tx_ready_i(xg_tx_ready_i),
      .start_o      (txb_start_now),
      .abort_o      (txb_abort_now),
      .done_o       (txb_done_now),
      .idle_o       (txb_wire_idle)
  );

  // Transmit stamp, in the first cycle the Start character is on the pins.
  // A stamp of 0 is a valid cycle, so a frame without a Start is flagged.
  reg txb_started_q;
  reg txb_frame_started_q;
  reg [STAMP_W-1:0] txb_frame_txc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txb_started_q       <= 1'b0;
      txb_frame_started_q <= 1'b0;
      txb_frame_txc_q     <= {STAMP_W{1'b0}};
    end else begin
      txb_started_q <= txb_start_now;
      if (txb_take) begin
        txb_frame_started_q <= 1'b0;
        txb_frame_txc_q     <= {STAMP_W{1'b0}};
      end else if (txb_started_q) begin
        txb_frame_started_q <= 1'b1;
        txb_frame_txc_q     <= stamp_i;
      end
    end
  end

  // ==========================================================================
  // Verdicts and late fails
  // ==========================================================================
  wire txb_list_full;

  ut_txb_vd #(
      .FAIL_ENTRIES(FAIL_ENTRIES)
  ) u_vd (
      .clk         (clk),
      .rst_n       (rst_n),
      .take_i      (txb_take),
      .take_order_i(txb_take_order),
      .gr_i        (gr_i),
      .vd_valid_i  (vd_valid_i),
      .vd_i        (vd_i),
      .end_i       (txb_done_now),
      .abort_i     (txb_abort_now),
      .seq_i       (txb_frame_seq_q),
      .txc_i       (txb_frame_txc_q),
      .take_bad_o  (txb_take_bad),
      .bad_o       (txb_bad),
      .full_o      (txb_list_full),
      .lf_valid_o  (lf_valid_o),
      .lf_o        (lf_o)
  );

  // ==========================================================================
  // Reservation, rollback and records
  // ==========================================================================
  // The reservation opens at the take and is committed once the frame length
  // is known, five cycles later for an order and one for a host frame. An
  // abort before the commit simply cancels it, and one after it rolls the
  // session back. The session record leaves when the length is known.
  reg txb_reserve_open_q;
  reg txb_committed_q;
  reg txb_aborted_q;
  reg txb_end_pending_q;
  reg txb_busy_q;
  /* verilator lint_off UNUSEDSIGNAL */  // unread on feed ports, which have no sessions
  reg [15:0] txb_advance_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [15:0] txb_record_len_q;

  wire txb_end_now = txb_abort_now || txb_done_now;
  /* verilator lint_off UNUSEDSIGNAL */  // unread on feed ports, which have no templates or sessions
  wire txb_commit = txb_desc_valid_q && txb_reserve_open_q && !txb_aborted_q && !txb_abort_now;
  wire txb_rollback = txb_abort_now && txb_committed_q && !txb_take;
  /* verilator lint_on UNUSEDSIGNAL */
  wire txb_issue = txb_end_pending_q && txb_desc_valid_q;
  wire [15:0] txb_desc_payload_len = {8'd0, txb_desc_len - PAYLOAD_OFF};

  // An abort in the take cycle ends the frame being taken, so the host buffer
  // is freed by the kind of that frame rather than of the one before it.
  wire txb_end_host = txb_take ? txb_take_host : txb_frame_host_q;

  assign txb_host_free = (txb_done_now && txb_frame_host_q) || (txb_abort_now && txb_end_host);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txb_reserve_open_q <= 1'b0;
      txb_committed_q <= 1'b0;
      txb_aborted_q <= 1'b0;
      txb_end_pending_q <= 1'b0;
      txb_busy_q <= 1'b0;
      txb_advance_q <= 16'd0;
      txb_record_len_q <= 16'd0;
    end else begin
      if (txb_take) begin
        txb_reserve_open_q <= 1'b1;
      end else if (txb_desc_valid_q) begin
        txb_reserve_open_q <= 1'b0;
      end

      if (txb_take) begin
        txb_committed_q <= 1'b0;
      end else if (txb_commit) begin
        txb_committed_q <= 1'b1;
      end

      // an abort in the take cycle belongs to the frame being taken
      if (txb_abort_now) begin
        txb_aborted_q <= 1'b1;
      end else if (txb_take) begin
        txb_aborted_q <= 1'b0;
      end

      if (txb_end_now) begin
        txb_end_pending_q <= 1'b1;
      end else if (txb_issue) begin
        txb_end_pending_q <= 1'b0;
      end

      if (txb_take) begin
        txb_busy_q <= 1'b1;
      end else if (txb_issue) begin
        txb_busy_q <= 1'b0;
      end

      if (txb_take_host) begin
        txb_advance_q    <= (txb_host_tcp && !host_retx_o) ? txb_host_payload_len : 16'd0;
        txb_record_len_q <= txb_host_payload_len;
      end else if (txb_desc_arrive) begin
        txb_advance_q    <= txb_desc_payload_len;
        txb_record_len_q <= txb_desc_payload_len;
      end
    end
  end

  // records
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stx_valid_o <= 1'b0;
      rel_valid_o <= 1'b0;
      tx_frame_o  <= 1'b0;
    end else begin
      stx_valid_o <= txb_issue && txb_frame_record_q;
      rel_valid_o <= txb_issue && txb_aborted_q && !txb_frame_host_q;
      tx_frame_o  <= txb_issue && !txb_aborted_q;
    end
  end

  always @(posedge clk) begin
    if (txb_issue) begin
      stx_o                             <= {STX_W{1'b0}};
      stx_o[STX_SESSION_LSB+:SESSION_W] <= txb_frame_session_q;
      stx_o[STX_SEQ_LSB+:SEQ_W]         <= txb_frame_seq_q;
      stx_o[STX_LEN_LSB+:16]            <= txb_record_len_q;
      stx_o[STX_STRAT_LSB+:STRAT_W]     <= txb_frame_strat_q;
      stx_o[STX_KIND_LSB+:2]            <= txb_frame_kind_q;
      stx_o[STX_ABORT]                  <= txb_aborted_q;
      stx_o[STX_PRICE_LSB+:PRICE_W]     <= txb_frame_price_q;
      stx_o[STX_QTY_LSB+:QTY_W]         <= txb_frame_qty_q;
      stx_o[STX_CLORD_LSB+:32]          <= txb_frame_clord_q;
      stx_o[STX_SOF_LSB+:STAMP_W]       <= txb_frame_sof_q;
      stx_o[STX_DEC_LSB+:STAMP_W]       <= txb_frame_dec_q;
      stx_o[STX_TXC_LSB+:STAMP_W]       <= txb_frame_txc_q;
      stx_o[STX_MSEQ_LSB+:SEQ_W]        <= txb_frame_mseq_q;
      stx_o[STX_FEED]                   <= txb_frame_feed_q;
      stx_o[STX_STARTED]                <= txb_frame_started_q;
      rel_o[REL_STRAT_LSB+:STRAT_W]     <= txb_frame_strat_q;
      rel_o[REL_RSLOT_LSB+:RSLOT_W]     <= txb_frame_rslot_q;
      rel_o[REL_SIDE]                   <= txb_frame_side_q;
      rel_o[REL_QTY_LSB+:QTY_W]         <= txb_frame_qty_q;
    end
  end

  // ==========================================================================
  // Ready and host requests
  // ==========================================================================
  // A grant in the first cycle of a soft reset is still taken and then
  // aborted before its Start character, because ready is a plain register.
  // A frame whose Terminate has a word of its own ends one cycle later than
  // its FCS, so ready counts a record leaving in this cycle as gone to keep
  // back-to-back frames at the minimum spacing.
  wire txb_cfg_wait;
  wire txb_next_idle = txb_wire_idle && !txb_reserve_open_q && (!txb_end_pending_q || txb_issue) &&
      !txb_cfg_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_o    <= 1'b0;
      txb_idle_q <= 1'b0;
      host_req_o <= 1'b0;
    end else begin
      ready_o    <= (ORDER_PORT != 0) && txb_next_idle && !soft_rst_i && !txb_list_full;
      txb_idle_q <= txb_next_idle;
      host_req_o <= (ORDER_PORT != 0) && txb_host_ready && !txb_host_taken_q && !txb_take_host;
    end
  end

  // ==========================================================================
  // Tables and session registers
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire txb_session_write;
  /* verilator lint_on UNUSEDSIGNAL */
  wire txb_advance_snd = txb_patch_tcp_q;
  wire txb_advance_clord = (txb_frame_kind_q == KIND_ORDER);
  wire txb_advance_ipid = txb_patch_ip_q;

  ut_txb_session #(
      .PORT         (PORT),
      .SESSION_COUNT(SESSION_COUNT)
  ) u_session (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_req_i      (cfg_req_i),
      .cfg_i          (cfg_i),
      .cfg_ack_o      (cfg_ack_o),
      .cfg_err_o      (cfg_err_o),
      .cfg_rdata_o    (cfg_rdata_o),
      .read_issue_i   (txb_read_issue),
      .tmpl_rdata_i   (txb_tmpl_rdata),
      .tmpl_go_o      (txb_cfg_tmpl_go),
      .busy_i         (txb_busy_q),
      .take_i         (txb_take),
      .cfg_wait_o     (txb_cfg_wait),
      .session_write_o(txb_session_write),
      .take_local_i   (txb_take_local),
      .snd_nxt_o      (txb_session_snd_nxt),
      .ack_o          (txb_session_ack),
      .window_o       (txb_session_window),
      .clord_o        (txb_session_clord),
      .ipid_o         (txb_session_ipid),
      .commit_i       (txb_commit),
      .rollback_i     (txb_rollback),
      .frame_local_i  (txb_frame_local_q),
      .frame_snd_i    (txb_frame_snd_q),
      .frame_clord_i  (txb_frame_clord_q),
      .frame_ipid_i   (txb_frame_ipid_q),
      .advance_i      (txb_advance_q),
      .advance_snd_i  (txb_advance_snd),
      .advance_clord_i(txb_advance_clord),
      .advance_ipid_i (txb_advance_ipid)
  );

endmodule
