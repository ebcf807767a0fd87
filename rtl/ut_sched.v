// ============================================================================
// ut_sched.v : strategy order queues and port schedulers
// ============================================================================

module ut_sched (
    clk,
    rst_n,
    pass_valid_i,
    pass_i,
    session_i,
    weight_i,
    ttl_i,
    share_rate_i,
    share_depth_i,
    sess_rate_i,
    sess_depth_i,
    sess_hold_i,
    kill_i,
    stamp_i,
    vd_valid_i,
    vd_i,
    host_req_i,
    host_on_session_i,
    host_retx_i,
    host_session_i,
    txb_ready_i,
    gr_valid_o,
    gr_o,
    rj_valid_o,
    rj_o,
    rel_valid_o,
    rel_o,
    rel_ready_i,
    sq_credit_o,
    sess_grant_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  // Declared after the includes, so that the counts default to the build's.
  // A count may be reduced for layout, never raised, and every order port
  // must keep at least two sessions.
  parameter STRAT_COUNT = UT_STRATS;
  parameter ORDER_PORT_COUNT = UT_ORDER_PORTS;
  parameter SESSION_COUNT = UT_SESSIONS;
  parameter PORT_COUNT = UT_PORTS;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam N = STRAT_COUNT;
  localparam O = ORDER_PORT_COUNT;
  localparam SESSIONS_PER_PORT = SESSION_COUNT / ORDER_PORT_COUNT;
  localparam PORT_SHIFT = $clog2(SESSIONS_PER_PORT);
  localparam OPORT_W = SESSION_W - PORT_SHIFT;
  localparam ROUNDS = 4;
  localparam CREDIT_W = 3;
  localparam GAIN_W = 8;
  localparam [CREDIT_W-1:0] CREDIT_FRAME = 3'd4;
  localparam AGE_W = 6;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  // one maximum order frame and its gap on the wire, 148 bytes
  localparam [AGE_W-1:0] IDLE_CYCLES = 6'd37;

  // No unit reads the trigger way and row, the mid or the instrument of an
  // order after the risk gate. They are cleared on entry, so that their queue
  // and grant flops fall away in synthesis. The feed stays for the sent record.
  localparam [ORD_W-1:0] ORD_DROP =
      ({{(ORD_W - WAY_W) {1'b0}}, {WAY_W{1'b1}}} << ORD_WAY_LSB) |
      ({{(ORD_W - ROW_W) {1'b0}}, {ROW_W{1'b1}}} << ORD_ROW_LSB) |
      ({{(ORD_W - 32) {1'b0}}, {32{1'b1}}} << ORD_MID_LSB) |
      ({{(ORD_W - INSTR_W) {1'b0}}, {INSTR_W{1'b1}}} << ORD_INSTR_LSB);

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] pass_valid_i;
  input wire [N*ORD_W-1:0] pass_i;
  input wire [N*SESSION_W-1:0] session_i;
  input wire [N*3-1:0] weight_i;
  input wire [N*16-1:0] ttl_i;
  input wire [N*32-1:0] share_rate_i;
  input wire [N*16-1:0] share_depth_i;
  input wire [SESSION_COUNT*32-1:0] sess_rate_i;
  input wire [SESSION_COUNT*16-1:0] sess_depth_i;
  input wire [SESSION_COUNT-1:0] sess_hold_i;
  input wire [N-1:0] kill_i;
  input wire [STAMP_W-1:0] stamp_i;
  input wire [PORT_COUNT-1:0] vd_valid_i;
  input wire [PORT_COUNT*VD_W-1:0] vd_i;
  input wire [O-1:0] host_req_i;
  input wire [O-1:0] host_on_session_i;
  input wire [O-1:0] host_retx_i;
  input wire [O*SESSION_W-1:0] host_session_i;
  input wire [O-1:0] txb_ready_i;
  output reg [O-1:0] gr_valid_o;
  output reg [O*GR_W-1:0] gr_o;
  output reg [N-1:0] rj_valid_o;
  output reg [N*RJ_W-1:0] rj_o;
  output reg rel_valid_o;
  output reg [REL_W-1:0] rel_o;
  input wire rel_ready_i;
  output reg [N-1:0] sq_credit_o;
  output wire [SESSION_COUNT-1:0] sess_grant_o;

  // quantum in quarters of a maximum frame
  function automatic [2:0] quantum;
    input [2:0] weight;
    begin
      if (weight == 3'd0) begin
        quantum = 3'd1;
      end else if (weight > 3'd4) begin
        quantum = 3'd4;
      end else begin
        quantum = weight;
      end
    end
  endfunction

  // visits until the credit covers a frame, one-hot 1 to 4
  function automatic [ROUNDS-1:0] rounds;
    input [CREDIT_W-1:0] credit;
    input [2:0] quarters;
    reg [2:0] need;
    begin
      need = (credit >= CREDIT_FRAME) ? 3'd0 : CREDIT_FRAME - credit;
      if (need <= {1'b0, quarters[1:0]} || quarters[2]) begin
        rounds = 4'b0001;
      end else if (need <= {quarters[1:0], 1'b0}) begin
        rounds = 4'b0010;
      end else if (need <= 3'd3 && quarters == 3'd1) begin
        rounds = 4'b0100;
      end else begin
        rounds = 4'b1000;
      end
    end
  endfunction

  // one-hot of a session, zero past the last session
  function automatic [SESSION_COUNT-1:0] session_bit;
    input [SESSION_W-1:0] session;
    integer index;
    begin
      session_bit = {SESSION_COUNT{1'b0}};
      for (index = 0; index < SESSION_COUNT; index = index + 1) begin
        session_bit[index] = (session == index[SESSION_W-1:0]);
      end
    end
  endfunction

  // flag of one session
  function automatic session_flag;
    input [SESSION_COUNT-1:0] flags;
    input [SESSION_W-1:0] session;
    integer index;
    begin
      session_flag = 1'b0;
      for (index = 0; index < SESSION_COUNT; index = index + 1) begin
        if (session == index[SESSION_W-1:0]) begin
          session_flag = flags[index];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Session throttles and share buckets
  // ==========================================================================
  wire [SESSION_COUNT-1:0] sess_ok;
  wire [SESSION_COUNT-1:0] sess_take;
  wire [N-1:0] share_ok;
  reg [N-1:0] sc_granted_q;

  genvar sess;
  generate
    for (sess = 0; sess < SESSION_COUNT; sess = sess + 1) begin : g_sess
      ut_sched_bucket u_throttle (
          .clk    (clk),
          .rst_n  (rst_n),
          .rate_i (sess_rate_i[sess*32+:32]),
          .depth_i(sess_depth_i[sess*16+:16]),
          .take_i (sess_take[sess]),
          .ok_o   (sess_ok[sess])
      );
    end
  endgenerate

  wire [SESSION_COUNT-1:0] sess_ready = sess_ok & ~sess_hold_i;

  // ==========================================================================
  // Strategy queues
  // ==========================================================================
  wire [N-1:0] sc_empty;
  /* verilator lint_off UNUSEDSIGNAL */  // queue state is for the checker
  wire [N-1:0] sc_full;
  wire [N-1:0] sc_head_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N-1:0] sc_head_drop;
  wire [N*ORD_W-1:0] sc_head_ord;
  wire [N*4-1:0] sc_head_reason;
  wire [N-1:0] sc_cand_ok;
  wire [N*ORD_W-1:0] sc_cand_ord;
  wire [N*SESSION_W-1:0] sc_cand_session;
  wire [N-1:0] sc_granted;
  wire [N-1:0] sc_release;
  wire [N*O-1:0] sc_req;

  genvar strat;
  genvar port;
  generate
    for (strat = 0; strat < N; strat = strat + 1) begin : g_strat
      ut_sched_bucket u_share (
          .clk    (clk),
          .rst_n  (rst_n),
          .rate_i (share_rate_i[strat*32+:32]),
          .depth_i(share_depth_i[strat*16+:16]),
          .take_i (sc_granted_q[strat]),
          .ok_o   (share_ok[strat])
      );

      ut_sched_queue #(
          .PORT_COUNT(PORT_COUNT)
      ) u_queue (
          .clk             (clk),
          .rst_n           (rst_n),
          .arrive_valid_i  (pass_valid_i[strat]),
          .arrive_i        (pass_i[strat*ORD_W+:ORD_W] & ~ORD_DROP),
          .arrive_session_i(session_i[strat*SESSION_W+:SESSION_W]),
          .stamp_i         (stamp_i),
          .ttl_i           (ttl_i[strat*16+:16]),
          .kill_i          (kill_i[strat]),
          .vd_valid_i      (vd_valid_i),
          .vd_i            (vd_i),
          .grant_i         (sc_granted[strat]),
          .release_i       (sc_release[strat]),
          .empty_o         (sc_empty[strat]),
          .full_o          (sc_full[strat]),
          .head_ready_o    (sc_head_ready[strat]),
          .head_drop_o     (sc_head_drop[strat]),
          .head_ord_o      (sc_head_ord[strat*ORD_W+:ORD_W]),
          .head_reason_o   (sc_head_reason[strat*4+:4]),
          .cand_ok_o       (sc_cand_ok[strat]),
          .cand_ord_o      (sc_cand_ord[strat*ORD_W+:ORD_W]),
          .cand_session_o  (sc_cand_session[strat*SESSION_W+:SESSION_W])
      );

      // A strategy granted in the last cycle sits out one cycle, because its
      // share bucket takes the frame only now.
      wire [SESSION_W-1:0] cand_session = sc_cand_session[strat*SESSION_W+:SESSION_W];
      wire [OPORT_W-1:0] cand_port = cand_session[SESSION_W-1:PORT_SHIFT];
      wire bid = sc_cand_ok[strat] && share_ok[strat] && !sc_granted_q[strat] && session_flag(
          sess_ready, cand_session
      );

      for (port = 0; port < O; port = port + 1) begin : g_req
        assign sc_req[port*N+strat] = bid && (cand_port == port);
      end
    end
  endgenerate

  // ==========================================================================
  // Idle refill
  // ==========================================================================
  // A strategy whose last grant is at least one maximum frame time back, and
  // whose queue has been empty at some cycle since, holds a full frame of
  // credit. Its next order then follows the frame on the wire whatever the
  // weights. A backlogged strategy never qualifies, so saturating strategies
  // keep their weighted shares.
  reg [N*AGE_W-1:0] sc_age_q;
  reg [N-1:0] sc_backlog_q;
  reg [N-1:0] sc_refill;
  integer r;

  always @(*) begin
    for (r = 0; r < N; r = r + 1) begin
      sc_refill[r] = (sc_age_q[r*AGE_W+:AGE_W] >= IDLE_CYCLES) && !sc_backlog_q[r];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_age_q     <= {N{AGE_MAX}};
      sc_backlog_q <= {N{1'b0}};
    end else begin
      for (r = 0; r < N; r = r + 1) begin
        if (sc_granted[r]) begin
          sc_age_q[r*AGE_W+:AGE_W] <= {{(AGE_W - 1) {1'b0}}, 1'b1};
        end else if (sc_age_q[r*AGE_W+:AGE_W] != AGE_MAX) begin
          sc_age_q[r*AGE_W+:AGE_W] <= sc_age_q[r*AGE_W+:AGE_W] + 1'b1;
        end
        sc_backlog_q[r] <= sc_granted[r] || (sc_backlog_q[r] && !sc_empty[r]);
      end
    end
  end

  // ==========================================================================
  // Deficit credits
  // ==========================================================================
  reg [N*CREDIT_W-1:0] sc_credit_q;
  reg [N*ROUNDS-1:0] sc_rounds_q;
  reg [N*ROUNDS-1:0] sc_rounds;

  wire [O-1:0] arb_decided;
  wire [O*N-1:0] arb_won;
  wire [O*N-1:0] arb_passed;
  wire [O*2-1:0] arb_extra;

  // The rounds of a decision are drawn a cycle before it and its credit is
  // taken a cycle after, so the quantum is kept two cycles for the credit.
  // A WEIGHT write then counts from the next decision, and a winner never
  // lacks a frame of credit.
  reg [N*3-1:0] sc_quarters_q;
  reg [N*3-1:0] sc_charge_q;

  reg [N*CREDIT_W-1:0] sc_credit_d;
  reg [N*ROUNDS-1:0] sc_rounds_d;
  reg [N*3-1:0] sc_quarters_d;
  reg [GAIN_W-1:0] sc_sum;
  reg [2:0] sc_visits;
  reg [2:0] sc_charge;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  reg [N-1:0] sc_short;
  /* verilator lint_on UNUSEDSIGNAL */
  reg sc_won_any;
  integer s;
  integer p;
  integer k;

  // A strategy is visited by the port its next order waits for, so a
  // SESSION write with orders still queued cannot starve them on their port.
  always @(*) begin
    sc_visits  = 3'd0;
    sc_won_any = 1'b0;
    for (s = 0; s < N; s = s + 1) begin
      sc_quarters_d[s*3+:3] = quantum(weight_i[s*3+:3]);
      sc_charge = sc_charge_q[s*3+:3];
      sc_sum = {
        {(GAIN_W - CREDIT_W) {1'b0}},
        (sc_refill[s] ? CREDIT_FRAME : sc_credit_q[s*CREDIT_W+:CREDIT_W])
      };
      sc_won_any = 1'b0;
      for (p = 0; p < O; p = p + 1) begin
        if (arb_decided[p] && (arb_won[p*N+s] ||
                               sc_cand_session[s*SESSION_W+PORT_SHIFT+:OPORT_W] == p[OPORT_W-1:0])) begin
          sc_visits = {1'b0, arb_extra[p*2+:2]} + {2'b00, (arb_won[p*N+s] || arb_passed[p*N+s])};
          sc_sum = sc_sum + {{(GAIN_W - 6) {1'b0}}, {3'd0, sc_visits} * {3'd0, sc_charge}};
        end
        sc_won_any = sc_won_any || arb_won[p*N+s];
      end
      sc_short[s] = sc_won_any && (sc_sum < {{(GAIN_W - CREDIT_W) {1'b0}}, CREDIT_FRAME});
      if (sc_won_any) begin
        sc_sum = sc_sum - {{(GAIN_W - CREDIT_W) {1'b0}}, CREDIT_FRAME};
      end
      sc_credit_d[s*CREDIT_W+:CREDIT_W] =
          (sc_sum > {{(GAIN_W - CREDIT_W) {1'b0}}, CREDIT_FRAME}) ? CREDIT_FRAME : sc_sum[CREDIT_W-1:0];
      sc_rounds_d[s*ROUNDS+:ROUNDS] = rounds(sc_credit_d[s*CREDIT_W+:CREDIT_W],
                                             sc_quarters_d[s*3+:3]);
      sc_rounds[s*ROUNDS+:ROUNDS] = sc_refill[s] ? 4'b0001 : sc_rounds_q[s*ROUNDS+:ROUNDS];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_credit_q   <= {(N * CREDIT_W) {1'b0}};
      sc_rounds_q   <= {N{4'b1000}};
      sc_quarters_q <= {N{3'd1}};
      sc_charge_q   <= {N{3'd1}};
    end else begin
      sc_credit_q   <= sc_credit_d;
      sc_rounds_q   <= sc_rounds_d;
      sc_quarters_q <= sc_quarters_d;
      sc_charge_q   <= sc_quarters_q;
    end
  end

  // ==========================================================================
  // Port arbiters
  // ==========================================================================
  wire [O*N-1:0] arb_grant;
  wire [  O-1:0] arb_grant_valid;
  wire [  O-1:0] arb_host_grant;
  wire [  O-1:0] host_valid;

  generate
    for (port = 0; port < O; port = port + 1) begin : g_port
      wire [SESSION_W-1:0] host_session = host_session_i[port*SESSION_W+:SESSION_W];

      assign host_valid[port] = host_req_i[port] && (!host_on_session_i[port] || session_flag(
          sess_ready, host_session
      ));

      ut_sched_arb #(
          .N(N)
      ) u_arb (
          .clk          (clk),
          .rst_n        (rst_n),
          .enable_i     (txb_ready_i[port] && !gr_valid_o[port]),
          .req_i        (sc_req[port*N+:N]),
          .rounds_i     (sc_rounds),
          .host_valid_i (host_valid[port]),
          .grant_o      (arb_grant[port*N+:N]),
          .grant_valid_o(arb_grant_valid[port]),
          .host_grant_o (arb_host_grant[port]),
          .decided_o    (arb_decided[port]),
          .won_o        (arb_won[port*N+:N]),
          .passed_o     (arb_passed[port*N+:N]),
          .extra_o      (arb_extra[port*2+:2])
      );
    end
  endgenerate

  reg [N-1:0] sc_granted_any;
  reg [O*ORD_W-1:0] sc_winner_ord;
  reg [O*SESSION_W-1:0] sc_winner_session;

  always @(*) begin
    sc_granted_any = {N{1'b0}};
    sc_winner_ord = {(O * ORD_W) {1'b0}};
    sc_winner_session = {(O * SESSION_W) {1'b0}};
    for (p = 0; p < O; p = p + 1) begin
      sc_granted_any = sc_granted_any | arb_grant[p*N+:N];
      for (s = 0; s < N; s = s + 1) begin
        if (arb_grant[p*N+s]) begin
          sc_winner_ord[p*ORD_W+:ORD_W] = sc_winner_ord[p*ORD_W+:ORD_W] | sc_cand_ord[s*ORD_W+:ORD_W];
          sc_winner_session[p*SESSION_W+:SESSION_W] = sc_winner_session[p*SESSION_W+:SESSION_W] |
              sc_cand_session[s*SESSION_W+:SESSION_W];
        end
      end
    end
  end

  assign sc_granted = sc_granted_any;

  // ==========================================================================
  // Grant registers
  // ==========================================================================
  // A grant stays until the transmit unit is ready for it. While it waits,
  // an order keeps taking the verdicts of its frames.
  wire [O*ORD_W-1:0] gr_held_ord;
  /* verilator lint_off UNUSEDSIGNAL */  // bad flag is carried in the record
  wire [O-1:0] gr_held_bad;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (port = 0; port < O; port = port + 1) begin : g_grant
      ut_sched_snoop #(
          .PORT_COUNT(PORT_COUNT)
      ) u_snoop (
          .ord_i     (gr_o[port*GR_W+GR_ORD_LSB+:ORD_W]),
          .vd_valid_i(vd_valid_i),
          .vd_i      (vd_i),
          .ord_o     (gr_held_ord[port*ORD_W+:ORD_W]),
          .bad_o     (gr_held_bad[port])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gr_valid_o <= {O{1'b0}};
    end else begin
      gr_valid_o <= arb_grant_valid | arb_host_grant | (gr_valid_o & ~txb_ready_i);
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < O; p = p + 1) begin
      if (arb_grant_valid[p]) begin
        gr_o[p*GR_W+GR_ORD_LSB+:ORD_W]         <= sc_winner_ord[p*ORD_W+:ORD_W];
        gr_o[p*GR_W+GR_SESSION_LSB+:SESSION_W] <= sc_winner_session[p*SESSION_W+:SESSION_W];
        gr_o[p*GR_W+GR_KIND_LSB+:2]            <= KIND_ORDER;
      end else if (arb_host_grant[p]) begin
        gr_o[p*GR_W+GR_ORD_LSB+:ORD_W]         <= {ORD_W{1'b0}};
        gr_o[p*GR_W+GR_SESSION_LSB+:SESSION_W] <= host_session_i[p*SESSION_W+:SESSION_W];
        gr_o[p*GR_W+GR_KIND_LSB+:2]            <= host_retx_i[p] ? KIND_RETX : KIND_HOST;
      end else if (gr_valid_o[p] && gr_o[p*GR_W+GR_KIND_LSB+:2] == KIND_ORDER) begin
        gr_o[p*GR_W+GR_ORD_LSB+:ORD_W] <= gr_held_ord[p*ORD_W+:ORD_W];
      end
    end
  end

  // Throttle tokens are taken a cycle after the decision, while the port's
  // grant register is still full. Retransmissions take one as well, since
  // the exchange counts every message on the session. The token pulse is
  // registered from the decision, so that it leaves the unit from a flop in
  // the same cycle as before. An order is granted only on its session's
  // port, so each candidate's session is decoded within the port alone.
  reg [N*SESSIONS_PER_PORT-1:0] sc_cand_bits;
  reg [SESSION_COUNT-1:0] sc_sess_take_d;
  reg [SESSION_COUNT-1:0] sc_sess_take_q;

  always @(*) begin
    for (s = 0; s < N; s = s + 1) begin
      for (k = 0; k < SESSIONS_PER_PORT; k = k + 1) begin
        sc_cand_bits[s*SESSIONS_PER_PORT+k] =
            (sc_cand_session[s*SESSION_W+:PORT_SHIFT] == k[PORT_SHIFT-1:0]);
      end
    end
    sc_sess_take_d = {SESSION_COUNT{1'b0}};
    for (p = 0; p < O; p = p + 1) begin
      for (s = 0; s < N; s = s + 1) begin
        if (arb_grant[p*N+s]) begin
          sc_sess_take_d[p*SESSIONS_PER_PORT+:SESSIONS_PER_PORT] =
              sc_sess_take_d[p*SESSIONS_PER_PORT+:SESSIONS_PER_PORT] |
              sc_cand_bits[s*SESSIONS_PER_PORT+:SESSIONS_PER_PORT];
        end
      end
      if (arb_host_grant[p] && host_on_session_i[p]) begin
        sc_sess_take_d = sc_sess_take_d | session_bit(host_session_i[p*SESSION_W+:SESSION_W]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_sess_take_q <= {SESSION_COUNT{1'b0}};
    end else begin
      sc_sess_take_q <= sc_sess_take_d;
    end
  end

  assign sess_take = sc_sess_take_q;
  assign sess_grant_o = sc_sess_take_q;

  // ==========================================================================
  // Release lane, one record at a time in rotation
  // ==========================================================================
  reg [N-1:0] rel_owner_q;
  reg [N-1:0] rel_loaded_q;
  reg [N-1:0] rel_ahead_q;

  wire rel_take = rel_valid_o && rel_ready_i;
  wire rel_free = !rel_valid_o || rel_ready_i;
  wire [N-1:0] rel_req = sc_head_drop & ~rel_loaded_q;
  wire [N-1:0] rel_upper = rel_req & rel_ahead_q;
  wire [N-1:0] rel_range = (rel_upper != {N{1'b0}}) ? rel_upper : rel_req;
  wire [N-1:0] rel_pick = rel_range & (~rel_range + 1'b1);
  wire rel_load = rel_free && (rel_req != {N{1'b0}});
  wire [N-1:0] rel_pick_below = rel_pick - 1'b1;

  assign sc_release = rel_take ? rel_owner_q : {N{1'b0}};

  reg [ORD_W-1:0] rel_ord;

  always @(*) begin
    rel_ord = {ORD_W{1'b0}};
    for (s = 0; s < N; s = s + 1) begin
      if (rel_pick[s]) begin
        rel_ord = rel_ord | sc_head_ord[s*ORD_W+:ORD_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_o  <= 1'b0;
      rel_owner_q  <= {N{1'b0}};
      rel_loaded_q <= {N{1'b0}};
      rel_ahead_q  <= {N{1'b1}};
    end else begin
      rel_loaded_q <= (rel_loaded_q & ~sc_release) | (rel_load ? rel_pick : {N{1'b0}});
      if (rel_free) begin
        rel_valid_o <= rel_load;
        rel_owner_q <= rel_pick;
      end
      if (rel_load) begin
        rel_ahead_q <= rel_pick[N-1] ? {N{1'b1}} : ~(rel_pick_below | rel_pick);
      end
    end
  end

  always @(posedge clk) begin
    if (rel_load) begin
      rel_o[REL_STRAT_LSB+:STRAT_W] <= rel_ord[ORD_STRAT_LSB+:STRAT_W];
      rel_o[REL_RSLOT_LSB+:RSLOT_W] <= rel_ord[ORD_RSLOT_LSB+:RSLOT_W];
      rel_o[REL_SIDE]               <= rel_ord[ORD_SIDE];
      rel_o[REL_QTY_LSB+:QTY_W]     <= rel_ord[ORD_QTY_LSB+:QTY_W];
    end
  end

  // ==========================================================================
  // Rejects and queue credits
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rj_valid_o   <= {N{1'b0}};
      sq_credit_o  <= {N{1'b0}};
      sc_granted_q <= {N{1'b0}};
    end else begin
      rj_valid_o   <= sc_release;
      sq_credit_o  <= sc_granted | sc_release;
      sc_granted_q <= sc_granted;
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < N; s = s + 1) begin
      if (sc_release[s]) begin
        rj_o[s*RJ_W+RJ_STRAT_LSB+:STRAT_W] <= sc_head_ord[s*ORD_W+ORD_STRAT_LSB+:STRAT_W];
        rj_o[s*RJ_W+RJ_REASON_LSB+:4]      <= sc_head_reason[s*4+:4];
        rj_o[s*RJ_W+RJ_SEQ_LSB+:SEQ_W]     <= sc_head_ord[s*ORD_W+ORD_SEQ_LSB+:SEQ_W];
        rj_o[s*RJ_W+RJ_QTY_LSB+:QTY_W]     <= sc_head_ord[s*ORD_W+ORD_QTY_LSB+:QTY_W];
        rj_o[s*RJ_W+RJ_PRICE_LSB+:PRICE_W] <= sc_head_ord[s*ORD_W+ORD_PRICE_LSB+:PRICE_W];
        rj_o[s*RJ_W+RJ_SOF_LSB+:16]        <= sc_head_ord[s*ORD_W+ORD_SOF_LSB+:16];
      end
    end
  end

endmodule
