// ============================================================================
// ut_trg_chk.sv : trigger unit port and pipeline assertions
// ============================================================================

module ut_trg_chk #(
    parameter FEED = 0
) (
    clk,
    rst_n,
    mh_valid_i,
    mh_i,
    dec_idle_i,
    br_valid_i,
    br_i,
    leg_rd_valid_o,
    leg_frame_new_i,
    leg_frame_serial_i,
    leg_entry_valid_s6_i,
    leg_entry_serial_s6_i,
    stale_i,
    leg_stale_s6_i,
    bank_req_i,
    bank_o,
    cfg_req_i,
    cfg_ack_o,
    cfg_err_o,
    cfg_rdata_o,
    ord_valid_o,
    ord_o,
    load_s6_i,
    id_s6_i,
    ev_valid_s8_i,
    ev_id_s8_i
);

  `include "ut_build.vh"
  `include "ut_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire mh_valid_i;
  input wire [MH_W-1:0] mh_i;
  input wire dec_idle_i;
  input wire br_valid_i;
  input wire [BE_W-1:0] br_i;
  input wire leg_rd_valid_o;
  input wire leg_frame_new_i;
  input wire [SERIAL_W-1:0] leg_frame_serial_i;
  input wire leg_entry_valid_s6_i;
  input wire [SERIAL_W-1:0] leg_entry_serial_s6_i;
  input wire stale_i;
  input wire leg_stale_s6_i;
  input wire [UT_STRATS-1:0] bank_req_i;
  input wire [UT_STRATS-1:0] bank_o;
  input wire cfg_req_i;
  input wire cfg_ack_o;
  input wire cfg_err_o;
  input wire [CFG_DATA_W-1:0] cfg_rdata_o;
  input wire [UT_WAYS-1:0] ord_valid_o;
  input wire [UT_WAYS*ORD_W-1:0] ord_o;
  input wire load_s6_i;
  input wire [MSGID_W-1:0] id_s6_i;
  input wire [UT_WAYS-1:0] ev_valid_s8_i;
  input wire [UT_WAYS*MSGID_W-1:0] ev_id_s8_i;

  // --------------------------------------------------------------------------
  // Order lanes
  // --------------------------------------------------------------------------
  function automatic bit one_per_strategy(input [UT_WAYS-1:0] valid, input [UT_WAYS*ORD_W-1:0] ord);
    for (int a = 0; a < UT_WAYS; a++) begin
      for (int b = a + 1; b < UT_WAYS; b++) begin
        if (valid[a] && valid[b] &&
            ord[a*ORD_W+ORD_STRAT_LSB+:STRAT_W] == ord[b*ORD_W+ORD_STRAT_LSB+:STRAT_W]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic bit lanes_named(input [UT_WAYS-1:0] valid, input [UT_WAYS*ORD_W-1:0] ord);
    for (int k = 0; k < UT_WAYS; k++) begin
      if (valid[k] && (ord[k*ORD_W+ORD_WAY_LSB+:WAY_W] != WAY_W'(k) ||
                       ord[k*ORD_W+ORD_FEED] != FEED[0])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_one_order_per_strategy :
  assert property (@(posedge clk) disable iff (!rst_n) one_per_strategy(ord_valid_o, ord_o));

  a_lane_is_way :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_named(ord_valid_o, ord_o));

  // --------------------------------------------------------------------------
  // Stale and frame verdicts
  // --------------------------------------------------------------------------
  function automatic bit verdicts_sane(input [UT_WAYS-1:0] valid, input [UT_WAYS*ORD_W-1:0] ord);
    bit [ORD_W-1:0] o;
    for (int k = 0; k < UT_WAYS; k++) begin
      o = ord[k*ORD_W+:ORD_W];
      if (!valid[k]) continue;
      if (o[ORD_VD_BAD] && !o[ORD_VD_KNOWN]) return 1'b0;
      if (o[ORD_LEG_BAD] && !o[ORD_LEG_KNOWN]) return 1'b0;
      if (!o[ORD_LEG_DEP] && (o[ORD_LEG_KNOWN] || o[ORD_LEG_PORT_LSB+:PORT_W] != 0 ||
                              o[ORD_LEG_TAG_LSB+:TAG_W] != 0)) begin
        return 1'b0;
      end
      if (UT_SPREAD == 0 && o[ORD_LEG_DEP]) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_verdict_fields :
  assert property (@(posedge clk) disable iff (!rst_n) verdicts_sane(ord_valid_o, ord_o));

  function automatic bit frames_bad(input [UT_WAYS-1:0] valid, input [UT_WAYS*ORD_W-1:0] ord);
    for (int k = 0; k < UT_WAYS; k++) begin
      if (valid[k] && !(ord[k*ORD_W+ORD_VD_KNOWN] && ord[k*ORD_W+ORD_VD_BAD])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Stale is sampled in the selection cycle, the one before the order leaves.
  // Only orders of a frame known bad leave after it, for their reject.
  a_no_order_after_stale :
  assert property (@(posedge clk) disable iff (!rst_n) stale_i |=> frames_bad(
      ord_valid_o, ord_o
  ));

  // The leg feed's stale state is taken in the leg read cycle and kept per
  // message, so no order leaves on a leg read while the leg feed was stale.
  localparam IDS = 1 << MSGID_W;
  reg [IDS-1:0] read_stale_q;

  always @(posedge clk) begin
    if (load_s6_i) read_stale_q[id_s6_i] <= leg_stale_s6_i;
  end

  function automatic bit leg_read_fresh(input [UT_WAYS-1:0] valid, input [UT_WAYS*ORD_W-1:0] ord,
                                        input [UT_WAYS*MSGID_W-1:0] ids, input [IDS-1:0] stale);
    for (int k = 0; k < UT_WAYS; k++) begin
      if (valid[k] && ord[k*ORD_W+ORD_LEG_DEP] && stale[ids[k*MSGID_W+:MSGID_W]]) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_no_leg_order_read_stale :
  assert property (@(posedge clk) disable iff (!rst_n) leg_read_fresh(
      ord_valid_o, ord_o, $past(ev_id_s8_i), $past(read_stale_q)
  ));

  // --------------------------------------------------------------------------
  // Pipeline invariants
  // --------------------------------------------------------------------------
  // the book delivers BR for the message whose slot rows are being loaded
  a_br_in_stage6 :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_s6_i |-> br_valid_i && br_i[BE_ID_LSB+:MSGID_W] == id_s6_i);

  // ways evaluated together belong to one message
  function automatic bit one_message(input [UT_WAYS-1:0] valid, input [UT_WAYS*MSGID_W-1:0] ids);
    for (int a = 0; a < UT_WAYS; a++) begin
      for (int b = a + 1; b < UT_WAYS; b++) begin
        if (valid[a] && valid[b] && ids[a*MSGID_W+:MSGID_W] != ids[b*MSGID_W+:MSGID_W]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_one_message_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) one_message(ev_valid_s8_i, ev_id_s8_i));

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  a_bank_takes_request :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      bank_o
  ) |-> bank_o == $past(
      bank_req_i
  ));

  a_bank_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      bank_o
  ) |-> $past(
      mh_valid_i && mh_i[MH_PKT_FIRST] || dec_idle_i
  ));

  // --------------------------------------------------------------------------
  // Configuration bus and legs
  // --------------------------------------------------------------------------
  a_ack_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack_o |-> cfg_req_i);

  a_no_leg_in_quote :
  assert property (@(posedge clk) disable iff (!rst_n) UT_SPREAD == 0 |-> !leg_rd_valid_o);

  // The pending frame's verdict is reloaded in the cycle its serial appears,
  // so no entry may hold that serial yet.
  a_leg_serial_not_written_yet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (leg_frame_new_i && leg_entry_valid_s6_i) |-> leg_entry_serial_s6_i != leg_frame_serial_i);

endmodule

bind ut_trg ut_trg_chk #(
    .FEED(FEED)
) ut_trg_chk_i (
    .clk                  (clk),
    .rst_n                (rst_n),
    .mh_valid_i           (mh_valid_i),
    .mh_i                 (mh_i),
    .dec_idle_i           (dec_idle_i),
    .br_valid_i           (br_valid_i),
    .br_i                 (br_i),
    .leg_rd_valid_o       (leg_rd_valid_o),
    .leg_frame_new_i      (leg_frame_new_i),
    .leg_frame_serial_i   (leg_frame_serial_i),
    .leg_entry_valid_s6_i (trg_valid_s6 && trg_pair_valid_s6 && trg_leg_frame_s6),
    .leg_entry_serial_s6_i(trg_leg_serial_s6),
    .stale_i              (stale_i),
    .leg_stale_s6_i       (trg_leg_stale_s6),
    .bank_req_i           (bank_req_i),
    .bank_o               (bank_o),
    .cfg_req_i            (cfg_req_i),
    .cfg_ack_o            (cfg_ack_o),
    .cfg_err_o            (cfg_err_o),
    .cfg_rdata_o          (cfg_rdata_o),
    .ord_valid_o          (ord_valid_o),
    .ord_o                (ord_o),
    .load_s6_i            (trg_valid_s6),
    .id_s6_i              (trg_id_s6),
    .ev_valid_s8_i        (trg_ev_valid_s8),
    .ev_id_s8_i           (trg_ev_id_s8)
);
