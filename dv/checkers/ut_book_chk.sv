// ============================================================================
// ut_book_chk.sv : book record and host access assertions
// ============================================================================

module ut_book_chk (
    clk,
    rst_n,
    is_valid_i,
    is_i,
    cfg_req_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    refused_o,
    br_valid_o,
    br_o,
    bm_valid_o,
    bm_o,
    oor_o,
    leg_rd_data_o,
    leg_frame_new_o,
    leg_frame_serial_o,
    mh_valid_i,
    mh_i,
    bk_ctx_ready,
    bk_msg_merge,
    bk_host_merge,
    bk_msg_rd_s0,
    bk_host_rd_s0
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  localparam IDS = 1 << MSGID_W;

  input logic clk;
  input logic rst_n;
  input logic is_valid_i;
  input logic [IS_W-1:0] is_i;
  input logic cfg_req_i;
  input logic cfg_ack_o;
  input logic cfg_err_o;
  input logic [CFG_DATA_W-1:0] cfg_rdata_o;
  input logic refused_o;
  input logic br_valid_o;
  input logic [BE_W-1:0] br_o;
  input logic bm_valid_o;
  input logic [BE_W-1:0] bm_o;
  input logic oor_o;
  input logic [LEG_W-1:0] leg_rd_data_o;
  input logic leg_frame_new_o;
  input logic [SERIAL_W-1:0] leg_frame_serial_o;
  input logic mh_valid_i;
  input logic [MH_W-1:0] mh_i;
  input logic [IDS-1:0] bk_ctx_ready;
  input logic bk_msg_merge;
  input logic bk_host_merge;
  input logic bk_msg_rd_s0;
  input logic bk_host_rd_s0;

  // --------------------------------------------------------------------------
  // Strobe history
  // --------------------------------------------------------------------------
  logic chk_read_d1;
  logic chk_read_d2;
  logic chk_oor_d1;
  logic chk_req_d1;
  logic [MSGID_W-1:0] chk_id_d1;
  logic [MSGID_W-1:0] chk_id_d2;
  logic [IDS-1:0] chk_br_open;

  wire [MSGID_W-1:0] chk_br_id = br_o[BE_ID_LSB+:MSGID_W];
  wire [MSGID_W-1:0] chk_bm_id = bm_o[BE_ID_LSB+:MSGID_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_read_d1 <= 1'b0;
      chk_read_d2 <= 1'b0;
      chk_oor_d1  <= 1'b0;
      chk_req_d1  <= 1'b0;
      chk_br_open <= '0;
    end else begin
      chk_read_d1 <= is_valid_i && is_i[IS_IN_RANGE];
      chk_read_d2 <= chk_read_d1;
      chk_oor_d1  <= is_valid_i && !is_i[IS_IN_RANGE];
      chk_req_d1  <= cfg_req_i;
      if (bm_valid_o) chk_br_open[chk_bm_id] <= 1'b0;
      if (br_valid_o) chk_br_open[chk_br_id] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    chk_id_d1 <= is_i[IS_ID_LSB+:MSGID_W];
    chk_id_d2 <= chk_id_d1;
  end

  // --------------------------------------------------------------------------
  // Message records
  // --------------------------------------------------------------------------
  a_br_two_after_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) br_valid_o == chk_read_d2);

  a_br_id :
  assert property (@(posedge clk) disable iff (!rst_n) br_valid_o |-> chk_br_id == chk_id_d2);

  a_oor_after_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) oor_o == chk_oor_d1);

  // BM comes at least a cycle after the BR of its message.
  a_bm_after_br :
  assert property (@(posedge clk) disable iff (!rst_n) bm_valid_o |-> chk_br_open[chk_bm_id]);

  // --------------------------------------------------------------------------
  // Read port and merge slot
  // --------------------------------------------------------------------------
  a_one_message_merge :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bk_ctx_ready));

  a_host_merge_yields :
  assert property (@(posedge clk) disable iff (!rst_n) bk_host_merge |-> !bk_msg_merge);

  a_host_read_yields :
  assert property (@(posedge clk) disable iff (!rst_n) bk_host_rd_s0 |-> !bk_msg_rd_s0);

  // --------------------------------------------------------------------------
  // Configuration handshake
  // --------------------------------------------------------------------------
  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack_o |-> chk_req_d1);

  a_quiet_without_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg_ack_o |-> !refused_o);

  a_refused_is_error :
  assert property (@(posedge clk) disable iff (!rst_n) refused_o |-> cfg_err_o);

  // --------------------------------------------------------------------------
  // Leg port
  // --------------------------------------------------------------------------
  a_no_leg_in_quote :
  assert property (@(posedge clk) disable iff (!rst_n) UT_SPREAD != 0 || leg_rd_data_o == '0);

  // --------------------------------------------------------------------------
  // Frame serial
  // --------------------------------------------------------------------------
  logic chk_mh_seen;
  logic [PORT_W+TAG_W-1:0] chk_mh_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_mh_seen <= 1'b0;
    end else if (mh_valid_i) begin
      chk_mh_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (mh_valid_i) chk_mh_frame <= {mh_i[MH_PORT_LSB+:PORT_W], mh_i[MH_TAG_LSB+:TAG_W]};
  end

  // The serial counts packets, so a message of another frame must start one.
  a_new_frame_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mh_valid_i && chk_mh_seen && {mh_i[MH_PORT_LSB+:PORT_W], mh_i[MH_TAG_LSB+:TAG_W]} !=
       chk_mh_frame) |-> mh_i[MH_PKT_FIRST]);

  a_serial_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_frame_new_o |-> leg_frame_serial_o == $past(leg_frame_serial_o) + 1'b1);

  a_serial_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!leg_frame_new_o && $past(rst_n)) |-> $stable(leg_frame_serial_o));

  a_serial_quote :
  assert property (@(posedge clk) disable iff (!rst_n)
      UT_SPREAD != 0 || (!leg_frame_new_o && leg_frame_serial_o == '0));

endmodule

bind ut_book ut_book_chk ut_book_chk_i (.*);

// ============================================================================
// Message context: a read is claimed only after an in-range strobe
// ============================================================================
module ut_book_ctx_chk (
    input wire clk,
    input wire rst_n,
    input wire ctx_alloc,
    input wire ctx_is_read,
    input wire ctx_live_q,
    input wire ctx_read_q
);

  reg chk_seen_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_seen_read <= 1'b0;
    end else if (ctx_alloc) begin
      chk_seen_read <= ctx_is_read;
    end else if (ctx_is_read) begin
      chk_seen_read <= 1'b1;
    end
  end

  a_read_needs_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctx_live_q && ctx_read_q) |-> chk_seen_read);

endmodule

bind ut_book_ctx ut_book_ctx_chk ut_book_ctx_chk_i (.*);
