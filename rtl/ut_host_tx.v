// ============================================================================
// ut_host_tx.v : host transmit stream split by line port
// ============================================================================

module ut_host_tx (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tuser,
    hs_valid_o,
    hs_data_o,
    hs_keep_o,
    hs_last_o,
    hs_user_o,
    hs_ready_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [63:0] s_axis_tdata;
  input wire [7:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire [15:0] s_axis_tuser;
  output wire [UT_PORTS-1:0] hs_valid_o;
  output wire [63:0] hs_data_o;
  output wire [7:0] hs_keep_o;
  output wire hs_last_o;
  output wire [HT_W-1:0] hs_user_o;
  input wire [UT_PORTS-1:0] hs_ready_i;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam SESSIONS_PER_PORT = UT_SESSIONS / UT_ORDER_PORTS;
  localparam SESSION_SHIFT = $clog2(SESSIONS_PER_PORT);
  localparam ORDER_SEL_W = SESSION_W - SESSION_SHIFT;
  localparam SEL_W = PORT_W + 1;
  localparam [SEL_W-1:0] FIRST_ORDER_PORT = UT_FEED_PORTS;
  localparam [SEL_W-1:0] PORT_COUNT = UT_PORTS;
  localparam BEAT_W = 64 + 8 + 1 + HT_W;

  // ==========================================================================
  // Port select
  // ==========================================================================
  // The port is taken from the first beat and held to the frame's last beat.
  reg ht_in_frame_q;
  reg [SEL_W-1:0] ht_port_q;

  wire [ORDER_SEL_W-1:0] ht_order_index = s_axis_tuser[HT_SESSION_LSB+SESSION_SHIFT+:ORDER_SEL_W];
  wire [SEL_W-1:0] ht_session_port = FIRST_ORDER_PORT +
      {{(SEL_W - ORDER_SEL_W) {1'b0}}, ht_order_index};
  wire [SEL_W-1:0] ht_line_port = {1'b0, s_axis_tuser[HT_PORT_LSB+:PORT_W]};
  wire [SEL_W-1:0] ht_first_port = s_axis_tuser[HT_ON_SESSION] ? ht_session_port : ht_line_port;
  wire [SEL_W-1:0] ht_port = ht_in_frame_q ? ht_port_q : ht_first_port;
  wire ht_accept = s_axis_tvalid && s_axis_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ht_in_frame_q <= 1'b0;
      ht_port_q     <= {SEL_W{1'b0}};
    end else if (ht_accept) begin
      ht_in_frame_q <= !s_axis_tlast;
      ht_port_q     <= ht_port;
    end
  end

  // A frame for a port that does not exist is taken and dropped, so its
  // beats select no port.
  reg [UT_PORTS-1:0] ht_port_select;
  integer port;

  always @(*) begin
    ht_port_select = {UT_PORTS{1'b0}};
    for (port = 0; port < UT_PORTS; port = port + 1) begin
      if (ht_port == port[SEL_W-1:0]) begin
        ht_port_select[port] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Output register and skid entry
  // ==========================================================================
  // s_axis_tready comes from the skid entry alone, so hs_ready_i reaches the
  // host stream through flops only.
  reg [UT_PORTS-1:0] ht_out_valid_q;
  reg [BEAT_W-1:0] ht_out_beat_q;
  reg [UT_PORTS-1:0] ht_skid_valid_q;
  reg [BEAT_W-1:0] ht_skid_beat_q;

  wire ht_out_free = ((ht_out_valid_q & ~hs_ready_i) == {UT_PORTS{1'b0}});
  wire ht_skid_full = (ht_skid_valid_q != {UT_PORTS{1'b0}});
  wire [UT_PORTS-1:0] ht_in_valid = ht_accept ? ht_port_select : {UT_PORTS{1'b0}};
  wire [BEAT_W-1:0] ht_in_beat = {s_axis_tuser[HT_W-1:0], s_axis_tlast, s_axis_tkeep, s_axis_tdata};

  assign s_axis_tready = rst_n && !ht_skid_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ht_out_valid_q  <= {UT_PORTS{1'b0}};
      ht_skid_valid_q <= {UT_PORTS{1'b0}};
    end else if (ht_out_free) begin
      ht_out_valid_q  <= ht_skid_full ? ht_skid_valid_q : ht_in_valid;
      ht_skid_valid_q <= {UT_PORTS{1'b0}};
    end else if (!ht_skid_full) begin
      ht_skid_valid_q <= ht_in_valid;
    end
  end

  always @(posedge clk) begin
    if (ht_out_free) begin
      ht_out_beat_q <= ht_skid_full ? ht_skid_beat_q : ht_in_beat;
    end
    if (!ht_out_free && !ht_skid_full) begin
      ht_skid_beat_q <= ht_in_beat;
    end
  end

  assign hs_valid_o = ht_out_valid_q;
  assign {hs_user_o, hs_last_o, hs_keep_o, hs_data_o} = ht_out_beat_q;

endmodule
