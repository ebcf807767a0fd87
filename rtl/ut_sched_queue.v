// ============================================================================
// ut_sched_queue.v : order queue of one strategy
// ============================================================================

module ut_sched_queue (
    clk,
    rst_n,
    arrive_valid_i,
    arrive_i,
    arrive_session_i,
    stamp_i,
    ttl_i,
    kill_i,
    vd_valid_i,
    vd_i,
    grant_i,
    release_i,
    empty_o,
    full_o,
    head_ready_o,
    head_drop_o,
    head_ord_o,
    head_reason_o,
    cand_ok_o,
    cand_ord_o,
    cand_session_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  parameter PORT_COUNT = UT_PORTS;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam DEPTH = 4;
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH;

  input wire clk;
  input wire rst_n;
  input wire arrive_valid_i;
  input wire [ORD_W-1:0] arrive_i;
  input wire [SESSION_W-1:0] arrive_session_i;
  input wire [STAMP_W-1:0] stamp_i;
  input wire [15:0] ttl_i;
  input wire kill_i;
  input wire [PORT_COUNT-1:0] vd_valid_i;
  input wire [PORT_COUNT*VD_W-1:0] vd_i;
  input wire grant_i;
  input wire release_i;
  output wire empty_o;
  output wire full_o;
  output reg head_ready_o;
  output wire head_drop_o;
  output wire [ORD_W-1:0] head_ord_o;
  output wire [3:0] head_reason_o;
  output wire cand_ok_o;
  output wire [ORD_W-1:0] cand_ord_o;
  output wire [SESSION_W-1:0] cand_session_o;

  // ==========================================================================
  // Drop causes
  // ==========================================================================
  // age since the deciding byte, 16-bit modulo
  function automatic [15:0] age;
    input [STAMP_W-1:0] start;
    input [STAMP_W-1:0] stamp;
    begin
      age = stamp - start;
    end
  endfunction

  // first cause wins and is kept
  function automatic [4:0] mark;
    input drop;
    input [3:0] reason;
    input bad;
    input kill;
    input expired;
    begin
      if (drop) begin
        mark = {1'b1, reason};
      end else if (bad) begin
        mark = {1'b1, RJ_FRAME_BAD};
      end else if (kill) begin
        mark = {1'b1, RJ_KILL};
      end else if (expired) begin
        mark = {1'b1, RJ_TTL};
      end else begin
        mark = 5'd0;
      end
    end
  endfunction

  // ==========================================================================
  // Entries, head at index 0
  // ==========================================================================
  reg [COUNT_W-1:0] q_count_q;
  reg [DEPTH*ORD_W-1:0] q_ord_q;
  reg [DEPTH*SESSION_W-1:0] q_session_q;
  reg [DEPTH-1:0] q_drop_q;
  reg [DEPTH*4-1:0] q_reason_q;

  wire ttl_on = (ttl_i != 16'd0);

  // Entries as they stand after this cycle's verdicts, kill and age. An entry
  // is marked when its age reaches TTL, so the mark is in place in the first
  // cycle its age is above TTL.
  wire [DEPTH*ORD_W-1:0] q_upd_ord;
  wire [DEPTH-1:0] q_upd_bad;
  reg [DEPTH-1:0] q_upd_drop;
  reg [DEPTH*4-1:0] q_upd_reason;
  reg [4:0] q_mark;
  integer entry;

  genvar index;
  generate
    for (index = 0; index < DEPTH; index = index + 1) begin : g_snoop
      ut_sched_snoop #(
          .PORT_COUNT(PORT_COUNT)
      ) u_snoop (
          .ord_i     (q_ord_q[index*ORD_W+:ORD_W]),
          .vd_valid_i(vd_valid_i),
          .vd_i      (vd_i),
          .ord_o     (q_upd_ord[index*ORD_W+:ORD_W]),
          .bad_o     (q_upd_bad[index])
      );
    end
  endgenerate

  always @(*) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      q_mark = mark(
        q_drop_q[entry],
        q_reason_q[entry*4+:4],
        q_upd_bad[entry],
        kill_i,
        ttl_on && (age(
          q_ord_q[entry*ORD_W+ORD_STAMP_LSB+:STAMP_W], stamp_i) >= ttl_i)
      );
      q_upd_drop[entry] = q_mark[4];
      q_upd_reason[entry*4+:4] = q_mark[3:0];
    end
  end

  // arriving order
  wire [ORD_W-1:0] arr_ord;
  wire arr_bad;

  ut_sched_snoop #(
      .PORT_COUNT(PORT_COUNT)
  ) u_arrive_snoop (
      .ord_i     (arrive_i),
      .vd_valid_i(vd_valid_i),
      .vd_i      (vd_i),
      .ord_o     (arr_ord),
      .bad_o     (arr_bad)
  );

  wire [15:0] arr_age = age(arrive_i[ORD_STAMP_LSB+:STAMP_W], stamp_i);
  wire [4:0] arr_mark = mark(1'b0, 4'd0, arr_bad, kill_i, ttl_on && (arr_age >= ttl_i));
  wire arr_stale = ttl_on && (arr_age > ttl_i);

  // ==========================================================================
  // Candidate for the port
  // ==========================================================================
  // The queued head was checked a cycle ahead. Only a verdict or a kill in
  // this cycle can still stop it. The age rule is exact because the stored
  // drop flag was set from the age the head has now.
  wire q_empty = (q_count_q == {COUNT_W{1'b0}});

  assign empty_o = q_empty;
  assign full_o = (q_count_q == COUNT_FULL);
  assign cand_ok_o = q_empty ? (arrive_valid_i && !arr_bad && !kill_i && !arr_stale) :
      (head_ready_o && !q_upd_bad[0] && !kill_i);
  assign cand_ord_o = q_empty ? arr_ord : q_upd_ord[0+:ORD_W];
  assign cand_session_o = q_empty ? arrive_session_i : q_session_q[0+:SESSION_W];

  assign head_drop_o = !q_empty && q_drop_q[0];
  assign head_ord_o = q_ord_q[0+:ORD_W];
  assign head_reason_o = q_reason_q[0+:4];

  // ==========================================================================
  // Pop, push and shift
  // ==========================================================================
  wire q_pop = (grant_i && !q_empty) || release_i;
  wire q_bypass = q_empty && grant_i;
  wire [COUNT_W-1:0] q_kept = q_count_q - {{(COUNT_W - 1) {1'b0}}, q_pop};
  wire q_push = arrive_valid_i && !q_bypass && (q_kept != COUNT_FULL);

  reg [DEPTH*ORD_W-1:0] q_ord_d;
  reg [DEPTH*SESSION_W-1:0] q_session_d;
  reg [DEPTH-1:0] q_drop_d;
  reg [DEPTH*4-1:0] q_reason_d;
  reg [COUNT_W-1:0] q_count_d;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (q_pop && slot < DEPTH - 1) begin
        q_ord_d[slot*ORD_W+:ORD_W]             = q_upd_ord[(slot+1)*ORD_W+:ORD_W];
        q_session_d[slot*SESSION_W+:SESSION_W] = q_session_q[(slot+1)*SESSION_W+:SESSION_W];
        q_drop_d[slot]                         = q_upd_drop[slot+1];
        q_reason_d[slot*4+:4]                  = q_upd_reason[(slot+1)*4+:4];
      end else begin
        q_ord_d[slot*ORD_W+:ORD_W]             = q_upd_ord[slot*ORD_W+:ORD_W];
        q_session_d[slot*SESSION_W+:SESSION_W] = q_session_q[slot*SESSION_W+:SESSION_W];
        q_drop_d[slot]                         = q_upd_drop[slot];
        q_reason_d[slot*4+:4]                  = q_upd_reason[slot*4+:4];
      end
      if (q_push && q_kept == slot[COUNT_W-1:0]) begin
        q_ord_d[slot*ORD_W+:ORD_W]             = arr_ord;
        q_session_d[slot*SESSION_W+:SESSION_W] = arrive_session_i;
        q_drop_d[slot]                         = arr_mark[4];
        q_reason_d[slot*4+:4]                  = arr_mark[3:0];
      end
    end
    q_count_d = q_kept + {{(COUNT_W - 1) {1'b0}}, q_push};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_count_q    <= {COUNT_W{1'b0}};
      q_drop_q     <= {DEPTH{1'b0}};
      q_reason_q   <= {(DEPTH * 4) {1'b0}};
      head_ready_o <= 1'b0;
    end else begin
      q_count_q    <= q_count_d;
      q_drop_q     <= q_drop_d;
      q_reason_q   <= q_reason_d;
      head_ready_o <= (q_count_d != {COUNT_W{1'b0}}) && !q_drop_d[0];
    end
  end

  always @(posedge clk) begin
    q_ord_q     <= q_ord_d;
    q_session_q <= q_session_d;
  end

endmodule
