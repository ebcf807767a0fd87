// ============================================================================
// ut_host_axil.v : AXI4-Lite slave and window firewall
// ============================================================================

module ut_host_axil (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awuser,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_aruser,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    wr_en_o,
    wr_window_o,
    wr_word_o,
    wr_data_o,
    wr_strb_o,
    wr_err_i,
    wr_next_en_o,
    wr_next_window_o,
    wr_next_word_o,
    wr_next_data_o,
    wr_next_strb_o,
    rd_en_o,
    rd_window_o,
    rd_word_o,
    rd_data_i,
    fw_refused_o
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // Declared after the includes, so that the counts default to the build's.
  parameter STRAT_COUNT = UT_STRATS;
  parameter PORT_COUNT = UT_PORTS;
  localparam WIN_W = AXIL_ADDR_W - WINDOW_SHIFT;
  localparam OFFSET_W = WINDOW_SHIFT;
  localparam WORD_W = OFFSET_W - 2;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire s_axil_awvalid;
  output wire s_axil_awready;
  // Registers are word-wide, so the byte lane bits of an address are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire [AXIL_USER_W-1:0] s_axil_awuser;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [AXIL_ADDR_W-1:0] s_axil_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AXIL_USER_W-1:0] s_axil_aruser;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;

  output wire wr_en_o;
  output wire [WIN_W-1:0] wr_window_o;
  output wire [WORD_W-1:0] wr_word_o;
  output wire [31:0] wr_data_o;
  output wire [3:0] wr_strb_o;
  input wire wr_err_i;
  output wire wr_next_en_o;
  output wire [WIN_W-1:0] wr_next_window_o;
  output wire [WORD_W-1:0] wr_next_word_o;
  output wire [PORT_COUNT-1:0] wr_next_data_o;
  output wire wr_next_strb_o;
  output wire rd_en_o;
  output wire [WIN_W-1:0] rd_window_o;
  output wire [WORD_W-1:0] rd_word_o;
  input wire [31:0] rd_data_i;
  output wire [1:0] fw_refused_o;

  // ==========================================================================
  // Firewall
  // ==========================================================================
  // The global window needs the admin bit. Strategy window 1+s needs ID s,
  // and the admin bit opens no strategy window.
  function automatic window_allowed;
    input [WIN_W-1:0] window;
    input [AXIL_USER_W-1:0] user;
    begin
      if (window == {WIN_W{1'b0}}) begin
        window_allowed = user[AXIL_USER_ADMIN];
      end else if ({1'b0, window} <= STRAT_COUNT) begin
        window_allowed = (window - 1'b1) == {1'b0, user[STRAT_W-1:0]};
      end else begin
        window_allowed = 1'b0;
      end
    end
  endfunction

  // ==========================================================================
  // Write channel
  // ==========================================================================
  reg host_aw_held_q;
  reg [AXIL_ADDR_W-1:2] host_awaddr_q;
  reg [AXIL_USER_W-1:0] host_awuser_q;
  reg host_w_held_q;
  reg [31:0] host_wdata_q;
  reg [3:0] host_wstrb_q;
  reg host_bvalid_q;
  reg [1:0] host_bresp_q;

  wire host_aw_take = s_axil_awvalid && s_axil_awready;
  wire host_w_take = s_axil_wvalid && s_axil_wready;
  wire host_wr_go = host_aw_held_q && host_w_held_q && !host_bvalid_q;
  wire host_wr_allowed = window_allowed(host_awaddr_q[AXIL_ADDR_W-1:WINDOW_SHIFT], host_awuser_q);

  assign s_axil_awready = rst_n && !host_aw_held_q;
  assign s_axil_wready  = rst_n && !host_w_held_q;

  // next state of the write channels, also decoded for the early write below
  wire host_aw_held_d = host_aw_take || (host_aw_held_q && !host_wr_go);
  wire host_w_held_d = host_w_take || (host_w_held_q && !host_wr_go);
  wire host_bvalid_d = host_wr_go || (host_bvalid_q && !s_axil_bready);
  wire [AXIL_ADDR_W-1:2] host_awaddr_d = host_aw_take ? s_axil_awaddr[AXIL_ADDR_W-1:2] : host_awaddr_q;
  wire [AXIL_USER_W-1:0] host_awuser_d = host_aw_take ? s_axil_awuser : host_awuser_q;
  wire [31:0] host_wdata_d = host_w_take ? s_axil_wdata : host_wdata_q;
  wire [3:0] host_wstrb_d = host_w_take ? s_axil_wstrb : host_wstrb_q;

  // address and data holding
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_aw_held_q <= 1'b0;
      host_w_held_q  <= 1'b0;
    end else begin
      host_aw_held_q <= host_aw_held_d;
      host_w_held_q  <= host_w_held_d;
    end
  end

  always @(posedge clk) begin
    host_awaddr_q <= host_awaddr_d;
    host_awuser_q <= host_awuser_d;
    host_wdata_q  <= host_wdata_d;
    host_wstrb_q  <= host_wstrb_d;
  end

  // write response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_bvalid_q <= 1'b0;
      host_bresp_q  <= RESP_OKAY;
    end else begin
      host_bvalid_q <= host_bvalid_d;
      if (host_wr_go) begin
        host_bresp_q <= (!host_wr_allowed || wr_err_i) ? RESP_SLVERR : RESP_OKAY;
      end
    end
  end

  assign s_axil_bvalid = host_bvalid_q;
  assign s_axil_bresp  = host_bresp_q;

  assign wr_en_o       = host_wr_go && host_wr_allowed;
  assign wr_window_o   = host_awaddr_q[AXIL_ADDR_W-1:WINDOW_SHIFT];
  assign wr_word_o     = host_awaddr_q[OFFSET_W-1:2];
  assign wr_data_o     = host_wdata_q;
  assign wr_strb_o     = host_wstrb_q;

  // ==========================================================================
  // Write of the next cycle
  // ==========================================================================
  // The write that wr_en_o performs in the next cycle, decoded from the
  // channel inputs, so that a register can take it a cycle early and drive
  // its output from the flop alone. Only byte 0 is carried, which is all that
  // PORT_RESET uses.
  wire host_wr_go_d = host_aw_held_d && host_w_held_d && !host_bvalid_d;

  assign wr_next_en_o = host_wr_go_d && window_allowed(
      host_awaddr_d[AXIL_ADDR_W-1:WINDOW_SHIFT], host_awuser_d
  );
  assign wr_next_window_o = host_awaddr_d[AXIL_ADDR_W-1:WINDOW_SHIFT];
  assign wr_next_word_o = host_awaddr_d[OFFSET_W-1:2];
  assign wr_next_data_o = host_wdata_d[PORT_COUNT-1:0];
  assign wr_next_strb_o = host_wstrb_d[0];

  // ==========================================================================
  // Read channel
  // ==========================================================================
  reg host_ar_held_q;
  reg [AXIL_ADDR_W-1:2] host_araddr_q;
  reg [AXIL_USER_W-1:0] host_aruser_q;
  reg host_rd_busy_s1;
  reg host_rd_refused_s1;
  reg host_rvalid_q;
  reg [1:0] host_rresp_q;
  reg [31:0] host_rdata_q;

  wire host_ar_take = s_axil_arvalid && s_axil_arready;
  wire host_rd_go = host_ar_held_q && !host_rd_busy_s1 && !host_rvalid_q;
  wire host_rd_allowed = window_allowed(host_araddr_q[AXIL_ADDR_W-1:WINDOW_SHIFT], host_aruser_q);

  assign s_axil_arready = rst_n && !host_ar_held_q;

  // address holding and data wait
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_ar_held_q     <= 1'b0;
      host_rd_busy_s1    <= 1'b0;
      host_rd_refused_s1 <= 1'b0;
    end else begin
      if (host_ar_take) begin
        host_ar_held_q <= 1'b1;
      end else if (host_rd_go) begin
        host_ar_held_q <= 1'b0;
      end
      host_rd_busy_s1    <= host_rd_go;
      host_rd_refused_s1 <= host_rd_go && !host_rd_allowed;
    end
  end

  always @(posedge clk) begin
    if (host_ar_take) begin
      host_araddr_q <= s_axil_araddr[AXIL_ADDR_W-1:2];
      host_aruser_q <= s_axil_aruser;
    end
  end

  // read response
  // A refused read has no rd_en_o, so every register block returns 0 for it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rvalid_q <= 1'b0;
      host_rresp_q  <= RESP_OKAY;
      host_rdata_q  <= 32'd0;
    end else begin
      if (host_rd_busy_s1) begin
        host_rvalid_q <= 1'b1;
        host_rresp_q  <= host_rd_refused_s1 ? RESP_SLVERR : RESP_OKAY;
        host_rdata_q  <= rd_data_i;
      end else if (s_axil_rready) begin
        host_rvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_rvalid = host_rvalid_q;
  assign s_axil_rresp = host_rresp_q;
  assign s_axil_rdata = host_rdata_q;

  assign rd_en_o = host_rd_go && host_rd_allowed;
  assign rd_window_o = host_araddr_q[AXIL_ADDR_W-1:WINDOW_SHIFT];
  assign rd_word_o = host_araddr_q[OFFSET_W-1:2];

  // refused accesses, one bit per channel
  assign fw_refused_o = {host_rd_go && !host_rd_allowed, host_wr_go && !host_wr_allowed};

endmodule
