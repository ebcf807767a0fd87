// ============================================================================
// ut_txb_xgmii.v : transmit word sequencer, FCS and gap
// ============================================================================

module ut_txb_xgmii (
    clk,
    rst_n,
    soft_rst_i,
    kill_i,
    take_i,
    word_i,
    last_word_i,
    last_count_i,
    word_o,
    xg_txd_o,
    xg_txc_o,
    xg_tx_ready_i,
    start_o,
    abort_o,
    done_o,
    idle_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam WORD_IDX_W = $clog2(UT_TEMPLATE_BYTES / LANES);
  localparam COUNT_W = 3;

  input wire clk;
  input wire rst_n;
  input wire soft_rst_i;
  input wire kill_i;
  input wire take_i;
  input wire [BT_DATA_W-1:0] word_i;
  input wire [WORD_IDX_W-1:0] last_word_i;
  input wire [COUNT_W-1:0] last_count_i;
  output reg [WORD_IDX_W-1:0] word_o;
  output reg [BT_DATA_W-1:0] xg_txd_o;
  output reg [LANES-1:0] xg_txc_o;
  input wire xg_tx_ready_i;
  output wire start_o;
  output wire abort_o;
  output wire done_o;
  output wire idle_o;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam [COUNT_W-1:0] FULL_COUNT = 3'd4;
  localparam [1:0] GAP_WORDS = 2'd3;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;

  localparam [BT_DATA_W-1:0] WORD_IDLE = {4{XG_IDLE}};
  localparam [BT_DATA_W-1:0] WORD_START = {XG_PRE, XG_PRE, XG_PRE, XG_START};
  localparam [BT_DATA_W-1:0] WORD_PREAMBLE = {XG_SFD, XG_PRE, XG_PRE, XG_PRE};
  localparam [BT_DATA_W-1:0] WORD_TERM = {XG_IDLE, XG_IDLE, XG_IDLE, XG_TERM};
  localparam [BT_DATA_W-1:0] WORD_ERROR = {XG_IDLE, XG_IDLE, XG_TERM, XG_ERROR};
  localparam [LANES-1:0] CTRL_ALL = 4'b1111;
  localparam [LANES-1:0] CTRL_NONE = 4'b0000;
  localparam [LANES-1:0] CTRL_START = 4'b0001;

  integer lane;

  // ==========================================================================
  // Transmit sequencer
  // ==========================================================================
  // Every pipeline register below moves only when the PCS takes the word on
  // the pins, so a ready gap repeats the word and pauses the frame whole.
  wire txb_advance = xg_tx_ready_i;

  reg txb_pending_q;
  reg txb_in_frame_q;
  reg txb_abort_pending_q;
  reg txb_run_q;
  reg txb_valid_s1;
  reg txb_preamble_s1;
  reg txb_last_s1;
  reg [COUNT_W-1:0] txb_count_s1;
  reg [BT_DATA_W-1:0] txb_data_s1;
  reg [31:0] txb_crc_q;
  reg [31:0] txb_rest_q;
  reg [COUNT_W-1:0] txb_rest_count_q;
  reg txb_term_due_q;
  reg [1:0] txb_gap_q;

  // A frame stopped in its grant cycle or while it waits for the PCS leaves
  // no Start character, so it counts as aborted before the wire.
  wire txb_stop = soft_rst_i || kill_i || txb_abort_pending_q;
  wire txb_abort_req = txb_stop && (txb_in_frame_q || txb_pending_q || take_i);
  wire txb_abort_now = txb_advance && txb_abort_req;
  wire txb_gap_done = (txb_gap_q == 2'd0);
  wire txb_start_now = txb_advance && !txb_abort_req && (take_i || txb_pending_q) && txb_gap_done;
  wire txb_tail_now = txb_advance && !txb_abort_req && (txb_rest_count_q != 0);
  wire txb_data_now = txb_advance && !txb_abort_req && txb_valid_s1 && !txb_preamble_s1;
  wire txb_gap_now = txb_advance && !txb_abort_req && !txb_valid_s1 && !txb_tail_now &&
      !txb_start_now && (txb_gap_q != 0);

  // A frame ends when its Terminate is placed. After a tail word of four FCS
  // bytes the frame is still open for one more word, so a cut there still
  // ends it with an Error word.
  wire txb_tail_term = (txb_rest_count_q != FULL_COUNT);
  wire txb_term_now = txb_gap_now && txb_term_due_q;
  wire txb_end_now = (txb_tail_now && txb_tail_term) || txb_term_now;

  // CRC and FCS of the word leaving stage 1
  wire [31:0] txb_crc_next;
  wire [31:0] txb_fcs = ~txb_crc_next;

  ut_crc32 u_crc (
      .crc_i  (txb_crc_q),
      .data_i (txb_data_s1),
      .count_i(txb_count_s1),
      .crc_o  (txb_crc_next)
  );

  // last data word, FCS in the lanes after the data
  wire [5:0] txb_fcs_shift = {txb_count_s1, 3'd0};
  wire [BT_DATA_W-1:0] txb_keep_mask = ~({BT_DATA_W{1'b1}} << txb_fcs_shift);
  wire [BT_DATA_W-1:0] txb_last_data = (txb_data_s1 & txb_keep_mask) | (txb_fcs << txb_fcs_shift);

  // tail word, rest of the FCS then Terminate
  reg [BT_DATA_W-1:0] txb_tail_data;
  reg [LANES-1:0] txb_tail_ctrl;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane[COUNT_W-1:0] < txb_rest_count_q) begin
        txb_tail_data[8*lane+:8] = txb_rest_q[8*lane+:8];
        txb_tail_ctrl[lane]      = 1'b0;
      end else if (lane[COUNT_W-1:0] == txb_rest_count_q) begin
        txb_tail_data[8*lane+:8] = XG_TERM;
        txb_tail_ctrl[lane]      = 1'b1;
      end else begin
        txb_tail_data[8*lane+:8] = XG_IDLE;
        txb_tail_ctrl[lane]      = 1'b1;
      end
    end
  end

  wire [5:0] txb_rest_shift = {3'd4 - txb_count_s1, 3'd0};

  // pins
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xg_txd_o <= WORD_IDLE;
      xg_txc_o <= CTRL_ALL;
    end else if (txb_advance) begin
      if (txb_abort_req) begin
        xg_txd_o <= txb_in_frame_q ? WORD_ERROR : WORD_IDLE;
        xg_txc_o <= CTRL_ALL;
      end else if (txb_start_now) begin
        xg_txd_o <= WORD_START;
        xg_txc_o <= CTRL_START;
      end else if (txb_tail_now) begin
        xg_txd_o <= txb_tail_data;
        xg_txc_o <= txb_tail_ctrl;
      end else if (txb_valid_s1 && txb_preamble_s1) begin
        xg_txd_o <= WORD_PREAMBLE;
        xg_txc_o <= CTRL_NONE;
      end else if (txb_data_now) begin
        xg_txd_o <= txb_last_s1 ? txb_last_data : txb_data_s1;
        xg_txc_o <= CTRL_NONE;
      end else if (txb_term_now) begin
        xg_txd_o <= WORD_TERM;
        xg_txc_o <= CTRL_ALL;
      end else begin
        xg_txd_o <= WORD_IDLE;
        xg_txc_o <= CTRL_ALL;
      end
    end
  end

  // output stage state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txb_pending_q       <= 1'b0;
      txb_in_frame_q      <= 1'b0;
      txb_abort_pending_q <= 1'b0;
      txb_rest_count_q    <= {COUNT_W{1'b0}};
      txb_term_due_q      <= 1'b0;
      txb_gap_q           <= 2'd0;
    end else begin
      if (txb_start_now || txb_abort_now) begin
        txb_pending_q <= 1'b0;
      end else if (take_i) begin
        txb_pending_q <= 1'b1;
      end

      if (txb_abort_now) begin
        txb_abort_pending_q <= 1'b0;
      end else if (txb_abort_req) begin
        txb_abort_pending_q <= 1'b1;
      end

      if (txb_abort_now) begin
        txb_in_frame_q   <= 1'b0;
        txb_rest_count_q <= {COUNT_W{1'b0}};
        txb_term_due_q   <= 1'b0;
        txb_gap_q        <= GAP_WORDS;
      end else if (txb_start_now) begin
        txb_in_frame_q <= 1'b1;
      end else if (txb_tail_now) begin
        txb_in_frame_q   <= !txb_tail_term;
        txb_rest_count_q <= {COUNT_W{1'b0}};
        txb_term_due_q   <= !txb_tail_term;
        txb_gap_q        <= GAP_WORDS;
      end else if (txb_data_now && txb_last_s1) begin
        txb_rest_count_q <= txb_count_s1;
      end else if (txb_gap_now) begin
        txb_in_frame_q <= 1'b0;
        txb_term_due_q <= 1'b0;
        txb_gap_q      <= txb_gap_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (txb_start_now) begin
      txb_crc_q <= CRC_INIT;
    end else if (txb_data_now) begin
      txb_crc_q  <= txb_crc_next;
      txb_rest_q <= txb_fcs >> txb_rest_shift;
    end
  end

  // stage 1 control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txb_run_q       <= 1'b0;
      word_o          <= {WORD_IDX_W{1'b0}};
      txb_valid_s1    <= 1'b0;
      txb_preamble_s1 <= 1'b0;
      txb_last_s1     <= 1'b0;
      txb_count_s1    <= {COUNT_W{1'b0}};
    end else if (txb_advance) begin
      if (txb_abort_req) begin
        txb_run_q    <= 1'b0;
        txb_valid_s1 <= 1'b0;
      end else if (txb_start_now) begin
        txb_run_q       <= 1'b1;
        word_o          <= {WORD_IDX_W{1'b0}};
        txb_valid_s1    <= 1'b1;
        txb_preamble_s1 <= 1'b1;
        txb_last_s1     <= 1'b0;
        txb_count_s1    <= {COUNT_W{1'b0}};
      end else if (txb_run_q) begin
        txb_run_q       <= (word_o != last_word_i);
        word_o          <= word_o + 1'b1;
        txb_valid_s1    <= 1'b1;
        txb_preamble_s1 <= 1'b0;
        txb_last_s1     <= (word_o == last_word_i);
        txb_count_s1    <= (word_o == last_word_i) ? last_count_i : FULL_COUNT;
      end else begin
        txb_valid_s1 <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (txb_advance && txb_run_q) begin
      txb_data_s1 <= word_i;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  assign start_o = txb_start_now;
  assign abort_o = txb_abort_now;
  assign done_o = txb_end_now;
  // Idle is announced two cycles before the gap ends. A grant decided on it
  // is taken while the last gap word is on the pins, so its Start follows
  // the 12-byte gap at once and back-to-back frames keep the minimum spacing.
  assign idle_o = !(take_i || txb_pending_q) && !txb_in_frame_q && !txb_run_q && !txb_valid_s1 &&
      (txb_rest_count_q == 0) && (!txb_gap_q[1] || (txb_gap_now && txb_gap_q == 2'd2));

endmodule
