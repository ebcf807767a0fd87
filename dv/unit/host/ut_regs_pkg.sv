// ============================================================================
// ut_regs_pkg.sv : register header names for the host testbench
// ============================================================================

package ut_regs;

  // ==========================================================================
  // Header access
  // ==========================================================================
  import "DPI-C" pure function int unsigned ut_regs_value(input string name);
  import "DPI-C" pure function int unsigned ut_regs_strat_window(input int unsigned s);
  import "DPI-C" pure function int unsigned ut_regs_axuser_strat(input int unsigned s);
  import "DPI-C" pure function int unsigned ut_regs_data(input int unsigned i);
  import "DPI-C" pure function int unsigned ut_regs_cmd(input int unsigned unit, input int unsigned table_id, input int unsigned write);
  import "DPI-C" pure function int unsigned ut_regs_build_feeds(input int unsigned v);
  import "DPI-C" pure function int unsigned ut_regs_build_order_ports(input int unsigned v);
  import "DPI-C" pure function int unsigned ut_regs_build_strats(input int unsigned v);
  import "DPI-C" pure function int unsigned ut_regs_build_sessions(input int unsigned v);
  import "DPI-C" pure function int unsigned ut_regs_build_spread(input int unsigned v);
  import "DPI-C" pure function int unsigned ut_regs_port(input int unsigned p, input int unsigned r);
  import "DPI-C" pure function int unsigned ut_regs_feed(input int unsigned f, input int unsigned r);
  import "DPI-C" pure function int unsigned ut_regs_fs_gen(input int unsigned v);
  import "DPI-C" pure function int unsigned ut_regs_fs_dead(input int unsigned v);
  import "DPI-C" pure function int unsigned ut_regs_strat(input int unsigned s, input int unsigned r);
  import "DPI-C" pure function int unsigned ut_regs_sess(input int unsigned k, input int unsigned r);
  import "DPI-C" pure function int unsigned ut_regs_time(input int unsigned r);
  import "DPI-C" pure function int unsigned ut_regs_s_reason(input int unsigned r);
  import "DPI-C" pure function int unsigned ut_regs_unit_dec(input int unsigned f);
  import "DPI-C" pure function int unsigned ut_regs_unit_book(input int unsigned f);
  import "DPI-C" pure function int unsigned ut_regs_unit_trg(input int unsigned f);
  import "DPI-C" pure function int unsigned ut_regs_unit_txb(input int unsigned p);

  // ==========================================================================
  // Values
  // ==========================================================================
  int unsigned UT_AXIL_ADDR_W          = ut_regs_value("UT_AXIL_ADDR_W");
  int unsigned UT_WINDOW_SHIFT         = ut_regs_value("UT_WINDOW_SHIFT");
  int unsigned UT_GLOBAL_WINDOW        = ut_regs_value("UT_GLOBAL_WINDOW");
  int unsigned UT_AXUSER_ID_MASK       = ut_regs_value("UT_AXUSER_ID_MASK");
  int unsigned UT_AXUSER_ADMIN         = ut_regs_value("UT_AXUSER_ADMIN");
  int unsigned UT_REG_DATA0            = ut_regs_value("UT_REG_DATA0");
  int unsigned UT_DATA_WORDS           = ut_regs_value("UT_DATA_WORDS");
  int unsigned UT_REG_INDEX            = ut_regs_value("UT_REG_INDEX");
  int unsigned UT_REG_CMD              = ut_regs_value("UT_REG_CMD");
  int unsigned UT_REG_CMD_STATUS       = ut_regs_value("UT_REG_CMD_STATUS");
  int unsigned UT_CMD_TABLE_LSB        = ut_regs_value("UT_CMD_TABLE_LSB");
  int unsigned UT_CMD_TABLE_MASK       = ut_regs_value("UT_CMD_TABLE_MASK");
  int unsigned UT_CMD_UNIT_LSB         = ut_regs_value("UT_CMD_UNIT_LSB");
  int unsigned UT_CMD_UNIT_MASK        = ut_regs_value("UT_CMD_UNIT_MASK");
  int unsigned UT_CMD_WRITE            = ut_regs_value("UT_CMD_WRITE");
  int unsigned UT_CS_BUSY              = ut_regs_value("UT_CS_BUSY");
  int unsigned UT_CS_ERROR             = ut_regs_value("UT_CS_ERROR");
  int unsigned UT_CS_DONE              = ut_regs_value("UT_CS_DONE");
  int unsigned UT_REG_ID               = ut_regs_value("UT_REG_ID");
  int unsigned UT_REG_BUILD            = ut_regs_value("UT_REG_BUILD");
  int unsigned UT_REG_PORT_RESET       = ut_regs_value("UT_REG_PORT_RESET");
  int unsigned UT_REG_FW_COUNT         = ut_regs_value("UT_REG_FW_COUNT");
  int unsigned UT_ID_VALUE             = ut_regs_value("UT_ID_VALUE");
  int unsigned UT_REG_PORT_BASE        = ut_regs_value("UT_REG_PORT_BASE");
  int unsigned UT_PORT_STRIDE          = ut_regs_value("UT_PORT_STRIDE");
  int unsigned UT_PR_MAX_LEN           = ut_regs_value("UT_PR_MAX_LEN");
  int unsigned UT_PR_GROUP             = ut_regs_value("UT_PR_GROUP");
  int unsigned UT_PR_UDP               = ut_regs_value("UT_PR_UDP");
  int unsigned UT_PR_RX_FRAMES         = ut_regs_value("UT_PR_RX_FRAMES");
  int unsigned UT_PR_RX_BAD            = ut_regs_value("UT_PR_RX_BAD");
  int unsigned UT_PR_TX_FRAMES         = ut_regs_value("UT_PR_TX_FRAMES");
  int unsigned UT_PR_RX_DROP           = ut_regs_value("UT_PR_RX_DROP");
  int unsigned UT_PR_TX_REFUSED        = ut_regs_value("UT_PR_TX_REFUSED");
  int unsigned UT_PR_MAX_LEN_MASK      = ut_regs_value("UT_PR_MAX_LEN_MASK");
  int unsigned UT_PR_UDP_PORT_MASK     = ut_regs_value("UT_PR_UDP_PORT_MASK");
  int unsigned UT_PR_UDP_MATCH_EN      = ut_regs_value("UT_PR_UDP_MATCH_EN");
  int unsigned UT_REG_FEED_BASE        = ut_regs_value("UT_REG_FEED_BASE");
  int unsigned UT_FEED_STRIDE          = ut_regs_value("UT_FEED_STRIDE");
  int unsigned UT_FR_STATUS            = ut_regs_value("UT_FR_STATUS");
  int unsigned UT_FR_CLEAR             = ut_regs_value("UT_FR_CLEAR");
  int unsigned UT_FR_NEXT_SEQ          = ut_regs_value("UT_FR_NEXT_SEQ");
  int unsigned UT_FR_HOLE_TIMEOUT      = ut_regs_value("UT_FR_HOLE_TIMEOUT");
  int unsigned UT_FR_AGE_LIMIT         = ut_regs_value("UT_FR_AGE_LIMIT");
  int unsigned UT_FR_OOR_COUNT         = ut_regs_value("UT_FR_OOR_COUNT");
  int unsigned UT_FR_MSG_COUNT         = ut_regs_value("UT_FR_MSG_COUNT");
  int unsigned UT_FR_DUP_COUNT         = ut_regs_value("UT_FR_DUP_COUNT");
  int unsigned UT_FR_GAP_COUNT         = ut_regs_value("UT_FR_GAP_COUNT");
  int unsigned UT_FR_UNKNOWN           = ut_regs_value("UT_FR_UNKNOWN");
  int unsigned UT_FR_TRUNC             = ut_regs_value("UT_FR_TRUNC");
  int unsigned UT_FR_AGE_COUNT         = ut_regs_value("UT_FR_AGE_COUNT");
  int unsigned UT_FR_GAP_FIRST         = ut_regs_value("UT_FR_GAP_FIRST");
  int unsigned UT_FR_GAP_LAST          = ut_regs_value("UT_FR_GAP_LAST");
  int unsigned UT_FS_STALE             = ut_regs_value("UT_FS_STALE");
  int unsigned UT_FR_AGE_LIMIT_MASK    = ut_regs_value("UT_FR_AGE_LIMIT_MASK");
  int unsigned UT_REG_STRAT_BASE       = ut_regs_value("UT_REG_STRAT_BASE");
  int unsigned UT_STRAT_STRIDE         = ut_regs_value("UT_STRAT_STRIDE");
  int unsigned UT_SR_SESSION           = ut_regs_value("UT_SR_SESSION");
  int unsigned UT_SR_WEIGHT            = ut_regs_value("UT_SR_WEIGHT");
  int unsigned UT_SR_ROW_BASE          = ut_regs_value("UT_SR_ROW_BASE");
  int unsigned UT_SR_ROW_COUNT         = ut_regs_value("UT_SR_ROW_COUNT");
  int unsigned UT_SR_MAX_QTY           = ut_regs_value("UT_SR_MAX_QTY");
  int unsigned UT_SR_NOTIONAL_LO       = ut_regs_value("UT_SR_NOTIONAL_LO");
  int unsigned UT_SR_NOTIONAL_HI       = ut_regs_value("UT_SR_NOTIONAL_HI");
  int unsigned UT_SR_BAND              = ut_regs_value("UT_SR_BAND");
  int unsigned UT_SR_MAX_EXPOSURE      = ut_regs_value("UT_SR_MAX_EXPOSURE");
  int unsigned UT_SR_MAX_POSITION      = ut_regs_value("UT_SR_MAX_POSITION");
  int unsigned UT_SR_BUCKET_RATE       = ut_regs_value("UT_SR_BUCKET_RATE");
  int unsigned UT_SR_BUCKET_DEPTH      = ut_regs_value("UT_SR_BUCKET_DEPTH");
  int unsigned UT_SR_KILL              = ut_regs_value("UT_SR_KILL");
  int unsigned UT_SR_TTL               = ut_regs_value("UT_SR_TTL");
  int unsigned UT_SR_SHARE_RATE        = ut_regs_value("UT_SR_SHARE_RATE");
  int unsigned UT_SR_SHARE_DEPTH       = ut_regs_value("UT_SR_SHARE_DEPTH");
  int unsigned UT_SR_SESSION_MASK      = ut_regs_value("UT_SR_SESSION_MASK");
  int unsigned UT_SR_WEIGHT_MASK       = ut_regs_value("UT_SR_WEIGHT_MASK");
  int unsigned UT_SR_ROW_BASE_MASK     = ut_regs_value("UT_SR_ROW_BASE_MASK");
  int unsigned UT_SR_ROW_COUNT_MASK    = ut_regs_value("UT_SR_ROW_COUNT_MASK");
  int unsigned UT_SR_BUCKET_DEPTH_MASK = ut_regs_value("UT_SR_BUCKET_DEPTH_MASK");
  int unsigned UT_SR_KILL_BIT          = ut_regs_value("UT_SR_KILL_BIT");
  int unsigned UT_SR_KILL_ON_LATE_FAIL = ut_regs_value("UT_SR_KILL_ON_LATE_FAIL");
  int unsigned UT_REG_SESS_BASE        = ut_regs_value("UT_REG_SESS_BASE");
  int unsigned UT_SESS_STRIDE          = ut_regs_value("UT_SESS_STRIDE");
  int unsigned UT_SE_RATE              = ut_regs_value("UT_SE_RATE");
  int unsigned UT_SE_DEPTH             = ut_regs_value("UT_SE_DEPTH");
  int unsigned UT_SE_RING_LO           = ut_regs_value("UT_SE_RING_LO");
  int unsigned UT_SE_RING_HI           = ut_regs_value("UT_SE_RING_HI");
  int unsigned UT_SE_RING_SIZE         = ut_regs_value("UT_SE_RING_SIZE");
  int unsigned UT_SE_RING_HEAD         = ut_regs_value("UT_SE_RING_HEAD");
  int unsigned UT_SE_RING_TAIL         = ut_regs_value("UT_SE_RING_TAIL");
  int unsigned UT_SE_RING_STATUS       = ut_regs_value("UT_SE_RING_STATUS");
  int unsigned UT_REG_TIME_BASE        = ut_regs_value("UT_REG_TIME_BASE");
  int unsigned UT_TR_NOW_LO            = ut_regs_value("UT_TR_NOW_LO");
  int unsigned UT_TR_NOW_HI            = ut_regs_value("UT_TR_NOW_HI");
  int unsigned UT_TR_INCR              = ut_regs_value("UT_TR_INCR");
  int unsigned UT_TR_ADJUST_LO         = ut_regs_value("UT_TR_ADJUST_LO");
  int unsigned UT_TR_ADJUST_HI         = ut_regs_value("UT_TR_ADJUST_HI");
  int unsigned UT_TR_CYCLE             = ut_regs_value("UT_TR_CYCLE");
  int unsigned UT_TR_INCR_NOMINAL      = ut_regs_value("UT_TR_INCR_NOMINAL");
  int unsigned UT_REG_S_STATUS         = ut_regs_value("UT_REG_S_STATUS");
  int unsigned UT_REG_S_SWITCH         = ut_regs_value("UT_REG_S_SWITCH");
  int unsigned UT_REG_S_ORDERS         = ut_regs_value("UT_REG_S_ORDERS");
  int unsigned UT_REG_S_REJECTS        = ut_regs_value("UT_REG_S_REJECTS");
  int unsigned UT_REG_S_EXTRA          = ut_regs_value("UT_REG_S_EXTRA");
  int unsigned UT_REG_S_LEG_MISS       = ut_regs_value("UT_REG_S_LEG_MISS");
  int unsigned UT_REG_S_ABORTED        = ut_regs_value("UT_REG_S_ABORTED");
  int unsigned UT_REG_S_LATE_FAIL      = ut_regs_value("UT_REG_S_LATE_FAIL");
  int unsigned UT_REG_S_RING_DROP      = ut_regs_value("UT_REG_S_RING_DROP");
  int unsigned UT_REG_S_RING_LO        = ut_regs_value("UT_REG_S_RING_LO");
  int unsigned UT_REG_S_RING_HI        = ut_regs_value("UT_REG_S_RING_HI");
  int unsigned UT_REG_S_RING_SIZE      = ut_regs_value("UT_REG_S_RING_SIZE");
  int unsigned UT_REG_S_RING_HEAD      = ut_regs_value("UT_REG_S_RING_HEAD");
  int unsigned UT_REG_S_RING_TAIL      = ut_regs_value("UT_REG_S_RING_TAIL");
  int unsigned UT_REG_S_RING_STATUS    = ut_regs_value("UT_REG_S_RING_STATUS");
  int unsigned UT_RG_ENABLE            = ut_regs_value("UT_RG_ENABLE");
  int unsigned UT_RG_ERROR             = ut_regs_value("UT_RG_ERROR");
  int unsigned UT_RG_FULL              = ut_regs_value("UT_RG_FULL");
  int unsigned UT_SS_BANK              = ut_regs_value("UT_SS_BANK");
  int unsigned UT_SS_PENDING           = ut_regs_value("UT_SS_PENDING");
  int unsigned UT_SS_KILLED            = ut_regs_value("UT_SS_KILLED");
  int unsigned UT_S_SWITCH_REQUEST     = ut_regs_value("UT_S_SWITCH_REQUEST");
  int unsigned UT_UNIT_RISK            = ut_regs_value("UT_UNIT_RISK");
  int unsigned UT_UNIT_TIME            = ut_regs_value("UT_UNIT_TIME");
  int unsigned UT_TBL_DEC_FRAME        = ut_regs_value("UT_TBL_DEC_FRAME");
  int unsigned UT_TBL_DEC_TYPE         = ut_regs_value("UT_TBL_DEC_TYPE");
  int unsigned UT_TBL_BOOK_ENTRY       = ut_regs_value("UT_TBL_BOOK_ENTRY");
  int unsigned UT_TBL_TRG_SLOT         = ut_regs_value("UT_TBL_TRG_SLOT");
  int unsigned UT_TBL_TRG_ARM          = ut_regs_value("UT_TBL_TRG_ARM");
  int unsigned UT_TBL_TRG_PAIR         = ut_regs_value("UT_TBL_TRG_PAIR");
  int unsigned UT_TBL_RISK_SLOT        = ut_regs_value("UT_TBL_RISK_SLOT");
  int unsigned UT_TBL_TXB_TEMPLATE     = ut_regs_value("UT_TBL_TXB_TEMPLATE");
  int unsigned UT_TBL_TXB_SESSION      = ut_regs_value("UT_TBL_TXB_SESSION");
  int unsigned UT_TBL_TIME_HIST        = ut_regs_value("UT_TBL_TIME_HIST");

  // ==========================================================================
  // Macros
  // ==========================================================================
  function automatic int unsigned UT_STRAT_WINDOW(int unsigned s);
    return ut_regs_strat_window(s);
  endfunction

  function automatic int unsigned UT_AXUSER_STRAT(int unsigned s);
    return ut_regs_axuser_strat(s);
  endfunction

  function automatic int unsigned UT_REG_DATA(int unsigned i);
    return ut_regs_data(i);
  endfunction

  function automatic int unsigned UT_CMD(int unsigned unit, int unsigned table_id, int unsigned write);
    return ut_regs_cmd(unit, table_id, write);
  endfunction

  function automatic int unsigned UT_BUILD_FEEDS(int unsigned v);
    return ut_regs_build_feeds(v);
  endfunction

  function automatic int unsigned UT_BUILD_ORDER_PORTS(int unsigned v);
    return ut_regs_build_order_ports(v);
  endfunction

  function automatic int unsigned UT_BUILD_STRATS(int unsigned v);
    return ut_regs_build_strats(v);
  endfunction

  function automatic int unsigned UT_BUILD_SESSIONS(int unsigned v);
    return ut_regs_build_sessions(v);
  endfunction

  function automatic int unsigned UT_BUILD_SPREAD(int unsigned v);
    return ut_regs_build_spread(v);
  endfunction

  function automatic int unsigned UT_REG_PORT(int unsigned p, int unsigned r);
    return ut_regs_port(p, r);
  endfunction

  function automatic int unsigned UT_REG_FEED(int unsigned f, int unsigned r);
    return ut_regs_feed(f, r);
  endfunction

  function automatic int unsigned UT_FS_GEN(int unsigned v);
    return ut_regs_fs_gen(v);
  endfunction

  function automatic int unsigned UT_FS_DEAD(int unsigned v);
    return ut_regs_fs_dead(v);
  endfunction

  function automatic int unsigned UT_REG_STRAT(int unsigned s, int unsigned r);
    return ut_regs_strat(s, r);
  endfunction

  function automatic int unsigned UT_REG_SESS(int unsigned k, int unsigned r);
    return ut_regs_sess(k, r);
  endfunction

  function automatic int unsigned UT_REG_TIME(int unsigned r);
    return ut_regs_time(r);
  endfunction

  function automatic int unsigned UT_REG_S_REASON(int unsigned r);
    return ut_regs_s_reason(r);
  endfunction

  function automatic int unsigned UT_UNIT_DEC(int unsigned f);
    return ut_regs_unit_dec(f);
  endfunction

  function automatic int unsigned UT_UNIT_BOOK(int unsigned f);
    return ut_regs_unit_book(f);
  endfunction

  function automatic int unsigned UT_UNIT_TRG(int unsigned f);
    return ut_regs_unit_trg(f);
  endfunction

  function automatic int unsigned UT_UNIT_TXB(int unsigned p);
    return ut_regs_unit_txb(p);
  endfunction

endpackage
