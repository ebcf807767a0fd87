// ============================================================================
// ut_trg_cfg.v : trigger table access from the configuration bus
// ============================================================================

module ut_trg_cfg (
    clk,
    rst_n,
    cfg_req_i,
    cfg_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    row_base_i,
    row_count_i,
    bank_req_i,
    bank_busy_i,
    arm_req_o,
    arm_we_o,
    arm_addr_o,
    arm_wdata_o,
    arm_gnt_i,
    arm_rdata_i,
    slot_req_o,
    slot_way_o,
    slot_we_o,
    slot_addr_o,
    slot_wdata_o,
    slot_gnt_i,
    slot_rdata_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  // Parameters
  parameter FEED = 0;
  parameter WAY_COUNT = UT_WAYS;
  parameter STRAT_COUNT = UT_STRATS;
  parameter ROW_COUNT = UT_SLOT_ROWS;
  parameter INSTR_COUNT = UT_INSTRS;

  localparam INDEX_W = CFG_STRAT_LSB - CFG_INDEX_LSB;
  localparam [INDEX_W-1:0] INDEX_INSTRS = INSTR_COUNT[INDEX_W-1:0];
  localparam [WAY_W:0] WAY_END = WAY_COUNT[WAY_W:0];
  localparam [ROW_W:0] ROW_END = ROW_COUNT[ROW_W:0];
  localparam ARM_PAIR_LSB = WAY_COUNT * AR_WAY_W;
  localparam ARM_PAIR_W = PR_VALID + 1;
  localparam ARM_W = ARM_PAIR_LSB + ARM_PAIR_W;
  localparam SLOT_RAM_W = 2 * SL_W;
  localparam SLOT_BANK_BIT = ROW_W + WAY_W;
  localparam [4:0] UNIT_ID = CFG_UNIT_TRG + FEED;

  // states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CHECK = 3'd1;
  localparam [2:0] ST_READ = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_MERGE = 3'd4;
  localparam [2:0] ST_WRITE = 3'd5;
  localparam [2:0] ST_DONE = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire cfg_req_i;
  input wire [CFG_W-1:0] cfg_i;
  output reg cfg_ack_o;
  output reg cfg_err_o;
  output reg [CFG_DATA_W-1:0] cfg_rdata_o;
  input wire [STRAT_COUNT*ROW_W-1:0] row_base_i;
  input wire [STRAT_COUNT*(ROW_W+1)-1:0] row_count_i;
  input wire [STRAT_COUNT-1:0] bank_req_i;
  input wire [STRAT_COUNT-1:0] bank_busy_i;
  output wire arm_req_o;
  output wire arm_we_o;
  output wire [INSTR_W-1:0] arm_addr_o;
  output wire [ARM_W-1:0] arm_wdata_o;
  input wire arm_gnt_i;
  input wire [ARM_W-1:0] arm_rdata_i;
  output wire slot_req_o;
  output wire [WAY_W-1:0] slot_way_o;
  output wire slot_we_o;
  output wire [ROW_W-1:0] slot_addr_o;
  output wire [SLOT_RAM_W-1:0] slot_wdata_o;
  input wire slot_gnt_i;
  input wire [SLOT_RAM_W-1:0] slot_rdata_i;

  integer strat;
  integer way;

  // ---------------------------------------------------------------------------
  // Request fields
  // ---------------------------------------------------------------------------
  wire [3:0] cfg_table = cfg_i[CFG_TABLE_LSB+:4];
  wire [INDEX_W-1:0] cfg_index = cfg_i[CFG_INDEX_LSB+:INDEX_W];
  wire [STRAT_W-1:0] cfg_strat = cfg_i[CFG_STRAT_LSB+:STRAT_W];
  wire cfg_admin = cfg_i[CFG_ADMIN];
  wire cfg_write = cfg_i[CFG_WRITE];
  wire [CFG_DATA_W-1:0] cfg_data = cfg_i[CFG_DATA_LSB+:CFG_DATA_W];
  wire cfg_match = cfg_i[CFG_UNIT_LSB+:5] == UNIT_ID;

  wire [WAY_W-1:0] cfg_slot_way = cfg_index[ROW_W+:WAY_W];
  wire [ROW_W-1:0] cfg_slot_row = cfg_index[0+:ROW_W];
  wire cfg_slot_bank = cfg_index[SLOT_BANK_BIT];
  wire cfg_instr_ok = cfg_index < INDEX_INSTRS;
  wire [WAY_W-1:0] cfg_arm_way = cfg_data[AW_WAY_LSB+:WAY_W];
  wire [AR_WAY_W-1:0] cfg_arm_entry = {cfg_data[AW_VALID], cfg_data[AW_ROW_LSB+:ROW_W]};
  wire [STRAT_W-1:0] cfg_data_owner = cfg_data[SL_OWNER_LSB+:STRAT_W];
  wire [STRAT_W-1:0] cfg_owner = cfg_admin ? cfg_data_owner : cfg_strat;

  // ---------------------------------------------------------------------------
  // Strategy rows and banks
  // ---------------------------------------------------------------------------
  reg cfg_strat_ok;
  reg cfg_owner_ok;
  reg cfg_owner_busy;
  reg cfg_owner_shadow;
  reg [ROW_W-1:0] cfg_base;
  reg [ROW_W:0] cfg_count;

  always @* begin
    cfg_strat_ok     = cfg_admin;
    cfg_owner_ok     = 1'b0;
    cfg_owner_busy   = 1'b0;
    cfg_owner_shadow = 1'b0;
    cfg_base         = {ROW_W{1'b0}};
    cfg_count        = {(ROW_W + 1) {1'b0}};
    for (strat = 0; strat < STRAT_COUNT; strat = strat + 1) begin
      if (cfg_strat == strat[STRAT_W-1:0]) begin
        cfg_strat_ok = 1'b1;
        cfg_base     = row_base_i[strat*ROW_W+:ROW_W];
        cfg_count    = row_count_i[strat*(ROW_W+1)+:ROW_W+1];
      end
      if (cfg_owner == strat[STRAT_W-1:0]) begin
        cfg_owner_ok     = 1'b1;
        cfg_owner_busy   = bank_busy_i[strat];
        cfg_owner_shadow = !bank_req_i[strat];
      end
    end
  end

  wire [ROW_W:0] cfg_limit = {1'b0, cfg_base} + cfg_count;

  function automatic row_owned;
    input [ROW_W-1:0] row;
    input [ROW_W-1:0] base;
    input [ROW_W:0] limit;
    row_owned = row >= base && {1'b0, row} < limit;
  endfunction

  // ---------------------------------------------------------------------------
  // Request checks
  // ---------------------------------------------------------------------------
  // A reduced count refuses the ways and rows that it leaves out, so that they
  // never alias a built entry.
  wire cfg_slot_absent = (WAY_COUNT < UT_WAYS && {1'b0, cfg_slot_way} >= WAY_END) ||
      (ROW_COUNT < UT_SLOT_ROWS && {1'b0, cfg_slot_row} >= ROW_END);
  wire cfg_arm_absent = cfg_write &&
      ((WAY_COUNT < UT_WAYS && {1'b0, cfg_arm_way} >= WAY_END) ||
       (ROW_COUNT < UT_SLOT_ROWS && cfg_arm_entry[AR_WAY_W-1] &&
        {1'b0, cfg_arm_entry[ROW_W-1:0]} >= ROW_END));

  reg cfg_refuse;

  always @* begin
    cfg_refuse = !cfg_strat_ok;
    case (cfg_table)
      TBL_TRG_SLOT: begin
        if (!cfg_admin && !row_owned(cfg_slot_row, cfg_base, cfg_limit)) begin
          cfg_refuse = 1'b1;
        end
        if (cfg_slot_absent) begin
          cfg_refuse = 1'b1;
        end
        if (cfg_write && (!cfg_owner_ok || cfg_owner_busy)) begin
          cfg_refuse = 1'b1;
        end
      end
      TBL_TRG_ARM: begin
        if (!cfg_instr_ok || cfg_arm_absent) begin
          cfg_refuse = 1'b1;
        end
      end
      TBL_TRG_PAIR: begin
        if (!cfg_instr_ok || !cfg_admin) begin
          cfg_refuse = 1'b1;
        end
      end
      default: cfg_refuse = 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Read data and merged words
  // ---------------------------------------------------------------------------
  reg [SLOT_RAM_W-1:0] cfg_old_q;
  reg [SLOT_RAM_W-1:0] cfg_new_q;
  reg cfg_shadow_q;
  reg [SL_W-1:0] cfg_copy;
  reg [CFG_DATA_W-1:0] cfg_reply;
  reg [SLOT_RAM_W-1:0] cfg_merged;
  reg cfg_arm_refuse;

  wire [AR_WAY_W-1:0] cfg_old_way = cfg_old_q[cfg_arm_way*AR_WAY_W+:AR_WAY_W];

  always @* begin
    cfg_copy = cfg_data[0+:SL_W];
    if (!cfg_admin) begin
      cfg_copy[SL_OWNER_LSB+:STRAT_W] = cfg_strat;
    end

    cfg_reply = {CFG_DATA_W{1'b0}};
    case (cfg_table)
      TBL_TRG_SLOT: begin
        cfg_reply[0+:SL_W] = cfg_slot_bank ? cfg_old_q[SL_W+:SL_W] : cfg_old_q[0+:SL_W];
      end
      TBL_TRG_ARM: begin
        for (way = 0; way < WAY_COUNT; way = way + 1) begin
          if (cfg_admin || row_owned(cfg_old_q[way*AR_WAY_W+:ROW_W], cfg_base, cfg_limit)) begin
            cfg_reply[way*AR_WAY_W+:AR_WAY_W] = cfg_old_q[way*AR_WAY_W+:AR_WAY_W];
          end
        end
        if (cfg_admin) begin
          cfg_reply[ARM_PAIR_LSB+:ARM_PAIR_W] = cfg_old_q[ARM_PAIR_LSB+:ARM_PAIR_W];
        end
      end
      default: begin
        cfg_reply[0+:ARM_PAIR_W] = cfg_old_q[ARM_PAIR_LSB+:ARM_PAIR_W];
      end
    endcase

    cfg_merged = cfg_old_q;
    cfg_arm_refuse = 1'b0;
    case (cfg_table)
      TBL_TRG_SLOT: begin
        if (cfg_shadow_q) begin
          cfg_merged[SL_W+:SL_W] = cfg_copy;
        end else begin
          cfg_merged[0+:SL_W] = cfg_copy;
        end
      end
      TBL_TRG_ARM: begin
        for (way = 0; way < WAY_COUNT; way = way + 1) begin
          if (cfg_arm_way == way[WAY_W-1:0]) begin
            cfg_merged[way*AR_WAY_W+:AR_WAY_W] = cfg_arm_entry;
          end
        end
        if (!cfg_admin) begin
          if (cfg_old_way[AR_WAY_W-1] && !row_owned(
                  cfg_old_way[ROW_W-1:0], cfg_base, cfg_limit
              )) begin
            cfg_arm_refuse = 1'b1;
          end
          if (cfg_arm_entry[AR_WAY_W-1] && !row_owned(
                  cfg_arm_entry[ROW_W-1:0], cfg_base, cfg_limit
              )) begin
            cfg_arm_refuse = 1'b1;
          end
        end
      end
      default: begin
        cfg_merged[ARM_PAIR_LSB+:ARM_PAIR_W] = {
          cfg_data[PR_VALID], cfg_data[PR_INSTR_LSB+:INSTR_W]
        };
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  reg [2:0] cfg_state_q;
  wire cfg_slot_table = cfg_table == TBL_TRG_SLOT;
  wire cfg_access = cfg_state_q == ST_READ || cfg_state_q == ST_WRITE;
  wire cfg_gnt = cfg_slot_table ? slot_gnt_i : arm_gnt_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_state_q  <= ST_IDLE;
      cfg_shadow_q <= 1'b0;
      cfg_ack_o    <= 1'b0;
      cfg_err_o    <= 1'b0;
      cfg_rdata_o  <= {CFG_DATA_W{1'b0}};
    end else begin
      case (cfg_state_q)
        ST_IDLE: begin
          if (cfg_req_i && cfg_match) begin
            cfg_state_q <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          cfg_shadow_q <= cfg_owner_shadow;
          if (cfg_refuse) begin
            cfg_state_q <= ST_DONE;
            cfg_ack_o   <= 1'b1;
            cfg_err_o   <= 1'b1;
          end else begin
            cfg_state_q <= ST_READ;
          end
        end
        ST_READ: begin
          if (cfg_gnt) begin
            cfg_state_q <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          cfg_state_q <= ST_MERGE;
        end
        ST_MERGE: begin
          if (!cfg_write) begin
            cfg_state_q <= ST_DONE;
            cfg_ack_o   <= 1'b1;
            cfg_rdata_o <= cfg_reply;
          end else if (cfg_table == TBL_TRG_ARM && cfg_arm_refuse) begin
            cfg_state_q <= ST_DONE;
            cfg_ack_o   <= 1'b1;
            cfg_err_o   <= 1'b1;
          end else begin
            cfg_state_q <= ST_WRITE;
          end
        end
        ST_WRITE: begin
          if (cfg_gnt) begin
            cfg_state_q <= ST_DONE;
            cfg_ack_o   <= 1'b1;
          end
        end
        default: begin
          cfg_state_q <= ST_IDLE;
          cfg_ack_o   <= 1'b0;
          cfg_err_o   <= 1'b0;
          cfg_rdata_o <= {CFG_DATA_W{1'b0}};
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (cfg_state_q == ST_WAIT) begin
      cfg_old_q <= cfg_slot_table ? slot_rdata_i : {{(SLOT_RAM_W - ARM_W) {1'b0}}, arm_rdata_i};
    end
    if (cfg_state_q == ST_MERGE) begin
      cfg_new_q <= cfg_merged;
    end
  end

  // ---------------------------------------------------------------------------
  // RAM requests
  // ---------------------------------------------------------------------------
  assign arm_req_o    = cfg_access && !cfg_slot_table;
  assign arm_we_o     = cfg_state_q == ST_WRITE;
  assign arm_addr_o   = cfg_index[INSTR_W-1:0];
  assign arm_wdata_o  = cfg_new_q[ARM_W-1:0];
  assign slot_req_o   = cfg_access && cfg_slot_table;
  assign slot_way_o   = cfg_slot_way;
  assign slot_we_o    = cfg_state_q == ST_WRITE;
  assign slot_addr_o  = cfg_slot_row;
  assign slot_wdata_o = cfg_new_q;

endmodule
