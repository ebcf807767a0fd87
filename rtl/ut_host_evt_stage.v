// ============================================================================
// ut_host_evt_stage.v : per-strategy event staging and reject coalescing
// ============================================================================

module ut_host_evt_stage (
    clk,
    rst_n,
    risk_rj_valid_i,
    risk_rj_i,
    sched_rj_valid_i,
    sched_rj_i,
    stx_valid_i,
    stx_i,
    lf_valid_i,
    lf_i,
    feed_ev_valid_i,
    feed_ev_i,
    ring_ok_i,
    error_drop_i,
    take_i,
    take_strat_i,
    cand_valid_o,
    take_ok_o,
    rec_o,
    drop_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // Declared after the includes, so that the counts default to the build's.
  parameter STRAT_COUNT = UT_STRATS;
  parameter FEED_COUNT = UT_FEEDS;
  parameter FEED_PORT_COUNT = UT_FEED_PORTS;
  parameter ORDER_PORT_COUNT = UT_ORDER_PORTS;
  // A reduced reason count keeps the highest reasons, which are the ones
  // that more than one reject lane carries.
  parameter REASON_COUNT = 10;

  localparam S = STRAT_COUNT;
  localparam F = FEED_COUNT;
  localparam OP = ORDER_PORT_COUNT;
  localparam FP = FEED_PORT_COUNT;
  localparam P = FP + OP;
  localparam REASONS = REASON_COUNT;
  localparam [3:0] FIRST_REASON = RJ_FRAME_BAD + 4'd1 - REASONS[3:0];
  localparam RJL = F;
  localparam NRJ = RJL + 1;
  localparam FEED_KINDS = 3;
  localparam FEED_SLOTS = F * FEED_KINDS;
  localparam SRC_LF = FEED_SLOTS;
  localparam SRC_SENT = SRC_LF + OP;
  localparam SRC_ABORT = SRC_SENT + OP;
  localparam SRC_REASON = SRC_ABORT + OP;
  localparam SOURCES = SRC_REASON + REASONS;
  localparam SRC_W = $clog2(SOURCES);
  localparam SRC_PAD = 1 << SRC_W;
  localparam STRAT_IDX_W = $clog2(S);
  localparam DROP_W = 5;

  // late-fail, sent and aborted slots of one strategy, in source order
  localparam ORDER_SLOTS = 3 * OP;
  localparam ORDER_IDX_W = $clog2(ORDER_SLOTS);
  localparam ORDER_PAD = 1 << ORDER_IDX_W;

  // gap, stale and dead slot
  localparam FS_TYPE_LSB = 0;
  localparam FS_REASON_LSB = 4;
  localparam FS_COUNT_LSB = 8;
  localparam FS_FIRST_LSB = 24;
  localparam FS_LAST_LSB = 56;
  localparam FS_LINE = 88;
  localparam FS_W = 89;

  // Sent and aborted slot. A late-fail slot keeps only the low LS_W bits,
  // which hold every field of its record.
  localparam XS_MSEQ_LSB = 0;
  localparam XS_SOF_LSB = 32;
  localparam XS_TXC_LSB = 48;
  localparam XS_TCPSEQ_LSB = 64;
  localparam LS_W = 96;
  localparam XS_CLORD_LSB = 96;
  localparam XS_SESSION_LSB = 128;
  localparam XS_PRICE_LSB = 132;
  localparam XS_QTY_LSB = 164;
  localparam XS_FEED = 196;
  localparam XS_STARTED = 197;
  localparam XS_W = 198;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire [S*RJL-1:0] risk_rj_valid_i;
  input wire [S*RJL*RJ_W-1:0] risk_rj_i;
  input wire [S-1:0] sched_rj_valid_i;
  input wire [S*RJ_W-1:0] sched_rj_i;
  // Feed ports carry no session frames, so only order-port bits are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [P-1:0] stx_valid_i;
  input wire [P*STX_W-1:0] stx_i;
  input wire [P-1:0] lf_valid_i;
  input wire [P*EV_W-1:0] lf_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [F-1:0] feed_ev_valid_i;
  input wire [F*EV_W-1:0] feed_ev_i;
  input wire [S-1:0] ring_ok_i;
  input wire [S-1:0] error_drop_i;
  input wire take_i;
  input wire [STRAT_IDX_W-1:0] take_strat_i;
  output reg [S-1:0] cand_valid_o;
  output wire take_ok_o;
  output reg [RC_W-1:0] rec_o;
  output reg [S*DROP_W-1:0] drop_o;

  integer i;
  integer j;
  genvar s;
  genvar r;
  genvar k;
  genvar level;

  // ==========================================================================
  // Slot packing
  // ==========================================================================
  // A slot keeps only the fields that its record carries.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [FS_W-1:0] feed_slot;
    input [EV_W-1:0] ev;
    begin
      feed_slot = {
        ev[EV_FD_LINE],
        ev[EV_AUX_LSB+:32],
        ev[EV_SEQ_LSB+:32],
        ev[EV_COUNT_LSB+:16],
        ev[EV_REASON_LSB+:4],
        ev[EV_TYPE_LSB+:4]
      };
    end
  endfunction

  function automatic [LS_W-1:0] late_slot;
    input [EV_W-1:0] ev;
    begin
      late_slot = {
        ev[EV_LF_TCPSEQ_LSB+:32], ev[EV_TXC_LSB+:16], ev[EV_SOF_LSB+:16], ev[EV_SEQ_LSB+:32]
      };
    end
  endfunction

  function automatic [XS_W-1:0] order_slot;
    input [STX_W-1:0] stx;
    begin
      order_slot = {
        stx[STX_STARTED],
        stx[STX_FEED] && (F > 1),
        stx[STX_QTY_LSB+:32],
        stx[STX_PRICE_LSB+:32],
        stx[STX_SESSION_LSB+:4],
        stx[STX_CLORD_LSB+:32],
        stx[STX_SEQ_LSB+:32],
        stx[STX_TXC_LSB+:16],
        stx[STX_SOF_LSB+:16],
        stx[STX_MSEQ_LSB+:32]
      };
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Candidate selection
  // ==========================================================================
  reg  [  S*SRC_W-1:0] stg_src_q;
  wire [S*SOURCES-1:0] stg_live;
  wire [        S-1:0] stg_still;
  wire [        S-1:0] stg_act;
  wire [        S-1:0] stg_local_drop;
  reg  [    SRC_W-1:0] stg_take_src;
  wire [         31:0] stg_take_index = {{(32 - SRC_W) {1'b0}}, stg_take_src};

  // A candidate is one cycle old, so it is checked against the live sources
  // before it is taken or dropped.
  generate
    for (s = 0; s < S; s = s + 1) begin : g_act
      wire [SRC_W-1:0] src = stg_src_q[s*SRC_W+:SRC_W];
      assign stg_still[s] = stg_live[s*SOURCES+src];
      assign stg_local_drop[s] = cand_valid_o[s] && !ring_ok_i[s] && stg_still[s];
      assign stg_act[s] = stg_local_drop[s] || (take_i && take_strat_i == s && stg_still[s]);
    end
  endgenerate

  always @* begin
    stg_take_src = stg_src_q[take_strat_i*SRC_W+:SRC_W];
  end

  assign take_ok_o = take_i && stg_still[take_strat_i];

  // Lowest live source of each strategy, found by a tree of pairs so that
  // the depth grows with the log of the source count.
  wire [S*SRC_W-1:0] stg_src_d;
  wire [      S-1:0] stg_any_d;

  generate
    for (s = 0; s < S; s = s + 1) begin : g_lowest
      for (level = 0; level <= SRC_W; level = level + 1) begin : g_level
        wire [(SRC_PAD>>level)-1:0] any;
        wire [(SRC_PAD>>level)*SRC_W-1:0] index;

        for (k = 0; k < (SRC_PAD >> level); k = k + 1) begin : g_node
          if (level == 0) begin : g_leaf
            if (k < SOURCES) begin : g_source
              assign any[k] = stg_live[s*SOURCES+k];
            end else begin : g_pad
              assign any[k] = 1'b0;
            end
            assign index[k*SRC_W+:SRC_W] = k[SRC_W-1:0];
          end else begin : g_pair
            wire low = g_level[level-1].any[2*k];
            assign any[k] = low || g_level[level-1].any[2*k+1];
            assign index[k*SRC_W+:SRC_W] = low ?
                g_level[level-1].index[2*k*SRC_W+:SRC_W] :
                g_level[level-1].index[(2*k+1)*SRC_W+:SRC_W];
          end
        end
      end

      assign stg_any_d[s] = g_level[SRC_W].any[0];
      assign stg_src_d[s*SRC_W+:SRC_W] = g_level[SRC_W].index;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_src_q    <= {(S * SRC_W) {1'b0}};
      cand_valid_o <= {S{1'b0}};
    end else begin
      stg_src_q    <= stg_src_d;
      cand_valid_o <= stg_any_d & ~stg_act;
    end
  end

  // clear strobes, one per strategy and source
  wire [S*SOURCES-1:0] stg_clear;

  generate
    for (s = 0; s < S; s = s + 1) begin : g_clear
      for (k = 0; k < SOURCES; k = k + 1) begin : g_src
        assign stg_clear[s*SOURCES+k] = stg_act[s] && (stg_src_q[s*SRC_W+:SRC_W] == k);
      end
    end
  endgenerate

  // ==========================================================================
  // Feed event slots
  // ==========================================================================
  reg [FEED_SLOTS*FS_W-1:0] stg_feed_q;
  reg [FEED_SLOTS*S-1:0] stg_feed_pend_q;
  reg [FEED_SLOTS*S-1:0] stg_feed_drop;

  // gap, stale and dead slot of an event type, or none
  function automatic [1:0] feed_kind;
    input [3:0] ev_type;
    begin
      case (ev_type)
        EV_GAP:   feed_kind = 2'd0;
        EV_STALE: feed_kind = 2'd1;
        EV_DEAD:  feed_kind = 2'd2;
        default:  feed_kind = 2'd3;
      endcase
    end
  endfunction

  generate
    for (k = 0; k < FEED_SLOTS; k = k + 1) begin : g_feed
      localparam integer FEED = k / FEED_KINDS;
      localparam integer KIND = k % FEED_KINDS;

      wire arrive = feed_ev_valid_i[FEED] && (feed_kind(
          feed_ev_i[FEED*EV_W+EV_TYPE_LSB+:4]
      ) == KIND[1:0]);
      reg [S-1:0] clear;

      always @* begin
        for (i = 0; i < S; i = i + 1) begin
          clear[i] = stg_clear[i*SOURCES+k];
        end
      end

      always @* begin
        stg_feed_drop[k*S+:S] = arrive ? (stg_feed_pend_q[k*S+:S] & ~clear) : {S{1'b0}};
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stg_feed_q[k*FS_W+:FS_W] <= {FS_W{1'b0}};
          stg_feed_pend_q[k*S+:S]  <= {S{1'b0}};
        end else if (arrive) begin
          stg_feed_q[k*FS_W+:FS_W] <= feed_slot(feed_ev_i[FEED*EV_W+:EV_W]);
          stg_feed_pend_q[k*S+:S]  <= {S{1'b1}};
        end else begin
          stg_feed_pend_q[k*S+:S] <= stg_feed_pend_q[k*S+:S] & ~clear;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Order slots: late-fail, sent and aborted, per strategy and order port
  // ==========================================================================
  // A record waits in the slot of its own kind, strategy and port, so only a
  // newer record of that slot replaces it. Of a port's sent and aborted
  // records, the older one is offered first.
  reg  [S*OP*LS_W-1:0] stg_lf_q;
  reg  [S*OP*XS_W-1:0] stg_sent_q;
  reg  [S*OP*XS_W-1:0] stg_abort_q;
  reg  [     S*OP-1:0] stg_lf_valid_q;
  reg  [     S*OP-1:0] stg_sent_valid_q;
  reg  [     S*OP-1:0] stg_abort_valid_q;
  reg  [     S*OP-1:0] stg_abort_first_q;
  wire [     OP*S-1:0] stg_lf_drop;
  wire [     OP*S-1:0] stg_stx_drop;

  generate
    for (k = 0; k < OP; k = k + 1) begin : g_port
      wire lf_arrive = lf_valid_i[FP+k];
      wire [STRAT_W-1:0] lf_strat = lf_i[(FP+k)*EV_W+EV_STRAT_LSB+:STRAT_W];
      wire stx_arrive = stx_valid_i[FP+k] && (stx_i[(FP+k)*STX_W+STX_KIND_LSB+:2] == KIND_ORDER);
      wire [STRAT_W-1:0] stx_strat = stx_i[(FP+k)*STX_W+STX_STRAT_LSB+:STRAT_W];
      wire stx_abort = stx_i[(FP+k)*STX_W+STX_ABORT];
      wire [LS_W-1:0] lf_slot = late_slot(lf_i[(FP+k)*EV_W+:EV_W]);
      wire [XS_W-1:0] stx_slot = order_slot(stx_i[(FP+k)*STX_W+:STX_W]);

      for (s = 0; s < S; s = s + 1) begin : g_strat
        localparam integer SLOT = s * OP + k;

        wire lf_in = lf_arrive && (lf_strat == s);
        wire stx_in = stx_arrive && (stx_strat == s);
        wire sent_in = stx_in && !stx_abort;
        wire abort_in = stx_in && stx_abort;
        wire lf_clear = stg_clear[s*SOURCES+SRC_LF+k];
        wire sent_clear = stg_clear[s*SOURCES+SRC_SENT+k];
        wire abort_clear = stg_clear[s*SOURCES+SRC_ABORT+k];
        wire lf_valid = stg_lf_valid_q[SLOT];
        wire sent_valid = stg_sent_valid_q[SLOT];
        wire abort_valid = stg_abort_valid_q[SLOT];

        // a record still waiting in the slot is replaced
        assign stg_lf_drop[k*S+s] = lf_in && lf_valid && !lf_clear;
        assign stg_stx_drop[k*S+s] = (sent_in && sent_valid && !sent_clear) ||
            (abort_in && abort_valid && !abort_clear);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            stg_lf_valid_q[SLOT]    <= 1'b0;
            stg_sent_valid_q[SLOT]  <= 1'b0;
            stg_abort_valid_q[SLOT] <= 1'b0;
            stg_abort_first_q[SLOT] <= 1'b0;
          end else begin
            stg_lf_valid_q[SLOT]    <= lf_in || (lf_valid && !lf_clear);
            stg_sent_valid_q[SLOT]  <= sent_in || (sent_valid && !sent_clear);
            stg_abort_valid_q[SLOT] <= abort_in || (abort_valid && !abort_clear);
            if (stx_in) begin
              stg_abort_first_q[SLOT] <= !stx_abort;
            end
          end
        end

        always @(posedge clk) begin
          if (lf_in) begin
            stg_lf_q[SLOT*LS_W+:LS_W] <= lf_slot;
          end
          if (sent_in) begin
            stg_sent_q[SLOT*XS_W+:XS_W] <= stx_slot;
          end
          if (abort_in) begin
            stg_abort_q[SLOT*XS_W+:XS_W] <= stx_slot;
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Reject coalescing, one slot per strategy and reason
  // ==========================================================================
  localparam CO_COUNT_LSB = 0;
  localparam CO_FIRST_LSB = 16;
  localparam CO_LAST_LSB = 48;
  localparam CO_SOF_LSB = 80;
  localparam CO_PRICE_LSB = 96;
  localparam CO_QTY_LSB = 128;
  localparam CO_W = 160;

  wire [S*REASONS*CO_W-1:0] stg_co_q;
  wire [S*REASONS-1:0] stg_co_valid_q;
  reg [S*NRJ-1:0] stg_co_drop;

  // lanes wired to the slot of a reason
  function automatic [NRJ-1:0] reason_lanes;
    input [3:0] reason;
    integer lane;
    begin
      for (lane = 0; lane < NRJ; lane = lane + 1) begin
        if (lane == RJL) begin
          reason_lanes[lane] = RJ_SCHED_REASONS[reason];
        end else if (lane == 0) begin
          reason_lanes[lane] = RJ_RISK_REASONS[reason];
        end else begin
          reason_lanes[lane] = RJ_EARLY_REASONS[reason];
        end
      end
    end
  endfunction

  function automatic integer lowest_lane;
    input [NRJ-1:0] from;
    integer lane;
    begin
      lowest_lane = 0;
      for (lane = NRJ - 1; lane >= 0; lane = lane - 1) begin
        if (from[lane]) begin
          lowest_lane = lane;
        end
      end
    end
  endfunction

  generate
    for (s = 0; s < S; s = s + 1) begin : g_co_strat
      // Reject lanes in order: the main risk lane, the early risk lane of the
      // spread build, then the scheduler. The strategy field repeats the
      // vector position and is not read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [NRJ*RJ_W-1:0] lanes = {sched_rj_i[s*RJ_W+:RJ_W], risk_rj_i[s*RJL*RJ_W+:RJL*RJ_W]};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [NRJ-1:0] lane_valid = {sched_rj_valid_i[s], risk_rj_valid_i[s*RJL+:RJL]};
      wire [REASONS*NRJ-1:0] dropped;

      for (r = 0; r < REASONS; r = r + 1) begin : g_reason
        localparam integer SLOT = s * REASONS + r;
        localparam [3:0] REASON = FIRST_REASON + r;
        localparam [NRJ-1:0] FROM = reason_lanes(REASON);
        localparam integer LOW = lowest_lane(FROM);

        reg valid_q;
        reg [15:0] count_q;
        reg [31:0] first_q;
        reg [31:0] last_q;
        reg [15:0] sof_q;
        reg [31:0] price_q;
        reg [31:0] qty_q;

        reg [NRJ-1:0] hit;
        reg [NRJ-1:0] taken;
        reg [1:0] room;
        reg [1:0] adds;
        reg [31:0] first_seq;
        reg [15:0] first_sof;
        reg [31:0] first_price;
        reg [31:0] first_qty;
        reg [31:0] last_seq;
        integer lane;

        wire keep = valid_q && !stg_clear[s*SOURCES+SRC_REASON+r];

        // The count stops at 65,535. Only a room of up to NRJ matters, so the
        // top three counts are decoded and the rest read as 3.
        always @* begin
          if (!keep || count_q < 16'hFFFD) begin
            room = 2'd3;
          end else begin
            room = ~count_q[1:0];
          end
        end

        // Rejects are taken in lane order while there is room, and the first
        // one taken opens the record. The fields start from the slot's lowest
        // lane, so a slot with one lane selects nothing.
        always @* begin
          adds        = 2'd0;
          taken       = {NRJ{1'b0}};
          first_seq   = lanes[LOW*RJ_W+RJ_SEQ_LSB+:32];
          first_sof   = lanes[LOW*RJ_W+RJ_SOF_LSB+:16];
          first_price = lanes[LOW*RJ_W+RJ_PRICE_LSB+:32];
          first_qty   = lanes[LOW*RJ_W+RJ_QTY_LSB+:32];
          last_seq    = lanes[LOW*RJ_W+RJ_SEQ_LSB+:32];
          for (lane = 0; lane < NRJ; lane = lane + 1) begin
            hit[lane] = FROM[lane] && lane_valid[lane] &&
                (lanes[lane*RJ_W+RJ_REASON_LSB+:4] == REASON);
            if (hit[lane] && (adds < room)) begin
              taken[lane] = 1'b1;
              if (adds == 2'd0) begin
                first_seq   = lanes[lane*RJ_W+RJ_SEQ_LSB+:32];
                first_sof   = lanes[lane*RJ_W+RJ_SOF_LSB+:16];
                first_price = lanes[lane*RJ_W+RJ_PRICE_LSB+:32];
                first_qty   = lanes[lane*RJ_W+RJ_QTY_LSB+:32];
              end
              last_seq = lanes[lane*RJ_W+RJ_SEQ_LSB+:32];
              adds     = adds + 2'd1;
            end
          end
        end

        assign dropped[r*NRJ+:NRJ] = hit & ~taken;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            valid_q <= 1'b0;
            count_q <= 16'd0;
          end else begin
            valid_q <= keep || (adds != 2'd0);
            count_q <= (keep ? count_q : 16'd0) + {14'd0, adds};
          end
        end

        always @(posedge clk) begin
          if (!keep && (adds != 2'd0)) begin
            first_q <= first_seq;
            sof_q   <= first_sof;
            price_q <= first_price;
            qty_q   <= first_qty;
          end
          if (adds != 2'd0) begin
            last_q <= last_seq;
          end
        end

        assign stg_co_valid_q[SLOT] = valid_q;
        assign stg_co_q[SLOT*CO_W+:CO_W] = {qty_q, price_q, sof_q, last_q, first_q, count_q};
      end

      // a lane carries one reason in a cycle, so one slot at most drops it
      always @* begin
        stg_co_drop[s*NRJ+:NRJ] = {NRJ{1'b0}};
        for (i = 0; i < REASONS; i = i + 1) begin
          stg_co_drop[s*NRJ+:NRJ] = stg_co_drop[s*NRJ+:NRJ] | dropped[i*NRJ+:NRJ];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Live sources per strategy
  // ==========================================================================
  generate
    for (s = 0; s < S; s = s + 1) begin : g_live
      for (k = 0; k < FEED_SLOTS; k = k + 1) begin : g_feed_live
        assign stg_live[s*SOURCES+k] = stg_feed_pend_q[k*S+s];
      end
      for (k = 0; k < OP; k = k + 1) begin : g_port_live
        localparam integer SLOT = s * OP + k;
        wire sent_valid = stg_sent_valid_q[SLOT];
        wire abort_valid = stg_abort_valid_q[SLOT];
        wire abort_first = stg_abort_first_q[SLOT];

        assign stg_live[s*SOURCES+SRC_LF+k] = stg_lf_valid_q[SLOT];
        assign stg_live[s*SOURCES+SRC_SENT+k] = sent_valid && !(abort_valid && abort_first);
        assign stg_live[s*SOURCES+SRC_ABORT+k] = abort_valid && !(sent_valid && !abort_first);
      end
      for (r = 0; r < REASONS; r = r + 1) begin : g_reason_live
        assign stg_live[s*SOURCES+SRC_REASON+r] = stg_co_valid_q[s*REASONS+r];
      end
    end
  endgenerate

  // ==========================================================================
  // Dropped records per strategy
  // ==========================================================================
  reg [S*DROP_W-1:0] stg_drop_sum;

  always @* begin
    for (i = 0; i < S; i = i + 1) begin
      stg_drop_sum[i*DROP_W+:DROP_W] = {{(DROP_W - 1) {1'b0}}, stg_local_drop[i]} +
          {{(DROP_W - 1) {1'b0}}, error_drop_i[i]};
      for (j = 0; j < NRJ; j = j + 1) begin
        stg_drop_sum[i*DROP_W+:DROP_W] = stg_drop_sum[i*DROP_W+:DROP_W] +
            {{(DROP_W - 1) {1'b0}}, stg_co_drop[i*NRJ+j]};
      end
      for (j = 0; j < FEED_SLOTS; j = j + 1) begin
        stg_drop_sum[i*DROP_W+:DROP_W] = stg_drop_sum[i*DROP_W+:DROP_W] +
            {{(DROP_W - 1) {1'b0}}, stg_feed_drop[j*S+i]};
      end
      for (j = 0; j < OP; j = j + 1) begin
        stg_drop_sum[i*DROP_W+:DROP_W] = stg_drop_sum[i*DROP_W+:DROP_W] +
            {{(DROP_W - 1) {1'b0}}, stg_lf_drop[j*S+i]} +
            {{(DROP_W - 1) {1'b0}}, stg_stx_drop[j*S+i]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_o <= {(S * DROP_W) {1'b0}};
    end else begin
      drop_o <= stg_drop_sum;
    end
  end

  // ==========================================================================
  // Reject slot of the taken strategy
  // ==========================================================================
  // Two binary mux trees: each strategy picks its candidate reason from its
  // registered source, then the taken strategy is picked. This costs half
  // the cells of an AND-OR over every slot, and the late strategy select
  // only drives the last levels.
  localparam REASON_IDX_W = 4;
  localparam REASON_PAD = 1 << REASON_IDX_W;

  wire [S*CO_W-1:0] stg_co_cand;
  wire [  CO_W-1:0] stg_co_take;

  generate
    for (s = 0; s < S; s = s + 1) begin : g_co_pick
      // only read when the source is a reason
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SRC_W-1:0] pick = stg_src_q[s*SRC_W+:SRC_W] - SRC_REASON[SRC_W-1:0];
      /* verilator lint_on UNUSEDSIGNAL */

      for (level = 0; level <= REASON_IDX_W; level = level + 1) begin : g_level
        wire [(REASON_PAD>>level)*CO_W-1:0] node;

        for (k = 0; k < (REASON_PAD >> level); k = k + 1) begin : g_node
          if (level == 0) begin : g_leaf
            if (k < REASONS) begin : g_slot
              assign node[k*CO_W+:CO_W] = stg_co_q[(s*REASONS+k)*CO_W+:CO_W];
            end else begin : g_pad
              assign node[k*CO_W+:CO_W] = {CO_W{1'b0}};
            end
          end else begin : g_mux
            assign node[k*CO_W+:CO_W] = pick[level-1] ?
                g_level[level-1].node[(2*k+1)*CO_W+:CO_W] : g_level[level-1].node[2*k*CO_W+:CO_W];
          end
        end
      end

      assign stg_co_cand[s*CO_W+:CO_W] = g_level[REASON_IDX_W].node;
    end

    for (level = 0; level <= STRAT_IDX_W; level = level + 1) begin : g_take_level
      wire [(S>>level)*CO_W-1:0] node;

      for (k = 0; k < (S >> level); k = k + 1) begin : g_node
        if (level == 0) begin : g_leaf
          assign node[k*CO_W+:CO_W] = stg_co_cand[k*CO_W+:CO_W];
        end else begin : g_mux
          assign node[k*CO_W+:CO_W] = take_strat_i[level-1] ?
              g_take_level[level-1].node[(2*k+1)*CO_W+:CO_W] :
              g_take_level[level-1].node[2*k*CO_W+:CO_W];
        end
      end
    end
  endgenerate

  assign stg_co_take = g_take_level[STRAT_IDX_W].node;

  // ==========================================================================
  // Order slot of the taken strategy
  // ==========================================================================
  // As for the rejects, each strategy picks its order slot with its
  // registered source, and the taken strategy is picked last.
  wire [S*XS_W-1:0] stg_order_cand;
  wire [  XS_W-1:0] stg_order_take;

  generate
    for (s = 0; s < S; s = s + 1) begin : g_order_pick
      // only read when the source is an order slot
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SRC_W-1:0] pick = stg_src_q[s*SRC_W+:SRC_W] - SRC_LF[SRC_W-1:0];
      /* verilator lint_on UNUSEDSIGNAL */

      for (level = 0; level <= ORDER_IDX_W; level = level + 1) begin : g_level
        wire [(ORDER_PAD>>level)*XS_W-1:0] node;

        for (k = 0; k < (ORDER_PAD >> level); k = k + 1) begin : g_node
          localparam integer SLOT = s * OP + (k % OP);

          if (level == 0) begin : g_leaf
            if (k < OP) begin : g_lf
              assign node[k*XS_W+:XS_W] = {{(XS_W - LS_W) {1'b0}}, stg_lf_q[SLOT*LS_W+:LS_W]};
            end else if (k < 2 * OP) begin : g_sent
              assign node[k*XS_W+:XS_W] = stg_sent_q[SLOT*XS_W+:XS_W];
            end else if (k < ORDER_SLOTS) begin : g_abort
              assign node[k*XS_W+:XS_W] = stg_abort_q[SLOT*XS_W+:XS_W];
            end else begin : g_pad
              assign node[k*XS_W+:XS_W] = {XS_W{1'b0}};
            end
          end else begin : g_mux
            assign node[k*XS_W+:XS_W] = pick[level-1] ?
                g_level[level-1].node[(2*k+1)*XS_W+:XS_W] : g_level[level-1].node[2*k*XS_W+:XS_W];
          end
        end
      end

      assign stg_order_cand[s*XS_W+:XS_W] = g_level[ORDER_IDX_W].node;
    end

    for (level = 0; level <= STRAT_IDX_W; level = level + 1) begin : g_order_level
      wire [(S>>level)*XS_W-1:0] node;

      for (k = 0; k < (S >> level); k = k + 1) begin : g_node
        if (level == 0) begin : g_leaf
          assign node[k*XS_W+:XS_W] = stg_order_cand[k*XS_W+:XS_W];
        end else begin : g_mux
          assign node[k*XS_W+:XS_W] = take_strat_i[level-1] ?
              g_order_level[level-1].node[(2*k+1)*XS_W+:XS_W] :
              g_order_level[level-1].node[2*k*XS_W+:XS_W];
        end
      end
    end
  endgenerate

  assign stg_order_take = g_order_level[STRAT_IDX_W].node;

  // ==========================================================================
  // Record of the taken candidate
  // ==========================================================================
  always @* begin : p_record
    reg [FS_W-1:0] fs;
    rec_o = {RC_W{1'b0}};
    rec_o[RC_STRAT_LSB+:4] = {{(4 - STRAT_IDX_W) {1'b0}}, take_strat_i};
    fs = {FS_W{1'b0}};
    for (i = 0; i < FEED_SLOTS; i = i + 1) begin
      if (stg_take_index == i) begin
        fs = stg_feed_q[i*FS_W+:FS_W];
        rec_o[RC_FEED] = (i >= FEED_KINDS);
      end
    end

    if (stg_take_src < SRC_LF) begin
      // Gap, stale or dead, copied for every strategy. No frame decided the
      // event, so its record carries no stamp.
      rec_o[RC_KIND_LSB+:4]   = fs[FS_TYPE_LSB+:4];
      rec_o[RC_REASON_LSB+:4] = fs[FS_REASON_LSB+:4];
      rec_o[RC_COUNT_LSB+:16] = fs[FS_COUNT_LSB+:16];
      rec_o[RC_FIRST_LSB+:32] = fs[FS_FIRST_LSB+:32];
      rec_o[RC_LAST_LSB+:32]  = fs[FS_LAST_LSB+:32];
      rec_o[RC_LINE]          = fs[FS_LINE];
    end else if (stg_take_src < SRC_REASON) begin
      // late fail, sent or aborted order, the fields a late fail lacks at 0
      if (stg_take_src < SRC_SENT) begin
        rec_o[RC_KIND_LSB+:4] = EV_LATEFAIL;
      end else if (stg_take_src < SRC_ABORT) begin
        rec_o[RC_KIND_LSB+:4] = EV_SENT;
      end else begin
        rec_o[RC_KIND_LSB+:4] = EV_ABORT;
      end
      rec_o[RC_FIRST_LSB+:32]  = stg_order_take[XS_MSEQ_LSB+:32];
      rec_o[RC_SESSION_LSB+:4] = stg_order_take[XS_SESSION_LSB+:4];
      rec_o[RC_SOF_LSB+:16]    = stg_order_take[XS_SOF_LSB+:16];
      rec_o[RC_SOF_EN]         = 1'b1;
      rec_o[RC_TXC_LSB+:16]    = stg_order_take[XS_TXC_LSB+:16];
      rec_o[RC_TXC_EN]         = (stg_take_src < SRC_SENT) || stg_order_take[XS_STARTED];
      rec_o[RC_PRICE_LSB+:32]  = stg_order_take[XS_PRICE_LSB+:32];
      rec_o[RC_QTY_LSB+:32]    = stg_order_take[XS_QTY_LSB+:32];
      rec_o[RC_CLORD_LSB+:32]  = stg_order_take[XS_CLORD_LSB+:32];
      rec_o[RC_TCPSEQ_LSB+:32] = stg_order_take[XS_TCPSEQ_LSB+:32];
      rec_o[RC_FEED]           = stg_order_take[XS_FEED];
    end else begin
      // coalesced rejects of one reason
      rec_o[RC_KIND_LSB+:4]   = EV_REJECT;
      rec_o[RC_REASON_LSB+:4] = stg_take_src[3:0] - SRC_REASON[3:0] + FIRST_REASON;
      rec_o[RC_COUNT_LSB+:16] = stg_co_take[CO_COUNT_LSB+:16];
      rec_o[RC_FIRST_LSB+:32] = stg_co_take[CO_FIRST_LSB+:32];
      rec_o[RC_LAST_LSB+:32]  = stg_co_take[CO_LAST_LSB+:32];
      rec_o[RC_SOF_LSB+:16]   = stg_co_take[CO_SOF_LSB+:16];
      rec_o[RC_SOF_EN]        = 1'b1;
      rec_o[RC_PRICE_LSB+:32] = stg_co_take[CO_PRICE_LSB+:32];
      rec_o[RC_QTY_LSB+:32]   = stg_co_take[CO_QTY_LSB+:32];
    end
  end

endmodule
