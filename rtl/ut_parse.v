// ============================================================================
// ut_parse.v : Ethernet, IPv4 and UDP parser with feed match
// ============================================================================

module ut_parse #(
    parameter PORT = 0
) (
    clk,
    rst_n,
    soft_rst_i,
    rx_valid_i,
    rx_beat_i,
    rx_vd_valid_i,
    rx_vd_i,
    match_group_i,
    match_udp_i,
    match_en_i,
    feed_valid_o,
    feed_beat_o,
    host_valid_o,
    host_beat_o,
    vd_valid_o,
    vd_o,
    vd_bad_o,
    drop_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire soft_rst_i;
  input wire rx_valid_i;
  input wire [BT_W-1:0] rx_beat_i;
  input wire rx_vd_valid_i;
  input wire [VD_W-1:0] rx_vd_i;
  input wire [31:0] match_group_i;
  input wire [15:0] match_udp_i;
  input wire match_en_i;
  output reg feed_valid_o;
  output reg [BT_W-1:0] feed_beat_o;
  output reg host_valid_o;
  output reg [BT_W-1:0] host_beat_o;
  output reg vd_valid_o;
  output reg [VD_W-1:0] vd_o;
  output reg vd_bad_o;
  output reg drop_o;

  // --------------------------------------------------------------------------
  // Header word positions (VLAN tag repeats the type word)
  // --------------------------------------------------------------------------
  localparam WORD_W = 4;
  localparam [WORD_W-1:0] W_FIRST = 4'd0;
  localparam [WORD_W-1:0] W_TYPE = 4'd3;
  localparam [WORD_W-1:0] W_IP_TOTAL = 4'd4;
  localparam [WORD_W-1:0] W_IP_FRAG = 4'd5;
  localparam [WORD_W-1:0] W_IP_SRC = 4'd6;
  localparam [WORD_W-1:0] W_IP_DST = 4'd7;
  localparam [WORD_W-1:0] W_IP_END = 4'd8;
  localparam [WORD_W-1:0] W_UDP_PORT = 4'd9;
  localparam [WORD_W-1:0] W_UDP_SUM = 4'd10;
  localparam [WORD_W-1:0] W_PAYLOAD = 4'd11;

  localparam ROUTE_W = 2;
  localparam [ROUTE_W-1:0] ROUTE_PENDING = 2'd0;
  localparam [ROUTE_W-1:0] ROUTE_HOST = 2'd1;
  localparam [ROUTE_W-1:0] ROUTE_FEED = 2'd2;
  localparam [ROUTE_W-1:0] ROUTE_DROP = 2'd3;

  localparam LEN_W = 16;
  localparam [15:0] TYPE_IPV4 = 16'h0800;
  localparam [15:0] TYPE_VLAN = 16'h8100;
  localparam [7:0] IP_VER_IHL = 8'h45;
  localparam [7:0] IP_PROTO_UDP = 8'd17;
  localparam [15:0] IP_HDR_BYTES = 16'd20;
  localparam [15:0] UDP_HDR_BYTES = 16'd8;
  localparam [15:0] ETH_OVERHEAD = 16'd18;
  localparam [15:0] VLAN_BYTES = 16'd4;
  localparam [15:0] MIN_FRAME = 16'd64;
  localparam [15:0] SUM_GOOD = 16'hFFFF;
  localparam HOLD_DEPTH = 16;
  localparam ROUTE_DEPTH = 4;

  // --------------------------------------------------------------------------
  // Input beat fields
  // --------------------------------------------------------------------------
  wire [BT_DATA_W-1:0] rx_data = rx_beat_i[BT_DATA_LSB+:BT_DATA_W];
  wire [BT_BE_W-1:0] rx_be = rx_beat_i[BT_BE_LSB+:BT_BE_W];
  wire rx_sof = rx_beat_i[BT_SOF];
  wire rx_eof = rx_beat_i[BT_EOF];
  wire [15:0] rx_half_lo = {rx_data[7:0], rx_data[15:8]};
  wire [15:0] rx_half_hi = {rx_data[23:16], rx_data[31:24]};

  reg pa_in_frame_q;
  reg [WORD_W-1:0] pa_word_q;
  reg pa_vlan_q;
  reg [ROUTE_W-1:0] pa_route_q;
  reg pa_ipv4_q;
  reg pa_hdr_ok_q;
  reg pa_ip_pass_q;
  reg pa_udp_q;
  reg pa_udp_full_q;
  reg pa_group_hi_q;
  reg pa_group_lo_q;
  reg pa_udp_zero_q;
  reg pa_udp_len_ok_q;
  reg pa_feed_started_q;
  reg pa_feed_done_q;
  reg [15:0] pa_ip_sum_q;
  reg [15:0] pa_udp_sum_q;
  reg [LEN_W-1:0] pa_len_q;
  reg [LEN_W-1:0] pa_exp_len_q;
  reg [LEN_W-1:0] pa_udp_exp_q;
  reg [LEN_W-1:0] pa_udp_len_q;
  reg [LEN_W-1:0] pa_left_q;

  wire pa_take = rx_valid_i && !soft_rst_i && (rx_sof || pa_in_frame_q);
  wire [WORD_W-1:0] pa_word = rx_sof ? {WORD_W{1'b0}} : pa_word_q;
  wire pa_vlan = !rx_sof && pa_vlan_q;
  wire [ROUTE_W-1:0] pa_route = rx_sof ? ROUTE_PENDING : pa_route_q;
  wire pa_ipv4 = !rx_sof && pa_ipv4_q;

  // --------------------------------------------------------------------------
  // Payload lanes
  // --------------------------------------------------------------------------
  wire pa_at_sum_word = (pa_word == W_UDP_SUM);
  wire pa_in_payload = pa_at_sum_word || (pa_word == W_PAYLOAD);
  wire [3:0] pa_left_gt;
  assign pa_left_gt[0] = (pa_left_q != 16'd0);
  assign pa_left_gt[1] = (pa_left_q[15:1] != 15'd0);
  assign pa_left_gt[2] = (pa_left_q[15:2] != 14'd0) || (pa_left_q[1:0] == 2'd3);
  assign pa_left_gt[3] = (pa_left_q[15:2] != 14'd0);

  wire [BT_BE_W-1:0] pa_payload_mask = !pa_in_payload ? 4'b0000 :
      pa_at_sum_word ? {pa_left_gt[1:0], 2'b00} : pa_left_gt;
  wire [BT_BE_W-1:0] pa_payload_be = pa_payload_mask & rx_be;
  wire [2:0] pa_payload_count = {2'b00, pa_payload_be[0]} + {2'b00, pa_payload_be[1]} +
      {2'b00, pa_payload_be[2]} + {2'b00, pa_payload_be[3]};
  wire [2:0] pa_beat_count = {2'b00, rx_be[0]} + {2'b00, rx_be[1]} + {2'b00, rx_be[2]} +
      {2'b00, rx_be[3]};
  wire [LEN_W-1:0] pa_left_next = pa_left_q - {13'd0, pa_payload_count};

  // --------------------------------------------------------------------------
  // Header checks
  // --------------------------------------------------------------------------
  reg [BT_BE_W-1:0] pa_ip_sum_be;
  reg [BT_BE_W-1:0] pa_udp_sum_be;
  always @(*) begin
    pa_ip_sum_be  = 4'b0000;
    pa_udp_sum_be = 4'b0000;
    case (pa_word)
      W_TYPE:     pa_ip_sum_be = 4'b1100;
      W_IP_TOTAL: pa_ip_sum_be = 4'b1111;
      W_IP_FRAG:  pa_ip_sum_be = 4'b1111;
      W_IP_SRC: begin
        pa_ip_sum_be  = 4'b1111;
        pa_udp_sum_be = 4'b1100;
      end
      W_IP_DST: begin
        pa_ip_sum_be  = 4'b1111;
        pa_udp_sum_be = 4'b1111;
      end
      W_IP_END: begin
        pa_ip_sum_be  = 4'b0011;
        pa_udp_sum_be = 4'b1111;
      end
      W_UDP_PORT: pa_udp_sum_be = 4'b1111;
      W_UDP_SUM:  pa_udp_sum_be = 4'b0011 | pa_payload_mask;
      default:    pa_udp_sum_be = pa_payload_mask;
    endcase
  end

  wire [15:0] pa_ip_sum_next;
  wire [15:0] pa_udp_sum_next;

  ut_csum u_ip_sum (
      .sum_i (pa_word == W_TYPE ? 16'd0 : pa_ip_sum_q),
      .data_i(rx_data),
      .be_i  (pa_ip_sum_be & rx_be),
      .sum_o (pa_ip_sum_next)
  );

  ut_csum u_udp_sum (
      .sum_i (pa_word == W_IP_SRC ? 16'd0 : pa_udp_sum_q),
      .data_i(rx_data),
      .be_i  (pa_udp_sum_be & rx_be),
      .sum_o (pa_udp_sum_next)
  );

  wire pa_type_whole = (rx_be[1:0] == 2'b11);
  wire pa_type_is_vlan = pa_type_whole && (rx_half_lo == TYPE_VLAN) && !pa_vlan;
  wire pa_type_is_ipv4 = pa_type_whole && (rx_half_lo == TYPE_IPV4);
  wire pa_frag_ok = (rx_data[5:0] == 6'd0) && (rx_data[15:8] == 8'd0);
  wire pa_ip_pass = pa_hdr_ok_q && (pa_ip_sum_next == SUM_GOOD) && (rx_be[1:0] == 2'b11);
  wire pa_port_match = match_en_i && pa_ip_pass_q && pa_udp_q && pa_group_hi_q && pa_group_lo_q &&
      (rx_half_lo == match_udp_i) && (rx_half_hi >= UDP_HDR_BYTES) && (rx_be == 4'b1111);

  // --------------------------------------------------------------------------
  // Route decision
  // --------------------------------------------------------------------------
  // A frame that ends inside its IPv4 header has failed the IPv4 checks.
  wire pa_ipv4_now = pa_ipv4 || (pa_word == W_TYPE && pa_type_is_ipv4);
  wire pa_ip_pass_now = pa_ip_pass_q || (pa_word == W_IP_END && pa_ip_pass);

  reg [ROUTE_W-1:0] pa_route_d;
  always @(*) begin
    pa_route_d = pa_route;
    if (pa_route == ROUTE_PENDING) begin
      case (pa_word)
        W_TYPE: begin
          if (!pa_type_is_vlan && !pa_type_is_ipv4) begin
            pa_route_d = ROUTE_HOST;
          end
        end
        W_IP_END: begin
          if (!pa_ip_pass) begin
            pa_route_d = ROUTE_DROP;
          end else if (!pa_udp_q) begin
            pa_route_d = ROUTE_HOST;
          end
        end
        W_UDP_PORT: pa_route_d = pa_port_match ? ROUTE_FEED : ROUTE_HOST;
        default: ;
      endcase
      if (rx_eof && pa_route_d == ROUTE_PENDING) begin
        pa_route_d = pa_ipv4_now && !pa_ip_pass_now ? ROUTE_DROP : ROUTE_HOST;
      end
    end
  end

  wire pa_decided = pa_take && (pa_route == ROUTE_PENDING) && (pa_route_d != ROUTE_PENDING);

  // --------------------------------------------------------------------------
  // Frame state
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pa_in_frame_q   <= 1'b0;
      pa_word_q       <= {WORD_W{1'b0}};
      pa_vlan_q       <= 1'b0;
      pa_route_q      <= ROUTE_PENDING;
      pa_ipv4_q       <= 1'b0;
      pa_hdr_ok_q     <= 1'b0;
      pa_ip_pass_q    <= 1'b0;
      pa_udp_q        <= 1'b0;
      pa_udp_full_q   <= 1'b0;
      pa_group_hi_q   <= 1'b0;
      pa_group_lo_q   <= 1'b0;
      pa_udp_zero_q   <= 1'b0;
      pa_udp_len_ok_q <= 1'b0;
    end else if (soft_rst_i) begin
      pa_in_frame_q <= 1'b0;
      pa_route_q    <= ROUTE_PENDING;
    end else if (pa_take) begin
      pa_in_frame_q <= !rx_eof;
      pa_route_q    <= pa_route_d;
      if (pa_word == W_TYPE && pa_type_is_vlan) begin
        pa_vlan_q <= 1'b1;
      end else begin
        pa_vlan_q <= pa_vlan;
        if (pa_word != W_PAYLOAD) begin
          pa_word_q <= pa_word + 1'b1;
        end
      end
      case (pa_word)
        W_FIRST: begin
          pa_ipv4_q     <= 1'b0;
          pa_hdr_ok_q   <= 1'b0;
          pa_ip_pass_q  <= 1'b0;
          pa_udp_q      <= 1'b0;
          pa_udp_full_q <= 1'b0;
        end
        W_TYPE: begin
          pa_ipv4_q   <= pa_type_is_ipv4;
          pa_hdr_ok_q <= pa_type_is_ipv4 && (rx_data[23:16] == IP_VER_IHL);
        end
        W_IP_FRAG: begin
          pa_hdr_ok_q <= pa_hdr_ok_q && pa_frag_ok;
          pa_udp_q    <= (rx_data[31:24] == IP_PROTO_UDP);
        end
        W_IP_DST: pa_group_hi_q <= (rx_half_hi == match_group_i[31:16]);
        W_IP_END: begin
          pa_ip_pass_q  <= pa_ip_pass;
          pa_group_lo_q <= (rx_half_lo == match_group_i[15:0]);
        end
        W_UDP_PORT:
        pa_udp_len_ok_q <= (rx_half_hi == pa_udp_exp_q) && (rx_half_hi >= UDP_HDR_BYTES);
        W_UDP_SUM: begin
          pa_udp_full_q <= 1'b1;
          pa_udp_zero_q <= (rx_half_lo == 16'd0);
        end
        default: ;
      endcase
    end
  end

  // lengths and sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pa_ip_sum_q  <= 16'd0;
      pa_udp_sum_q <= 16'd0;
      pa_len_q     <= {LEN_W{1'b0}};
      pa_exp_len_q <= {LEN_W{1'b0}};
      pa_udp_exp_q <= {LEN_W{1'b0}};
      pa_udp_len_q <= {LEN_W{1'b0}};
      pa_left_q    <= {LEN_W{1'b0}};
    end else if (pa_take) begin
      pa_ip_sum_q  <= pa_ip_sum_next;
      pa_udp_sum_q <= pa_udp_sum_next;
      pa_len_q     <= (rx_sof ? {LEN_W{1'b0}} : pa_len_q) + {13'd0, pa_beat_count};
      if (pa_word == W_IP_TOTAL) begin
        pa_exp_len_q <= rx_half_lo + (pa_vlan ? ETH_OVERHEAD + VLAN_BYTES : ETH_OVERHEAD);
        pa_udp_exp_q <= rx_half_lo - IP_HDR_BYTES;
      end
      if (pa_word == W_UDP_PORT) begin
        pa_udp_len_q <= rx_half_hi;
        pa_left_q    <= rx_half_hi - UDP_HDR_BYTES;
      end else begin
        pa_left_q <= pa_left_next;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Feed beats (stage 2)
  // --------------------------------------------------------------------------
  wire pa_feed_route = (pa_route == ROUTE_FEED);
  wire pa_feed_emit = pa_take && pa_feed_route && !pa_feed_done_q &&
      ((pa_payload_be != 4'b0000) || (rx_eof && pa_feed_started_q));
  wire pa_feed_last = rx_eof || (pa_left_next == {LEN_W{1'b0}});
  wire pa_feed_cut = soft_rst_i && pa_in_frame_q && (pa_route_q == ROUTE_FEED) &&
      pa_feed_started_q && !pa_feed_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_valid_o      <= 1'b0;
      pa_feed_started_q <= 1'b0;
      pa_feed_done_q    <= 1'b0;
    end else begin
      feed_valid_o <= pa_feed_emit || pa_feed_cut;
      if (soft_rst_i || (pa_take && rx_sof)) begin
        pa_feed_started_q <= 1'b0;
        pa_feed_done_q    <= 1'b0;
      end
      if (pa_feed_emit) begin
        pa_feed_started_q <= 1'b1;
        pa_feed_done_q    <= pa_feed_last;
      end
    end
  end

  always @(posedge clk) begin
    if (pa_feed_cut) begin
      feed_beat_o[BT_BE_LSB+:BT_BE_W] <= 4'b0000;
      feed_beat_o[BT_SOF]             <= 1'b0;
      feed_beat_o[BT_EOF]             <= 1'b1;
    end else if (pa_feed_emit) begin
      feed_beat_o[BT_DATA_LSB+:BT_DATA_W] <= rx_data;
      feed_beat_o[BT_BE_LSB+:BT_BE_W]     <= pa_payload_be;
      feed_beat_o[BT_SOF]                 <= !pa_feed_started_q;
      feed_beat_o[BT_EOF]                 <= pa_feed_last;
      feed_beat_o[BT_TAG_LSB+:TAG_W]      <= rx_beat_i[BT_TAG_LSB+:TAG_W];
    end
  end

  // --------------------------------------------------------------------------
  // Host hold queue
  // --------------------------------------------------------------------------
  // Host beats wait here until the route is known, because a frame that
  // fails the IPv4 checks or matches the feed must not reach the host. A
  // frame leaving the host path is closed with an EOF marker for the reader.
  wire pa_route_cut = soft_rst_i && pa_in_frame_q &&
      ((pa_route_q == ROUTE_PENDING) || (pa_route_q == ROUTE_HOST));
  wire pa_hold_keep = pa_take && ((pa_route == ROUTE_PENDING) || (pa_route == ROUTE_HOST));
  wire pa_hold_marker = pa_decided && (pa_route_d != ROUTE_HOST);
  wire pa_hold_wr = pa_hold_keep || pa_route_cut;
  reg [BT_W-1:0] pa_hold_beat;
  always @(*) begin
    pa_hold_beat = rx_beat_i;
    if (pa_route_cut) begin
      pa_hold_beat[BT_BE_LSB+:BT_BE_W] = 4'b0000;
      pa_hold_beat[BT_SOF] = 1'b0;
      pa_hold_beat[BT_EOF] = 1'b1;
    end else if (pa_hold_marker) begin
      pa_hold_beat[BT_EOF] = 1'b1;
    end
  end

  wire pa_route_wr = pa_decided || (pa_route_cut && pa_route_q == ROUTE_PENDING);
  wire pa_route_host = pa_decided && (pa_route_d == ROUTE_HOST);

  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire pa_hold_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire pa_hold_valid;
  wire [BT_W-1:0] pa_hold_head;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire pa_route_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire pa_route_valid;
  wire pa_route_head;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire [$clog2(HOLD_DEPTH):0] pa_hold_level;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire [$clog2(ROUTE_DEPTH):0] pa_route_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire pa_hold_pop = pa_hold_valid && pa_route_valid;

  ut_fifo #(
      .WIDTH(BT_W),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(pa_hold_wr),
      .wr_ready_o(pa_hold_ready),
      .wr_data_i (pa_hold_beat),
      .rd_valid_o(pa_hold_valid),
      .rd_ready_i(pa_hold_pop),
      .rd_data_o (pa_hold_head),
      .level_o   (pa_hold_level)
  );

  ut_fifo #(
      .WIDTH(1),
      .DEPTH(ROUTE_DEPTH)
  ) u_route (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(pa_route_wr),
      .wr_ready_o(pa_route_ready),
      .wr_data_i (pa_route_host),
      .rd_valid_o(pa_route_valid),
      .rd_ready_i(pa_hold_pop && pa_hold_head[BT_EOF]),
      .rd_data_o (pa_route_head),
      .level_o   (pa_route_level)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_valid_o <= 1'b0;
    end else begin
      host_valid_o <= pa_hold_pop && pa_route_head;
    end
  end

  always @(posedge clk) begin
    if (pa_hold_pop) begin
      host_beat_o <= pa_hold_head;
    end
  end

  // --------------------------------------------------------------------------
  // Drop pulse and verdict
  // --------------------------------------------------------------------------
  reg pa_end_q;
  reg pa_held_q;
  reg pa_held_ok_q;

  wire [15:0] pa_udp_sum_final;
  ut_csum u_pseudo_sum (
      .sum_i (pa_udp_sum_q),
      .data_i({pa_udp_len_q[7:0], pa_udp_len_q[15:8], IP_PROTO_UDP, 8'd0}),
      .be_i  (4'b1111),
      .sum_o (pa_udp_sum_final)
  );

  wire pa_pad_ok = (pa_exp_len_q < MIN_FRAME + (pa_vlan_q ? VLAN_BYTES : 16'd0)) &&
      (pa_len_q <= MIN_FRAME + (pa_vlan_q ? VLAN_BYTES : 16'd0));
  wire pa_ip_len_ok = (pa_len_q == pa_exp_len_q) || ((pa_len_q > pa_exp_len_q) && pa_pad_ok);
  wire pa_udp_ok = pa_udp_full_q && pa_udp_len_ok_q &&
      (pa_udp_zero_q || (pa_udp_sum_final == SUM_GOOD));
  // A frame dropped by the IPv4 checks keeps the receive MAC's verdict, as
  // those checks are not frame errors.
  wire pa_frame_ok = !pa_ipv4_q || !pa_ip_pass_q || (pa_ip_len_ok && (!pa_udp_q || pa_udp_ok));
  wire pa_result_ok = pa_end_q ? pa_frame_ok : (pa_held_q && pa_held_ok_q);
  wire pa_vd_good = rx_vd_i[VD_GOOD] && pa_result_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_o       <= 1'b0;
      pa_end_q     <= 1'b0;
      pa_held_q    <= 1'b0;
      pa_held_ok_q <= 1'b0;
      vd_valid_o   <= 1'b0;
      vd_o         <= {VD_W{1'b0}};
      vd_bad_o     <= 1'b0;
    end else begin
      drop_o   <= pa_decided && (pa_route_d == ROUTE_DROP);
      pa_end_q <= pa_take && rx_eof;
      if (rx_vd_valid_i) begin
        pa_held_q <= 1'b0;
      end else if (pa_end_q) begin
        pa_held_q    <= 1'b1;
        pa_held_ok_q <= pa_frame_ok;
      end
      vd_valid_o <= rx_vd_valid_i;
      vd_bad_o   <= rx_vd_valid_i && !pa_vd_good;
      if (rx_vd_valid_i) begin
        vd_o[VD_GOOD]           <= pa_vd_good;
        vd_o[VD_TAG_LSB+:TAG_W] <= rx_vd_i[VD_TAG_LSB+:TAG_W];
      end
    end
  end

endmodule
