// ============================================================================
// ut_trg_vsb.v : frame verdict scoreboard and leg frame tracking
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
    leg_mh_valid_i,
    leg_mh_i,
    own_known_o,
    own_bad_o,
    leg_dep_o,
    leg_port_o,
    leg_tag_o,
    leg_known_o,
    leg_bad_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam TAGS = 1 << TAG_W;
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
  /* verilator lint_off UNUSEDSIGNAL */  // only the frame fields, and none in the quote build
  input wire leg_mh_valid_i;
  input wire [MH_W-1:0] leg_mh_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg own_known_o;
  output reg own_bad_o;
  output wire leg_dep_o;
  output wire [PORT_W-1:0] leg_port_o;
  output wire [TAG_W-1:0] leg_tag_o;
  output wire leg_known_o;
  output wire leg_bad_o;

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
        if (fr_sof_valid_i[port] && fr_sof_tag_i[port*TAG_W+:TAG_W] == tag[TAG_W-1:0]) begin
          vsb_known_next[port*TAGS+tag] = 1'b0;
          vsb_bad_next[port*TAGS+tag]   = 1'b0;
        end else if (vd_valid_i[port] && vd_i[port*VD_W+VD_TAG_LSB+:TAG_W] == tag[TAG_W-1:0]) begin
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
  function automatic [1:0] lookup;
    input [ENTRIES-1:0] known;
    input [ENTRIES-1:0] bad;
    input [PORT_W-1:0] port_number;
    input [TAG_W-1:0] tag_number;
    input hit;
    input hit_bad;
    reg [PORT_BITS+TAG_W-1:0] index;
    begin
      index = {port_number[PORT_BITS-1:0], tag_number};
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
      {own_known_o, own_bad_o} <=
          lookup(vsb_known_q, vsb_bad_q, own_port_i, own_tag_i, vsb_own_hit, vsb_own_hit_bad);
    end
  end

  // ---------------------------------------------------------------------------
  // Leg frame
  // ---------------------------------------------------------------------------
  // The arbiter decides no packet while a decoded one waits for its verdict,
  // so the leg feed's latest decoded frame is the only one whose values in
  // the leg mirror can still turn out bad. It stays tracked after the leg
  // decoder goes idle, and its verdict is kept once seen, because a later
  // frame on its port reuses the tag.
  generate
    if (UT_SPREAD != 0) begin : g_leg
      reg leg_seen_q;
      reg [PORT_W-1:0] leg_port_q;
      reg [TAG_W-1:0] leg_tag_q;
      reg leg_known_q;
      reg leg_bad_q;
      reg leg_dep_s6;
      reg [PORT_W-1:0] leg_port_s6;
      reg [TAG_W-1:0] leg_tag_s6;
      reg leg_known_s6;
      reg leg_bad_s6;
      wire [PORT_W-1:0] leg_mh_port = leg_mh_i[MH_PORT_LSB+:PORT_W];
      wire [TAG_W-1:0] leg_mh_tag = leg_mh_i[MH_TAG_LSB+:TAG_W];
      wire leg_hit;
      wire leg_hit_bad;
      wire leg_mh_hit;
      wire leg_mh_hit_bad;

      ut_trg_snoop u_leg_snoop (
          .vd_valid_i(vd_valid_i),
          .vd_i      (vd_i),
          .port_i    (leg_port_q),
          .tag_i     (leg_tag_q),
          .hit_o     (leg_hit),
          .bad_o     (leg_hit_bad)
      );

      ut_trg_snoop u_leg_mh_snoop (
          .vd_valid_i(vd_valid_i),
          .vd_i      (vd_i),
          .port_i    (leg_mh_port),
          .tag_i     (leg_mh_tag),
          .hit_o     (leg_mh_hit),
          .bad_o     (leg_mh_hit_bad)
      );

      wire leg_known_now = leg_known_q || leg_hit;
      wire leg_bad_now = leg_known_q ? leg_bad_q : leg_hit_bad;

      // tracked frame and its verdict
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          leg_seen_q  <= 1'b0;
          leg_port_q  <= {PORT_W{1'b0}};
          leg_tag_q   <= {TAG_W{1'b0}};
          leg_known_q <= 1'b0;
          leg_bad_q   <= 1'b0;
        end else if (leg_mh_valid_i) begin
          leg_seen_q <= 1'b1;
          leg_port_q <= leg_mh_port;
          leg_tag_q  <= leg_mh_tag;
          if (leg_seen_q && leg_mh_port == leg_port_q && leg_mh_tag == leg_tag_q) begin
            leg_known_q <= leg_known_now;
            leg_bad_q   <= leg_bad_now;
          end else begin
            {leg_known_q, leg_bad_q} <= lookup(
                vsb_known_q, vsb_bad_q, leg_mh_port, leg_mh_tag, leg_mh_hit, leg_mh_hit_bad
            );
          end
        end else begin
          leg_known_q <= leg_known_now;
          leg_bad_q   <= leg_bad_now;
        end
      end

      // an order depends on the frame unless it is already known good
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          leg_dep_s6   <= 1'b0;
          leg_port_s6  <= {PORT_W{1'b0}};
          leg_tag_s6   <= {TAG_W{1'b0}};
          leg_known_s6 <= 1'b0;
          leg_bad_s6   <= 1'b0;
        end else begin
          leg_dep_s6   <= leg_seen_q && !(leg_known_now && !leg_bad_now);
          leg_port_s6  <= leg_port_q;
          leg_tag_s6   <= leg_tag_q;
          leg_known_s6 <= leg_known_now;
          leg_bad_s6   <= leg_bad_now;
        end
      end

      assign leg_dep_o   = leg_dep_s6;
      assign leg_port_o  = leg_port_s6;
      assign leg_tag_o   = leg_tag_s6;
      assign leg_known_o = leg_known_s6;
      assign leg_bad_o   = leg_bad_s6;
    end else begin : g_no_leg
      assign leg_dep_o   = 1'b0;
      assign leg_port_o  = {PORT_W{1'b0}};
      assign leg_tag_o   = {TAG_W{1'b0}};
      assign leg_known_o = 1'b0;
      assign leg_bad_o   = 1'b0;
    end
  endgenerate

endmodule
