// ============================================================================
// ut_host_cmd.v : window staging, commands and configuration bus master
// ============================================================================

module ut_host_cmd (
    clk,
    rst_n,
    wr_en_i,
    wr_window_i,
    wr_word_i,
    wr_data_i,
    wr_strb_i,
    wr_err_o,
    rd_en_i,
    rd_window_i,
    rd_word_i,
    rd_data_o,
    strat_pending_i,
    strat_slot_busy_o,
    cfg_req_o,
    cfg_o,
    cfg_ack_i,
    cfg_err_i,
    cfg_rdata_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // Declared after the includes, so that the counts default to the build's.
  parameter STRAT_COUNT = UT_STRATS;
  parameter FEED_COUNT = UT_FEEDS;
  parameter FEED_PORT_COUNT = UT_FEED_PORTS;
  parameter ORDER_PORT_COUNT = UT_ORDER_PORTS;
  localparam WIN_W = AXIL_ADDR_W - WINDOW_SHIFT;
  localparam OFFSET_W = WINDOW_SHIFT;
  localparam WORD_W = OFFSET_W - 2;
  localparam WINDOWS = STRAT_COUNT + 1;
  localparam WIN_IDX_W = $clog2(WINDOWS);
  localparam DATA_WORDS = CFG_DATA_W / 32;
  localparam INDEX_W = 16;
  localparam UNIT_W = 5;
  localparam TABLE_W = 4;

  // unit numbers for range checks
  localparam integer UNIT_DEC = {27'd0, CFG_UNIT_DEC};
  localparam integer UNIT_BOOK = {27'd0, CFG_UNIT_BOOK};
  localparam integer UNIT_TRG = {27'd0, CFG_UNIT_TRG};
  localparam integer UNIT_RISK = {27'd0, CFG_UNIT_RISK};
  localparam integer UNIT_TIME = {27'd0, CFG_UNIT_TIME};
  localparam integer UNIT_TXB = {27'd0, CFG_UNIT_TXB};

  // staging region, 32 words from REG_DATA0
  localparam STAGE_SPAN = 7;
  localparam [WORD_W-1:0] DATA0_WORD = REG_DATA0[OFFSET_W-1:2];
  localparam integer INDEX_SLOT = {18'd0, REG_INDEX[OFFSET_W-1:2] - DATA0_WORD};
  localparam integer CMD_SLOT = {18'd0, REG_CMD[OFFSET_W-1:2] - DATA0_WORD};
  localparam integer STATUS_SLOT = {18'd0, REG_CMD_STATUS[OFFSET_W-1:2] - DATA0_WORD};

  // bus master states
  localparam [1:0] BUS_IDLE = 2'd0;
  localparam [1:0] BUS_LOAD = 2'd1;
  localparam [1:0] BUS_REQ = 2'd2;
  localparam [1:0] BUS_ACK = 2'd3;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire wr_en_i;
  input wire [WIN_W-1:0] wr_window_i;
  input wire [WORD_W-1:0] wr_word_i;
  input wire [31:0] wr_data_i;
  input wire [3:0] wr_strb_i;
  output wire wr_err_o;
  input wire rd_en_i;
  input wire [WIN_W-1:0] rd_window_i;
  input wire [WORD_W-1:0] rd_word_i;
  output reg [31:0] rd_data_o;
  input wire [STRAT_COUNT-1:0] strat_pending_i;
  output wire [STRAT_COUNT-1:0] strat_slot_busy_o;

  output wire cfg_req_o;
  output wire [CFG_W-1:0] cfg_o;
  input wire cfg_ack_i;
  input wire cfg_err_i;
  input wire [CFG_DATA_W-1:0] cfg_rdata_i;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Byte lane bits of the offset are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [WORD_W-1:0] word_of;
    input [OFFSET_W-1:0] offset;
    begin
      word_of = offset[OFFSET_W-1:2];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic unit_exists;
    input [UNIT_W-1:0] unit;
    integer number;
    begin
      number = {27'd0, unit};
      unit_exists = (number >= UNIT_DEC && number < UNIT_DEC + FEED_COUNT) ||
          (number >= UNIT_BOOK && number < UNIT_BOOK + FEED_COUNT) ||
          (number >= UNIT_TRG && number < UNIT_TRG + FEED_COUNT) || (number == UNIT_RISK) ||
          (number == UNIT_TIME) || (number >= UNIT_TXB + FEED_PORT_COUNT &&
          number < UNIT_TXB + FEED_PORT_COUNT + ORDER_PORT_COUNT);
    end
  endfunction

  function automatic unit_is_trg;
    input [UNIT_W-1:0] unit;
    integer number;
    begin
      number      = {27'd0, unit};
      unit_is_trg = number >= UNIT_TRG && number < UNIT_TRG + FEED_COUNT;
    end
  endfunction

  // ==========================================================================
  // Access decode
  // ==========================================================================
  wire [31:0] host_wr_mask = {
    {8{wr_strb_i[3]}}, {8{wr_strb_i[2]}}, {8{wr_strb_i[1]}}, {8{wr_strb_i[0]}}
  };
  wire host_wr_cmd = wr_en_i && (wr_word_i == word_of(REG_CMD));
  wire [WORD_W-1:0] host_wr_slot = wr_word_i - DATA0_WORD;
  wire [STRAT_W-1:0] host_wr_strat = wr_window_i[STRAT_W-1:0] - 1'b1;

  // ==========================================================================
  // Bus master state
  // ==========================================================================
  reg [1:0] host_bus_state_q;
  reg [WIN_IDX_W-1:0] host_bus_window_q;
  reg [WIN_IDX_W-1:0] host_rr_q;
  reg host_cfg_req_q;
  reg [CFG_DATA_W-1:0] host_answer_q;
  reg host_cfg_err_q;
  wire host_pick_valid;
  wire [WIN_IDX_W-1:0] host_pick;
  wire [WINDOWS-1:0] host_wait;
  wire [WINDOWS-1:0] host_busy;
  wire [WINDOWS-1:0] host_start;
  wire host_bus_done = (host_bus_state_q == BUS_ACK);
  wire host_bus_take = (host_bus_state_q == BUS_IDLE) && host_pick_valid;

  // ==========================================================================
  // Window staging
  // ==========================================================================
  wire [WINDOWS*CFG_W-1:0] host_snap_all;
  wire [WINDOWS*CFG_W-1:0] host_snap_data;
  wire [CFG_W-1:0] host_snap_rdata;
  wire [WINDOWS*32-1:0] host_stage_word;
  wire [31:0] host_rd_slot = {{(34 - STAGE_SPAN) {1'b0}}, rd_word_i[STAGE_SPAN-3:0]};

  genvar w;
  generate
    for (w = 0; w < WINDOWS; w = w + 1) begin : g_window
      reg     [CFG_DATA_W-1:0] data_q;
      reg     [   INDEX_W-1:0] index_q;
      reg     [   TABLE_W-1:0] table_q;
      reg     [    UNIT_W-1:0] unit_q;
      reg                      write_q;
      reg                      busy_q;
      reg                      wait_q;
      reg                      done_q;
      reg                      error_q;
      reg     [          31:0] cmd_word;
      reg     [          31:0] cmd_status;
      reg                      refuse;
      integer                  j;
      wire    [          31:0] cmd_next;
      reg     [          31:0] stage_word;
      reg     [     CFG_W-1:0] snap;
      wire                     hit = wr_en_i && (wr_window_i == w);
      wire                     finish = host_bus_done && (host_bus_window_q == w);

      // command word as written, merged with the stored fields
      always @* begin
        cmd_word                         = 32'd0;
        cmd_word[CMD_TABLE_LSB+:TABLE_W] = table_q;
        cmd_word[CMD_UNIT_LSB+:UNIT_W]   = unit_q;
        cmd_word[CMD_WRITE]              = write_q;
        cmd_status                       = 32'd0;
        cmd_status[CS_BUSY]              = busy_q;
        cmd_status[CS_ERROR]             = error_q;
        cmd_status[CS_DONE]              = done_q;
      end

      assign cmd_next = (cmd_word & ~host_wr_mask) | (wr_data_i & host_wr_mask);

      // rights check, before anything goes on the bus
      always @* begin
        refuse = !unit_exists(cmd_next[CMD_UNIT_LSB+:UNIT_W]);
        if (w != 0) begin
          if (unit_is_trg(cmd_next[CMD_UNIT_LSB+:UNIT_W])) begin
            if (cmd_next[CMD_TABLE_LSB+:TABLE_W] != TBL_TRG_SLOT &&
                cmd_next[CMD_TABLE_LSB+:TABLE_W] != TBL_TRG_ARM) begin
              refuse = 1'b1;
            end
            if (cmd_next[CMD_TABLE_LSB+:TABLE_W] == TBL_TRG_SLOT && cmd_next[CMD_WRITE] &&
                strat_pending_i[w-1]) begin
              refuse = 1'b1;
            end
          end else if (cmd_next[CMD_UNIT_LSB+:UNIT_W] == CFG_UNIT_RISK) begin
            if (cmd_next[CMD_TABLE_LSB+:TABLE_W] != TBL_RISK_SLOT) begin
              refuse = 1'b1;
            end
          end else if (cmd_next[CMD_UNIT_LSB+:UNIT_W] == CFG_UNIT_TIME) begin
            if (cmd_next[CMD_TABLE_LSB+:TABLE_W] != TBL_TIME_HIST) begin
              refuse = 1'b1;
            end
          end else begin
            refuse = 1'b1;
          end
        end
      end

      assign host_start[w] = hit && host_wr_cmd && !busy_q && !refuse;

      // staging words
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          data_q <= {CFG_DATA_W{1'b0}};
        end else begin
          for (j = 0; j < DATA_WORDS; j = j + 1) begin
            if (hit && host_wr_slot == j[WORD_W-1:0]) begin
              data_q[j*32+:32] <= (data_q[j*32+:32] & ~host_wr_mask) | (wr_data_i & host_wr_mask);
            end
          end
          // A read result lands after any host write of the same cycle. A read
          // that the unit refuses leaves the staging words as they were.
          if (finish && !host_snap_rdata[CFG_WRITE] && !host_cfg_err_q) begin
            data_q <= host_answer_q;
          end
        end
      end

      // index and command state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          index_q <= {INDEX_W{1'b0}};
          table_q <= {TABLE_W{1'b0}};
          unit_q  <= {UNIT_W{1'b0}};
          write_q <= 1'b0;
          busy_q  <= 1'b0;
          wait_q  <= 1'b0;
          done_q  <= 1'b0;
          error_q <= 1'b0;
        end else begin
          if (hit && wr_word_i == word_of(REG_INDEX)) begin
            index_q <= (index_q & ~host_wr_mask[INDEX_W-1:0]) |
                (wr_data_i[INDEX_W-1:0] & host_wr_mask[INDEX_W-1:0]);
          end

          if (hit && host_wr_cmd && !busy_q) begin
            table_q <= cmd_next[CMD_TABLE_LSB+:TABLE_W];
            unit_q  <= cmd_next[CMD_UNIT_LSB+:UNIT_W];
            write_q <= cmd_next[CMD_WRITE];
            busy_q  <= !refuse;
            wait_q  <= !refuse;
            done_q  <= refuse;
            error_q <= refuse;
          end

          if (host_bus_take && host_pick == w) begin
            wait_q <= 1'b0;
          end

          if (finish) begin
            busy_q  <= 1'b0;
            done_q  <= 1'b1;
            error_q <= host_cfg_err_q;
          end
        end
      end

      assign host_wait[w] = wait_q;
      assign host_busy[w] = busy_q;

      // request as it goes on the bus, with strategy 0 for the admin
      always @* begin
        snap                           = {CFG_W{1'b0}};
        snap[CFG_WRITE]                = cmd_next[CMD_WRITE];
        snap[CFG_TABLE_LSB+:TABLE_W]   = cmd_next[CMD_TABLE_LSB+:TABLE_W];
        snap[CFG_INDEX_LSB+:INDEX_W]   = index_q;
        snap[CFG_STRAT_LSB+:STRAT_W]   = (w == 0) ? {STRAT_W{1'b0}} : host_wr_strat;
        snap[CFG_ADMIN]                = (w == 0);
        snap[CFG_UNIT_LSB+:UNIT_W]     = cmd_next[CMD_UNIT_LSB+:UNIT_W];
        snap[CFG_DATA_LSB+:CFG_DATA_W] = data_q;
      end

      assign host_snap_all[w*CFG_W+:CFG_W] = snap;

      // read view
      always @* begin
        stage_word = 32'd0;
        for (j = 0; j < DATA_WORDS; j = j + 1) begin
          if (host_rd_slot == j) begin
            stage_word = data_q[j*32+:32];
          end
        end
        if (host_rd_slot == INDEX_SLOT) begin
          stage_word = {{(32 - INDEX_W) {1'b0}}, index_q};
        end
        if (host_rd_slot == CMD_SLOT) begin
          stage_word = cmd_word;
        end
        if (host_rd_slot == STATUS_SLOT) begin
          stage_word = cmd_status;
        end
      end

      assign host_stage_word[w*32+:32] = stage_word;
      assign host_snap_data[w*CFG_W+:CFG_W] = host_start[w] ? host_snap_all[w*CFG_W+:CFG_W] :
          {CFG_W{1'b0}};

      if (w > 0) begin : g_strat
        assign strat_slot_busy_o[w-1] = busy_q && write_q && unit_is_trg(
            unit_q
        ) && (table_q == TBL_TRG_SLOT);
      end
    end
  endgenerate

  // A command to a busy window is refused with SLVERR and changes nothing.
  assign wr_err_o = host_wr_cmd && host_busy[wr_window_i[WIN_IDX_W-1:0]];

  // ==========================================================================
  // Snapshot RAM
  // ==========================================================================
  reg [CFG_W-1:0] host_snap_wdata;
  integer m;

  // At most one window starts a command in a cycle.
  always @* begin
    host_snap_wdata = {CFG_W{1'b0}};
    for (m = 0; m < WINDOWS; m = m + 1) begin
      host_snap_wdata = host_snap_wdata | host_snap_data[m*CFG_W+:CFG_W];
    end
  end

  ut_ram_1r1w #(
      .WIDTH (CFG_W),
      .DEPTH (WINDOWS),
      .ADDR_W(WIN_IDX_W)
  ) u_snap (
      .clk    (clk),
      .re_i   (host_bus_take),
      .raddr_i(host_pick),
      .rdata_o(host_snap_rdata),
      .we_i   (|host_start),
      .waddr_i(wr_window_i[WIN_IDX_W-1:0]),
      .wdata_i(host_snap_wdata)
  );

  // ==========================================================================
  // Round-robin pick
  // ==========================================================================
  ut_rr_pick #(
      .N(WINDOWS),
      .W(WIN_IDX_W)
  ) u_pick (
      .req_i  (host_wait),
      .ptr_i  (host_rr_q),
      .pick_o (host_pick),
      .found_o(host_pick_valid)
  );

  // ==========================================================================
  // Bus master
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_bus_state_q  <= BUS_IDLE;
      host_bus_window_q <= {WIN_IDX_W{1'b0}};
      host_rr_q         <= {WIN_IDX_W{1'b0}};
      host_cfg_req_q    <= 1'b0;
    end else begin
      case (host_bus_state_q)
        BUS_IDLE: begin
          if (host_pick_valid) begin
            host_bus_window_q <= host_pick;
            host_rr_q         <= (host_pick == WINDOWS - 1) ? {WIN_IDX_W{1'b0}} : host_pick + 1'b1;
            host_bus_state_q  <= BUS_LOAD;
          end
        end
        BUS_LOAD: begin
          host_cfg_req_q   <= 1'b1;
          host_bus_state_q <= BUS_REQ;
        end
        BUS_REQ: begin
          if (cfg_ack_i) begin
            host_cfg_req_q   <= 1'b0;
            host_bus_state_q <= BUS_ACK;
          end
        end
        default: begin
          host_cfg_req_q   <= 1'b0;
          host_bus_state_q <= BUS_IDLE;
        end
      endcase
    end
  end

  // The answer is registered before the window takes it. The request drops
  // in the cycle after the acknowledge, because a unit takes a request that
  // is still high once its acknowledge has ended.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_cfg_err_q <= 1'b0;
    end else if ((host_bus_state_q == BUS_REQ) && cfg_ack_i) begin
      host_cfg_err_q <= cfg_err_i;
    end
  end

  always @(posedge clk) begin
    if ((host_bus_state_q == BUS_REQ) && cfg_ack_i) begin
      host_answer_q <= cfg_rdata_i;
    end
  end

  assign cfg_req_o = host_cfg_req_q;
  // The snapshot read holds the request until the next command is taken.
  assign cfg_o     = host_snap_rdata;

  // ==========================================================================
  // Read select
  // ==========================================================================
  reg [31:0] host_rd_stage;

  always @* begin
    host_rd_stage = 32'd0;
    for (m = 0; m < WINDOWS; m = m + 1) begin
      if ({{(32 - WIN_W) {1'b0}}, rd_window_i} == m) begin
        host_rd_stage = host_stage_word[m*32+:32];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_o <= 32'd0;
    end else if (rd_en_i && rd_word_i[WORD_W-1:STAGE_SPAN-2] == REG_DATA0[OFFSET_W-1:STAGE_SPAN]) begin
      rd_data_o <= host_rd_stage;
    end else begin
      rd_data_o <= 32'd0;
    end
  end

endmodule
