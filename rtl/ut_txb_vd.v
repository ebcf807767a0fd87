// ============================================================================
// ut_txb_vd.v : order frame verdicts and late-fail list
// ============================================================================

module ut_txb_vd (
    clk,
    rst_n,
    take_i,
    take_order_i,
    gr_i,
    vd_valid_i,
    vd_i,
    end_i,
    abort_i,
    seq_i,
    txc_i,
    take_bad_o,
    bad_o,
    full_o,
    lf_valid_o,
    lf_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  parameter FAIL_ENTRIES = 32;

  input wire clk;
  input wire rst_n;
  input wire take_i;
  input wire take_order_i;
  /* verilator lint_off UNUSEDSIGNAL */  // only the deciding-frame fields are read here
  input wire [GR_W-1:0] gr_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [UT_PORTS-1:0] vd_valid_i;
  input wire [UT_PORTS*VD_W-1:0] vd_i;
  input wire end_i;
  input wire abort_i;
  input wire [SEQ_W-1:0] seq_i;
  input wire [STAMP_W-1:0] txc_i;
  output wire take_bad_o;
  output wire bad_o;
  output wire full_o;
  output reg lf_valid_o;
  output reg [EV_W-1:0] lf_o;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam ENTRIES = FAIL_ENTRIES;
  localparam INDEX_W = $clog2(FAIL_ENTRIES);
  localparam PAY_STRAT_LSB = 0;
  localparam PAY_MSG_LSB = PAY_STRAT_LSB + STRAT_W;
  localparam PAY_TCP_LSB = PAY_MSG_LSB + SEQ_W;
  localparam PAY_SOF_LSB = PAY_TCP_LSB + SEQ_W;
  localparam PAY_TXC_LSB = PAY_SOF_LSB + STAMP_W;
  localparam PAY_W = PAY_TXC_LSB + STAMP_W;

  // verdict of one frame on the bus this cycle: {seen, good}
  function automatic [1:0] vd_snoop;
    input [PORT_W-1:0] port;
    input [TAG_W-1:0] tag;
    input [UT_PORTS-1:0] valid;
    input [UT_PORTS*VD_W-1:0] bus;
    /* verilator lint_off UNUSEDSIGNAL */  // only the lane shifted down to 0 is read
    reg [UT_PORTS-1:0] valid_at;
    reg [UT_PORTS*VD_W-1:0] lane_at;
    /* verilator lint_on UNUSEDSIGNAL */
    reg seen;
    begin
      valid_at = valid >> port;
      lane_at = bus >> (port * VD_W);
      seen = valid_at[0] && (lane_at[VD_TAG_LSB+:TAG_W] == tag);
      vd_snoop = {seen, seen && lane_at[VD_GOOD]};
    end
  endfunction

  // ==========================================================================
  // Grant fields
  // ==========================================================================
  wire [PORT_W-1:0] vd_gr_port = gr_i[GR_ORD_LSB+ORD_PORT_LSB+:PORT_W];
  wire [TAG_W-1:0] vd_gr_tag = gr_i[GR_ORD_LSB+ORD_TAG_LSB+:TAG_W];
  wire vd_gr_known = gr_i[GR_ORD_LSB+ORD_VD_KNOWN];
  wire vd_gr_bad = gr_i[GR_ORD_LSB+ORD_VD_BAD];
  wire vd_gr_leg = gr_i[GR_ORD_LSB+ORD_LEG_DEP];
  wire [PORT_W-1:0] vd_gr_leg_port = gr_i[GR_ORD_LSB+ORD_LEG_PORT_LSB+:PORT_W];
  wire [TAG_W-1:0] vd_gr_leg_tag = gr_i[GR_ORD_LSB+ORD_LEG_TAG_LSB+:TAG_W];
  wire vd_gr_leg_known = gr_i[GR_ORD_LSB+ORD_LEG_KNOWN];
  wire vd_gr_leg_bad = gr_i[GR_ORD_LSB+ORD_LEG_BAD];

  assign take_bad_o = take_order_i &&
      ((vd_gr_known && vd_gr_bad) || (vd_gr_leg && vd_gr_leg_known && vd_gr_leg_bad));

  // ==========================================================================
  // Frame on the port
  // ==========================================================================
  reg vd_active_q;
  reg [PORT_W-1:0] vd_port_q;
  reg [TAG_W-1:0] vd_tag_q;
  reg vd_known_q;
  reg vd_bad_q;
  reg vd_leg_q;
  reg [PORT_W-1:0] vd_leg_port_q;
  reg [TAG_W-1:0] vd_leg_tag_q;
  reg vd_leg_known_q;
  reg vd_leg_bad_q;
  reg [STRAT_W-1:0] vd_strat_q;
  reg [SEQ_W-1:0] vd_msg_seq_q;
  reg [STAMP_W-1:0] vd_sof_q;

  // the bus is snooped from the grant cycle on, for the frame being granted
  wire [PORT_W-1:0] vd_cur_port = take_i ? vd_gr_port : vd_port_q;
  wire [TAG_W-1:0] vd_cur_tag = take_i ? vd_gr_tag : vd_tag_q;
  wire [PORT_W-1:0] vd_cur_leg_port = take_i ? vd_gr_leg_port : vd_leg_port_q;
  wire [TAG_W-1:0] vd_cur_leg_tag = take_i ? vd_gr_leg_tag : vd_leg_tag_q;
  wire vd_cur_known = take_i ? (vd_gr_known || !take_order_i) : vd_known_q;
  wire vd_cur_bad = take_i ? (vd_gr_known && vd_gr_bad && take_order_i) : vd_bad_q;
  wire vd_cur_leg = take_i ? (vd_gr_leg && take_order_i) : vd_leg_q;
  wire vd_cur_leg_known = take_i ? vd_gr_leg_known : vd_leg_known_q;
  wire vd_cur_leg_bad = take_i ? vd_gr_leg_bad : vd_leg_bad_q;

  wire [1:0] vd_cur_hit = vd_snoop(vd_cur_port, vd_cur_tag, vd_valid_i, vd_i);
  wire [1:0] vd_cur_leg_hit = vd_snoop(vd_cur_leg_port, vd_cur_leg_tag, vd_valid_i, vd_i);

  // a known verdict is kept, so a later frame with the same tag never changes it
  wire vd_next_known = vd_cur_known || vd_cur_hit[1];
  wire vd_next_bad = vd_cur_known ? vd_cur_bad : (vd_cur_hit[1] && !vd_cur_hit[0]);
  wire vd_next_leg_known = vd_cur_leg_known || vd_cur_leg_hit[1];
  wire vd_next_leg_bad = vd_cur_leg_known ? vd_cur_leg_bad :
      (vd_cur_leg_hit[1] && !vd_cur_leg_hit[0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vd_active_q    <= 1'b0;
      vd_known_q     <= 1'b1;
      vd_bad_q       <= 1'b0;
      vd_leg_q       <= 1'b0;
      vd_leg_known_q <= 1'b1;
      vd_leg_bad_q   <= 1'b0;
    end else begin
      if (take_i) begin
        vd_active_q <= 1'b1;
      end else if (end_i || abort_i) begin
        vd_active_q <= 1'b0;
      end
      vd_known_q     <= vd_next_known;
      vd_bad_q       <= vd_next_bad;
      vd_leg_q       <= vd_cur_leg;
      vd_leg_known_q <= vd_next_leg_known;
      vd_leg_bad_q   <= vd_next_leg_bad;
    end
  end

  always @(posedge clk) begin
    if (take_i) begin
      vd_port_q     <= vd_gr_port;
      vd_tag_q      <= vd_gr_tag;
      vd_leg_port_q <= vd_gr_leg_port;
      vd_leg_tag_q  <= vd_gr_leg_tag;
      vd_strat_q    <= gr_i[GR_ORD_LSB+ORD_STRAT_LSB+:STRAT_W];
      vd_msg_seq_q  <= gr_i[GR_ORD_LSB+ORD_SEQ_LSB+:SEQ_W];
      vd_sof_q      <= gr_i[GR_ORD_LSB+ORD_SOF_LSB+:STAMP_W];
    end
  end

  assign bad_o = vd_active_q && (vd_bad_q || (vd_leg_q && vd_leg_bad_q));

  // ==========================================================================
  // Late-fail list
  // ==========================================================================
  // A frame that ends with a verdict still open takes a free entry. Every
  // entry snoops the bus for its own frames, retires on good verdicts and
  // waits for the event read-out on a bad one.
  wire vd_end_bad = (vd_next_known && vd_next_bad) ||
      (vd_cur_leg && vd_next_leg_known && vd_next_leg_bad);
  wire vd_end_open = !vd_next_known || (vd_cur_leg && !vd_next_leg_known);
  wire vd_push = end_i && vd_active_q && (vd_end_bad || vd_end_open);

  reg [ENTRIES-1:0] lf_valid_q;
  reg [ENTRIES-1:0] lf_fail_q;
  reg [ENTRIES-1:0] lf_known_q;
  reg [ENTRIES-1:0] lf_leg_q;
  reg [ENTRIES-1:0] lf_leg_known_q;
  reg [PORT_W-1:0] lf_port_q[0:ENTRIES-1];
  reg [TAG_W-1:0] lf_tag_q[0:ENTRIES-1];
  reg [PORT_W-1:0] lf_leg_port_q[0:ENTRIES-1];
  reg [TAG_W-1:0] lf_leg_tag_q[0:ENTRIES-1];

  // lowest free entry and lowest failed entry
  reg [INDEX_W-1:0] lf_free_index;
  reg [INDEX_W-1:0] lf_fail_index;
  reg lf_fail_any;
  integer entry;

  always @(*) begin
    lf_free_index = {INDEX_W{1'b0}};
    lf_fail_index = {INDEX_W{1'b0}};
    lf_fail_any   = 1'b0;
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (!lf_valid_q[entry]) begin
        lf_free_index = entry[INDEX_W-1:0];
      end
      if (lf_fail_q[entry]) begin
        lf_fail_index = entry[INDEX_W-1:0];
        lf_fail_any   = 1'b1;
      end
    end
  end

  assign full_o = &lf_valid_q;

  // entry snoop
  reg [ENTRIES-1:0] lf_hit_bad;
  reg [ENTRIES-1:0] lf_next_known;
  reg [ENTRIES-1:0] lf_next_leg_known;
  reg [1:0] lf_hit;
  reg [1:0] lf_leg_hit;

  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      lf_hit = vd_snoop(lf_port_q[entry], lf_tag_q[entry], vd_valid_i, vd_i);
      lf_leg_hit = vd_snoop(lf_leg_port_q[entry], lf_leg_tag_q[entry], vd_valid_i, vd_i);
      lf_hit[1] = lf_hit[1] && !lf_known_q[entry];
      lf_leg_hit[1] = lf_leg_hit[1] && lf_leg_q[entry] && !lf_leg_known_q[entry];
      lf_hit_bad[entry] = lf_valid_q[entry] &&
          ((lf_hit[1] && !lf_hit[0]) || (lf_leg_hit[1] && !lf_leg_hit[0]));
      lf_next_known[entry] = lf_known_q[entry] || lf_hit[1];
      lf_next_leg_known[entry] = lf_leg_known_q[entry] || lf_leg_hit[1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_valid_q     <= {ENTRIES{1'b0}};
      lf_fail_q      <= {ENTRIES{1'b0}};
      lf_known_q     <= {ENTRIES{1'b0}};
      lf_leg_q       <= {ENTRIES{1'b0}};
      lf_leg_known_q <= {ENTRIES{1'b0}};
    end else begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (vd_push && (lf_free_index == entry[INDEX_W-1:0]) && !lf_valid_q[entry]) begin
          lf_valid_q[entry]     <= 1'b1;
          lf_fail_q[entry]      <= vd_end_bad;
          lf_known_q[entry]     <= vd_next_known;
          lf_leg_q[entry]       <= vd_cur_leg;
          lf_leg_known_q[entry] <= vd_next_leg_known;
        end else if (lf_fail_any && (lf_fail_index == entry[INDEX_W-1:0])) begin
          lf_valid_q[entry] <= 1'b0;
          lf_fail_q[entry]  <= 1'b0;
        end else if (lf_valid_q[entry] && !lf_fail_q[entry]) begin
          lf_known_q[entry]     <= lf_next_known[entry];
          lf_leg_known_q[entry] <= lf_next_leg_known[entry];
          if (lf_hit_bad[entry]) begin
            lf_fail_q[entry] <= 1'b1;
          end else if (lf_next_known[entry] && (!lf_leg_q[entry] || lf_next_leg_known[entry])) begin
            lf_valid_q[entry] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (vd_push && (lf_free_index == entry[INDEX_W-1:0]) && !lf_valid_q[entry]) begin
        lf_port_q[entry]     <= vd_port_q;
        lf_tag_q[entry]      <= vd_tag_q;
        lf_leg_port_q[entry] <= vd_leg_port_q;
        lf_leg_tag_q[entry]  <= vd_leg_tag_q;
      end
    end
  end

  // ==========================================================================
  // Event read-out
  // ==========================================================================
  wire [PAY_W-1:0] lf_pay_wdata;
  wire [PAY_W-1:0] lf_pay_rdata;
  reg lf_read_q;

  assign lf_pay_wdata[PAY_STRAT_LSB+:STRAT_W] = vd_strat_q;
  assign lf_pay_wdata[PAY_MSG_LSB+:SEQ_W]     = vd_msg_seq_q;
  assign lf_pay_wdata[PAY_TCP_LSB+:SEQ_W]     = seq_i;
  assign lf_pay_wdata[PAY_SOF_LSB+:STAMP_W]   = vd_sof_q;
  assign lf_pay_wdata[PAY_TXC_LSB+:STAMP_W]   = txc_i;

  ut_ram_1r1w #(
      .WIDTH (PAY_W),
      .DEPTH (ENTRIES),
      .ADDR_W(INDEX_W)
  ) u_payload (
      .clk    (clk),
      .re_i   (lf_fail_any),
      .raddr_i(lf_fail_index),
      .rdata_o(lf_pay_rdata),
      .we_i   (vd_push),
      .waddr_i(lf_free_index),
      .wdata_i(lf_pay_wdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_read_q  <= 1'b0;
      lf_valid_o <= 1'b0;
      lf_o       <= {EV_W{1'b0}};
    end else begin
      lf_read_q  <= lf_fail_any;
      lf_valid_o <= lf_read_q;
      if (lf_read_q) begin
        lf_o                        <= {EV_W{1'b0}};
        lf_o[EV_TYPE_LSB+:4]        <= EV_LATEFAIL;
        lf_o[EV_STRAT_LSB+:STRAT_W] <= lf_pay_rdata[PAY_STRAT_LSB+:STRAT_W];
        lf_o[EV_SEQ_LSB+:SEQ_W]     <= lf_pay_rdata[PAY_MSG_LSB+:SEQ_W];
        lf_o[EV_LF_TCPSEQ_LSB+:SEQ_W] <= lf_pay_rdata[PAY_TCP_LSB+:SEQ_W];
        lf_o[EV_SOF_LSB+:STAMP_W]   <= lf_pay_rdata[PAY_SOF_LSB+:STAMP_W];
        lf_o[EV_TXC_LSB+:STAMP_W]   <= lf_pay_rdata[PAY_TXC_LSB+:STAMP_W];
      end
    end
  end

endmodule
