// ============================================================================
// tb_wrap.sv : shared wrapper unit test
// ============================================================================

module tb_wrap;

  localparam WIDTH = 16;
  localparam DEPTH = 32;
  localparam ADDR_W = 5;
  localparam FIFO_DEPTH = 4;
  localparam CYCLES = 20000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;

  // --------------------------------------------------------------------------
  // Devices under test
  // --------------------------------------------------------------------------
  reg              p_en, p_we;
  reg [ADDR_W-1:0] p_addr;
  reg [ WIDTH-1:0] p_wdata;
  wire [WIDTH-1:0] p_rdata;

  ut_ram_1p #(.WIDTH(WIDTH), .DEPTH(DEPTH), .ADDR_W(ADDR_W)) u_ram_1p (
      .clk    (clk),
      .en_i   (p_en),
      .we_i   (p_we),
      .addr_i (p_addr),
      .wdata_i(p_wdata),
      .rdata_o(p_rdata)
  );

  reg              d_re, d_we;
  reg [ADDR_W-1:0] d_raddr, d_waddr;
  reg [ WIDTH-1:0] d_wdata;
  wire [WIDTH-1:0] d_rdata;

  ut_ram_1r1w #(.WIDTH(WIDTH), .DEPTH(DEPTH), .ADDR_W(ADDR_W)) u_ram_1r1w (
      .clk    (clk),
      .re_i   (d_re),
      .raddr_i(d_raddr),
      .rdata_o(d_rdata),
      .we_i   (d_we),
      .waddr_i(d_waddr),
      .wdata_i(d_wdata)
  );

  reg             f_wr_valid, f_rd_ready;
  reg [WIDTH-1:0] f_wr_data;
  wire            f_wr_ready, f_rd_valid;
  wire [WIDTH-1:0] f_rd_data;
  wire [$clog2(FIFO_DEPTH):0] f_level;

  ut_fifo #(.WIDTH(WIDTH), .DEPTH(FIFO_DEPTH)) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(f_wr_valid),
      .wr_ready_o(f_wr_ready),
      .wr_data_i (f_wr_data),
      .rd_valid_o(f_rd_valid),
      .rd_ready_i(f_rd_ready),
      .rd_data_o (f_rd_data),
      .level_o   (f_level)
  );

  reg  s_rst_n_in;
  wire s_rst_n_out;

  ut_rst_sync u_rst_sync (
      .clk    (clk),
      .rst_n_i(s_rst_n_in),
      .rst_n_o(s_rst_n_out)
  );

  reg  [31:0] c_crc_in, c_data;
  reg  [ 2:0] c_count;
  wire [31:0] c_crc_out;

  ut_crc32 u_crc32 (
      .crc_i  (c_crc_in),
      .data_i (c_data),
      .count_i(c_count),
      .crc_o  (c_crc_out)
  );

  reg  [15:0] k_sum_in;
  reg  [31:0] k_data;
  reg  [ 3:0] k_be;
  wire [15:0] k_sum_out;

  ut_csum u_csum (
      .sum_i (k_sum_in),
      .data_i(k_data),
      .be_i  (k_be),
      .sum_o (k_sum_out)
  );

  // --------------------------------------------------------------------------
  // Reference functions
  // --------------------------------------------------------------------------
  function automatic [31:0] ref_crc(input [31:0] crc, input [31:0] data, input int count);
    reg [31:0] value;
    value = crc;
    for (int lane = 0; lane < count; lane++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if ((value[0] ^ data[lane*8+bit_index]) == 1'b1) value = (value >> 1) ^ 32'hEDB88320;
        else value = value >> 1;
      end
    end
    return value;
  endfunction

  function automatic [15:0] ref_csum(input [15:0] sum, input [31:0] data, input [3:0] be);
    int total;
    total = sum;
    total += {be[0] ? data[7:0] : 8'd0, be[1] ? data[15:8] : 8'd0};
    total += {be[2] ? data[23:16] : 8'd0, be[3] ? data[31:24] : 8'd0};
    while (total > 16'hFFFF) total = (total & 16'hFFFF) + (total >> 16);
    return total[15:0];
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // --------------------------------------------------------------------------
  // Combinational blocks
  // --------------------------------------------------------------------------
  task automatic check_crc_csum();
    reg [31:0] crc;
    byte unsigned frame[$];
    // known value: CRC-32 of "123456789" is 0xCBF43926
    crc = 32'hFFFFFFFF;
    c_crc_in = crc; c_data = "4321"; c_count = 4; #1 crc = c_crc_out;
    c_crc_in = crc; c_data = "8765"; c_count = 4; #1 crc = c_crc_out;
    c_crc_in = crc; c_data = {24'd0, "9"}; c_count = 1; #1 crc = c_crc_out;
    if (~crc != 32'hCBF43926) fail($sformatf("crc check value %08x", ~crc));
    for (int trial = 0; trial < 2000; trial++) begin
      c_crc_in = $urandom; c_data = $urandom; c_count = $urandom_range(0, 4);
      k_sum_in = $urandom; k_data = $urandom; k_be = $urandom;
      #1;
      if (c_crc_out != ref_crc(c_crc_in, c_data, c_count)) fail("crc random");
      if (k_sum_out != ref_csum(k_sum_in, k_data, k_be)) fail("csum random");
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequential blocks against models
  // --------------------------------------------------------------------------
  reg [WIDTH-1:0] model_1p[DEPTH];
  reg [WIDTH-1:0] model_1r1w[DEPTH];
  bit             known_1p[DEPTH];
  bit             known_1r1w[DEPTH];
  reg [WIDTH-1:0] expect_p, expect_d;
  bit             expect_p_valid, expect_d_valid;
  reg [WIDTH-1:0] fifo_model[$];
  int             fifo_pops = 0;
  int             sync_count = 0;

  initial begin
    p_en = 0; p_we = 0; p_addr = 0; p_wdata = 0;
    d_re = 0; d_we = 0; d_raddr = 0; d_waddr = 0; d_wdata = 0;
    f_wr_valid = 0; f_rd_ready = 0; f_wr_data = 0;
    s_rst_n_in = 0;
    check_crc_csum();
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLES + 100) begin
      $display("ERROR watchdog");
      $fatal(1, "tb_wrap watchdog");
    end
  end

  // stimulus and checks, sampled after each edge
  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      // one-port RAM: read data next cycle, unchanged by writes
      if (p_en && !p_we) begin
        expect_p_valid = known_1p[p_addr];
        expect_p = model_1p[p_addr];
      end
      if (p_en && p_we) begin
        model_1p[p_addr] = p_wdata;
        known_1p[p_addr] = 1'b1;
      end
      if (expect_p_valid && p_rdata !== expect_p) fail("ram_1p read data");
      p_en = $urandom_range(0, 3) != 0;
      p_we = $urandom_range(0, 1);
      p_addr = $urandom_range(0, DEPTH - 1);
      p_wdata = $urandom;

      // 1R1W RAM: read of an address written in the same cycle gives old data
      if (d_re) begin
        expect_d_valid = known_1r1w[d_raddr];
        expect_d = model_1r1w[d_raddr];
      end
      if (d_we) begin
        model_1r1w[d_waddr] = d_wdata;
        known_1r1w[d_waddr] = 1'b1;
      end
      if (expect_d_valid && d_rdata !== expect_d) fail("ram_1r1w read data");
      d_re = $urandom_range(0, 1);
      d_we = $urandom_range(0, 1);
      d_raddr = $urandom_range(0, 7);
      d_waddr = $urandom_range(0, 7);
      d_wdata = $urandom;

      // FIFO against a queue
      if (f_level != fifo_model.size()) fail("fifo level");
      if (f_wr_ready != (fifo_model.size() < FIFO_DEPTH)) fail("fifo ready");
      if (f_rd_valid != (fifo_model.size() != 0)) fail("fifo valid");
      if (f_rd_valid && f_rd_data !== fifo_model[0]) fail("fifo data");
      f_wr_valid = $urandom_range(0, 2) != 0;
      f_rd_ready = $urandom_range(0, 2) != 0;
      f_wr_data = $urandom;
      // handshakes of the coming edge
      if (f_rd_valid && f_rd_ready) begin
        void'(fifo_model.pop_front());
        fifo_pops++;
      end
      if (f_wr_valid && f_wr_ready) fifo_model.push_back(f_wr_data);

      // reset synchronizer: release after two edges, assert at once
      if (s_rst_n_in) sync_count++;
      else sync_count = 0;
      if (s_rst_n_out != (sync_count >= 2)) fail("rst_sync release");
      if ($urandom_range(0, 15) == 0) begin
        s_rst_n_in = ~s_rst_n_in;
        #1;
        if (!s_rst_n_in && s_rst_n_out) fail("rst_sync assert");
      end

      if (cycle == CYCLES) begin
        if (fifo_pops < 1000) fail("fifo traffic too low");
        if (errors != 0) $fatal(1, "tb_wrap: %0d errors", errors);
        $display("PASS tb_wrap (%0d fifo transfers)", fifo_pops);
        $finish;
      end
    end
  end

endmodule
