// ============================================================================
// ut_model.h : transaction-level model of the whole path
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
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
constexpr int kUnitTxb = 16;

// reject reasons
enum Reason { kPass = 0, kRejQty = 1, kRejNotional = 2, kRejBand = 3, kRejExposure = 4,
              kRejPosition = 5, kRejBucket = 6, kRejKill = 7, kRejQueue = 8 };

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
};

// ----------------------------------------------------------------------------
// Orders as fired by the model
// ----------------------------------------------------------------------------
struct ModelOrder {
  int number = 0;
  int feed = 0;
  uint32_t msg_seq = 0;
  uint32_t packet_seq = 0;
  int frame_id = -1;
  size_t decide_offset = 0;           // payload offset of the deciding byte
  uint64_t decide_cycle = 0;
  bool held = false;                  // packet waited in an elastic buffer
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
};

struct ModelStats {
  uint64_t messages = 0;
  uint64_t packets = 0;
  uint64_t fires = 0;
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

  // feed side, called once a frame has ended at the pins
  void rx_frame(const ModelFrame& frame);

  // checker hooks
  void release(int risk_slot, uint32_t qty);
  void add_reject(int strat) { strat_[strat].rejects++; }
  bool port_in_reset(int port) const { return port_reset_[port]; }
  void order_sent(int strat, int port) {
    strat_[strat].orders++;
    port_[port].tx_frames++;
  }
  void session_advance(int session, uint32_t payload, bool aborted);
  // the frame expected on the wire when this order is the session's next
  std::vector<uint8_t> patch_session(const ModelOrder& order) const;
  struct Limits {
    uint32_t max_qty, kill, rate, depth;
    uint64_t notional;
  };
  Limits limits(int strat) const {
    const Strat& s = strat_[strat];
    return {s.max_qty, s.kill, s.bucket_rate, s.bucket_depth, uint64_t(s.notional_hi) << 32 | s.notional_lo};
  }

  std::vector<ModelOrder> orders;     // every fired order, passed or rejected
  std::vector<std::string> errors;    // set-up faults the model cannot predict through
  ModelStats stats;

 private:
  struct Port {
    uint32_t max_len = 1522, group = 0, udp = 0;
    uint32_t rx_frames = 0, rx_bad = 0, tx_frames = 0;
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
  struct BookEntry {
    bool known = false;
    uint32_t v[7] = {0, 0, 0, 0, 0, 0, 0};  // bid px, bid sz, ask px, ask sz, trd px, trd sz, seq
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
    uint64_t arrival = 0;
    uint64_t decode_start = 0;  // pin cycle at which the decoder starts it
  };
  struct Feed {
    uint32_t next_seq = 0, hole_timeout = 0, age_limit = 0;
    uint32_t oor = 0, msgs = 0, dups = 0;
    uint64_t busy_until = 0;
    Layout layout;
    Type type[32];
    std::map<int, BookEntry> book;
    std::map<int, ArmEntry> arm;
    std::vector<std::array<Slot, 2>> slot;  // way * rows + row
    std::vector<Packet> held[2];
  };
  struct Strat {
    uint32_t session = 0, weight = 1, row_base = 0, row_count = 0;
    uint32_t max_qty = 0, notional_lo = 0, notional_hi = 0, band = 0;
    uint32_t max_exposure = 0, max_position = 0, bucket_rate = 0, bucket_depth = 0, kill = 0;
    int requested = 0;
    std::vector<std::pair<uint64_t, int>> switches;  // request cycle, bank
    uint32_t orders = 0, rejects = 0, extra = 0, leg_miss = 0;
    uint64_t bucket_level = 0, bucket_cycle = 0;
  };
  struct RiskSlot {
    bool known = false;
    uint32_t exposure = 0;
    int32_t position = 0;
  };
  struct Session {
    bool known = false;
    uint32_t snd_nxt = 0, ack = 0, window = 0, clord = 0;
  };
  struct OrderPort {
    std::vector<std::array<uint8_t, 128>> tmpl;
    std::vector<uint8_t> tmpl_known;  // one bit per chunk
  };
  struct Window {
    Wide data;
    uint32_t index = 0, status = 0;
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
  void arbitrate(int feed, Packet& packet);
  void decode(int feed, const Packet& packet, uint32_t first_index, bool held);
  void message(int feed, const Packet& packet, size_t start, size_t length, int type_index, uint32_t seq,
               bool held);
  int bank_at(int strat, uint64_t cycle) const;
  void risk(ModelOrder& order, uint64_t cycle);
  void build_frame(ModelOrder& order);

  Port port_[kPorts];
  bool port_reset_[kPorts] = {};
  Feed feed_[kFeeds];
  Strat strat_[kStrats];
  RiskSlot risk_[kRiskSlots];
  Session session_[kSessions];
  OrderPort oport_[kOrderPorts];
  Window window_[1 + kStrats];
  uint32_t fw_count_ = 0;
  uint32_t time_incr_ = 0x031A6032;
};
