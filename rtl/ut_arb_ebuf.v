// ============================================================================
// ut_arb_ebuf.v : per-line elastic buffer, two beats a word
// ============================================================================

module ut_arb_ebuf #(
    parameter BEAT_W = 62,
    parameter DEPTH  = 1024,
    parameter ADDR_W = 10
) (
    clk,
    rst_n,
    wr_valid_i,
    wr_beat_i,
    wr_word_o,
    wr_slot_o,
    free_word_i,
    used_o,
    seek_i,
    seek_word_i,
    rd_word_o,
    rd_valid_o,
    rd_beat_o,
    rd_ready_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam PTR_W = ADDR_W + 1;
  localparam SLOT_W = BEAT_W + 1;
  localparam WORD_W = 2 * SLOT_W;

  input wire clk;
  input wire rst_n;
  input wire wr_valid_i;
  input wire [BEAT_W-1:0] wr_beat_i;
  output wire [PTR_W-1:0] wr_word_o;
  output wire wr_slot_o;
  input wire [PTR_W-1:0] free_word_i;
  output wire [PTR_W-1:0] used_o;
  input wire seek_i;
  input wire [PTR_W-1:0] seek_word_i;
  output wire [PTR_W-1:0] rd_word_o;
  output wire rd_valid_o;
  output wire [BEAT_W-1:0] rd_beat_o;
  input wire rd_ready_i;

  // --------------------------------------------------------------------------
  // Word assembly
  // --------------------------------------------------------------------------
  // A word holds a valid bit and a beat per slot. A packet that ends in
  // slot 0 pads slot 1, so every packet starts on a word boundary. The pad is
  // never read because the reader seeks to the next packet after an EOF.
  reg eb_asm_valid_q;
  reg [BEAT_W-1:0] eb_asm_beat_q;
  reg [PTR_W-1:0] eb_wr_word_q;
  reg eb_pend_valid_q;
  reg [WORD_W-1:0] eb_pend_data_q;
  reg [ADDR_W-1:0] eb_pend_addr_q;

  wire eb_complete = wr_valid_i && (eb_asm_valid_q || wr_beat_i[BT_EOF]);
  wire [WORD_W-1:0] eb_complete_data = eb_asm_valid_q ?
      {1'b1, wr_beat_i, 1'b1, eb_asm_beat_q} : {1'b0, {BEAT_W{1'b0}}, 1'b1, wr_beat_i};

  // A waiting word takes the RAM in the next cycle. Words complete at most
  // once in two cycles while a packet streams, so reads fit in between.
  wire eb_write = eb_pend_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eb_asm_valid_q  <= 1'b0;
      eb_wr_word_q    <= {PTR_W{1'b0}};
      eb_pend_valid_q <= 1'b0;
    end else begin
      if (wr_valid_i) begin
        eb_asm_valid_q <= !eb_complete;
      end
      if (eb_complete) begin
        eb_wr_word_q    <= eb_wr_word_q + 1'b1;
        eb_pend_valid_q <= 1'b1;
      end else if (eb_write) begin
        eb_pend_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_valid_i && !eb_complete) begin
      eb_asm_beat_q <= wr_beat_i;
    end
    if (eb_complete) begin
      eb_pend_data_q <= eb_complete_data;
      eb_pend_addr_q <= eb_wr_word_q[ADDR_W-1:0];
    end
  end

  assign wr_word_o = eb_wr_word_q;
  assign wr_slot_o = eb_asm_valid_q;
  assign used_o = eb_wr_word_q - free_word_i + {{(PTR_W - 1) {1'b0}}, eb_asm_valid_q};

  wire [PTR_W-1:0] eb_commit = eb_pend_valid_q ? eb_wr_word_q - 1'b1 : eb_wr_word_q;

  // --------------------------------------------------------------------------
  // Read position and prefetch
  // --------------------------------------------------------------------------
  reg [PTR_W-1:0] eb_rp_word_q;
  reg eb_rp_slot_q;
  reg eb_w0_valid_q;
  reg eb_w1_valid_q;
  reg [WORD_W-1:0] eb_w0_q;
  reg [WORD_W-1:0] eb_w1_q;
  reg eb_ret_q;
  reg [PTR_W-1:0] eb_ret_word_q;
  wire [WORD_W-1:0] eb_rdata;

  wire [SLOT_W-1:0] eb_slot0 = eb_w0_q[SLOT_W-1:0];
  wire [SLOT_W-1:0] eb_slot1 = eb_w0_q[WORD_W-1:SLOT_W];
  wire [SLOT_W-1:0] eb_cur_slot = eb_rp_slot_q ? eb_slot1 : eb_slot0;

  assign rd_valid_o = eb_w0_valid_q && eb_cur_slot[SLOT_W-1];
  assign rd_beat_o  = eb_cur_slot[BEAT_W-1:0];
  assign rd_word_o  = eb_rp_word_q;

  wire eb_take = rd_valid_o && rd_ready_i;
  wire eb_next_word = eb_take && eb_rp_slot_q;

  // state after this cycle's take or seek
  reg [PTR_W-1:0] eb_rp_word_d;
  reg eb_rp_slot_d;
  reg eb_w0_valid_d;
  reg eb_w1_valid_d;
  reg [WORD_W-1:0] eb_w0_d;
  reg [WORD_W-1:0] eb_w1_d;
  always @(*) begin
    eb_rp_word_d  = eb_rp_word_q;
    eb_rp_slot_d  = eb_rp_slot_q;
    eb_w0_valid_d = eb_w0_valid_q;
    eb_w1_valid_d = eb_w1_valid_q;
    eb_w0_d       = eb_w0_q;
    eb_w1_d       = eb_w1_q;
    if (seek_i) begin
      eb_rp_word_d  = seek_word_i;
      eb_rp_slot_d  = 1'b0;
      eb_w0_valid_d = 1'b0;
      eb_w1_valid_d = 1'b0;
    end else begin
      if (eb_next_word) begin
        eb_rp_word_d  = eb_rp_word_q + 1'b1;
        eb_rp_slot_d  = 1'b0;
        eb_w0_valid_d = eb_w1_valid_q;
        eb_w0_d       = eb_w1_q;
        eb_w1_valid_d = 1'b0;
      end else if (eb_take) begin
        eb_rp_slot_d = 1'b1;
      end
      if (eb_ret_q && eb_ret_word_q == eb_rp_word_d) begin
        eb_w0_valid_d = 1'b1;
        eb_w0_d       = eb_rdata;
      end else if (eb_ret_q && eb_ret_word_q == eb_rp_word_d + 1'b1) begin
        eb_w1_valid_d = 1'b1;
        eb_w1_d       = eb_rdata;
      end
    end
  end

  // fetch the first missing word that is already in the RAM
  wire [PTR_W-1:0] eb_fetch_word = eb_w0_valid_d ? eb_rp_word_d + 1'b1 : eb_rp_word_d;
  wire [PTR_W-1:0] eb_fetch_gap = eb_commit - eb_fetch_word;
  wire eb_fetch = !eb_write && !(eb_w0_valid_d && eb_w1_valid_d) &&
      (eb_fetch_gap != {PTR_W{1'b0}}) && !eb_fetch_gap[PTR_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eb_rp_word_q  <= {PTR_W{1'b0}};
      eb_rp_slot_q  <= 1'b0;
      eb_w0_valid_q <= 1'b0;
      eb_w1_valid_q <= 1'b0;
      eb_ret_q      <= 1'b0;
      eb_ret_word_q <= {PTR_W{1'b0}};
    end else begin
      eb_rp_word_q  <= eb_rp_word_d;
      eb_rp_slot_q  <= eb_rp_slot_d;
      eb_w0_valid_q <= eb_w0_valid_d;
      eb_w1_valid_q <= eb_w1_valid_d;
      eb_ret_q      <= eb_fetch;
      eb_ret_word_q <= eb_fetch_word;
    end
  end

  always @(posedge clk) begin
    eb_w0_q <= eb_w0_d;
    eb_w1_q <= eb_w1_d;
  end

  // --------------------------------------------------------------------------
  // Buffer RAM
  // --------------------------------------------------------------------------
  ut_ram_1p #(
      .WIDTH (WORD_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .en_i   (eb_write || eb_fetch),
      .we_i   (eb_write),
      .addr_i (eb_write ? eb_pend_addr_q : eb_fetch_word[ADDR_W-1:0]),
      .wdata_i(eb_pend_data_q),
      .rdata_o(eb_rdata)
  );

endmodule
