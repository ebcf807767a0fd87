+incdir+rtl/include
+incdir+rtl/include/quote
rtl/ut_ram_1p.v
rtl/ut_ram_1r1w.v
rtl/ut_fifo.v
rtl/ut_rr_pick.v
rtl/ut_rst_sync.v
rtl/ut_crc32.v
rtl/ut_csum.v
rtl/ut_time_hist.v
rtl/ut_time.v
rtl/ut_host_axil.v
rtl/ut_host_cmd.v
rtl/ut_host_cnt.v
rtl/ut_host_evt.v
rtl/ut_host_evt_park.v
rtl/ut_host_evt_regs.v
rtl/ut_host_evt_stage.v
rtl/ut_host_evt_stamp.v
rtl/ut_host_limits.v
rtl/ut_host_regs.v
rtl/ut_host_rx.v
rtl/ut_host_tx.v
rtl/ut_host.v
rtl/ut_rxmac.v
rtl/ut_parse.v
rtl/ut_arb_ebuf.v
rtl/ut_arb_feed.v
rtl/ut_arb_line.v
rtl/ut_arb.v
rtl/ut_dec_table.v
rtl/ut_dec_value.v
rtl/ut_dec.v
rtl/ut_book_cfg.v
rtl/ut_book_ctx.v
rtl/ut_book.v
rtl/ut_trg_cfg.v
rtl/ut_trg_msg.v
rtl/ut_trg_sel.v
rtl/ut_trg_snoop.v
rtl/ut_trg_vsb.v
rtl/ut_trg_way.v
rtl/ut_trg.v
rtl/ut_risk_gate.v
rtl/ut_risk_relq.v
rtl/ut_risk_slots.v
rtl/ut_risk.v
rtl/ut_sched_arb.v
rtl/ut_sched_bucket.v
rtl/ut_sched_queue.v
rtl/ut_sched_snoop.v
rtl/ut_sched.v
rtl/ut_txb_host.v
rtl/ut_txb_patch.v
rtl/ut_txb_session.v
rtl/ut_txb_vd.v
rtl/ut_txb_xgmii.v
rtl/ut_txb.v
rtl/ut_top.v
