// ============================================================================
// ut_trg_sel.v : one order per strategy per message
// ============================================================================

module ut_trg_sel (
    clk,
    rst_n,
    ev_valid_i,
    ev_fire_i,
    ev_leg_miss_i,
    ev_id_i,
    ev_strat_i,
    ev_ord_i,
    ev_price_i,
    ev_offset_i,
    stale_i,
    vd_valid_i,
    vd_i,
    mh_valid_i,
    mh_id_i,
    ord_valid_o,
    ord_o,
    extra_o,
    leg_miss_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // Parameters
  parameter FEED = 0;
  parameter WAY_COUNT = UT_WAYS;
  parameter STRAT_COUNT = UT_STRATS;

  localparam IDS = 1 << MSGID_W;

  input wire clk;
  input wire rst_n;
  input wire [WAY_COUNT-1:0] ev_valid_i;
  input wire [WAY_COUNT-1:0] ev_fire_i;
  input wire [WAY_COUNT-1:0] ev_leg_miss_i;
  input wire [WAY_COUNT*MSGID_W-1:0] ev_id_i;
  input wire [WAY_COUNT*STRAT_W-1:0] ev_strat_i;
  input wire [WAY_COUNT*ORD_W-1:0] ev_ord_i;
  input wire [WAY_COUNT*PRICE_W-1:0] ev_price_i;
  input wire [WAY_COUNT*PRICE_W-1:0] ev_offset_i;
  input wire stale_i;
  input wire [UT_PORTS-1:0] vd_valid_i;
  input wire [UT_PORTS*VD_W-1:0] vd_i;
  input wire mh_valid_i;
  input wire [MSGID_W-1:0] mh_id_i;
  output reg [WAY_COUNT-1:0] ord_valid_o;
  output reg [WAY_COUNT*ORD_W-1:0] ord_o;
  output reg [STRAT_COUNT*WAY_CNT_W-1:0] extra_o;
  output reg [STRAT_COUNT*WAY_CNT_W-1:0] leg_miss_o;

  integer way;
  integer other;
  integer strat;
  integer id;

  // ---------------------------------------------------------------------------
  // Verdicts arriving in this cycle
  // ---------------------------------------------------------------------------
  wire [WAY_COUNT-1:0] trg_own_hit;
  wire [WAY_COUNT-1:0] trg_own_hit_bad;
  wire [WAY_COUNT-1:0] trg_leg_hit;
  wire [WAY_COUNT-1:0] trg_leg_hit_bad;
  wire [WAY_COUNT-1:0] trg_own_bad;

  genvar lane;

  generate
    for (lane = 0; lane < WAY_COUNT; lane = lane + 1) begin : g_snoop
      ut_trg_snoop u_own_snoop (
          .vd_valid_i(vd_valid_i),
          .vd_i      (vd_i),
          .port_i    (ev_ord_i[lane*ORD_W+ORD_PORT_LSB+:PORT_W]),
          .tag_i     (ev_ord_i[lane*ORD_W+ORD_TAG_LSB+:TAG_W]),
          .hit_o     (trg_own_hit[lane]),
          .bad_o     (trg_own_hit_bad[lane])
      );

      ut_trg_snoop u_leg_snoop (
          .vd_valid_i(vd_valid_i),
          .vd_i      (vd_i),
          .port_i    (ev_ord_i[lane*ORD_W+ORD_LEG_PORT_LSB+:PORT_W]),
          .tag_i     (ev_ord_i[lane*ORD_W+ORD_LEG_TAG_LSB+:TAG_W]),
          .hit_o     (trg_leg_hit[lane]),
          .bad_o     (trg_leg_hit_bad[lane])
      );

      assign trg_own_bad[lane] = ev_ord_i[lane*ORD_W+ORD_VD_KNOWN] ?
          ev_ord_i[lane*ORD_W+ORD_VD_BAD] : trg_own_hit[lane] && trg_own_hit_bad[lane];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Winner per strategy
  // ---------------------------------------------------------------------------
  reg [IDS*STRAT_COUNT-1:0] trg_sent_q;
  reg [WAY_COUNT-1:0] trg_fire;
  reg [WAY_COUNT-1:0] trg_win;
  reg [WAY_COUNT-1:0] trg_sent;
  reg [STRAT_COUNT*WAY_CNT_W-1:0] trg_extra;
  reg [STRAT_COUNT*WAY_CNT_W-1:0] trg_leg_miss;
  reg [IDS*STRAT_COUNT-1:0] trg_sent_set;

  always @* begin
    trg_extra    = {(STRAT_COUNT * WAY_CNT_W) {1'b0}};
    trg_leg_miss = {(STRAT_COUNT * WAY_CNT_W) {1'b0}};
    trg_sent_set = {(IDS * STRAT_COUNT) {1'b0}};
    for (way = 0; way < WAY_COUNT; way = way + 1) begin
      // Stale is sampled here, not at the packet start, so a packet that began
      // before stale rose fires nothing once it is high. A bad verdict raises
      // stale in the cycle it reaches this stage, so an order of a frame known
      // bad still goes out, to be rejected and counted in the risk gate.
      trg_fire[way] = ev_fire_i[way] && (!stale_i || trg_own_bad[way]);
      trg_sent[way] = 1'b0;
      for (id = 0; id < IDS; id = id + 1) begin
        for (strat = 0; strat < STRAT_COUNT; strat = strat + 1) begin
          if (ev_id_i[way*MSGID_W+:MSGID_W] == id[MSGID_W-1:0] && ev_strat_i[way*STRAT_W+:STRAT_W] == strat[STRAT_W-1:0]) begin
            trg_sent[way] = trg_sent_q[id*STRAT_COUNT+strat];
          end
        end
      end
      trg_win[way] = trg_fire[way] && !trg_sent[way];
      for (other = 0; other < way; other = other + 1) begin
        if (trg_fire[other] &&
            ev_id_i[other*MSGID_W+:MSGID_W] == ev_id_i[way*MSGID_W+:MSGID_W] &&
            ev_strat_i[other*STRAT_W+:STRAT_W] == ev_strat_i[way*STRAT_W+:STRAT_W]) begin
          trg_win[way] = 1'b0;
        end
      end
      for (strat = 0; strat < STRAT_COUNT; strat = strat + 1) begin
        trg_extra[strat*WAY_CNT_W+:WAY_CNT_W] = trg_extra[strat*WAY_CNT_W+:WAY_CNT_W] +
            {{(WAY_CNT_W - 1) {1'b0}}, ev_strat_i[way*STRAT_W+:STRAT_W] == strat[STRAT_W-1:0] &&
             trg_fire[way] && !trg_win[way]};
        trg_leg_miss[strat*WAY_CNT_W+:WAY_CNT_W] = trg_leg_miss[strat*WAY_CNT_W+:WAY_CNT_W] +
            {{(WAY_CNT_W - 1) {1'b0}}, ev_strat_i[way*STRAT_W+:STRAT_W] == strat[STRAT_W-1:0] &&
             ev_valid_i[way] && ev_leg_miss_i[way]};
      end
      for (id = 0; id < IDS; id = id + 1) begin
        for (strat = 0; strat < STRAT_COUNT; strat = strat + 1) begin
          if (trg_win[way] && ev_id_i[way*MSGID_W+:MSGID_W] == id[MSGID_W-1:0] &&
              ev_strat_i[way*STRAT_W+:STRAT_W] == strat[STRAT_W-1:0]) begin
            trg_sent_set[id*STRAT_COUNT+strat] = 1'b1;
          end
        end
      end
    end
  end

  // a new header clears the row of its identifier
  reg [IDS*STRAT_COUNT-1:0] trg_sent_next;

  always @* begin
    trg_sent_next = trg_sent_q | trg_sent_set;
    for (id = 0; id < IDS; id = id + 1) begin
      if (mh_valid_i && mh_id_i == id[MSGID_W-1:0]) begin
        trg_sent_next[id*STRAT_COUNT+:STRAT_COUNT] = {STRAT_COUNT{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trg_sent_q <= {(IDS * STRAT_COUNT) {1'b0}};
    end else begin
      trg_sent_q <= trg_sent_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Order lanes
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_valid_o <= {WAY_COUNT{1'b0}};
      extra_o     <= {(STRAT_COUNT * WAY_CNT_W) {1'b0}};
      leg_miss_o  <= {(STRAT_COUNT * WAY_CNT_W) {1'b0}};
    end else begin
      ord_valid_o <= trg_win;
      extra_o     <= trg_extra;
      leg_miss_o  <= trg_leg_miss;
    end
  end

  always @(posedge clk) begin
    for (way = 0; way < WAY_COUNT; way = way + 1) begin
      if (trg_win[way]) begin
        ord_o[way*ORD_W+:ORD_W] <= ev_ord_i[way*ORD_W+:ORD_W];
        ord_o[way*ORD_W+ORD_PRICE_LSB+:PRICE_W] <= ev_price_i[way*PRICE_W+:PRICE_W] +
            ev_offset_i[way*PRICE_W+:PRICE_W];
        ord_o[way*ORD_W+ORD_FEED] <= FEED[0];
        if (!ev_ord_i[way*ORD_W+ORD_VD_KNOWN]) begin
          ord_o[way*ORD_W+ORD_VD_KNOWN] <= trg_own_hit[way];
          ord_o[way*ORD_W+ORD_VD_BAD]   <= trg_own_hit_bad[way];
        end
        if (ev_ord_i[way*ORD_W+ORD_LEG_DEP] && !ev_ord_i[way*ORD_W+ORD_LEG_KNOWN]) begin
          ord_o[way*ORD_W+ORD_LEG_KNOWN] <= trg_leg_hit[way];
          ord_o[way*ORD_W+ORD_LEG_BAD]   <= trg_leg_hit_bad[way];
        end
      end
    end
  end

endmodule
