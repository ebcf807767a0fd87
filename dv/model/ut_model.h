// ============================================================================
// ut_model.h : transaction-level model of the whole path
// ============================================================================
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "ut_params.h"

// ----------------------------------------------------------------------------
// Build counts
// ----------------------------------------------------------------------------
constexpr int kFeeds = int(UT_FEEDS);
constexpr int kFeedPorts = int(UT_FEED_PORTS);
constexpr int kOrderPorts = int(UT_ORDER_PORTS);
constexpr int kPorts = int(UT_PORTS);
constexpr int kStrats = int(UT_STRATS);
constexpr int kSessions = int(UT_SESSIONS);
constexpr int kInstrs = int(UT_INSTRS);
constexpr int kWays = int(UT_WAYS);
constexpr int kRows = int(UT_SLOT_ROWS);
constexpr int kRiskSlots = int(UT_RISK_SLOTS);
constexpr int kTemplates = int(UT_TEMPLATES);
constexpr int kSessionsPerPort = kSessions / kOrderPorts;
constexpr size_t kHostFrameMax = 128;
constexpr int kSlotsPerStrat = kRiskSlots / kStrats;
constexpr int kStagingWords = 10;

// AXI responses
constexpr int kOkay = 0;
constexpr int kSlvErr = 2;

// unit numbers and tables of the command register
constexpr int kUnitDec = 0;
constexpr int kUnitBook = 2;
constexpr int kUnitTrg = 4;
constexpr int kUnitRisk = 8;
constexpr int kUnitTime = 10;
constexpr int kUnitTxb = 16;

// reject reasons
enum Reason { kPass = 0, kRejQty = 1, kRejNotional = 2, kRejBand = 3, kRejExposure = 4,
              kRejPosition = 5, kRejBucket = 6, kRejKill = 7, kRejQueue = 8, kRejTtl = 9, kRejFrameBad = 10 };

// gap causes of the event record
enum GapCause { kGapPassed = 1, kGapDead = 2, kGapTimeout = 3, kGapFull = 4, kGapBad = 5 };

// cycles from a frame's last FCS byte at the pins to its verdict at the
// arbiter, as the model orders events
constexpr uint64_t kVerdictDelay = 4;
// and the latest it may arrive
constexpr uint64_t kVerdictLatest = 8;
constexpr uint64_t kNever = ~0ull;

// A clearing CLEAR accepted within this many cycles after the deciding byte
// of a stale feed leaves free whether the way fires.
constexpr uint64_t kClearWindow = 8;
enum StaleState { kStaleClear = 0, kStaleFree, kStaleFirm };
// cycles past the model's estimate by which a buffered byte may be read
constexpr uint64_t kHeldReadSlack = 4;

// A way fires once its slot row has been read, which the specification does
// not time, so ways of one strategy whose deciding bytes are read within this
// many cycles of each other may fire in either order.
constexpr uint64_t kFireWindow = 3;

// The risk gate takes 3 of the 16 cycles of the reaction target, so a way is
// selected no later than this many cycles after its deciding byte is read.
constexpr uint64_t kSelectLatest = 13;

// A grant decided in cycle D starts its frame in cycle D + 2 when the PCS is
// ready: the grant register, then the Start character in the output
// register (the reaction stages of the architecture).
constexpr uint64_t kDecisionToStart = 2;
// Scheduler credit in bytes: a quantum of 32 per weight unit, and every order
// frame charged as one maximum frame.
constexpr int kQuantum = 32;
constexpr int kFrameCredit = 128;

// A leg read is made this many cycles after its instrument field, and takes
// the leg feed's stale state and leg frame verdict of that cycle.
constexpr uint64_t kLegReadDelay = 6;
// The arbiter takes a gap only once the records of the previous cause are
// queued, which takes at most this many cycles after that cause.
constexpr uint64_t kCauseRecordCycles = 8;

// A leg update is seen by reads whose instrument field is received at or
// after the later of these many cycles past the writer's last book-role field
// and past its instrument field.
constexpr uint64_t kLegAfterBook = 2;
constexpr uint64_t kLegAfterInstr = 3;

// ----------------------------------------------------------------------------
// 320-bit staging data
// ----------------------------------------------------------------------------
struct Wide {
  std::array<uint32_t, kStagingWords> word{};
  uint64_t get(int lsb, int width) const;
  void set(int lsb, int width, uint64_t value);
};

// ----------------------------------------------------------------------------
// Received frame as the model sees it
// ----------------------------------------------------------------------------
struct ModelFrame {
  int port = 0;
  int id = -1;                        // harness frame number
  std::vector<uint8_t> bytes;         // without FCS
  bool bad = false;                   // FCS, runt, oversize or error character
  std::function<uint64_t(size_t)> cycle_of;  // pin cycle of a frame byte
  uint64_t end_cycle() const { return cycle_of(bytes.size() + 3); }
};

// ----------------------------------------------------------------------------
// Orders as fired by the model
// ----------------------------------------------------------------------------
struct ModelOrder {
  int number = 0;
  int feed = 0;
  uint32_t msg_seq = 0;
  uint32_t packet_seq = 0;
  uint32_t packet_count = 0;
  int type_index = 0;
  int frame_id = -1;
  size_t decide_offset = 0;           // payload offset of the deciding byte
  uint64_t decide_cycle = 0;
  int decide_by = -1;                 // deciding field, -1 the instrument, 16 book values
  uint64_t instr_cycle = 0;           // pin cycle of the instrument field's last byte
  uint64_t header_cycle = 0;          // pin cycle of the sequence and count fields' last byte
  bool leg = false;                   // the trigger read a leg
  uint64_t leg_read = 0;              // instrument cycle of the leg read, counted at the pins
  bool leg_reject = false;            // leg frame known bad at the read, reason 10 at the gate
  uint64_t leg_end = 0;               // receive cycle of the character that ends the leg frame
  bool held = false;                  // packet waited in an elastic buffer
  uint64_t read_cycle = 0;            // cycle the decoder delivered the deciding byte
  int held_for = 0;                   // kHeld* causes of that wait
  bool optional = false;              // fired on a stale feed near a clearing CLEAR, may not exist
  bool clear_wait = false;            // free only if a CLEAR still queued clears stale
  uint64_t read_latest = 0;           // latest cycle the decoder may read the deciding byte
  int strat = 0;
  int way = 0;
  int row = 0;
  int tmpl = 0;
  int side = 0;
  uint32_t price = 0;
  uint32_t qty = 0;
  int risk_slot = 0;                  // global
  int session = 0;
  int order_port = 0;                 // 0 .. kOrderPorts-1
  int reason = kPass;
  int64_t mid = 0;
  std::vector<uint8_t> frame;         // expected frame before sequence patching
  uint64_t risk_cycle = 0;

  // verdicts of the deciding frame and of the leg frame, if any
  bool bad = false;
  uint64_t verdict_cycle = 0;         // last FCS byte of the first bad frame
  int leg_frame_id = -1;
  bool leg_bad = false;
  uint64_t leg_verdict_cycle = 0;

  // Other ways of the strategy that may have fired first, so that the order
  // may be any of them, and every way of the strategy that fired or may have.
  std::vector<ModelOrder> alternatives;
  struct FiredWay {
    uint64_t read_cycle;
    int way;
    bool free;
  };
  std::vector<FiredWay> fired_ways;
  int extra_min = 0, extra_max = 0;   // what the message adds to EXTRA
};
using FiredWay = ModelOrder::FiredWay;

// why a packet waited in its elastic buffer
constexpr int kHeldHole = 1;          // ahead of H
constexpr int kHeldPending = 2;       // behind the other line's copy with its verdict pending
constexpr int kHeldDecoder = 4;       // the decoder still read an earlier buffered packet

// outcome of an order whose verdict turned out bad
enum Outcome { kOutcomeNone = 0, kOutcomeDropped, kOutcomeAborted, kOutcomeLateFail };

struct ModelStats {
  uint64_t messages = 0;
  uint64_t packets = 0;
  uint64_t fires = 0;
  uint64_t gaps = 0;
  uint64_t bad_ranges = 0;
  uint64_t dead = 0;
  uint64_t stale_fires = 0;           // messages of a stale feed, which fire nothing
  uint64_t clear_missed = 0;          // ways on a stale feed whose queued CLEAR did not clear it
  uint64_t either_way = 0;            // firm orders that may be sent as more than one way
  uint64_t free_first = 0;            // of these, those whose first way may not have fired
};

// event ring of a strategy or transmit ring of a session
struct RingConfig {
  uint32_t lo = 0, hi = 0, size = 0, tail = 0, status = 0;
  uint32_t drops = 0;                 // records the model knows were dropped
  bool enabled() const { return status & 1; }
  uint64_t base() const { return uint64_t(hi) << 32 | (lo & ~0x3Fu); }
  uint64_t records() const { return size >= 1 && size <= 16 ? 1ull << size : 0; }
  bool holds(uint64_t addr) const { return enabled() && addr >= base() && addr < base() + 64 * records(); }
};

// one reported gap or bad range
struct ModelGap {
  int feed = 0;
  int cause = 0;
  uint32_t first = 0, last = 0;
  uint64_t cycle = 0;
  uint32_t generation = 0;            // stale generation after the cause
};

// ----------------------------------------------------------------------------
// Model
// ----------------------------------------------------------------------------
class Model {
 public:
  Model();
  void reset();

  // host side, where a read also returns the mask of bits to compare
  int axil_write(uint32_t addr, uint32_t data, uint8_t strb, uint8_t user, uint64_t cycle);
  int axil_read(uint32_t addr, uint8_t user, uint32_t& data, uint32_t& mask);

  // feed side, called once a frame has ended at the pins, then the events
  // before the horizon (the earliest Start not yet given to the model)
  void rx_frame(const ModelFrame& frame);
  void advance(uint64_t horizon);
  // Every order whose deciding byte is received before this cycle has been
  // fired. A message still queued, also one held back for a CLEAR that may
  // still come, keeps it at the message's first byte.
  uint64_t done() const { return done_; }

  // checker hooks
  void release(int risk_slot, uint32_t qty);
  // a free order that never fired gives back its exposure and bucket token
  void unfire(int order);
  // the response of a register write, first presented on s_axil_bvalid
  void write_response(uint32_t addr, uint64_t cycle);
  void add_reject(int strat, int reason = kRejQueue) {
    strat_[strat].rejects++;
    strat_[strat].reason_count[reason]++;
  }
  void add_aborted(int strat) { strat_[strat].aborted++; }
  // an order taken as rejected was aborted after its grant instead
  void undo_reject(int strat, int reason) {
    strat_[strat].rejects--;
    strat_[strat].reason_count[reason]--;
  }
  // The order was sent as its first way (0) or as one of its alternatives,
  // which settles what its message added to EXTRA.
  void resolve(int order, size_t way);
  // how far above the returned value a register may read, for counters of
  // cases whose outcome is free
  uint32_t read_open(uint32_t addr, uint8_t user) const;
  // a sent order whose verdict was bad; kills the strategy at the verdict when
  // KILL bit 1 is set and returns the orders that the kill rejects after it
  std::vector<int> late_fail(int order, uint64_t cycle);
  bool port_in_reset(int port) const { return port_reset_[port]; }
  void order_sent(int strat, int port) {
    strat_[strat].orders++;
    port_[port].tx_frames++;
  }
  void session_advance(int session, uint32_t payload, bool aborted);

  // Deficit round robin of one order port, for a port whose listed
  // strategies keep an order queued. The decision of a frame is made in its
  // Start cycle minus kDecisionToStart when the PCS is always ready. With
  // forced set, the decision follows that winner, so that the model can be
  // brought to the port's state.
  int sched_decide(int order_port, uint64_t cycle, const std::vector<int>& queued, int forced = -1);
  uint32_t weight_at(int strat, uint64_t cycle) const;
  // response cycles of the WEIGHT writes of a strategy
  std::vector<uint64_t> weight_responses(int strat) const;

  // host frames
  int rx_path(int port, const std::vector<uint8_t>& frame) const;
  // payload offset of the last byte of a feed's sequence and count fields
  size_t header_last(int feed) const {
    const Layout& l = feed_[feed].layout;
    return size_t(std::max(l.seq_off + l.seq_w, l.cnt_off + l.cnt_w) - 1);
  }
  // feed frames dropped at a full buffer or on a dead line
  bool refused(int frame_id) const { return refused_.count(frame_id) != 0; }
  void host_taken(int port, size_t length) {
    if (length > kHostFrameMax) port_[port].tx_refused++;
  }
  void host_sent(int port) { port_[port].tx_frames++; }
  std::vector<uint8_t> patch_host(int session, const std::vector<uint8_t>& frame, bool retx, bool advance,
                                  uint32_t* payload = nullptr);
  // the frame expected on the wire when this order is the session's next
  std::vector<uint8_t> patch_session(const ModelOrder& order) const;
  // frame offset of the client order ID that the session patches in
  size_t clord_offset(const ModelOrder& order) const { return oport_[order.order_port].tmpl[order.tmpl][127]; }
  struct Limits {
    uint32_t max_qty, kill, rate, depth;
    uint64_t notional;
  };
  Limits limits(int strat) const {
    const Strat& s = strat_[strat];
    return {s.max_qty, s.kill & 1, s.bucket_rate, s.bucket_depth, uint64_t(s.notional_hi) << 32 | s.notional_lo};
  }
  bool killed_at(int strat, uint64_t cycle) const;
  RingConfig& strat_ring(int strat) { return strat_ring_[strat]; }
  uint32_t session_clord(int session) const { return session_[session].clord; }
  uint32_t session_snd_nxt(int session) const { return session_[session].snd_nxt; }
  // host writes of SND_NXT so far
  uint32_t session_rewrites(int session) const { return session_[session].rewrites; }
  RingConfig& session_ring(int session) { return session_ring_[session]; }

  std::vector<ModelOrder> orders;     // every fired order, passed or rejected
  std::vector<std::string> errors;    // set-up faults the model cannot predict through
  std::vector<ModelGap> gaps;
  std::vector<int> outcome;           // per order, for bad verdicts
  ModelStats stats;

 private:
  struct Port {
    uint32_t max_len = 1522, group = 0, udp = 0;
    uint32_t rx_frames = 0, rx_bad = 0, tx_frames = 0, tx_refused = 0;
  };
  struct Field {
    bool enable = false;
    int offset = 0, width = 1, role = 0;
    bool big = false, is_signed = false;
  };
  struct Type {
    bool known = false, enable = false;
    int code = 0;
    Field field[12];
  };
  struct Layout {
    bool known = false;
    int hdr_len = 0, seq_off = 0, seq_w = 1, cnt_off = 0, cnt_w = 1, len_off = 0, len_w = 1, type_off = 0;
    bool seq_big = false, cnt_big = false, len_big = false;
  };
  struct Packet;
  // one write of a leg mirror entry, seen from its visible cycle on
  struct LegWrite {
    uint64_t visible = 0;
    uint32_t bid = 0, ask = 0;
    uint32_t serial = 0;
    std::shared_ptr<Packet> writer;          // none after a host write
  };
  struct BookEntry {
    bool known = false;
    uint32_t v[7] = {0, 0, 0, 0, 0, 0, 0};  // bid px, bid sz, ask px, ask sz, trd px, trd sz, seq
    std::shared_ptr<Packet> writer;          // frame of the message that last wrote it, none after the host
  };
  struct ArmEntry {
    bool way_known[8] = {false, false, false, false, false, false, false, false};
    bool valid[8] = {false, false, false, false, false, false, false, false};
    int row[8] = {0, 0, 0, 0, 0, 0, 0, 0};
    bool pair_known = false, pair_valid = false;
    int pair = 0;
  };
  struct Slot {
    bool known = false;
    Wide data;
  };
  struct Packet {
    int line = 0;
    uint32_t seq = 0, count = 0;
    ModelFrame frame;
    size_t payload_off = 0, payload_len = 0;
    uint64_t arrival = 0;       // count field at the pins
    uint64_t verdict_at = 0;    // verdict at the arbiter
    int verdict = -1;           // -1 pending, 0 bad, 1 good
    uint64_t decode_start = 0;  // cycle at which the decoder starts it
    uint64_t decode_end = 0;
    bool held = false;
    int held_for = 0;
    uint32_t serial = 0;        // 16-bit decoded frame serial of its feed
  };
  using PacketRef = std::shared_ptr<Packet>;
  struct Feed {
    uint32_t hole_timeout = 0, age_limit = 0;
    uint32_t oor = 0, msgs = 0, dups = 0, trunc = 0;
    uint32_t trunc_open = 0;          // packets short of their messages that TRUNC may count
    Layout layout;
    Type type[32];
    std::map<int, BookEntry> book;
    std::map<int, std::deque<LegWrite>> leg;
    std::map<int, ArmEntry> arm;
    std::vector<std::array<Slot, 2>> slot;  // way * rows + row

    // arbiter
    uint32_t h = 0, h_commit = 0;
    PacketRef pending;
    uint32_t pending_old_h = 0;
    uint32_t position[2] = {0, 0};
    bool dead[2] = {false, false};
    bool full[2] = {false, false};
    std::deque<PacketRef> buffer[2];
    size_t buffer_bytes[2] = {0, 0};
    std::vector<PacketRef> dropped;   // dropped or duplicate, verdict to come
    bool stale = false;
    uint32_t generation = 0;
    std::vector<std::pair<uint64_t, uint64_t>> stale_spans;
    // Stale state as leg reads see it: the changes in arbiter order, each
    // with the first instrument cycle whose read sees it, ranges of reads
    // whose outcome is free around a gap, and the response cycles of CLEAR
    // writes in write order.
    std::vector<std::pair<uint64_t, bool>> leg_marks;
    std::vector<std::pair<uint64_t, uint64_t>> leg_free;
    std::vector<uint64_t> clear_response;
    uint32_t clear_writes = 0;
    std::map<uint32_t, size_t> clear_slots;  // clearing CLEAR writes still without a response
    uint64_t gap_since = kNever;      // first cycle a gap's cause held while it had to wait
    uint64_t last_cause = kNever;
    uint32_t gap_count = 0, gap_first = 0, gap_last = 0;
    bool timer_on = false;
    uint64_t timer_start = 0;
    uint64_t decide_from = 0;         // first cycle after a rollback that may decide a packet
    uint64_t decoder_free = 0;
    PacketRef delivered;              // packet of the last message delivered, for leg verdicts
    uint32_t serial = 0;
    uint64_t last_strobe = kNever;    // strobe cycle of the last message delivered
    std::deque<std::pair<uint64_t, PacketRef>> decoded;  // type byte cycle of delivered messages
  };
  struct Event {
    enum Kind { kVerdict, kCount, kMessage, kLeg, kHost, kSettle, kSelect } kind;
    int feed = 0;
    PacketRef packet;
    size_t start = 0, length = 0;     // message
    int type_index = 0;
    uint32_t seq = 0;
    uint64_t strobe = 0;              // instrument cycle, for leg reads and writes
    uint64_t received = 0;            // pin cycle of a message's first byte
    uint32_t offset = 0, data = 0;    // host write
    uint32_t clear = 0;               // number of a CLEAR write of the feed
    // orders of one message waiting for their leg reads or a CLEAR, with the
    // message's cycle
    std::shared_ptr<std::vector<std::vector<ModelOrder>>> fired;
    uint64_t at = 0;
  };
  struct Strat {
    uint32_t session = 0, weight = 1, row_base = 0, row_count = 0;
    uint32_t max_qty = 0, notional_lo = 0, notional_hi = 0, band = 0;
    uint32_t max_exposure = 0, max_position = 0, bucket_rate = 0, bucket_depth = 0, kill = 0;
    int requested = 0;
    std::vector<std::pair<uint64_t, int>> switches;  // request cycle, bank
    uint32_t orders = 0, rejects = 0, extra = 0, leg_miss = 0, aborted = 0, late_fail = 0;
    uint32_t extra_open = 0;          // free ways that EXTRA may count on top of extra
    uint32_t reason_count[16] = {};
    uint64_t bucket_level = 0, bucket_cycle = 0;
    uint64_t late_kill = kNever;      // KILL bit 0 set by a late fail
    uint64_t kill_set = kNever;       // KILL bit 0 written by the host
    uint32_t ttl = 0, share_rate = 0, share_depth = 0;

    // scheduler
    std::deque<uint32_t> weight_waiting;                    // accepted, no response yet
    std::vector<std::pair<uint64_t, uint32_t>> weight_log;  // response cycle, value
    int credit = 0;
    bool granted = false;
  };
  struct RiskSlot {
    bool known = false;
    uint32_t exposure = 0;
    int32_t position = 0;
  };
  struct Session {
    bool known = false;
    uint32_t snd_nxt = 0, ack = 0, window = 0, clord = 0, ipid = 0;
    uint32_t rate = 0, depth = 0;
    uint32_t rewrites = 0;
  };
  struct OrderPort {
    std::vector<std::array<uint8_t, 128>> tmpl;
    std::vector<uint8_t> tmpl_known;  // one bit per chunk
  };
  struct Window {
    Wide data;
    uint32_t index = 0, status = 0;
    bool data_unknown = false;  // after a histogram read
  };

  // host
  bool window_allowed(uint32_t window, uint8_t user) const;
  bool global_write(uint32_t offset, uint32_t data, uint64_t cycle);
  bool global_read(uint32_t offset, uint32_t& data, uint32_t& mask);
  bool strat_write(int s, uint32_t offset, uint32_t data, uint64_t cycle);
  bool strat_read(int s, uint32_t offset, uint32_t& data, uint32_t& mask);
  bool command(int window, uint32_t cmd);
  bool table_dec(int feed, int table, bool write, Window& w);
  bool table_book(int feed, bool write, Window& w);
  bool table_trg(int strat, int feed, int table, bool write, Window& w);
  bool table_risk(int strat, bool write, Window& w);
  bool table_txb(int port, int table, bool write, Window& w);

  // datapath
  void parse(const ModelFrame& frame);
  void schedule(uint64_t cycle, const Event& event);
  void handle(uint64_t cycle, const Event& event);
  void count_arrived(int feed, const PacketRef& packet, uint64_t cycle);
  void verdict_arrived(int feed, const PacketRef& packet, uint64_t cycle);
  void host_event(int feed, uint32_t offset, uint32_t data, uint32_t clear, uint64_t cycle);
  void settle(int feed, uint64_t cycle);
  void serve(int feed, int line, uint64_t cycle);
  bool check_gap(int feed, uint64_t cycle, bool timeout);
  void report(int feed, int cause, uint32_t first, uint32_t fin, uint64_t cycle);
  void new_cause(int feed, uint64_t cycle, uint64_t leg_from);
  void dead_check(int feed, uint64_t cycle);
  void drop_packet(int feed, const PacketRef& packet);
  uint64_t timer_expiry(int feed) const;
  int leg_stale(int feed, uint64_t read) const;
  void select(std::vector<std::vector<ModelOrder>>& fired, uint64_t at);
  int stale_state(int feed, uint64_t first, uint64_t last, uint64_t* queued = nullptr) const;
  void decode(int feed, const PacketRef& packet, uint32_t first_index, uint64_t cycle);
  void message(int feed, const PacketRef& packet, size_t start, size_t length, int type_index, uint32_t seq,
               uint64_t strobe);
  uint64_t decoder_cycle(const Packet& packet, size_t offset) const;
  void leg_write(int feed, const PacketRef& packet, size_t start, size_t length, int type_index, uint64_t strobe);
  PacketRef last_decoded(int feed, uint64_t cycle) const;
  const LegWrite* leg_seen(int feed, int instr, uint64_t cycle) const;
  static bool known_bad_at_select(const ModelFrame& frame, uint64_t read_latest);
  int bank_at(int strat, uint64_t cycle) const;
  int risk_check(const ModelOrder& order, uint64_t cycle) const;
  void risk(ModelOrder& order, uint64_t cycle);
  void build_frame(ModelOrder& order);

  Port port_[kPorts];
  bool port_reset_[kPorts] = {};
  Feed feed_[kFeeds];
  Strat strat_[kStrats];
  int sched_pointer_[kOrderPorts] = {};
  RiskSlot risk_[kRiskSlots];
  Session session_[kSessions];
  OrderPort oport_[kOrderPorts];
  Window window_[1 + kStrats];
  uint32_t fw_count_ = 0;
  uint32_t time_incr_ = 0x031A6032;
  std::multimap<std::pair<uint64_t, int>, Event> events_;  // (cycle, kind) -> event
  std::multiset<uint64_t> unhandled_;  // first byte of every message still queued
  RingConfig strat_ring_[kStrats];
  RingConfig session_ring_[kSessions];
  uint64_t now_ = 0;
  uint64_t done_ = 0;
  uint64_t host_cycle_ = 0;           // cycle of the register write being served
  std::set<int> refused_;
};
