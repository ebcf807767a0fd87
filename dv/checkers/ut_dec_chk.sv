// ============================================================================
// ut_dec_chk.sv : message decoder assertions
// ============================================================================

module ut_dec_chk #(
    parameter FEED_ID = 0
) (
    clk,
    rst_n,
    ad_valid_i,
    ad_ready_o,
    ad_i,
    cfg_req_i,
    cfg_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    idle_o,
    mh_valid_o,
    mh_o,
    is_valid_o,
    is_o,
    fl_valid_o,
    fl_o,
    me_valid_o,
    me_o,
    msg_o,
    unknown_o,
    trunc_o,
    age_o,
    dec_kind_q,
    dec_early,
    dec_slot_s1,
    dec_is_a_here,
    dec_is_b_here
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic ad_valid_i;
  input logic ad_ready_o;
  input logic [AD_W-1:0] ad_i;
  input logic cfg_req_i;
  input logic [CFG_W-1:0] cfg_i;
  input logic cfg_ack_o;
  input logic cfg_err_o;
  input logic [CFG_DATA_W-1:0] cfg_rdata_o;
  input logic idle_o;
  input logic mh_valid_o;
  input logic [MH_W-1:0] mh_o;
  input logic is_valid_o;
  input logic [IS_W-1:0] is_o;
  input logic [LANES-1:0] fl_valid_o;
  input logic [LANES*FL_W-1:0] fl_o;
  input logic me_valid_o;
  input logic [ME_W-1:0] me_o;
  input logic msg_o;
  input logic unknown_o;
  input logic trunc_o;
  input logic age_o;
  input logic [1:0] dec_kind_q;
  input logic dec_early;
  input logic dec_slot_s1;
  input logic dec_is_a_here;
  input logic dec_is_b_here;

  localparam logic [1:0] KIND_IDLE = 2'd0;

  // --------------------------------------------------------------------------
  // Input handshake
  // --------------------------------------------------------------------------
  wire [LANES-1:0] chk_be = ad_i[AD_BE_LSB+:LANES];
  wire chk_take = ad_valid_i && ad_ready_o;
  logic [AD_W-1:0] chk_ad_q;
  logic chk_take_q;
  logic chk_take_q2;
  logic chk_cfg_mine_q;
  always_ff @(posedge clk) begin
    chk_ad_q <= ad_i;
    chk_take_q <= chk_take;
    chk_take_q2 <= chk_take_q;
    chk_cfg_mine_q <= cfg_req_i && (cfg_i[CFG_UNIT_LSB+:5] == CFG_UNIT_DEC + 5'(FEED_ID));
  end

  a_ad_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ad_valid_i && !ad_ready_o |=> ad_valid_i && (ad_i == chk_ad_q));

  a_ad_be_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      ad_valid_i |-> (chk_be inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111, 4'b0010,
                                     4'b0110, 4'b1110, 4'b0100, 4'b1100, 4'b1000}));

  a_ad_empty_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      ad_valid_i && chk_be == 4'b0000 |-> ad_i[AD_EOP]);

  // The arbiter's bypass relies on a decoder that never stalls, so ready is
  // low only in the first cycle after reset.
  logic chk_run_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_run_q <= 1'b0;
    else chk_run_q <= 1'b1;
  end

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) chk_run_q |-> ad_ready_o);

  // --------------------------------------------------------------------------
  // Output shape
  // --------------------------------------------------------------------------
  a_fl_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      fl_valid_o inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111});

  a_age_with_header :
  assert property (@(posedge clk) disable iff (!rst_n) age_o |-> mh_valid_o && !mh_o[MH_AGE_OK]);

  // The strobe slot of stage 2 is predicted in stage 1 and must match the
  // field match. Two strobes of stage 2, or an early strobe beside one, would
  // lose an instrument.
  a_slot_predicted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_is_a_here || dec_is_b_here) == dec_slot_s1);

  a_one_late_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_is_a_here && dec_is_b_here));

  a_early_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_early |-> !dec_is_a_here && !dec_is_b_here);

  a_msg_with_good_end :
  assert property (@(posedge clk) disable iff (!rst_n) msg_o |-> me_valid_o && me_o[ME_OK]);

  a_idle_no_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle_o |-> (dec_kind_q == KIND_IDLE));

  // Skip the first edge of a reset held from time zero, where no reset edge
  // has reached the flops yet.
  logic chk_in_reset_q = 1'b0;
  always_ff @(posedge clk) chk_in_reset_q <= !rst_n;

  a_no_output_in_reset :
  assert property (@(posedge clk)
      !rst_n && chk_in_reset_q |-> !ad_ready_o && !mh_valid_o && !is_valid_o && fl_valid_o == '0 && !me_valid_o &&
                 !msg_o && !unknown_o && !trunc_o && !age_o);

  // --------------------------------------------------------------------------
  // Message identifiers
  // --------------------------------------------------------------------------
  // Open identifiers run from MH to ME. Records of a message must name an open
  // identifier, and an identifier is never reopened before its end.
  logic [7:0] chk_open_q;
  logic [MSGID_W-1:0] chk_last_id_q;
  logic chk_any_mh_q;
  wire [MSGID_W-1:0] chk_mh_id = mh_o[MH_ID_LSB+:MSGID_W];
  wire [MSGID_W-1:0] chk_me_id = me_o[ME_ID_LSB+:MSGID_W];
  wire [MSGID_W-1:0] chk_is_id = is_o[IS_ID_LSB+:MSGID_W];
  logic [7:0] chk_open_now;
  logic chk_fl_open;

  always_comb begin
    chk_open_now = chk_open_q;
    if (mh_valid_o) chk_open_now[chk_mh_id] = 1'b1;
    chk_fl_open = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      if (fl_valid_o[l] && !chk_open_now[fl_o[l*FL_W+FL_ID_LSB+:MSGID_W]]) chk_fl_open = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_open_q <= '0;
      chk_last_id_q <= '0;
      chk_any_mh_q <= 1'b0;
    end else begin
      chk_open_q <= chk_open_now;
      if (me_valid_o) chk_open_q[chk_me_id] <= 1'b0;
      if (mh_valid_o) begin
        chk_last_id_q <= chk_mh_id;
        chk_any_mh_q  <= 1'b1;
      end
    end
  end

  a_mh_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) mh_valid_o |-> !chk_open_q[chk_mh_id]);

  a_mh_id_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
      mh_valid_o && chk_any_mh_q |-> chk_mh_id == chk_last_id_q + 3'd1);

  a_me_id_open :
  assert property (@(posedge clk) disable iff (!rst_n) me_valid_o |-> chk_open_now[chk_me_id]);

  a_fl_id_open :
  assert property (@(posedge clk) disable iff (!rst_n) fl_valid_o != '0 |-> chk_fl_open);

  a_is_id_open :
  assert property (@(posedge clk) disable iff (!rst_n) is_valid_o |-> chk_open_now[chk_is_id]);

  // --------------------------------------------------------------------------
  // Packet events
  // --------------------------------------------------------------------------
  // The start of a packet is lined up with the records of its first beat,
  // which leave two cycles after the beat is taken.
  logic chk_trunc_seen_q;
  logic chk_sop_q;
  logic chk_sop_q2;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_trunc_seen_q <= 1'b0;
      chk_sop_q <= 1'b0;
      chk_sop_q2 <= 1'b0;
    end else begin
      chk_sop_q  <= chk_take && ad_i[AD_SOP];
      chk_sop_q2 <= chk_sop_q;
      if (chk_sop_q2) begin
        chk_trunc_seen_q <= trunc_o;
      end else if (trunc_o) begin
        chk_trunc_seen_q <= 1'b1;
      end
    end
  end

  a_trunc_once :
  assert property (@(posedge clk) disable iff (!rst_n) trunc_o && !chk_sop_q2 |-> !chk_trunc_seen_q);

  a_mh_needs_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      mh_valid_o || fl_valid_o != '0 || me_valid_o || unknown_o || trunc_o |->
          chk_take_q2);

  // --------------------------------------------------------------------------
  // Configuration bus
  // --------------------------------------------------------------------------
  a_cfg_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack_o |-> chk_cfg_mine_q);

endmodule

bind ut_dec ut_dec_chk #(.FEED_ID(FEED)) ut_dec_chk_i (.*);
