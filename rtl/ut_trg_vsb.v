// ============================================================================
// ut_trg_vsb.v : frame verdict scoreboard
// ============================================================================

module ut_trg_vsb (
    clk,
    rst_n,
    fr_sof_valid_i,
    fr_sof_tag_i,
    vd_valid_i,
    vd_i,
    own_port_i,
    own_tag_i,
    own_settled_i,
    leg_new_i,
    leg_port_i,
    leg_tag_i,
    leg_settled_i,
    own_known_o,
    own_bad_o,
    leg_known_o,
    leg_bad_o,
    leg_hit_o,
    leg_hit_bad_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // Parameters
  parameter TAG_COUNT = 1 << TAG_W;

  localparam TAGS = TAG_COUNT;
  localparam TAG_INDEX_W = $clog2(TAGS);
  localparam ENTRIES = UT_FEED_PORTS * TAGS;
  localparam PORT_BITS = $clog2(UT_FEED_PORTS);

  input wire clk;
  input wire rst_n;
  input wire [UT_FEED_PORTS-1:0] fr_sof_valid_i;
  input wire [UT_FEED_PORTS*TAG_W-1:0] fr_sof_tag_i;
  input wire [UT_PORTS-1:0] vd_valid_i;
  input wire [UT_PORTS*VD_W-1:0] vd_i;
  input wire [PORT_W-1:0] own_port_i;
  input wire [TAG_W-1:0] own_tag_i;
  input wire own_settled_i;
  input wire leg_new_i;
  input wire [PORT_W-1:0] leg_port_i;
  input wire [TAG_W-1:0] leg_tag_i;
  input wire leg_settled_i;
  output reg own_known_o;
  output reg own_bad_o;
  output reg leg_known_o;
  output reg leg_bad_o;
  output wire leg_hit_o;
  output wire leg_hit_bad_o;

  integer port;
  integer tag;

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  // A Start and a verdict for one entry in the same cycle belong to two
  // frames 256 apart, so the Start wins and the entry is pending.
  reg [ENTRIES-1:0] vsb_known_q;
  reg [ENTRIES-1:0] vsb_bad_q;
  reg [ENTRIES-1:0] vsb_known_next;
  reg [ENTRIES-1:0] vsb_bad_next;

  always @* begin
    vsb_known_next = vsb_known_q;
    vsb_bad_next   = vsb_bad_q;
    for (port = 0; port < UT_FEED_PORTS; port = port + 1) begin
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        if (fr_sof_valid_i[port] &&
            fr_sof_tag_i[port*TAG_W+:TAG_INDEX_W] == tag[TAG_INDEX_W-1:0]) begin
          vsb_known_next[port*TAGS+tag] = 1'b0;
          vsb_bad_next[port*TAGS+tag]   = 1'b0;
        end else if (vd_valid_i[port] &&
                     vd_i[port*VD_W+VD_TAG_LSB+:TAG_INDEX_W] == tag[TAG_INDEX_W-1:0]) begin
          vsb_known_next[port*TAGS+tag] = 1'b1;
          vsb_bad_next[port*TAGS+tag]   = !vd_i[port*VD_W+VD_GOOD];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vsb_known_q <= {ENTRIES{1'b0}};
      vsb_bad_q   <= {ENTRIES{1'b0}};
    end else begin
      vsb_known_q <= vsb_known_next;
      vsb_bad_q   <= vsb_bad_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup with the verdicts of this cycle
  // ---------------------------------------------------------------------------
  // A settled frame was known good before its message left the arbiter and
  // can be older than 256 frames of its port, so its entry is never read.
  // The settled bit is read beside the port and tag and selects in front of
  // the output flop, which adds no stage.
  localparam [1:0] SETTLED_GOOD = 2'b10;

  function automatic [1:0] lookup;
    input [ENTRIES-1:0] known;
    input [ENTRIES-1:0] bad;
    input [PORT_W-1:0] port_number;
    input [TAG_W-1:0] tag_number;
    input hit;
    input hit_bad;
    reg [PORT_BITS+TAG_INDEX_W-1:0] index;
    begin
      index = {port_number[PORT_BITS-1:0], tag_number[TAG_INDEX_W-1:0]};
      if (port_number >= UT_FEED_PORTS) begin
        lookup = 2'b00;
      end else if (known[index]) begin
        lookup = {1'b1, bad[index]};
      end else begin
        lookup = {hit, hit_bad};
      end
    end
  endfunction

  wire vsb_own_hit;
  wire vsb_own_hit_bad;

  ut_trg_snoop u_own_snoop (
      .vd_valid_i(vd_valid_i),
      .vd_i      (vd_i),
      .port_i    (own_port_i),
      .tag_i     (own_tag_i),
      .hit_o     (vsb_own_hit),
      .bad_o     (vsb_own_hit_bad)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_known_o <= 1'b0;
      own_bad_o   <= 1'b0;
    end else begin
      {own_known_o, own_bad_o} <= own_settled_i ? SETTLED_GOOD :
          lookup(vsb_known_q, vsb_bad_q, own_port_i, own_tag_i, vsb_own_hit, vsb_own_hit_bad);
    end
  end

  // ---------------------------------------------------------------------------
  // Pending leg frame
  // ---------------------------------------------------------------------------
  // The verdict of the leg feed's last decoded frame is looked up once, when
  // that frame starts, and then taken from the bus, so a later frame with the
  // same port and tag cannot change it. Nothing is pending before the first
  // frame.
  ut_trg_snoop u_leg_snoop (
      .vd_valid_i(vd_valid_i),
      .vd_i      (vd_i),
      .port_i    (leg_port_i),
      .tag_i     (leg_tag_i),
      .hit_o     (leg_hit_o),
      .bad_o     (leg_hit_bad_o)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leg_known_o <= 1'b1;
      leg_bad_o   <= 1'b0;
    end else if (leg_new_i) begin
      {leg_known_o, leg_bad_o} <= leg_settled_i ? SETTLED_GOOD :
          lookup(vsb_known_q, vsb_bad_q, leg_port_i, leg_tag_i, leg_hit_o, leg_hit_bad_o);
    end else if (!leg_known_o) begin
      leg_known_o <= leg_hit_o;
      leg_bad_o   <= leg_hit_bad_o;
    end
  end

endmodule
