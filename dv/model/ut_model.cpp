// ============================================================================
// ut_model.cpp : transaction-level model of the whole path
// ============================================================================
#include "ut_model.h"
#include "ut_model_util.h"

#include <algorithm>
#include <cstdio>
#include <numeric>


// ----------------------------------------------------------------------------
// Staging data
// ----------------------------------------------------------------------------
uint64_t Wide::get(int lsb, int width) const {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= uint64_t((word[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

void Wide::set(int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1)
      word[bit / 32] |= mask;
    else
      word[bit / 32] &= ~mask;
  }
}

// ----------------------------------------------------------------------------
// Reset
// ----------------------------------------------------------------------------
Model::Model() {
  for (Feed& feed : feed_) feed.slot.resize(size_t(kWays) * kRows);
  for (OrderPort& port : oport_) {
    port.tmpl.resize(kTemplates);
    port.tmpl_known.assign(size_t(kTemplates) * 4, 0);
  }
  reset();
}

// Tables keep their contents through reset, registers and queues do not.
void Model::reset() {
  for (int p = 0; p < kPorts; p++) {
    port_[p] = Port();
    port_reset_[p] = false;
  }
  for (Feed& feed : feed_) {
    feed.hole_timeout = feed.age_limit = 0;
    feed.oor = feed.msgs = feed.dups = feed.trunc = feed.trunc_open = 0;
    feed.h = feed.h_commit = 0;
    feed.pending.reset();
    feed.delivered.reset();
    feed.serial = 0;
    feed.last_strobe = kNever;
    feed.decoded.clear();
    feed.dropped.clear();
    for (int line = 0; line < 2; line++) {
      feed.position[line] = 0;
      feed.dead[line] = feed.full[line] = false;
      feed.buffer[line].clear();
      feed.buffer_bytes[line] = 0;
    }
    feed.stale = false;
    feed.generation = 0;
    feed.stale_spans.clear();
    feed.gap_count = feed.gap_first = feed.gap_last = 0;
    feed.timer_on = false;
    feed.decide_from = 0;
    feed.leg_marks.clear();
    feed.leg_free.clear();
    feed.clear_response.clear();
    feed.clear_writes = 0;
    feed.clear_slots.clear();
    feed.gap_since = feed.last_cause = kNever;
    feed.decoder_free = 0;
  }
  events_.clear();
  for (int& pointer : sched_pointer_) pointer = 0;
  unhandled_.clear();
  for (int s = 0; s < kStrats; s++) {
    strat_[s] = Strat();
    strat_[s].session = uint32_t(s);
    strat_[s].row_base = uint32_t(s * kRows / kStrats);
    strat_[s].row_count = uint32_t(kRows / kStrats);
  }
  // Only the listed table memories survive reset, so the decoder tables,
  // pairs and sessions must be written again.
  for (Session& session : session_) session.known = false;
  for (Feed& feed : feed_) {
    feed.layout.known = false;
    for (Type& type : feed.type) type.known = false;
    for (auto& entry : feed.arm) entry.second.pair_known = false;
  }
  for (Window& window : window_) window = Window();
  for (RingConfig& ring : strat_ring_) ring = RingConfig();
  for (RingConfig& ring : session_ring_) ring = RingConfig();
  for (Session& session : session_) session.rate = session.depth = 0;
  fw_count_ = 0;
  time_incr_ = kTimeIncrReset;
}

// ----------------------------------------------------------------------------
// AXI4-Lite
// ----------------------------------------------------------------------------
bool Model::window_allowed(uint32_t window, uint8_t user) const {
  if (window == 0) return (user >> 4) & 1;
  if (window > uint32_t(kStrats)) return false;
  return (user & 0xF) == window - 1;
}

int Model::axil_write(uint32_t addr, uint32_t data, uint8_t strb, uint8_t user, uint64_t cycle) {
  host_cycle_ = cycle;
  uint32_t window = addr >> 16;
  uint32_t offset = addr & 0xFFFC;
  if (!window_allowed(window, user)) {
    if (fw_count_ != 0xFFFFFFFFu) fw_count_++;
    return kSlvErr;
  }

  // strobes merge into the current value
  uint32_t old = 0, mask = 0;
  if (window == 0)
    global_read(offset, old, mask);
  else
    strat_read(int(window - 1), offset, old, mask);
  uint32_t byte_mask = 0;
  for (int i = 0; i < 4; i++)
    if ((strb >> i) & 1) byte_mask |= 0xFFu << (8 * i);
  data = (old & ~byte_mask) | (data & byte_mask);

  bool ok = window == 0 ? global_write(offset, data, cycle) : strat_write(int(window - 1), offset, data, cycle);
  return ok ? kOkay : kSlvErr;
}

int Model::axil_read(uint32_t addr, uint8_t user, uint32_t& data, uint32_t& mask) {
  uint32_t window = addr >> 16;
  uint32_t offset = addr & 0xFFFC;
  data = 0;
  mask = 0xFFFFFFFF;
  if (!window_allowed(window, user)) {
    if (fw_count_ != 0xFFFFFFFFu) fw_count_++;
    return kSlvErr;
  }
  if (window == 0)
    global_read(offset, data, mask);
  else
    strat_read(int(window - 1), offset, data, mask);
  return kOkay;
}

uint32_t Model::read_open(uint32_t addr, uint8_t user) const {
  uint32_t window = addr >> 16;
  uint32_t offset = addr & 0xFFFC;
  if (!window_allowed(window, user)) return 0;
  if (window == 0)
    return offset >= 0x0800 && offset < 0x0800 + 64u * kFeeds && offset % 64 == 0x28 ? feed_[(offset - 0x800) / 64].trunc_open
                                                                                    : 0;
  return offset == 0x0208 ? strat_[window - 1].extra_open : 0;
}

// ----------------------------------------------------------------------------
// Global window
// ----------------------------------------------------------------------------
bool Model::global_read(uint32_t offset, uint32_t& data, uint32_t& mask) {
  data = 0;
  mask = 0xFFFFFFFF;
  Window& w = window_[0];
  if (offset == 0x0000) {
    data = kIdValue;
  } else if (offset == 0x0004) {
    data = uint32_t(kFeeds) | uint32_t(kOrderPorts) << 4 | uint32_t(kStrats) << 8 | uint32_t(kSessions) << 13 |
           uint32_t(UT_SPREAD) << 18;
  } else if (offset == 0x0008) {
    for (int p = 0; p < kPorts; p++) data |= uint32_t(port_reset_[p]) << p;
  } else if (offset == 0x000C) {
    data = fw_count_;
  } else if (offset >= 0x0100 && offset < 0x0128) {
    data = w.data.word[(offset - 0x100) / 4];
    if (w.data_unknown) mask = 0;
  } else if (offset == 0x0140) {
    data = w.index;
  } else if (offset == 0x0148) {
    data = w.status;
  } else if (offset >= 0x0400 && offset < 0x0400 + 32u * kPorts) {
    const Port& port = port_[(offset - 0x400) / 32];
    switch (offset % 32) {
      case 0x00: data = port.max_len; break;
      case 0x04: data = port.group; break;
      case 0x08: data = port.udp; break;
      case 0x0C: data = port.rx_frames; break;
      case 0x10: data = port.rx_bad; break;
      case 0x14: data = port.tx_frames; break;
      case 0x18: data = 0; mask = 0; break;  // the testbench counts host drops itself
      case 0x1C: data = port.tx_refused; break;
    }
  } else if (offset >= 0x0800 && offset < 0x0800 + 64u * kFeeds) {
    const Feed& feed = feed_[(offset - 0x800) / 64];
    switch (offset % 64) {
      case 0x00: data = uint32_t(feed.stale) | feed.generation << 8 | uint32_t(feed.dead[0]) << 16 |
                        uint32_t(feed.dead[1]) << 17; break;
      case 0x08: data = feed.h_commit; mask = 0; break;  // moves with traffic
      case 0x20: data = feed.gap_count; break;
      case 0x30: data = feed.gap_first; break;
      case 0x34: data = feed.gap_last; break;
      case 0x0C: data = feed.hole_timeout; break;
      case 0x10: data = feed.age_limit; break;
      case 0x14: data = feed.oor; break;
      case 0x18: data = feed.msgs; break;
      case 0x1C: data = feed.dups; break;
      case 0x28: data = feed.trunc; break;
    }
  } else if (offset >= 0x1000 && offset < 0x1000 + 64u * kStrats) {
    const Strat& s = strat_[(offset - 0x1000) / 64];
    switch (offset % 64) {
      case 0x00: data = s.session; break;
      case 0x04: data = s.weight; break;
      case 0x08: data = s.row_base; break;
      case 0x0C: data = s.row_count; break;
      case 0x10: data = s.max_qty; break;
      case 0x14: data = s.notional_lo; break;
      case 0x18: data = s.notional_hi; break;
      case 0x1C: data = s.band; break;
      case 0x20: data = s.max_exposure; break;
      case 0x24: data = s.max_position; break;
      case 0x28: data = s.bucket_rate; break;
      case 0x2C: data = s.bucket_depth; break;
      case 0x30: data = s.kill; break;
      case 0x34: data = s.ttl; break;
      case 0x38: data = s.share_rate; break;
      case 0x3C: data = s.share_depth; break;
    }
    if (offset % 64 == 0x30 && killed_at(int((offset - 0x1000) / 64), now_)) data |= 1;
  } else if (offset >= 0x2000 && offset < 0x2000 + 32u * kSessions) {
    int k = int((offset - 0x2000) / 32);
    const RingConfig& ring = session_ring_[k];
    switch (offset % 32) {
      case 0x00: data = session_[k].rate; break;
      case 0x04: data = session_[k].depth; break;
      case 0x08: data = ring.lo & ~0x3Fu; break;
      case 0x0C: data = ring.hi; break;
      case 0x10: data = ring.size; break;
      case 0x14: mask = 0; break;  // the ring checks follow the head
      case 0x18: data = ring.tail; break;
      case 0x1C: data = ring.status; mask = 0x3; break;
    }
  } else if (offset == 0x3008) {
    data = time_incr_;
  } else if (offset >= 0x3000 && offset < 0x3018) {
    mask = 0;  // time and adjustment values are not predicted
  }
  return true;
}

bool Model::global_write(uint32_t offset, uint32_t data, uint64_t cycle) {
  Window& w = window_[0];
  if (offset == 0x0008) {
    for (int p = 0; p < kPorts; p++) port_reset_[p] = (data >> p) & 1;
  } else if (offset >= 0x0100 && offset < 0x0128) {
    w.data.word[(offset - 0x100) / 4] = data;
    w.data_unknown = false;
  } else if (offset == 0x0140) {
    w.index = data & 0xFFFF;
  } else if (offset == 0x0144) {
    return command(0, data);
  } else if (offset >= 0x0400 && offset < 0x0400 + 32u * kPorts) {
    Port& port = port_[(offset - 0x400) / 32];
    switch (offset % 32) {
      case 0x00: port.max_len = data & 0xFFFF; break;
      case 0x04: port.group = data; break;
      case 0x08: port.udp = data & 0x1FFFF; break;
    }
  } else if (offset >= 0x0800 && offset < 0x0800 + 64u * kFeeds) {
    // arbiter registers act in cycle order with the traffic
    int f = int((offset - 0x800) / 64);
    Event event;
    event.kind = Event::kHost;
    event.feed = f;
    event.offset = offset % 64;
    event.data = data;
    if (event.offset == 0x04) event.clear = feed_[f].clear_writes++;
    if (event.offset == 0x04 || event.offset == 0x08 || event.offset == 0x0C) schedule(cycle, event);
    if (event.offset == 0x10) feed_[f].age_limit = data & 0xFFFF;
  } else if (offset >= 0x1000 && offset < 0x1000 + 64u * kStrats) {
    Strat& s = strat_[(offset - 0x1000) / 64];

    // bring the bucket up to date under the old rate first
    uint64_t depth = uint64_t(s.bucket_depth) * kBucketUnit;
    if (cycle > s.bucket_cycle)
      s.bucket_level = std::min(depth, s.bucket_level + uint64_t(s.bucket_rate) * (cycle - s.bucket_cycle));
    s.bucket_cycle = cycle;

    switch (offset % 64) {
      case 0x00: s.session = data & 0xF; break;
      case 0x04:
        s.weight = data & 0x7;
        s.weight_waiting.push_back(s.weight);
        break;
      case 0x08: s.row_base = data & 0x1FF; break;
      case 0x0C: s.row_count = data & 0x3FF; break;
      case 0x10: s.max_qty = data; break;
      case 0x14: s.notional_lo = data; break;
      case 0x18: s.notional_hi = data; break;
      case 0x1C: s.band = data; break;
      case 0x20: s.max_exposure = data; break;
      case 0x24: s.max_position = data; break;
      case 0x28: s.bucket_rate = data; break;
      case 0x2C: s.bucket_depth = data & 0xFFFF; break;
      case 0x30:
        if ((data & 1) && !(s.kill & 1)) s.kill_set = cycle;
        if (!(data & 1)) s.late_kill = s.kill_set = kNever;
        s.kill = data & 3;
        break;
      case 0x34: s.ttl = data & 0xFFFF; break;
      case 0x38: s.share_rate = data; break;
      case 0x3C: s.share_depth = data & 0xFFFF; break;
    }
  } else if (offset >= 0x2000 && offset < 0x2000 + 32u * kSessions) {
    int k = int((offset - 0x2000) / 32);
    RingConfig& ring = session_ring_[k];
    switch (offset % 32) {
      case 0x00: session_[k].rate = data; break;
      case 0x04: session_[k].depth = data & 0xFFFF; break;
      case 0x08: ring.lo = data & ~0x3Fu; break;
      case 0x0C: ring.hi = data; break;
      case 0x10: ring.size = data & 0x1F; break;
      case 0x18: ring.tail = data & 0xFFFF; break;
      case 0x1C: ring.status = (data & 1) | (ring.status & 2 & ~data); break;
    }
  } else if (offset == 0x3008) {
    time_incr_ = data;
  }
  return true;
}

// ----------------------------------------------------------------------------
// Strategy window
// ----------------------------------------------------------------------------
bool Model::strat_read(int s, uint32_t offset, uint32_t& data, uint32_t& mask) {
  data = 0;
  mask = 0xFFFFFFFF;
  Window& w = window_[1 + s];
  const Strat& st = strat_[s];
  if (offset == 0x0000) {
    // the pending bit clears at a packet start that the model does not time
    data = uint32_t(st.requested) | uint32_t(killed_at(s, now_)) << 2;
    mask = ~0x2u;
  } else if (offset >= 0x0100 && offset < 0x0128) {
    data = w.data.word[(offset - 0x100) / 4];
    if (w.data_unknown) mask = 0;
  } else if (offset == 0x0140) {
    data = w.index;
  } else if (offset == 0x0148) {
    data = w.status;
  } else if (offset == 0x0200) {
    data = st.orders;
  } else if (offset == 0x0204) {
    data = st.rejects;
  } else if (offset == 0x0208) {
    data = st.extra;
  } else if (offset == 0x020C) {
    data = st.leg_miss;
  } else if (offset == 0x0210) {
    data = st.aborted;
  } else if (offset == 0x0214) {
    data = st.late_fail;
  } else if (offset >= 0x0244 && offset <= 0x0268) {
    data = st.reason_count[(offset - 0x0240) / 4];
  } else if (offset == 0x0218) {
    data = strat_ring_[s].drops;
  } else if (offset >= 0x0020 && offset <= 0x0034) {
    const RingConfig& ring = strat_ring_[s];
    switch (offset) {
      case 0x20: data = ring.lo & ~0x3Fu; break;
      case 0x24: data = ring.hi; break;
      case 0x28: data = ring.size; break;
      case 0x2C: mask = 0; break;  // the ring checks follow the head
      case 0x30: data = ring.tail; break;
      case 0x34: data = ring.status; mask = 0x3; break;
    }
  }
  return true;
}

bool Model::strat_write(int s, uint32_t offset, uint32_t data, uint64_t cycle) {
  Window& w = window_[1 + s];
  Strat& st = strat_[s];
  if (offset == 0x0004) {
    if (data & 1) {
      st.requested ^= 1;
      st.switches.push_back({cycle, st.requested});
    }
  } else if (offset >= 0x0100 && offset < 0x0128) {
    w.data.word[(offset - 0x100) / 4] = data;
    w.data_unknown = false;
  } else if (offset == 0x0140) {
    w.index = data & 0xFFFF;
  } else if (offset == 0x0144) {
    return command(1 + s, data);
  } else if (offset >= 0x0020 && offset <= 0x0034) {
    RingConfig& ring = strat_ring_[s];
    switch (offset) {
      case 0x20: ring.lo = data & ~0x3Fu; break;
      case 0x24: ring.hi = data; break;
      case 0x28: ring.size = data & 0x1F; break;
      case 0x30: ring.tail = data & 0xFFFF; break;
      case 0x34: ring.status = (data & 1) | (ring.status & 2 & ~data); break;
    }
  }
  return true;
}

// ----------------------------------------------------------------------------
// Table commands
// ----------------------------------------------------------------------------
bool Model::command(int window, uint32_t cmd) {
  Window& w = window_[window];
  int table = int(cmd & 0xF);
  int unit = int((cmd >> 4) & 0x1F);
  bool write = (cmd >> 12) & 1;
  int strat = window - 1;
  bool ok = false;

  if (unit >= kUnitDec && unit < kUnitDec + kFeeds) {
    ok = strat < 0 && table_dec(unit - kUnitDec, table, write, w);
  } else if (unit >= kUnitBook && unit < kUnitBook + kFeeds) {
    ok = strat < 0 && table == 0 && table_book(unit - kUnitBook, write, w);
  } else if (unit >= kUnitTrg && unit < kUnitTrg + kFeeds) {
    ok = table_trg(strat, unit - kUnitTrg, table, write, w);
  } else if (unit == kUnitRisk) {
    ok = table == 0 && table_risk(strat, write, w);
  } else if (unit == kUnitTime) {
    // The bins follow the block's own reaction count, so a read leaves the
    // staging data unknown to the model.
    uint32_t bins = strat < 0 ? 32u * kStrats : 32u;
    ok = table == 0 && w.index < bins;
    if (ok && !write) w.data_unknown = true;
  } else if (unit >= kUnitTxb + kFeedPorts && unit < kUnitTxb + kPorts) {
    ok = strat < 0 && table_txb(unit - kUnitTxb - kFeedPorts, table, write, w);
  }
  if (ok && !write && unit != kUnitTime) w.data_unknown = false;
  w.status = ok ? 0x4 : 0x6;
  return true;
}

bool Model::table_dec(int f, int table, bool write, Window& w) {
  Feed& feed = feed_[f];
  if (table == 0) {
    if (w.index != 0) return false;
    Layout& l = feed.layout;
    if (write) {
      l.known = true;
      l.hdr_len = int(w.data.get(0, 8));
      l.seq_off = int(w.data.get(8, 8));
      l.seq_w = int(w.data.get(16, 3)) + 1;
      l.seq_big = w.data.get(19, 1);
      l.cnt_off = int(w.data.get(20, 8));
      l.cnt_w = int(w.data.get(28, 3)) + 1;
      l.cnt_big = w.data.get(31, 1);
      l.len_off = int(w.data.get(32, 8));
      l.len_w = int(w.data.get(40, 3)) + 1;
      l.len_big = w.data.get(43, 1);
      l.type_off = int(w.data.get(44, 8));
    } else {
      if (!l.known) return true;
      Wide out;
      out.set(0, 8, l.hdr_len);
      out.set(8, 8, l.seq_off);
      out.set(16, 3, l.seq_w - 1);
      out.set(19, 1, l.seq_big);
      out.set(20, 8, l.cnt_off);
      out.set(28, 3, l.cnt_w - 1);
      out.set(31, 1, l.cnt_big);
      out.set(32, 8, l.len_off);
      out.set(40, 3, l.len_w - 1);
      out.set(43, 1, l.len_big);
      out.set(44, 8, l.type_off);
      w.data = out;
    }
    return true;
  }
  if (table == 1) {
    if (w.index >= 32) return false;
    Type& t = feed.type[w.index];
    if (write) {
      t.known = true;
      t.code = int(w.data.get(0, 8));
      t.enable = w.data.get(8, 1);
      for (int k = 0; k < 12; k++) {
        Field& fd = t.field[k];
        int base = 16 + 16 * k;
        fd.offset = int(w.data.get(base, 7));
        fd.width = int(w.data.get(base + 7, 3)) + 1;
        fd.big = w.data.get(base + 10, 1);
        fd.is_signed = w.data.get(base + 11, 1);
        fd.role = int(w.data.get(base + 12, 3));
        fd.enable = w.data.get(base + 15, 1);
      }
    } else {
      Wide out;
      out.set(0, 8, t.code);
      out.set(8, 1, t.enable);
      for (int k = 0; k < 12; k++) {
        const Field& fd = t.field[k];
        int base = 16 + 16 * k;
        out.set(base, 7, fd.offset);
        out.set(base + 7, 3, fd.width - 1);
        out.set(base + 10, 1, fd.big);
        out.set(base + 11, 1, fd.is_signed);
        out.set(base + 12, 3, fd.role);
        out.set(base + 15, 1, fd.enable);
      }
      w.data = out;
    }
    return true;
  }
  return false;
}

bool Model::table_book(int f, bool write, Window& w) {
  if (w.index >= uint32_t(kInstrs)) return false;
  BookEntry& entry = feed_[f].book[int(w.index)];
  if (write) {
    bool force = w.data.get(224, 1);
    uint32_t seq = uint32_t(w.data.get(192, 32));
    if (!force) {
      if (!entry.known) errors.push_back("host book write without FORCE over an unknown entry");
      if (int32_t(entry.v[6] - seq) > 0) return false;
    }
    for (int i = 0; i < 7; i++) entry.v[i] = uint32_t(w.data.get(32 * i, 32));
    entry.known = true;
    entry.writer.reset();
    std::deque<LegWrite>& history = feed_[f].leg[int(w.index)];
    history.push_back({host_cycle_, entry.v[0], entry.v[2], 0, PacketRef()});
    if (history.size() > 16) history.pop_front();
  } else {
    Wide out;
    for (int i = 0; i < 7; i++) out.set(32 * i, 32, entry.v[i]);
    if (!entry.known) errors.push_back("host book read of an entry never written");
    w.data = out;
  }
  return true;
}

bool Model::table_trg(int strat, int f, int table, bool write, Window& w) {
  Feed& feed = feed_[f];
  auto own_row = [&](int row) {
    return strat < 0 || (uint32_t(row) >= strat_[strat].row_base &&
                         uint32_t(row) < strat_[strat].row_base + strat_[strat].row_count);
  };

  if (table == 0) {
    if (w.index >= (write ? 0x1000u : 0x2000u)) return false;
    int row = int(w.index & 0x1FF);
    int way = int((w.index >> 9) & 7);
    if (!own_row(row)) return false;
    std::array<Slot, 2>& slot = feed.slot[size_t(way) * kRows + row];
    if (write) {
      Wide data = w.data;
      for (int i = 286; i < 320; i++) data.set(i, 1, 0);
      int owner = strat < 0 ? int(data.get(1, 4)) : strat;
      if (strat >= 0) data.set(1, 4, uint64_t(strat));
      int shadow = 1 - strat_[owner].requested;
      slot[shadow].known = true;
      slot[shadow].data = data;
    } else {
      int bank = int((w.index >> 12) & 1);
      if (!slot[bank].known) errors.push_back("slot read of a copy never written");
      w.data = slot[bank].data;
    }
    return true;
  }

  if (table == 1) {
    if (w.index >= uint32_t(kInstrs)) return false;
    ArmEntry& arm = feed.arm[int(w.index)];
    if (write) {
      bool valid = w.data.get(0, 1);
      int way = int(w.data.get(1, 3));
      int row = int(w.data.get(4, 9));
      if (strat >= 0) {
        if (!arm.way_known[way]) errors.push_back("strategy arm write over an unknown way");
        if (arm.valid[way] && !own_row(arm.row[way])) return false;
        if (!own_row(row)) return false;
      }
      arm.way_known[way] = true;
      arm.valid[way] = valid;
      arm.row[way] = row;
    } else {
      Wide out;
      for (int k = 0; k < kWays; k++) {
        if (!arm.way_known[k]) errors.push_back("arm read of a way never written");
        if (strat >= 0 && !own_row(arm.row[k])) continue;
        out.set(10 * k, 9, uint64_t(arm.row[k]));
        out.set(10 * k + 9, 1, arm.valid[k]);
      }
      if (strat < 0) {
        if (!arm.pair_known) errors.push_back("arm read of a pair never written");
        out.set(80, 14, uint64_t(arm.pair));
        out.set(94, 1, arm.pair_valid);
      }
      w.data = out;
    }
    return true;
  }

  if (table == 2) {
    if (strat >= 0 || w.index >= uint32_t(kInstrs)) return false;
    ArmEntry& arm = feed.arm[int(w.index)];
    if (write) {
      arm.pair_known = true;
      arm.pair = int(w.data.get(0, 14));
      arm.pair_valid = w.data.get(14, 1);
    } else {
      Wide out;
      out.set(0, 14, uint64_t(arm.pair));
      out.set(14, 1, arm.pair_valid);
      w.data = out;
    }
    return true;
  }
  return false;
}

bool Model::table_risk(int strat, bool write, Window& w) {
  int slot_index;
  if (strat < 0) {
    if (w.index >= uint32_t(kRiskSlots)) return false;
    slot_index = int(w.index);
  } else {
    slot_index = strat * kSlotsPerStrat + int(w.index % kSlotsPerStrat);
  }
  RiskSlot& slot = risk_[slot_index];
  int op = write ? int(w.data.get(32, 2)) : 0;
  uint32_t qty = uint32_t(w.data.get(0, 32));
  bool sell = w.data.get(34, 1);

  switch (op) {
    case 0: {
      Wide out;
      out.set(0, 32, slot.exposure);
      out.set(64, 32, uint32_t(slot.position));
      if (!slot.known) errors.push_back("risk slot read before it was set");
      w.data = out;
      break;
    }
    case 1:
      slot.exposure -= std::min(slot.exposure, qty);
      slot.position = int32_t(uint32_t(slot.position) + (sell ? -qty : qty));
      break;
    case 2:
      slot.exposure -= std::min(slot.exposure, qty);
      break;
    case 3:
      if (strat >= 0) return false;
      slot.known = true;
      slot.exposure = qty;
      slot.position = int32_t(w.data.get(64, 32));
      break;
  }
  return true;
}

bool Model::table_txb(int o, int table, bool write, Window& w) {
  OrderPort& port = oport_[o];
  if (table == 0) {
    if (w.index >= uint32_t(kTemplates) * 4) return false;
    int t = int(w.index / 4), chunk = int(w.index % 4);
    if (write) {
      for (int i = 0; i < 32; i++) port.tmpl[t][32 * chunk + i] = uint8_t(w.data.get(8 * i, 8));
      port.tmpl_known[w.index] = 1;
    } else {
      Wide out;
      for (int i = 0; i < 32; i++) out.set(8 * i, 8, port.tmpl[t][32 * chunk + i]);
      w.data = out;
    }
    return true;
  }
  if (table == 1) {
    if (w.index >= uint32_t(kSessions) || int(w.index) / kSessionsPerPort != o) return false;
    Session& session = session_[w.index];
    if (write) {
      uint64_t select = w.data.get(128, 5);
      if (select != 0x1F && !session.known) errors.push_back("partial session write over an unknown session");
      if (select & 1) {
        session.snd_nxt = uint32_t(w.data.get(0, 32));
        session.rewrites++;
      }
      if (select & 2) session.ack = uint32_t(w.data.get(32, 32));
      if (select & 4) session.window = uint32_t(w.data.get(64, 16));
      if (select & 8) session.clord = uint32_t(w.data.get(96, 32));
      if (select & 16) session.ipid = uint32_t(w.data.get(144, 16));
      if (select == 0x1F) session.known = true;
    } else {
      Wide out;
      out.set(0, 32, session.snd_nxt);
      out.set(32, 32, session.ack);
      out.set(64, 16, session.window);
      out.set(96, 32, session.clord);
      out.set(144, 16, session.ipid);
      w.data = out;
    }
    return true;
  }
  return false;
}

// ----------------------------------------------------------------------------
// Checker hooks
// ----------------------------------------------------------------------------
void Model::write_response(uint32_t addr, uint64_t cycle) {
  uint32_t offset = addr & 0xFFFFF;
  if (offset >= 0x1000 && offset < 0x1000 + 64u * kStrats && offset % 64 == 0x04) {
    Strat& s = strat_[(offset - 0x1000) / 64];
    if (!s.weight_waiting.empty()) {
      s.weight_log.push_back({cycle, s.weight_waiting.front()});
      s.weight_waiting.pop_front();
    }
    return;
  }
  if (offset < 0x0800 || offset >= 0x0800 + 64u * kFeeds || offset % 64 != 0x04) return;
  Feed& feed = feed_[(offset - 0x800) / 64];
  feed.clear_response.push_back(cycle);
  auto slot = feed.clear_slots.find(uint32_t(feed.clear_response.size() - 1));
  if (slot != feed.clear_slots.end()) {
    feed.leg_marks[slot->second].first = cycle - 5;
    feed.clear_slots.erase(slot);
  }
}

void Model::release(int risk_slot, uint32_t qty) {
  RiskSlot& slot = risk_[risk_slot];
  slot.exposure -= std::min(slot.exposure, qty);
}

void Model::unfire(int number) {
  const ModelOrder& order = orders[size_t(number)];
  if (order.reason != kPass) return;
  release(order.risk_slot, order.qty);
  Strat& s = strat_[order.strat];
  s.bucket_level = std::min(uint64_t(s.bucket_depth) * kBucketUnit, s.bucket_level + kBucketUnit);
}

void Model::resolve(int number, size_t way) {
  ModelOrder& order = orders[size_t(number)];
  if (order.fired_ways.size() < 2 || way > order.alternatives.size()) return;

  // The way sent fired, ways surely ahead of it did not, and the others
  // fired if firm and may have if free.
  const ModelOrder& sent_way = way == 0 ? order : order.alternatives[way - 1];
  int firm_others = 0, free_others = 0;
  for (const FiredWay& other : order.fired_ways) {
    if (other.way == sent_way.way) continue;
    bool ahead = other.read_cycle + kFireWindow < sent_way.read_cycle ||
                 (other.read_cycle == sent_way.read_cycle && other.way < sent_way.way);
    if (!other.free)
      firm_others++;
    else if (!ahead)
      free_others++;
  }
  Strat& s = strat_[order.strat];
  s.extra = s.extra - uint32_t(order.extra_min) + uint32_t(firm_others);
  s.extra_open = s.extra_open - uint32_t(order.extra_max - order.extra_min) + uint32_t(free_others);
  order.extra_min = firm_others;
  order.extra_max = firm_others + free_others;
  order.fired_ways.clear();
  if (way == 0) {
    order.alternatives.clear();
    return;
  }

  // the exposure moves to the way sent
  ModelOrder sent = order.alternatives[way - 1];
  if (order.reason == kPass) {
    release(order.risk_slot, order.qty);
    risk_[sent.risk_slot].exposure += sent.qty;
  }
  sent.number = order.number;
  sent.reason = order.reason;
  sent.extra_min = order.extra_min;
  sent.extra_max = order.extra_max;
  sent.alternatives.clear();
  sent.fired_ways.clear();
  order = sent;
}

void Model::session_advance(int session, uint32_t payload, bool aborted) {
  if (aborted) return;
  session_[session].snd_nxt += payload;
  session_[session].clord += 1;
  session_[session].ipid = (session_[session].ipid + 1) & 0xFFFF;
}

// ----------------------------------------------------------------------------
// Scheduler
// ----------------------------------------------------------------------------
// A write counts in the decisions after the cycle of its first response.
uint32_t Model::weight_at(int strat, uint64_t cycle) const {
  uint32_t weight = 1;
  for (const auto& entry : strat_[strat].weight_log)
    if (entry.first < cycle) weight = entry.second;
  return std::min(4u, std::max(1u, weight));
}

std::vector<uint64_t> Model::weight_responses(int strat) const {
  std::vector<uint64_t> cycles;
  for (const auto& entry : strat_[strat].weight_log) cycles.push_back(entry.first);
  return cycles;
}

// One decision visits the port's strategies from the pointer on, round after
// round, until a strategy with an order queued holds a frame of credit. Every
// visit adds the quantum of the weight in force for the decision. A strategy
// never granted since reset is idle and holds a full frame.
int Model::sched_decide(int order_port, uint64_t cycle, const std::vector<int>& queued, int forced) {
  bool visited[kStrats] = {};
  bool waiting[kStrats] = {};
  int weight[kStrats] = {};
  bool any = false;
  for (int s = 0; s < kStrats; s++) {
    visited[s] = int(strat_[s].session) / kSessionsPerPort == order_port;
    weight[s] = int(weight_at(s, cycle));
  }
  for (int s : queued) {
    if (s < 0 || s >= kStrats || !visited[s]) continue;
    if (!strat_[s].granted) strat_[s].credit = kFrameCredit;
    waiting[s] = forced < 0 || forced == s;
    any = any || waiting[s];
  }
  if (!any) return -1;

  int& pointer = sched_pointer_[order_port];
  for (int step = 0;; step++) {
    int s = (pointer + step) % kStrats;
    if (!visited[s]) continue;
    Strat& st = strat_[s];
    st.credit += kQuantum * weight[s];
    if (waiting[s] && st.credit >= kFrameCredit) {
      st.credit -= kFrameCredit;
      st.granted = true;
      pointer = (s + 1) % kStrats;
      return s;
    }
    st.credit = std::min(st.credit, kFrameCredit);
  }
}

bool Model::killed_at(int strat, uint64_t cycle) const {
  return strat_[strat].kill_set <= cycle || strat_[strat].late_kill <= cycle;
}

std::vector<int> Model::late_fail(int number, uint64_t cycle) {
  std::vector<int> killed;
  const ModelOrder& failed = orders[size_t(number)];
  Strat& s = strat_[failed.strat];
  s.late_fail++;
  if (!(s.kill & 2) || s.late_kill <= cycle) return killed;
  s.late_kill = cycle;

  // orders the kill rejects, decided after the verdict under the old state
  for (ModelOrder& order : orders) {
    if (order.strat != failed.strat || order.risk_cycle <= cycle) continue;
    if (order.reason == kPass) {
      release(order.risk_slot, order.qty);
      s.bucket_level = std::min(uint64_t(s.bucket_depth) * 65536, s.bucket_level + 65536);
    } else {
      s.rejects--;
      s.reason_count[order.reason]--;
    }
    order.reason = kRejKill;
    s.rejects++;
    s.reason_count[kRejKill]++;
    killed.push_back(order.number);
  }
  return killed;
}

namespace {

constexpr uint32_t kDeadBehind = 4096;
constexpr size_t kBufferBytes = size_t(UT_EBUF_BYTES);

// a is at or past b in sequence space
bool seq_ge(uint32_t a, uint32_t b) { return int32_t(a - b) >= 0; }

}  // namespace

// ----------------------------------------------------------------------------
// Receive and parse
// ----------------------------------------------------------------------------
void Model::rx_frame(const ModelFrame& frame) {
  if (port_reset_[frame.port]) return;
  parse(frame);
}

void Model::parse(const ModelFrame& frame) {
  Port& port = port_[frame.port];
  const std::vector<uint8_t>& b = frame.bytes;
  size_t wire_len = b.size() + 4;
  bool bad = frame.bad || wire_len < 64 || wire_len > port.max_len;
  port.rx_frames++;

  // Ethernet and IPv4
  size_t l3 = 14;
  bool ok = b.size() >= 14;
  if (ok && get_bytes(b, 12, 2, true) == 0x8100) l3 = 18;
  ok = ok && b.size() >= l3 + 28 && get_bytes(b, l3 - 2, 2, true) == 0x0800;
  ok = ok && b[l3] == 0x45 && (get_bytes(b, l3 + 6, 2, true) & 0x3FFF) == 0;
  ok = ok && csum_add(0, b, l3, l3 + 20) == 0xFFFF;
  if (!ok) {
    if (bad) port.rx_bad++;
    return;
  }

  size_t total_len = get_bytes(b, l3 + 2, 2, true);
  size_t udp_len = get_bytes(b, l3 + 24, 2, true);
  bool is_udp = b[l3 + 9] == 17;
  if (total_len < 20 || l3 + total_len > b.size()) bad = true;
  if (is_udp && (udp_len < 8 || udp_len + 20 > total_len)) bad = true;

  // UDP checksum over the pseudo header when non-zero
  if (is_udp && !bad && get_bytes(b, l3 + 26, 2, true) != 0) {
    uint32_t sum = 17 + uint32_t(udp_len);
    sum += csum_add(0, b, l3 + 12, l3 + 20);
    if (csum_add(sum, b, l3 + 20, l3 + 20 + udp_len) != 0xFFFF) bad = true;
  }
  if (bad) port.rx_bad++;

  // feed match on header fields
  bool feed_port = frame.port < kFeedPorts;
  bool match = feed_port && is_udp && ((port.udp >> 16) & 1) && get_bytes(b, l3 + 16, 4, true) == port.group &&
               get_bytes(b, l3 + 22, 2, true) == (port.udp & 0xFFFF);
  if (!match || udp_len < 8 || l3 + 20 + udp_len > b.size()) return;

  int f = frame.port / 2;
  Feed& feed = feed_[f];
  if (!feed.layout.known) {
    errors.push_back("feed frame before the FRAME table was written");
    return;
  }
  const Layout& l = feed.layout;
  PacketRef packet = std::make_shared<Packet>();
  packet->line = frame.port % 2;
  packet->frame = frame;
  packet->frame.bad = bad;
  packet->payload_off = l3 + 28;
  packet->payload_len = udp_len - 8;
  // A packet that ends after its sequence and count fields is decided like
  // any other, also when it ends inside the rest of its header.
  size_t need = size_t(std::max(l.seq_off + l.seq_w, l.cnt_off + l.cnt_w));
  if (packet->payload_len < need) return;
  packet->seq = uint32_t(get_bytes(b, packet->payload_off + l.seq_off, l.seq_w, l.seq_big));
  packet->count = uint32_t(get_bytes(b, packet->payload_off + l.cnt_off, l.cnt_w, l.cnt_big));
  packet->arrival = frame.cycle_of(packet->payload_off + l.cnt_off + l.cnt_w - 1);
  packet->verdict_at = frame.end_cycle() + kVerdictDelay;
  stats.packets++;

  Event event;
  event.feed = f;
  event.packet = packet;
  event.kind = Event::kCount;
  schedule(packet->arrival, event);
  event.kind = Event::kVerdict;
  schedule(packet->verdict_at, event);
}

// ----------------------------------------------------------------------------
// Event queue
// ----------------------------------------------------------------------------
// Every feed event is kept in cycle order across feeds: count fields,
// verdicts, messages reaching the book and triggers, and host writes of the
// arbiter registers. Events before the horizon are final, because no frame
// that the model has not seen can start before it.
void Model::schedule(uint64_t cycle, const Event& event) {
  events_.insert({{std::max(cycle, now_), int(event.kind)}, event});
  if (event.kind == Event::kMessage || event.kind == Event::kSelect) unhandled_.insert(event.received);
}

void Model::advance(uint64_t horizon) {
  for (;;) {
    uint64_t timer_at = kNever;
    int timer_feed = -1;
    for (int f = 0; f < kFeeds; f++) {
      uint64_t at = timer_expiry(f);
      if (at < timer_at) {
        timer_at = at;
        timer_feed = f;
      }
    }
    uint64_t event_at = events_.empty() ? kNever : events_.begin()->first.first;
    if (timer_feed >= 0 && timer_at <= event_at && timer_at < horizon) {
      now_ = std::max(now_, timer_at);
      if (!check_gap(timer_feed, now_, true)) {
        feed_[timer_feed].timer_on = false;
        continue;
      }
      settle(timer_feed, now_);
      while (check_gap(timer_feed, now_, false)) settle(timer_feed, now_);
      continue;
    }
    if (events_.empty() || event_at >= horizon) {
      done_ = unhandled_.empty() ? horizon : std::min(horizon, *unhandled_.begin());
      break;
    }

    // a message of a stale feed, or of the feed it reads legs from, waits
    // until every CLEAR that may reach it is known
    const Event& next = events_.begin()->second;
    bool stale = feed_[next.feed].stale || (kFeeds > 1 && feed_[kFeeds - 1 - next.feed].stale);
    if (next.kind == Event::kMessage && stale && event_at + kHeldReadSlack + kClearWindow + 1 >= horizon) {
      done_ = std::min(event_at, *unhandled_.begin());
      break;
    }
    Event event = events_.begin()->second;
    events_.erase(events_.begin());
    now_ = std::max(now_, event_at);
    handle(now_, event);
  }
}

void Model::handle(uint64_t cycle, const Event& event) {
  int f = event.feed;
  switch (event.kind) {
    case Event::kCount:
    case Event::kVerdict:
      // Every verdict and both lines' count fields of one cycle are in before
      // a packet is decided, so that both lines present in that cycle.
      if (event.kind == Event::kCount)
        count_arrived(f, event.packet, cycle);
      else
        verdict_arrived(f, event.packet, cycle);
      for (auto it = events_.begin(); it != events_.end() && it->first.first == cycle; ++it)
        if ((it->second.kind == Event::kCount || it->second.kind == Event::kVerdict) && it->second.feed == f) return;
      break;
    case Event::kMessage:
      unhandled_.erase(unhandled_.find(event.received));
      message(f, event.packet, event.start, event.length, event.type_index, event.seq, event.strobe);
      return;
    case Event::kLeg:
      leg_write(f, event.packet, event.start, event.length, event.type_index, event.strobe);
      return;
    case Event::kHost: host_event(f, event.offset, event.data, event.clear, cycle); break;
    case Event::kSettle: break;
    case Event::kSelect: {
      unhandled_.erase(unhandled_.find(event.received));
      std::vector<std::vector<ModelOrder>>& fired = *event.fired;

      // a way on a stale feed whose CLEAR found a newer cause asks the next
      // CLEAR, and fires nothing when none is left in its window
      uint64_t again = kNever;
      for (std::vector<ModelOrder>& list : fired)
        for (ModelOrder& order : list) {
          if (!order.clear_wait) continue;
          uint64_t queued = kNever;
          stale_state(f, order.decide_cycle, order.read_latest, &queued);
          if (queued != kNever) again = std::min(again, queued);
        }
      if (again != kNever) {
        Event wait = event;
        schedule(std::max(again, cycle), wait);
        return;
      }
      for (std::vector<ModelOrder>& list : fired) {
        size_t kept = 0;
        for (ModelOrder& order : list) {
          if (order.clear_wait) {
            order.clear_wait = false;
            int state = stale_state(f, order.decide_cycle, order.read_latest);
            bool known_bad = order.bad && order.verdict_cycle + 1 <= order.read_latest + kSelectLatest;
            if (state == kStaleFirm && !known_bad) {
              stats.stale_fires++;
              stats.clear_missed++;
              continue;
            }
            order.optional = state != kStaleClear;
          }
          if (order.leg) {
            int state = leg_stale(kFeeds - 1 - f, order.leg_read);
            if (state == kStaleFirm) continue;
            if (state == kStaleFree) order.optional = true;
            order.leg_reject = order.leg_bad && order.leg_read + 2 >= order.leg_end;
          }
          list[kept++] = order;
        }
        list.resize(kept);
      }
      select(fired, event.at);
      return;
    }
  }
  settle(f, cycle);
  while (check_gap(f, cycle, false)) settle(f, cycle);

  // the hole timer runs while a good packet past H waits at a buffer head
  Feed& feed = feed_[f];
  bool hole = false;
  for (int line = 0; line < 2; line++) {
    if (feed.buffer[line].empty()) continue;
    const Packet& head = *feed.buffer[line].front();
    if (head.count != 0 && !seq_ge(feed.h, head.seq + 1) && head.verdict == 1) hole = true;
  }
  if (!hole) feed.timer_on = false;
  if (hole && !feed.timer_on && !feed.pending) {
    feed.timer_on = true;
    feed.timer_start = cycle;
  }
}

uint64_t Model::timer_expiry(int f) const {
  const Feed& feed = feed_[f];
  if (!feed.timer_on || feed.hole_timeout == 0 || feed.pending) return kNever;
  return std::max(feed.timer_start + feed.hole_timeout, feed.decide_from);
}

// Stale state of a feed for a leg read of the other feed, by the read's
// instrument cycle. Of the changes that the read sees, the one made last at
// the arbiter decides.
int Model::leg_stale(int f, uint64_t read) const {
  const Feed& feed = feed_[f];
  for (const auto& range : feed.leg_free)
    if (read >= range.first && read <= range.second) return kStaleFree;
  for (auto mark = feed.leg_marks.rbegin(); mark != feed.leg_marks.rend(); ++mark)
    if (mark->first <= read) return mark->second ? kStaleFirm : kStaleClear;
  return kStaleClear;
}

// Stale state of a feed for a deciding byte that can be read in any cycle
// from first to last. The way must fire when every such read comes at or
// after a clearing CLEAR, fires nothing when every read falls in a stale span
// more than kClearWindow cycles before its CLEAR, and is free otherwise,
// also when a stale cause starts within the range. A CLEAR still queued may
// find a newer cause, so a free outcome that rests on one returns its cycle
// in queued, and the caller asks again once it has been handled.
int Model::stale_state(int f, uint64_t first, uint64_t last, uint64_t* queued) const {
  const Feed& feed = feed_[f];
  if (queued) *queued = kNever;
  for (auto span = feed.stale_spans.rbegin(); span != feed.stale_spans.rend(); ++span) {
    if (span->first > last) continue;
    if (span->second <= first) return kStaleClear;
    if (span->first > first) return kStaleFree;
    uint64_t clear = span->second;

    // a CLEAR still queued, also one accepted in the current cycle
    bool pending_clear = false;
    if (clear == kNever)
      for (const auto& pending : events_) {
        if (pending.first.first > last + kClearWindow) break;
        const Event& host = pending.second;
        if (host.kind == Event::kHost && host.feed == f && host.offset == 0x04 && ((host.data >> 8) & 1)) {
          clear = pending.first.first;
          pending_clear = true;
          break;
        }
      }

    if (clear <= first && !pending_clear) return kStaleClear;
    if (clear == kNever || clear > last + kClearWindow) return kStaleFirm;
    if (queued && pending_clear) *queued = clear;
    return kStaleFree;
  }
  return kStaleClear;
}

// ----------------------------------------------------------------------------
// A/B arbitration
// ----------------------------------------------------------------------------
void Model::count_arrived(int f, const PacketRef& packet, uint64_t cycle) {
  Feed& feed = feed_[f];
  int line = packet->line;
  if (feed.dead[line]) {
    refused_.insert(packet->frame.id);
    drop_packet(f, packet);
    return;
  }

  // a packet holding H with nothing ahead of it bypasses the buffer
  bool holds = packet->count != 0 && seq_ge(feed.h, packet->seq) && !seq_ge(feed.h, packet->seq + packet->count);
  bool bypass = holds && !feed.pending && feed.buffer[line].empty();
  if (!bypass && feed.buffer_bytes[line] + packet->payload_len > kBufferBytes) {
    feed.full[line] = true;
    refused_.insert(packet->frame.id);
    drop_packet(f, packet);
    return;
  }
  feed.buffer[line].push_back(packet);
  feed.buffer_bytes[line] += packet->payload_len;
}

void Model::drop_packet(int f, const PacketRef& packet) {
  Feed& feed = feed_[f];
  if (packet->verdict < 0) {
    feed.dropped.push_back(packet);
    return;
  }
  int line = packet->line;
  if (packet->verdict == 1 && !feed.dead[line] && seq_ge(packet->seq + packet->count, feed.position[line]))
    feed.position[line] = packet->seq + packet->count;
}

void Model::verdict_arrived(int f, const PacketRef& packet, uint64_t cycle) {
  Feed& feed = feed_[f];
  int line = packet->line;
  packet->verdict = packet->frame.bad ? 0 : 1;

  if (packet == feed.pending) {
    feed.pending.reset();
    if (packet->verdict == 1) {
      feed.h_commit = feed.h;
      if (seq_ge(feed.h, feed.position[line])) feed.position[line] = feed.h;
      feed.timer_start = cycle;
      dead_check(f, cycle);
    } else {
      report(f, kGapBad, feed.pending_old_h, packet->seq + packet->count, cycle);
      feed.h = feed.pending_old_h;
      uint64_t terminate = packet->frame.cycle_of(packet->frame.bytes.size() + 4);
      new_cause(f, cycle, terminate - 1);
      stats.bad_ranges++;

      // The rollback takes this cycle, so a waiting packet is decided in the
      // next one, after the verdicts of that cycle.
      feed.decide_from = cycle + 1;
      Event wake;
      wake.kind = Event::kSettle;
      wake.feed = f;
      schedule(cycle + 1, wake);
    }
    return;
  }

  std::deque<PacketRef>& buffer = feed.buffer[line];
  auto held = std::find(buffer.begin(), buffer.end(), packet);
  if (held != buffer.end()) {
    if (packet->verdict == 0) {
      feed.buffer_bytes[line] -= packet->payload_len;
      feed.full[line] = false;
      buffer.erase(held);
    }
    return;
  }

  auto gone = std::find(feed.dropped.begin(), feed.dropped.end(), packet);
  if (gone != feed.dropped.end()) {
    feed.dropped.erase(gone);
    drop_packet(f, packet);
  }
}

void Model::settle(int f, uint64_t cycle) {
  Feed& feed = feed_[f];

  // causes of the wait, for the reaction exclusions
  for (int line = 0; line < 2; line++) {
    if (feed.buffer[line].empty()) continue;
    const Packet& head = *feed.buffer[line].front();
    int cause = feed.pending ? kHeldPending : head.count != 0 && !seq_ge(feed.h, head.seq) ? kHeldHole : 0;
    if (cause)
      for (const PacketRef& packet : feed.buffer[line]) packet->held_for |= cause;
  }

  // one packet a cycle, one that holds H ahead of a duplicate and line A
  // between equals
  if (feed.pending || cycle < feed.decide_from) return;
  int pick = -1;
  bool pick_holds = false;
  for (int line = 0; line < 2; line++) {
    if (feed.buffer[line].empty()) continue;
    const Packet& head = *feed.buffer[line].front();
    if (head.count != 0 && !seq_ge(feed.h, head.seq)) continue;
    bool holds = head.count != 0 && !seq_ge(feed.h, head.seq + head.count);
    if (pick < 0 || (holds && !pick_holds)) {
      pick = line;
      pick_holds = holds;
    }
  }
  if (pick < 0) return;
  serve(f, pick, cycle);

  feed.decide_from = cycle + 1;
  if (!feed.pending) {
    Event wake;
    wake.kind = Event::kSettle;
    wake.feed = f;
    schedule(cycle + 1, wake);
  }
}

void Model::serve(int f, int line, uint64_t cycle) {
  Feed& feed = feed_[f];
  PacketRef packet = feed.buffer[line].front();
  feed.buffer[line].pop_front();
  feed.buffer_bytes[line] -= packet->payload_len;
  feed.full[line] = false;

  if (packet->count == 0 || seq_ge(feed.h, packet->seq + packet->count)) {
    feed.dups++;
    drop_packet(f, packet);
    return;
  }

  // a packet that waited, or that finds the decoder still reading a buffer,
  // is read from its elastic buffer
  uint32_t first = feed.h - packet->seq;
  packet->held = cycle > packet->arrival || packet->frame.cycle_of(packet->payload_off) < feed.decoder_free;
  if (packet->frame.cycle_of(packet->payload_off) < feed.decoder_free) packet->held_for |= kHeldDecoder;
  decode(f, packet, first, cycle);
  if (packet->verdict == 1) {
    feed.h = feed.h_commit = packet->seq + packet->count;
    if (seq_ge(feed.h, feed.position[line])) feed.position[line] = feed.h;
    feed.timer_start = cycle;
    dead_check(f, cycle);
  } else {
    feed.pending = packet;
    feed.pending_old_h = feed.h;
    feed.h = packet->seq + packet->count;
  }
}

// A hole becomes a gap only on a held packet with a good verdict, and never
// while a decoded packet waits for its verdict.
bool Model::check_gap(int f, uint64_t cycle, bool timeout) {
  Feed& feed = feed_[f];
  bool blocked = feed.pending || cycle < feed.decide_from;
  auto waits = [&](int line) {
    if (feed.buffer[line].empty()) return false;
    const Packet& head = *feed.buffer[line].front();
    return head.count != 0 && !seq_ge(feed.h, head.seq + 1) && head.verdict == 1;
  };
  int cause = 0;
  for (int line = 0; line < 2 && !cause; line++) {
    if (!waits(line)) continue;
    if (waits(1 - line))
      cause = kGapPassed;
    else if (feed.dead[1 - line])
      cause = kGapDead;
    else if (timeout && feed.timer_on && feed.hole_timeout != 0 && cycle >= feed.timer_start + feed.hole_timeout)
      cause = kGapTimeout;
    else if (feed.full[line])
      cause = kGapFull;
  }
  if (!cause) {
    feed.gap_since = kNever;
    return false;
  }
  if (blocked) {
    feed.gap_since = std::min(feed.gap_since, cycle);
    return false;
  }

  // Leg reads made after the gap see the feed stale. The gap's cycle is
  // free from the first cycle its cause held to the end of its waits, which
  // the model widens by the spread of verdict arrival and by the records of
  // the previous cause.
  uint64_t first = std::min(feed.gap_since, cycle);
  first = first > kVerdictDelay ? first - (kVerdictDelay - 1) : 0;
  uint64_t last = cycle + (kVerdictLatest - kVerdictDelay);
  if (feed.last_cause != kNever) last = std::max(last, feed.last_cause + kCauseRecordCycles);
  feed.gap_since = kNever;
  if (last + 1 > kLegReadDelay && first + kLegReadDelay < last + 1)
    feed.leg_free.push_back({first + 1 > kLegReadDelay ? first + 1 - kLegReadDelay : 0, last - kLegReadDelay});

  uint32_t lowest = 0;
  bool have = false;
  for (int line = 0; line < 2; line++) {
    if (!waits(line)) continue;
    uint32_t seq = feed.buffer[line].front()->seq;
    if (!have || !seq_ge(seq, lowest)) lowest = seq;
    have = true;
  }
  report(f, cause, feed.h, lowest, cycle);
  feed.h = feed.h_commit = lowest;
  feed.timer_on = false;
  new_cause(f, cycle, cycle + 1 - kLegReadDelay);
  stats.gaps++;
  dead_check(f, cycle);
  return true;
}

void Model::report(int f, int cause, uint32_t first, uint32_t fin, uint64_t cycle) {
  Feed& feed = feed_[f];
  feed.gap_count++;
  feed.gap_first = first;
  feed.gap_last = fin - 1;
  gaps.push_back({f, cause, first, fin - 1, cycle});
}

void Model::new_cause(int f, uint64_t cycle, uint64_t leg_from) {
  Feed& feed = feed_[f];
  feed.stale = true;
  feed.generation = (feed.generation + 1) & 0xFF;
  if (feed.stale_spans.empty() || feed.stale_spans.back().second != kNever)
    feed.stale_spans.push_back({cycle, kNever});
  feed.last_cause = cycle;
  feed.leg_marks.push_back({leg_from, true});
}

void Model::dead_check(int f, uint64_t cycle) {
  Feed& feed = feed_[f];
  for (int line = 0; line < 2; line++) {
    if (feed.dead[line] || int32_t(feed.h_commit - feed.position[line]) < int32_t(kDeadBehind)) continue;
    feed.dead[line] = true;
    stats.dead++;
    for (const PacketRef& packet : feed.buffer[line]) {
      refused_.insert(packet->frame.id);
      if (packet->verdict < 0) feed.dropped.push_back(packet);
    }
    feed.buffer[line].clear();
    feed.buffer_bytes[line] = 0;
    feed.full[line] = false;
  }
}

// Host writes of the arbiter registers. NEXT_SEQ also sets both line
// positions, so that a feed started past sequence 4,096 has no dead line.
void Model::host_event(int f, uint32_t offset, uint32_t data, uint32_t clear, uint64_t cycle) {
  Feed& feed = feed_[f];
  if (offset == 0x04) {
    if (((data >> 8) & 1) && (data & 0xFF) == feed.generation && feed.stale) {
      feed.stale = false;
      if (!feed.stale_spans.empty() && feed.stale_spans.back().second == kNever)
        feed.stale_spans.back().second = cycle;

      // leg reads see the clear from five cycles before its write response
      if (clear < feed.clear_response.size()) {
        feed.leg_marks.push_back({feed.clear_response[clear] - 5, false});
      } else {
        feed.leg_marks.push_back({kNever, false});
        feed.clear_slots[clear] = feed.leg_marks.size() - 1;
      }
    }
    for (int line = 0; line < 2; line++) {
      if (!((data >> (16 + line)) & 1) || !feed.dead[line]) continue;
      feed.dead[line] = false;
      feed.position[line] = feed.h_commit;
    }
  } else if (offset == 0x08) {
    feed.h = feed.h_commit = data;
    feed.position[0] = feed.position[1] = data;
  } else if (offset == 0x0C) {
    feed.hole_timeout = data;
    feed.timer_start = cycle;
  }
}

// ----------------------------------------------------------------------------
// Decoder
// ----------------------------------------------------------------------------
// A packet decoded as it arrives delivers each message when its last byte
// is at the pins. A packet from an elastic buffer is read at about four
// bytes a cycle from its decision, after the packets before it, and never
// ahead of its own bytes.
void Model::decode(int f, const PacketRef& packet_ref, uint32_t first, uint64_t cycle) {
  Feed& feed = feed_[f];
  Packet& packet = *packet_ref;
  const Layout& l = feed.layout;
  const std::vector<uint8_t>& b = packet.frame.bytes;
  size_t base = packet.payload_off;
  size_t end = packet.payload_len;
  size_t pos = size_t(l.hdr_len);

  uint64_t pin_start = packet.frame.cycle_of(base);
  if (packet.held) {
    packet.decode_start = std::max(cycle, feed.decoder_free);
    feed.decoder_free = std::max(packet.decode_start + end / 4 + 4, packet.frame.end_cycle());
  } else {
    packet.decode_start = pin_start;
    feed.decoder_free = std::max(feed.decoder_free, packet.frame.end_cycle());
  }
  packet.decode_end = feed.decoder_free;

  bool first_delivered = true;
  for (uint32_t i = 0; i < packet.count; i++) {
    // A packet whose end cuts a message after its length field is cut by a
    // bad length. Whether one that ends on a message boundary, or inside its
    // header, counts is not specified, so TRUNC may count it.
    size_t need = size_t(std::max(l.len_off + l.len_w, l.type_off + 1));
    if (pos + need > end) {
      if (pos + size_t(l.len_off + l.len_w) <= end)
        feed.trunc++;
      else if (pos >= end)
        feed.trunc_open++;
      else
        errors.push_back("packet ends inside a message length field, where TRUNC is not specified");
      break;
    }
    size_t length = get_bytes(b, base + pos + l.len_off, l.len_w, l.len_big);
    int code = b[base + pos + l.type_off];
    bool cut = length < 4 || pos + length > end;
    if (cut) feed.trunc++;
    if (length < 4) break;

    int type_index = -1;
    for (int t = 0; t < 32; t++) {
      if (!feed.type[t].known) {
        errors.push_back("message framed while a TYPE entry was never written");
        return;
      }
      if (feed.type[t].enable && feed.type[t].code == code) {
        type_index = t;
        break;
      }
    }
    // A type never programmed is skipped and is not delivered, and neither
    // is a message that the packet end cuts within its first four bytes.
    if (i >= first && type_index >= 0 && end - pos >= 4) {
      feed.msgs++;
      stats.messages++;
      size_t avail = std::min(length, end - pos);
      uint64_t at = packet.frame.cycle_of(base + pos + avail - 1);
      if (packet.held) at = std::max(at, packet.decode_start + (pos + avail) / 4);
      Event event;
      event.kind = Event::kMessage;
      event.feed = f;
      event.packet = packet_ref;
      event.start = pos;
      event.length = avail;
      event.type_index = type_index;
      event.seq = packet.seq + i;
      event.received = packet.frame.cycle_of(base + pos);

      // frame serial, decoded frame at the type byte, and the instrument
      // cycle, a cycle early when the type byte came in an earlier cycle and
      // no other strobe holds that cycle
      if (first_delivered) {
        feed.serial = (feed.serial + 1) & 0xFFFF;
        packet.serial = feed.serial;
        first_delivered = false;
      }
      feed.decoded.push_back({decoder_cycle(packet, pos + size_t(l.type_off)), packet_ref});
      if (feed.decoded.size() > 256) feed.decoded.pop_front();
      const Type& type = feed.type[type_index];
      for (const Field& fd : type.field) {
        if (!fd.enable || fd.role != 1) continue;
        if (size_t(fd.offset + fd.width) <= avail) {
          uint64_t instr_at = decoder_cycle(packet, pos + size_t(fd.offset + fd.width - 1));
          uint64_t type_at = decoder_cycle(packet, pos + size_t(l.type_off));
          bool early = type_at < instr_at && (feed.last_strobe == kNever || feed.last_strobe + 1 < instr_at);
          event.strobe = early ? instr_at - 1 : instr_at;
          feed.last_strobe = event.strobe;
        }
        break;
      }
      schedule(at, event);

      // the leg mirror write, in the cycle of the last book-role field
      if (kFeeds > 1) {
        size_t book_last = 0;
        bool book = false, complete = true;
        for (const Field& fd : type.field) {
          if (!fd.enable || fd.role < kBookRoleFirst) continue;
          book = true;
          complete = complete && size_t(fd.offset + fd.width) <= avail;
          book_last = std::max(book_last, pos + size_t(fd.offset + fd.width - 1));
        }
        if (book && complete) {
          event.kind = Event::kLeg;
          schedule(decoder_cycle(packet, book_last), event);
        }
      }
    }
    if (cut) break;
    pos += length;
  }
}

// Cycle in which a payload byte reaches the decoder: at the pins for a
// packet that passes, or at four bytes a cycle from the read's start for a
// packet read from its buffer.
uint64_t Model::decoder_cycle(const Packet& packet, size_t offset) const {
  uint64_t at = packet.frame.cycle_of(packet.payload_off + offset);
  if (packet.held) at = std::max(at, packet.decode_start + (offset + 1) / 4);
  return at;
}

// A message with book-role fields writes its instrument's leg mirror entry
// with the bid and ask prices after it, and becomes the entry's leg frame.
void Model::leg_write(int f, const PacketRef& packet_ref, size_t start, size_t avail, int type_index,
                      uint64_t strobe) {
  Feed& feed = feed_[f];
  const Packet& packet = *packet_ref;
  const Type& type = feed.type[type_index];
  const std::vector<uint8_t>& b = packet.frame.bytes;
  size_t base = packet.payload_off;

  int64_t instr = -1;
  size_t book_last = 0;
  for (const Field& fd : type.field) {
    if (!fd.enable) continue;
    if (fd.role == 1 && instr < 0) {
      if (size_t(fd.offset + fd.width) > avail) return;
      instr = int64_t(get_bytes(b, base + start + fd.offset, fd.width, fd.big));
    }
    if (fd.role >= kBookRoleFirst) book_last = std::max(book_last, start + size_t(fd.offset + fd.width - 1));
  }
  if (instr < 0 || instr >= kInstrs) return;

  // prices after the message, over the entry as every earlier message left it
  const BookEntry& entry = feed.book[int(instr)];
  LegWrite write;
  write.bid = entry.v[0];
  write.ask = entry.v[2];
  for (const Field& fd : type.field) {
    if (!fd.enable || (fd.role != 2 && fd.role != 4)) continue;
    uint32_t value = uint32_t(get_bytes(b, base + start + fd.offset, fd.width, fd.big));
    if (fd.role == 2) write.bid = value;
    if (fd.role == 4) write.ask = value;
  }
  write.visible = std::max(decoder_cycle(packet, book_last) + kLegAfterBook, strobe + kLegAfterInstr);
  write.serial = packet.serial;
  write.writer = packet_ref;
  std::deque<LegWrite>& history = feed.leg[int(instr)];
  history.push_back(write);
  if (history.size() > 16) history.pop_front();
}

// Frame of the last message a feed's decoder delivered, by its type byte
Model::PacketRef Model::last_decoded(int f, uint64_t cycle) const {
  const auto& decoded = feed_[f].decoded;
  for (auto it = decoded.rbegin(); it != decoded.rend(); ++it)
    if (it->first <= cycle) return it->second;
  return PacketRef();
}

// The last write of a leg mirror entry that a read in this cycle sees
const Model::LegWrite* Model::leg_seen(int f, int instr, uint64_t cycle) const {
  auto it = feed_[f].leg.find(instr);
  if (it == feed_[f].leg.end()) return nullptr;
  const LegWrite* seen = nullptr;
  for (const LegWrite& write : it->second)
    if (write.visible <= cycle) seen = &write;
  return seen;
}

// The verdict reaches the triggers at the earliest in the cycle after the
// last FCS byte, and a way is selected no later than kSelectLatest cycles
// after the latest read of its deciding byte.
bool Model::known_bad_at_select(const ModelFrame& frame, uint64_t read_latest) {
  return frame.bad && frame.end_cycle() + 1 <= read_latest + kSelectLatest;
}

int Model::bank_at(int strat, uint64_t cycle) const {
  int bank = 0;
  for (const auto& request : strat_[strat].switches)
    if (request.first < cycle) bank = request.second;
  return bank;
}

void Model::message(int f, const PacketRef& packet_ref, size_t start, size_t avail, int type_index, uint32_t seq,
                    uint64_t strobe) {
  Feed& feed = feed_[f];
  const Packet& packet = *packet_ref;
  bool held = packet.held;
  feed.delivered = packet_ref;
  const Type& type = feed.type[type_index];
  const std::vector<uint8_t>& b = packet.frame.bytes;
  size_t base = packet.payload_off;

  // fields, with the payload offset of their last byte
  int64_t value[12] = {};
  bool complete[12] = {};
  size_t last[12] = {};
  int instr_field = -1;
  int book_last_field = -1;
  bool book_complete = true;
  bool has_book = false;
  for (int k = 0; k < 12; k++) {
    const Field& fd = type.field[k];
    if (!fd.enable) continue;
    last[k] = start + size_t(fd.offset + fd.width - 1);
    complete[k] = size_t(fd.offset + fd.width) <= avail;
    if (complete[k]) {
      uint64_t raw = get_bytes(b, base + start + fd.offset, fd.width, fd.big);
      value[k] = fd.is_signed ? sign_extend(raw, 8 * fd.width) : int64_t(raw);
    }
    if (fd.role == 1 && instr_field < 0) instr_field = k;
    if (fd.role >= kBookRoleFirst) {
      has_book = true;
      if (!complete[k]) book_complete = false;
      if (book_last_field < 0 || last[k] > last[book_last_field]) book_last_field = k;
    }
  }
  if (instr_field < 0 || !complete[instr_field]) return;
  uint64_t instr = uint64_t(value[instr_field]);
  if (instr >= uint64_t(kInstrs)) {
    feed.oor++;
    return;
  }

  // book before and after the message
  BookEntry before = feed.book[int(instr)];
  BookEntry after = before;
  bool book_done = has_book && book_complete;
  if (book_done) {
    for (int k = 0; k < 12; k++) {
      const Field& fd = type.field[k];
      if (fd.enable && fd.role >= kBookRoleFirst) after.v[fd.role - kBookRoleFirst] = uint32_t(value[k]);
    }
    after.v[6] = seq;
    after.writer = packet_ref;
    feed.book[int(instr)] = after;
  }

  // No trigger fires for a deciding byte read while the feed is stale. The
  // ways are decided one by one below, and a message read wholly inside a
  // stale span that no CLEAR ends soon fires nothing, unless its own frame
  // may be known bad by the time its ways are selected.
  size_t strobe_byte = std::max(start + size_t(feed.layout.type_off), last[instr_field]);
  uint64_t strobe_first = held ? packet.frame.cycle_of(base + strobe_byte) : decoder_cycle(packet, strobe_byte);
  uint64_t message_latest = held ? now_ + kHeldReadSlack : now_;
  if (feed.stale && !known_bad_at_select(packet.frame, message_latest) &&
      stale_state(f, strobe_first, message_latest) == kStaleFirm) {
    stats.stale_fires++;
    return;
  }
  if (held && feed.age_limit != 0) {
    errors.push_back("held packet with AGE_LIMIT set: trigger outcome depends on cycles");
    return;
  }

  auto it = feed.arm.find(int(instr));
  if (it == feed.arm.end()) {
    errors.push_back("message on instrument " + std::to_string(instr) + " with an arm list never written");
    return;
  }
  const ArmEntry& arm = it->second;
  // A packet from an elastic buffer samples the bank bits when the decoder
  // starts it, about when the packets before it have been decoded.
  uint64_t packet_start = packet.decode_start;
  size_t type_byte = start + size_t(feed.layout.type_off);


  std::vector<std::vector<ModelOrder>> fired(kStrats);
  bool wait = false;
  uint64_t wait_until = now_;

  for (int k = 0; k < kWays; k++) {
    if (!arm.way_known[k]) {
      errors.push_back("message on instrument " + std::to_string(instr) + " with an arm way never written");
      return;
    }
    if (!arm.valid[k]) continue;
    const std::array<Slot, 2>& copies = feed.slot[size_t(k) * kRows + arm.row[k]];

    // the copy of the owner's active bank
    int use = -1;
    for (int bank = 0; bank < 2; bank++) {
      if (!copies[bank].known) continue;
      int owner = int(copies[bank].data.get(1, 4));
      if (owner < kStrats && bank_at(owner, packet_start) == bank) use = use < 0 ? bank : 2;
    }
    if (use == 2) {
      errors.push_back("both bank copies of a row claim to be active");
      continue;
    }
    if (use < 0) {
      if (!copies[0].known || !copies[1].known) {
        errors.push_back("armed way names a row whose active copy was never written");
      }
      continue;
    }
    const Wide& slot = copies[use].data;
    int owner = int(slot.get(1, 4));
    if (!slot.get(0, 1) || int(slot.get(5, 5)) != type_index || slot.get(10, 14) != instr) continue;

    // operand values and the byte each one waits for
    bool ready = true;
    bool leg_miss = false;
    bool leg_read = false;
    PacketRef leg_writer;
    size_t decide = std::max(type_byte, last[instr_field]);
    int decide_by = -1;
    auto raise = [&](size_t byte, int by) {
      if (byte > decide) {
        decide = byte;
        decide_by = by;
      }
    };
    auto operand = [&](int opd, int64_t& out, bool& valid) {
      valid = true;
      out = 0;
      if (opd < 12) {
        if (!type.field[opd].enable || !complete[opd]) {
          ready = false;
          return;
        }
        out = value[opd];
        raise(last[opd], opd);
        return;
      }
      if (opd >= 16 && opd <= 22) {
        if (!book_done) {
          ready = false;
          return;
        }
        raise(last[book_last_field], 16);
        if (!after.known) {
          errors.push_back("trigger on book values of an entry never written");
        }
        if (opd == 22)
          out = int64_t(int32_t(after.v[2])) - int64_t(int32_t(after.v[0]));
        else
          out = int64_t(int32_t(after.v[opd - 16]));
        return;
      }
      if (opd == kOpdZero) return;

      // leg operands read the pair on the other feed, spread build only
      if (opd >= 24 && opd <= 27 && kFeeds > 1) {
        int leg = int(slot.get(24, 14));
        if (!arm.pair_known) {
          errors.push_back("leg term on an instrument whose pair was never written");
        }
        if (!arm.pair_valid) {
          valid = false;
          return;
        }
        if (arm.pair != leg) {
          leg_miss = true;
          valid = false;
          return;
        }
        leg_read = true;
        const BookEntry& other = feed_[kFeeds - 1 - f].book[arm.pair];
        const LegWrite* seen = leg_seen(kFeeds - 1 - f, arm.pair, strobe);
        int64_t leg_bid = int32_t(seen ? seen->bid : other.v[0]), leg_ask = int32_t(seen ? seen->ask : other.v[2]);
        if (!seen && other.writer) errors.push_back("leg read of an entry with no write in its history");
        // Only the leg feed's last decoded frame can be pending, and the
        // entry depends on it when it holds that frame's serial.
        PacketRef pending = last_decoded(kFeeds - 1 - f, strobe + 1);
        leg_writer = seen && seen->writer && pending && seen->serial == pending->serial ? pending : PacketRef();
        if (opd >= 26) {
          if (!book_done) {
            ready = false;
            return;
          }
          raise(last[book_last_field], 16);
        }
        if (opd == 24) out = leg_bid;
        if (opd == 25) out = leg_ask;
        if (opd == 26) out = leg_bid - int64_t(int32_t(after.v[2]));
        if (opd == 27) out = int64_t(int32_t(after.v[0])) - leg_ask;
        return;
      }
      valid = false;
    };

    bool fire = true;
    for (int t = 0; t < 4; t++) {
      int term = 40 + 40 * t;
      int opd = int(slot.get(term, 5));
      int cmp = int(slot.get(term + 5, 3));
      int64_t threshold = sign_extend(slot.get(term + 8, 32), 32);
      if (cmp == kCmpTrue) continue;
      if (cmp == kCmpFalse) {
        fire = false;
        continue;
      }
      int64_t v;
      bool valid;
      operand(opd, v, valid);
      bool result = false;
      switch (cmp) {
        case 1: result = v == threshold; break;
        case 2: result = v != threshold; break;
        case 3: result = v < threshold; break;
        case 4: result = v <= threshold; break;
        case 5: result = v > threshold; break;
        case 6: result = v >= threshold; break;
      }
      if (!valid || !result) fire = false;
    }
    int psrc = int(slot.get(207, 5));
    int64_t price_base;
    bool price_valid;
    operand(psrc, price_base, price_valid);
    price_valid = price_valid && (psrc <= 21 || psrc == kOpdZero);
    if (leg_miss && owner < kStrats) strat_[owner].leg_miss++;
    if (!ready || !fire || owner >= kStrats) continue;
    if (!price_valid) errors.push_back("order priced from an operand that is not a price source");

    uint64_t decide_received = packet.frame.cycle_of(base + decide);
    uint64_t decide_latest = decoder_cycle(packet, decide) + (held ? kHeldReadSlack : 0);
    ModelOrder order;
    // A byte read from a buffer may be read from its receive cycle on, up
    // to a little past the model's estimate of the read.
    uint64_t queued = kNever;
    int own_stale = stale_state(f, decide_received, decide_latest, &queued);

    // A way whose deciding frame is known bad when it is selected fires on a
    // stale feed, and the gate rejects it with reason 10. Neither the cycle
    // of the selection nor that of a buffered read is given, so such a way
    // is never certain to fire and is left free.
    if (own_stale == kStaleFirm && known_bad_at_select(packet.frame, decide_latest)) own_stale = kStaleFree;
    if (own_stale == kStaleFirm) {
      stats.stale_fires++;
      continue;
    }
    bool optional = own_stale == kStaleFree;
    order.clear_wait = queued != kNever;
    order.read_latest = decide_latest;
    if (order.clear_wait) {
      wait = true;
      wait_until = std::max(wait_until, queued);
    }
    order.bad = packet.frame.bad;
    order.verdict_cycle = packet.frame.end_cycle();
    uint64_t decided = packet.frame.cycle_of(base + decide);

    // The leg frame is the frame whose write of the leg entry the read saw.
    PacketRef leg_packet = kFeeds > 1 && leg_read ? leg_writer : PacketRef();
    if (leg_packet) {
      order.leg_frame_id = leg_packet->frame.id;
      order.leg_bad = leg_packet->frame.bad;
      order.leg_verdict_cycle = leg_packet->frame.end_cycle();
      order.leg_end = leg_packet->frame.cycle_of(leg_packet->frame.bytes.size() + 4);
    }
    order.leg = leg_read;
    order.leg_read = strobe;
    order.decide_by = decide_by;
    order.instr_cycle = packet.frame.cycle_of(base + std::max(type_byte, last[instr_field]));
    order.header_cycle = packet.frame.cycle_of(base + header_last(f));
    order.packet_count = packet.count;
    order.type_index = type_index;
    order.feed = f;
    order.msg_seq = seq;
    order.packet_seq = packet.seq;
    order.frame_id = packet.frame.id;
    order.decide_offset = decide;
    order.decide_cycle = packet.frame.cycle_of(base + decide);
    order.read_cycle = held ? std::max(order.decide_cycle, packet.decode_start + decide / 4) : order.decide_cycle;
    order.held = held;
    order.held_for = held ? packet.held_for : 0;
    order.optional = optional;
    order.strat = owner;
    order.way = k;
    order.row = arm.row[k];
    order.tmpl = int(slot.get(200, 7));
    order.side = int(slot.get(38, 1));
    order.price = uint32_t(uint64_t(price_base) + slot.get(212, 32));
    order.qty = uint32_t(slot.get(244, 32));
    order.risk_slot = owner * kSlotsPerStrat + int(slot.get(276, 10) % kSlotsPerStrat);
    order.mid = (int64_t(int32_t(before.v[0])) + int64_t(int32_t(before.v[2]))) >> 1;
    if (!before.known) {
      errors.push_back("order priced against the mid of a book entry never written");
    }
    fired[owner].push_back(order);
  }

  // Ways with a leg term wait for the stale state and leg frame verdict of
  // their read cycle, and ways on a stale feed for the CLEAR that may end it.
  // The strategies of the message choose after them.
  bool legs = false;
  for (const std::vector<ModelOrder>& list : fired)
    for (const ModelOrder& order : list) legs = legs || order.leg;
  if (legs) {
    wait = true;
    wait_until = std::max(wait_until, strobe + kLegReadDelay);
  }
  if (wait) {
    Event event;
    event.kind = Event::kSelect;
    event.feed = f;
    event.at = now_;
    event.received = packet.frame.cycle_of(base + start);
    event.fired = std::make_shared<std::vector<std::vector<ModelOrder>>>(std::move(fired));
    schedule(wait_until, event);
    return;
  }
  select(fired, now_);
}

// One order per strategy, first in time, then lowest way. A way fires once
// its slot has been read, so ways whose deciding bytes are read within
// kFireWindow cycles of each other may fire in either order. The message's
// cycle times the risk gate.
void Model::select(std::vector<std::vector<ModelOrder>>& fired, uint64_t at) {
  for (int s = 0; s < kStrats; s++) {
    std::vector<ModelOrder>& ways = fired[s];
    if (ways.empty()) continue;
    auto before = [&](const ModelOrder& x, const ModelOrder& y) {
      return x.read_cycle + kFireWindow < y.read_cycle || (x.read_cycle == y.read_cycle && x.way < y.way);
    };
    std::vector<size_t> rank(ways.size());
    std::iota(rank.begin(), rank.end(), size_t(0));
    std::stable_sort(rank.begin(), rank.end(), [&](size_t a, size_t b) {
      return ways[a].read_cycle < ways[b].read_cycle ||
             (ways[a].read_cycle == ways[b].read_cycle && ways[a].way < ways[b].way);
    });

    // Any way that no firm way surely fires ahead of may send the order, and
    // the order exists for certain when one of them is firm.
    std::vector<size_t> chosen;
    for (size_t r : rank) {
      bool preceded = false;
      for (const ModelOrder& other : ways) preceded = preceded || (!other.optional && before(other, ways[r]));
      if (!preceded) chosen.push_back(r);
    }
    bool firm = false;
    for (size_t r : chosen) firm = firm || !ways[r].optional;
    int firm_ways = 0;
    for (const ModelOrder& way : ways) firm_ways += !way.optional;
    int extra_min = firm_ways > 0 ? firm_ways - 1 : 0;
    int extra_max = int(ways.size()) - 1;
    if (firm && chosen.size() > 1) stats.either_way++;
    if (firm && chosen.size() > 1 && ways[chosen[0]].optional) stats.free_first++;
    strat_[s].extra += uint32_t(extra_min);
    strat_[s].extra_open += uint32_t(extra_max - extra_min);

    ModelOrder order = ways[chosen[0]];
    order.number = int(orders.size());
    order.optional = !firm;
    order.extra_min = extra_min;
    order.extra_max = extra_max;
    for (const ModelOrder& way : ways) order.fired_ways.push_back({way.read_cycle, way.way, way.optional});
    for (size_t c = 1; c < chosen.size(); c++) {
      ModelOrder alternative = ways[chosen[c]];
      alternative.number = order.number;
      alternative.optional = order.optional;
      alternative.risk_cycle = std::max(alternative.decide_cycle, at) + kRiskDelay;
      order.alternatives.push_back(alternative);
    }
    stats.fires++;
    risk(order, std::max(order.decide_cycle, at) + kRiskDelay);
    orders.push_back(order);
    outcome.push_back(kOutcomeNone);
  }
}

// ----------------------------------------------------------------------------
// Risk gate
// ----------------------------------------------------------------------------
int Model::risk_check(const ModelOrder& order, uint64_t cycle) const {
  const Strat& s = strat_[order.strat];
  const RiskSlot& slot = risk_[order.risk_slot];
  uint64_t depth = uint64_t(s.bucket_depth) * kBucketUnit;
  uint64_t level = s.bucket_level;
  if (cycle > s.bucket_cycle) level = std::min(depth, level + uint64_t(s.bucket_rate) * (cycle - s.bucket_cycle));

  int64_t price = int32_t(order.price);
  uint64_t abs_price = uint64_t(price < 0 ? -price : price);
  uint64_t notional = uint64_t(s.notional_hi) << 32 | s.notional_lo;
  int64_t band = int64_t(price) - order.mid;
  int64_t position = int64_t(slot.position) + (order.side ? -int64_t(order.qty) : int64_t(order.qty));

  if (order.leg_reject) return kRejFrameBad;
  if (killed_at(order.strat, cycle)) return kRejKill;
  if (order.qty == 0 || order.qty > s.max_qty) return kRejQty;
  if (abs_price * order.qty > notional) return kRejNotional;
  if (uint64_t(band < 0 ? -band : band) > s.band) return kRejBand;
  if (uint64_t(slot.exposure) + order.qty > s.max_exposure) return kRejExposure;
  if (uint64_t(position < 0 ? -position : position) > s.max_position) return kRejPosition;
  if (level < kBucketUnit) return kRejBucket;
  return kPass;
}

void Model::risk(ModelOrder& order, uint64_t cycle) {
  Strat& s = strat_[order.strat];
  RiskSlot& slot = risk_[order.risk_slot];
  if (!slot.known) {
    errors.push_back("order on a risk slot never set");
  }

  uint64_t depth = uint64_t(s.bucket_depth) * kBucketUnit;
  if (cycle > s.bucket_cycle)
    s.bucket_level = std::min(depth, s.bucket_level + uint64_t(s.bucket_rate) * (cycle - s.bucket_cycle));
  s.bucket_cycle = std::max(cycle, s.bucket_cycle);
  order.risk_cycle = cycle;
  order.reason = risk_check(order, cycle);

  // Every other way that the order may be meets the gate in the same state,
  // and where they would end differently the outcome cannot be predicted.
  for (ModelOrder& alternative : order.alternatives) {
    alternative.reason = risk_check(alternative, std::max(alternative.risk_cycle, s.bucket_cycle));
    if (alternative.reason != order.reason) {
      errors.push_back("ways of one order of strategy " + std::to_string(order.strat) +
                       " meet different risk outcomes");
      continue;
    }
    if (!risk_[alternative.risk_slot].known) errors.push_back("order on a risk slot never set");
    if (alternative.reason != kPass) continue;
    alternative.session = int(s.session);
    alternative.order_port = alternative.session / kSessionsPerPort;
    build_frame(alternative);
  }

  if (order.reason != kPass) {
    s.rejects++;
    s.reason_count[order.reason]++;
    return;
  }
  s.bucket_level -= kBucketUnit;
  slot.exposure += order.qty;
  order.session = int(s.session);
  order.order_port = order.session / kSessionsPerPort;
  build_frame(order);
}

// ----------------------------------------------------------------------------
// Order frame before the session fields
// ----------------------------------------------------------------------------
void Model::build_frame(ModelOrder& order) {
  OrderPort& port = oport_[order.order_port];
  for (int chunk = 0; chunk < 4; chunk++)
    if (!port.tmpl_known[size_t(order.tmpl) * 4 + chunk]) {
      errors.push_back("order on template " + std::to_string(order.tmpl) + " never written");
      break;
    }
  if (!session_[order.session].known) {
    errors.push_back("order on session " + std::to_string(order.session) + " never written");
  }
  const std::array<uint8_t, 128>& t = port.tmpl[order.tmpl];
  int length = t[124];
  order.frame.assign(t.begin(), t.begin() + std::min(length, 124));
  auto put32 = [&](int at, uint32_t value) {
    if (at + 4 > int(order.frame.size())) return;
    for (int i = 0; i < 4; i++) order.frame[size_t(at + i)] = uint8_t(value >> (24 - 8 * i));
  };
  put32(t[125], order.price);
  put32(t[126], order.qty);
}

// ----------------------------------------------------------------------------
// Session fields and TCP checksum of a sent frame
// ----------------------------------------------------------------------------
std::vector<uint8_t> Model::patch_session(const ModelOrder& order) const {
  std::vector<uint8_t> frame = order.frame;
  const Session& session = session_[order.session];
  const std::array<uint8_t, 128>& t = oport_[order.order_port].tmpl[order.tmpl];
  auto put = [&](size_t at, uint32_t value, int bytes) {
    if (at + bytes > frame.size()) return;
    for (int i = 0; i < bytes; i++) frame[at + i] = uint8_t(value >> (8 * (bytes - 1 - i)));
  };
  // IPv4 ident and header checksum from the template's partial sum
  if (frame.size() >= 34) {
    uint32_t partial = uint32_t(frame[24]) << 8 | frame[25];
    uint32_t sum = partial + session.ipid;
    while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
    put(18, session.ipid, 2);
    put(24, uint16_t(~sum), 2);
  }
  put(38, session.snd_nxt, 4);
  put(42, session.ack, 4);
  put(48, session.window, 2);
  put(t[127], session.clord, 4);

  // checksum from scratch over the pseudo header and segment
  if (frame.size() >= 54) {
    size_t ip_len = get_bytes(frame, 16, 2, true);
    size_t segment = ip_len >= 20 ? ip_len - 20 : 0;
    if (34 + segment > frame.size()) segment = frame.size() - 34;
    put(50, 0, 2);
    uint32_t sum = 6 + uint32_t(segment);
    sum += csum_add(0, frame, 26, 34);
    uint16_t folded = csum_add(sum, frame, 34, 34 + segment);
    put(50, uint16_t(~folded), 2);
  }
  return frame;
}

// ----------------------------------------------------------------------------
// Host frames
// ----------------------------------------------------------------------------
// Path of a received frame: 1 host, 0 feed, -1 dropped on its IPv4 header.
int Model::rx_path(int p, const std::vector<uint8_t>& f) const {
  size_t l3 = (f.size() >= 18 && f[12] == 0x81 && f[13] == 0x00) ? 18 : 14;
  if (f.size() < l3 + 20 || f[l3 - 2] != 0x08 || f[l3 - 1] != 0x00) return 1;
  uint32_t sum = csum_add(0, f, l3, l3 + 20);
  bool fragment = (f[l3 + 6] & 0x20) || (((f[l3 + 6] & 0x1F) << 8) | f[l3 + 7]) != 0;
  if (f[l3] != 0x45 || fragment || sum != 0xFFFF) return -1;
  const Port& port = port_[p];
  uint32_t group = uint32_t(get_bytes(f, l3 + 16, 4, true));
  uint32_t udp_port = uint32_t(get_bytes(f, l3 + 22, 2, true));
  bool match = p < kFeedPorts && (port.udp >> 16 & 1) && f[l3 + 9] == 17 && f.size() >= l3 + 28 &&
               group == port.group && udp_port == (port.udp & 0xFFFF);
  return match ? 0 : 1;
}

// The frame as the session sends it. IPv4 frames without a VLAN tag take the
// session's IPID, and TCP frames other than retransmissions take SND_NXT.
std::vector<uint8_t> Model::patch_host(int k, const std::vector<uint8_t>& in, bool retx, bool advance,
                                       uint32_t* payload) {
  std::vector<uint8_t> frame = in;
  Session& session = session_[k];
  if (payload) *payload = 0;
  if (frame.size() < 34 || frame[12] != 0x08 || frame[13] != 0x00) return frame;
  auto put = [&](size_t at, uint32_t value, int bytes) {
    for (int i = 0; i < bytes; i++) frame[at + i] = uint8_t(value >> (8 * (bytes - 1 - i)));
  };

  // ident and header checksum
  size_t ihl = size_t(frame[14] & 0xF) * 4;
  put(18, session.ipid, 2);
  put(24, 0, 2);
  put(24, uint16_t(~csum_add(0, frame, 14, 14 + ihl)), 2);

  // sequence and TCP checksum
  bool tcp = frame[23] == 6 && frame.size() >= 14 + ihl + 20;
  uint32_t length = 0;
  if (tcp) {
    size_t ip_len = get_bytes(frame, 16, 2, true);
    size_t tcp_at = 14 + ihl;
    size_t header = size_t(frame[tcp_at + 12] >> 4) * 4;
    length = uint32_t(ip_len - ihl - header);
    if (!retx) {
      put(tcp_at + 4, session.snd_nxt, 4);
      size_t segment = ip_len - ihl;
      put(tcp_at + 16, 0, 2);
      uint32_t sum = 6 + uint32_t(segment);
      sum += csum_add(0, frame, 26, 34);
      put(tcp_at + 16, uint16_t(~csum_add(sum, frame, tcp_at, tcp_at + segment)), 2);
    }
  }
  if (payload) *payload = length;
  if (advance) {
    session.ipid = (session.ipid + 1) & 0xFFFF;
    if (tcp && !retx) session.snd_nxt += length;
  }
  return frame;
}
