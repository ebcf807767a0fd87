// ============================================================================
// ut_sched_bucket.v : frame token bucket for throttles and shares
// ============================================================================

module ut_sched_bucket (
    clk,
    rst_n,
    rate_i,
    depth_i,
    take_i,
    ok_o
);

  localparam LEVEL_W = 34;
  localparam [LEVEL_W-1:0] ONE_FRAME = 34'h0_0001_0000;

  input wire clk;
  input wire rst_n;
  input wire [31:0] rate_i;
  input wire [15:0] depth_i;
  input wire take_i;
  output reg ok_o;

  // --------------------------------------------------------------------------
  // Level
  // --------------------------------------------------------------------------
  // The take arrives a cycle after the grant, so a full bucket is held at the
  // cap plus one cycle's rate and the take comes off that level. The result
  // is the level the bucket would have had with the take at the grant, and
  // the refill stays one add deep.
  reg [LEVEL_W-1:0] bkt_level_q;

  wire bkt_off = (depth_i == 16'd0);
  wire [LEVEL_W-1:0] bkt_cap = {2'b00, depth_i, 16'h0000};
  wire [LEVEL_W-1:0] bkt_rate = {2'b00, rate_i};
  wire bkt_has_frame = (bkt_level_q[LEVEL_W-1:16] != {(LEVEL_W - 16) {1'b0}});
  wire [LEVEL_W-1:0] bkt_take = (take_i && bkt_has_frame) ? ONE_FRAME : {LEVEL_W{1'b0}};
  wire [LEVEL_W-1:0] bkt_from_level = bkt_level_q + bkt_rate - bkt_take;
  wire [LEVEL_W-1:0] bkt_from_cap = bkt_cap + bkt_rate;
  wire bkt_over = (bkt_level_q > bkt_cap);

  wire [LEVEL_W-1:0] bkt_level_d = bkt_off ? {LEVEL_W{1'b0}} : (bkt_over && !take_i) ? bkt_from_cap : bkt_from_level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bkt_level_q <= {LEVEL_W{1'b0}};
      ok_o        <= 1'b0;
    end else begin
      bkt_level_q <= bkt_level_d;
      ok_o        <= bkt_off || (bkt_level_d[LEVEL_W-1:16] != {(LEVEL_W - 16) {1'b0}});
    end
  end

endmodule
