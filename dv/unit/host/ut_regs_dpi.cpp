// ============================================================================
// ut_regs_dpi.cpp : register header values for the host testbench
// ============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "../../../sw/ut_regs.h"

namespace {

struct Entry {
  const char* name;
  unsigned value;
};

#define UT_ENTRY(name) \
  { #name, static_cast<unsigned>(name) }

const Entry kEntries[] = {
    UT_ENTRY(UT_AXIL_ADDR_W),
    UT_ENTRY(UT_WINDOW_SHIFT),
    UT_ENTRY(UT_GLOBAL_WINDOW),
    UT_ENTRY(UT_AXUSER_ID_MASK),
    UT_ENTRY(UT_AXUSER_ADMIN),
    UT_ENTRY(UT_REG_DATA0),
    UT_ENTRY(UT_DATA_WORDS),
    UT_ENTRY(UT_REG_INDEX),
    UT_ENTRY(UT_REG_CMD),
    UT_ENTRY(UT_REG_CMD_STATUS),
    UT_ENTRY(UT_CMD_TABLE_LSB),
    UT_ENTRY(UT_CMD_TABLE_MASK),
    UT_ENTRY(UT_CMD_UNIT_LSB),
    UT_ENTRY(UT_CMD_UNIT_MASK),
    UT_ENTRY(UT_CMD_WRITE),
    UT_ENTRY(UT_CS_BUSY),
    UT_ENTRY(UT_CS_ERROR),
    UT_ENTRY(UT_CS_DONE),
    UT_ENTRY(UT_REG_ID),
    UT_ENTRY(UT_REG_BUILD),
    UT_ENTRY(UT_REG_PORT_RESET),
    UT_ENTRY(UT_REG_FW_COUNT),
    UT_ENTRY(UT_ID_VALUE),
    UT_ENTRY(UT_REG_PORT_BASE),
    UT_ENTRY(UT_PORT_STRIDE),
    UT_ENTRY(UT_PR_MAX_LEN),
    UT_ENTRY(UT_PR_GROUP),
    UT_ENTRY(UT_PR_UDP),
    UT_ENTRY(UT_PR_RX_FRAMES),
    UT_ENTRY(UT_PR_RX_BAD),
    UT_ENTRY(UT_PR_TX_FRAMES),
    UT_ENTRY(UT_PR_RX_DROP),
    UT_ENTRY(UT_PR_TX_REFUSED),
    UT_ENTRY(UT_PR_MAX_LEN_MASK),
    UT_ENTRY(UT_PR_UDP_PORT_MASK),
    UT_ENTRY(UT_PR_UDP_MATCH_EN),
    UT_ENTRY(UT_REG_FEED_BASE),
    UT_ENTRY(UT_FEED_STRIDE),
    UT_ENTRY(UT_FR_STATUS),
    UT_ENTRY(UT_FR_CLEAR),
    UT_ENTRY(UT_FR_NEXT_SEQ),
    UT_ENTRY(UT_FR_HOLE_TIMEOUT),
    UT_ENTRY(UT_FR_AGE_LIMIT),
    UT_ENTRY(UT_FR_OOR_COUNT),
    UT_ENTRY(UT_FR_MSG_COUNT),
    UT_ENTRY(UT_FR_DUP_COUNT),
    UT_ENTRY(UT_FR_GAP_COUNT),
    UT_ENTRY(UT_FR_UNKNOWN),
    UT_ENTRY(UT_FR_TRUNC),
    UT_ENTRY(UT_FR_AGE_COUNT),
    UT_ENTRY(UT_FR_GAP_FIRST),
    UT_ENTRY(UT_FR_GAP_LAST),
    UT_ENTRY(UT_FS_STALE),
    UT_ENTRY(UT_FR_AGE_LIMIT_MASK),
    UT_ENTRY(UT_REG_STRAT_BASE),
    UT_ENTRY(UT_STRAT_STRIDE),
    UT_ENTRY(UT_SR_SESSION),
    UT_ENTRY(UT_SR_WEIGHT),
    UT_ENTRY(UT_SR_ROW_BASE),
    UT_ENTRY(UT_SR_ROW_COUNT),
    UT_ENTRY(UT_SR_MAX_QTY),
    UT_ENTRY(UT_SR_NOTIONAL_LO),
    UT_ENTRY(UT_SR_NOTIONAL_HI),
    UT_ENTRY(UT_SR_BAND),
    UT_ENTRY(UT_SR_MAX_EXPOSURE),
    UT_ENTRY(UT_SR_MAX_POSITION),
    UT_ENTRY(UT_SR_BUCKET_RATE),
    UT_ENTRY(UT_SR_BUCKET_DEPTH),
    UT_ENTRY(UT_SR_KILL),
    UT_ENTRY(UT_SR_TTL),
    UT_ENTRY(UT_SR_SHARE_RATE),
    UT_ENTRY(UT_SR_SHARE_DEPTH),
    UT_ENTRY(UT_SR_SESSION_MASK),
    UT_ENTRY(UT_SR_WEIGHT_MASK),
    UT_ENTRY(UT_SR_ROW_BASE_MASK),
    UT_ENTRY(UT_SR_ROW_COUNT_MASK),
    UT_ENTRY(UT_SR_BUCKET_DEPTH_MASK),
    UT_ENTRY(UT_SR_KILL_BIT),
    UT_ENTRY(UT_SR_KILL_ON_LATE_FAIL),
    UT_ENTRY(UT_REG_SESS_BASE),
    UT_ENTRY(UT_SESS_STRIDE),
    UT_ENTRY(UT_SE_RATE),
    UT_ENTRY(UT_SE_DEPTH),
    UT_ENTRY(UT_SE_RING_LO),
    UT_ENTRY(UT_SE_RING_HI),
    UT_ENTRY(UT_SE_RING_SIZE),
    UT_ENTRY(UT_SE_RING_HEAD),
    UT_ENTRY(UT_SE_RING_TAIL),
    UT_ENTRY(UT_SE_RING_STATUS),
    UT_ENTRY(UT_REG_TIME_BASE),
    UT_ENTRY(UT_TR_NOW_LO),
    UT_ENTRY(UT_TR_NOW_HI),
    UT_ENTRY(UT_TR_INCR),
    UT_ENTRY(UT_TR_ADJUST_LO),
    UT_ENTRY(UT_TR_ADJUST_HI),
    UT_ENTRY(UT_TR_CYCLE),
    UT_ENTRY(UT_TR_INCR_NOMINAL),
    UT_ENTRY(UT_REG_S_STATUS),
    UT_ENTRY(UT_REG_S_SWITCH),
    UT_ENTRY(UT_REG_S_ORDERS),
    UT_ENTRY(UT_REG_S_REJECTS),
    UT_ENTRY(UT_REG_S_EXTRA),
    UT_ENTRY(UT_REG_S_LEG_MISS),
    UT_ENTRY(UT_REG_S_ABORTED),
    UT_ENTRY(UT_REG_S_LATE_FAIL),
    UT_ENTRY(UT_REG_S_RING_DROP),
    UT_ENTRY(UT_REG_S_RING_LO),
    UT_ENTRY(UT_REG_S_RING_HI),
    UT_ENTRY(UT_REG_S_RING_SIZE),
    UT_ENTRY(UT_REG_S_RING_HEAD),
    UT_ENTRY(UT_REG_S_RING_TAIL),
    UT_ENTRY(UT_REG_S_RING_STATUS),
    UT_ENTRY(UT_RG_ENABLE),
    UT_ENTRY(UT_RG_ERROR),
    UT_ENTRY(UT_RG_FULL),
    UT_ENTRY(UT_SS_BANK),
    UT_ENTRY(UT_SS_PENDING),
    UT_ENTRY(UT_SS_KILLED),
    UT_ENTRY(UT_S_SWITCH_REQUEST),
    UT_ENTRY(UT_UNIT_RISK),
    UT_ENTRY(UT_UNIT_TIME),
    UT_ENTRY(UT_TBL_DEC_FRAME),
    UT_ENTRY(UT_TBL_DEC_TYPE),
    UT_ENTRY(UT_TBL_BOOK_ENTRY),
    UT_ENTRY(UT_TBL_TRG_SLOT),
    UT_ENTRY(UT_TBL_TRG_ARM),
    UT_ENTRY(UT_TBL_TRG_PAIR),
    UT_ENTRY(UT_TBL_RISK_SLOT),
    UT_ENTRY(UT_TBL_TXB_TEMPLATE),
    UT_ENTRY(UT_TBL_TXB_SESSION),
    UT_ENTRY(UT_TBL_TIME_HIST),
};

}  // namespace

// ----------------------------------------------------------------------------
// Values by name
// ----------------------------------------------------------------------------
// A name that the table lacks stops the run, so that no register reads as 0.
extern "C" unsigned ut_regs_value(const char* name) {
  for (const Entry& entry : kEntries) {
    if (std::strcmp(entry.name, name) == 0) return entry.value;
  }
  std::fprintf(stderr, "ut_regs_value: %s is not taken from ut_regs.h\n", name);
  std::abort();
}

// ----------------------------------------------------------------------------
// Address and field macros
// ----------------------------------------------------------------------------
extern "C" unsigned ut_regs_strat_window(unsigned s) { return UT_STRAT_WINDOW(s); }
extern "C" unsigned ut_regs_axuser_strat(unsigned s) { return UT_AXUSER_STRAT(s); }
extern "C" unsigned ut_regs_data(unsigned i) { return UT_REG_DATA(i); }
extern "C" unsigned ut_regs_cmd(unsigned unit, unsigned table, unsigned write) { return UT_CMD(unit, table, write); }
extern "C" unsigned ut_regs_build_feeds(unsigned v) { return UT_BUILD_FEEDS(v); }
extern "C" unsigned ut_regs_build_order_ports(unsigned v) { return UT_BUILD_ORDER_PORTS(v); }
extern "C" unsigned ut_regs_build_strats(unsigned v) { return UT_BUILD_STRATS(v); }
extern "C" unsigned ut_regs_build_sessions(unsigned v) { return UT_BUILD_SESSIONS(v); }
extern "C" unsigned ut_regs_build_spread(unsigned v) { return UT_BUILD_SPREAD(v); }
extern "C" unsigned ut_regs_port(unsigned p, unsigned r) { return UT_REG_PORT(p, r); }
extern "C" unsigned ut_regs_feed(unsigned f, unsigned r) { return UT_REG_FEED(f, r); }
extern "C" unsigned ut_regs_fs_gen(unsigned v) { return UT_FS_GEN(v); }
extern "C" unsigned ut_regs_fs_dead(unsigned v) { return UT_FS_DEAD(v); }
extern "C" unsigned ut_regs_strat(unsigned s, unsigned r) { return UT_REG_STRAT(s, r); }
extern "C" unsigned ut_regs_sess(unsigned k, unsigned r) { return UT_REG_SESS(k, r); }
extern "C" unsigned ut_regs_time(unsigned r) { return UT_REG_TIME(r); }
extern "C" unsigned ut_regs_s_reason(unsigned r) { return UT_REG_S_REASON(r); }
extern "C" unsigned ut_regs_unit_dec(unsigned f) { return UT_UNIT_DEC(f); }
extern "C" unsigned ut_regs_unit_book(unsigned f) { return UT_UNIT_BOOK(f); }
extern "C" unsigned ut_regs_unit_trg(unsigned f) { return UT_UNIT_TRG(f); }
extern "C" unsigned ut_regs_unit_txb(unsigned p) { return UT_UNIT_TXB(p); }
