// ============================================================================
// ut_sched_arb.v : deficit round robin and host share of one port
// ============================================================================

module ut_sched_arb #(
    parameter N = 8
) (
    clk,
    rst_n,
    enable_i,
    req_i,
    rounds_i,
    host_valid_i,
    grant_o,
    grant_valid_o,
    host_grant_o,
    decided_o,
    won_o,
    passed_o,
    extra_o
);

  localparam ROUNDS = 4;
  localparam [1:0] HOST_EVERY = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire enable_i;
  input wire [N-1:0] req_i;
  input wire [N*ROUNDS-1:0] rounds_i;
  input wire host_valid_i;
  output wire [N-1:0] grant_o;
  output wire grant_valid_o;
  output wire host_grant_o;
  output reg decided_o;
  output reg [N-1:0] won_o;
  output reg [N-1:0] passed_o;
  output reg [1:0] extra_o;

  // ==========================================================================
  // Fewest rounds to a full frame of credit
  // ==========================================================================
  // Each requester's rounds come registered. The port takes the smallest
  // number among its requesters, as if its pointer had gone round that many
  // times, and the first such requester from the pointer wins.
  reg [N*ROUNDS-1:0] arb_class;
  reg [ROUNDS-2:0] arb_class_any;
  integer strat;
  integer round;

  always @(*) begin
    for (round = 0; round < ROUNDS; round = round + 1) begin
      for (strat = 0; strat < N; strat = strat + 1) begin
        arb_class[round*N+strat] = req_i[strat] && rounds_i[strat*ROUNDS+round];
      end
    end
    for (round = 0; round < ROUNDS - 1; round = round + 1) begin
      arb_class_any[round] = (arb_class[round*N+:N] != {N{1'b0}});
    end
  end

  reg [N-1:0] arb_pool;
  reg [  1:0] arb_extra;

  always @(*) begin
    if (arb_class_any[0]) begin
      arb_pool  = arb_class[0+:N];
      arb_extra = 2'd0;
    end else if (arb_class_any[1]) begin
      arb_pool  = arb_class[N+:N];
      arb_extra = 2'd1;
    end else if (arb_class_any[2]) begin
      arb_pool  = arb_class[2*N+:N];
      arb_extra = 2'd2;
    end else begin
      arb_pool  = arb_class[3*N+:N];
      arb_extra = 2'd3;
    end
  end

  // --------------------------------------------------------------------------
  // First at or after the pointer
  // --------------------------------------------------------------------------
  reg [N-1:0] arb_ahead_q;

  wire [N-1:0] arb_upper = arb_pool & arb_ahead_q;
  wire arb_wrap = (arb_upper == {N{1'b0}});
  wire [N-1:0] arb_range = arb_wrap ? arb_pool : arb_upper;
  wire [N-1:0] arb_pick = arb_range & (~arb_range + 1'b1);
  wire [N-1:0] arb_below = arb_pick - 1'b1;
  wire [N-1:0] arb_passed = arb_wrap ? (arb_ahead_q | arb_below) : (arb_ahead_q & arb_below);

  // ==========================================================================
  // Host share
  // ==========================================================================
  reg [1:0] arb_streak_q;

  wire arb_any = (req_i != {N{1'b0}});

  assign host_grant_o = enable_i && host_valid_i && (!arb_any || arb_streak_q == HOST_EVERY);
  assign grant_valid_o = enable_i && arb_any && !host_grant_o;
  assign grant_o = grant_valid_o ? arb_pick : {N{1'b0}};

  // ==========================================================================
  // Decision registers
  // ==========================================================================
  // Pointer and streak move a cycle after the decision. The port cannot
  // grant in that cycle because its grant register is still full.
  reg host_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_o <= 1'b0;
      host_q    <= 1'b0;
      won_o     <= {N{1'b0}};
      passed_o  <= {N{1'b0}};
      extra_o   <= 2'd0;
    end else begin
      decided_o <= grant_valid_o;
      host_q    <= host_grant_o;
      won_o     <= grant_o;
      passed_o  <= grant_valid_o ? arb_passed : {N{1'b0}};
      extra_o   <= arb_extra;
    end
  end

  wire [N-1:0] arb_won_below = won_o - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_ahead_q  <= {N{1'b1}};
      arb_streak_q <= 2'd0;
    end else begin
      if (decided_o) begin
        arb_ahead_q <= won_o[N-1] ? {N{1'b1}} : ~(arb_won_below | won_o);
      end
      if (host_q) begin
        arb_streak_q <= 2'd0;
      end else if (decided_o && arb_streak_q != HOST_EVERY) begin
        arb_streak_q <= arb_streak_q + 2'd1;
      end
    end
  end

endmodule
