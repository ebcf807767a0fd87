// ============================================================================
// ut_arb_feed.v : feed stale state, dead lines, hole timer, events
// ============================================================================

module ut_arb_feed #(
    parameter FEED       = 0,
    parameter DEAD_SHIFT = 12
) (
    clk,
    rst_n,
    commit_i,
    seq_wr_i,
    seq_i,
    raise_valid_i,
    raise_seq_i,
    hole_open_i,
    dec_busy_i,
    hole_timeout_i,
    expired_o,
    cause_valid_i,
    cause_i,
    cause_first_i,
    cause_last_i,
    cause_idle_o,
    clear_valid_i,
    clear_i,
    stale_o,
    stale_gen_o,
    dead_o,
    gap_o,
    gap_first_o,
    gap_last_o,
    ev_valid_o,
    ev_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam LINES = 2;
  localparam CAUSE_DEPTH = 8;
  localparam CAUSE_W = 4;

  // queued cause: reason, range, new generation
  localparam CQ_CAUSE_LSB = 0;
  localparam CQ_FIRST_LSB = CQ_CAUSE_LSB + CAUSE_W;
  localparam CQ_LAST_LSB = CQ_FIRST_LSB + SEQ_W;
  localparam CQ_GEN_LSB = CQ_LAST_LSB + SEQ_W;
  localparam CQ_W = CQ_GEN_LSB + GEN_W;

  input wire clk;
  input wire rst_n;
  input wire [SEQ_W-1:0] commit_i;
  input wire seq_wr_i;
  input wire [SEQ_W-1:0] seq_i;
  input wire [LINES-1:0] raise_valid_i;
  input wire [LINES*SEQ_W-1:0] raise_seq_i;
  input wire hole_open_i;
  input wire dec_busy_i;
  input wire [31:0] hole_timeout_i;
  output wire expired_o;
  input wire cause_valid_i;
  input wire [CAUSE_W-1:0] cause_i;
  input wire [SEQ_W-1:0] cause_first_i;
  input wire [SEQ_W-1:0] cause_last_i;
  output wire cause_idle_o;
  input wire clear_valid_i;
  input wire [31:0] clear_i;
  output reg stale_o;
  output reg [GEN_W-1:0] stale_gen_o;
  output wire [LINES-1:0] dead_o;
  output reg gap_o;
  output reg [SEQ_W-1:0] gap_first_o;
  output reg [SEQ_W-1:0] gap_last_o;
  output reg ev_valid_o;
  output reg [EV_W-1:0] ev_o;

  // --------------------------------------------------------------------------
  // Line positions and dead lines
  // --------------------------------------------------------------------------
  reg [LINES*SEQ_W-1:0] fd_pos_q;
  reg [LINES-1:0] fd_dead_q;
  reg [LINES-1:0] fd_dead_ev_q;
  reg [LINES*SEQ_W-1:0] fd_dead_seq_q;
  wire [LINES-1:0] ev_dead_take;

  genvar line;
  generate
    for (line = 0; line < LINES; line = line + 1) begin : g_line
      wire [SEQ_W-1:0] fd_pos = fd_pos_q[line*SEQ_W+:SEQ_W];
      wire [SEQ_W-1:0] fd_rise = raise_seq_i[line*SEQ_W+:SEQ_W] - fd_pos;
      wire [SEQ_W-1:0] fd_lag = commit_i - fd_pos;
      wire fd_revive = clear_valid_i && clear_i[FC_DEAD_LSB+line] && fd_dead_q[line];
      wire fd_raise = raise_valid_i[line] && !fd_dead_q[line] && !fd_rise[SEQ_W-1] &&
          (fd_rise != {SEQ_W{1'b0}});
      wire fd_behind = !fd_lag[SEQ_W-1] &&
          (fd_lag[SEQ_W-2:DEAD_SHIFT] != {(SEQ_W - 1 - DEAD_SHIFT) {1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fd_pos_q[line*SEQ_W+:SEQ_W]      <= {SEQ_W{1'b0}};
          fd_dead_q[line]                  <= 1'b0;
          fd_dead_ev_q[line]               <= 1'b0;
          fd_dead_seq_q[line*SEQ_W+:SEQ_W] <= {SEQ_W{1'b0}};
        end else begin
          if (fd_revive) begin
            fd_dead_q[line] <= 1'b0;
            fd_pos_q[line*SEQ_W+:SEQ_W] <= commit_i;
          end else if (seq_wr_i && !fd_dead_q[line]) begin
            fd_pos_q[line*SEQ_W+:SEQ_W] <= seq_i;
          end else if (!fd_dead_q[line] && fd_behind) begin
            fd_dead_q[line] <= 1'b1;
            fd_dead_ev_q[line] <= 1'b1;
            fd_dead_seq_q[line*SEQ_W+:SEQ_W] <= commit_i;
          end else if (fd_raise) begin
            fd_pos_q[line*SEQ_W+:SEQ_W] <= raise_seq_i[line*SEQ_W+:SEQ_W];
          end
          if (ev_dead_take[line]) begin
            fd_dead_ev_q[line] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  assign dead_o = fd_dead_q;

  // --------------------------------------------------------------------------
  // Hole timer
  // --------------------------------------------------------------------------
  // The count holds while a decoded packet waits for its verdict, so that a
  // rollback, which leaves committed H alone, does not restart it.
  reg [SEQ_W-1:0] ht_commit_q;
  reg [31:0] ht_count_q;

  wire ht_moved = (commit_i != ht_commit_q) || seq_wr_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ht_commit_q <= {SEQ_W{1'b0}};
      ht_count_q  <= 32'd0;
    end else begin
      ht_commit_q <= commit_i;
      if (ht_moved) begin
        ht_count_q <= 32'd0;
      end else if (!dec_busy_i) begin
        if (!hole_open_i) begin
          ht_count_q <= 32'd0;
        end else if (ht_count_q != 32'hFFFF_FFFF) begin
          ht_count_q <= ht_count_q + 32'd1;
        end
      end
    end
  end

  assign expired_o = (hole_timeout_i != 32'd0) && (ht_count_q >= hole_timeout_i);

  // --------------------------------------------------------------------------
  // Stale state and reported ranges
  // --------------------------------------------------------------------------
  wire st_clear = clear_valid_i && clear_i[FC_STALE] && (clear_i[FC_GEN_LSB+:GEN_W] == stale_gen_o);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_o     <= 1'b0;
      stale_gen_o <= {GEN_W{1'b0}};
      gap_o       <= 1'b0;
      gap_first_o <= {SEQ_W{1'b0}};
      gap_last_o  <= {SEQ_W{1'b0}};
    end else begin
      gap_o <= cause_valid_i;
      if (cause_valid_i) begin
        stale_o     <= 1'b1;
        stale_gen_o <= stale_gen_o + 1'b1;
        gap_first_o <= cause_first_i;
        gap_last_o  <= cause_last_i;
      end else if (st_clear) begin
        stale_o <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Event records
  // --------------------------------------------------------------------------
  // At most one cause a cycle, and each writes a gap record and then a
  // stale record. Gaps wait for an empty queue, so only verdicts of decoded
  // packets, one per packet, can pile up behind a gap.
  wire [CQ_W-1:0] cq_head;
  wire cq_valid;
  reg cq_stale_q;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire cq_ready;
  wire [$clog2(CAUSE_DEPTH):0] cq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [CQ_W-1:0] cq_data;
  assign cq_data[CQ_CAUSE_LSB+:CAUSE_W] = cause_i;
  assign cq_data[CQ_FIRST_LSB+:SEQ_W] = cause_first_i;
  assign cq_data[CQ_LAST_LSB+:SEQ_W] = cause_last_i;
  assign cq_data[CQ_GEN_LSB+:GEN_W] = stale_gen_o + 1'b1;

  wire cq_pop = cq_valid && cq_stale_q;

  ut_fifo #(
      .WIDTH(CQ_W),
      .DEPTH(CAUSE_DEPTH)
  ) u_cause_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(cause_valid_i),
      .wr_ready_o(cq_ready),
      .wr_data_i (cq_data),
      .rd_valid_o(cq_valid),
      .rd_ready_i(cq_pop),
      .rd_data_o (cq_head),
      .level_o   (cq_level)
  );

  assign cause_idle_o = !cq_valid;

  assign ev_dead_take[0] = !cq_valid && fd_dead_ev_q[0];
  assign ev_dead_take[1] = !cq_valid && !fd_dead_ev_q[0] && fd_dead_ev_q[1];
  wire ev_dead_line = !ev_dead_take[0];

  reg [EV_W-1:0] ev_rec;
  always @(*) begin
    ev_rec = {EV_W{1'b0}};
    ev_rec[EV_AUX_LSB+32] = FEED[0];
    if (cq_valid) begin
      ev_rec[EV_TYPE_LSB+:4]   = cq_stale_q ? EV_STALE : EV_GAP;
      ev_rec[EV_REASON_LSB+:4] = cq_head[CQ_CAUSE_LSB+:CAUSE_W];
      if (cq_stale_q) begin
        ev_rec[EV_COUNT_LSB+:GEN_W] = cq_head[CQ_GEN_LSB+:GEN_W];
      end else begin
        ev_rec[EV_SEQ_LSB+:SEQ_W] = cq_head[CQ_FIRST_LSB+:SEQ_W];
        ev_rec[EV_AUX_LSB+:SEQ_W] = cq_head[CQ_LAST_LSB+:SEQ_W];
      end
    end else begin
      ev_rec[EV_TYPE_LSB+:4] = EV_DEAD;
      ev_rec[EV_REASON_LSB+:4] = GC_BEHIND;
      ev_rec[EV_SEQ_LSB+:SEQ_W] = fd_dead_seq_q[ev_dead_line*SEQ_W+:SEQ_W];
      ev_rec[EV_AUX_LSB+33] = ev_dead_line;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_stale_q <= 1'b0;
      ev_valid_o <= 1'b0;
      ev_o       <= {EV_W{1'b0}};
    end else begin
      if (cq_valid) begin
        cq_stale_q <= !cq_pop;
      end
      ev_valid_o <= cq_valid || (ev_dead_take != {LINES{1'b0}});
      if (cq_valid || (ev_dead_take != {LINES{1'b0}})) begin
        ev_o <= ev_rec;
      end
    end
  end

endmodule
