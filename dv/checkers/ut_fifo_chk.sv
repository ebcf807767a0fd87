// ============================================================================
// ut_fifo_chk.sv : FIFO handshake and level assertions
// ============================================================================

module ut_fifo_chk #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   wr_valid_i,
    input wire                   wr_ready_o,
    input wire                   rd_valid_o,
    input wire                   rd_ready_i,
    input wire [      WIDTH-1:0] rd_data_o,
    input wire [$clog2(DEPTH):0] level_o
);

  // level bounds
  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) level_o <= DEPTH);

  // ready and valid follow the level
  a_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (level_o == DEPTH) |-> !wr_ready_o);
  a_empty_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (level_o == 0) |-> !rd_valid_o);

  // a presented word stays until taken
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_valid_o && !rd_ready_i) |=> (rd_valid_o && $stable(rd_data_o)));

  // level moves by the handshakes
  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      level_o == $past(level_o) + ($past(wr_valid_i && wr_ready_o) ? 1 : 0)
                                 - ($past(rd_valid_o && rd_ready_i) ? 1 : 0) || !$past(rst_n));

endmodule

bind ut_fifo ut_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) ut_fifo_chk_i (
    .clk       (clk),
    .rst_n     (rst_n),
    .wr_valid_i(wr_valid_i),
    .wr_ready_o(wr_ready_o),
    .rd_valid_o(rd_valid_o),
    .rd_ready_i(rd_ready_i),
    .rd_data_o (rd_data_o),
    .level_o   (level_o)
);
