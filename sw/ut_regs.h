/* ============================================================================
 * ut_regs.h : ussuri-t2t register map for host software
 * ============================================================================
 */

#ifndef UT_REGS_H
#define UT_REGS_H

/* ----------------------------------------------------------------------------
 * Windows and AxUSER
 * ------------------------------------------------------------------------- */
#define UT_AXIL_ADDR_W            21
#define UT_WINDOW_SHIFT           16
#define UT_WINDOW_SIZE            (1u << UT_WINDOW_SHIFT)
#define UT_GLOBAL_WINDOW          0x000000u
#define UT_STRAT_WINDOW(s)        (((unsigned)(s) + 1u) << UT_WINDOW_SHIFT)

#define UT_AXUSER_ID_MASK         0x0Fu
#define UT_AXUSER_ADMIN           (1u << 4)
#define UT_AXUSER_STRAT(s)        ((unsigned)(s) & UT_AXUSER_ID_MASK)

/* ----------------------------------------------------------------------------
 * Staging and command, in the global and every strategy window
 * ------------------------------------------------------------------------- */
#define UT_REG_DATA0              0x0100u
#define UT_REG_DATA(i)            (UT_REG_DATA0 + 4u * (unsigned)(i))
#define UT_DATA_WORDS             10
#define UT_REG_INDEX              0x0140u
#define UT_INDEX_MASK             0x0000FFFFu
#define UT_REG_CMD                0x0144u
#define UT_REG_CMD_STATUS         0x0148u

#define UT_CMD_TABLE_LSB          0
#define UT_CMD_TABLE_MASK         0x0000000Fu
#define UT_CMD_UNIT_LSB           4
#define UT_CMD_UNIT_MASK          0x000001F0u
#define UT_CMD_WRITE              (1u << 12)
#define UT_CMD(unit, table, write) \
  ((((unsigned)(table)) << UT_CMD_TABLE_LSB) | (((unsigned)(unit)) << UT_CMD_UNIT_LSB) | \
   ((write) ? UT_CMD_WRITE : 0u))

#define UT_CS_BUSY                (1u << 0)
#define UT_CS_ERROR               (1u << 1)
#define UT_CS_DONE                (1u << 2)
#define UT_CMD_MASK               (UT_CMD_TABLE_MASK | UT_CMD_UNIT_MASK | UT_CMD_WRITE)

/* ----------------------------------------------------------------------------
 * Global window
 * ------------------------------------------------------------------------- */
#define UT_REG_ID                 0x0000u
#define UT_REG_BUILD              0x0004u
#define UT_REG_PORT_RESET         0x0008u
#define UT_REG_FW_COUNT           0x000Cu
#define UT_ID_VALUE               0x55540001u
#define UT_PORT_RESET_BIT(p)      (1u << (unsigned)(p))

#define UT_BUILD_FEEDS(v)         ((v) & 0xFu)
#define UT_BUILD_ORDER_PORTS(v)   (((v) >> 4) & 0xFu)
#define UT_BUILD_STRATS(v)        (((v) >> 8) & 0x1Fu)
#define UT_BUILD_SESSIONS(v)      (((v) >> 13) & 0x1Fu)
#define UT_BUILD_SPREAD(v)        (((v) >> 18) & 0x1u)

/* line port p */
#define UT_REG_PORT_BASE          0x0400u
#define UT_PORT_STRIDE            32u
#define UT_REG_PORT(p, r)         (UT_REG_PORT_BASE + (unsigned)(p) * UT_PORT_STRIDE + (r))
#define UT_PR_MAX_LEN             0x00u
#define UT_PR_GROUP               0x04u
#define UT_PR_UDP                 0x08u
#define UT_PR_RX_FRAMES           0x0Cu
#define UT_PR_RX_BAD              0x10u
#define UT_PR_TX_FRAMES           0x14u
#define UT_PR_RX_DROP             0x18u
#define UT_PR_TX_REFUSED          0x1Cu
#define UT_PR_MAX_LEN_MASK        0x0000FFFFu
#define UT_PR_UDP_PORT_MASK       0x0000FFFFu
#define UT_PR_UDP_MATCH_EN        (1u << 16)

/* feed f */
#define UT_REG_FEED_BASE          0x0800u
#define UT_FEED_STRIDE            64u
#define UT_REG_FEED(f, r)         (UT_REG_FEED_BASE + (unsigned)(f) * UT_FEED_STRIDE + (r))
#define UT_FR_STATUS              0x00u
#define UT_FR_CLEAR               0x04u
#define UT_FR_NEXT_SEQ            0x08u
#define UT_FR_HOLE_TIMEOUT        0x0Cu
#define UT_FR_AGE_LIMIT           0x10u
#define UT_FR_OOR_COUNT           0x14u
#define UT_FR_MSG_COUNT           0x18u
#define UT_FR_DUP_COUNT           0x1Cu
#define UT_FR_GAP_COUNT           0x20u
#define UT_FR_UNKNOWN             0x24u
#define UT_FR_TRUNC               0x28u
#define UT_FR_AGE_COUNT           0x2Cu
#define UT_FR_GAP_FIRST           0x30u
#define UT_FR_GAP_LAST            0x34u
#define UT_FS_STALE               (1u << 0)
#define UT_FS_GEN(v)              (((v) >> 8) & 0xFFu)
#define UT_FS_DEAD(v)             (((v) >> 16) & 0x3u)
#define UT_FS_GEN_LSB             8
#define UT_FC_GEN_MASK            0x000000FFu
#define UT_FC_CLEAR_STALE         (1u << 8)
#define UT_FC_LINE_A              (1u << 16)
#define UT_FC_LINE_B              (1u << 17)
#define UT_FR_AGE_LIMIT_MASK      0x0000FFFFu

/* strategy s limits, admin only */
#define UT_REG_STRAT_BASE         0x1000u
#define UT_STRAT_STRIDE           64u
#define UT_REG_STRAT(s, r)        (UT_REG_STRAT_BASE + (unsigned)(s) * UT_STRAT_STRIDE + (r))
#define UT_SR_SESSION             0x00u
#define UT_SR_WEIGHT              0x04u
#define UT_SR_ROW_BASE            0x08u
#define UT_SR_ROW_COUNT           0x0Cu
#define UT_SR_MAX_QTY             0x10u
#define UT_SR_NOTIONAL_LO         0x14u
#define UT_SR_NOTIONAL_HI         0x18u
#define UT_SR_BAND                0x1Cu
#define UT_SR_MAX_EXPOSURE        0x20u
#define UT_SR_MAX_POSITION        0x24u
#define UT_SR_BUCKET_RATE         0x28u
#define UT_SR_BUCKET_DEPTH        0x2Cu
#define UT_SR_KILL                0x30u
#define UT_SR_TTL                 0x34u
#define UT_SR_SHARE_RATE          0x38u
#define UT_SR_SHARE_DEPTH         0x3Cu
#define UT_SR_SESSION_MASK        0x0000000Fu
#define UT_SR_WEIGHT_MASK         0x00000007u
#define UT_SR_ROW_BASE_MASK       0x000001FFu
#define UT_SR_ROW_COUNT_MASK      0x000003FFu
#define UT_SR_BUCKET_DEPTH_MASK   0x0000FFFFu
#define UT_SR_KILL_BIT            (1u << 0)
#define UT_SR_KILL_ON_LATE_FAIL   (1u << 1)
#define UT_SR_TTL_MASK            0x0000FFFFu
#define UT_SR_SHARE_DEPTH_MASK    0x0000FFFFu

/* Bucket and throttle rates count 1/65536 orders or frames a cycle, and
 * depths whole ones. */
#define UT_RATE_FRAC_BITS         16
#define UT_RATE_ONE               (1u << UT_RATE_FRAC_BITS)

/* session k, admin only */
#define UT_REG_SESS_BASE          0x2000u
#define UT_SESS_STRIDE            32u
#define UT_REG_SESS(k, r)         (UT_REG_SESS_BASE + (unsigned)(k) * UT_SESS_STRIDE + (r))
#define UT_SE_RATE                0x00u
#define UT_SE_DEPTH               0x04u
#define UT_SE_RING_LO             0x08u
#define UT_SE_RING_HI             0x0Cu
#define UT_SE_RING_SIZE           0x10u
#define UT_SE_RING_HEAD           0x14u
#define UT_SE_RING_TAIL           0x18u
#define UT_SE_RING_STATUS         0x1Cu
#define UT_SE_DEPTH_MASK          0x0000FFFFu

/* time */
#define UT_REG_TIME_BASE          0x3000u
#define UT_TR_NOW_LO              0x00u
#define UT_TR_NOW_HI              0x04u
#define UT_TR_INCR                0x08u
#define UT_TR_ADJUST_LO           0x0Cu
#define UT_TR_ADJUST_HI           0x10u
#define UT_TR_CYCLE               0x14u
#define UT_REG_TIME(r)            (UT_REG_TIME_BASE + (r))
#define UT_TR_INCR_NOMINAL        0x031A6032u
#define UT_TR_CYCLE_MASK          0x0000FFFFu

/* ----------------------------------------------------------------------------
 * Strategy window
 * ------------------------------------------------------------------------- */
#define UT_REG_S_STATUS           0x0000u
#define UT_REG_S_SWITCH           0x0004u
#define UT_REG_S_ORDERS           0x0200u
#define UT_REG_S_REJECTS          0x0204u
#define UT_REG_S_EXTRA            0x0208u
#define UT_REG_S_LEG_MISS         0x020Cu
#define UT_REG_S_ABORTED          0x0210u
#define UT_REG_S_LATE_FAIL        0x0214u
#define UT_REG_S_RING_DROP        0x0218u
#define UT_REG_S_REASON(r)        (0x0240u + 4u * (unsigned)(r))
#define UT_REASONS                10
#define UT_REG_S_RING_LO          0x0020u
#define UT_REG_S_RING_HI          0x0024u
#define UT_REG_S_RING_SIZE        0x0028u
#define UT_REG_S_RING_HEAD        0x002Cu
#define UT_REG_S_RING_TAIL        0x0030u
#define UT_REG_S_RING_STATUS      0x0034u

/* Counters are 32 bits and wrap, the fastest no sooner than 0.83 s. Software
 * keeps a wider copy by reading each counter at least every 0.8 s and adding
 * the difference modulo 2^32. */
#define UT_COUNTER_DELTA(now, before) ((unsigned)(now) - (unsigned)(before))

/* strategy and session rings */
#define UT_RG_ENABLE              (1u << 0)
#define UT_RG_ERROR               (1u << 1)
#define UT_RG_FULL                (1u << 2)
#define UT_RING_RECORD_BYTES      64u
#define UT_RING_LO_MASK           0xFFFFFFC0u
#define UT_RING_SIZE_MASK         0x0000001Fu
#define UT_RING_INDEX_MASK        0x0000FFFFu

#define UT_SS_BANK                (1u << 0)
#define UT_SS_PENDING             (1u << 1)
#define UT_SS_KILLED              (1u << 2)
#define UT_S_SWITCH_REQUEST       (1u << 0)

/* ----------------------------------------------------------------------------
 * Units and tables
 * ------------------------------------------------------------------------- */
#define UT_UNIT_DEC(f)            (0u + (unsigned)(f))
#define UT_UNIT_BOOK(f)           (2u + (unsigned)(f))
#define UT_UNIT_TRG(f)            (4u + (unsigned)(f))
#define UT_UNIT_RISK              8u
#define UT_UNIT_TIME              10u
#define UT_UNIT_TXB(p)            (16u + (unsigned)(p))

#define UT_TBL_DEC_FRAME          0u
#define UT_TBL_DEC_TYPE           1u
#define UT_TBL_BOOK_ENTRY         0u
#define UT_TBL_TRG_SLOT           0u
#define UT_TBL_TRG_ARM            1u
#define UT_TBL_TRG_PAIR           2u
#define UT_TBL_RISK_SLOT          0u
#define UT_TBL_TXB_TEMPLATE       0u
#define UT_TBL_TXB_SESSION        1u
#define UT_TBL_TIME_HIST          0u
#define UT_HIST_BINS              32u
#define UT_HIST_ADMIN_INDEX(s, b) (UT_HIST_BINS * (unsigned)(s) + (unsigned)(b))

/* ----------------------------------------------------------------------------
 * Table data layouts (bit positions in the 320-bit staging data)
 * ------------------------------------------------------------------------- */
/* decoder frame layout */
#define UT_DF_HDR_LEN_LSB         0
#define UT_DF_SEQ_OFF_LSB         8
#define UT_DF_SEQ_WM1_LSB         16
#define UT_DF_SEQ_BE              19
#define UT_DF_CNT_OFF_LSB         20
#define UT_DF_CNT_WM1_LSB         28
#define UT_DF_CNT_BE              31
#define UT_DF_LEN_OFF_LSB         32
#define UT_DF_LEN_WM1_LSB         40
#define UT_DF_LEN_BE              43
#define UT_DF_TYPE_OFF_LSB        44
#define UT_DF_W                   52

/* decoder message type and its field descriptors */
#define UT_DT_CODE_LSB            0
#define UT_DT_ENABLE              8
#define UT_DT_FIELD_LSB           16
#define UT_DT_FIELD_W             16
#define UT_DT_FIELDS              12
#define UT_DT_W                   208

#define UT_FD_OFF_LSB             0
#define UT_FD_OFF_W               7
#define UT_FD_WM1_LSB             7
#define UT_FD_BE                  10
#define UT_FD_SIGNED              11
#define UT_FD_ROLE_LSB            12
#define UT_FD_ENABLE              15

#define UT_ROLE_NONE              0u
#define UT_ROLE_INSTR             1u
#define UT_ROLE_BID_PX            2u
#define UT_ROLE_BID_SZ            3u
#define UT_ROLE_ASK_PX            4u
#define UT_ROLE_ASK_SZ            5u
#define UT_ROLE_TRD_PX            6u
#define UT_ROLE_TRD_SZ            7u

/* book entry */
#define UT_BK_BID_PX              0
#define UT_BK_BID_SZ              32
#define UT_BK_ASK_PX              64
#define UT_BK_ASK_SZ              96
#define UT_BK_TRD_PX              128
#define UT_BK_TRD_SZ              160
#define UT_BK_SEQ                 192
#define UT_BK_W                   224
#define UT_BK_FORCE               224

/* trigger slot, one bank copy, and its condition terms */
#define UT_SL_ARMED               0
#define UT_SL_OWNER_LSB           1
#define UT_SL_TYPE_LSB            5
#define UT_SL_INSTR_LSB           10
#define UT_SL_LEG_LSB             24
#define UT_SL_SIDE                38
#define UT_SL_TERM_LSB            40
#define UT_SL_TERM_W              40
#define UT_SL_TERMS               4
#define UT_SL_TMPL_LSB            200
#define UT_SL_PSRC_LSB            207
#define UT_SL_POFF_LSB            212
#define UT_SL_QTY_LSB             244
#define UT_SL_RSLOT_LSB           276
#define UT_SL_W                   286

#define UT_SI_ROW_LSB             0
#define UT_SI_WAY_LSB             9
#define UT_SI_BANK                12

#define UT_TM_OPD_LSB             0
#define UT_TM_OPD_W               5
#define UT_TM_CMP_LSB             5
#define UT_TM_CMP_W               3
#define UT_TM_THR_LSB             8
#define UT_TM_THR_W               32

#define UT_OPD_BID_PX             16u
#define UT_OPD_BID_SZ             17u
#define UT_OPD_ASK_PX             18u
#define UT_OPD_ASK_SZ             19u
#define UT_OPD_TRD_PX             20u
#define UT_OPD_TRD_SZ             21u
#define UT_OPD_SPREAD             22u
#define UT_OPD_LEG_BID            24u
#define UT_OPD_LEG_ASK            25u
#define UT_OPD_EDGE_BUY           26u
#define UT_OPD_EDGE_SELL          27u
#define UT_OPD_ZERO               31u

#define UT_CMP_TRUE               0u
#define UT_CMP_EQ                 1u
#define UT_CMP_NE                 2u
#define UT_CMP_LT                 3u
#define UT_CMP_LE                 4u
#define UT_CMP_GT                 5u
#define UT_CMP_GE                 6u
#define UT_CMP_FALSE              7u

/* arm list write (one way) and read (all ways) */
#define UT_AW_VALID               0
#define UT_AW_WAY_LSB             1
#define UT_AW_ROW_LSB             4
#define UT_AR_WAY_W               10
#define UT_AR_WAY_VALID           9
#define UT_AR_PAIR_LSB            80
#define UT_AR_PAIR_VALID          94

/* pair entry */
#define UT_PR_INSTR_LSB           0
#define UT_PR_VALID               14

/* risk slot operation */
#define UT_RS_QTY_LSB             0
#define UT_RS_OP_LSB              32
#define UT_RS_SIDE                34
#define UT_RS_POS_LSB             64
#define UT_RS_OP_READ             0u
#define UT_RS_OP_FILL             1u
#define UT_RS_OP_CANCEL           2u
#define UT_RS_OP_SET              3u

/* session state */
#define UT_SS_SND_NXT_LSB         0
#define UT_SS_ACK_LSB             32
#define UT_SS_WINDOW_LSB          64
#define UT_SS_CLORD_LSB           96
#define UT_SS_MASK_LSB            128
#define UT_SS_MASK_W              5
#define UT_SS_IPID_LSB            144

/* template descriptor bytes and patched TCP offsets */
#define UT_TD_LEN                 124
#define UT_TD_PRICE_OFF           125
#define UT_TD_QTY_OFF             126
#define UT_TD_CLORD_OFF           127
#define UT_IP_ID_OFF              18
#define UT_IP_SUM_OFF             24
#define UT_TCP_SEQ_OFF            38
#define UT_TCP_ACK_OFF            42
#define UT_TCP_WIN_OFF            48
#define UT_TCP_SUM_OFF            50
#define UT_TCP_PAYLOAD_OFF        54

#endif /* UT_REGS_H */
