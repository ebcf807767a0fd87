// ============================================================================
// ut_host_decode.vh : host register write decode
// ============================================================================
// Included in the module body after WIN_W, OFFSET_W and WORD_W.

  // Offset bits above the window and the byte lane bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [WORD_W-1:0] word_at;
    input integer base;
    input [7:0] register;
    integer offset;
    begin
      offset  = base + {24'd0, register};
      word_at = offset[OFFSET_W-1:2];
    end
  endfunction

  // write strobe and window, not every block uses every signal
  wire [31:0] host_wr_mask = {
    {8{wr_strb_i[3]}}, {8{wr_strb_i[2]}}, {8{wr_strb_i[1]}}, {8{wr_strb_i[0]}}
  };
  wire host_wr_global = wr_en_i && (wr_window_i == {WIN_W{1'b0}});
  wire host_wr_swin = wr_en_i && (wr_window_i != {WIN_W{1'b0}});
  wire [WIN_W-1:0] host_wr_strat = wr_window_i - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
