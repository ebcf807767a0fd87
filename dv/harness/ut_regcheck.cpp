// ============================================================================
// ut_regcheck.cpp : register map and AXI4-Lite port cases
// ============================================================================
#include "ut_regcheck.h"

#include <cstdio>
#include <map>
#include <memory>
#include <vector>

#include "ut_model.h"
#include "ut_regs.h"

namespace {

constexpr uint8_t kAdminUser = UT_AXUSER_ADMIN;
constexpr uint64_t kPollLimit = 2000;
constexpr double kIncrScale = double(1u << 24);

std::string hex(uint32_t v) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", v);
  return text;
}

uint32_t global(uint32_t offset) { return UT_GLOBAL_WINDOW | offset; }
uint32_t window(int strat, uint32_t offset) { return UT_STRAT_WINDOW(strat) | offset; }
uint8_t user_of(int strat) { return uint8_t(UT_AXUSER_STRAT(strat)); }

// ----------------------------------------------------------------------------
// Accesses one at a time
// ----------------------------------------------------------------------------
struct Op {
  bool write = false;
  uint32_t addr = 0, data = 0;
  uint8_t strb = 0xF, user = 0;
  int resp = kOkay;
  bool check = false;
  uint32_t value = 0, mask = ~0u;
  std::function<uint32_t()> expect;  // read value known only when the read ends
  uint32_t poll_until_clear = 0;     // repeat the read while these bits are set
  std::string label;
  std::function<void(int, uint32_t, const AxilTimes&)> after;
};

using Ops = std::vector<Op>;

Op rd_any(uint32_t addr, uint8_t user, const std::string& label) {
  Op op;
  op.addr = addr;
  op.user = user;
  op.label = label;
  return op;
}

Op rd(uint32_t addr, uint8_t user, uint32_t value, const std::string& label, uint32_t mask = ~0u) {
  Op op = rd_any(addr, user, label);
  op.check = true;
  op.value = value;
  op.mask = mask;
  return op;
}

Op wr(uint32_t addr, uint8_t user, uint32_t data, const std::string& label, uint8_t strb = 0xF) {
  Op op = rd_any(addr, user, label);
  op.write = true;
  op.data = data;
  op.strb = strb;
  return op;
}

Op refused(Op op) {
  op.resp = kSlvErr;
  if (!op.write) {
    op.check = true;
    op.value = 0;
    op.mask = ~0u;
  }
  return op;
}

void check_op(RegCheckHost& host, const Op& op, int resp, uint32_t data, const AxilTimes& times) {
  std::string what = op.label + " (" + (op.write ? "write " : "read ") + hex(op.addr) + " user " +
                     std::to_string(op.user) + ")";
  if (resp != op.resp)
    host.fail(what + ": response " + std::to_string(resp) + ", expected " + std::to_string(op.resp));
  if (!op.write && op.check) {
    uint32_t want = op.expect ? op.expect() : op.value;
    if ((data ^ want) & op.mask)
      host.fail(what + ": read " + hex(data) + ", expected " + hex(want) + " under mask " + hex(op.mask));
  }
  if (op.after) op.after(resp, data, times);
}

void issue(RegCheckHost& host, const Op& op, AxilPipe::Done done) {
  AxilAccess a;
  a.write = op.write;
  a.addr = op.addr;
  a.data = op.data;
  a.strb = op.strb;
  a.user = op.user;
  if (op.write)
    host.pipe->write(a, done);
  else
    host.pipe->read(a, done);
}

void run_serial(RegCheckHost& host, std::shared_ptr<Ops> ops) {
  struct State {
    size_t next = 0;
    bool pending = false;
    uint64_t polls = 0;
  };
  auto state = std::make_shared<State>();
  RegCheckHost* h = &host;
  host.step([h, ops, state]() {
    if (state->pending) return false;
    if (state->next == ops->size()) return true;
    const Op& op = (*ops)[state->next];
    state->pending = true;
    issue(*h, op, [h, ops, state](const AxilAccess&, int resp, uint32_t data, const AxilTimes& times) {
      const Op& op = (*ops)[state->next];
      state->pending = false;
      if (op.poll_until_clear && resp == kOkay && (data & op.poll_until_clear)) {
        if (++state->polls > kPollLimit) {
          h->fail(op.label + ": bits " + hex(op.poll_until_clear) + " still set after " +
                  std::to_string(kPollLimit) + " reads");
          state->polls = 0;
          state->next++;
        }
        return;
      }
      state->polls = 0;
      check_op(*h, op, resp, data, times);
      state->next++;
    });
    return false;
  });
}

// ----------------------------------------------------------------------------
// Register table of the two windows
// ----------------------------------------------------------------------------
// A ring status is written with its enable bit clear, so that the write
// one to clear bit meets no error and the ring stays disabled.
enum class Kind { kReadWrite, kReadOnly, kNoRegister, kResetOnly, kRingStatus };

struct Reg {
  uint32_t addr;
  uint8_t user;
  Kind kind;
  uint32_t reset;
  uint32_t mask;
  std::string name;
};

uint32_t build_value() {
  return uint32_t(kFeeds) | uint32_t(kOrderPorts) << 4 | uint32_t(kStrats) << 8 | uint32_t(kSessions) << 13 |
         uint32_t(UT_SPREAD) << 18;
}

std::vector<Reg> map_registers(int strat) {
  std::vector<Reg> regs;
  auto add = [&](uint32_t addr, uint8_t user, Kind kind, uint32_t reset, uint32_t mask, const std::string& name) {
    regs.push_back({addr, user, kind, reset, mask, name});
  };
  const uint8_t admin = kAdminUser;
  const Kind rw = Kind::kReadWrite, ro = Kind::kReadOnly, none = Kind::kNoRegister;

  // global window
  add(global(UT_REG_ID), admin, ro, UT_ID_VALUE, ~0u, "ID");
  add(global(UT_REG_BUILD), admin, ro, build_value(), ~0u, "BUILD");
  add(global(UT_REG_FW_COUNT), admin, ro, 0, ~0u, "FW_COUNT");
  for (int i = 0; i < UT_DATA_WORDS; i++)
    add(global(UT_REG_DATA(i)), admin, rw, 0, ~0u, "DATA" + std::to_string(i));
  add(global(UT_REG_INDEX), admin, rw, 0, UT_INDEX_MASK, "INDEX");
  add(global(UT_REG_CMD_STATUS), admin, ro, 0, ~0u, "CMD_STATUS");
  add(global(0x0010), admin, none, 0, 0, "offset 0x0010");
  add(global(UT_REG_CMD_STATUS + 4), admin, none, 0, 0, "offset after CMD_STATUS");

  for (int p = 0; p <= kPorts; p++) {
    std::string port = "port " + std::to_string(p) + " ";
    if (p == kPorts) {
      add(global(UT_REG_PORT(p, UT_PR_MAX_LEN)), admin, none, 0, 0, port + "MAX_LEN (no such port)");
      add(global(UT_REG_PORT(p, UT_PR_GROUP)), admin, none, 0, 0, port + "GROUP (no such port)");
      break;
    }
    add(global(UT_REG_PORT(p, UT_PR_MAX_LEN)), admin, rw, 1522, UT_PR_MAX_LEN_MASK, port + "MAX_LEN");
    add(global(UT_REG_PORT(p, UT_PR_GROUP)), admin, rw, 0, ~0u, port + "GROUP");
    add(global(UT_REG_PORT(p, UT_PR_UDP)), admin, rw, 0, UT_PR_UDP_PORT_MASK | UT_PR_UDP_MATCH_EN, port + "UDP");
    add(global(UT_REG_PORT(p, UT_PR_RX_FRAMES)), admin, ro, 0, ~0u, port + "RX_FRAMES");
    add(global(UT_REG_PORT(p, UT_PR_RX_BAD)), admin, ro, 0, ~0u, port + "RX_BAD");
    add(global(UT_REG_PORT(p, UT_PR_TX_FRAMES)), admin, ro, 0, ~0u, port + "TX_FRAMES");
    add(global(UT_REG_PORT(p, UT_PR_RX_DROP)), admin, ro, 0, ~0u, port + "RX_DROP");
    add(global(UT_REG_PORT(p, UT_PR_TX_REFUSED)), admin, ro, 0, ~0u, port + "TX_REFUSED");
  }

  for (int f = 0; f <= kFeeds; f++) {
    std::string feed = "feed " + std::to_string(f) + " ";
    if (f == kFeeds) {
      add(global(UT_REG_FEED(f, UT_FR_NEXT_SEQ)), admin, none, 0, 0, feed + "NEXT_SEQ (no such feed)");
      break;
    }
    add(global(UT_REG_FEED(f, UT_FR_STATUS)), admin, ro, 0, ~0u, feed + "STATUS");
    add(global(UT_REG_FEED(f, UT_FR_NEXT_SEQ)), admin, rw, 0, ~0u, feed + "NEXT_SEQ");
    add(global(UT_REG_FEED(f, UT_FR_HOLE_TIMEOUT)), admin, rw, 0, ~0u, feed + "HOLE_TIMEOUT");
    add(global(UT_REG_FEED(f, UT_FR_AGE_LIMIT)), admin, rw, 0, UT_FR_AGE_LIMIT_MASK, feed + "AGE_LIMIT");
    const std::pair<uint32_t, const char*> counters[] = {
        {UT_FR_OOR_COUNT, "OOR_COUNT"}, {UT_FR_MSG_COUNT, "MSG_COUNT"}, {UT_FR_DUP_COUNT, "DUP_COUNT"},
        {UT_FR_GAP_COUNT, "GAP_COUNT"}, {UT_FR_UNKNOWN, "UNKNOWN"},     {UT_FR_TRUNC, "TRUNC"},
        {UT_FR_AGE_COUNT, "AGE_COUNT"}, {UT_FR_GAP_FIRST, "GAP_FIRST"}, {UT_FR_GAP_LAST, "GAP_LAST"}};
    for (const auto& counter : counters) add(global(UT_REG_FEED(f, counter.first)), admin, ro, 0, ~0u, feed + counter.second);
  }

  for (int s = 0; s <= kStrats; s++) {
    std::string name = "strategy " + std::to_string(s) + " ";
    if (s == kStrats) {
      add(global(UT_REG_STRAT(s, UT_SR_MAX_QTY)), admin, none, 0, 0, name + "MAX_QTY (no such strategy)");
      break;
    }
    uint32_t rows = uint32_t(kRows / kStrats);
    add(global(UT_REG_STRAT(s, UT_SR_SESSION)), admin, rw, uint32_t(s), UT_SR_SESSION_MASK, name + "SESSION");
    add(global(UT_REG_STRAT(s, UT_SR_WEIGHT)), admin, rw, 1, UT_SR_WEIGHT_MASK, name + "WEIGHT");
    add(global(UT_REG_STRAT(s, UT_SR_ROW_BASE)), admin, rw, uint32_t(s) * rows, UT_SR_ROW_BASE_MASK,
        name + "ROW_BASE");
    add(global(UT_REG_STRAT(s, UT_SR_ROW_COUNT)), admin, rw, rows, UT_SR_ROW_COUNT_MASK, name + "ROW_COUNT");
    const std::pair<uint32_t, const char*> limits[] = {
        {UT_SR_MAX_QTY, "MAX_QTY"},           {UT_SR_NOTIONAL_LO, "NOTIONAL_LO"},
        {UT_SR_NOTIONAL_HI, "NOTIONAL_HI"},   {UT_SR_BAND, "BAND"},
        {UT_SR_MAX_EXPOSURE, "MAX_EXPOSURE"}, {UT_SR_MAX_POSITION, "MAX_POSITION"},
        {UT_SR_BUCKET_RATE, "BUCKET_RATE"},   {UT_SR_SHARE_RATE, "SHARE_RATE"}};
    for (const auto& limit : limits) add(global(UT_REG_STRAT(s, limit.first)), admin, rw, 0, ~0u, name + limit.second);
    add(global(UT_REG_STRAT(s, UT_SR_BUCKET_DEPTH)), admin, rw, 0, UT_SR_BUCKET_DEPTH_MASK, name + "BUCKET_DEPTH");
    add(global(UT_REG_STRAT(s, UT_SR_KILL)), admin, rw, 0, UT_SR_KILL_BIT | UT_SR_KILL_ON_LATE_FAIL, name + "KILL");
    add(global(UT_REG_STRAT(s, UT_SR_TTL)), admin, rw, 0, UT_SR_TTL_MASK, name + "TTL");
    add(global(UT_REG_STRAT(s, UT_SR_SHARE_DEPTH)), admin, rw, 0, UT_SR_SHARE_DEPTH_MASK, name + "SHARE_DEPTH");
  }

  for (int k = 0; k <= kSessions; k++) {
    std::string name = "session " + std::to_string(k) + " ";
    if (k == kSessions) {
      add(global(UT_REG_SESS(k, UT_SE_RATE)), admin, none, 0, 0, name + "RATE (no such session)");
      break;
    }
    add(global(UT_REG_SESS(k, UT_SE_RATE)), admin, rw, 0, ~0u, name + "RATE");
    add(global(UT_REG_SESS(k, UT_SE_DEPTH)), admin, rw, 0, UT_SE_DEPTH_MASK, name + "DEPTH");
    add(global(UT_REG_SESS(k, UT_SE_RING_LO)), admin, rw, 0, UT_RING_LO_MASK, name + "RING_LO");
    add(global(UT_REG_SESS(k, UT_SE_RING_HI)), admin, rw, 0, ~0u, name + "RING_HI");
    add(global(UT_REG_SESS(k, UT_SE_RING_SIZE)), admin, rw, 0, UT_RING_SIZE_MASK, name + "RING_SIZE");
    add(global(UT_REG_SESS(k, UT_SE_RING_HEAD)), admin, ro, 0, ~0u, name + "RING_HEAD");
    add(global(UT_REG_SESS(k, UT_SE_RING_TAIL)), admin, rw, 0, UT_RING_INDEX_MASK, name + "RING_TAIL");
    add(global(UT_REG_SESS(k, UT_SE_RING_STATUS)), admin, Kind::kRingStatus, 0, ~UT_RG_FULL, name + "RING_STATUS");
  }

  add(global(UT_REG_TIME(UT_TR_NOW_HI)), admin, Kind::kResetOnly, 0, ~0u, "TIME_NOW_HI");
  add(global(UT_REG_TIME(UT_TR_INCR)), admin, rw, UT_TR_INCR_NOMINAL, ~0u, "TIME_INCR");
  add(global(UT_REG_TIME(UT_TR_ADJUST_LO)), admin, rw, 0, ~0u, "TIME_ADJUST_LO");
  add(global(UT_REG_TIME(UT_TR_ADJUST_HI)), admin, Kind::kResetOnly, 0, ~0u, "TIME_ADJUST_HI");
  add(global(UT_REG_TIME(UT_TR_CYCLE + 4)), admin, none, 0, 0, "offset after TIME_CYCLE");

  // strategy window
  const uint8_t own = user_of(strat);
  std::string name = "window " + std::to_string(strat) + " ";
  add(window(strat, UT_REG_S_RING_LO), own, rw, 0, UT_RING_LO_MASK, name + "RING_LO");
  add(window(strat, UT_REG_S_RING_HI), own, rw, 0, ~0u, name + "RING_HI");
  add(window(strat, UT_REG_S_RING_SIZE), own, rw, 0, UT_RING_SIZE_MASK, name + "RING_SIZE");
  add(window(strat, UT_REG_S_RING_HEAD), own, ro, 0, ~0u, name + "RING_HEAD");
  add(window(strat, UT_REG_S_RING_TAIL), own, rw, 0, UT_RING_INDEX_MASK, name + "RING_TAIL");
  for (int i = 0; i < UT_DATA_WORDS; i++)
    add(window(strat, UT_REG_DATA(i)), own, rw, 0, ~0u, name + "DATA" + std::to_string(i));
  add(window(strat, UT_REG_INDEX), own, rw, 0, UT_INDEX_MASK, name + "INDEX");
  add(window(strat, UT_REG_CMD_STATUS), own, ro, 0, ~0u, name + "CMD_STATUS");
  const std::pair<uint32_t, const char*> counters[] = {
      {UT_REG_S_ORDERS, "ORDERS"},     {UT_REG_S_REJECTS, "REJECTS"},     {UT_REG_S_EXTRA, "EXTRA"},
      {UT_REG_S_LEG_MISS, "LEG_MISS"}, {UT_REG_S_ABORTED, "ABORTED"},     {UT_REG_S_LATE_FAIL, "LATE_FAIL"},
      {UT_REG_S_RING_DROP, "RING_DROP"}};
  for (const auto& counter : counters) add(window(strat, counter.first), own, ro, 0, ~0u, name + counter.second);
  for (int r = 1; r <= UT_REASONS; r++)
    add(window(strat, UT_REG_S_REASON(r)), own, ro, 0, ~0u, name + "REASON" + std::to_string(r));
  add(window(strat, 0x0008), own, none, 0, 0, name + "offset 0x0008");
  add(window(strat, UT_REG_S_RING_STATUS + 4), own, none, 0, 0, name + "offset after RING_STATUS");
  add(window(strat, UT_REG_S_REASON(0)), own, none, 0, 0, name + "offset below REASON1");
  add(window(strat, UT_REG_S_REASON(UT_REASONS + 1)), own, none, 0, 0, name + "offset after REASON10");
  return regs;
}

// A different value for every register, so that a write that lands on
// another register shows in that register's read.
uint32_t pattern(uint32_t addr) {
  uint32_t x = addr * 0x9E3779B1u + 0x7F4A7C15u;
  x ^= x >> 15;
  x *= 0x2C1B3C6Du;
  x ^= x >> 12;
  return x;
}

void sweep(Ops& ops, const std::vector<Reg>& regs) {
  auto value_after = [](const Reg& reg, uint32_t written) {
    switch (reg.kind) {
      case Kind::kReadWrite: return written & reg.mask;
      case Kind::kNoRegister: return 0u;
      default: return reg.reset;
    }
  };

  // reset values
  for (const Reg& reg : regs) ops.push_back(rd(reg.addr, reg.user, reg.reset, reg.name + " at reset"));
  auto compare = [](const Reg& reg) { return reg.kind == Kind::kRingStatus ? reg.mask : ~0u; };

  // a pattern, its complement, then the reset values again
  for (int round = 0; round < 3; round++) {
    for (const Reg& reg : regs) {
      if (reg.kind == Kind::kResetOnly) continue;
      uint32_t data = round == 0 ? pattern(reg.addr) : round == 1 ? ~pattern(reg.addr) : reg.reset;
      if (round == 2 && reg.kind != Kind::kReadWrite) continue;
      if (reg.kind == Kind::kRingStatus) data &= ~UT_RG_ENABLE;
      ops.push_back(wr(reg.addr, reg.user, data, reg.name));
    }
    for (const Reg& reg : regs) {
      uint32_t data = round == 0 ? pattern(reg.addr) : round == 1 ? ~pattern(reg.addr) : reg.reset;
      const char* when = round == 0 ? " after the pattern" : round == 1 ? " after its complement" : " restored";
      ops.push_back(rd(reg.addr, reg.user, value_after(reg, data), reg.name + when, compare(reg)));
    }
  }
}

// ----------------------------------------------------------------------------
// Registers whose writes act
// ----------------------------------------------------------------------------
void port_reset_ops(Ops& ops) {
  const uint8_t admin = kAdminUser;
  const uint32_t all = (1u << kPorts) - 1;
  const uint32_t group = global(UT_REG_PORT(0, UT_PR_GROUP));
  const uint32_t reg = global(UT_REG_PORT_RESET);
  ops.push_back(rd(reg, admin, 0, "PORT_RESET at reset"));
  ops.push_back(wr(group, admin, 0x0A0B0C0D, "port 0 GROUP before soft reset"));
  ops.push_back(wr(reg, admin, ~0u, "PORT_RESET every port"));
  ops.push_back(rd(reg, admin, all, "PORT_RESET holds one bit per port"));
  ops.push_back(rd(group, admin, 0x0A0B0C0D, "port 0 GROUP kept by its soft reset"));
  ops.push_back(wr(reg, admin, 0, "PORT_RESET without strobes", 0x0));
  ops.push_back(rd(reg, admin, all, "PORT_RESET after a write without strobes"));
  ops.push_back(wr(reg, admin, UT_PORT_RESET_BIT(1), "PORT_RESET port 1"));
  ops.push_back(rd(reg, admin, UT_PORT_RESET_BIT(1), "PORT_RESET port 1 alone"));
  ops.push_back(wr(reg, admin, 0, "PORT_RESET cleared"));
  ops.push_back(rd(reg, admin, 0, "PORT_RESET cleared"));
  ops.push_back(wr(group, admin, 0, "port 0 GROUP restored"));
}

void strobe_ops(Ops& ops, int strat) {
  const uint8_t admin = kAdminUser;
  const uint32_t group = global(UT_REG_PORT(kPorts - 1, UT_PR_GROUP));
  ops.push_back(wr(group, admin, 0x11223344, "GROUP whole"));
  ops.push_back(wr(group, admin, 0xAABBCCDD, "GROUP bytes 0 and 2", 0x5));
  ops.push_back(rd(group, admin, 0x11BB33DD, "GROUP after bytes 0 and 2"));
  ops.push_back(wr(group, admin, 0xEEFF0099, "GROUP bytes 1 and 3", 0xA));
  ops.push_back(rd(group, admin, 0xEEBB00DD, "GROUP after bytes 1 and 3"));
  ops.push_back(wr(group, admin, 0, "GROUP without strobes", 0x0));
  ops.push_back(rd(group, admin, 0xEEBB00DD, "GROUP after a write without strobes"));
  ops.push_back(wr(group, admin, 0, "GROUP restored"));

  const uint8_t own = user_of(strat);
  const uint32_t ring_hi = window(strat, UT_REG_S_RING_HI);
  ops.push_back(wr(ring_hi, own, 0x01234567, "RING_HI whole"));
  ops.push_back(wr(ring_hi, own, 0xFFFFFFFF, "RING_HI byte 3", 0x8));
  ops.push_back(rd(ring_hi, own, 0xFF234567, "RING_HI after byte 3"));
  ops.push_back(wr(ring_hi, own, 0, "RING_HI restored"));
}

void clear_ops(Ops& ops) {
  const uint8_t admin = kAdminUser;
  for (int f = 0; f < kFeeds; f++) {
    std::string feed = "feed " + std::to_string(f) + " ";
    // Not stale and no line dead, so neither the clear nor the line bits
    // change anything.
    ops.push_back(wr(global(UT_REG_FEED(f, UT_FR_CLEAR)), admin, ~0u, feed + "CLEAR every bit"));
    ops.push_back(rd(global(UT_REG_FEED(f, UT_FR_STATUS)), admin, 0, feed + "STATUS after CLEAR"));
    ops.push_back(wr(global(UT_REG_FEED(f, UT_FR_CLEAR)), admin, UT_FC_CLEAR_STALE | UT_FC_LINE_A | UT_FC_LINE_B,
                     feed + "CLEAR generation 0"));
    ops.push_back(rd(global(UT_REG_FEED(f, UT_FR_STATUS)), admin, 0, feed + "STATUS after CLEAR of generation 0"));
    ops.push_back(rd(global(UT_REG_FEED(f, UT_FR_CLEAR)), admin, 0, feed + "CLEAR (write-only) reads its reset"));
  }
}

void firewall_ops(Ops& ops, int strat) {
  const uint8_t admin = kAdminUser;
  const int other = (strat + 1) % kStrats;
  const uint32_t fw = global(UT_REG_FW_COUNT);
  const uint32_t group = global(UT_REG_PORT(0, UT_PR_GROUP));
  ops.push_back(rd(fw, admin, 0, "FW_COUNT before refused accesses"));
  ops.push_back(refused(rd_any(global(UT_REG_ID), user_of(strat), "ID without the admin bit")));
  ops.push_back(refused(wr(group, user_of(strat), 0x55, "GROUP without the admin bit")));
  ops.push_back(refused(rd_any(window(strat, UT_REG_S_ORDERS), user_of(other), "ORDERS of another strategy")));
  ops.push_back(refused(wr(window(strat, UT_REG_S_RING_HI), uint8_t(admin | user_of(other)), 0x77,
                           "RING_HI of another strategy with the admin bit")));
  ops.push_back(refused(rd_any(UT_STRAT_WINDOW(kStrats), admin, "window beyond the last strategy")));
  ops.push_back(rd(fw, admin, 5, "FW_COUNT after five refused accesses"));
  ops.push_back(rd(group, admin, 0, "GROUP after a refused write"));
  ops.push_back(rd(window(strat, UT_REG_S_RING_HI), user_of(strat), 0, "RING_HI after a refused write"));
  ops.push_back(wr(fw, admin, 0, "FW_COUNT (read-only)"));
  ops.push_back(rd(fw, admin, 5, "FW_COUNT after a write"));
}

// A command the window's unit set does not hold ends with ERROR and leaves
// the staging registers as they were.
void command_ops(Ops& ops, int win, const std::vector<uint32_t>& commands) {
  uint8_t user = win == 0 ? kAdminUser : user_of(win - 1);
  uint32_t base = win == 0 ? UT_GLOBAL_WINDOW : UT_STRAT_WINDOW(win - 1);
  std::string name = win == 0 ? std::string("global ") : "window " + std::to_string(win - 1) + " ";
  for (uint32_t command : commands) {
    std::string label = name + "CMD " + hex(command);
    for (int i = 0; i < UT_DATA_WORDS; i++)
      ops.push_back(wr(base | UT_REG_DATA(i), user, pattern(base + 0x40 + uint32_t(i)), name + "DATA"));
    ops.push_back(wr(base | UT_REG_INDEX, user, 0x0123, name + "INDEX"));
    ops.push_back(wr(base | UT_REG_CMD, user, command, label));
    Op poll = rd(base | UT_REG_CMD_STATUS, user, UT_CS_DONE | UT_CS_ERROR, label + " status");
    poll.poll_until_clear = UT_CS_BUSY;
    ops.push_back(poll);
    ops.push_back(rd(base | UT_REG_CMD, user, command & UT_CMD_MASK, label + " read back"));
    for (int i = 0; i < UT_DATA_WORDS; i++)
      ops.push_back(rd(base | UT_REG_DATA(i), user, pattern(base + 0x40 + uint32_t(i)), label + " leaves DATA"));
    ops.push_back(rd(base | UT_REG_INDEX, user, 0x0123, label + " leaves INDEX"));
  }
  for (int i = 0; i < UT_DATA_WORDS; i++) ops.push_back(wr(base | UT_REG_DATA(i), user, 0, name + "DATA restored"));
  ops.push_back(wr(base | UT_REG_INDEX, user, 0, name + "INDEX restored"));
}

void bank_ops(Ops& ops, int strat) {
  const uint8_t admin = kAdminUser, own = user_of(strat);
  const uint32_t status = window(strat, UT_REG_S_STATUS), sw = window(strat, UT_REG_S_SWITCH);
  const uint32_t kill = global(UT_REG_STRAT(strat, UT_SR_KILL));
  ops.push_back(rd(status, own, 0, "STATUS at reset"));
  ops.push_back(wr(kill, admin, UT_SR_KILL_BIT, "KILL set"));
  ops.push_back(rd(status, own, UT_SS_KILLED, "STATUS with KILL set"));
  ops.push_back(wr(kill, admin, UT_SR_KILL_ON_LATE_FAIL, "KILL on late fail only"));
  ops.push_back(rd(status, own, 0, "STATUS with kill on late fail only"));
  ops.push_back(wr(kill, admin, 0, "KILL cleared"));
  ops.push_back(rd(sw, own, 0, "SWITCH (write-only) reads its reset"));

  // No feed has a packet in progress, so each switch completes at once.
  for (uint32_t bank : {1u, 0u}) {
    std::string name = "switch to bank " + std::to_string(bank);
    ops.push_back(wr(sw, own, UT_S_SWITCH_REQUEST, name));
    ops.push_back(rd(status, own, bank ? UT_SS_BANK : 0, name + ", requested bank", UT_SS_BANK | UT_SS_KILLED));
    Op poll = rd(status, own, bank ? UT_SS_BANK : 0, name + " completes");
    poll.poll_until_clear = UT_SS_PENDING;
    ops.push_back(poll);
    ops.push_back(wr(sw, own, ~UT_S_SWITCH_REQUEST, name + ", SWITCH without its request bit"));
    ops.push_back(rd(status, own, bank ? UT_SS_BANK : 0, name + ", no request"));
    ops.push_back(rd(status, own, bank ? UT_SS_BANK : 0, name + ", still no request"));
  }
}

void ring_ops(Ops& ops, uint32_t base, uint32_t size, uint32_t tail, uint32_t head, uint32_t status, uint8_t user,
              const std::string& name) {
  ops.push_back(rd(base | status, user, 0, name + "RING_STATUS at reset"));
  ops.push_back(wr(base | status, user, UT_RG_ERROR, name + "RING_STATUS error bit (write one to clear)"));
  ops.push_back(rd(base | status, user, 0, name + "RING_STATUS after clearing no error"));
  ops.push_back(wr(base | status, user, ~0u, name + "RING_STATUS every bit"));
  ops.push_back(rd(base | status, user, UT_RG_ENABLE, name + "RING_STATUS enabled, no error, not full"));

  // A ring of two records is full when the tail is two behind the head.
  ops.push_back(wr(base | size, user, 1, name + "RING_SIZE two records"));
  ops.push_back(wr(base | tail, user, (0u - 2u) & UT_RING_INDEX_MASK, name + "RING_TAIL two behind"));
  ops.push_back(rd(base | head, user, 0, name + "RING_HEAD"));
  ops.push_back(rd(base | status, user, UT_RG_ENABLE | UT_RG_FULL, name + "RING_STATUS full"));
  ops.push_back(wr(base | status, user, UT_RG_ENABLE | UT_RG_FULL, name + "RING_STATUS full bit written"));
  ops.push_back(rd(base | status, user, UT_RG_ENABLE | UT_RG_FULL, name + "RING_STATUS still full"));
  ops.push_back(wr(base | tail, user, (0u - 1u) & UT_RING_INDEX_MASK, name + "RING_TAIL one behind"));
  ops.push_back(rd(base | status, user, UT_RG_ENABLE, name + "RING_STATUS with room"));
  ops.push_back(wr(base | tail, user, 0, name + "RING_TAIL restored"));
  ops.push_back(wr(base | size, user, 0, name + "RING_SIZE restored"));
  ops.push_back(wr(base | status, user, 0, name + "RING_STATUS disabled"));
  ops.push_back(rd(base | status, user, 0, name + "RING_STATUS disabled"));
}

// Time reads are placed between the address handshake and the first cycle
// of the response, so every comparison allows that window.
struct Stamp {
  uint32_t value = 0;
  AxilTimes times;
};

void time_ops(RegCheckHost& host, Ops& ops) {
  const uint8_t admin = kAdminUser;
  RegCheckHost* h = &host;
  auto stamps = std::make_shared<std::map<std::string, Stamp>>();
  auto keep = [stamps](const std::string& name) {
    return [stamps, name](int, uint32_t data, const AxilTimes& times) { (*stamps)[name] = {data, times}; };
  };
  auto read_keep = [&](uint32_t offset, const std::string& name) {
    Op op = rd_any(global(UT_REG_TIME(offset)), admin, name);
    op.after = keep(name);
    ops.push_back(op);
  };
  auto now_of = [stamps](const std::string& name) {
    return uint64_t((*stamps)[name + " hi"].value) << 32 | (*stamps)[name + " lo"].value;
  };

  // Checks the clock advanced between two LO/HI pairs by the adjustment
  // plus the cycles between them at the rate, within the read windows.
  auto check_now = [h, stamps, now_of](const std::string& first, const std::string& second, double rate,
                                       int64_t adjust) {
    const AxilTimes& a = (*stamps)[first + " lo"].times;
    const AxilTimes& b = (*stamps)[second + " lo"].times;
    double least = double(b.address - a.first_valid) * rate - 1.0 + double(adjust);
    double most = double(b.first_valid - a.address) * rate + 1.0 + double(adjust);
    double moved = double(int64_t(now_of(second) - now_of(first)));
    if (moved < least || moved > most)
      h->fail("TIME_NOW moved by " + std::to_string(int64_t(moved)) + " ns from " + first + " to " + second +
              " (" + std::to_string(now_of(first)) + " to " + std::to_string(now_of(second)) + "), expected " +
              std::to_string(int64_t(least)) + " to " + std::to_string(int64_t(most)));
  };
  auto now_pair = [&](const std::string& name) {
    read_keep(UT_TR_NOW_LO, name + " lo");
    read_keep(UT_TR_NOW_HI, name + " hi");
  };
  auto then = [&](std::function<void()> action) {
    Op op = rd_any(global(UT_REG_TIME(UT_TR_INCR)), admin, "TIME_INCR");
    op.after = [action](int, uint32_t, const AxilTimes&) { action(); };
    ops.push_back(op);
  };
  const double nominal = double(UT_TR_INCR_NOMINAL) / kIncrScale;

  ops.push_back(rd(global(UT_REG_TIME(UT_TR_INCR)), admin, UT_TR_INCR_NOMINAL, "TIME_INCR nominal"));

  // free-running cycle count
  read_keep(UT_TR_CYCLE, "cycle 1");
  read_keep(UT_TR_CYCLE, "cycle 2");
  then([h, stamps]() {
    const Stamp& a = (*stamps)["cycle 1"];
    const Stamp& b = (*stamps)["cycle 2"];
    if ((a.value | b.value) & ~UT_TR_CYCLE_MASK) h->fail("TIME_CYCLE sets bits above 15:0: " + hex(b.value));
    uint64_t moved = (b.value - a.value) & UT_TR_CYCLE_MASK;
    if (moved < b.times.address - a.times.first_valid || moved > b.times.first_valid - a.times.address)
      h->fail("TIME_CYCLE moved by " + std::to_string(moved) + " between reads in cycles " +
              std::to_string(a.times.address) + " and " + std::to_string(b.times.address));
  });

  // rate, and the high word latched by the low read
  now_pair("now 1");
  now_pair("now 2");
  then([check_now, nominal]() { check_now("now 1", "now 2", nominal, 0); });
  ops.push_back(wr(global(UT_REG_TIME(UT_TR_ADJUST_LO)), admin, 0, "TIME_ADJUST_LO"));
  ops.push_back(wr(global(UT_REG_TIME(UT_TR_ADJUST_HI)), admin, 1, "TIME_ADJUST_HI applies 2^32 ns"));
  read_keep(UT_TR_NOW_HI, "latched hi");
  then([h, stamps]() {
    if ((*stamps)["latched hi"].value != (*stamps)["now 2 hi"].value)
      h->fail("TIME_NOW_HI read " + hex((*stamps)["latched hi"].value) + " without a TIME_NOW_LO read, latched " +
              hex((*stamps)["now 2 hi"].value));
  });
  now_pair("now 3");
  then([check_now, nominal]() { check_now("now 2", "now 3", nominal, int64_t(1) << 32); });
  ops.push_back(rd(global(UT_REG_TIME(UT_TR_ADJUST_LO)), admin, 0, "TIME_ADJUST_LO read back"));
  ops.push_back(rd(global(UT_REG_TIME(UT_TR_ADJUST_HI)), admin, 1, "TIME_ADJUST_HI read back"));
  ops.push_back(wr(global(UT_REG_TIME(UT_TR_ADJUST_HI)), admin, ~0u, "TIME_ADJUST_HI applies -2^32 ns"));
  now_pair("now 4");
  then([check_now, nominal]() { check_now("now 3", "now 4", nominal, -(int64_t(1) << 32)); });
  ops.push_back(wr(global(UT_REG_TIME(UT_TR_ADJUST_LO)), admin, uint32_t(-1000), "TIME_ADJUST_LO -1000 ns"));
  ops.push_back(wr(global(UT_REG_TIME(UT_TR_ADJUST_HI)), admin, ~0u, "TIME_ADJUST_HI applies -1000 ns"));
  now_pair("now 5");
  then([check_now, nominal]() { check_now("now 4", "now 5", nominal, -1000); });
  ops.push_back(wr(global(UT_REG_TIME(UT_TR_ADJUST_LO)), admin, 1000, "TIME_ADJUST_LO 1000 ns"));
  ops.push_back(wr(global(UT_REG_TIME(UT_TR_ADJUST_HI)), admin, 0, "TIME_ADJUST_HI applies 1000 ns"));
  now_pair("now 6");
  then([check_now, nominal]() { check_now("now 5", "now 6", nominal, 1000); });

  // 16 ns a cycle, then nominal again
  ops.push_back(wr(global(UT_REG_TIME(UT_TR_INCR)), admin, 16u << 24, "TIME_INCR 16 ns"));
  now_pair("now 7");
  now_pair("now 8");
  then([check_now]() { check_now("now 7", "now 8", 16.0, 0); });
  ops.push_back(wr(global(UT_REG_TIME(UT_TR_INCR)), admin, UT_TR_INCR_NOMINAL, "TIME_INCR nominal again"));
  ops.push_back(wr(global(UT_REG_TIME(UT_TR_ADJUST_LO)), admin, 0, "TIME_ADJUST_LO zero adjustment"));
  ops.push_back(wr(global(UT_REG_TIME(UT_TR_ADJUST_HI)), admin, 0, "TIME_ADJUST_HI zero adjustment"));
  ops.push_back(rd(global(UT_REG_TIME(UT_TR_ADJUST_LO)), admin, 0, "TIME_ADJUST_LO restored"));
  ops.push_back(rd(global(UT_REG_TIME(UT_TR_ADJUST_HI)), admin, 0, "TIME_ADJUST_HI restored"));
}

}  // namespace

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------
void regcheck_map(RegCheckHost& host, int strat) {
  auto ops = std::make_shared<Ops>();
  const uint8_t admin = kAdminUser;

  // BUILD through the header's field macros
  Op build = rd(global(UT_REG_BUILD), admin, build_value(), "BUILD");
  RegCheckHost* h = &host;
  build.after = [h](int, uint32_t v, const AxilTimes&) {
    if (UT_BUILD_FEEDS(v) != unsigned(kFeeds) || UT_BUILD_ORDER_PORTS(v) != unsigned(kOrderPorts) ||
        UT_BUILD_STRATS(v) != unsigned(kStrats) || UT_BUILD_SESSIONS(v) != unsigned(kSessions) ||
        UT_BUILD_SPREAD(v) != unsigned(UT_SPREAD))
      h->fail("BUILD fields " + hex(v) + " do not give the build's counts");
  };
  ops->push_back(build);

  sweep(*ops, map_registers(strat));
  port_reset_ops(*ops);
  strobe_ops(*ops, strat);
  clear_ops(*ops);
  firewall_ops(*ops, strat);

  // Units and tables the specification does not list, a feed or order port
  // that the build lacks, and tables an admin-only unit keeps from a strategy.
  std::vector<uint32_t> global_commands = {
      ~0u,
      UT_CMD(6, 0, 0),
      UT_CMD(7, 0, 0),
      UT_CMD(9, 0, 0),
      UT_CMD(11, 0, 0),
      UT_CMD(UT_UNIT_TXB(kPorts), UT_TBL_TXB_TEMPLATE, 0),
      UT_CMD(UT_UNIT_TXB(0), UT_TBL_TXB_SESSION, 0),
      UT_CMD(UT_UNIT_RISK, UT_TBL_RISK_SLOT + 1, 0),
  };
  // the second feed's units, which only the spread build has
  if (kFeeds == 1) {
    global_commands.push_back(UT_CMD(UT_UNIT_DEC(1), UT_TBL_DEC_FRAME, 0));
    global_commands.push_back(UT_CMD(UT_UNIT_BOOK(1), UT_TBL_BOOK_ENTRY, 0));
    global_commands.push_back(UT_CMD(UT_UNIT_TRG(1), UT_TBL_TRG_ARM, 0));
  }
  command_ops(*ops, 0, global_commands);
  std::vector<uint32_t> strat_commands = {
      ~0u,
      UT_CMD(UT_UNIT_BOOK(0), UT_TBL_BOOK_ENTRY, 0),
      UT_CMD(UT_UNIT_TRG(0), UT_TBL_TRG_PAIR, 0),
      UT_CMD(UT_UNIT_DEC(0), UT_TBL_DEC_TYPE, 0),
  };
  command_ops(*ops, 1 + strat, strat_commands);

  bank_ops(*ops, strat);
  ring_ops(*ops, UT_GLOBAL_WINDOW | UT_REG_SESS(kSessions - 1, 0), UT_SE_RING_SIZE, UT_SE_RING_TAIL,
           UT_SE_RING_HEAD, UT_SE_RING_STATUS, admin, "session " + std::to_string(kSessions - 1) + " ");
  ring_ops(*ops, UT_STRAT_WINDOW(strat), UT_REG_S_RING_SIZE, UT_REG_S_RING_TAIL, UT_REG_S_RING_HEAD,
           UT_REG_S_RING_STATUS, user_of(strat), "window " + std::to_string(strat) + " ");
  time_ops(host, *ops);

  auto count = std::make_shared<size_t>(ops->size());
  run_serial(host, ops);
  host.step([count]() {
    std::printf("register map: %zu accesses\n", *count);
    return true;
  });
}

// ----------------------------------------------------------------------------
// Reads back to back
// ----------------------------------------------------------------------------
namespace {

struct Target {
  uint32_t addr;
  uint8_t user;
  int resp;
  uint32_t value;
  std::string name;
};

// Registers with known, distinct values, and refused reads among them.
std::vector<Target> read_targets(int strat, Ops& setup) {
  std::vector<Target> targets;
  const uint8_t admin = kAdminUser, own = user_of(strat);
  for (int i = 0; i < UT_DATA_WORDS; i++) {
    uint32_t g = global(UT_REG_DATA(i)), w = window(strat, UT_REG_DATA(i));
    setup.push_back(wr(g, admin, pattern(g), "global DATA"));
    setup.push_back(wr(w, own, pattern(w), "window DATA"));
    targets.push_back({g, admin, kOkay, pattern(g), "global DATA" + std::to_string(i)});
    targets.push_back({w, own, kOkay, pattern(w), "window DATA" + std::to_string(i)});
  }
  for (int p = 0; p < kPorts; p++) {
    uint32_t group = global(UT_REG_PORT(p, UT_PR_GROUP));
    setup.push_back(wr(group, admin, pattern(group), "GROUP"));
    targets.push_back({group, admin, kOkay, pattern(group), "port " + std::to_string(p) + " GROUP"});
    targets.push_back({global(UT_REG_PORT(p, UT_PR_MAX_LEN)), admin, kOkay, 1522, "MAX_LEN"});
  }
  targets.push_back({global(UT_REG_ID), admin, kOkay, UT_ID_VALUE, "ID"});
  targets.push_back({global(UT_REG_BUILD), admin, kOkay, build_value(), "BUILD"});
  targets.push_back({global(UT_REG_TIME(UT_TR_INCR)), admin, kOkay, UT_TR_INCR_NOMINAL, "TIME_INCR"});
  targets.push_back({global(UT_REG_STRAT(strat, UT_SR_ROW_COUNT)), admin, kOkay, uint32_t(kRows / kStrats),
                     "ROW_COUNT"});
  targets.push_back({window(strat, UT_REG_S_ORDERS), own, kOkay, 0, "ORDERS"});
  targets.push_back({global(UT_REG_FEED(0, UT_FR_MSG_COUNT)), admin, kOkay, 0, "MSG_COUNT"});
  targets.push_back({global(UT_REG_ID), own, kSlvErr, 0, "ID without the admin bit"});
  targets.push_back({window(strat, UT_REG_DATA(0)), user_of((strat + 1) % kStrats), kSlvErr, 0,
                     "DATA0 of another strategy"});
  return targets;
}

struct Burst {
  size_t issued = 0, done = 0, refused = 0, held = 0;
  uint64_t last_address = 0, closest = ~0ull;
};

// Issues every read of the list at once, so each address waits only for
// the block's ARREADY.
void read_burst(RegCheckHost& host, std::shared_ptr<std::vector<Target>> list, std::shared_ptr<Burst> burst) {
  RegCheckHost* h = &host;
  host.step([h, list, burst]() {
    if (burst->issued == 0) {
      for (const Target& t : *list) {
        AxilAccess a;
        a.addr = t.addr;
        a.user = t.user;
        burst->issued++;
        if (t.resp != kOkay) burst->refused++;
        h->pipe->read(a, [h, t, burst](const AxilAccess&, int resp, uint32_t data, const AxilTimes& times) {
          burst->done++;
          if (resp != t.resp || data != t.value)
            h->fail("pipelined read of " + t.name + " (" + hex(t.addr) + "): response " + std::to_string(resp) +
                    " data " + hex(data) + ", expected " + std::to_string(t.resp) + " " + hex(t.value));
          if (times.response >= times.first_valid + 3) burst->held++;
          if (burst->last_address && times.address - burst->last_address < burst->closest)
            burst->closest = times.address - burst->last_address;
          burst->last_address = times.address;
        });
      }
    }
    return burst->done == burst->issued;
  });
}

void shuffle(RegCheckHost& host, std::vector<Target>& list) {
  for (size_t i = list.size(); i > 1; i--) std::swap(list[i - 1], list[host.random() % i]);
}

}  // namespace

void regcheck_read_pipeline(RegCheckHost& host, int strat, bool hold_rready) {
  auto setup = std::make_shared<Ops>();
  std::vector<Target> targets = read_targets(strat, *setup);
  run_serial(host, setup);

  // RREADY high in about one cycle in five, in runs chosen per cycle
  if (hold_rready)
    host.pipe->rready = [](uint64_t cycle) { return ((cycle * 2654435761u) >> 13) % 5 == 0; };
  host.pipe->most_reads = 16;

  auto total = std::make_shared<Burst>();
  auto refused = std::make_shared<size_t>(0);
  for (int round = 0; round < 6; round++) {
    auto list = std::make_shared<std::vector<Target>>(targets);
    shuffle(host, *list);
    auto burst = std::make_shared<Burst>();
    read_burst(host, list, burst);
    RegCheckHost* h = &host;
    host.step([h, burst, total, refused]() {
      total->issued += burst->issued;
      total->held += burst->held;
      total->closest = std::min(total->closest, burst->closest);
      *refused += burst->refused;
      return true;
    });
  }

  RegCheckHost* h = &host;
  host.step([h, hold_rready]() {
    h->pipe->rready = nullptr;
    h->pipe->most_reads = 8;
    return true;
  });
  auto after = std::make_shared<Ops>();
  Op fw = rd(global(UT_REG_FW_COUNT), kAdminUser, 0, "FW_COUNT after the pipelined reads");
  fw.expect = [refused]() { return uint32_t(*refused); };
  after->push_back(fw);
  run_serial(host, after);
  host.step([h, total, hold_rready]() {
    std::printf("pipelined reads: %zu issued, closest addresses taken %llu cycles apart, %zu responses held "
                "3 cycles or more by RREADY\n",
                total->issued, (unsigned long long)total->closest, total->held);
    if (hold_rready && total->held == 0) h->fail("no read response was held by RREADY, so the case checked none");
    return true;
  });
}

// ----------------------------------------------------------------------------
// Writes and reads in the same cycles
// ----------------------------------------------------------------------------
namespace {
void command_race(RegCheckHost& host);
}

void regcheck_mixed(RegCheckHost& host, int strat) {
  RegCheckHost* h = &host;
  const uint8_t admin = kAdminUser, own = user_of(strat);

  // writes of some staging registers beside reads of others
  auto setup = std::make_shared<Ops>();
  for (int i = 0; i < UT_DATA_WORDS; i++)
    setup->push_back(wr(global(UT_REG_DATA(i)), admin, pattern(global(UT_REG_DATA(i))), "DATA old value"));
  run_serial(host, setup);
  auto open = std::make_shared<int>(0);
  host.step([h, open, admin]() {
    if (*open == 0) {
      for (int round = 0; round < 4; round++) {
        for (int i = 0; i < UT_DATA_WORDS; i++) {
          uint32_t addr = global(UT_REG_DATA(i));
          AxilAccess a;
          a.addr = addr;
          a.user = admin;
          if (i < UT_DATA_WORDS / 2) {
            a.write = true;
            a.data = ~pattern(addr) + uint32_t(round);
            ++*open;
            h->pipe->write(a, [h, open](const AxilAccess& a, int resp, uint32_t, const AxilTimes&) {
              --*open;
              if (resp != kOkay) h->fail("write " + hex(a.addr) + " beside reads refused");
            });
          } else {
            ++*open;
            h->pipe->read(a, [h, open](const AxilAccess& a, int resp, uint32_t data, const AxilTimes&) {
              --*open;
              if (resp != kOkay || data != pattern(a.addr))
                h->fail("read " + hex(a.addr) + " beside writes of other registers gave " + hex(data) + ", expected " +
                        hex(pattern(a.addr)));
            });
          }
        }
      }
      *open += 1000000;
    }
    return *open == 1000000;
  });
  auto check = std::make_shared<Ops>();
  for (int i = 0; i < UT_DATA_WORDS / 2; i++) {
    uint32_t addr = global(UT_REG_DATA(i));
    check->push_back(rd(addr, admin, ~pattern(addr) + 3, "DATA after writes beside reads"));
  }
  run_serial(host, check);

  // A write and a read of one register placed from 3 cycles apart either way.
  // The read returns the old or the new value, the new one when its address
  // follows the write response and the old one when its response comes
  // before the write is taken.
  struct Trial {
    uint32_t addr;
    uint8_t user;
    int lead;  // read address cycles after the write's
    uint32_t old_value, new_value;
  };
  auto outcomes = std::make_shared<std::map<int, std::string>>();
  for (int pass = 0; pass < 2; pass++) {
    uint32_t addr = pass == 0 ? global(UT_REG_DATA(0)) : window(strat, UT_REG_S_RING_HI);
    uint8_t user = pass == 0 ? admin : own;
    for (int lead = -3; lead <= 3; lead++) {
      auto trial = std::make_shared<Trial>(Trial{addr, user, lead, 0x1000u * uint32_t(pass) + uint32_t(lead + 8),
                                                 0xC0DE0000u + 0x100u * uint32_t(pass) + uint32_t(lead + 8)});
      auto prepare = std::make_shared<Ops>();
      prepare->push_back(wr(addr, user, trial->old_value, "old value"));
      run_serial(host, prepare);
      auto stage = std::make_shared<int>(0);
      auto write_times = std::make_shared<AxilTimes>();
      auto read_times = std::make_shared<AxilTimes>();
      auto read_data = std::make_shared<uint32_t>(0);
      host.step([h, trial, stage, write_times, read_times, read_data, outcomes]() {
        if (*stage == 0) {
          *stage = 1;
          uint64_t now = h->cycle();
          AxilAccess w, r;
          w.write = true;
          w.addr = r.addr = trial->addr;
          w.user = r.user = trial->user;
          w.data = trial->new_value;
          w.not_before = now + uint64_t(std::max(0, -trial->lead));
          r.not_before = now + uint64_t(std::max(0, trial->lead));
          auto left = std::make_shared<int>(2);
          h->pipe->write(w, [h, stage, write_times, left](const AxilAccess&, int resp, uint32_t, const AxilTimes& t) {
            *write_times = t;
            if (resp != kOkay) h->fail("write meeting a read refused");
            if (--*left == 0) *stage = 2;
          });
          h->pipe->read(r, [h, stage, read_times, read_data, left](const AxilAccess&, int resp, uint32_t data,
                                                                  const AxilTimes& t) {
            *read_times = t;
            *read_data = data;
            if (resp != kOkay) h->fail("read meeting a write refused");
            if (--*left == 0) *stage = 2;
          });
        }
        if (*stage != 2) return false;
        const AxilTimes& w = *write_times;
        const AxilTimes& r = *read_times;
        std::string where = "read of " + hex(trial->addr) + " at address cycle " + std::to_string(r.address) +
                            " against a write taken in " + std::to_string(w.address) + " with response in " +
                            std::to_string(w.first_valid);
        bool is_new = *read_data == trial->new_value, is_old = *read_data == trial->old_value;
        if (!is_new && !is_old)
          h->fail(where + " returned " + hex(*read_data) + ", neither the old " + hex(trial->old_value) +
                  " nor the new " + hex(trial->new_value));
        else if (r.address > w.first_valid && !is_new)
          h->fail(where + " returned the old value after the write response");
        else if (r.response < w.address && !is_old)
          h->fail(where + " returned the new value before the write was taken");
        std::string& seen = (*outcomes)[int64_t(r.address) - int64_t(w.address) > 99 ? 99
                                        : int(int64_t(r.address) - int64_t(w.address))];
        std::string mark = is_new ? "new" : is_old ? "old" : "other";
        if (seen.find(mark) == std::string::npos) seen += seen.empty() ? mark : "/" + mark;
        return true;
      });
    }
    auto restore = std::make_shared<Ops>();
    restore->push_back(wr(addr, user, 0, "restored"));
    run_serial(host, restore);
  }
  host.step([outcomes]() {
    std::string text;
    for (const auto& entry : *outcomes)
      text += " " + std::to_string(entry.first) + ":" + entry.second;
    std::printf("write and read of one register, read address cycle minus write address cycle: value read%s\n",
                text.c_str());
    return true;
  });

  // BREADY and RREADY low at random while writes and reads overlap
  auto known = std::make_shared<Ops>();
  for (int i = 0; i < UT_DATA_WORDS; i++)
    known->push_back(wr(global(UT_REG_DATA(i)), admin, pattern(global(UT_REG_DATA(i))), "DATA known value"));
  run_serial(host, known);
  host.step([h]() {
    h->pipe->rready = [](uint64_t cycle) { return ((cycle * 2246822519u) >> 11) % 3 == 0; };
    h->pipe->bready = [](uint64_t cycle) { return ((cycle * 3266489917u) >> 12) % 4 == 0; };
    return true;
  });
  auto busy = std::make_shared<int>(-1);
  host.step([h, busy, strat, admin, own]() {
    if (*busy < 0) {
      *busy = 0;
      for (int round = 0; round < 6; round++) {
        for (int i = 0; i < UT_DATA_WORDS; i++) {
          AxilAccess w;
          w.write = true;
          w.addr = window(strat, UT_REG_DATA(i));
          w.user = own;
          w.data = pattern(w.addr) ^ uint32_t(round);
          ++*busy;
          h->pipe->write(w, [h, busy](const AxilAccess& a, int resp, uint32_t, const AxilTimes&) {
            --*busy;
            if (resp != kOkay) h->fail("write " + hex(a.addr) + " with BREADY held refused");
          });
          AxilAccess r;
          r.addr = global(UT_REG_DATA(i));
          r.user = admin;
          ++*busy;
          h->pipe->read(r, [h, busy](const AxilAccess& a, int resp, uint32_t data, const AxilTimes&) {
            --*busy;
            uint32_t want = pattern(a.addr);
            if (resp != kOkay || data != want)
              h->fail("read " + hex(a.addr) + " with RREADY held gave " + hex(data) + ", expected " + hex(want));
          });
        }
      }
    }
    return *busy == 0;
  });
  host.step([h]() {
    h->pipe->rready = nullptr;
    h->pipe->bready = nullptr;
    return true;
  });
  auto final_values = std::make_shared<Ops>();
  for (int i = 0; i < UT_DATA_WORDS; i++) {
    uint32_t addr = window(strat, UT_REG_DATA(i));
    final_values->push_back(rd(addr, own, pattern(addr) ^ 5u, "window DATA after held responses"));
  }
  run_serial(host, final_values);

  command_race(host);
}

// A second CMD write in the cycle after the first, with CMD_STATUS read
// back to back meanwhile. The second write is refused while the first
// command is busy, and the registers must show which of the two happened.
namespace {
void command_race(RegCheckHost& host) {
  RegCheckHost* h = &host;
  const uint8_t admin = kAdminUser;
  const uint32_t first = UT_CMD(UT_UNIT_TIME, UT_TBL_TIME_HIST, 0);
  const uint32_t second = UT_CMD(31, 15, 0);
  auto setup = std::make_shared<Ops>();
  setup->push_back(wr(global(UT_REG_INDEX), admin, UT_HIST_ADMIN_INDEX(0, 0), "INDEX of a histogram bin"));
  run_serial(host, setup);

  auto second_resp = std::make_shared<int>(-1);
  auto statuses = std::make_shared<std::map<uint32_t, int>>();
  auto open = std::make_shared<int>(-1);
  host.step([h, admin, first, second, second_resp, statuses, open]() {
    if (*open < 0) {
      *open = 0;
      for (uint32_t command : {first, second}) {
        AxilAccess w;
        w.write = true;
        w.addr = global(UT_REG_CMD);
        w.user = admin;
        w.data = command;
        ++*open;
        h->pipe->write(w, [h, open, second_resp, command, second](const AxilAccess&, int resp, uint32_t,
                                                                  const AxilTimes&) {
          --*open;
          if (command == second) *second_resp = resp;
          else if (resp != kOkay) h->fail("CMD write with no command busy refused");
        });
      }
      for (int i = 0; i < 16; i++) {
        AxilAccess r;
        r.addr = global(UT_REG_CMD_STATUS);
        r.user = admin;
        ++*open;
        h->pipe->read(r, [open, statuses](const AxilAccess&, int, uint32_t data, const AxilTimes&) {
          --*open;
          (*statuses)[data]++;
        });
      }
    }
    return *open == 0;
  });

  auto check = std::make_shared<Ops>();
  Op poll = rd_any(global(UT_REG_CMD_STATUS), admin, "CMD_STATUS after two CMD writes");
  poll.poll_until_clear = UT_CS_BUSY;
  check->push_back(poll);
  Op status = rd(global(UT_REG_CMD_STATUS), admin, 0, "CMD_STATUS of the command that ran last");
  status.expect = [second_resp]() { return *second_resp == kOkay ? UT_CS_DONE | UT_CS_ERROR : UT_CS_DONE; };
  check->push_back(status);
  Op command = rd(global(UT_REG_CMD), admin, 0, "CMD after two writes");
  command.expect = [second_resp, first, second]() { return (*second_resp == kOkay ? second : first) & UT_CMD_MASK; };
  check->push_back(command);
  run_serial(host, check);
  host.step([h, second_resp, statuses]() {
    std::string seen;
    for (const auto& entry : *statuses) {
      seen += " " + hex(entry.first) + " x" + std::to_string(entry.second);
      if (entry.first != 0 && entry.first != UT_CS_BUSY && entry.first != UT_CS_DONE &&
          entry.first != (UT_CS_DONE | UT_CS_ERROR))
        h->fail("CMD_STATUS read " + hex(entry.first) + " while two commands met");
    }
    if (*second_resp != kOkay && *second_resp != kSlvErr)
      h->fail("second CMD write got response " + std::to_string(*second_resp));
    std::printf("second CMD write in the next cycle: %s; CMD_STATUS read%s\n",
                *second_resp == kSlvErr ? "refused, the first command was busy" : "taken, the first had ended",
                seen.c_str());
    return true;
  });
}
}  // namespace

// ----------------------------------------------------------------------------
// Counters read back to back under traffic
// ----------------------------------------------------------------------------
void regcheck_counters(RegCheckHost& host, int strat, int rounds) {
  RegCheckHost* h = &host;
  std::vector<std::pair<uint32_t, uint8_t>> counters = {
      {global(UT_REG_FEED(0, UT_FR_MSG_COUNT)), kAdminUser},
      {global(UT_REG_PORT(0, UT_PR_RX_FRAMES)), kAdminUser},
      {global(UT_REG_PORT(1, UT_PR_RX_FRAMES)), kAdminUser},
      {global(UT_REG_PORT(kFeedPorts, UT_PR_TX_FRAMES)), kAdminUser},
      {window(strat, UT_REG_S_ORDERS), user_of(strat)},
      {window(strat, UT_REG_S_REJECTS), user_of(strat)},
      {global(UT_REG_FEED(0, UT_FR_DUP_COUNT)), kAdminUser},
  };
  auto last = std::make_shared<std::map<uint32_t, uint32_t>>();
  auto moved = std::make_shared<size_t>(0);
  auto reads = std::make_shared<size_t>(0);
  for (int round = 0; round < rounds; round++) {
    auto open = std::make_shared<int>(-1);
    auto until = std::make_shared<uint64_t>(0);
    host.step([h, counters, last, moved, reads, open, until]() {
      if (*open < 0) {
        *open = 0;
        for (int repeat = 0; repeat < 3; repeat++) {
          for (const auto& counter : counters) {
            AxilAccess r;
            r.addr = counter.first;
            r.user = counter.second;
            ++*open;
            h->pipe->read(r, [h, open, last, moved, reads](const AxilAccess& a, int resp, uint32_t data,
                                                           const AxilTimes&) {
              --*open;
              ++*reads;
              if (resp != kOkay) h->fail("counter read " + hex(a.addr) + " refused");
              auto before = last->find(a.addr);
              if (before != last->end() && int32_t(data - before->second) < 0)
                h->fail("counter " + hex(a.addr) + " read " + hex(data) + " after " + hex(before->second) +
                        " in an earlier read");
              if (before != last->end() && data != before->second) ++*moved;
              (*last)[a.addr] = data;
            });
          }
        }
      }
      if (*open > 0) return false;
      if (*until == 0) *until = h->cycle() + 150;
      return h->cycle() >= *until;
    });
  }
  host.step([h, moved, reads]() {
    std::printf("counters read back to back under traffic: %zu reads, %zu saw a counter move\n", *reads, *moved);
    if (*moved == 0) h->fail("no counter moved between reads, so the case checked no ordering");
    return true;
  });
}

void regcheck_report(RegCheckHost& host, bool need_reads) {
  RegCheckHost* h = &host;
  host.step([h, need_reads]() {
    const AxilPipe& pipe = *h->pipe;
    std::printf("register port: %llu reads taken, %llu in the cycle after the previous address, %llu while an "
                "earlier response was still pending\n",
                (unsigned long long)pipe.read_accepts, (unsigned long long)pipe.back_to_back_reads,
                (unsigned long long)pipe.overlapped_reads);
    if (need_reads && pipe.read_accepts == 0) h->fail("no pipelined read was taken");
    return true;
  });
}
