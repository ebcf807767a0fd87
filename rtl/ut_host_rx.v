// ============================================================================
// ut_host_rx.v : host receive frame buffers and stream
// ============================================================================

module ut_host_rx (
    clk,
    rst_n,
    soft_rst_i,
    hrx_valid_i,
    hrx_beat_i,
    vd_valid_i,
    vd_i,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    drop_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam FRAME_BYTES = 2048;
  localparam LEN_W = 12;
  localparam WORD_W = 8;
  localparam ADDR_W = 9;
  localparam RAM_DEPTH = 512;
  localparam [LEN_W-1:0] LEN_LIMIT = FRAME_BYTES;
  localparam PORT_SEL_W = $clog2(UT_PORTS);
  localparam [PORT_SEL_W-1:0] LAST_PORT = UT_PORTS[PORT_SEL_W-1:0] - 1'b1;

  // recent verdicts per port, indexed by the low tag bits
  localparam VT_ENTRIES = 8;
  localparam VT_IDX_W = 3;
  localparam VT_HI_W = TAG_W - VT_IDX_W;

  localparam OUT_W = 64 + 8 + 1 + HR_W;
  localparam OUT_DEPTH = 4;
  localparam OUT_LEVEL_W = $clog2(OUT_DEPTH) + 1;

  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_IDLE = 2'd0;
  localparam [ST_W-1:0] ST_FILL = 2'd1;
  localparam [ST_W-1:0] ST_SKIP = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [UT_PORTS-1:0] soft_rst_i;
  input wire [UT_PORTS-1:0] hrx_valid_i;
  input wire [UT_PORTS*BT_W-1:0] hrx_beat_i;
  input wire [UT_PORTS-1:0] vd_valid_i;
  input wire [UT_PORTS*VD_W-1:0] vd_i;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [63:0] m_axis_tdata;
  output wire [7:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire [HR_W-1:0] m_axis_tuser;
  output reg [UT_PORTS-1:0] drop_o;

  function automatic [2:0] byte_count;
    input [BT_BE_W-1:0] be;
    byte_count = {2'b00, be[0]} + {2'b00, be[1]} + {2'b00, be[2]} + {2'b00, be[3]};
  endfunction

  // ==========================================================================
  // Read engine signals shared with the ports
  // ==========================================================================
  reg hr_send_q;
  reg [PORT_SEL_W-1:0] hr_send_port_q;
  wire hr_issue;
  wire hr_issue_last;
  wire [WORD_W-1:0] hr_issue_word;

  wire [UT_PORTS-1:0] hr_ready;
  wire [UT_PORTS-1:0] hr_head_good;
  wire [UT_PORTS*LEN_W-1:0] hr_head_len;
  wire [UT_PORTS*64-1:0] hr_rdata;

  // ==========================================================================
  // Ports
  // ==========================================================================
  genvar port;
  generate
    for (port = 0; port < UT_PORTS; port = port + 1) begin : g_port
      localparam [PORT_SEL_W-1:0] PORT_ID = port;

      wire [BT_W-1:0] beat = hrx_beat_i[port*BT_W+:BT_W];
      wire [31:0] beat_data = beat[BT_DATA_LSB+:BT_DATA_W];
      wire beat_sof = beat[BT_SOF];
      wire beat_eof = beat[BT_EOF];
      wire [TAG_W-1:0] beat_tag = beat[BT_TAG_LSB+:TAG_W];
      wire [2:0] beat_bytes = byte_count(beat[BT_BE_LSB+:BT_BE_W]);
      wire port_reset = soft_rst_i[port];
      wire take = hrx_valid_i[port] && !port_reset;

      // ----------------------------------------------------------------------
      // Buffer ring: two frames, sent in arrival order
      // ----------------------------------------------------------------------
      reg [ST_W-1:0] state_q;
      reg wr_ptr_q;
      reg rd_ptr_q;
      reg [1:0] count_q;
      reg fill_buf_q;
      reg [LEN_W-1:0] bytes_q;
      reg [31:0] low_q;
      reg [1:0] done_q;
      reg [1:0] known_q;
      reg [1:0] good_q;
      reg [2*LEN_W-1:0] len_q;
      reg [2*TAG_W-1:0] tag_q;

      wire sending = hr_send_q && (hr_send_port_q == PORT_ID);
      wire read_free = hr_issue && hr_issue_last && sending;

      // a Start in a frame restarts it in the same buffer
      wire restart = take && beat_sof && (state_q == ST_FILL);
      wire start = take && beat_sof && (state_q != ST_FILL);
      wire alloc = start && (count_q != 2'd2);
      wire no_room = start && (count_q == 2'd2);
      wire in_frame = restart || alloc || (take && !beat_sof && (state_q == ST_FILL));
      wire buf_sel = alloc ? wr_ptr_q : fill_buf_q;

      wire [LEN_W-1:0] base = (restart || alloc) ? {LEN_W{1'b0}} : bytes_q;
      wire [LEN_W:0] grown = {1'b0, base} + {{(LEN_W - 2) {1'b0}}, beat_bytes};
      wire too_long = in_frame && (grown > {1'b0, LEN_LIMIT});
      wire store = in_frame && !too_long;
      wire finish = store && beat_eof;
      wire unalloc = too_long && !alloc;

      // ----------------------------------------------------------------------
      // Beat to word assembly
      // ----------------------------------------------------------------------
      // Beats before the last are whole, so the half is bit 2 of the count.
      // A word is written when its upper half arrives or the frame ends.
      wire upper = base[2];
      wire ram_we = store && (upper || (beat_eof && (beat_bytes != 3'd0)));
      wire [ADDR_W-1:0] ram_waddr = {buf_sel, base[3+:WORD_W]};
      wire [63:0] ram_wdata = upper ? {beat_data, low_q} : {32'd0, beat_data};

      // ----------------------------------------------------------------------
      // Verdicts
      // ----------------------------------------------------------------------
      // A verdict can come before the frame leaves the parser's hold queue,
      // so recent verdicts are kept and a finished frame looks its tag up.
      reg [VT_ENTRIES-1:0] vt_valid_q;
      reg [VT_ENTRIES-1:0] vt_good_q;
      reg [VT_ENTRIES*VT_HI_W-1:0] vt_hi_q;
      wire [VD_W-1:0] verdict = vd_i[port*VD_W+:VD_W];
      wire [TAG_W-1:0] verdict_tag = verdict[VD_TAG_LSB+:TAG_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          vt_valid_q <= {VT_ENTRIES{1'b0}};
        end else if (vd_valid_i[port]) begin
          vt_valid_q[verdict_tag[VT_IDX_W-1:0]] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (vd_valid_i[port]) begin
          vt_good_q[verdict_tag[VT_IDX_W-1:0]] <= verdict[VD_GOOD];
          vt_hi_q[verdict_tag[VT_IDX_W-1:0]*VT_HI_W+:VT_HI_W] <= verdict_tag[TAG_W-1:VT_IDX_W];
        end
      end

      wire [1:0] known_fill;
      wire [1:0] known_good;
      genvar slot;
      for (slot = 0; slot < 2; slot = slot + 1) begin : g_lookup
        wire [TAG_W-1:0] own_tag = tag_q[slot*TAG_W+:TAG_W];
        wire [VT_IDX_W-1:0] index = own_tag[VT_IDX_W-1:0];
        assign known_fill[slot] = done_q[slot] && !known_q[slot] && vt_valid_q[index] &&
            (vt_hi_q[index*VT_HI_W+:VT_HI_W] == own_tag[TAG_W-1:VT_IDX_W]);
        assign known_good[slot] = vt_good_q[index];
      end

      // ----------------------------------------------------------------------
      // Frame state
      // ----------------------------------------------------------------------
      reg [1:0] count_d;
      reg wr_ptr_d;
      reg [ST_W-1:0] state_d;
      wire rd_ptr_d = rd_ptr_q ^ read_free;
      wire keep_sent = sending && !read_free;

      always @(*) begin
        count_d  = count_q;
        wr_ptr_d = wr_ptr_q;
        state_d  = state_q;
        if (port_reset) begin
          // the frame on the stream is finished, every other one is dropped
          count_d  = {1'b0, keep_sent};
          wr_ptr_d = rd_ptr_d ^ keep_sent;
          if (hrx_valid_i[port]) begin
            state_d = beat_eof ? ST_IDLE : ST_SKIP;
          end else if (state_q != ST_IDLE) begin
            state_d = ST_SKIP;
          end
        end else begin
          count_d  = count_q + {1'b0, alloc} - {1'b0, unalloc} - {1'b0, read_free};
          wr_ptr_d = wr_ptr_q ^ alloc ^ unalloc;
          if (take) begin
            if ((no_room || too_long) && !beat_eof) begin
              state_d = ST_SKIP;
            end else if (beat_eof) begin
              state_d = ST_IDLE;
            end else if (store) begin
              state_d = ST_FILL;
            end
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q      <= ST_IDLE;
          wr_ptr_q     <= 1'b0;
          rd_ptr_q     <= 1'b0;
          count_q      <= 2'd0;
          fill_buf_q   <= 1'b0;
          bytes_q      <= {LEN_W{1'b0}};
          done_q       <= 2'b00;
          known_q      <= 2'b00;
          good_q       <= 2'b00;
          drop_o[port] <= 1'b0;
        end else begin
          state_q      <= state_d;
          wr_ptr_q     <= wr_ptr_d;
          rd_ptr_q     <= rd_ptr_d;
          count_q      <= count_d;
          drop_o[port] <= no_room || too_long;
          if (alloc) begin
            fill_buf_q <= wr_ptr_q;
          end
          if (store) begin
            bytes_q <= grown[LEN_W-1:0];
          end
          if (restart || alloc) begin
            done_q[buf_sel]  <= 1'b0;
            known_q[buf_sel] <= 1'b0;
          end
          if (finish) begin
            done_q[buf_sel] <= 1'b1;
          end
          if (read_free) begin
            done_q[rd_ptr_q] <= 1'b0;
          end
          // a dropped buffer must not look finished when it is taken again
          if (port_reset) begin
            done_q <= keep_sent ? (done_q & (2'b01 << rd_ptr_q)) : 2'b00;
          end
          if (known_fill[0]) begin
            known_q[0] <= 1'b1;
            good_q[0]  <= known_good[0];
          end
          if (known_fill[1]) begin
            known_q[1] <= 1'b1;
            good_q[1]  <= known_good[1];
          end
        end
      end

      always @(posedge clk) begin
        if (store && !upper) begin
          low_q <= beat_data;
        end
        if (finish) begin
          len_q[buf_sel*LEN_W+:LEN_W] <= grown[LEN_W-1:0];
        end
        if (restart || alloc) begin
          tag_q[buf_sel*TAG_W+:TAG_W] <= beat_tag;
        end
      end

      // ----------------------------------------------------------------------
      // Frame memory
      // ----------------------------------------------------------------------
      ut_ram_1r1w #(
          .WIDTH (64),
          .DEPTH (RAM_DEPTH),
          .ADDR_W(ADDR_W)
      ) u_frames (
          .clk    (clk),
          .re_i   (hr_issue && sending),
          .raddr_i({rd_ptr_q, hr_issue_word}),
          .rdata_o(hr_rdata[port*64+:64]),
          .we_i   (ram_we),
          .waddr_i(ram_waddr),
          .wdata_i(ram_wdata)
      );

      assign hr_ready[port] = (count_q != 2'd0) && done_q[rd_ptr_q] && known_q[rd_ptr_q] &&
          !sending;
      assign hr_head_good[port] = good_q[rd_ptr_q];
      assign hr_head_len[port*LEN_W+:LEN_W] = len_q[rd_ptr_q*LEN_W+:LEN_W];
    end
  endgenerate

  // ==========================================================================
  // Round-robin frame select
  // ==========================================================================
  reg [PORT_SEL_W-1:0] hr_ptr_q;
  wire [PORT_SEL_W-1:0] hr_pick;
  wire hr_found;

  ut_rr_pick #(
      .N(UT_PORTS),
      .W(PORT_SEL_W)
  ) u_pick (
      .req_i  (hr_ready),
      .ptr_i  (hr_ptr_q),
      .pick_o (hr_pick),
      .found_o(hr_found)
  );

  wire hr_start = !hr_send_q && hr_found;

  // ==========================================================================
  // Read engine
  // ==========================================================================
  reg [WORD_W-1:0] hr_word_q;
  reg [WORD_W-1:0] hr_last_word_q;
  reg [7:0] hr_last_keep_q;
  reg hr_good_q;

  wire [LEN_W-1:0] hr_pick_len = hr_head_len[hr_pick*LEN_W+:LEN_W];
  /* verilator lint_off UNUSEDSIGNAL */  // bit 11 is zero once one is taken
  wire [LEN_W-1:0] hr_pick_len_m1 = hr_pick_len - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_W-1:0] hr_pick_last = (hr_pick_len == {LEN_W{1'b0}}) ? {WORD_W{1'b0}} :
      hr_pick_len_m1[3+:WORD_W];
  wire [2:0] hr_pick_tail = hr_pick_len[2:0];
  wire [7:0] hr_pick_keep = (hr_pick_len == {LEN_W{1'b0}}) ? 8'h00 :
      (hr_pick_tail == 3'd0) ? 8'hFF : (8'hFF >> (4'd8 - {1'b0, hr_pick_tail}));

  wire [OUT_LEVEL_W-1:0] hr_out_level;
  reg hr_inflight_q;
  wire [OUT_LEVEL_W:0] hr_out_room = {1'b0, hr_out_level} + {{OUT_LEVEL_W{1'b0}}, hr_inflight_q};

  assign hr_issue      = hr_send_q && (hr_out_room < OUT_DEPTH);
  assign hr_issue_last = (hr_word_q == hr_last_word_q);
  assign hr_issue_word = hr_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hr_send_q      <= 1'b0;
      hr_send_port_q <= {PORT_SEL_W{1'b0}};
      hr_ptr_q       <= {PORT_SEL_W{1'b0}};
      hr_word_q      <= {WORD_W{1'b0}};
      hr_inflight_q  <= 1'b0;
    end else begin
      hr_inflight_q <= hr_issue;
      if (hr_start) begin
        hr_send_q      <= 1'b1;
        hr_send_port_q <= hr_pick;
        hr_ptr_q       <= (hr_pick == LAST_PORT) ? {PORT_SEL_W{1'b0}} : hr_pick + 1'b1;
        hr_word_q      <= {WORD_W{1'b0}};
      end else if (hr_issue) begin
        hr_word_q <= hr_word_q + 1'b1;
        if (hr_issue_last) begin
          hr_send_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (hr_start) begin
      hr_last_word_q <= hr_pick_last;
      hr_last_keep_q <= hr_pick_keep;
      hr_good_q      <= hr_head_good[hr_pick];
    end
  end

  // --------------------------------------------------------------------------
  // Read data to the output queue
  // --------------------------------------------------------------------------
  reg [PORT_SEL_W-1:0] hr_rport_s1;
  reg hr_rlast_s1;
  reg [7:0] hr_rkeep_s1;
  reg hr_rgood_s1;

  always @(posedge clk) begin
    if (hr_issue) begin
      hr_rport_s1 <= hr_send_port_q;
      hr_rlast_s1 <= hr_issue_last;
      hr_rkeep_s1 <= hr_issue_last ? hr_last_keep_q : 8'hFF;
      hr_rgood_s1 <= hr_good_q;
    end
  end

  reg [HR_W-1:0] hr_ruser_s1;
  always @(*) begin
    hr_ruser_s1 = {HR_W{1'b0}};
    hr_ruser_s1[HR_PORT_LSB+:PORT_SEL_W] = hr_rport_s1;
    hr_ruser_s1[HR_GOOD] = hr_rgood_s1;
  end

  // Unused byte lanes of the last word are zeroed for the host.
  wire [63:0] hr_rword_s1 = hr_rdata[hr_rport_s1*64+:64];
  reg [63:0] hr_rmasked_s1;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      hr_rmasked_s1[lane*8+:8] = hr_rkeep_s1[lane] ? hr_rword_s1[lane*8+:8] : 8'd0;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // write ready is for the checker
  wire hr_out_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_W-1:0] hr_out_head;
  wire hr_out_valid;

  ut_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(hr_inflight_q),
      .wr_ready_o(hr_out_ready),
      .wr_data_i ({hr_ruser_s1, hr_rlast_s1, hr_rkeep_s1, hr_rmasked_s1}),
      .rd_valid_o(hr_out_valid),
      .rd_ready_i(m_axis_tready),
      .rd_data_o (hr_out_head),
      .level_o   (hr_out_level)
  );

  assign m_axis_tvalid = rst_n && hr_out_valid;
  assign m_axis_tdata  = hr_out_head[0+:64];
  assign m_axis_tkeep  = hr_out_head[64+:8];
  assign m_axis_tlast  = hr_out_head[72];
  assign m_axis_tuser  = hr_out_head[73+:HR_W];

endmodule
