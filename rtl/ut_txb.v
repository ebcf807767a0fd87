// ============================================================================
// ut_txb.v : order frame builder and XGMII-32 transmit
// ============================================================================

module ut_txb #(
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
    cfg_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    stx_valid_o,
    stx_o,
    rel_valid_o,
    rel_o,
    tx_frame_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire soft_rst_i;
  input wire gr_valid_i;
  /* verilator lint_off UNUSEDSIGNAL */  // deciding frame, instrument and stamps are for later units
  input wire [GR_W-1:0] gr_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire ready_o;
  output wire [BT_DATA_W-1:0] xg_txd_o;
  output wire [LANES-1:0] xg_txc_o;
  input wire xg_tx_ready_i;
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
  output reg tx_frame_o;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam ORDER_PORT = (PORT >= UT_FEED_PORTS) ? 1 : 0;
  localparam ORDER_INDEX = ORDER_PORT ? (PORT - UT_FEED_PORTS) : 0;
  localparam SESSIONS_PER_PORT = UT_SESSIONS / UT_ORDER_PORTS;
  localparam LOCAL_W = (SESSIONS_PER_PORT > 1) ? $clog2(SESSIONS_PER_PORT) : 1;
  localparam integer SESSION_FIRST = ORDER_INDEX * SESSIONS_PER_PORT;
  localparam [SESSION_W-1:0] SESSION_BASE = SESSION_FIRST[SESSION_W-1:0];
  localparam integer UNIT_NUMBER = {27'd0, CFG_UNIT_TXB} + PORT;
  localparam [4:0] UNIT_SELF = UNIT_NUMBER[4:0];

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

  localparam POS_W = 8;
  localparam COUNT_W = 3;
  localparam [POS_W-1:0] PAYLOAD_OFF = TCP_PAYLOAD_OFF;
  localparam [POS_W-1:0] SEQ_OFF = TCP_SEQ_OFF;
  localparam [POS_W-1:0] ACK_OFF = TCP_ACK_OFF;
  localparam [POS_W-1:0] WIN_OFF = TCP_WIN_OFF;
  localparam [POS_W-1:0] SUM_OFF = TCP_SUM_OFF;

  localparam CFG_ST_W = 2;
  localparam [CFG_ST_W-1:0] CFG_IDLE = 2'd0;
  localparam [CFG_ST_W-1:0] CFG_READ = 2'd1;
  localparam [CFG_ST_W-1:0] CFG_DONE = 2'd2;

  // network-order pair of 16-bit words for ut_csum, first word in lanes 0-1
  function automatic [31:0] csum_pair;
    input [15:0] first;
    input [15:0] second;
    begin
      csum_pair = {second[7:0], second[15:8], first[7:0], first[15:8]};
    end
  endfunction

  // byte k of a 32-bit big-endian field
  function automatic [7:0] field_byte;
    input [31:0] value;
    input [1:0] k;
    begin
      case (k)
        2'd0:    field_byte = value[31:24];
        2'd1:    field_byte = value[23:16];
        2'd2:    field_byte = value[15:8];
        default: field_byte = value[7:0];
      endcase
    end
  endfunction

  // ==========================================================================
  // Grant fields
  // ==========================================================================
  wire txb_take = gr_valid_i && ready_o;
  wire [STRAT_W-1:0] txb_gr_strat = gr_i[GR_ORD_LSB+ORD_STRAT_LSB+:STRAT_W];
  wire [TMPL_W-1:0] txb_gr_tmpl = gr_i[GR_ORD_LSB+ORD_TMPL_LSB+:TMPL_W];
  wire txb_gr_side = gr_i[GR_ORD_LSB+ORD_SIDE];
  wire [PRICE_W-1:0] txb_gr_price = gr_i[GR_ORD_LSB+ORD_PRICE_LSB+:PRICE_W];
  wire [QTY_W-1:0] txb_gr_qty = gr_i[GR_ORD_LSB+ORD_QTY_LSB+:QTY_W];
  wire [RSLOT_W-1:0] txb_gr_rslot = gr_i[GR_ORD_LSB+ORD_RSLOT_LSB+:RSLOT_W];
  wire [SESSION_W-1:0] txb_gr_session = gr_i[GR_SESSION_LSB+:SESSION_W];
  wire [1:0] txb_gr_kind = gr_i[GR_KIND_LSB+:2];
  wire [LOCAL_W-1:0] txb_gr_local = txb_gr_session[LOCAL_W-1:0] - SESSION_BASE[LOCAL_W-1:0];

  // ==========================================================================
  // Session state
  // ==========================================================================
  wire [SEQ_W-1:0] txb_session_snd_nxt;
  wire [SEQ_W-1:0] txb_session_ack;
  wire [15:0] txb_session_window;
  wire [31:0] txb_session_clord;
  wire [CFG_DATA_W-1:0] txb_session_rdata;

  reg [SESSION_W-1:0] txb_frame_session_q;
  /* verilator lint_off UNUSEDSIGNAL */  // unread on feed ports, which have no templates or sessions
  reg [LOCAL_W-1:0] txb_frame_local_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [STRAT_W-1:0] txb_frame_strat_q;
  reg [1:0] txb_frame_kind_q;
  reg [TMPL_W-1:0] txb_frame_tmpl_q;
  reg txb_frame_side_q;
  reg [RSLOT_W-1:0] txb_frame_rslot_q;
  reg [PRICE_W-1:0] txb_frame_price_q;
  reg [QTY_W-1:0] txb_frame_qty_q;
  reg [SEQ_W-1:0] txb_frame_seq_q;
  reg [SEQ_W-1:0] txb_frame_ack_q;
  reg [15:0] txb_frame_window_q;
  reg [31:0] txb_frame_clord_q;

  // frame record, captured at the grant
  always @(posedge clk) begin
    if (txb_take) begin
      txb_frame_session_q <= txb_gr_session;
      txb_frame_local_q   <= txb_gr_local;
      txb_frame_strat_q   <= txb_gr_strat;
      txb_frame_kind_q    <= txb_gr_kind;
      txb_frame_tmpl_q    <= txb_gr_tmpl;
      txb_frame_side_q    <= txb_gr_side;
      txb_frame_rslot_q   <= txb_gr_rslot;
      txb_frame_price_q   <= txb_gr_price;
      txb_frame_qty_q     <= txb_gr_qty;
      txb_frame_seq_q     <= txb_session_snd_nxt;
      txb_frame_ack_q     <= txb_session_ack;
      txb_frame_window_q  <= txb_session_window;
      txb_frame_clord_q   <= txb_session_clord;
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

  wire txb_read_issue = txb_take || txb_read_busy_q;
  wire [CHUNK_IDX_W-1:0] txb_read_chunk = txb_take ? {CHUNK_IDX_W{1'b0}} : txb_read_chunk_q;
  wire [TMPL_W-1:0] txb_read_tmpl = txb_take ? txb_gr_tmpl : txb_frame_tmpl_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txb_read_busy_q <= 1'b0;
      txb_read_chunk_q <= {CHUNK_IDX_W{1'b0}};
      txb_arrive_valid_q <= 1'b0;
      txb_arrive_chunk_q <= {CHUNK_IDX_W{1'b0}};
    end else begin
      txb_arrive_valid_q <= txb_read_issue;
      txb_arrive_chunk_q <= txb_read_chunk;
      if (txb_take) begin
        txb_read_busy_q  <= 1'b1;
        txb_read_chunk_q <= {{(CHUNK_IDX_W - 1) {1'b0}}, 1'b1};
      end else if (txb_read_busy_q) begin
        txb_read_busy_q  <= (txb_read_chunk_q != LAST_CHUNK);
        txb_read_chunk_q <= txb_read_chunk_q + 1'b1;
      end
    end
  end

  // template memory
  reg txb_cfg_tmpl_go;
  wire txb_cfg_write = cfg_i[CFG_WRITE];
  wire [15:0] txb_cfg_index = cfg_i[CFG_INDEX_LSB+:16];
  wire [CHUNK_BITS-1:0] txb_tmpl_rdata;

  /* verilator lint_off UNUSEDSIGNAL */  // unread on feed ports, which have no templates or sessions
  wire txb_tmpl_en = txb_read_issue || txb_cfg_tmpl_go;
  wire txb_tmpl_we = !txb_read_issue && txb_cfg_write;
  wire [TMEM_ADDR_W-1:0] txb_tmpl_addr = txb_read_issue ? {txb_read_tmpl, txb_read_chunk} :
      txb_cfg_index[TMEM_ADDR_W-1:0];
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
  wire [6:0] txb_len_minus1 = txb_buffer_q[8*TD_LEN+:7] - 1'b1;

  // Until the descriptor of this frame is in the buffer the length there is
  // stale, so the last word is parked on an index no frame reaches by then.
  reg txb_desc_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txb_desc_valid_q <= 1'b0;
    end else if (txb_take) begin
      txb_desc_valid_q <= 1'b0;
    end else if (txb_desc_arrive) begin
      txb_desc_valid_q <= 1'b1;
    end
  end

  wire [WORD_IDX_W-1:0] txb_last_word = txb_desc_valid_q ? txb_len_minus1[2+:WORD_IDX_W] :
      {WORD_IDX_W{1'b1}};
  wire [COUNT_W-1:0] txb_last_count = {1'b0, txb_len_minus1[1:0]} + 1'b1;

  // ==========================================================================
  // TCP checksum
  // ==========================================================================
  // Free-running adder tree over the frame record. The record is stable from
  // the cycle after the grant, so the sum settles four cycles after it, long
  // before word TCP_SUM_OFF/4 is patched.
  wire [15:0] txb_sum_seq;
  wire [15:0] txb_sum_ack;
  wire [15:0] txb_sum_price;
  wire [15:0] txb_sum_qty;
  wire [15:0] txb_sum_clord;
  wire [15:0] txb_sum_left;
  wire [15:0] txb_sum_right;
  wire [15:0] txb_sum_total;
  reg [15:0] txb_sum_seq_s1;
  reg [15:0] txb_sum_ack_s1;
  reg [15:0] txb_sum_price_s1;
  reg [15:0] txb_sum_qty_s1;
  reg [15:0] txb_sum_clord_s1;
  reg [15:0] txb_sum_left_s2;
  reg [15:0] txb_sum_right_s2;
  reg [15:0] txb_tcp_sum_s3;

  wire [15:0] txb_partial = {txb_buffer_q[8*TCP_SUM_OFF+:8], txb_buffer_q[8*(TCP_SUM_OFF+1)+:8]};

  ut_csum u_sum_seq (
      .sum_i (16'd0),
      .data_i(csum_pair(txb_frame_seq_q[31:16], txb_frame_seq_q[15:0])),
      .be_i  (4'b1111),
      .sum_o (txb_sum_seq)
  );

  ut_csum u_sum_ack (
      .sum_i (16'd0),
      .data_i(csum_pair(txb_frame_ack_q[31:16], txb_frame_ack_q[15:0])),
      .be_i  (4'b1111),
      .sum_o (txb_sum_ack)
  );

  ut_csum u_sum_price (
      .sum_i (txb_frame_window_q),
      .data_i(csum_pair(txb_frame_price_q[31:16], txb_frame_price_q[15:0])),
      .be_i  (4'b1111),
      .sum_o (txb_sum_price)
  );

  ut_csum u_sum_qty (
      .sum_i (16'd0),
      .data_i(csum_pair(txb_frame_qty_q[31:16], txb_frame_qty_q[15:0])),
      .be_i  (4'b1111),
      .sum_o (txb_sum_qty)
  );

  ut_csum u_sum_clord (
      .sum_i (16'd0),
      .data_i(csum_pair(txb_frame_clord_q[31:16], txb_frame_clord_q[15:0])),
      .be_i  (4'b1111),
      .sum_o (txb_sum_clord)
  );

  ut_csum u_sum_left (
      .sum_i (txb_sum_seq_s1),
      .data_i(csum_pair(txb_sum_ack_s1, txb_sum_price_s1)),
      .be_i  (4'b1111),
      .sum_o (txb_sum_left)
  );

  ut_csum u_sum_right (
      .sum_i (txb_sum_qty_s1),
      .data_i(csum_pair(txb_sum_clord_s1, 16'd0)),
      .be_i  (4'b1111),
      .sum_o (txb_sum_right)
  );

  ut_csum u_sum_total (
      .sum_i (txb_sum_left_s2),
      .data_i(csum_pair(txb_sum_right_s2, txb_partial)),
      .be_i  (4'b1111),
      .sum_o (txb_sum_total)
  );

  always @(posedge clk) begin
    txb_sum_seq_s1   <= txb_sum_seq;
    txb_sum_ack_s1   <= txb_sum_ack;
    txb_sum_price_s1 <= txb_sum_price;
    txb_sum_qty_s1   <= txb_sum_qty;
    txb_sum_clord_s1 <= txb_sum_clord;
    txb_sum_left_s2  <= txb_sum_left;
    txb_sum_right_s2 <= txb_sum_right;
    txb_tcp_sum_s3   <= ~txb_sum_total;
  end

  // ==========================================================================
  // Word patch (stage 1)
  // ==========================================================================
  wire [WORD_IDX_W-1:0] txb_word_q;
  wire [WORD_IN_CHUNK_W-1:0] txb_word_in_chunk = txb_word_q[WORD_IN_CHUNK_W-1:0];
  wire [CHUNK_IDX_W-1:0] txb_word_chunk = txb_word_q[WORD_IDX_W-1-:CHUNK_IDX_W];

  // The first word is taken straight from the RAM output in the cycle its
  // chunk arrives, because the buffer holds it only from the next cycle.
  wire txb_word_bypass = txb_arrive_valid_q && (txb_arrive_chunk_q == txb_word_chunk);
  wire [BT_DATA_W-1:0] txb_word_ram = txb_tmpl_rdata[{txb_word_in_chunk, 5'd0}+:BT_DATA_W];
  wire [BT_DATA_W-1:0] txb_word_buffer = txb_buffer_q[{txb_word_q, 5'd0}+:BT_DATA_W];
  wire [BT_DATA_W-1:0] txb_word_tmpl = txb_word_bypass ? txb_word_ram : txb_word_buffer;

  reg [BT_DATA_W-1:0] txb_word_patched;
  reg [POS_W-1:0] txb_position;
  reg [POS_W-1:0] txb_seq_index;
  reg [POS_W-1:0] txb_ack_index;
  reg [POS_W-1:0] txb_price_index;
  reg [POS_W-1:0] txb_qty_index;
  reg [POS_W-1:0] txb_clord_index;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      txb_position = {1'b0, txb_word_q, lane[1:0]};
      txb_seq_index = txb_position - SEQ_OFF;
      txb_ack_index = txb_position - ACK_OFF;
      txb_price_index = txb_position - txb_price_off;
      txb_qty_index = txb_position - txb_qty_off;
      txb_clord_index = txb_position - txb_clord_off;
      txb_word_patched[8*lane+:8] = txb_word_tmpl[8*lane+:8];

      // fixed TCP fields
      if (txb_seq_index < 4) begin
        txb_word_patched[8*lane+:8] = field_byte(txb_frame_seq_q, txb_seq_index[1:0]);
      end
      if (txb_ack_index < 4) begin
        txb_word_patched[8*lane+:8] = field_byte(txb_frame_ack_q, txb_ack_index[1:0]);
      end
      if (txb_position == WIN_OFF) begin
        txb_word_patched[8*lane+:8] = txb_frame_window_q[15:8];
      end
      if (txb_position == WIN_OFF + 1) begin
        txb_word_patched[8*lane+:8] = txb_frame_window_q[7:0];
      end
      if (txb_position == SUM_OFF) begin
        txb_word_patched[8*lane+:8] = txb_tcp_sum_s3[15:8];
      end
      if (txb_position == SUM_OFF + 1) begin
        txb_word_patched[8*lane+:8] = txb_tcp_sum_s3[7:0];
      end

      // payload fields at template offsets
      if (txb_position >= PAYLOAD_OFF && txb_price_index < 4) begin
        txb_word_patched[8*lane+:8] = field_byte(txb_frame_price_q, txb_price_index[1:0]);
      end
      if (txb_position >= PAYLOAD_OFF && txb_qty_index < 4) begin
        txb_word_patched[8*lane+:8] = field_byte(txb_frame_qty_q, txb_qty_index[1:0]);
      end
      if (txb_position >= PAYLOAD_OFF && txb_clord_index < 4) begin
        txb_word_patched[8*lane+:8] = field_byte(txb_frame_clord_q, txb_clord_index[1:0]);
      end
    end
  end

  // ==========================================================================
  // Transmit sequencer
  // ==========================================================================
  wire txb_abort_now;
  wire txb_tail_now;
  wire txb_wire_idle;

  ut_txb_xgmii u_xgmii (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_rst_i   (soft_rst_i),
      .take_i       (txb_take),
      .word_i       (txb_word_patched),
      .last_word_i  (txb_last_word),
      .last_count_i (txb_last_count),
      .word_o       (txb_word_q),
      .xg_txd_o     (xg_txd_o),
      .xg_txc_o     (xg_txc_o),
      .xg_tx_ready_i(xg_tx_ready_i),
      .abort_o      (txb_abort_now),
      .done_o       (txb_tail_now),
      .idle_o       (txb_wire_idle)
  );

  // ==========================================================================
  // Reservation, rollback and records
  // ==========================================================================
  // The reservation opens at the grant and is committed once the template
  // length is in the buffer, five cycles later. Host session accesses wait
  // while it is open, and an abort before the commit simply cancels it.
  // The frame record leaves when the length is known.
  reg txb_reserve_open_q;
  reg txb_aborted_q;
  reg txb_end_pending_q;
  reg [7:0] txb_payload_len_q;

  wire txb_end_now = txb_abort_now || txb_tail_now;
  /* verilator lint_off UNUSEDSIGNAL */  // unread on feed ports, which have no templates or sessions
  wire txb_commit = txb_desc_valid_q && txb_reserve_open_q && !txb_aborted_q && !txb_abort_now;
  /* verilator lint_on UNUSEDSIGNAL */
  wire txb_rollback = txb_abort_now && !txb_reserve_open_q;
  wire txb_issue = txb_end_pending_q && txb_desc_valid_q;
  wire [7:0] txb_desc_payload_len = txb_desc_len - PAYLOAD_OFF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txb_reserve_open_q <= 1'b0;
      txb_aborted_q <= 1'b0;
      txb_end_pending_q <= 1'b0;
      txb_payload_len_q <= 8'd0;
    end else begin
      if (txb_take) begin
        txb_reserve_open_q <= 1'b1;
      end else if (txb_desc_valid_q) begin
        txb_reserve_open_q <= 1'b0;
      end

      if (txb_take) begin
        txb_aborted_q <= 1'b0;
      end else if (txb_abort_now) begin
        txb_aborted_q <= 1'b1;
      end

      if (txb_end_now) begin
        txb_end_pending_q <= 1'b1;
      end else if (txb_issue) begin
        txb_end_pending_q <= 1'b0;
      end

      if (txb_desc_arrive) begin
        txb_payload_len_q <= txb_desc_payload_len;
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
      stx_valid_o <= txb_issue;
      rel_valid_o <= txb_issue && txb_aborted_q;
      tx_frame_o  <= txb_issue && !txb_aborted_q;
    end
  end

  always @(posedge clk) begin
    if (txb_issue) begin
      stx_o[STX_SESSION_LSB+:SESSION_W] <= txb_frame_session_q;
      stx_o[STX_SEQ_LSB+:SEQ_W]         <= txb_frame_seq_q;
      stx_o[STX_LEN_LSB+:16]            <= {8'd0, txb_payload_len_q};
      stx_o[STX_STRAT_LSB+:STRAT_W]     <= txb_frame_strat_q;
      stx_o[STX_KIND_LSB+:2]            <= txb_frame_kind_q;
      stx_o[STX_ABORT]                  <= txb_aborted_q;
      stx_o[STX_PRICE_LSB+:PRICE_W]     <= txb_frame_price_q;
      stx_o[STX_QTY_LSB+:QTY_W]         <= txb_frame_qty_q;
      stx_o[STX_CLORD_LSB+:32]          <= txb_frame_clord_q;
      rel_o[REL_STRAT_LSB+:STRAT_W]     <= txb_frame_strat_q;
      rel_o[REL_RSLOT_LSB+:RSLOT_W]     <= txb_frame_rslot_q;
      rel_o[REL_SIDE]                   <= txb_frame_side_q;
      rel_o[REL_QTY_LSB+:QTY_W]         <= txb_frame_qty_q;
    end
  end

  // ready for the next grant
  reg txb_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txb_ready_q <= (ORDER_PORT != 0);
    end else begin
      txb_ready_q <= (ORDER_PORT != 0) && txb_wire_idle && !txb_reserve_open_q && !txb_end_pending_q;
    end
  end

  // Ready is gated by both resets so that a grant is refused while either is
  // asserted and taken in the first cycle after either ends. Both come from
  // registers (the reset synchronizer and the port reset bit).
  assign ready_o = txb_ready_q && rst_n && !soft_rst_i;

  // ==========================================================================
  // Configuration bus
  // ==========================================================================
  reg [CFG_ST_W-1:0] txb_cfg_state_q;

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
      (txb_cfg_session_offset < SESSIONS_PER_PORT);
  wire txb_session_free = !txb_reserve_open_q && !txb_take && !txb_rollback;
  wire txb_cfg_session_go = txb_cfg_hit && txb_cfg_is_session && txb_session_free;
  wire txb_cfg_bad = txb_cfg_hit && !txb_cfg_is_tmpl && !txb_cfg_is_session;

  always @(*) begin
    txb_cfg_tmpl_go = txb_cfg_hit && txb_cfg_is_tmpl && !txb_read_issue;
  end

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
          end else if (txb_cfg_tmpl_go) begin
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
          cfg_rdata_o[CHUNK_BITS-1:0] <= txb_tmpl_rdata;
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
  /* verilator lint_off UNUSEDSIGNAL */  // unread on feed ports, which have no templates or sessions
  wire [3:0] txb_cfg_mask = txb_cfg_data[SS_MASK_LSB+:4];
  wire txb_session_write = txb_cfg_session_go && txb_cfg_write;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (ORDER_PORT) begin : g_session
      reg [SEQ_W-1:0] snd_nxt_q[0:SESSIONS_PER_PORT-1];
      reg [SEQ_W-1:0] ack_q[0:SESSIONS_PER_PORT-1];
      reg [15:0] window_q[0:SESSIONS_PER_PORT-1];
      reg [31:0] clord_q[0:SESSIONS_PER_PORT-1];
      integer session;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (session = 0; session < SESSIONS_PER_PORT; session = session + 1) begin
            snd_nxt_q[session] <= {SEQ_W{1'b0}};
            ack_q[session]     <= {SEQ_W{1'b0}};
            window_q[session]  <= 16'd0;
            clord_q[session]   <= 32'd0;
          end
        end else if (txb_commit) begin
          snd_nxt_q[txb_frame_local_q] <= txb_frame_seq_q + {24'd0, txb_payload_len_q};
          clord_q[txb_frame_local_q]   <= txb_frame_clord_q + 1'b1;
        end else if (txb_rollback) begin
          snd_nxt_q[txb_frame_local_q] <= txb_frame_seq_q;
          clord_q[txb_frame_local_q]   <= txb_frame_clord_q;
        end else if (txb_session_write) begin
          if (txb_cfg_mask[0]) begin
            snd_nxt_q[txb_cfg_local] <= txb_cfg_data[SS_SND_NXT_LSB+:SEQ_W];
          end
          if (txb_cfg_mask[1]) begin
            ack_q[txb_cfg_local] <= txb_cfg_data[SS_ACK_LSB+:SEQ_W];
          end
          if (txb_cfg_mask[2]) begin
            window_q[txb_cfg_local] <= txb_cfg_data[SS_WINDOW_LSB+:16];
          end
          if (txb_cfg_mask[3]) begin
            clord_q[txb_cfg_local] <= txb_cfg_data[SS_CLORD_LSB+:32];
          end
        end
      end

      assign txb_session_snd_nxt                         = snd_nxt_q[txb_gr_local];
      assign txb_session_ack                             = ack_q[txb_gr_local];
      assign txb_session_window                          = window_q[txb_gr_local];
      assign txb_session_clord                           = clord_q[txb_gr_local];

      assign txb_session_rdata[SS_SND_NXT_LSB+:SEQ_W]    = snd_nxt_q[txb_cfg_local];
      assign txb_session_rdata[SS_ACK_LSB+:SEQ_W]        = ack_q[txb_cfg_local];
      assign txb_session_rdata[SS_WINDOW_LSB+:32]        = {16'd0, window_q[txb_cfg_local]};
      assign txb_session_rdata[SS_CLORD_LSB+:32]         = clord_q[txb_cfg_local];
      assign txb_session_rdata[CFG_DATA_W-1:SS_MASK_LSB] = {(CFG_DATA_W - SS_MASK_LSB) {1'b0}};
    end else begin : g_no_session
      assign txb_session_snd_nxt = {SEQ_W{1'b0}};
      assign txb_session_ack     = {SEQ_W{1'b0}};
      assign txb_session_window  = 16'd0;
      assign txb_session_clord   = 32'd0;
      assign txb_session_rdata   = {CFG_DATA_W{1'b0}};
    end
  endgenerate

endmodule
