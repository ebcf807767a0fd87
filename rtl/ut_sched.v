// ============================================================================
// ut_sched.v : strategy order queues and port arbiters
// ============================================================================

module ut_sched (
    clk,
    rst_n,
    pass_valid_i,
    pass_i,
    session_i,
    txb_ready_i,
    gr_valid_o,
    gr_o,
    rj_valid_o,
    rj_o,
    rel_valid_o,
    rel_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam SESSIONS_PER_PORT = UT_SESSIONS / UT_ORDER_PORTS;
  localparam PORT_SHIFT = $clog2(SESSIONS_PER_PORT);
  localparam OPORT_W = SESSION_W - PORT_SHIFT;
  localparam ENTRY_W = ORD_W + SESSION_W;
  localparam QUEUE_DEPTH = 4;
  localparam REL_DEPTH = 4;
  localparam STRAT_SEL_W = $clog2(UT_STRATS);

  input wire clk;
  input wire rst_n;
  input wire [UT_STRATS-1:0] pass_valid_i;
  input wire [UT_STRATS*ORD_W-1:0] pass_i;
  input wire [UT_STRATS*SESSION_W-1:0] session_i;
  input wire [UT_ORDER_PORTS-1:0] txb_ready_i;
  output reg [UT_ORDER_PORTS-1:0] gr_valid_o;
  output reg [UT_ORDER_PORTS*GR_W-1:0] gr_o;
  output reg [UT_STRATS-1:0] rj_valid_o;
  output reg [UT_STRATS*RJ_W-1:0] rj_o;
  output reg rel_valid_o;
  output reg [REL_W-1:0] rel_o;

  // ==========================================================================
  // Strategy queues
  // ==========================================================================
  wire [UT_STRATS-1:0] sc_head_valid;
  wire [UT_STRATS*ENTRY_W-1:0] sc_head;
  wire [UT_STRATS*OPORT_W-1:0] sc_head_port;
  wire [UT_STRATS-1:0] sc_granted;
  wire [UT_STRATS-1:0] sc_full;
  wire [UT_STRATS-1:0] sc_rel_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // write readies are for the checker
  wire [UT_STRATS-1:0] sc_rel_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [UT_STRATS*REL_W-1:0] sc_rel_data;
  reg [UT_STRATS-1:0] sc_rel_pop;

  genvar strat;
  generate
    for (strat = 0; strat < UT_STRATS; strat = strat + 1) begin : g_strat
      wire [ORD_W-1:0] arrive_ord = pass_i[strat*ORD_W+:ORD_W];
      wire [ENTRY_W-1:0] arrive = {session_i[strat*SESSION_W+:SESSION_W], arrive_ord};
      wire queue_ready;
      wire queue_valid;
      wire [ENTRY_W-1:0] queue_head;

      // An order that finds its queue empty bids in the cycle it arrives and
      // is written only if it loses.
      wire bypass = pass_valid_i[strat] && !queue_valid;
      wire push = pass_valid_i[strat] && queue_ready && !(bypass && sc_granted[strat]);

      /* verilator lint_off PINCONNECTEMPTY */  // level is not needed
      ut_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .wr_valid_i(push),
          .wr_ready_o(queue_ready),
          .wr_data_i (arrive),
          .rd_valid_o(queue_valid),
          .rd_ready_i(sc_granted[strat] && queue_valid),
          .rd_data_o (queue_head),
          .level_o   ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      wire [ENTRY_W-1:0] head = queue_valid ? queue_head : arrive;

      assign sc_head_valid[strat] = queue_valid || bypass;
      assign sc_head[strat*ENTRY_W+:ENTRY_W] = head;
      assign sc_head_port[strat*OPORT_W+:OPORT_W] = head[ORD_W+PORT_SHIFT+:OPORT_W];
      assign sc_full[strat] = pass_valid_i[strat] && !queue_ready;

      // exposure release of a refused order
      wire [REL_W-1:0] release_rec;
      assign release_rec[REL_STRAT_LSB+:STRAT_W] = arrive_ord[ORD_STRAT_LSB+:STRAT_W];
      assign release_rec[REL_RSLOT_LSB+:RSLOT_W] = arrive_ord[ORD_RSLOT_LSB+:RSLOT_W];
      assign release_rec[REL_SIDE] = arrive_ord[ORD_SIDE];
      assign release_rec[REL_QTY_LSB+:QTY_W] = arrive_ord[ORD_QTY_LSB+:QTY_W];

      /* verilator lint_off PINCONNECTEMPTY */  // level is not needed
      ut_fifo #(
          .WIDTH(REL_W),
          .DEPTH(REL_DEPTH)
      ) u_release (
          .clk       (clk),
          .rst_n     (rst_n),
          .wr_valid_i(sc_full[strat]),
          .wr_ready_o(sc_rel_ready[strat]),
          .wr_data_i (release_rec),
          .rd_valid_o(sc_rel_valid[strat]),
          .rd_ready_i(sc_rel_pop[strat]),
          .rd_data_o (sc_rel_data[strat*REL_W+:REL_W]),
          .level_o   ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // ==========================================================================
  // Port arbiters
  // ==========================================================================
  wire [UT_ORDER_PORTS*UT_STRATS-1:0] sc_grant;
  wire [UT_ORDER_PORTS-1:0] sc_grant_valid;

  genvar port;
  genvar bidder;
  generate
    for (port = 0; port < UT_ORDER_PORTS; port = port + 1) begin : g_port
      localparam [OPORT_W-1:0] PORT_ID = port;
      wire [UT_STRATS-1:0] port_req;

      for (bidder = 0; bidder < UT_STRATS; bidder = bidder + 1) begin : g_req
        assign port_req[bidder] = sc_head_valid[bidder] &&
            (sc_head_port[bidder*OPORT_W+:OPORT_W] == PORT_ID);
      end

      // A grant stays off for the cycle in which the port still shows ready
      // for the grant before.
      ut_sched_arb #(
          .N(UT_STRATS)
      ) u_arb (
          .clk          (clk),
          .rst_n        (rst_n),
          .req_i        (port_req),
          .enable_i     (txb_ready_i[port] && !gr_valid_o[port]),
          .grant_o      (sc_grant[port*UT_STRATS+:UT_STRATS]),
          .grant_valid_o(sc_grant_valid[port])
      );
    end
  endgenerate

  reg [UT_STRATS-1:0] sc_granted_any;
  reg [UT_ORDER_PORTS*ENTRY_W-1:0] sc_winner;
  integer p;
  integer s;

  always @(*) begin
    sc_granted_any = {UT_STRATS{1'b0}};
    sc_winner = {(UT_ORDER_PORTS * ENTRY_W) {1'b0}};
    for (p = 0; p < UT_ORDER_PORTS; p = p + 1) begin
      sc_granted_any = sc_granted_any | sc_grant[p*UT_STRATS+:UT_STRATS];
      for (s = 0; s < UT_STRATS; s = s + 1) begin
        if (sc_grant[p*UT_STRATS+s]) begin
          sc_winner[p*ENTRY_W+:ENTRY_W] = sc_winner[p*ENTRY_W+:ENTRY_W] | sc_head[s*ENTRY_W+:ENTRY_W];
        end
      end
    end
  end

  assign sc_granted = sc_granted_any;

  // ==========================================================================
  // Release drain, one a cycle in rotation
  // ==========================================================================
  reg [STRAT_SEL_W-1:0] sc_rel_ptr_q;
  reg [STRAT_SEL_W-1:0] sc_rel_sel;
  reg sc_rel_found;
  integer offset;
  integer index;

  always @(*) begin
    sc_rel_sel   = sc_rel_ptr_q;
    sc_rel_found = 1'b0;
    for (offset = UT_STRATS - 1; offset >= 0; offset = offset - 1) begin
      index = offset + {{(32 - STRAT_SEL_W) {1'b0}}, sc_rel_ptr_q};
      if (index >= UT_STRATS) begin
        index = index - UT_STRATS;
      end
      if (sc_rel_valid[index]) begin
        sc_rel_sel   = index[STRAT_SEL_W-1:0];
        sc_rel_found = 1'b1;
      end
    end
    sc_rel_pop = {UT_STRATS{1'b0}};
    sc_rel_pop[sc_rel_sel] = sc_rel_found;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gr_valid_o   <= {UT_ORDER_PORTS{1'b0}};
      rj_valid_o   <= {UT_STRATS{1'b0}};
      rel_valid_o  <= 1'b0;
      sc_rel_ptr_q <= {STRAT_SEL_W{1'b0}};
    end else begin
      gr_valid_o  <= sc_grant_valid;
      rj_valid_o  <= sc_full;
      rel_valid_o <= sc_rel_found;
      if (sc_rel_found) begin
        sc_rel_ptr_q <= sc_rel_sel + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < UT_ORDER_PORTS; p = p + 1) begin
      gr_o[p*GR_W+GR_ORD_LSB+:ORD_W] <= sc_winner[p*ENTRY_W+:ORD_W];
      gr_o[p*GR_W+GR_SESSION_LSB+:SESSION_W] <= sc_winner[p*ENTRY_W+ORD_W+:SESSION_W];
      gr_o[p*GR_W+GR_KIND_LSB+:2] <= KIND_ORDER;
    end
    for (s = 0; s < UT_STRATS; s = s + 1) begin
      rj_o[s*RJ_W+RJ_STRAT_LSB+:STRAT_W] <= pass_i[s*ORD_W+ORD_STRAT_LSB+:STRAT_W];
      rj_o[s*RJ_W+RJ_REASON_LSB+:4] <= RJ_QUEUE;
      rj_o[s*RJ_W+RJ_SEQ_LSB+:SEQ_W] <= pass_i[s*ORD_W+ORD_SEQ_LSB+:SEQ_W];
      rj_o[s*RJ_W+RJ_QTY_LSB+:QTY_W] <= pass_i[s*ORD_W+ORD_QTY_LSB+:QTY_W];
      rj_o[s*RJ_W+RJ_PRICE_LSB+:PRICE_W] <= pass_i[s*ORD_W+ORD_PRICE_LSB+:PRICE_W];
    end
    rel_o <= sc_rel_data[sc_rel_sel*REL_W+:REL_W];
  end

endmodule
