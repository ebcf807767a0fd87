// ============================================================================
// ut_defs.vh : records between units, tables and register map
// ============================================================================
// Include after ut_build.vh. Every record is a packed vector; its valid and
// ready signals travel beside it.

// ----------------------------------------------------------------------------
// Common widths
// ----------------------------------------------------------------------------
localparam STRAT_W      = 4;
localparam SESSION_W    = 4;
localparam PORT_W       = 3;
localparam FEED_W       = 1;
localparam TAG_W        = 8;
localparam INSTR_W      = 14;
localparam MSGID_W      = 3;
localparam TYPE_W       = 5;
localparam FIDX_W       = 4;
localparam VALUE_W      = 64;
localparam ROLE_W       = 3;
localparam WAY_W        = 3;
localparam ROW_W        = 9;
localparam TMPL_W       = 7;
localparam RSLOT_W      = 10;
localparam PRICE_W      = 32;
localparam QTY_W        = 32;
localparam SEQ_W        = 32;
localparam STAMP_W      = 16;
localparam SERIAL_W     = 16;
localparam BOOKVAL_W    = 32;
localparam FIELDS       = 12;
localparam TYPES        = 32;
localparam TERMS        = 4;
localparam LANES        = 4;

// ----------------------------------------------------------------------------
// Ways of one strategy counted in a cycle
// ----------------------------------------------------------------------------
localparam WAY_CNT_W = $clog2(UT_WAYS + 1);

// ----------------------------------------------------------------------------
// XGMII control characters
// ----------------------------------------------------------------------------
localparam [7:0] XG_IDLE  = 8'h07;
localparam [7:0] XG_START = 8'hFB;
localparam [7:0] XG_TERM  = 8'hFD;
localparam [7:0] XG_ERROR = 8'hFE;
localparam [7:0] XG_PRE   = 8'h55;
localparam [7:0] XG_SFD   = 8'hD5;

// ----------------------------------------------------------------------------
// Beat: rxmac -> parse (frame), parse -> arb and host (payload)
// ----------------------------------------------------------------------------
localparam BT_DATA_LSB  = 0;
localparam BT_DATA_W    = 32;
localparam BT_BE_LSB    = 32;
localparam BT_BE_W      = 4;
localparam BT_SOF       = 36;
localparam BT_EOF       = 37;
localparam BT_TAG_LSB   = 38;
localparam BT_W         = 46;

// ----------------------------------------------------------------------------
// Frame verdict: rxmac -> parse, parse -> scoreboard and arb
// ----------------------------------------------------------------------------
localparam VD_GOOD      = 0;
localparam VD_TAG_LSB   = 1;
localparam VD_W         = 9;

// ----------------------------------------------------------------------------
// Feed beat: arb -> dec (valid/ready)
// ----------------------------------------------------------------------------
// Header bytes never reach the decoder. The first beat of a packet carries
// the packet's sequence number and message count. SETTLED marks a beat whose
// frame was known good before the beat left the arbiter.
localparam AD_DATA_LSB  = 0;
localparam AD_BE_LSB    = 32;
localparam AD_SOP       = 36;
localparam AD_EOP       = 37;
localparam AD_SKIP_LSB  = 38;
localparam AD_SKIP_W    = 16;
localparam AD_PORT_LSB  = 54;
localparam AD_TAG_LSB   = 57;
localparam AD_STAMP_LSB = 65;
localparam AD_SOF_LSB   = 81;
localparam AD_SEQ_LSB   = 97;
localparam AD_CNT_LSB   = 129;
localparam AD_CNT_W     = 16;
localparam AD_SETTLED   = 145;
localparam AD_W         = 146;

// ----------------------------------------------------------------------------
// Decoder outputs: message header, instrument strobe, field lanes, end
// ----------------------------------------------------------------------------
localparam MH_ID_LSB    = 0;
localparam MH_TYPE_LSB  = 3;
localparam MH_SEQ_LSB   = 8;
localparam MH_PORT_LSB  = 40;
localparam MH_TAG_LSB   = 43;
localparam MH_AGE_OK    = 51;
localparam MH_PKT_FIRST = 52;
localparam MH_STAMP_LSB = 53;
localparam MH_SOF_LSB   = 69;
localparam MH_SETTLED   = 85;
localparam MH_W         = 86;

localparam IS_ID_LSB    = 0;
localparam IS_INSTR_LSB = 3;
localparam IS_IN_RANGE  = 17;
localparam IS_BOOK_LAST = 18;
localparam IS_STAMP_LSB = 19;
localparam IS_W         = 35;

localparam FL_ID_LSB    = 0;
localparam FL_IDX_LSB   = 3;
localparam FL_ROLE_LSB  = 7;
localparam FL_VALUE_LSB = 10;
localparam FL_STAMP_LSB = 74;
localparam FL_BOOK_LAST = 90;
localparam FL_W         = 91;

localparam ME_ID_LSB    = 0;
localparam ME_OK        = 3;
localparam ME_W         = 4;

// field roles
localparam [ROLE_W-1:0] ROLE_NONE   = 3'd0;
localparam [ROLE_W-1:0] ROLE_INSTR  = 3'd1;
localparam [ROLE_W-1:0] ROLE_BID_PX = 3'd2;
localparam [ROLE_W-1:0] ROLE_BID_SZ = 3'd3;
localparam [ROLE_W-1:0] ROLE_ASK_PX = 3'd4;
localparam [ROLE_W-1:0] ROLE_ASK_SZ = 3'd5;
localparam [ROLE_W-1:0] ROLE_TRD_PX = 3'd6;
localparam [ROLE_W-1:0] ROLE_TRD_SZ = 3'd7;

// ----------------------------------------------------------------------------
// Book entry and book -> trg records
// ----------------------------------------------------------------------------
localparam BK_BID_PX    = 0;
localparam BK_BID_SZ    = 32;
localparam BK_ASK_PX    = 64;
localparam BK_ASK_SZ    = 96;
localparam BK_TRD_PX    = 128;
localparam BK_TRD_SZ    = 160;
localparam BK_SEQ       = 192;
localparam BK_W         = 224;

// entry as stored before the message (BR) and after it (BM)
localparam BE_ID_LSB    = 0;
localparam BE_ENTRY_LSB = 3;
localparam BE_W         = 227;

// leg mirror entry, with the serial of the frame that last wrote it
localparam LEG_BID        = 0;
localparam LEG_ASK        = 32;
localparam LEG_SERIAL_LSB = 64;
localparam LEG_FRAME      = 80;
localparam LEG_W          = 81;

// ----------------------------------------------------------------------------
// Order request: trg -> risk -> sched
// ----------------------------------------------------------------------------
localparam ORD_STRAT_LSB = 0;
localparam ORD_WAY_LSB   = 4;
localparam ORD_ROW_LSB   = 7;
localparam ORD_TMPL_LSB  = 16;
localparam ORD_SIDE      = 23;
localparam ORD_PRICE_LSB = 24;
localparam ORD_QTY_LSB   = 56;
localparam ORD_RSLOT_LSB = 88;
localparam ORD_FEED      = 98;
localparam ORD_PORT_LSB  = 99;
localparam ORD_TAG_LSB   = 102;
localparam ORD_MID_LSB   = 110;
localparam ORD_INSTR_LSB = 142;
localparam ORD_SEQ_LSB   = 156;
localparam ORD_STAMP_LSB = 188;
localparam ORD_VD_KNOWN  = 204;
localparam ORD_VD_BAD    = 205;
localparam ORD_LEG_DEP   = 206;
localparam ORD_LEG_PORT_LSB = 207;
localparam ORD_LEG_TAG_LSB  = 210;
localparam ORD_LEG_KNOWN = 218;
localparam ORD_LEG_BAD   = 219;
localparam ORD_SOF_LSB   = 220;
localparam ORD_W         = 236;

// ----------------------------------------------------------------------------
// Reject record: risk, sched -> host
// ----------------------------------------------------------------------------
localparam RJ_STRAT_LSB  = 0;
localparam RJ_REASON_LSB = 4;
localparam RJ_SEQ_LSB    = 8;
localparam RJ_QTY_LSB    = 40;
localparam RJ_PRICE_LSB  = 72;
localparam RJ_SOF_LSB    = 104;
localparam RJ_W          = 120;

localparam [3:0] RJ_MAX_QTY   = 4'd1;
localparam [3:0] RJ_NOTIONAL  = 4'd2;
localparam [3:0] RJ_BAND      = 4'd3;
localparam [3:0] RJ_EXPOSURE  = 4'd4;
localparam [3:0] RJ_POSITION  = 4'd5;
localparam [3:0] RJ_BUCKET    = 4'd6;
localparam [3:0] RJ_KILL      = 4'd7;
localparam [3:0] RJ_QUEUE     = 4'd8;
localparam [3:0] RJ_TTL       = 4'd9;
localparam [3:0] RJ_FRAME_BAD = 4'd10;

// reasons each reject lane can carry, bit r for reason r
localparam [15:0] RJ_RISK_REASONS  = 16'h05FE;
localparam [15:0] RJ_EARLY_REASONS = 16'h0500;
localparam [15:0] RJ_SCHED_REASONS = 16'h0680;

// ----------------------------------------------------------------------------
// Grant: sched -> txb
// ----------------------------------------------------------------------------
localparam GR_ORD_LSB     = 0;
localparam GR_SESSION_LSB = 236;
localparam GR_KIND_LSB    = 240;
localparam GR_W           = 242;

localparam [1:0] KIND_ORDER = 2'd0;
localparam [1:0] KIND_HOST  = 2'd1;
localparam [1:0] KIND_RETX  = 2'd2;

// ----------------------------------------------------------------------------
// Exposure release: txb, sched -> risk
// ----------------------------------------------------------------------------
localparam REL_STRAT_LSB = 0;
localparam REL_RSLOT_LSB = 4;
localparam REL_SIDE      = 14;
localparam REL_QTY_LSB   = 15;
localparam REL_W         = 47;

// ----------------------------------------------------------------------------
// Session transmit record: txb -> host
// ----------------------------------------------------------------------------
localparam STX_SESSION_LSB = 0;
localparam STX_SEQ_LSB     = 4;
localparam STX_LEN_LSB     = 36;
localparam STX_STRAT_LSB   = 52;
localparam STX_KIND_LSB    = 56;
localparam STX_ABORT       = 58;
localparam STX_PRICE_LSB   = 59;
localparam STX_QTY_LSB     = 91;
localparam STX_CLORD_LSB   = 123;
localparam STX_SOF_LSB     = 155;
localparam STX_DEC_LSB     = 171;
localparam STX_TXC_LSB     = 187;
localparam STX_MSEQ_LSB    = 203;
localparam STX_FEED        = 235;
localparam STX_STARTED     = 236;
localparam STX_W           = 237;

// ----------------------------------------------------------------------------
// Event record: any unit -> host
// ----------------------------------------------------------------------------
localparam EV_TYPE_LSB   = 0;
localparam EV_STRAT_LSB  = 4;
localparam EV_REASON_LSB = 8;
localparam EV_SEQ_LSB    = 12;
localparam EV_COUNT_LSB  = 44;
localparam EV_AUX_LSB    = 60;
localparam EV_SOF_LSB    = 124;
localparam EV_TXC_LSB    = 140;
localparam EV_W          = 156;

localparam [3:0] EV_SENT     = 4'd1;
localparam [3:0] EV_REJECT   = 4'd2;
localparam [3:0] EV_ABORT    = 4'd3;
localparam [3:0] EV_GAP      = 4'd4;
localparam [3:0] EV_STALE    = 4'd5;
localparam [3:0] EV_LATEFAIL = 4'd6;
localparam [3:0] EV_DROP     = 4'd7;
localparam [3:0] EV_DEAD     = 4'd8;

// causes of gap, stale and dead events (EV_REASON)
localparam [3:0] GC_PASSED   = 4'd1;
localparam [3:0] GC_DEAD     = 4'd2;
localparam [3:0] GC_TIMEOUT  = 4'd3;
localparam [3:0] GC_FULL     = 4'd4;
localparam [3:0] GC_BAD      = 4'd5;
localparam [3:0] GC_BEHIND   = 4'd6;

// ----------------------------------------------------------------------------
// Staged event record: host staging -> event master
// ----------------------------------------------------------------------------
localparam RC_KIND_LSB    = 0;
localparam RC_REASON_LSB  = 4;
localparam RC_STRAT_LSB   = 8;
localparam RC_COUNT_LSB   = 12;
localparam RC_FIRST_LSB   = 28;
localparam RC_LAST_LSB    = 60;
localparam RC_SESSION_LSB = 92;
localparam RC_FEED        = 96;
localparam RC_LINE        = 97;
localparam RC_SOF_LSB     = 98;
localparam RC_SOF_EN      = 114;
localparam RC_TXC_LSB     = 115;
localparam RC_TXC_EN      = 131;
localparam RC_PRICE_LSB   = 132;
localparam RC_QTY_LSB     = 164;
localparam RC_CLORD_LSB   = 196;
localparam RC_TCPSEQ_LSB  = 228;
localparam RC_LEN_LSB     = 260;
localparam RC_ABORT       = 276;
localparam RC_FKIND_LSB   = 277;
localparam RC_W           = 279;

// ----------------------------------------------------------------------------
// Host frame streams: s_axis_tuser and m_axis_tuser
// ----------------------------------------------------------------------------
localparam HT_SESSION_LSB = 0;
localparam HT_ON_SESSION  = 4;
localparam HT_RETX        = 5;
localparam HT_PORT_LSB    = 8;
localparam HT_W           = 16;
localparam HOST_FRAME_MAX = 128;

localparam HR_PORT_LSB    = 0;
localparam HR_GOOD        = 3;
localparam HR_W           = 8;

// ----------------------------------------------------------------------------
// Configuration bus: host -> units, request held until acknowledge
// ----------------------------------------------------------------------------
localparam CFG_DATA_W     = 320;
localparam CFG_WRITE      = 0;
localparam CFG_TABLE_LSB  = 1;
localparam CFG_INDEX_LSB  = 5;
localparam CFG_STRAT_LSB  = 21;
localparam CFG_ADMIN      = 25;
localparam CFG_UNIT_LSB   = 26;
localparam CFG_DATA_LSB   = 31;
localparam CFG_W          = 351;

// unit identifiers (base plus feed or port number)
localparam [4:0] CFG_UNIT_DEC   = 5'd0;
localparam [4:0] CFG_UNIT_BOOK  = 5'd2;
localparam [4:0] CFG_UNIT_TRG   = 5'd4;
localparam [4:0] CFG_UNIT_ARB   = 5'd6;
localparam [4:0] CFG_UNIT_RISK  = 5'd8;
localparam [4:0] CFG_UNIT_SCHED = 5'd9;
localparam [4:0] CFG_UNIT_TIME  = 5'd10;
localparam [4:0] CFG_UNIT_TXB   = 5'd16;

// tables within a unit
localparam [3:0] TBL_DEC_FRAME    = 4'd0;
localparam [3:0] TBL_DEC_TYPE     = 4'd1;
localparam [3:0] TBL_BOOK_ENTRY   = 4'd0;
localparam [3:0] TBL_TRG_SLOT     = 4'd0;
localparam [3:0] TBL_TRG_ARM      = 4'd1;
localparam [3:0] TBL_TRG_PAIR     = 4'd2;
localparam [3:0] TBL_RISK_SLOT    = 4'd0;
localparam [3:0] TBL_TXB_TEMPLATE = 4'd0;
localparam [3:0] TBL_TXB_SESSION  = 4'd1;
localparam [3:0] TBL_TIME_HIST    = 4'd0;

// ----------------------------------------------------------------------------
// Table data layouts (bit positions in the 320-bit staging data)
// ----------------------------------------------------------------------------
// decoder frame layout
localparam DF_HDR_LEN_LSB   = 0;
localparam DF_SEQ_OFF_LSB   = 8;
localparam DF_SEQ_WM1_LSB   = 16;
localparam DF_SEQ_BE        = 19;
localparam DF_CNT_OFF_LSB   = 20;
localparam DF_CNT_WM1_LSB   = 28;
localparam DF_CNT_BE        = 31;
localparam DF_LEN_OFF_LSB   = 32;
localparam DF_LEN_WM1_LSB   = 40;
localparam DF_LEN_BE        = 43;
localparam DF_TYPE_OFF_LSB  = 44;
localparam DF_W             = 52;

// decoder message type: code, enable, then 12 field descriptors
localparam DT_CODE_LSB      = 0;
localparam DT_ENABLE        = 8;
localparam DT_FIELD_LSB     = 16;
localparam DT_FIELD_W       = 16;
localparam DT_W             = 208;

// one field descriptor
localparam FD_OFF_LSB       = 0;
localparam FD_OFF_W         = 7;
localparam FD_WM1_LSB       = 7;
localparam FD_BE            = 10;
localparam FD_SIGNED        = 11;
localparam FD_ROLE_LSB      = 12;
localparam FD_ENABLE        = 15;

// trigger slot, one bank copy
localparam SL_ARMED         = 0;
localparam SL_OWNER_LSB     = 1;
localparam SL_TYPE_LSB      = 5;
localparam SL_INSTR_LSB     = 10;
localparam SL_LEG_LSB       = 24;
localparam SL_SIDE          = 38;
localparam SL_TERM_LSB      = 40;
localparam SL_TERM_W        = 40;
localparam SL_TMPL_LSB      = 200;
localparam SL_PSRC_LSB      = 207;
localparam SL_POFF_LSB      = 212;
localparam SL_QTY_LSB       = 244;
localparam SL_RSLOT_LSB     = 276;
localparam SL_W             = 286;

// one condition term
localparam TM_OPD_LSB       = 0;
localparam TM_OPD_W         = 5;
localparam TM_CMP_LSB       = 5;
localparam TM_CMP_W         = 3;
localparam TM_THR_LSB       = 8;
localparam TM_THR_W         = 32;

// term operands
localparam [4:0] OPD_BID_PX     = 5'd16;
localparam [4:0] OPD_BID_SZ     = 5'd17;
localparam [4:0] OPD_ASK_PX     = 5'd18;
localparam [4:0] OPD_ASK_SZ     = 5'd19;
localparam [4:0] OPD_TRD_PX     = 5'd20;
localparam [4:0] OPD_TRD_SZ     = 5'd21;
localparam [4:0] OPD_SPREAD     = 5'd22;
localparam [4:0] OPD_LEG_BID    = 5'd24;
localparam [4:0] OPD_LEG_ASK    = 5'd25;
localparam [4:0] OPD_EDGE_BUY   = 5'd26;
localparam [4:0] OPD_EDGE_SELL  = 5'd27;
localparam [4:0] OPD_ZERO       = 5'd31;

// term comparisons, signed 64-bit against the sign-extended threshold
localparam [2:0] CMP_TRUE   = 3'd0;
localparam [2:0] CMP_EQ     = 3'd1;
localparam [2:0] CMP_NE     = 3'd2;
localparam [2:0] CMP_LT     = 3'd3;
localparam [2:0] CMP_LE     = 3'd4;
localparam [2:0] CMP_GT     = 3'd5;
localparam [2:0] CMP_GE     = 3'd6;
localparam [2:0] CMP_FALSE  = 3'd7;

// arm list write (one way) and read (all ways)
localparam AW_VALID         = 0;
localparam AW_WAY_LSB       = 1;
localparam AW_ROW_LSB       = 4;
localparam AR_WAY_W         = 10;

// pair entry
localparam PR_INSTR_LSB     = 0;
localparam PR_VALID         = 14;

// risk slot operation
localparam RS_QTY_LSB       = 0;
localparam RS_OP_LSB        = 32;
localparam RS_SIDE          = 34;
localparam RS_POS_LSB       = 64;
localparam [1:0] RS_OP_READ   = 2'd0;
localparam [1:0] RS_OP_FILL   = 2'd1;
localparam [1:0] RS_OP_CANCEL = 2'd2;
localparam [1:0] RS_OP_SET    = 2'd3;

// session state
localparam SS_SND_NXT_LSB   = 0;
localparam SS_ACK_LSB       = 32;
localparam SS_WINDOW_LSB    = 64;
localparam SS_CLORD_LSB     = 96;
localparam SS_MASK_LSB      = 128;
localparam SS_MASK_W        = 5;
localparam SS_IPID_LSB      = 144;

// template descriptor bytes
localparam TD_LEN           = 124;
localparam TD_PRICE_OFF     = 125;
localparam TD_QTY_OFF       = 126;
localparam TD_CLORD_OFF     = 127;
localparam IP_ID_OFF        = 18;
localparam IP_SUM_OFF       = 24;
localparam TCP_SEQ_OFF      = 38;
localparam TCP_ACK_OFF      = 42;
localparam TCP_WIN_OFF      = 48;
localparam TCP_SUM_OFF      = 50;
localparam TCP_PAYLOAD_OFF  = 54;

// ----------------------------------------------------------------------------
// Register map (byte offsets)
// ----------------------------------------------------------------------------
localparam WINDOW_SHIFT     = 16;
localparam AXIL_ADDR_W      = 21;
localparam AXIL_USER_W      = 5;
localparam AXIL_USER_ADMIN  = 4;

// staging and command, in the global and every strategy window
localparam [15:0] REG_DATA0       = 16'h0100;
localparam [15:0] REG_INDEX       = 16'h0140;
localparam [15:0] REG_CMD         = 16'h0144;
localparam [15:0] REG_CMD_STATUS  = 16'h0148;
localparam CMD_TABLE_LSB          = 0;
localparam CMD_UNIT_LSB           = 4;
localparam CMD_WRITE              = 12;
localparam CS_BUSY                = 0;
localparam CS_ERROR               = 1;
localparam CS_DONE                = 2;

// global window
localparam [15:0] REG_ID          = 16'h0000;
localparam [15:0] REG_BUILD       = 16'h0004;
localparam [15:0] REG_PORT_RESET  = 16'h0008;
localparam [15:0] REG_FW_COUNT    = 16'h000C;
localparam [31:0] UT_ID_VALUE     = 32'h5554_0001;

localparam [15:0] REG_PORT_BASE   = 16'h0400;
localparam PORT_STRIDE            = 32;
localparam [7:0] PR_MAX_LEN       = 8'h00;
localparam [7:0] PR_GROUP         = 8'h04;
localparam [7:0] PR_UDP           = 8'h08;
localparam [7:0] PR_RX_FRAMES     = 8'h0C;
localparam [7:0] PR_RX_BAD        = 8'h10;
localparam [7:0] PR_TX_FRAMES     = 8'h14;
localparam [7:0] PR_RX_DROP       = 8'h18;
localparam [7:0] PR_TX_REFUSED    = 8'h1C;

localparam [15:0] REG_FEED_BASE   = 16'h0800;
localparam FEED_STRIDE            = 64;
localparam [7:0] FR_STATUS        = 8'h00;
localparam [7:0] FR_CLEAR         = 8'h04;
localparam [7:0] FR_NEXT_SEQ      = 8'h08;
localparam [7:0] FR_HOLE_TIMEOUT  = 8'h0C;
localparam [7:0] FR_AGE_LIMIT     = 8'h10;
localparam [7:0] FR_OOR_COUNT     = 8'h14;
localparam [7:0] FR_MSG_COUNT     = 8'h18;
localparam [7:0] FR_DUP_COUNT     = 8'h1C;
localparam [7:0] FR_GAP_COUNT     = 8'h20;
localparam [7:0] FR_UNKNOWN       = 8'h24;
localparam [7:0] FR_TRUNC         = 8'h28;
localparam [7:0] FR_AGE_COUNT     = 8'h2C;
localparam [7:0] FR_GAP_FIRST     = 8'h30;
localparam [7:0] FR_GAP_LAST      = 8'h34;
localparam FS_STALE               = 0;
localparam FS_GEN_LSB             = 8;
localparam FS_DEAD_LSB            = 16;
localparam FC_GEN_LSB             = 0;
localparam FC_STALE               = 8;
localparam FC_DEAD_LSB            = 16;
localparam GEN_W                  = 8;

localparam [15:0] REG_STRAT_BASE  = 16'h1000;
localparam STRAT_STRIDE           = 64;
localparam [7:0] SR_SESSION       = 8'h00;
localparam [7:0] SR_WEIGHT        = 8'h04;
localparam [7:0] SR_ROW_BASE      = 8'h08;
localparam [7:0] SR_ROW_COUNT     = 8'h0C;
localparam [7:0] SR_MAX_QTY       = 8'h10;
localparam [7:0] SR_NOTIONAL_LO   = 8'h14;
localparam [7:0] SR_NOTIONAL_HI   = 8'h18;
localparam [7:0] SR_BAND          = 8'h1C;
localparam [7:0] SR_MAX_EXPOSURE  = 8'h20;
localparam [7:0] SR_MAX_POSITION  = 8'h24;
localparam [7:0] SR_BUCKET_RATE   = 8'h28;
localparam [7:0] SR_BUCKET_DEPTH  = 8'h2C;
localparam [7:0] SR_KILL          = 8'h30;
localparam [7:0] SR_TTL           = 8'h34;
localparam [7:0] SR_SHARE_RATE    = 8'h38;
localparam [7:0] SR_SHARE_DEPTH   = 8'h3C;
localparam KILL_ON                = 0;
localparam KILL_LATE_FAIL         = 1;

localparam [15:0] REG_SESS_BASE   = 16'h2000;
localparam SESS_STRIDE            = 32;
localparam [7:0] SE_RATE          = 8'h00;
localparam [7:0] SE_DEPTH         = 8'h04;
localparam [7:0] SE_RING_LO       = 8'h08;
localparam [7:0] SE_RING_HI       = 8'h0C;
localparam [7:0] SE_RING_SIZE     = 8'h10;
localparam [7:0] SE_RING_HEAD     = 8'h14;
localparam [7:0] SE_RING_TAIL     = 8'h18;
localparam [7:0] SE_RING_STATUS   = 8'h1C;

localparam [15:0] REG_TIME_BASE   = 16'h3000;
localparam [7:0] TR_NOW_LO        = 8'h00;
localparam [7:0] TR_NOW_HI        = 8'h04;
localparam [7:0] TR_INCR          = 8'h08;
localparam [7:0] TR_ADJUST_LO     = 8'h0C;
localparam [7:0] TR_ADJUST_HI     = 8'h10;
localparam [7:0] TR_CYCLE         = 8'h14;

// strategy window
localparam [15:0] REG_S_STATUS    = 16'h0000;
localparam [15:0] REG_S_SWITCH    = 16'h0004;
localparam [15:0] REG_S_ORDERS    = 16'h0200;
localparam [15:0] REG_S_REJECTS   = 16'h0204;
localparam [15:0] REG_S_EXTRA     = 16'h0208;
localparam [15:0] REG_S_LEG_MISS  = 16'h020C;
localparam [15:0] REG_S_ABORTED   = 16'h0210;
localparam [15:0] REG_S_LATE_FAIL = 16'h0214;
localparam [15:0] REG_S_RING_DROP = 16'h0218;
localparam [15:0] REG_S_REASON0   = 16'h0240;
localparam [15:0] REG_S_RING_LO   = 16'h0020;
localparam [15:0] REG_S_RING_HI   = 16'h0024;
localparam [15:0] REG_S_RING_SIZE = 16'h0028;
localparam [15:0] REG_S_RING_HEAD = 16'h002C;
localparam [15:0] REG_S_RING_TAIL = 16'h0030;
localparam [15:0] REG_S_RING_STAT = 16'h0034;

// ring status bits (strategy and session rings)
localparam RG_ENABLE              = 0;
localparam RG_ERROR               = 1;
localparam RG_FULL                = 2;

// event ring record and reaction histogram
localparam EVREC_BYTES            = 64;
localparam HIST_BINS              = 32;
localparam SS_BANK                = 0;
localparam SS_PENDING             = 1;
localparam SS_KILLED              = 2;
