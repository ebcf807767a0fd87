// ============================================================================
// ut_sim.cpp : top-level harness for ut_top
// ============================================================================
#include <verilated.h>

#include <algorithm>
#include <array>
#include <csignal>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "Vut_top.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#include "ut_axil.h"
#include "ut_model.h"
#include "ut_pcap.h"
#include "ut_regcheck.h"
#include "ut_regs.h"
#include "ut_xgmii.h"

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
namespace {

constexpr double kClockPeriodNs = 3.103;
constexpr uint64_t kDrainQuietCycles = 400;
constexpr uint64_t kPollLimit = 20000;
constexpr int kReactionTarget = 16;
// A field whose last byte comes this many cycles after the instrument
// field's completes after the slot read.
constexpr uint64_t kSlotReadCycles = 3;
// An order granted just before its TTL runs out starts a few cycles later.
constexpr uint64_t kTtlSlack = 6;
// A kill takes queued orders, not one granted just before it.
constexpr uint64_t kKillSlack = 8;
// Orders of one strategy from two feeds whose deciding bytes are this close
// may reach the scheduler in either order, because the trigger stage that
// emits them depends on the field that decided.
constexpr uint64_t kFeedOrderWindow = 3;
// Cycles from the last FCS byte of a feed frame within which its verdict
// reaches every order that depends on it, and after which the outcome of
// an order with a bad verdict is settled.
constexpr uint64_t kVerdictSlack = 12;
// A bad verdict reaches the holders 1 to 8 cycles after the frame's last
// FCS byte, and an order is granted no earlier than 11 cycles after its
// deciding byte.
constexpr uint64_t kVerdictReach = 8;
constexpr uint64_t kEarliestGrant = 11;
constexpr uint64_t kOutcomeSettle = 300;
constexpr int kQueueDepth = 4;
// An order frame that starts this many cycles after a host frame reached its
// port buffer was granted after the host frame could compete.
constexpr uint64_t kGrantSlack = 8;
constexpr uint8_t kAdmin = UT_AXUSER_ADMIN;

// Longest frame an order port sends, with preamble, FCS and gap: a 128-byte
// host frame takes 152 bytes on the wire.
constexpr uint64_t kLongestFrameCycles = 38;
constexpr uint64_t kPortBusyMargin = 4;

// orders the reaction target leaves out, by class
constexpr const char* kExcludedPending = "held-pending-verdict";
constexpr const char* kExcludedHole = "held-hole";
constexpr const char* kExcludedDecoder = "held-decoder-busy";
constexpr const char* kExcludedHeldOther = "held-other";
constexpr const char* kExcludedPortBusy = "port-busy-4";
constexpr const char* kExcludedRingTail = "ring-tail";
constexpr const char* kExcludedThrottle = "throttle-share";
constexpr const char* kExcludedSoftReset = "soft-reset";
constexpr const char* kExcludedFeedPair = "feed-pair-wait";
constexpr const char* kExcludedRingError = "ring-error";
constexpr const char* kExcludedRecordQueue = "record-queue";

// Records of each session wait for the event master in a queue of this many.
constexpr uint64_t kRecordQueue = 4;

// The harness knows the block's clock from its reset to within a few
// cycles. Two stamps of one record are compared more closely, leaving only
// the rounding of the 16-bit cycle conversion.
constexpr double kStampSlackCycles = 4;
constexpr double kStampPairSlackCycles = 1;
// A grant decided before a session ring's error response may still start
// after it, behind the longest frame on its port.
constexpr uint64_t kHoldSlack = 2 + kLongestFrameCycles + 4;

// feed addressing of std.cfg, which gen:burst16 must match
constexpr uint32_t kStdGroup = 0xEF010101;
constexpr uint16_t kStdUdpPort = 30001;
constexpr int kStdInstruments = 576;

struct Options {
  std::string feed;
  std::string config;
  std::string pcap_out;
  std::string coverage_out;
  std::string name = "ut_sim";
  uint64_t seed = 1;
  double drop_a = 0.0;
  double drop_b = 0.0;
  double bad_a = 0.0;                 // feed frames with a corrupt FCS, per line
  double bad_b = 0.0;
  double rx_gap_rate = 0.0;
  double tx_gap_rate = 0.0;
  double axi_ready = 0.75;
  int packets = 1500;
  uint64_t max_cycles = 3000000;
  bool allow_queue_full = false;
  bool allow_no_orders = false;
  std::vector<std::string> reach;     // model cases the test must reach
  bool rx_aligned = false;
  bool verbose = false;
};

// per-packet timing of the two lines of a feed
struct Spread {
  int jitter = 0;          // lag of line B drawn from -jitter to jitter
  double bad_first = 0.0;  // chance that the leading copy gets a bad FCS
};

std::string hex32(uint32_t v) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", v);
  return text;
}

uint64_t number(const std::string& text) { return std::strtoull(text.c_str(), nullptr, 0); }

// A long run stopped with SIGTERM ends at the next cycle and still prints
// its figures, marked as a failure.
volatile std::sig_atomic_t stop_requested = 0;
void request_stop(int) { stop_requested = 1; }

// ----------------------------------------------------------------------------
// Pin access for both builds
// ----------------------------------------------------------------------------
template <std::size_t N>
void put_word(VlWide<N>& sig, int index, uint32_t value) {
  sig[index] = value;
}
template <std::size_t N>
uint32_t get_word(const VlWide<N>& sig, int index) {
  return sig[index];
}
template <typename T>
void put_bits(T& sig, int lsb, int width, uint64_t value) {
  uint64_t mask = ((width >= 64) ? ~0ull : ((1ull << width) - 1)) << lsb;
  sig = T((uint64_t(sig) & ~mask) | ((value << lsb) & mask));
}
template <typename T>
uint64_t get_bits(const T& sig, int lsb, int width) {
  return (uint64_t(sig) >> lsb) & ((1ull << width) - 1);
}
}  // namespace

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------
class Harness {
 public:
  explicit Harness(const Options& options);
  int run();

 private:
  // records
  struct DrivenFrame {
    int port;
    size_t payload_off;
    RxFrame frame;
    bool ghost = false;    // sent while rst_n was low
    bool ignored = false;  // sent while its port was in soft reset
    int previous = -1;     // frame before it on the same port
    int lag = 0;           // cycles line B was set behind line A (negative: A behind)
    bool spoiled = false;  // the leading copy, given a bad FCS on purpose
    bool after_loss = false;  // the packet before it was lost on this line
  };
  struct SeenFrame {
    int port;
    TxFrame frame;
  };
  using Step = std::function<bool()>;

  // cycle
  void tick();
  void drive_inputs();
  void sample_outputs();
  void hold_reset_checks();
  void setup_rx(int port);

  // stimulus
  void enqueue_packets(const std::vector<PcapPacket>& packets, const std::string& lines, uint64_t skew,
                       const std::map<int, int>& bad_fcs, const std::map<int, std::vector<int>>& gaps,
                       const std::map<int, int>& errors, const Spread& spread = Spread());
  void generate_burst16(int instruments, int packets, int most, int skew_max);
  void check_orders_pcap();
  int push_frame(int port, const std::vector<uint8_t>& bytes, uint64_t not_before, bool corrupt, int error_at,
                 const std::vector<int>& gaps, bool ghost = false);

  // host operations
  void access(bool write, uint32_t addr, uint32_t data, uint8_t user, int want_resp, bool compare,
              uint32_t want_value = 0, bool has_value = false);
  void table(int window, int unit, int table, uint32_t index, const Wide& data, bool write, bool load,
             int want_error);
  void poll_status(int window, uint8_t user, const std::string& what);
  bool load_script(const std::string& path);
  bool parse_line(const std::string& line);

  // checks
  void match_orders(bool final);
  void settle_verdicts(bool final);
  void final_reads();
  void close_orders(bool void_them);
  uint64_t first_decide(size_t order);
  uint64_t earliest_decide(size_t order);
  void fail(const std::string& text);
  bool quiet() const;

  Options opt_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vut_top> top_;
  Model model_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  bool in_reset_ = true;
  uint64_t reset_release_ = 0;
  std::vector<std::function<void()>> on_next_write_;
  bool port_reset_on_[kPorts] = {};
  uint64_t port_reset_effect_[kPorts] = {};
  std::vector<std::pair<uint64_t, uint64_t>> reset_spans_[kPorts];  // cycles each soft reset was in effect

  XgmiiDriver rx_[kPorts];
  XgmiiMonitor tx_[kPorts];
  AxilMaster axil_;
  AxilPins axil_pins_;
  AxilMaster axil_side_;  // read channel only, for a read beside a write
  AxilPins side_pins_;
  AxilPipe axil_pipe_;    // several accesses outstanding, for the register port cases
  AxilPins pipe_pins_;
  bool pipe_on_ = false;
  RegCheckHost regcheck_;
  size_t sent_seen_[kPorts] = {};
  size_t tx_seen_[kPorts] = {};
  uint64_t last_tx_activity_ = 0;
  uint64_t last_rx_activity_ = 0;
  int last_on_port_[kPorts];
  uint64_t tail_moved_[kSessions] = {};  // last host write of a session ring's tail
  bool lost_last_[kPorts] = {};

  std::vector<DrivenFrame> driven_;
  std::multimap<uint64_t, ModelFrame> to_model_;
  std::map<std::vector<uint8_t>, std::vector<int>> copies_;  // payload -> frame ids
  std::vector<SeenFrame> seen_;
  size_t matched_orders_ = 0;
  std::vector<char> order_done_;
  struct Sent {
    bool on_wire = false, aborted = false;
    uint64_t start = 0, end = 0;
    uint32_t tcp_seq = 0, clord = 0;  // numbers the frame carried or would have carried
  };
  std::vector<Sent> sent_;
  std::vector<int> open_[kOrderPorts];
  size_t orders_indexed_ = 0;
  size_t bad_indexed_ = 0;
  std::vector<size_t> bad_open_;
  uint64_t horizon_ = 0;
  // Frames that start before this cycle can be matched, because the model
  // has fired every message that can decide them.
  uint64_t fired_until() const { return std::min(horizon_, model_.done()); }
  size_t seen_tried_ = ~size_t(0), orders_tried_ = 0;
  std::vector<uint64_t> decide_cache_, earliest_cache_;
  std::vector<uint64_t> port_last_end_;

  // host streams
  struct HostFrame {
    std::vector<uint8_t> bytes;
    int port = 0;
    int session = -1;
    bool retx = false;
    uint64_t taken = 0;  // last beat accepted from s_axis
  };
  struct HostRx {
    std::vector<uint8_t> bytes;
    bool good = true;
  };
  void drive_host_tx();
  void sample_host_streams();
  bool take_host_frame(const SeenFrame& seen);
  void check_host_rx(uint64_t min_drops);
  std::deque<HostFrame> host_out_;
  size_t host_beat_ = 0;
  std::deque<HostFrame> host_wait_[kPorts];
  struct Grant {
    uint64_t start = 0, taken = 0;
    bool host = false;
  };
  std::vector<Grant> port_grants_[kPorts];  // frames on the wire, in order
  std::vector<HostRx> host_rx_want_[kPorts], host_rx_seen_[kPorts];
  std::vector<uint8_t> host_rx_bytes_;
  int host_rx_user_ = -1;
  bool host_rx_on_ = false;
  uint64_t host_rx_hold_until_ = 0;
  uint64_t host_frames_sent_ = 0, host_pcap_frames_ = 0;
  uint64_t host_rx_last_beat_ = 0;

  // scheduler figures
  void check_share(int order_port, size_t from, size_t count, double tolerance, const std::string& label);
  void check_sched(int order_port, const std::vector<int>& queued, size_t from, size_t count, int64_t tolerance,
                   const std::string& label);
  std::vector<int> wire_strats_[kOrderPorts];
  std::vector<uint64_t> wire_starts_[kOrderPorts];
  uint64_t pulse_latency_ = 0;        // register write, first cycle driven to first response
  std::vector<uint64_t> session_starts_[kSessions], strat_starts_[kStrats];
  void check_bucket(const std::string& what, const std::vector<uint64_t>& starts, uint32_t rate, uint32_t depth,
                    double tolerance);
  uint32_t strat_ttl(int strat) {
    uint32_t ttl = 0, mask = 0;
    model_.axil_read(UT_REG_STRAT(strat, UT_SR_TTL), kAdmin, ttl, mask);
    return ttl & UT_SR_TTL_MASK;
  }
  std::vector<std::pair<uint64_t, std::string>> phases_;
  uint64_t strat_last_end_[kStrats] = {};
  std::map<std::string, std::vector<int>> phase_reaction_;

  struct Bucket {
    uint64_t level = 0, cycle = 0;
  };
  Bucket bucket_[kStrats];
  std::map<int, uint32_t> next_seq_;

  // sequence invariant from the wire alone
  struct WireSession {
    bool known = false;
    uint32_t next = 0;
    uint64_t last_good = 0;
    uint32_t last_length = 0;
  };
  struct WireHost {
    std::vector<uint8_t> bytes;
    int session = -1;
    bool retx = false;
  };
  void wire_sequence(bool final);
  void wire_frame(int port, const TxFrame& frame);
  std::string wire_name(int port, const std::vector<uint8_t>& bytes);
  std::deque<TxFrame> wire_queue_[kPorts];
  std::map<int, WireSession> wire_sessions_;
  struct WireTuple {
    std::set<int> sessions;
    int latest = -1;
  };
  std::map<std::string, WireTuple> wire_tuple_session_;
  size_t wire_orders_known_ = 0;
  std::vector<uint32_t> wire_rewrites_[kSessions];      // SND_NXT values the host wrote
  std::deque<WireHost> wire_host_[kPorts];
  uint64_t wire_checked_ = 0, wire_based_ = 0, wire_aborted_ = 0, wire_retx_seen_ = 0;
  bool wire_failed_ = false;
  std::deque<Step> steps_;
  std::vector<std::function<void()>> watchers_;
  Wide staging_[1 + kStrats];
  bool staging_valid_[1 + kStrats] = {};
  int expect_resp_ = 0;
  uint32_t expect_data_ = 0, expect_mask_ = 0;
  uint32_t expect_open_ = 0;          // the read may exceed the model's value by this much

  // event master slave side: host memory with the rings
  struct Burst {
    int id = 0;
    uint64_t addr = 0;
    int len = 0, size = 0, burst = 0;
    uint64_t accepted = 0;
  };
  struct Response {
    uint64_t ready = 0;
    int id = 0, resp = 0;
    int session = -1;                 // session ring of a failed write
  };
  struct Record {
    uint64_t cycle = 0;
    std::array<uint8_t, 64> bytes{};
    uint32_t word(int i) const {
      return uint32_t(bytes[4 * i]) | uint32_t(bytes[4 * i + 1]) << 8 | uint32_t(bytes[4 * i + 2]) << 16 |
             uint32_t(bytes[4 * i + 3]) << 24;
    }
  };
  struct RingSeen {
    uint64_t head = 0;                // index of the next record
    bool was_full = false;
    std::vector<Record> records;      // last write of each index
    std::vector<uint64_t> writes;     // address cycle of every write, failed ones too
    uint64_t restart = kNever;        // first failed record, written again after the clear
    std::set<uint64_t> failed;        // failed records not yet written again
    // records the host may read: none past a failed one
    uint64_t readable() const { return failed.empty() ? head : *failed.begin(); }
  };
  struct SessionFrame {
    int strat = 0, kind = 0;
    bool tcp = true;
    uint32_t seq = 0, clord = 0, length = 0, price = 0, qty = 0;
    bool aborted = false;
    uint64_t start = 0;               // Start character on the pins
    uint64_t end = 0;                 // last cycle on the pins
    int order = -1;                   // model order, -1 for a host frame
  };
  // the host memory answers SLVERR to one write into a session ring
  struct MemoryError {
    int session = 0;
    uint64_t write = 0;               // counted from 1
    uint64_t delay = 0;               // cycles to the response, 0 for the usual 2 to 20
  };
  struct RingChecks {
    bool fields = false;              // every field of every record
    bool exact = false;               // one record per order event, nothing dropped
    bool stale = false;               // and one gap and one stale record per stale cause
    bool replaced = false;            // sent records may be replaced by newer ones of their strategy and port
    int early = 0;                    // least session records of frames aborted before their Start
  };
  void axi_drive();
  void axi_sample();
  void ring_record(const Burst& burst, const Record& record, bool error);
  void check_rings(const RingChecks& checks);
  int early_order(int session, size_t index, const Record& record);
  std::map<std::pair<int, size_t>, int> early_records_;  // session record -> order
  void check_stamp(const std::string& what, uint64_t stamp, uint64_t cycle);
  void check_stamps(const std::string& what, uint64_t rx, uint64_t rx_cycle, uint64_t tx, uint64_t tx_cycle);
  uint64_t rx_start(int frame_id) const;
  std::vector<MemoryError> memory_errors_;
  uint64_t memory_delay_ = 0;         // cycles to the response of each of the next delayed writes
  uint64_t memory_delayed_ = 0;       // writes still to be answered that late
  std::vector<uint64_t> ring_errors_[kSessions];     // error responses taken
  std::vector<uint64_t> ring_clears_[kSessions];     // RING_STATUS writes clearing bit 1, accepted
  std::vector<uint64_t> clear_responses_[kSessions]; // and their responses
  std::vector<uint64_t> off_responses_[kSessions];   // responses of RING_STATUS writes clearing the enable
  // A session ring turned off discards the records not yet written, so its
  // head stays where it was and the records go on from there once the ring
  // is on again.
  struct RingOff {
    uint64_t off = 0, on = kNever;    // accepted cycles of the writes clearing and setting the enable
    uint64_t kept = 0;                // records written and kept
  };
  std::vector<RingOff> ring_off_[kSessions];
  void session_ring_switched(int session, bool on, uint64_t at);
  std::vector<SessionFrame> recorded_frames(int session) const;
  // First address cycle of every new record of a session ring, for the
  // record queue hold, counted from each enable of the ring.
  struct RingOn {
    uint64_t on = 0;                  // accepted cycle of the enabling write
    size_t shown = 0;                 // records shown before it
  };
  std::vector<RingOn> ring_on_[kSessions];
  std::vector<uint64_t> shown_[kSessions];
  uint64_t shown_next_[kSessions] = {};
  bool aw_shown_ = false;
  void record_shown(uint64_t addr);
  uint64_t record_taken_by(int session, uint64_t decide, uint64_t start);
  // host memory takes no address or data beat from stall_from_ to stall_until_
  uint64_t stall_from_ = 0, stall_until_ = 0;
  std::vector<char> may_abort_;       // dropped for a bad verdict, or aborted after the grant
  std::vector<char> early_;           // aborted before its Start, seen in its session ring
  std::vector<std::vector<int>> strat_late_;  // per strategy, late-failed orders
  bool clock_steered_ = false;        // a TIME_INCR or TIME_ADJUST write was accepted
  std::deque<Burst> aw_waiting_;
  std::deque<Record> w_done_;
  std::vector<uint8_t> w_data_;
  int w_beats_ = 0;
  std::deque<Response> b_queue_;
  int bursts_open_ = 0;
  std::map<int, RingSeen> strat_seen_, session_seen_;
  std::vector<SessionFrame> session_frames_[kSessions];
  std::vector<std::vector<int>> strat_sent_;    // per strategy, sent orders in order
  std::vector<std::vector<int>> strat_aborted_;  // per strategy, orders cut on the wire
  uint64_t records_ = 0;

  std::vector<std::string> failures_;
  std::string orders_pcap_;
  uint64_t generated_[kFeeds] = {};
  uint32_t gen_seq_ = 0;
  bool lost_on_both_ = false;
  int reaction_max_ = 0;
  int reaction_all_max_ = 0;
  // orders whose delivered copy's deciding byte came after the other copy's
  bool delivery_failed_ = false;
  size_t later_copy_orders_ = 0;
  int later_copy_worst_ = 0;
  struct PathWorst {
    int reaction = -1;
    size_t orders = 0;
    std::string pattern;
  };
  std::map<std::string, PathWorst> path_worst_;
  struct ClassWorst {
    int reaction = -1;
    int64_t bound = 0;
    size_t orders = 0;
    int64_t margin = INT64_MIN;       // largest start minus bound
    std::string pattern;
  };
  std::map<std::string, ClassWorst> excluded_worst_;
  size_t excluded_flagged_ = 0;
  size_t later_identical_ = 0;
  uint64_t later_way_ = 0;          // orders sent as a way behind the first of their strategy      // frames given to a later identical order within its own bound
  struct OrderWait {
    const char* name;
    uint64_t release;
  };
  struct WaitBound {
    std::vector<OrderWait> waits;
    uint64_t release = 0, ahead = 0, port_wait = 0, stalls = 0;
  };
  WaitBound order_waits(const ModelOrder& order, size_t index, int port, uint64_t start, uint64_t decide);
  bool within_bound(const ModelOrder& order, size_t index, int port, uint64_t start);

  // waits the target leaves out, and what bounds them
  struct PortFrame {
    uint64_t start = 0, end = 0;
  };
  std::vector<PortFrame> port_frames_[kPorts];
  std::vector<uint64_t> tx_stalls_[kPorts];
  std::vector<uint64_t> tail_writes_[kSessions];
  struct Replay {
    uint64_t level = 0, cycle = 0;
    bool seen = false;
  };
  Replay session_replay_[kSessions], share_replay_[kStrats];
  void port_frame(int port, uint64_t start, uint64_t end);
  uint64_t stalls_between(int port, uint64_t from, uint64_t to) const;
  uint64_t bucket_release(Replay& replay, uint32_t rate, uint32_t depth) const;
  void bucket_take(Replay& replay, uint64_t start, uint32_t rate, uint32_t depth);
  void order_buckets_take(const ModelOrder& order, uint64_t start);
  bool reaction_failed_ = false;
  std::string reaction_pattern(const ModelOrder& order, int copy, uint64_t decide, uint64_t start);
  uint64_t orders_sent_ = 0, orders_queue_rejected_ = 0, orders_aborted_ = 0, orders_void_ = 0;
  uint64_t orders_optional_ = 0;  // fired against a CLEAR in flight and not sent
  uint64_t orders_bad_dropped_ = 0, orders_late_failed_ = 0, orders_killed_ = 0, orders_ttl_ = 0;
  // Orders with a bad verdict that the wire never carried, where the
  // verdict's timing leaves the outcome open: never fired, rejected with
  // reason 10, or aborted after the grant.
  struct Unsure {
    uint32_t orders = 0, may_vanish = 0, may_abort = 0;
  };
  Unsure unsure_[kStrats];
  void read_unsure(int strat);
  PcapWriter pcap_out_;
};

Harness::Harness(const Options& options) : opt_(options), rng_(options.seed) {
  context_.reset(new VerilatedContext);
  context_->randReset(2);
  context_->randSeed(int(options.seed & 0x7FFFFFFF));
  context_->assertOn(false);
  top_.reset(new Vut_top(context_.get()));
  for (int p = 0; p < kPorts; p++) {
    setup_rx(p);
    tx_[p].setup(rng_, opt_.tx_gap_rate);
  }
  port_last_end_.assign(kPorts, 0);
  regcheck_.step = [this](std::function<bool()> step) { steps_.push_back(step); };
  regcheck_.cycle = [this]() { return cycle_; };
  regcheck_.fail = [this](const std::string& text) { fail(text); };
  regcheck_.random = [this]() { return uint32_t(rng_()); };
  regcheck_.pipe = &axil_pipe_;
  for (int& id : last_on_port_) id = -1;
  if (!opt_.pcap_out.empty()) {
    if (!pcap_out_.open(opt_.pcap_out)) fail("cannot write " + opt_.pcap_out);
    orders_pcap_ = opt_.pcap_out;
  }
}

// With --rx-aligned every receive port has the same gap phase, so frames
// pushed for one cycle start and stay in step across ports.
void Harness::setup_rx(int port) {
  rx_[port] = XgmiiDriver();
  rx_[port].setup(rng_, opt_.rx_gap_rate);
  if (opt_.rx_aligned) rx_[port].gaps().set_phase(int(cycle_ % kPcsGapPeriod));
}

void Harness::fail(const std::string& text) {
  if (failures_.size() < 400) std::fprintf(stderr, "[%s] cycle %llu: %s\n", opt_.name.c_str(),
                                          (unsigned long long)cycle_, text.c_str());
  failures_.push_back(text);
}

// ----------------------------------------------------------------------------
// One clock cycle
// ----------------------------------------------------------------------------
void Harness::drive_inputs() {
  // receive lanes, Idle on order ports
  for (int p = 0; p < kPorts; p++) {
    uint32_t data = 0x07070707;
    uint8_t control = 0xF;
    bool valid = true;
    rx_[p].step(cycle_, data, control, valid);
    put_word(top_->xgmii_rxd, p, data);
    put_bits(top_->xgmii_rxc, 4 * p, 4, control);
    put_bits(top_->xgmii_rx_valid, p, 1, valid);
    if (valid && !(data == 0x07070707 && control == 0xF)) last_rx_activity_ = cycle_;
    bool ready = tx_[p].ready_now();
    put_bits(top_->xgmii_tx_ready, p, 1, ready);
    if (!ready && p >= kFeedPorts) tx_stalls_[p].push_back(cycle_);
  }

  // register port
  axil_.drive(cycle_, axil_pins_);
  axil_side_.drive(cycle_, side_pins_);
  if (!axil_side_.idle()) {
    axil_pins_.arvalid = side_pins_.arvalid;
    axil_pins_.araddr = side_pins_.araddr;
    axil_pins_.aruser = side_pins_.aruser;
    axil_pins_.rready = side_pins_.rready;
  }
  axil_pipe_.drive(cycle_, pipe_pins_);
  pipe_on_ = !axil_pipe_.idle();
  if (pipe_on_) {
    if (!axil_.idle() || !axil_side_.idle()) fail("register port driven by two masters at once");
    axil_pins_ = pipe_pins_;
  }
  if (!top_->rst_n) axil_pins_ = AxilPins();
  top_->s_axil_awvalid = axil_pins_.awvalid;
  top_->s_axil_awaddr = axil_pins_.awaddr;
  top_->s_axil_awuser = axil_pins_.awuser;
  top_->s_axil_wvalid = axil_pins_.wvalid;
  top_->s_axil_wdata = axil_pins_.wdata;
  top_->s_axil_wstrb = axil_pins_.wstrb;
  top_->s_axil_bready = axil_pins_.bready;
  top_->s_axil_arvalid = axil_pins_.arvalid;
  top_->s_axil_araddr = axil_pins_.araddr;
  top_->s_axil_aruser = axil_pins_.aruser;
  top_->s_axil_rready = axil_pins_.rready;

  // event master slave side and host streams, with backpressure
  axi_drive();
  top_->m_axis_tready = cycle_ < host_rx_hold_until_ ? 0 : (rng_() & 1);
  drive_host_tx();
}

// Beats carry frame byte 8i+j in tdata bits 8j+7:8j, and every beat of a
// frame carries its sideband.
void Harness::drive_host_tx() {
  top_->s_axis_tvalid = 0;
  top_->s_axis_tdata = 0;
  top_->s_axis_tkeep = 0;
  top_->s_axis_tlast = 0;
  top_->s_axis_tuser = 0;
  if (host_out_.empty() || !top_->rst_n) return;
  const HostFrame& frame = host_out_.front();
  size_t at = host_beat_ * 8;
  uint64_t data = 0;
  uint8_t keep = 0;
  for (size_t j = 0; j < 8 && at + j < frame.bytes.size(); j++) {
    data |= uint64_t(frame.bytes[at + j]) << (8 * j);
    keep |= uint8_t(1u << j);
  }
  uint16_t user = frame.session >= 0 ? uint16_t(frame.session | 1 << 4 | int(frame.retx) << 5)
                                     : uint16_t(frame.port << 8);
  top_->s_axis_tvalid = 1;
  top_->s_axis_tdata = data;
  top_->s_axis_tkeep = keep;
  top_->s_axis_tlast = at + 8 >= frame.bytes.size();
  top_->s_axis_tuser = user;
}

void Harness::sample_host_streams() {
  // frames taken from the host
  if (top_->s_axis_tvalid && top_->s_axis_tready && !host_out_.empty()) {
    HostFrame& frame = host_out_.front();
    host_beat_++;
    if (host_beat_ * 8 >= frame.bytes.size()) {
      model_.host_taken(frame.port, frame.bytes.size());
      frame.taken = cycle_;
      if (frame.bytes.size() <= kHostFrameMax) {
        host_wait_[frame.port].push_back(frame);
        wire_host_[frame.port].push_back({frame.bytes, frame.session, frame.retx});
      }
      host_out_.pop_front();
      host_beat_ = 0;
    }
  }

  // frames delivered to the host
  if (top_->m_axis_tvalid) host_rx_last_beat_ = cycle_;
  if (top_->m_axis_tvalid && top_->m_axis_tready) {
    int user = int(top_->m_axis_tuser);
    if (host_rx_bytes_.empty()) host_rx_user_ = user;
    else if (user != host_rx_user_)
      fail("m_axis tuser " + std::to_string(user) + " inside a frame that began with " + std::to_string(host_rx_user_));
    uint64_t data = top_->m_axis_tdata;
    uint8_t keep = uint8_t(top_->m_axis_tkeep);
    for (int j = 0; j < 8; j++)
      if (keep >> j & 1) host_rx_bytes_.push_back(uint8_t(data >> (8 * j)));
    if (top_->m_axis_tlast) {
      int port = host_rx_user_ & 7;
      HostRx rx;
      rx.bytes.swap(host_rx_bytes_);
      rx.good = (host_rx_user_ >> 3) & 1;
      if (port < kPorts) host_rx_seen_[port].push_back(rx);
      else fail("m_axis frame with port " + std::to_string(port));
    }
  }
}

void Harness::sample_outputs() {
  // outputs mean nothing before the first clock edges of the power-up reset
  if (cycle_ < 2) return;

  // event master and host streams
  axi_sample();
  sample_host_streams();

  if (in_reset_) hold_reset_checks();

  // transmit lanes
  for (int p = 0; p < kPorts; p++) {
    uint32_t data = get_word(top_->xgmii_txd, p);
    uint8_t control = uint8_t(get_bits(top_->xgmii_txc, 4 * p, 4));
    // A frame cut by the soft reset ends with Error and Terminate in its
    // first cycles, and the port sends only Idle after that. This check does
    // not time the Error itself.
    if (port_reset_on_[p] && cycle_ >= port_reset_effect_[p] + 3 && !(data == 0x07070707 && control == 0xF))
      fail("port " + std::to_string(p) + " transmits " + hex32(data) + "/" + std::to_string(control) +
           " during its soft reset, in effect from cycle " + std::to_string(port_reset_effect_[p]));
    if (!(data == 0x07070707 && control == 0xF)) last_tx_activity_ = cycle_;
    tx_[p].sample(cycle_, data, control);
    for (; tx_seen_[p] < tx_[p].frames.size(); tx_seen_[p]++) {
      const TxFrame& frame = tx_[p].frames[tx_seen_[p]];
      if (opt_.verbose)
        std::printf("port %d transmits %zu bytes from cycle %llu to %llu%s\n", p, frame.bytes.size(),
                    (unsigned long long)frame.start_cycle, (unsigned long long)frame.end_cycle,
                    frame.aborted ? ", cut" : "");
      if (p < kFeedPorts) {
        if (!take_host_frame({p, frame})) fail("frame sent on feed port " + std::to_string(p) + " is no host frame");
        continue;
      }
      wire_queue_[p].push_back(frame);
      seen_.push_back({p, frame});
    }
    for (const std::string& fault : tx_[p].faults) fail("port " + std::to_string(p) + ": " + fault);
    tx_[p].faults.clear();
  }

  // register port handshakes
  AxilSeen seen;
  seen.awready = top_->s_axil_awready;
  seen.wready = top_->s_axil_wready;
  seen.bvalid = top_->s_axil_bvalid;
  seen.bresp = top_->s_axil_bresp;
  seen.arready = top_->s_axil_arready;
  seen.rvalid = top_->s_axil_rvalid;
  seen.rresp = top_->s_axil_rresp;
  seen.rdata = top_->s_axil_rdata;
  axil_.on_response = [this](const AxilAccess& a, int resp, uint64_t at) {
    if (a.write && resp == kOkay) model_.write_response(a.addr, at);
    // a held session is released by the response of its tail write
    uint32_t offset = a.addr >> UT_WINDOW_SHIFT == 0 ? a.addr : ~0u;
    if (a.write && resp == kOkay && offset >= UT_REG_SESS_BASE && offset < UT_REG_SESS(kSessions, 0) &&
        offset % UT_SESS_STRIDE == UT_SE_RING_TAIL)
      tail_writes_[(offset - UT_REG_SESS_BASE) / UT_SESS_STRIDE].push_back(at);
    // and a session held by a write error by the response of its clear
    if (a.write && resp == kOkay && offset >= UT_REG_SESS_BASE && offset < UT_REG_SESS(kSessions, 0) &&
        offset % UT_SESS_STRIDE == UT_SE_RING_STATUS && (a.data & UT_RG_ERROR))
      clear_responses_[(offset - UT_REG_SESS_BASE) / UT_SESS_STRIDE].push_back(at);
    // or by the response of the write that turns its ring off
    if (a.write && resp == kOkay && offset >= UT_REG_SESS_BASE && offset < UT_REG_SESS(kSessions, 0) &&
        offset % UT_SESS_STRIDE == UT_SE_RING_STATUS && !(a.data & UT_RG_ENABLE))
      off_responses_[(offset - UT_REG_SESS_BASE) / UT_SESS_STRIDE].push_back(at);
    if (opt_.verbose && a.write && (a.addr & (UT_WINDOW_SIZE - 1)) < UT_REG_STRAT_BASE)
      std::printf("write %s %s response at cycle %llu\n", hex32(a.addr).c_str(), hex32(a.data).c_str(),
                  (unsigned long long)at);
  };
  auto on_accept = [this](const AxilAccess& a, uint64_t at) {
    if (a.write) {
      uint32_t rewrites[kSessions];
      bool ring_on[kSessions];
      for (int k = 0; k < kSessions; k++) {
        rewrites[k] = model_.session_rewrites(k);
        ring_on[k] = model_.session_ring(k).enabled();
      }
      expect_resp_ = model_.axil_write(a.addr, a.data, a.strb, a.user, at);
      for (int k = 0; k < kSessions; k++)
        if (model_.session_ring(k).enabled() != ring_on[k]) session_ring_switched(k, !ring_on[k], at);
      for (int k = 0; k < kSessions; k++)
        if (model_.session_rewrites(k) != rewrites[k])
          wire_rewrites_[k].assign(1, model_.session_snd_nxt(k));
      if (opt_.verbose && (a.addr & (UT_WINDOW_SIZE - 1)) < UT_REG_STRAT_BASE)
        std::printf("write %s %s accepted at cycle %llu\n", hex32(a.addr).c_str(), hex32(a.data).c_str(),
                    (unsigned long long)at);
      if (expect_resp_ == kOkay && (a.addr & ~3u) == UT_REG_PORT_RESET) {
        for (int p = 0; p < kPorts; p++) {
          bool on = model_.port_in_reset(p);
          if (on && !port_reset_on_[p]) {
            port_reset_effect_[p] = at + 1;
            reset_spans_[p].push_back({at + 1, ~0ull});
          }
          if (!on && port_reset_on_[p]) reset_spans_[p].back().second = at + 1;
          port_reset_on_[p] = on;
        }
      }
      uint32_t offset = a.addr >> UT_WINDOW_SHIFT == 0 ? a.addr : ~0u;
      bool session_reg = offset >= UT_REG_SESS_BASE && offset < UT_REG_SESS(kSessions, 0);
      bool strat_reg = offset >= UT_REG_STRAT_BASE && offset < UT_REG_STRAT(kStrats, 0);
      if (session_reg && offset % UT_SESS_STRIDE == UT_SE_RING_TAIL) {
        tail_moved_[(offset - UT_REG_SESS_BASE) / UT_SESS_STRIDE] = at;
      }
      if (session_reg && offset % UT_SESS_STRIDE == UT_SE_RING_STATUS && (a.data & UT_RG_ERROR))
        ring_clears_[(offset - UT_REG_SESS_BASE) / UT_SESS_STRIDE].push_back(at);
      if (offset == UT_REG_TIME(UT_TR_INCR) || offset == UT_REG_TIME(UT_TR_ADJUST_HI)) clock_steered_ = true;
      if (session_reg && offset % UT_SESS_STRIDE <= UT_SE_DEPTH)
        session_replay_[(offset - UT_REG_SESS_BASE) / UT_SESS_STRIDE] = Replay{0, at, false};
      if (strat_reg && (offset % UT_STRAT_STRIDE == UT_SR_SHARE_RATE || offset % UT_STRAT_STRIDE == UT_SR_SHARE_DEPTH))
        share_replay_[(offset - UT_REG_STRAT_BASE) / UT_STRAT_STRIDE] = Replay{0, at, false};
      std::vector<std::function<void()>> hooks;
      hooks.swap(on_next_write_);
      for (auto& hook : hooks) hook();
    } else {
      expect_resp_ = model_.axil_read(a.addr, a.user, expect_data_, expect_mask_);
      expect_open_ = model_.read_open(a.addr, a.user);
    }
  };
  axil_.observe(cycle_, seen, on_accept);
  axil_side_.observe(cycle_, seen, on_accept);
  if (pipe_on_) axil_pipe_.observe(cycle_, seen, on_accept, axil_.on_response);
  for (const std::string& fault : axil_pipe_.faults) fail("register port: " + fault);
  axil_pipe_.faults.clear();

  // Frames that have left the receive pins go to the model in the order they
  // started, once no earlier frame is still arriving on another port.
  uint64_t oldest_open = ~0ull;
  for (int p = 0; p < kPorts; p++) {
    for (; sent_seen_[p] < rx_[p].sent.size(); sent_seen_[p]++) {
      const RxSent& sent = rx_[p].sent[sent_seen_[p]];
      const DrivenFrame& driven = driven_[size_t(sent.id)];
      if (driven.ghost) continue;
      ModelFrame frame;
      frame.port = p;
      frame.id = sent.id;
      frame.bytes = driven.frame.bytes;
      frame.bad = driven.frame.corrupt_fcs || driven.frame.error_at >= 0;
      RxSent timing = sent;
      frame.cycle_of = [timing](size_t offset) { return timing.byte_cycle(offset); };
      to_model_.insert({sent.start_cycle, frame});
    }
    uint64_t start;
    if (rx_[p].in_frame(start)) oldest_open = std::min(oldest_open, start);
  }
  while (!to_model_.empty() && to_model_.begin()->first < oldest_open) {
    const ModelFrame& frame = to_model_.begin()->second;
    if (model_.port_in_reset(frame.port)) driven_[size_t(frame.id)].ignored = true;
    if (opt_.verbose)
      std::printf("frame %d on port %d to the model at cycle %llu, started %llu, ended %llu%s%s\n", frame.id,
                  frame.port, (unsigned long long)cycle_, (unsigned long long)frame.cycle_of(0),
                  (unsigned long long)frame.cycle_of(frame.bytes.size() + 4), frame.bad ? " (bad)" : "",
                  model_.port_in_reset(frame.port) ? " (port in soft reset)" : "");
    model_.rx_frame(frame);
    to_model_.erase(to_model_.begin());
  }
  uint64_t horizon = cycle_;
  for (const auto& waiting : to_model_) horizon = std::min(horizon, waiting.first);
  horizon = std::min(horizon, oldest_open);
  if (horizon > horizon_) {
    horizon_ = horizon;
    model_.advance(horizon_);
  }

  wire_sequence(false);

  // orders on the wire are matched once the model has every order decided
  // before their Start
  if (!seen_.empty() && (seen_.size() != seen_tried_ || model_.orders.size() != orders_tried_ ||
                         cycle_ % 64 == 0)) {
    seen_tried_ = seen_.size();
    orders_tried_ = model_.orders.size();
    match_orders(false);
  }
  if (cycle_ % 64 == 0) settle_verdicts(false);
}

void Harness::hold_reset_checks() {
  if (top_->s_axil_awready || top_->s_axil_wready || top_->s_axil_arready)
    fail("AXI4-Lite ready asserted during reset");
  for (int p = 0; p < kPorts; p++) {
    if (get_word(top_->xgmii_txd, p) != 0x07070707 || get_bits(top_->xgmii_txc, 4 * p, 4) != 0xF)
      fail("transmit lanes of port " + std::to_string(p) + " not Idle during reset");
  }
}

void Harness::tick() {
  drive_inputs();
  top_->clk = 0;
  top_->eval();
  sample_outputs();
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);
  cycle_++;
}

// ----------------------------------------------------------------------------
// Receive stimulus
// ----------------------------------------------------------------------------
int Harness::push_frame(int port, const std::vector<uint8_t>& bytes, uint64_t not_before, bool corrupt,
                        int error_at, const std::vector<int>& gaps, bool ghost) {
  DrivenFrame driven;
  driven.port = port;
  driven.ghost = ghost;
  size_t l3 = (bytes.size() > 14 && bytes[12] == 0x81 && bytes[13] == 0x00) ? 18 : 14;
  driven.payload_off = l3 + 28;
  driven.frame.bytes = bytes;
  driven.frame.not_before = not_before;
  driven.frame.corrupt_fcs = corrupt;
  driven.frame.error_at = error_at;
  driven.frame.gap_before = gaps;
  driven.frame.id = int(driven_.size());
  driven.previous = last_on_port_[port];
  last_on_port_[port] = driven.frame.id;
  if (bytes.size() > driven.payload_off) {
    std::vector<uint8_t> key(1, uint8_t(port / 2));
    key.insert(key.end(), bytes.begin() + long(driven.payload_off), bytes.end());
    copies_[key].push_back(driven.frame.id);
  }
  rx_[port].push(driven.frame);
  driven_.push_back(driven);
  if (host_rx_on_ && !ghost && model_.rx_path(port, bytes) == 1) {
    HostRx want;
    want.bytes = bytes;
    want.good = !corrupt && error_at < 0 && bytes.size() >= 60;
    host_rx_want_[port].push_back(want);
  }
  return driven.frame.id;
}

// With a spread, line B of each packet lags line A by a lag drawn from
// -jitter to jitter, so either line may lead, and the leading copy may be
// given a bad FCS while the other copy is kept whole.
void Harness::enqueue_packets(const std::vector<PcapPacket>& packets, const std::string& lines, uint64_t skew,
                              const std::map<int, int>& bad_fcs, const std::map<int, std::vector<int>>& gaps,
                              const std::map<int, int>& errors, const Spread& spread) {
  uint64_t base_time = packets.empty() ? 0 : packets.front().time_ns;
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  for (size_t i = 0; i < packets.size(); i++) {
    uint64_t at = cycle_ + uint64_t(double(packets[i].time_ns - base_time) / kClockPeriodNs);
    int index = int(i);
    std::vector<int> gap_list = gaps.count(index) ? gaps.at(index) : std::vector<int>();
    int error_at = errors.count(index) ? errors.at(index) : -1;
    int corrupt_lines = bad_fcs.count(index) ? bad_fcs.at(index) : 0;
    int lag = 0;
    if (spread.jitter > 0) lag = int(rng_() % uint64_t(2 * spread.jitter + 1)) - spread.jitter;
    bool spoil = spread.bad_first > 0.0 && chance(rng_) < spread.bad_first;
    int lost = 0, carried = 0;
    for (char line : lines) {
      int port = line == 'a' ? 0 : line == 'b' ? 1 : line == 'c' ? 2 : 3;
      if (port >= kFeedPorts) continue;
      carried++;
      bool line_b = port % 2 != 0;
      bool both = lines.find(char('a' + (port ^ 1))) != std::string::npos;
      bool leads = line_b == (lag < 0);
      bool spoiled = spoil && both && leads;
      bool spared = spoil && both && !leads;
      double drop = line_b ? opt_.drop_b : opt_.drop_a;
      double bad = line_b ? opt_.bad_b : opt_.bad_a;
      if (!spared && drop > 0.0 && chance(rng_) < drop) {
        if (opt_.verbose) std::printf("packet %zu dropped on port %d\n", i, port);
        lost_last_[port] = true;
        lost++;
        continue;
      }
      bool corrupt = ((corrupt_lines >> (port % 2)) & 1) || spoiled || (!spared && bad > 0.0 && chance(rng_) < bad);
      if (corrupt) lost++;
      if (corrupt && opt_.verbose)
        std::printf("frame %zu on port %d gets a corrupt FCS\n", driven_.size(), port);
      uint64_t delay = line_b ? skew + uint64_t(std::max(0, lag)) : uint64_t(std::max(0, -lag));
      int id = push_frame(port, packets[i].data, at + delay, corrupt, error_at, gap_list);
      driven_[size_t(id)].lag = lag;
      driven_[size_t(id)].spoiled = spoiled;
      driven_[size_t(id)].after_loss = lost_last_[port];
      lost_last_[port] = false;
    }
    if (carried > 0 && lost == carried) lost_on_both_ = true;
  }
}

// Ethernet, IPv4 and UDP around a feed payload
static std::vector<uint8_t> udp_frame(const std::vector<uint8_t>& payload, uint32_t group, uint16_t port) {
  std::vector<uint8_t> frame = {0x01, 0x00, 0x5E, uint8_t((group >> 16) & 0x7F), uint8_t(group >> 8), uint8_t(group),
                                0x02, 0x00, 0x00, 0x00, 0x00, 0x01, 0x08, 0x00};
  size_t ip_len = 28 + payload.size();
  uint8_t ip[20] = {0x45, 0, uint8_t(ip_len >> 8), uint8_t(ip_len), 0, 0, 0x40, 0, 64, 17, 0, 0,
                    10, 0, 0, 1, uint8_t(group >> 24), uint8_t(group >> 16), uint8_t(group >> 8), uint8_t(group)};
  uint32_t sum = 0;
  for (int i = 0; i < 20; i += 2) sum += uint32_t(ip[i]) << 8 | ip[i + 1];
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  ip[10] = uint8_t(~sum >> 8);
  ip[11] = uint8_t(~sum);
  frame.insert(frame.end(), ip, ip + 20);
  size_t udp_len = 8 + payload.size();
  uint8_t udp[8] = {0x75, 0x30, uint8_t(port >> 8), uint8_t(port), uint8_t(udp_len >> 8), uint8_t(udp_len), 0, 0};
  frame.insert(frame.end(), udp, udp + 8);
  frame.insert(frame.end(), payload.begin(), payload.end());
  while (frame.size() < 60) frame.push_back(0);
  return frame;
}

// Back-to-back Layout A packets of 16-byte quotes and trades at line rate,
// from one message a packet up to `most`
void Harness::generate_burst16(int instruments, int packet_count, int most, int skew_max) {
  uint32_t seq = gen_seq_;
  std::uniform_int_distribution<int> messages(1, std::max(1, most));
  std::uniform_int_distribution<int> instrument(0, instruments - 1);
  std::uniform_int_distribution<int> size(0, 65535);
  std::uniform_int_distribution<int> move(-40, 40);
  std::vector<PcapPacket> packets[kFeeds];
  for (int n = 0; n < packet_count; n++) {
    // a third of the packets hold one message, the highest packet rate
    int count = (rng_() % 3 == 0) ? 1 : messages(rng_);
    std::vector<uint8_t> payload(16, 0);
    for (int i = 0; i < 4; i++) payload[4 + i] = uint8_t(seq >> (8 * i));
    payload[8] = uint8_t(count);
    payload[9] = uint8_t(count >> 8);
    for (int m = 0; m < count; m++) {
      uint8_t msg[16] = {};
      int instr = instrument(rng_);
      bool quote = (rng_() & 1) != 0;
      msg[0] = 16;
      msg[1] = quote ? 0x51 : 0x54;
      msg[2] = uint8_t(instr);
      msg[3] = uint8_t(instr >> 8);
      int32_t price = 10000 + move(rng_);
      for (int i = 0; i < 4; i++) msg[4 + i] = uint8_t(uint32_t(price) >> (8 * i));
      uint32_t amount = uint32_t(size(rng_));
      if (quote) {
        int32_t ask = price + 5 + (move(rng_) & 15);
        msg[8] = uint8_t(amount);
        msg[9] = uint8_t(amount >> 8);
        for (int i = 0; i < 4; i++) msg[10 + i] = uint8_t(uint32_t(ask) >> (8 * i));
        uint32_t ask_size = uint32_t(size(rng_));
        msg[14] = uint8_t(ask_size);
        msg[15] = uint8_t(ask_size >> 8);
      } else {
        for (int i = 0; i < 4; i++) msg[8 + i] = uint8_t(amount >> (8 * i));
        for (int i = 0; i < 4; i++) msg[12 + i] = uint8_t(rng_());
      }
      payload.insert(payload.end(), msg, msg + 16);
    }
    seq += uint32_t(count);

    for (int f = 0; f < kFeeds; f++) {
      PcapPacket packet;
      packet.data = udp_frame(payload, kStdGroup + uint32_t(f), uint16_t(kStdUdpPort + f));
      packets[f].push_back(packet);
    }
  }
  for (int f = 0; f < kFeeds; f++) generated_[f] += seq - gen_seq_;
  gen_seq_ = seq;

  // line B lags line A, each feed by its own amount
  for (int f = 0; f < kFeeds; f++) {
    uint64_t skew = rng_() % uint64_t(skew_max);
    enqueue_packets(packets[f], f == 0 ? "ab" : "cd", skew, {}, {}, {});
  }
}

// Every order frame written to the pcap must pass tshark's IPv4 and TCP
// checksum checks.
void Harness::check_orders_pcap() {
  pcap_out_.close();
  std::string command = "tshark -r '" + orders_pcap_ +
                        "' -o ip.check_checksum:TRUE -o tcp.check_checksum:TRUE -T fields "
                        "-e ip.checksum.status -e tcp.checksum.status 2>/dev/null";
  FILE* pipe = popen(command.c_str(), "r");
  if (!pipe) {
    fail("cannot run tshark");
    return;
  }
  char line[256];
  uint64_t frames = 0, bad = 0;
  while (std::fgets(line, sizeof line, pipe)) {
    frames++;
    std::string text(line);
    if (text != "1\t1\n") {
      if (bad++ < 5) fail("tshark on " + orders_pcap_ + ": " + text.substr(0, text.find('\n')));
    }
  }
  int status = pclose(pipe);
  if (status != 0) fail("tshark on " + orders_pcap_ + " exited with status " + std::to_string(status));
  if (frames != orders_sent_ + host_pcap_frames_)
    fail("tshark read " + std::to_string(frames) + " frames from " + orders_pcap_ + ", " +
         std::to_string(orders_sent_) + " orders and " + std::to_string(host_pcap_frames_) +
         " host TCP frames were sent");
  std::printf("tshark: %llu order frames, %llu with a bad checksum\n", (unsigned long long)frames,
              (unsigned long long)bad);
}

// ----------------------------------------------------------------------------
// Scheduler shares and buckets
// ----------------------------------------------------------------------------
// No frame may start without a whole frame in the bucket, taking the bucket
// as full at the first frame. The rate over the run must also reach the
// programmed rate within the tolerance, so the run must saturate it.
void Harness::check_bucket(const std::string& what, const std::vector<uint64_t>& starts, uint32_t rate,
                           uint32_t depth, double tolerance) {
  if (starts.size() < 2 || rate == 0 || depth == 0) {
    fail(what + ": " + std::to_string(starts.size()) + " frames, rate " + std::to_string(rate) + ", depth " +
         std::to_string(depth) + ", nothing to check");
    return;
  }
  uint64_t full = uint64_t(depth) << UT_RATE_FRAC_BITS;
  uint64_t level = full;
  size_t over = 0;
  for (size_t i = 0; i < starts.size(); i++) {
    if (i > 0) level = std::min(full, level + uint64_t(rate) * (starts[i] - starts[i - 1]));
    if (level < UT_RATE_ONE) {
      if (over++ < 5) fail(what + ": frame " + std::to_string(i) + " at cycle " + std::to_string(starts[i]) +
                           " starts with " + std::to_string(level) + "/65536 frames in the bucket");
      level = UT_RATE_ONE;
    }
    level -= UT_RATE_ONE;
  }
  // the first depth frames may go at once
  size_t skip = std::min(starts.size() - 1, size_t(depth));
  double span = double(starts.back() - starts[skip]);
  double achieved = span > 0 ? double(starts.size() - 1 - skip) / span : 0.0;
  double target = double(rate) / 65536.0;
  double deviation = std::abs(achieved - target) / target * 100.0;
  std::printf("%s: %zu frames, rate %.3f frames per 1000 cycles, target %.3f, deviation %.2f %%\n", what.c_str(),
              starts.size(), achieved * 1000, target * 1000, deviation);
  if (deviation > tolerance)
    fail(what + ": rate deviates by " + std::to_string(deviation) + " %, limit " + std::to_string(tolerance) + " %");
}
// Frames [from, from + count) of the port, per strategy, against the share
// its weight gives among every strategy that sent on the port.
void Harness::check_share(int order_port, size_t from, size_t count, double tolerance, const std::string& label) {
  const std::vector<int>& wire = wire_strats_[size_t(order_port)];
  if (wire.size() < from + count) {
    fail(label + ": " + std::to_string(wire.size()) + " frames on order port " + std::to_string(order_port) +
         ", the window needs " + std::to_string(from + count));
    return;
  }
  std::vector<uint64_t> sent(kStrats, 0);
  std::vector<char> present(kStrats, 0);
  for (size_t i = from; i < from + count; i++) sent[size_t(wire[i])]++;
  for (int st : wire) present[size_t(st)] = 1;
  double weights = 0;
  std::vector<double> weight(kStrats, 0);
  for (int st = 0; st < kStrats; st++) {
    if (!present[size_t(st)]) continue;
    uint32_t w = 0, mask = 0;
    model_.axil_read(UT_REG_STRAT(st, UT_SR_WEIGHT), kAdmin, w, mask);
    weight[size_t(st)] = double(std::min(4u, std::max(1u, w & 7)));
    weights += weight[size_t(st)];
  }
  double worst = 0;
  for (int st = 0; st < kStrats; st++) {
    if (!present[size_t(st)]) continue;
    double want = weight[size_t(st)] / weights;
    double got = double(sent[size_t(st)]) / double(count);
    double deviation = std::abs(got - want) / want * 100.0;
    worst = std::max(worst, deviation);
    std::printf("%s: strategy %d weight %.0f sent %llu, share %.4f, target %.4f, deviation %.2f %%\n", label.c_str(),
                st, weight[size_t(st)], (unsigned long long)sent[size_t(st)], got, want, deviation);
  }
  std::printf("%s max deviation %.2f %% over %zu grants\n", label.c_str(), worst, count);
  if (worst > tolerance)
    fail(label + ": max deviation " + std::to_string(worst) + " % over the limit of " + std::to_string(tolerance) + " %");
}

// Grants [from, from + count) of a port whose listed strategies keep an order
// queued, against the model's deficit round robin with the weight in force at
// each decision. The grants before the window bring the model to the port's
// state. Every WEIGHT write answered inside the window is placed against its
// nearest decision, and the cycle before, the cycle of and the cycle after a
// decision must each be reached.
void Harness::check_sched(int order_port, const std::vector<int>& queued, size_t from, size_t count,
                          int64_t tolerance, const std::string& label) {
  const std::vector<int>& wire = wire_strats_[size_t(order_port)];
  const std::vector<uint64_t>& starts = wire_starts_[size_t(order_port)];
  if (from == 0 || count == 0 || wire.size() < from + count) {
    fail(label + ": " + std::to_string(wire.size()) + " frames on order port " + std::to_string(order_port) +
         ", the window needs " + std::to_string(from + count) + " after at least one");
    return;
  }

  // The port must send back to back with its PCS always ready, so that every
  // decision is made in the cycle kDecisionToStart before its Start.
  int line = kFeedPorts + order_port;
  for (uint64_t stall : tx_stalls_[line]) {
    if (stall + kDecisionToStart + 1 >= starts[from - 1] && stall <= starts[from + count - 1]) {
      fail(label + ": transmit PCS gap in cycle " + std::to_string(stall) + " inside the window");
      return;
    }
  }
  uint64_t period = starts[from] - starts[from - 1];
  for (size_t i = from; i < from + count; i++) {
    if (starts[i] - starts[i - 1] != period) {
      fail(label + ": frame " + std::to_string(i) + " starts " + std::to_string(starts[i] - starts[i - 1]) +
           " cycles after the one before, the window runs at " + std::to_string(period));
      return;
    }
  }

  std::vector<int64_t> sent(kStrats, 0), want(kStrats, 0);
  std::map<std::string, std::vector<int64_t>> phase_sent, phase_want;
  std::vector<std::string> phase_order;
  std::vector<uint64_t> decisions;
  size_t differ = 0, first_differ = 0;
  int first_model = -1;
  for (size_t i = 0; i < from + count; i++) {
    uint64_t decision = starts[i] - kDecisionToStart;
    int winner = model_.sched_decide(order_port, decision, queued, i < from ? wire[i] : -1);
    if (i < from) continue;
    if (winner < 0) {
      fail(label + ": the model has no strategy to grant at cycle " + std::to_string(decision));
      return;
    }
    decisions.push_back(decision);
    if (opt_.verbose)
      std::printf("%s: grant %zu decided in cycle %llu, strategy %d, model %d, weights %u and %u\n", label.c_str(),
                  i, (unsigned long long)decision, wire[i], winner, model_.weight_at(0, decision),
                  model_.weight_at(1, decision));
    sent[size_t(wire[i])]++;
    want[size_t(winner)]++;
    std::string phase;
    for (const auto& mark : phases_)
      if (mark.first <= decision) phase = mark.second;
    if (!phase_sent.count(phase)) {
      phase_order.push_back(phase);
      phase_sent[phase].assign(kStrats, 0);
      phase_want[phase].assign(kStrats, 0);
    }
    phase_sent[phase][size_t(wire[i])]++;
    phase_want[phase][size_t(winner)]++;
    if (winner != wire[i] && differ++ == 0) {
      first_differ = i;
      first_model = winner;
    }
  }

  if (opt_.verbose)
    for (int st : queued)
      for (uint64_t response : model_.weight_responses(st))
        std::printf("%s: WEIGHT of strategy %d answered in cycle %llu\n", label.c_str(), st,
                    (unsigned long long)response);

  // placement of the WEIGHT writes against the decisions
  int64_t placed[3] = {0, 0, 0};
  for (int st : queued) {
    for (uint64_t response : model_.weight_responses(st)) {
      if (response + 1 < decisions.front() || response > decisions.back() + 1) continue;
      auto next = std::lower_bound(decisions.begin(), decisions.end(), response);
      if (next != decisions.end() && *next - response <= 1) placed[1 - (*next - response)]++;
      if (next != decisions.begin() && response - *(next - 1) == 1) placed[2]++;
    }
  }
  std::printf("%s: %zu grants from cycle %llu, period %llu, WEIGHT responses a cycle before %lld, in %lld and a "
              "cycle after %lld decisions\n",
              label.c_str(), count, (unsigned long long)starts[from], (unsigned long long)period,
              (long long)placed[0], (long long)placed[1], (long long)placed[2]);
  for (int i = 0; i < 3; i++)
    if (placed[i] == 0)
      fail(label + ": no WEIGHT response " + (i == 0 ? "a cycle before" : i == 1 ? "in" : "a cycle after") +
           " a decision cycle");

  int64_t worst = 0;
  for (const std::string& phase : phase_order) {
    if (phase.empty()) continue;
    std::string line = label + ": phase " + phase;
    int64_t grants = 0;
    for (int st = 0; st < kStrats; st++) grants += phase_sent[phase][size_t(st)];
    for (int st : queued) {
      int64_t difference = phase_sent[phase][size_t(st)] - phase_want[phase][size_t(st)];
      worst = std::max(worst, difference < 0 ? -difference : difference);
      line += ", strategy " + std::to_string(st) + " sent " + std::to_string(phase_sent[phase][size_t(st)]) +
              " model " + std::to_string(phase_want[phase][size_t(st)]);
    }
    std::printf("%s of %lld grants\n", line.c_str(), (long long)grants);
  }
  for (int st : queued) {
    int64_t difference = sent[size_t(st)] - want[size_t(st)];
    worst = std::max(worst, difference < 0 ? -difference : difference);
    std::printf("%s: strategy %d sent %lld, share %.4f, model %lld, share %.4f\n", label.c_str(), st,
                (long long)sent[size_t(st)], double(sent[size_t(st)]) / double(count), (long long)want[size_t(st)],
                double(want[size_t(st)]) / double(count));
  }
  if (differ)
    std::printf("%s: %zu grants differ from the model's, the first is grant %zu (strategy %d, model %d) at "
                "cycle %llu\n",
                label.c_str(), differ, first_differ, wire[first_differ], first_model,
                (unsigned long long)starts[first_differ]);
  if (worst > tolerance)
    fail(label + ": a strategy's grants differ from the model's by " + std::to_string(worst) + ", limit " +
         std::to_string(tolerance));
}

// ----------------------------------------------------------------------------
// Host frames
// ----------------------------------------------------------------------------
// A frame on the wire that is its port's next host frame. Session frames are
// checked against the model's patching, and the session moves on past them.
bool Harness::take_host_frame(const SeenFrame& seen) {
  std::deque<HostFrame>& waiting = host_wait_[seen.port];
  if (waiting.empty()) return false;
  const HostFrame host = waiting.front();
  const TxFrame& frame = seen.frame;
  bool on_session = host.session >= 0;
  std::vector<uint8_t> want = on_session ? model_.patch_host(host.session, host.bytes, host.retx, false) : host.bytes;
  if (!frame.aborted && frame.bytes.size() != want.size()) return false;
  size_t compare = std::min(frame.bytes.size(), want.size());
  for (size_t b = 0; b < compare; b++) {
    bool patched = b == 18 || b == 19 || b == 24 || b == 25 || (b >= 38 && b < 42) || b == 50 || b == 51;
    if (!(on_session && patched) && frame.bytes[b] != want[b]) return false;
  }
  waiting.pop_front();
  if (opt_.verbose)
    std::printf("host frame of %zu bytes on port %d session %d%s at %llu\n", host.bytes.size(), seen.port,
                host.session, host.retx ? " (retransmission)" : "", (unsigned long long)frame.start_cycle);

  std::string where = "port " + std::to_string(seen.port) + " host frame at cycle " + std::to_string(frame.start_cycle);
  auto field = [](const std::vector<uint8_t>& bytes, size_t at, int width) {
    uint32_t value = 0;
    for (int i = 0; i < width; i++) value = value << 8 | (at + i < bytes.size() ? bytes[at + i] : 0);
    return value;
  };
  if (!frame.problem.empty()) fail(where + ": " + frame.problem);
  if (frame.aborted) {
    bool in_reset = false;
    for (const auto& span : reset_spans_[seen.port])
      if (span.first <= frame.end_cycle && span.second >= frame.start_cycle) in_reset = true;
    if (!in_reset) fail(where + ": ended with an Error character outside a soft reset");
  } else {
    if (!frame.fcs_ok) fail(where + ": bad FCS");
    if (frame.bytes != want)
      fail(where + ": IPv4 ident " + hex32(field(frame.bytes, 18, 2)) + " checksum " + hex32(field(frame.bytes, 24, 2)) +
           " TCP sequence " + hex32(field(frame.bytes, 38, 4)) + " checksum " + hex32(field(frame.bytes, 50, 2)) +
           ", model " + hex32(field(want, 18, 2)) + " " + hex32(field(want, 24, 2)) + " " + hex32(field(want, 38, 4)) +
           " " + hex32(field(want, 50, 2)));
  }

  if (on_session) {
    uint32_t payload = 0;
    model_.patch_host(host.session, host.bytes, host.retx, !frame.aborted, &payload);
    bool tcp = want.size() >= 54 && want[12] == 0x08 && want[13] == 0x00 && want[23] == 6;
    uint32_t tcp_seq = field(frame.bytes, 38, 4);
    if (tcp && !host.retx && !frame.aborted) {
      auto next = next_seq_.find(host.session);
      if (next != next_seq_.end() && next->second != tcp_seq)
        fail(where + ": session " + std::to_string(host.session) + " sequence " + hex32(tcp_seq) + " after " +
             hex32(next->second));
      next_seq_[host.session] = tcp_seq + payload;
    }
    if (tcp && host.retx && next_seq_.count(host.session) && int32_t(tcp_seq - next_seq_[host.session]) >= 0)
      fail(where + ": retransmission at " + hex32(tcp_seq) + " is not below SND_NXT " +
           hex32(next_seq_[host.session]));
    SessionFrame record;
    record.kind = host.retx ? 2 : 1;
    record.tcp = tcp;
    record.seq = tcp ? field(want, 38, 4) : 0;
    record.length = payload;
    record.aborted = frame.aborted;
    record.start = frame.start_cycle;
    record.end = frame.end_cycle;
    session_frames_[host.session].push_back(record);
    if (tcp && !frame.aborted && pcap_out_.is_open()) {
      pcap_out_.write(uint64_t(double(frame.start_cycle) * kClockPeriodNs), frame.bytes);
      host_pcap_frames_++;
    }
  }
  if (!frame.aborted) model_.host_sent(seen.port);
  port_grants_[seen.port].push_back({frame.start_cycle, host.taken, true});
  host_frames_sent_++;
  port_last_end_[size_t(seen.port)] = std::max(port_last_end_[size_t(seen.port)], frame.end_cycle);
  port_frame(seen.port, frame.start_cycle, frame.end_cycle);
  if (on_session) {
    uint32_t rate = 0, depth = 0, mask = 0;
    model_.axil_read(UT_REG_SESS(host.session, UT_SE_RATE), kAdmin, rate, mask);
    model_.axil_read(UT_REG_SESS(host.session, UT_SE_DEPTH), kAdmin, depth, mask);
    bucket_take(session_replay_[host.session], frame.start_cycle, rate, depth & UT_SE_DEPTH_MASK);
  }
  return true;
}

// ----------------------------------------------------------------------------
// Sequence invariant on the wire
// ----------------------------------------------------------------------------
// Sessions are told apart from the stimulus alone: a host frame by the
// tuser it was queued with, an order by the four-tuple of its template, which
// the fired orders tie to a session.
std::string Harness::wire_name(int port, const std::vector<uint8_t>& b) {
  char text[96];
  std::snprintf(text, sizeof text, "port %d %u.%u.%u.%u:%u > %u.%u.%u.%u:%u", port, b[26], b[27], b[28], b[29],
                unsigned(b[34] << 8 | b[35]), b[30], b[31], b[32], b[33], unsigned(b[36] << 8 | b[37]));
  return text;
}

// Every good TCP frame of a session carries the number that follows the
// previous good frame of the session, and a frame cut with Error carries the
// number that the next good frame reuses. Retransmissions the host queued
// keep their own number, and a value the host wrote to SND_NXT starts afresh.
void Harness::wire_sequence(bool final) {
  for (; wire_orders_known_ < model_.orders.size(); wire_orders_known_++) {
    const ModelOrder& order = model_.orders[wire_orders_known_];
    if (order.frame.size() < 38) continue;
    std::string tuple(order.frame.begin() + 26, order.frame.begin() + 38);
    tuple += char(kFeedPorts + order.order_port);
    WireTuple& known = wire_tuple_session_[tuple];
    known.sessions.insert(order.session);
    known.latest = order.session;
  }

  for (int port = kFeedPorts; port < kPorts; port++) {
    std::deque<TxFrame>& queue = wire_queue_[port];
    while (!queue.empty() && (final || queue.front().start_cycle < fired_until())) {
      TxFrame frame = queue.front();
      queue.pop_front();
      wire_frame(port, frame);
    }
  }
}

void Harness::wire_frame(int port, const TxFrame& frame) {
  const std::vector<uint8_t>& b = frame.bytes;
  auto padded_equal = [&](const std::vector<uint8_t>& host, const std::function<bool(size_t)>& skip) {
    size_t size = std::max(host.size(), size_t(60));
    if (frame.aborted ? b.size() > size : b.size() != size) return false;
    for (size_t i = 0; i < b.size(); i++)
      if (!skip(i) && b[i] != (i < host.size() ? host[i] : 0)) return false;
    return true;
  };

  // host frames, in the order the port took them
  int session = -1;
  bool retx = false;
  std::deque<WireHost>& hosts = wire_host_[port];
  for (auto it = hosts.begin(); it != hosts.end(); ++it) {
    bool on_session = it->session >= 0;
    bool keep_seq = it->retx;
    auto patched = [&](size_t i) {
      if (!on_session) return false;
      return i == 18 || i == 19 || i == 24 || i == 25 || i == 50 || i == 51 || (!keep_seq && i >= 38 && i < 42);
    };
    if (!padded_equal(it->bytes, patched)) continue;
    session = it->session;
    retx = it->retx;
    hosts.erase(it);
    if (session < 0) return;
    break;
  }

  if (b.size() < 42 || b[12] != 0x08 || b[13] != 0x00 || b[14] != 0x45 || b[23] != 6) return;
  if (!frame.aborted && !frame.fcs_ok) return;
  uint32_t seq = uint32_t(b[38]) << 24 | uint32_t(b[39]) << 16 | uint32_t(b[40]) << 8 | b[41];
  if (retx) {
    wire_retx_seen_++;
    return;
  }
  if (session < 0) {
    std::string tuple(b.begin() + 26, b.begin() + 38);
    tuple += char(port);
    auto known = wire_tuple_session_.find(tuple);
    if (known == wire_tuple_session_.end()) {
      if (!frame.aborted)
        fail("sequence invariant: " + wire_name(port, b) + " frame at cycle " + std::to_string(frame.start_cycle) +
             " belongs to no session that a fired order or a host frame names");
      return;
    }
    // A template that strategies on several sessions fire belongs to the
    // session whose next number the frame carries, else to the latest.
    session = known->second.latest;
    if (known->second.sessions.size() > 1)
      for (int candidate : known->second.sessions) {
        const WireSession& state = wire_sessions_[candidate];
        const std::vector<uint32_t>& rewrites = wire_rewrites_[candidate];
        if ((state.known && state.next == seq) || std::find(rewrites.begin(), rewrites.end(), seq) != rewrites.end())
          session = candidate;
      }
  }

  uint32_t length = 0;
  if (b.size() >= 54) {
    uint32_t ip_total = uint32_t(b[16]) << 8 | b[17];
    uint32_t header = 20 + 4 * uint32_t(b[46] >> 4);
    length = ip_total > header ? ip_total - header : 0;
  }
  WireSession& state = wire_sessions_[session];
  std::vector<uint32_t>& rewrites = wire_rewrites_[session];
  auto rewritten = std::find(rewrites.begin(), rewrites.end(), seq);
  bool matches = state.known && state.next == seq;
  if (rewritten != rewrites.end()) {
    // the host set SND_NXT to this value
    rewrites.erase(rewritten);
    matches = true;
  }
  if (!state.known && !matches) {
    // first frame of a session whose SND_NXT the host never wrote
    if (frame.aborted) return;
    wire_based_++;
  } else if (!matches) {
    std::string text = "sequence invariant: session " + std::to_string(session) + " (" + wire_name(port, b) +
                       ") frame at cycle " + std::to_string(frame.start_cycle) + (frame.aborted ? ", cut," : "") +
                       " carries TCP sequence " + hex32(seq) + ", expected " + hex32(state.next) +
                       " after the good frame at cycle " + std::to_string(state.last_good) + " with payload " +
                       std::to_string(state.last_length);
    if (!wire_failed_) text = "first violation of the " + text;
    wire_failed_ = true;
    fail(text);
  } else if (!frame.aborted) {
    wire_checked_++;
  }
  if (frame.aborted) {
    wire_aborted_++;
    if (!state.known) {
      state.known = true;
      state.next = seq;
    }
    return;
  }
  state.known = true;
  state.next = seq + length;
  state.last_good = frame.start_cycle;
  state.last_length = length;
}

// Every host-path frame reaches m_axis whole and in order with its port and
// verdict, or is dropped and counted in RX_DROP.
void Harness::check_host_rx(uint64_t min_drops) {
  uint64_t total_dropped = 0;
  for (int p = 0; p < kPorts; p++) {
    const std::vector<HostRx>& want = host_rx_want_[p];
    const std::vector<HostRx>& seen = host_rx_seen_[p];
    size_t next = 0, delivered = 0;
    for (size_t i = 0; i < seen.size(); i++) {
      const HostRx& rx = seen[i];
      size_t from = next;
      auto same = [&](const HostRx& w) {
        size_t size = rx.bytes.size();
        if (size != w.bytes.size() && size != w.bytes.size() + 4) return false;
        return std::equal(w.bytes.begin(), w.bytes.end(), rx.bytes.begin());
      };
      while (next < want.size() && !same(want[next])) next++;
      if (next == want.size()) {
        fail("port " + std::to_string(p) + " m_axis frame " + std::to_string(i) + " of " +
             std::to_string(rx.bytes.size()) + " bytes is no host-path frame of the port, in order");
        next = from;
        continue;
      }
      if (rx.good != want[next].good)
        fail("port " + std::to_string(p) + " m_axis frame " + std::to_string(i) + " with verdict " +
             std::to_string(rx.good) + ", expected " + std::to_string(want[next].good));
      next++;
      delivered++;
    }
    if (!want.empty() && delivered == 0)
      fail("port " + std::to_string(p) + ": none of " + std::to_string(want.size()) + " host-path frames reached m_axis");
    uint32_t dropped = uint32_t(want.size() - delivered);
    std::printf("port %d host path: %zu frames, %zu delivered, %u dropped\n", p, want.size(), delivered, dropped);
    access(false, UT_REG_PORT(p, UT_PR_RX_DROP), 0, kAdmin, kOkay, false, dropped, true);
    total_dropped += dropped;
  }
  if (total_dropped < min_drops)
    fail("host path dropped " + std::to_string(total_dropped) + " frames, the stall should drop at least " +
         std::to_string(min_drops));
}

// ----------------------------------------------------------------------------
// Event master: host memory
// ----------------------------------------------------------------------------
// Ready signals are random, and a write response comes 2 to 20 cycles after
// the burst is complete, or later behind a delayed one.
void Harness::axi_drive() {
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  top_->m_axi_awready = chance(rng_) < opt_.axi_ready;
  top_->m_axi_wready = chance(rng_) < opt_.axi_ready;
  if (cycle_ >= stall_from_ && cycle_ < stall_until_) {
    top_->m_axi_awready = 0;
    top_->m_axi_wready = 0;
  }
  bool respond = !b_queue_.empty() && b_queue_.front().ready <= cycle_;
  top_->m_axi_bvalid = respond;
  top_->m_axi_bid = respond ? b_queue_.front().id : 0;
  top_->m_axi_bresp = respond ? b_queue_.front().resp : 0;
}

void Harness::axi_sample() {
  if (in_reset_) {
    if (top_->m_axi_awvalid || top_->m_axi_wvalid) fail("event master active during reset");
    return;
  }
  bool any_ring = false;
  for (int st = 0; st < kStrats; st++) any_ring = any_ring || model_.strat_ring(st).enabled();
  for (int k = 0; k < kSessions; k++) any_ring = any_ring || model_.session_ring(k).enabled();
  if ((top_->m_axi_awvalid || top_->m_axi_wvalid) && !any_ring && records_ == 0)
    fail("event master active with no ring enabled");

  // write response taken, and a failed session record holds its session
  if (top_->m_axi_bvalid && top_->m_axi_bready) {
    const Response& response = b_queue_.front();
    if (response.session >= 0) {
      model_.session_ring(response.session).status |= UT_RG_ERROR;
      ring_errors_[response.session].push_back(cycle_);
    }
    b_queue_.pop_front();
    bursts_open_--;
  }

  if (top_->m_axi_awvalid && !aw_shown_) {
    aw_shown_ = true;
    record_shown(top_->m_axi_awaddr);
  }
  if (top_->m_axi_awvalid && top_->m_axi_awready) {
    aw_shown_ = false;
    Burst burst;
    burst.id = top_->m_axi_awid;
    burst.addr = top_->m_axi_awaddr;
    burst.len = top_->m_axi_awlen;
    burst.size = top_->m_axi_awsize;
    burst.burst = top_->m_axi_awburst;
    burst.accepted = cycle_;
    if (burst.len != 3 || burst.size != 4 || burst.burst != 1 || (burst.addr & 0x3F))
      fail("event burst at " + hex32(uint32_t(burst.addr)) + " with awlen " + std::to_string(burst.len) +
           ", awsize " + std::to_string(burst.size) + ", awburst " + std::to_string(burst.burst));
    aw_waiting_.push_back(burst);
    if (++bursts_open_ > 4) fail("more than four event bursts outstanding");
  }

  if (top_->m_axi_wvalid && top_->m_axi_wready) {
    for (int i = 0; i < 4; i++) {
      uint32_t word = top_->m_axi_wdata[i];
      for (int b = 0; b < 4; b++) w_data_.push_back(uint8_t(word >> (8 * b)));
    }
    if (top_->m_axi_wstrb != 0xFFFF) fail("event write beat with wstrb " + hex32(top_->m_axi_wstrb));
    w_beats_++;
    bool last = top_->m_axi_wlast;
    if (last != (w_beats_ == 4)) fail("event write wlast on beat " + std::to_string(w_beats_));
    if (last || w_beats_ == 4) {
      Record record;
      record.cycle = cycle_;
      for (size_t i = 0; i < 64 && i < w_data_.size(); i++) record.bytes[i] = w_data_[i];
      w_done_.push_back(record);
      w_data_.clear();
      w_beats_ = 0;
    }
  }

  // data may come before its address
  while (!aw_waiting_.empty() && !w_done_.empty()) {
    Burst burst = aw_waiting_.front();
    Record record = w_done_.front();
    aw_waiting_.pop_front();
    w_done_.pop_front();
    Response response{cycle_ + 2 + rng_() % 19, burst.id, kOkay};
    if (memory_delayed_) {
      memory_delayed_--;
      response.ready = cycle_ + memory_delay_;
    }
    for (int k = 0; k < kSessions; k++) {
      RingConfig& ring = model_.session_ring(k);
      if (!ring.holds(burst.addr)) continue;
      uint64_t write = session_seen_[k].writes.size() + 1;
      for (const MemoryError& error : memory_errors_) {
        if (error.session != k || error.write != write) continue;
        response.session = k;
        if (error.delay) response.ready = cycle_ + error.delay;
      }
    }
    if (response.session >= 0) response.resp = kSlvErr;
    b_queue_.push_back(response);
    records_++;
    ring_record(burst, record, response.session >= 0);
  }
}

// The event master shows a record's address only once it has taken the
// record from its session's queue. A record shown at the slot of one that
// waits to be written again is not new.
void Harness::record_shown(uint64_t addr) {
  for (int k = 0; k < kSessions; k++) {
    const RingConfig& ring = model_.session_ring(k);
    uint64_t records = ring.records();
    if (!ring.holds(addr)) continue;
    uint64_t slot = (addr - ring.base()) / 64;
    const RingSeen& seen = session_seen_[k];
    if (seen.restart != kNever && (slot - seen.restart) % records < seen.head - seen.restart) return;
    if (slot != shown_next_[k] % records) return;
    if (opt_.verbose)
      std::printf("session %d record %llu shown at cycle %llu\n", k, (unsigned long long)shown_next_[k],
                  (unsigned long long)cycle_);
    shown_[k].push_back(cycle_);
    shown_next_[k]++;
    return;
  }
}

// A record must land at the ring's next slot with the phase of its pass.
// After a failed write the session ring goes on from the failed slot, and
// every record written there again must hold the bytes of its first write.
void Harness::ring_record(const Burst& burst, const Record& record, bool error) {
  uint64_t addr = burst.addr;
  auto place = [&](RingConfig& ring, RingSeen& seen, const std::string& name) {
    uint64_t records = ring.records();
    if (!ring.holds(addr)) return false;
    uint64_t slot = (addr - ring.base()) / 64;
    if (seen.restart != kNever && slot == seen.restart % records) {
      seen.head = seen.restart;
      seen.restart = kNever;
    }
    uint64_t index = seen.head;
    seen.writes.push_back(burst.accepted);
    if (slot != index % records)
      fail(name + " record at slot " + std::to_string(slot) + ", expected slot " + std::to_string(index % records));
    int phase = int((index / records) % 2 == 0);
    if (int(record.bytes[0] & 1) != phase)
      fail(name + " record " + std::to_string(index) + " with phase " + std::to_string(record.bytes[0] & 1));
    if (((index - ring.tail) & UT_RING_INDEX_MASK) >= records)
      fail(name + " record written into a full ring (head " + std::to_string(index) + ", tail " +
           std::to_string(ring.tail) + ")");
    if (index < seen.records.size()) {
      if (seen.records[index].bytes != record.bytes)
        fail(name + " record " + std::to_string(index) + " written again with other contents");
      seen.records[index] = record;
    } else {
      seen.records.push_back(record);
    }
    if (error) {
      seen.failed.insert(index);
      if (seen.restart == kNever) seen.restart = index;
    } else {
      seen.failed.erase(index);
    }
    seen.head = index + 1;
    if (((seen.head - ring.tail) & UT_RING_INDEX_MASK) >= records) seen.was_full = true;
    return true;
  };
  for (int k = 0; k < kSessions; k++)
    if (place(model_.session_ring(k), session_seen_[k], "session " + std::to_string(k))) return;
  for (int st = 0; st < kStrats; st++)
    if (place(model_.strat_ring(st), strat_seen_[st], "strategy " + std::to_string(st))) return;
  fail("event record at " + hex32(uint32_t(addr >> 32)) + hex32(uint32_t(addr)).substr(2) + " outside every ring");
}

// Turning a session ring off discards every record not yet written, those
// waiting to be written again included, so the head stays on the first of
// them. The ring goes on from there when it is turned on again.
void Harness::session_ring_switched(int session, bool on, uint64_t at) {
  RingSeen& seen = session_seen_[session];
  if (!on) {
    uint64_t kept = seen.readable();
    seen.head = kept;
    if (seen.records.size() > kept) seen.records.resize(kept);
    seen.failed.clear();
    seen.restart = kNever;
    ring_off_[session].push_back({at, kNever, kept});
    return;
  }
  if (!ring_off_[session].empty() && ring_off_[session].back().on == kNever) ring_off_[session].back().on = at;
  shown_next_[session] = seen.head;
  ring_on_[session].push_back({at, shown_[session].size()});
}

// Frames of a session whose records its ring keeps: not those that ended
// while the ring was off, nor those whose records were not yet written when
// it was turned off.
std::vector<Harness::SessionFrame> Harness::recorded_frames(int session) const {
  if (ring_off_[session].empty()) return session_frames_[session];
  std::vector<SessionFrame> kept;
  for (const SessionFrame& frame : session_frames_[session]) {
    bool discarded = false;
    for (const RingOff& off : ring_off_[session])
      discarded = discarded || (frame.end >= off.off && frame.end < off.on) ||
                  (frame.end < off.off && kept.size() >= off.kept);
    if (!discarded) kept.push_back(frame);
  }
  return kept;
}

// Session rings hold one record per frame sent, in order, and one for each
// granted frame aborted before its Start. Strategy rings hold one sent record
// per order frame, in order, and reject records whose counts add up to the
// rejects of each reason. The exact checks also want every record the block
// owes a ring with room, with nothing counted in RING_DROP, and the field
// checks compare every field of every record.
void Harness::check_rings(const RingChecks& checks) {
  auto stamp = [](const Record& r, int at) { return uint64_t(r.word(at / 4)) | uint64_t(r.word(at / 4 + 1)) << 32; };
  auto zero = [](const Record& r, int from, int to) {
    for (int b = from; b < to; b++)
      if (r.bytes[size_t(b)]) return false;
    return true;
  };
  int early_seen = 0;

  for (auto& entry : session_seen_) {
    int k = entry.first;
    const RingSeen& seen = entry.second;
    std::string name = "session " + std::to_string(k);
    if (!model_.session_ring(k).enabled() && seen.records.empty()) continue;
    for (uint64_t index : seen.failed)
      fail(name + " record " + std::to_string(index) + " failed and was never written again");

    // A write error holds the session's grants and records until the host
    // clears it or turns the ring off. A grant decided before the error
    // response may still start.
    int port = kFeedPorts + k / kSessionsPerPort;
    auto first_after = [](const std::vector<uint64_t>& cycles, uint64_t from) {
      auto at = std::upper_bound(cycles.begin(), cycles.end(), from);
      return at == cycles.end() ? kNever : *at;
    };
    for (uint64_t error : ring_errors_[k]) {
      uint64_t cleared = first_after(ring_clears_[k], error);
      for (const RingOff& off : ring_off_[k])
        if (off.off > error) cleared = std::min(cleared, off.off);
      uint64_t released = std::min(first_after(clear_responses_[k], error), first_after(off_responses_[k], error));
      for (uint64_t write : seen.writes)
        if (write > error && write <= cleared)
          fail(name + " record written at cycle " + std::to_string(write) + ", after the write error at cycle " +
               std::to_string(error) + " and before the host cleared it");
      for (const SessionFrame& frame : session_frames_[k])
        if (frame.start > error + kHoldSlack + stalls_between(port, error, frame.start) && frame.start < released)
          fail(name + " frame started at cycle " + std::to_string(frame.start) + ", after the write error at cycle " +
               std::to_string(error) + " and before the host cleared it");
    }

    const std::vector<SessionFrame> frames = recorded_frames(k);
    auto same = [&](const Record& r, const SessionFrame& want) {
      uint32_t w0 = r.word(0);
      bool match = int((w0 >> 4) & 3) == want.kind && bool((w0 >> 8) & 1) == want.aborted &&
                   (r.word(3) & 0xF) == uint32_t(k);
      if (want.tcp) match = match && (w0 >> 16) == want.length && r.word(1) == want.seq;
      if (want.kind == 0)
        match = match && int((w0 >> 12) & 0xF) == want.strat && r.word(2) == want.clord &&
                r.word(8) == want.price && r.word(9) == want.qty;
      return match && zero(r, 40, 64);
    };
    size_t next = 0;
    for (size_t i = 0; i < seen.records.size(); i++) {
      const Record& r = seen.records[i];
      std::string what = name + " record " + std::to_string(i);
      if (next < frames.size() && same(r, frames[next])) {
        const SessionFrame& frame = frames[next++];
        if (checks.fields) {
          if (frame.order >= 0)
            check_stamps(what, stamp(r, 24), rx_start(model_.orders[size_t(frame.order)].frame_id), stamp(r, 16),
                         frame.start);
          else
            check_stamp(what + " transmit", stamp(r, 16), frame.start);
        }
        continue;
      }

      // A granted order aborted before its Start carries the numbers that
      // the session's next frame takes, and no transmit stamp.
      int found = ((r.word(0) >> 8) & 1) && ((r.word(0) >> 4) & 3) == 0 ? early_order(k, i, r) : -1;
      if (found >= 0) {
        const ModelOrder& order = model_.orders[size_t(found)];
        early_seen++;
        sent_[size_t(found)].tcp_seq = r.word(1);
        sent_[size_t(found)].clord = r.word(2);
        uint32_t seq = model_.session_snd_nxt(k), clord = model_.session_clord(k);
        bool seq_known = true, clord_known = true;
        if (next < frames.size()) {
          seq = frames[next].seq;
          clord = frames[next].clord;
          seq_known = frames[next].tcp && frames[next].kind != 2;
          clord_known = frames[next].kind == 0;
        }
        uint32_t length = uint32_t(model_.patch_session(order).size() - 54);
        if ((seq_known && r.word(1) != seq) || (clord_known && r.word(2) != clord) || (r.word(0) >> 16) != length ||
            !zero(r, 40, 64))
          fail(what + " of an order aborted before its Start: word0 " + hex32(r.word(0)) + " seq " + hex32(r.word(1)) +
               " clord " + hex32(r.word(2)) + ", expected length " + std::to_string(length) + " seq " + hex32(seq) +
               " clord " + hex32(clord));
        if (checks.fields) {
          if (stamp(r, 16) != 0)
            fail(what + " of an order aborted before its Start has transmit stamp " + std::to_string(stamp(r, 16)) +
                 ", expected 0");
          check_stamp(what + " receive", stamp(r, 24), rx_start(order.frame_id));
        }
        continue;
      }

      char text[240];
      if (next < frames.size()) {
        const SessionFrame& want = frames[next++];
        std::snprintf(text, sizeof text,
                      "%s: word0 %08x seq %08x clord %08x price %08x qty %08x, frame seq %08x clord %08x length "
                      "%u%s",
                      what.c_str(), r.word(0), r.word(1), r.word(2), r.word(8), r.word(9), want.seq, want.clord,
                      want.length, want.aborted ? " aborted" : "");
      } else {
        std::snprintf(text, sizeof text, "%s: word0 %08x seq %08x clord %08x price %08x qty %08x, no frame left",
                      what.c_str(), r.word(0), r.word(1), r.word(2), r.word(8), r.word(9));
      }
      fail(text);
    }
    if (next < frames.size())
      fail(name + " ring holds " + std::to_string(seen.records.size()) + " records for " +
           std::to_string(frames.size()) + " frames");
  }

  for (int st = 0; st < kStrats; st++) {
    RingConfig& ring = model_.strat_ring(st);
    if (!ring.enabled() && (strat_seen_.count(st) == 0 || strat_seen_[st].records.empty())) continue;
    const RingSeen& seen = strat_seen_[st];
    std::string name = "strategy " + std::to_string(st);
    std::vector<const Record*> sent, aborted, late, gap_records, stale_records;
    uint64_t rejected[16] = {};
    uint64_t others = 0;
    for (const Record& r : seen.records) {
      int kind = int((r.word(0) >> 4) & 0xF);
      if (opt_.verbose) {
        std::printf("%s record at cycle %llu:", name.c_str(), (unsigned long long)r.cycle);
        for (int i = 0; i < 12; i++) std::printf(" %08x", r.word(i));
        std::printf("\n");
      }
      if (int((r.word(0) >> 12) & 0xF) != st && (kind <= 3 || kind == 6 || checks.fields))
        fail(name + " ring holds a record of strategy " + std::to_string((r.word(0) >> 12) & 0xF));
      if (checks.fields && !zero(r, 48, 64))
        fail(name + " record of kind " + std::to_string(kind) + " with bytes 48 to 63 set");
      if (kind == 1) sent.push_back(&r);
      else if (kind == 2) rejected[(r.word(0) >> 8) & 0xF] += r.word(0) >> 16;
      if (kind == 2 && opt_.verbose)
        std::printf("strategy %d reject record: reason %u, %u orders, messages %u to %u\n", st,
                    (r.word(0) >> 8) & 0xF, r.word(0) >> 16, r.word(1), r.word(2));
      else others++;
      if (kind == 3) aborted.push_back(&r);
      if (kind == 4) gap_records.push_back(&r);
      if (kind == 5) stale_records.push_back(&r);
      if (kind == 6) late.push_back(&r);
    }

    // aborted records name the deciding message of an order with a bad
    // verdict or one cut by a soft reset, in the order of the wire when
    // every abort was seen there
    const std::vector<int>& cut = st < int(strat_aborted_.size()) ? strat_aborted_[st] : std::vector<int>();
    std::vector<int> early;
    for (size_t i = 0; i < early_.size(); i++)
      if (early_[i] && model_.orders[i].strat == st) early.push_back(int(i));
    std::vector<char> claimed(model_.orders.size(), 0);
    for (size_t i = 0; i < aborted.size(); i++) {
      const Record& r = *aborted[i];
      uint32_t seq = r.word(1);
      bool named = false;
      if (aborted.size() == cut.size() && early.empty()) {
        named = model_.orders[size_t(cut[i])].msg_seq == seq;
      } else {
        for (const ModelOrder& order : model_.orders)
          named = named || (order.strat == st && order.msg_seq == seq);
      }
      if (!named)
        fail(name + " aborted record " + std::to_string(i) + " names message " + std::to_string(seq) +
             ", which decided no aborted order of the strategy");
      if (!checks.fields) continue;
      int found = -1;
      for (int index : cut)
        if (found < 0 && !claimed[size_t(index)] && model_.orders[size_t(index)].msg_seq == seq) found = index;
      for (int index : early)
        if (found < 0 && !claimed[size_t(index)] && model_.orders[size_t(index)].msg_seq == seq) found = index;
      if (found < 0) continue;
      claimed[size_t(found)] = 1;
      std::string what = name + " aborted record " + std::to_string(i);
      const ModelOrder& order = model_.orders[size_t(found)];
      const Sent& frame = sent_[size_t(found)];
      if (r.word(8) != order.price || r.word(9) != order.qty || r.word(10) != frame.clord ||
          r.word(11) != frame.tcp_seq)
        fail(what + ": price " + hex32(r.word(8)) + " qty " + hex32(r.word(9)) + " client order ID " +
             hex32(r.word(10)) + " TCP sequence " + hex32(r.word(11)) + ", the frame's " + hex32(order.price) + " " +
             hex32(order.qty) + " " + hex32(frame.clord) + " " + hex32(frame.tcp_seq));
      if (frame.on_wire) {
        check_stamps(what, stamp(r, 16), rx_start(order.frame_id), stamp(r, 24), frame.start);
      } else {
        check_stamp(what + " receive", stamp(r, 16), rx_start(order.frame_id));
        if (stamp(r, 24) != 0)
          fail(what + " of an order aborted before its Start has transmit stamp " + std::to_string(stamp(r, 24)) +
               ", expected 0");
      }
    }

    // records the block owes this strategy, when it rejected nothing
    const std::vector<int>& orders = st < int(strat_sent_.size()) ? strat_sent_[st] : std::vector<int>();
    auto same_order = [&](const Record& r, const ModelOrder& order) {
      return r.word(1) == order.msg_seq && r.word(8) == order.price && r.word(9) == order.qty &&
             (r.word(3) & 0xF) == uint32_t(order.session) && ((r.word(3) >> 8) & 1) == uint32_t(order.feed);
    };
    // A sent record still unwritten when a newer one of the strategy and
    // order port comes is replaced, so the records are the orders less
    // some that such a newer order follows.
    std::vector<int> owed_orders = orders;
    if (checks.replaced) {
      owed_orders.clear();
      size_t next = 0;
      for (size_t i = 0; i < orders.size(); i++) {
        const ModelOrder& order = model_.orders[size_t(orders[i])];
        if (next < sent.size() && same_order(*sent[next], order)) {
          owed_orders.push_back(orders[i]);
          next++;
          continue;
        }
        int port = order.session / kSessionsPerPort;
        bool newer = false;
        for (size_t j = i + 1; j < orders.size(); j++)
          newer = newer || model_.orders[size_t(orders[j])].session / kSessionsPerPort == port;
        if (!newer) owed_orders.push_back(orders[i]);
      }
      if (next < sent.size())
        fail(name + " sent record " + std::to_string(next) + " is out of order or names no order of the strategy");
      std::printf("%s ring: %zu sent records for %zu orders\n", name.c_str(), sent.size(), orders.size());
    }
    size_t compare = std::min(sent.size(), owed_orders.size());
    for (size_t i = 0; i < compare; i++) {
      const Record& r = *sent[i];
      const ModelOrder& order = model_.orders[size_t(owed_orders[i])];
      bool same = same_order(r, order);
      if (!same)
        fail(name + " sent record " + std::to_string(i) + ": message " + std::to_string(r.word(1)) + " price " +
             std::to_string(int32_t(r.word(8))) + " qty " + std::to_string(r.word(9)) + " session and feed word " +
             hex32(r.word(3)) + ", order on message " + std::to_string(order.msg_seq) + " price " +
             std::to_string(int32_t(order.price)) + " qty " + std::to_string(order.qty) + " session " +
             std::to_string(order.session) + " feed " + std::to_string(order.feed));
      if (checks.fields) {
        std::string what = name + " sent record " + std::to_string(i);
        check_stamps(what, stamp(r, 16), rx_start(order.frame_id), stamp(r, 24), sent_[size_t(owed_orders[i])].start);
      }
    }

    // late-fail records carry the TCP sequence number sent and no client
    // order ID
    const std::vector<int>& failed = st < int(strat_late_.size()) ? strat_late_[st] : std::vector<int>();
    for (size_t i = 0; i < late.size(); i++) {
      const Record& r = *late[i];
      std::string what = name + " late-fail record " + std::to_string(i);
      int found = -1;
      for (int index : failed)
        if (found < 0 && !claimed[size_t(index)] && model_.orders[size_t(index)].msg_seq == r.word(1)) found = index;
      if (found < 0) {
        fail(what + " names message " + std::to_string(r.word(1)) + ", which decided no late-failed order");
        continue;
      }
      claimed[size_t(found)] = 1;
      if (!checks.fields) continue;
      const Sent& wire = sent_[size_t(found)];
      if (r.word(10) != 0 || r.word(11) != wire.tcp_seq || (r.word(0) >> 8) != uint32_t(st) << 4)
        fail(what + ": word0 " + hex32(r.word(0)) + ", client order ID " + hex32(r.word(10)) + ", TCP sequence " +
             hex32(r.word(11)) + ", expected client order ID 0 and TCP sequence " + hex32(wire.tcp_seq));
      check_stamps(what, stamp(r, 16), rx_start(model_.orders[size_t(found)].frame_id), stamp(r, 24), wire.start);
    }

    uint64_t rejects = 0, reject_records = 0;
    for (int reason = 1; reason < 16; reason++) {
      uint32_t want = 0, mask = 0;
      model_.axil_read(UT_STRAT_WINDOW(st) | UT_REG_S_REASON(reason), uint8_t(st), want, mask);
      rejects += reason <= 10 ? want : 0;
      reject_records += rejected[reason];
    }
    uint64_t owed = orders.size() + others;
    uint64_t written = sent.size() + others;
    if (reject_records == 0 && rejects == 0) {
      if (written > owed) fail(name + " ring holds more records than it is owed");
      if (!checks.exact) ring.drops = uint32_t(owed - std::min(owed, written));
    } else if (!seen.was_full && (reject_records > rejects || reject_records + unsure_[st].orders < rejects)) {
      // an order with an open outcome may have been aborted or never fired
      fail(name + " reject records count " + std::to_string(reject_records) + " rejects, the strategy rejected " +
           std::to_string(rejects) + (unsure_[st].orders ? " less up to " + std::to_string(unsure_[st].orders) : ""));
    }
    if (checks.replaced) ring.drops = uint32_t(orders.size() - std::min(orders.size(), sent.size()));
    if (checks.exact && !seen.was_full) {
      if (sent.size() != orders.size() || aborted.size() != cut.size() + early.size() || late.size() != failed.size())
        fail(name + " ring holds " + std::to_string(sent.size()) + " sent, " + std::to_string(aborted.size()) +
             " aborted and " + std::to_string(late.size()) + " late-fail records for " + std::to_string(orders.size()) +
             " orders sent, " + std::to_string(cut.size() + early.size()) + " aborted and " +
             std::to_string(failed.size()) + " late-failed");
    }

    // Gap and bad range reports, in order, each with its stale record. With
    // the exact checks a record may be missing only where a newer one of its
    // kind and feed follows, which may have replaced it, and RING_DROP counts
    // it. With the stale checks none may be missing.
    if (!seen.was_full && !checks.exact && !checks.stale) {
      if (gap_records.size() != model_.gaps.size())
        fail(name + " ring holds " + std::to_string(gap_records.size()) + " gap records, the model reported " +
             std::to_string(model_.gaps.size()));
      for (size_t i = 0; i < std::min(gap_records.size(), model_.gaps.size()); i++) {
        const Record& r = *gap_records[i];
        const ModelGap& gap = model_.gaps[i];
        if (int((r.word(0) >> 8) & 0xF) != gap.cause || r.word(1) != gap.first || r.word(2) != gap.last ||
            int((r.word(3) >> 8) & 1) != gap.feed)
          fail(name + " gap record " + std::to_string(i) + ": cause " + std::to_string((r.word(0) >> 8) & 0xF) +
               " range " + std::to_string(r.word(1)) + " to " + std::to_string(r.word(2)) + ", model cause " +
               std::to_string(gap.cause) + " range " + std::to_string(gap.first) + " to " + std::to_string(gap.last));
      }
      if (!model_.gaps.empty() && stale_records.empty()) fail(name + " ring holds no stale record");
    } else if (!seen.was_full) {
      uint32_t replaced = 0;
      for (int kind : {4, 5}) {
        const std::vector<const Record*>& records = kind == 4 ? gap_records : stale_records;
        const char* label = kind == 4 ? " gap record" : " stale record";
        auto matches = [&](const Record& r, const ModelGap& gap) {
          bool same = int((r.word(0) >> 8) & 0xF) == gap.cause && int((r.word(3) >> 8) & 1) == gap.feed;
          if (kind == 4) return same && r.word(1) == gap.first && r.word(2) == gap.last;
          return same && (r.word(0) >> 16) == gap.generation;
        };
        size_t next = 0;
        for (size_t i = 0; i < model_.gaps.size(); i++) {
          const ModelGap& gap = model_.gaps[i];
          if (next < records.size() && matches(*records[next], gap)) {
            next++;
            continue;
          }
          bool newer = false;
          for (size_t j = i + 1; j < model_.gaps.size(); j++) newer = newer || model_.gaps[j].feed == gap.feed;
          if (newer && !checks.stale) {
            replaced++;
            continue;
          }
          std::string found = "none";
          if (next < records.size()) {
            const Record& r = *records[next];
            found = "cause " + std::to_string((r.word(0) >> 8) & 0xF) + " count " + std::to_string(r.word(0) >> 16) +
                    " range " + std::to_string(r.word(1)) + " to " + std::to_string(r.word(2));
          }
          fail(name + " ring holds no" + label + " of stale cause " + std::to_string(i + 1) + " (feed " +
               std::to_string(gap.feed) + " cause " + std::to_string(gap.cause) + " range " +
               std::to_string(gap.first) + " to " + std::to_string(gap.last) + " generation " +
               std::to_string(gap.generation) + "), next " + found);
        }
        if (next < records.size())
          fail(name + " ring holds " + std::to_string(records.size() - next) + label + "s that no stale cause of the "
               "model explains");
      }
      ring.drops = replaced;
    }

    // Feed events have no stamp, price, quantity, order ID or session, a
    // gap or stale record no line and a gap or dead record no count.
    if (checks.fields) {
      for (size_t i = 0; i < seen.records.size(); i++) {
        const Record& r = seen.records[i];
        int kind = int((r.word(0) >> 4) & 0xF);
        if (kind != 4 && kind != 5 && kind != 8) continue;
        uint32_t word3 = r.word(3) & ~(kind == 8 ? 0x300u : 0x100u);
        bool count = kind != 5 && (r.word(0) >> 16) != 0;
        bool cause = kind == 8 && ((r.word(0) >> 8) & 0xF) != 6;
        if (stamp(r, 16) || stamp(r, 24) || !zero(r, 32, 48) || word3 || count || cause)
          fail(name + " record " + std::to_string(i) + " of kind " + std::to_string(kind) + ": word0 " +
               hex32(r.word(0)) + " word3 " + hex32(r.word(3)) + " receive stamp " + std::to_string(stamp(r, 16)) +
               " transmit stamp " + std::to_string(stamp(r, 24)) + ", price to TCP sequence " +
               (zero(r, 32, 48) ? "0" : "not 0"));
      }
    }
    std::printf("strategy %d ring: %zu records, %zu sent, %llu rejects in records, %llu other\n", st,
                seen.records.size(), sent.size(), (unsigned long long)reject_records, (unsigned long long)others);
  }
  if (early_seen < checks.early)
    fail(std::to_string(early_seen) + " session records of orders aborted before their Start, the test needs " +
         std::to_string(checks.early));
  std::printf("session records of orders aborted before their Start: %d\n", early_seen);
}

// A session record of an aborted order that the wire never carried belongs
// to an order whose bad verdict the harness settled as dropped or aborted
// after its grant. The record decides it was aborted.
int Harness::early_order(int session, size_t index, const Record& r) {
  auto known = early_records_.find({session, index});
  if (known != early_records_.end()) return known->second;
  early_.resize(model_.orders.size(), 0);
  may_abort_.resize(model_.orders.size(), 0);
  for (size_t i = 0; i < model_.orders.size(); i++) {
    ModelOrder& order = model_.orders[i];
    if (!may_abort_[i] || early_[i] || order.session != session) continue;
    if (int((r.word(0) >> 12) & 0xF) != order.strat || r.word(8) != order.price || r.word(9) != order.qty) continue;
    early_[i] = 1;
    early_records_[{session, index}] = int(i);
    model_.undo_reject(order.strat, kRejFrameBad);
    model_.add_aborted(order.strat);
    Unsure& unsure = unsure_[order.strat];
    unsure.orders--;
    unsure.may_abort--;
    if (order.optional) unsure.may_vanish--;
    orders_bad_dropped_--;
    orders_aborted_++;
    return int(i);
  }
  return -1;
}

// nanoseconds from the block's clock, which starts at 0 as the block leaves
// reset and the run never steers
void Harness::check_stamp(const std::string& what, uint64_t stamp, uint64_t cycle) {
  if (clock_steered_ || cycle == 0) return;
  double ns_per_cycle = double(UT_TR_INCR_NOMINAL) / double(1u << 24);
  double want = double(int64_t(cycle) - int64_t(reset_release_ + 2)) * ns_per_cycle;
  if (std::fabs(double(int64_t(stamp)) - want) > kStampSlackCycles * ns_per_cycle + 1.0)
    fail(what + " stamp " + std::to_string(int64_t(stamp)) + " ns, the clock read " + std::to_string(int64_t(want)) +
         " ns in cycle " + std::to_string(cycle));
}

// receive and transmit stamps of one record, each against the clock and
// their difference against the cycles between the two Start characters
void Harness::check_stamps(const std::string& what, uint64_t rx, uint64_t rx_cycle, uint64_t tx, uint64_t tx_cycle) {
  check_stamp(what + " receive", rx, rx_cycle);
  check_stamp(what + " transmit", tx, tx_cycle);
  if (clock_steered_ || rx_cycle == 0 || tx_cycle == 0) return;
  double ns_per_cycle = double(UT_TR_INCR_NOMINAL) / double(1u << 24);
  double want = double(int64_t(tx_cycle) - int64_t(rx_cycle)) * ns_per_cycle;
  if (std::fabs(double(int64_t(tx - rx)) - want) > kStampPairSlackCycles * ns_per_cycle + 1.0)
    fail(what + " stamps " + std::to_string(int64_t(tx - rx)) + " ns apart, the Start characters " +
         std::to_string(int64_t(want)) + " ns");
}

uint64_t Harness::rx_start(int frame_id) const {
  if (frame_id < 0 || size_t(frame_id) >= driven_.size()) return 0;
  for (const RxSent& sent : rx_[driven_[size_t(frame_id)].port].sent)
    if (sent.id == frame_id) return sent.start_cycle;
  return 0;
}

// ----------------------------------------------------------------------------
// Host operations
// ----------------------------------------------------------------------------
void Harness::access(bool write, uint32_t addr, uint32_t data, uint8_t user, int want_resp, bool compare,
                     uint32_t want_value, bool has_value) {
  auto issued = std::make_shared<bool>(false);
  auto finished = std::make_shared<bool>(false);
  steps_.push_back([=]() {
    if (!*issued) {
      *issued = true;
      AxilAccess a;
      a.write = write;
      a.addr = addr;
      a.data = data;
      a.user = user;
      a.done = [=](int resp, uint32_t rdata, uint64_t) {
        *finished = true;
        std::string what = std::string(write ? "write " : "read ") + hex32(addr) + " user " + hex32(user);
        if (resp != expect_resp_)
          fail(what + ": response " + std::to_string(resp) + ", model " + std::to_string(expect_resp_));
        if (want_resp >= 0 && expect_resp_ != want_resp)
          fail(what + ": model gives response " + std::to_string(expect_resp_) + ", test expects " +
               std::to_string(want_resp));
        // a counter of free ways may read up to the open count above the model
        auto differs = [&](uint32_t value) {
          return expect_open_ ? value - expect_data_ > expect_open_ : ((value ^ expect_data_) & expect_mask_) != 0;
        };
        if (!write && compare && differs(rdata))
          fail(what + ": read " + hex32(rdata) + ", model " + hex32(expect_data_) + " mask " + hex32(expect_mask_) +
               (expect_open_ ? " up to " + std::to_string(expect_open_) + " above" : std::string()));
        if (!write && has_value && rdata != want_value)
          fail(what + ": read " + hex32(rdata) + ", test expects " + hex32(want_value));
        if (!write && has_value && compare && differs(want_value))
          fail(what + ": model gives " + hex32(expect_data_) + ", test expects " + hex32(want_value));
      };
      axil_.push(a);
    }
    return *finished;
  });
}

void Harness::poll_status(int window, uint8_t user, const std::string& what) {
  uint32_t addr = uint32_t(window) << UT_WINDOW_SHIFT | UT_REG_CMD_STATUS;
  auto polls = std::make_shared<uint64_t>(0);
  auto pending = std::make_shared<bool>(false);
  auto done = std::make_shared<bool>(false);
  steps_.push_back([=]() {
    if (*done) return true;
    if (!*pending) {
      *pending = true;
      AxilAccess a;
      a.addr = addr;
      a.user = user;
      a.done = [=](int resp, uint32_t rdata, uint64_t) {
        *pending = false;
        if (resp != 0) fail(what + ": CMD_STATUS read refused");
        if (!(rdata & UT_CS_BUSY)) {
          *done = true;
          uint32_t model_status = 0, mask = 0;
          // the model finished the command when CMD was accepted
          model_.axil_read(addr, user, model_status, mask);
          if ((rdata & (UT_CS_ERROR | UT_CS_DONE)) != (model_status & (UT_CS_ERROR | UT_CS_DONE)))
            fail(what + ": CMD_STATUS " + hex32(rdata) + ", model " + hex32(model_status));
        } else if (++*polls > kPollLimit) {
          *done = true;
          fail(what + ": command still busy");
        }
      };
      axil_.push(a);
    }
    return false;
  });
}

void Harness::table(int window, int unit, int tbl, uint32_t index, const Wide& data, bool write, bool load,
                    int want_error) {
  uint8_t user = window == 0 ? kAdmin : uint8_t(window - 1);
  uint32_t base = uint32_t(window) << UT_WINDOW_SHIFT;
  char label[96];
  std::snprintf(label, sizeof label, "table %s unit %d table %d index %u window %d", write ? "write" : "read",
                unit, tbl, index, window);
  std::string what = label;

  if (load) {
    for (int i = 0; i < kStagingWords; i++) {
      if (staging_valid_[window] && staging_[window].word[i] == data.word[i]) continue;
      access(true, base + UT_REG_DATA(i), data.word[i], user, 0, false);
    }
    staging_[window] = data;
    staging_valid_[window] = true;
  }
  access(true, base + UT_REG_INDEX, index, user, 0, false);
  uint32_t cmd = UT_CMD(unit, tbl, write);
  access(true, base + UT_REG_CMD, cmd, user, 0, false);
  poll_status(window, user, what);
  if (want_error >= 0) {
    steps_.push_back([=]() {
      uint32_t status = 0, mask = 0;
      model_.axil_read(base + UT_REG_CMD_STATUS, user, status, mask);
      if (int((status & UT_CS_ERROR) != 0) != want_error) fail(what + ": model and test disagree on the refusal");
      return true;
    });
  }
  if (!write) {
    staging_valid_[window] = false;
    for (int i = 0; i < kStagingWords; i++) access(false, base + UT_REG_DATA(i), 0, user, 0, true);
  }
}

// ----------------------------------------------------------------------------
// Test script
// ----------------------------------------------------------------------------
bool Harness::load_script(const std::string& path) {
  std::ifstream in(path);
  if (!in) {
    fail("cannot read " + path);
    return false;
  }
  std::string line;
  int line_number = 0;
  while (std::getline(in, line)) {
    line_number++;
    size_t hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    if (line.find_first_not_of(" \t\r") == std::string::npos) continue;
    if (!parse_line(line)) {
      fail(path + ":" + std::to_string(line_number) + ": cannot parse '" + line + "'");
      return false;
    }
  }
  return true;
}

bool Harness::parse_line(const std::string& line) {
  std::istringstream in(line);
  std::vector<std::string> words;
  std::map<std::string, std::string> keys;
  for (std::string word; in >> word;) {
    size_t eq = word.find('=');
    if (eq != std::string::npos)
      keys[word.substr(0, eq)] = word.substr(eq + 1);
    else
      words.push_back(word);
  }
  const std::string& op = words[0];
  auto key = [&](const std::string& name, int64_t fallback) {
    return keys.count(name) ? int64_t(number(keys[name])) : fallback;
  };
  auto window_of = [&](const std::string& text) { return text == "g" ? 0 : 1 + int(number(text)); };
  auto resp_of = [&]() {
    if (!keys.count("resp")) return -1;
    return keys["resp"] == "slverr" ? kSlvErr : kOkay;
  };

  if (op == "w" && words.size() == 3) {
    uint32_t addr = uint32_t(number(words[1]));
    uint8_t user = uint8_t(key("u", (addr >> UT_WINDOW_SHIFT) == 0 ? kAdmin : int((addr >> UT_WINDOW_SHIFT) - 1)));
    access(true, addr, uint32_t(number(words[2])), user, resp_of(), false);
    int window = int(addr >> UT_WINDOW_SHIFT);
    if (window <= kStrats) staging_valid_[window] = false;
  } else if (op == "r" && words.size() == 2) {
    uint32_t addr = uint32_t(number(words[1]));
    uint8_t user = uint8_t(key("u", (addr >> UT_WINDOW_SHIFT) == 0 ? kAdmin : int((addr >> UT_WINDOW_SHIFT) - 1)));
    bool has_value = keys.count("val") != 0;
    access(false, addr, 0, user, resp_of(), true, uint32_t(key("val", 0)), has_value);
  } else if ((op == "tw" || op == "tr") && words.size() >= 5) {
    Wide data;
    for (size_t i = 5; i < words.size() && i - 5 < size_t(kStagingWords); i++)
      data.word[i - 5] = uint32_t(number(words[i]));
    table(window_of(words[1]), int(number(words[2])), int(number(words[3])), uint32_t(number(words[4])), data,
          op == "tw", words.size() > 5, int(key("err", -1)));
  } else if (op == "switch" && words.size() == 2) {
    int s = int(number(words[1]));
    uint32_t base = UT_STRAT_WINDOW(s);
    access(true, base + UT_REG_S_SWITCH, UT_S_SWITCH_REQUEST, uint8_t(s), kOkay, false);
    auto polls = std::make_shared<uint64_t>(0);
    auto pending = std::make_shared<bool>(false);
    auto done = std::make_shared<bool>(false);
    steps_.push_back([=]() {
      if (*done) return true;
      if (!*pending) {
        *pending = true;
        AxilAccess a;
        a.addr = base + UT_REG_S_STATUS;
        a.user = uint8_t(s);
        a.done = [=](int, uint32_t rdata, uint64_t) {
          *pending = false;
          if (!(rdata & UT_SS_PENDING)) *done = true;
          if (++*polls > kPollLimit) {
            *done = true;
            fail("bank switch of strategy " + std::to_string(s) + " still pending");
          }
        };
        axil_.push(a);
      }
      return false;
    });
  } else if (op == "wait" && words.size() == 2) {
    auto until = std::make_shared<uint64_t>(0);
    uint64_t cycles = number(words[1]);
    steps_.push_back([=]() {
      if (*until == 0) *until = cycle_ + cycles;
      return cycle_ >= *until;
    });
  } else if (op == "feed" && words.size() == 2) {
    std::string path = words[1];
    if (path.find('/') == std::string::npos && !opt_.config.empty()) {
      size_t slash = opt_.config.rfind('/');
      if (slash != std::string::npos) path = opt_.config.substr(0, slash + 1) + path;
    }
    std::string lines = keys.count("lines") ? keys["lines"] : "ab";
    uint64_t skew = uint64_t(key("skew", 0));
    uint64_t delay = uint64_t(key("delay", 0));
    std::map<int, int> bad_fcs, errors;
    std::map<int, std::vector<int>> gaps;
    auto pairs = [&](const std::string& name, std::function<void(int, int)> add) {
      if (!keys.count(name)) return;
      std::stringstream list(keys[name]);
      for (std::string item; std::getline(list, item, ',');) {
        size_t colon = item.find(':');
        add(int(number(item.substr(0, colon))),
            colon == std::string::npos ? 0 : int(number(item.substr(colon + 1))));
      }
    };
    pairs("badfcs", [&](int i, int) { bad_fcs[i] |= 3; });
    pairs("bada", [&](int i, int) { bad_fcs[i] |= 1; });
    pairs("badb", [&](int i, int) { bad_fcs[i] |= 2; });
    pairs("gap", [&](int i, int b) { gaps[i].push_back(b); });
    pairs("err", [&](int i, int b) { errors[i] = b; });
    bool after_write = keys.count("after") && keys["after"] == "write";
    Spread spread;
    spread.jitter = int(key("jitter", 0));
    spread.bad_first = keys.count("badfirst") ? std::atof(keys["badfirst"].c_str()) : 0.0;
    auto until = std::make_shared<uint64_t>(0);
    steps_.push_back([=]() {
      std::vector<PcapPacket> packets;
      std::string error;
      if (!pcap_read(path, packets, error)) {
        fail(error);
        return true;
      }
      // with after=write the frames start in the cycle after the next write is accepted
      if (after_write) {
        on_next_write_.push_back([=]() { enqueue_packets(packets, lines, skew, bad_fcs, gaps, errors, spread); });
        return true;
      }
      if (*until == 0) *until = cycle_ + delay;
      if (cycle_ < *until) return false;
      enqueue_packets(packets, lines, skew, bad_fcs, gaps, errors, spread);
      return true;
    });
  } else if (op == "gen" && words.size() == 2 && words[1] == "burst16") {
    int instruments = int(key("instruments", kStdInstruments));
    int packets = int(key("packets", opt_.packets));
    int most = int(key("most", 91));
    int skew_max = std::max(1, int(key("skew", 300)));
    steps_.push_back([=]() {
      generate_burst16(instruments, packets, most, skew_max);
      return true;
    });
  } else if (op == "clear" && words.size() == 2) {
    // The host's clear: read STATUS, then write CLEAR naming the generation
    // read (old=1 names the one before it), with dead=a, b or ab returning
    // lines to service.
    int f = int(number(words[1]));
    bool old = key("old", 0) != 0;
    bool stale_bit = key("stale", 1) != 0;
    std::string dead = keys.count("dead") ? keys["dead"] : "";
    uint32_t lines = (dead.find('a') != std::string::npos ? UT_FC_LINE_A : 0) |
                     (dead.find('b') != std::string::npos ? UT_FC_LINE_B : 0);
    uint32_t base = UT_REG_FEED(f, 0);
    auto state = std::make_shared<int>(0);
    auto generation = std::make_shared<uint32_t>(0);
    steps_.push_back([=]() {
      if (*state == 0) {
        *state = 1;
        AxilAccess a;
        a.addr = base + UT_FR_STATUS;
        a.user = kAdmin;
        a.done = [=](int resp, uint32_t rdata, uint64_t) {
          if (resp != kOkay || ((rdata ^ expect_data_) & expect_mask_))
            fail("STATUS of feed " + std::to_string(f) + " read " + hex32(rdata) + ", model " + hex32(expect_data_));
          *generation = UT_FS_GEN(rdata);
          *state = 2;
        };
        axil_.push(a);
      } else if (*state == 2) {
        *state = 3;
        AxilAccess a;
        a.write = true;
        a.addr = base + UT_FR_CLEAR;
        a.data = ((*generation - (old ? 1 : 0)) & UT_FC_GEN_MASK) | (stale_bit ? UT_FC_CLEAR_STALE : 0) | lines;
        a.user = kAdmin;
        a.done = [=](int resp, uint32_t, uint64_t) {
          if (resp != kOkay) fail("CLEAR of feed " + std::to_string(f) + " refused");
          *state = 4;
        };
        axil_.push(a);
      }
      return *state == 4;
    });
  } else if (op == "clear-every" && words.size() == 2) {
    // From now on the host reads each feed's STATUS every so many cycles and
    // clears a stale feed, naming the generation it read.
    uint64_t period = number(words[1]);
    auto next = std::make_shared<uint64_t>(0);
    auto busy = std::make_shared<bool>(false);
    steps_.push_back([=]() {
      *next = cycle_ + period;
      watchers_.push_back([=]() {
        if (*busy || cycle_ < *next || in_reset_) return;
        *busy = true;
        *next = cycle_ + period;
        auto left = std::make_shared<int>(kFeeds);
        for (int f = 0; f < kFeeds; f++) {
          uint32_t base = UT_REG_FEED(f, 0);
          AxilAccess read;
          read.addr = base + UT_FR_STATUS;
          read.user = kAdmin;
          read.done = [=](int, uint32_t status, uint64_t) {
            if (status & UT_FS_STALE) {
              AxilAccess write;
              write.write = true;
              write.addr = base + UT_FR_CLEAR;
              write.data = UT_FS_GEN(status) | UT_FC_CLEAR_STALE;
              write.user = kAdmin;
              write.done = [=](int resp, uint32_t, uint64_t) {
                if (resp != kOkay) fail("CLEAR of feed " + std::to_string(f) + " refused");
                if (--*left == 0) *busy = false;
              };
              axil_.push(write);
            } else if (--*left == 0) {
              *busy = false;
            }
          };
          axil_.push(read);
        }
      });
      return true;
    });
  } else if (op == "ring-tail" && words.size() == 3) {
    // the host reads the records written so far and moves the tail past them
    bool session = words[1] == "session";
    int index = int(number(words[2]));
    steps_.push_back([=]() {
      RingSeen& seen = session ? session_seen_[index] : strat_seen_[index];
      uint32_t addr = session ? UT_REG_SESS(index, UT_SE_RING_TAIL) : UT_STRAT_WINDOW(index) | UT_REG_S_RING_TAIL;
      uint8_t user = session ? kAdmin : uint8_t(index);
      AxilAccess a;
      a.write = true;
      a.addr = addr;
      a.data = uint32_t(seen.readable() & UT_RING_INDEX_MASK);
      a.user = user;
      axil_.push(a);
      return true;
    });
  } else if (op == "ring-tail-random" && words.size() == 3) {
    // From now on the host frees a random number of the unread records of a
    // ring at random times, on average every period cycles.
    bool session = words[1] == "session";
    int index = int(number(words[2]));
    uint64_t period = std::max<uint64_t>(1, uint64_t(key("period", 200)));
    auto next = std::make_shared<uint64_t>(0);
    auto busy = std::make_shared<bool>(false);
    steps_.push_back([=]() {
      *next = cycle_ + 1 + rng_() % (2 * period);
      watchers_.push_back([=]() {
        if (*busy || cycle_ < *next || in_reset_) return;
        *next = cycle_ + 1 + rng_() % (2 * period);
        RingSeen& seen = session ? session_seen_[index] : strat_seen_[index];
        RingConfig& ring = session ? model_.session_ring(index) : model_.strat_ring(index);
        uint32_t unread = uint32_t((seen.readable() - ring.tail) & UT_RING_INDEX_MASK);
        if (unread == 0) return;
        *busy = true;
        AxilAccess a;
        a.write = true;
        a.addr = session ? UT_REG_SESS(index, UT_SE_RING_TAIL) : UT_STRAT_WINDOW(index) | UT_REG_S_RING_TAIL;
        a.data = (ring.tail + 1 + uint32_t(rng_() % unread)) & UT_RING_INDEX_MASK;
        a.user = session ? kAdmin : uint8_t(index);
        a.done = [=](int resp, uint32_t, uint64_t) {
          *busy = false;
          if (resp != kOkay) fail("ring tail write refused");
        };
        axil_.push(a);
      });
      return true;
    });
  } else if (op == "host-share" && words.size() == 1) {
    // With orders waiting, a host frame on the port waits for at most `most`
    // order grants after it was taken from s_axis. An order that starts
    // within kGrantSlack cycles of that may have been granted before it.
    int port = kFeedPorts + int(key("port", 0));
    int most = int(key("most", 3));
    int waited_min = int(key("waited", 1));
    steps_.push_back([=]() {
      const std::vector<Grant>& grants = port_grants_[port];
      int host_frames = 0, waited = 0, contended = 0, worst = 0;
      for (size_t i = 0; i < grants.size(); i++) {
        if (!grants[i].host) continue;
        host_frames++;
        int behind = 0;
        for (size_t j = 0; j < i; j++)
          if (!grants[j].host && grants[j].start > grants[i].taken + kGrantSlack) behind++;
        bool orders_after = i + 1 < grants.size() && !grants[i + 1].host;
        bool orders_before = i > 0 && !grants[i - 1].host && grants[i - 1].start > grants[i].taken;
        if (orders_after && (orders_before || behind == 0)) contended++;
        worst = std::max(worst, behind);
        if (behind > 0) waited++;
        if (behind > most)
          fail("port " + std::to_string(port) + " host frame at cycle " + std::to_string(grants[i].start) +
               " waited for " + std::to_string(behind) + " order grants from cycle " + std::to_string(grants[i].taken) +
               ", at most " + std::to_string(most) + " allowed");
      }
      std::printf("port %d host share: %d host frames, %d granted between orders, %d waited, at most %d order "
                  "grants\n", port, host_frames, contended, waited, worst);
      if (contended == 0) fail("port " + std::to_string(port) + ": no host frame was granted while orders waited");
      if (waited < waited_min)
        fail("port " + std::to_string(port) + ": " + std::to_string(waited) + " host frames waited behind an order, " +
             std::to_string(waited_min) + " expected");
      return true;
    });
  } else if (op == "records" && words.size() == 2) {
    // records of one kind in a strategy's ring, of one feed with feed=, with
    // the sequence and line fields that kind carries
    int st = int(number(words[1]));
    int kind = int(key("kind", 0));
    int count = int(key("count", 0));
    int64_t seq = key("seq", -1), line = key("line", -1), cause = key("cause", -1), feed = key("feed", -1);
    steps_.push_back([=]() {
      int found = 0;
      for (const Record& r : strat_seen_[st].records) {
        if (int((r.word(0) >> 4) & 0xF) != kind) continue;
        if (feed >= 0 && int64_t((r.word(3) >> 8) & 1) != feed) continue;
        found++;
        if ((seq >= 0 && r.word(1) != uint32_t(seq)) || (line >= 0 && int64_t((r.word(3) >> 9) & 1) != line) ||
            (cause >= 0 && int64_t((r.word(0) >> 8) & 0xF) != cause))
          fail("strategy " + std::to_string(st) + " record of kind " + std::to_string(kind) + ": cause " +
               std::to_string((r.word(0) >> 8) & 0xF) + " sequence " + std::to_string(r.word(1)) + " line " +
               std::to_string((r.word(3) >> 9) & 1) + ", expected cause " + std::to_string(cause) + " sequence " +
               std::to_string(seq) + " line " + std::to_string(line));
      }
      if (found != count)
        fail("strategy " + std::to_string(st) + " ring holds " + std::to_string(found) + " records of kind " +
             std::to_string(kind) + (feed >= 0 ? " of feed " + std::to_string(feed) : std::string()) +
             ", expected " + std::to_string(count));
      return true;
    });
  } else if (op == "rings") {
    // with fields, every field of every record; with exact, one record for
    // each order event the block owes a ring with room; with stale, also for
    // each stale cause; early=N wants at least N session records of orders
    // aborted before their Start
    RingChecks checks;
    for (size_t i = 1; i < words.size(); i++) {
      if (words[i] == "fields") checks.fields = true;
      else if (words[i] == "exact") checks.exact = true;
      else if (words[i] == "stale") checks.stale = checks.exact = true;
      else if (words[i] == "replaced") checks.replaced = true;
      else return false;
    }
    checks.early = int(key("early", 0));
    steps_.push_back([=]() {
      check_rings(checks);
      return true;
    });
  } else if (op == "record" && words.size() == 3 && (words[1] == "strategy" || words[1] == "session")) {
    // Fields of one record of a ring: the nth record of a kind of a strategy
    // ring, or the nth record of a session ring. Fields are named as in the
    // record layouts.
    struct Field {
      const char* name;
      int offset, lsb, width;
    };
    static const Field strategy_fields[] = {
        {"phase", 0, 0, 1},   {"cause", 0, 8, 4},   {"strat", 0, 12, 4}, {"count", 0, 16, 16},
        {"seq", 4, 0, 32},    {"last", 8, 0, 32},   {"session", 12, 0, 4}, {"feed", 12, 8, 1},
        {"line", 12, 9, 1},   {"rx", 16, 0, 64},    {"tx", 24, 0, 64},   {"price", 32, 0, 32},
        {"qty", 36, 0, 32},   {"clord", 40, 0, 32}, {"tcp", 44, 0, 32}};
    static const Field session_fields[] = {
        {"phase", 0, 0, 1},  {"frame", 0, 4, 2}, {"aborted", 0, 8, 1}, {"strat", 0, 12, 4},
        {"length", 0, 16, 16}, {"tcp", 4, 0, 32}, {"clord", 8, 0, 32}, {"session", 12, 0, 4},
        {"tx", 16, 0, 64},   {"rx", 24, 0, 64},  {"price", 32, 0, 32}, {"qty", 36, 0, 32}};
    bool session = words[1] == "session";
    int index = int(number(words[2]));
    int kind = int(key("kind", -1));
    size_t nth = size_t(key("nth", 0));
    std::vector<std::pair<Field, uint64_t>> want;
    for (const auto& entry : keys) {
      if (entry.first == "kind" || entry.first == "nth") continue;
      const Field* found = nullptr;
      const Field* fields = session ? session_fields : strategy_fields;
      size_t count = session ? std::size(session_fields) : std::size(strategy_fields);
      for (size_t i = 0; i < count; i++)
        if (entry.first == fields[i].name) found = &fields[i];
      if (!found) return false;
      want.push_back({*found, number(entry.second)});
    }
    if (!session && kind < 0) return false;
    std::string label = line;
    steps_.push_back([=]() {
      const RingSeen& seen = session ? session_seen_[index] : strat_seen_[index];
      size_t seen_of_kind = 0;
      for (const Record& r : seen.records) {
        if (!session && int((r.word(0) >> 4) & 0xF) != kind) continue;
        if (seen_of_kind++ != nth) continue;
        for (const auto& field : want) {
          uint64_t value = 0;
          for (int b = 7; b >= 0; b--) value = value << 8 | r.bytes[size_t(field.first.offset + b)];
          value = (value >> field.first.lsb) & (field.first.width == 64 ? ~0ull : (1ull << field.first.width) - 1);
          if (value != field.second)
            fail(label + ": " + field.first.name + " is " + std::to_string(value) + ", expected " +
                 std::to_string(field.second));
        }
        return true;
      }
      fail(label + ": the ring holds " + std::to_string(seen_of_kind) + " such records");
      return true;
    });
  } else if (op == "tx-stall" && words.size() == 2) {
    // From now on the PCS of an order port is not ready for `cycles` cycles
    // from `after` cycles past the end of each frame, so that the next grant
    // waits longer for its Start.
    int line = kFeedPorts + int(number(words[1]));
    uint64_t after = uint64_t(key("after", 0)), cycles = uint64_t(key("cycles", 1));
    auto counted = std::make_shared<size_t>(0);
    auto from = std::make_shared<uint64_t>(kNever);
    steps_.push_back([=]() {
      *counted = tx_[line].frames.size();
      watchers_.push_back([=]() {
        const std::vector<TxFrame>& frames = tx_[line].frames;
        if (frames.size() < *counted) *counted = frames.size();
        if (frames.size() > *counted) {
          *counted = frames.size();
          *from = frames.back().end_cycle + after;
        }
        if (*from != kNever && cycle_ >= *from && cycle_ < *from + cycles) tx_[line].gaps().force_gap();
      });
      return true;
    });
  } else if (op == "memory-error" && words.size() == 3 && words[1] == "session") {
    // The host memory answers SLVERR to the given write into a session ring,
    // after `delay` cycles if given. Later responses wait behind it, because
    // the event master uses one ID.
    MemoryError error;
    error.session = int(number(words[2]));
    error.write = uint64_t(key("write", 1));
    error.delay = uint64_t(key("delay", 0));
    memory_errors_.push_back(error);
  } else if (op == "memory-delay" && words.size() == 2) {
    // From here on the host memory answers the next `writes` event writes,
    // of any ring, the given number of cycles after their data.
    uint64_t cycles = number(words[1]);
    uint64_t writes = uint64_t(key("writes", 1));
    steps_.push_back([=]() {
      memory_delay_ = cycles;
      memory_delayed_ = writes;
      return true;
    });
  } else if (op == "memory-stall" && words.size() == 2) {
    // From now on the host memory takes no event address or data beat for
    // the given number of cycles. Write responses still come.
    uint64_t cycles = number(words[1]);
    steps_.push_back([=]() {
      stall_from_ = cycle_;
      stall_until_ = cycle_ + cycles;
      return true;
    });
  } else if (op == "stall-sent" && words.size() == 2) {
    // frames of a session that started during the last memory stall, after
    // a drain
    int session = int(number(words[1]));
    int64_t least = key("least", 0), most = key("most", INT64_MAX);
    steps_.push_back([=]() {
      int64_t count = 0;
      for (const SessionFrame& frame : session_frames_[session])
        count += frame.start >= stall_from_ && frame.start < stall_until_;
      std::printf("session %d: %lld frames started during the memory stall from cycle %llu to %llu\n", session,
                  (long long)count, (unsigned long long)stall_from_, (unsigned long long)stall_until_);
      if (count < least || count > most)
        fail("session " + std::to_string(session) + " started " + std::to_string(count) +
             " frames during the memory stall, expected " + std::to_string(least) + " to " +
             (most == INT64_MAX ? std::string("any") : std::to_string(most)));
      return true;
    });
  } else if (op == "lossless" && words.size() == 1) {
    // every generated message delivered, unless a packet was lost on both lines
    steps_.push_back([=]() {
      for (int f = 0; f < kFeeds; f++) {
        if (lost_on_both_) continue;
        uint32_t addr = UT_REG_FEED(f, UT_FR_MSG_COUNT);
        access(false, addr, 0, kAdmin, kOkay, true, uint32_t(generated_[f]), true);
        std::printf("line rate: feed %d, %llu messages sent on each line\n", f, (unsigned long long)generated_[f]);
      }
      return true;
    });
  } else if (op == "orders-pcap" && words.size() == 2) {
    std::string path = words[1];
    if (path.find('/') == std::string::npos && !opt_.config.empty()) {
      size_t slash = opt_.config.rfind('/');
      if (slash != std::string::npos) path = opt_.config.substr(0, slash + 1) + path;
    }
    if (!pcap_out_.is_open()) {
      if (!pcap_out_.open(path)) fail("cannot write " + path);
      orders_pcap_ = path;
    }
  } else if (op == "drain") {
    steps_.push_back([=]() {
      for (int p = 0; p < kPorts; p++)
        if (!rx_[p].idle()) return false;
      if (!axil_.idle() || !axil_pipe_.idle() || !to_model_.empty()) return false;
      if (!host_out_.empty()) return false;
      if (cycle_ < last_tx_activity_ + kDrainQuietCycles || cycle_ < last_rx_activity_ + kDrainQuietCycles)
        return false;
      model_.advance(cycle_);
      wire_sequence(true);
      match_orders(true);
      settle_verdicts(true);
      close_orders(false);
      for (int p = 0; p < kPorts; p++) {
        if (!host_wait_[p].empty())
          fail("port " + std::to_string(p) + ": " + std::to_string(host_wait_[p].size()) +
               " host frames taken from s_axis were never sent");
        host_wait_[p].clear();
      }
      return true;
    });
  } else if (op == "host" && words.size() == 2) {
    // host frames from a pcap, for a session or a line port
    std::string path = words[1];
    if (path.find('/') == std::string::npos && !opt_.config.empty()) {
      size_t slash = opt_.config.rfind('/');
      if (slash != std::string::npos) path = opt_.config.substr(0, slash + 1) + path;
    }
    std::vector<PcapPacket> packets;
    std::string error;
    if (!pcap_read(path, packets, error)) {
      fail(error);
      return true;
    }
    int session = int(key("session", -1));
    bool retx = key("retx", 0) != 0;
    int port = session >= 0 ? kFeedPorts + session / kSessionsPerPort : int(key("port", 0));
    steps_.push_back([=]() {
      for (const PcapPacket& packet : packets) {
        HostFrame frame;
        frame.bytes = packet.data;
        frame.port = port;
        frame.session = session;
        frame.retx = retx;
        host_out_.push_back(frame);
      }
      return true;
    });
  } else if (op == "rx" && words.size() == 2) {
    // frames on one line port, outside the feed set-up, with bad=i,j for a
    // corrupt FCS
    std::string path = words[1];
    if (path.find('/') == std::string::npos && !opt_.config.empty()) {
      size_t slash = opt_.config.rfind('/');
      if (slash != std::string::npos) path = opt_.config.substr(0, slash + 1) + path;
    }
    std::vector<PcapPacket> packets;
    std::string error;
    if (!pcap_read(path, packets, error) || packets.empty()) {
      fail(error.empty() ? path + " holds no frame" : error);
      return true;
    }
    int port = int(key("port", 0));
    std::vector<int> bad;
    if (keys.count("bad")) {
      std::stringstream list(keys["bad"]);
      for (std::string item; std::getline(list, item, ',');) bad.push_back(int(number(item)));
    }
    steps_.push_back([=]() {
      uint64_t base_time = packets.front().time_ns;
      for (size_t i = 0; i < packets.size(); i++) {
        uint64_t at = cycle_ + uint64_t(double(packets[i].time_ns - base_time) / kClockPeriodNs);
        bool corrupt = std::find(bad.begin(), bad.end(), int(i)) != bad.end();
        push_frame(port, packets[i].data, at, corrupt, -1, {});
      }
      return true;
    });
  } else if (op == "share" && words.size() == 1) {
    // shares of the order frames sent on one port, against the weights
    int port = int(key("port", 0));
    size_t from = size_t(key("from", 0)), count = size_t(key("count", 0));
    double tolerance = double(key("tol10", 20)) / 10.0;
    std::string label = keys.count("label") ? keys["label"] : "share";
    for (char& c : label)
      if (c == '_') c = ' ';
    steps_.push_back([=]() {
      check_share(port, from, count, tolerance, label);
      return true;
    });
  } else if (op == "next-seq" && words.size() == 2) {
    // committed H of a feed, in the model and in NEXT_SEQ
    int f = int(number(words[1]));
    uint32_t want = uint32_t(key("val", 0));
    uint32_t addr = 0x0808 + 64 * uint32_t(f);
    steps_.push_back([=]() {
      uint32_t data = 0, mask = 0;
      model_.axil_read(addr, kAdmin, data, mask);
      if (data != want) fail("feed " + std::to_string(f) + ": model H " + std::to_string(data) + ", test expects " +
                             std::to_string(want));
      return true;
    });
    access(false, addr, 0, kAdmin, kOkay, false, want, true);
  } else if (op == "tx-always-ready" && words.size() == 2) {
    // no PCS gap cycle on an order port's transmit side from now on
    int line = kFeedPorts + int(number(words[1]));
    steps_.push_back([=]() {
      tx_[line].gaps().hold_off(INT32_MAX);
      return true;
    });
  } else if (op == "weight-pulse" && words.size() == 1) {
    // Pairs of WEIGHT writes of one strategy, the first setting high and the
    // second low, timed so that their responses come at the given offsets
    // from one decision of a port that sends back to back, one pair every
    // few frames.
    int line = kFeedPorts + int(key("port", 0));
    uint32_t addr = 0x1004 + 64 * uint32_t(key("strat", 0));
    int64_t raise = key("raise", -1), lower = key("lower", 13);
    uint32_t high = uint32_t(key("high", 4)), low = uint32_t(key("low", 1));
    int pulses = int(key("count", 1));
    size_t every = size_t(key("every", 4));
    struct Pulse {
      int done = 0, open = 0;
      size_t next_frame = 0;
    };
    auto state = std::make_shared<Pulse>();
    steps_.push_back([=]() {
      if (state->open) return false;
      if (state->done == pulses) return true;
      const std::vector<TxFrame>& frames = tx_[line].frames;
      size_t n = frames.size();
      if (n < 3 || n < state->next_frame) return false;
      uint64_t period = frames[n - 1].start_cycle - frames[n - 2].start_cycle;
      if (frames[n - 2].start_cycle - frames[n - 3].start_cycle != period) return false;

      // the first decision far enough ahead for both writes
      uint64_t latency = pulse_latency_ ? pulse_latency_ : 3;
      int64_t decision = int64_t(frames[n - 1].start_cycle + period - kDecisionToStart);
      while (decision + std::min(raise, lower) - int64_t(latency) < int64_t(cycle_) + 1) decision += int64_t(period);
      for (int which = 0; which < 2; which++) {
        AxilAccess a;
        a.write = true;
        a.addr = addr;
        a.data = which == 0 ? high : low;
        a.user = kAdmin;
        a.not_before = uint64_t(decision + (which == 0 ? raise : lower) - int64_t(latency));
        uint64_t driven = a.not_before;
        a.done = [=](int resp, uint32_t, uint64_t) {
          if (resp != expect_resp_) fail("WEIGHT write response differs from the model");
          pulse_latency_ = cycle_ - driven;
          state->open--;
        };
        state->open++;
        axil_.push(a);
      }
      state->done++;
      state->next_frame = n + every;
      return false;
    });
  } else if (op == "sched" && words.size() == 1) {
    // grants of a saturated port against the model's deficit round robin
    int port = int(key("port", 0));
    size_t from = size_t(key("from", 1)), count = size_t(key("count", 0));
    std::string upto = keys.count("upto") ? keys["upto"] : "";
    int64_t tolerance = key("tol", 0);
    std::vector<int> queued;
    std::stringstream list(keys.count("strats") ? keys["strats"] : "");
    for (std::string item; std::getline(list, item, ',');) queued.push_back(int(number(item)));
    std::string label = keys.count("label") ? keys["label"] : "sched";
    for (char& c : label)
      if (c == '_') c = ' ';
    steps_.push_back([=]() {
      size_t window = count;
      if (!upto.empty()) {
        // every grant decided before the named phase began
        window = 0;
        for (const auto& phase : phases_) {
          if (phase.second != upto) continue;
          const std::vector<uint64_t>& starts = wire_starts_[size_t(port)];
          size_t end = from;
          while (end < starts.size() && starts[end] - kDecisionToStart < phase.first) end++;
          window = end - from;
        }
      }
      check_sched(port, queued, from, window, tolerance, label);
      return true;
    });
  } else if (op == "bucket" && words.size() == 1) {
    // frame starts of a session (throttle) or a strategy (share bucket)
    // against the token bucket programmed for it
    bool session = keys.count("session") != 0;
    int index = int(session ? key("session", 0) : key("strat", 0));
    double tolerance = double(key("tol10", 30)) / 10.0;
    steps_.push_back([=]() {
      uint32_t rate = 0, depth = 0, mask = 0;
      model_.axil_read(session ? UT_REG_SESS(index, UT_SE_RATE) : UT_REG_STRAT(index, UT_SR_SHARE_RATE), kAdmin,
                       rate, mask);
      model_.axil_read(session ? UT_REG_SESS(index, UT_SE_DEPTH) : UT_REG_STRAT(index, UT_SR_SHARE_DEPTH), kAdmin,
                       depth, mask);
      std::string what = (session ? "session " : "strategy ") + std::to_string(index) +
                         (session ? " throttle" : " share bucket");
      check_bucket(what, session ? session_starts_[index] : strat_starts_[index], rate, depth & UT_SE_DEPTH_MASK,
                   tolerance);
      return true;
    });
  } else if (op == "ttl-count" && words.size() == 1) {
    int st = int(key("st", 0));
    uint64_t least = uint64_t(key("least", 1));
    steps_.push_back([=]() {
      uint32_t dropped = 0, mask = 0;
      model_.axil_read(UT_STRAT_WINDOW(st) | UT_REG_S_REASON(kRejTtl), uint8_t(st), dropped, mask);
      std::printf("strategy %d: %u orders dropped for their TTL, %zu sent\n", st, dropped, strat_starts_[st].size());
      if (dropped < least)
        fail("strategy " + std::to_string(st) + ": " + std::to_string(dropped) + " TTL drops, the test needs " +
             std::to_string(least));
      return true;
    });
  } else if (op == "phase" && words.size() == 2) {
    std::string name = words[1];
    steps_.push_back([=]() {
      phases_.push_back({cycle_, name});
      return true;
    });
  } else if (op == "isolation" && words.size() == 1) {
    // a victim's worst reaction with an aggressor against the same run
    // without it
    int victim = int(key("victim", 0));
    int limit = int(key("limit", 0));
    std::string alone = keys["alone"], with = keys["with"];
    steps_.push_back([=]() {
      auto worst = [&](const std::string& phase) {
        auto found = phase_reaction_.find(phase);
        return found == phase_reaction_.end() ? -1 : found->second[size_t(victim)];
      };
      int before = worst(alone), after = worst(with);
      std::printf("isolation: strategy %d reaction max %d cycles alone, %d cycles with the aggressor, rise %d "
                  "cycles, limit %d\n", victim, before, after, after - before, limit);
      if (before < 0 || after < 0) fail("isolation: the victim sent no order in one of the phases");
      else if (after - before > limit)
        fail("isolation: strategy " + std::to_string(victim) + " reaction rises by " + std::to_string(after - before) +
             " cycles, limit " + std::to_string(limit));
      return true;
    });
  } else if (op == "hist-check" && words.size() == 1) {
    // the 32 bins of a strategy's histogram, read in its own window, add up
    // to its sent orders
    int st = int(key("st", 0));
    auto total = std::make_shared<uint64_t>(0);
    for (int bin = 0; bin < 32; bin++) {
      table(1 + st, kUnitTime, 0, uint32_t(bin), Wide(), false, false, 0);
      auto issued = std::make_shared<bool>(false), finished = std::make_shared<bool>(false);
      steps_.push_back([=]() {
        if (!*issued) {
          *issued = true;
          AxilAccess a;
          a.addr = UT_STRAT_WINDOW(st) | UT_REG_DATA0;
          a.user = uint8_t(st);
          a.done = [=](int, uint32_t rdata, uint64_t) {
            *finished = true;
            *total += rdata;
          };
          axil_.push(a);
        }
        return *finished;
      });
    }
    steps_.push_back([=]() {
      uint32_t sent = 0, mask = 0;
      model_.axil_read(UT_STRAT_WINDOW(st) | UT_REG_S_ORDERS, uint8_t(st), sent, mask);
      std::printf("strategy %d histogram total %llu, orders sent %u\n", st, (unsigned long long)*total, sent);
      if (sent == 0) fail("strategy " + std::to_string(st) + " sent no order, so its histogram was not checked");
      if (*total != sent)
        fail("strategy " + std::to_string(st) + " histogram holds " + std::to_string(*total) + " orders, " +
             std::to_string(sent) + " were sent");
      return true;
    });
  } else if (op == "host-rx" && words.size() == 2 && words[1] == "on") {
    steps_.push_back([=]() {
      host_rx_on_ = true;
      return true;
    });
  } else if (op == "host-rx" && words.size() == 1 && keys.count("hold")) {
    uint64_t hold = uint64_t(key("hold", 0));
    steps_.push_back([=]() {
      host_rx_hold_until_ = cycle_ + hold;
      return true;
    });
  } else if (op == "host-rx" && words.size() == 2 && words[1] == "check") {
    uint64_t drops = uint64_t(key("drops", 0));
    steps_.push_back([=]() {
      // stored frames drain after a stall
      if (cycle_ < host_rx_hold_until_ + kDrainQuietCycles || cycle_ < host_rx_last_beat_ + kDrainQuietCycles)
        return false;
      check_host_rx(drops);
      return true;
    });
  } else if (op == "reset" || op == "reset-now") {
    // Reset at once (mid-traffic) or after the traffic has drained. Options:
    // write=ADDR:VALUE also writes in the first cycle after reset, beside the
    // read of ID; during=PORT sends a frame that starts while rst_n is low
    // and ends after it rises; start=PORT puts a Start character on the port
    // in the first cycle after reset.
    bool now = op == "reset-now";
    uint64_t hold = uint64_t(key("cycles", 5));
    int during = int(key("during", -1));
    int start_port = int(key("start", -1));
    bool has_write = keys.count("write") != 0;
    uint32_t write_addr = 0, write_data = 0;
    if (has_write) {
      size_t colon = keys["write"].find(':');
      write_addr = uint32_t(number(keys["write"].substr(0, colon)));
      write_data = colon == std::string::npos ? 0 : uint32_t(number(keys["write"].substr(colon + 1)));
    }
    auto state = std::make_shared<int>(0);
    auto release = std::make_shared<uint64_t>(0);
    steps_.push_back([=]() {
      if (*state == 0) {
        if (!now) {
          for (int p = 0; p < kPorts; p++)
            if (!rx_[p].idle()) return false;
          if (cycle_ < last_tx_activity_ + kDrainQuietCycles) return false;
        }
        // orders cut off by a reset in mid-traffic cannot be checked
        if (now) {
          wire_sequence(false);
          seen_.clear();
          close_orders(true);
        } else {
          model_.advance(cycle_);
          wire_sequence(true);
          match_orders(true);
          settle_verdicts(true);
          close_orders(false);
        }
        horizon_ = 0;
        for (int p = 0; p < kPorts; p++) {
          tx_[p] = XgmiiMonitor();
          tx_[p].setup(rng_, opt_.tx_gap_rate);
          tx_seen_[p] = 0;
        }
        top_->rst_n = 0;
        in_reset_ = true;
        for (Bucket& bucket : bucket_) bucket = Bucket{0, cycle_};
        next_seq_.clear();
        wire_sessions_.clear();
        for (std::vector<uint32_t>& rewrites : wire_rewrites_) rewrites.clear();
        for (std::deque<TxFrame>& queue : wire_queue_) queue.clear();
        axil_.clear();
        axil_side_.clear();
        on_next_write_.clear();
        model_.reset();
        for (int p = 0; p < kPorts; p++) {
          port_reset_on_[p] = false;
          std::vector<std::pair<uint64_t, uint64_t>>& spans = reset_spans_[p];
          if (!spans.empty() && spans.back().second == ~0ull) spans.back().second = cycle_;
        }
        for (bool& valid : staging_valid_) valid = false;
        for (int p = 0; p < kPorts; p++) setup_rx(p);
        for (int p = 0; p < kPorts; p++) sent_seen_[p] = 0;
        to_model_.clear();
        *release = cycle_ + hold;

        // a frame of about hold + 6 words, so that it straddles the release
        if (during >= 0 && during < kPorts) {
          size_t bytes = std::max<size_t>(60, 4 * (hold + 6) - 13);
          std::vector<uint8_t> payload(bytes - 42, 0);
          payload[4] = 0x5A;
          push_frame(during, udp_frame(payload, kStdGroup, kStdUdpPort), cycle_ + 1, false, -1, {}, true);
        }
        *state = 1;
        return false;
      }
      if (*state == 1 && cycle_ >= *release) {
        top_->rst_n = 1;
        reset_release_ = cycle_;
        *state = 2;

        // Accesses are presented from the cycle after rst_n rises, while the
        // synchronizer still holds the block in reset, and must be taken in
        // the first cycle after reset ends.
        AxilAccess a;
        a.addr = UT_GLOBAL_WINDOW | UT_REG_ID;
        a.user = kAdmin;
        a.not_before = cycle_ + 1;
        a.accept_by = cycle_ + 2;
        a.done = [this](int resp, uint32_t rdata, uint64_t at) {
          if (resp != kOkay || rdata != UT_ID_VALUE) fail("first read after reset read " + hex32(rdata));
          if (at != reset_release_ + 2) fail("first read after reset taken in cycle " + std::to_string(at));
        };
        if (has_write) {
          axil_side_.push(a);
          AxilAccess w;
          w.write = true;
          w.addr = write_addr;
          w.data = write_data;
          w.user = write_addr >> UT_WINDOW_SHIFT ? uint8_t((write_addr >> UT_WINDOW_SHIFT) - 1) : kAdmin;
          w.not_before = cycle_ + 1;
          w.accept_by = cycle_ + 2;
          w.done = [this](int resp, uint32_t, uint64_t at) {
            if (resp != kOkay) fail("first write after reset refused");
            if (at != reset_release_ + 2) fail("first write after reset taken in cycle " + std::to_string(at));
          };
          axil_.push(w);
          int window = int(write_addr >> UT_WINDOW_SHIFT);
          if (window <= kStrats) staging_valid_[window] = false;
        } else {
          axil_.push(a);
        }

        // a frame whose Start is on the pins in the first cycle after reset
        if (start_port >= 0 && start_port < kPorts) {
          std::vector<uint8_t> payload(40, 0);
          payload[4] = 0xA5;
          rx_[start_port].gaps().hold_off(4);
          push_frame(start_port, udp_frame(payload, kStdGroup, kStdUdpPort), cycle_ + 2, false, -1, {});
        }
        return false;
      }
      if (*state == 2 && cycle_ >= reset_release_ + 2) {
        in_reset_ = false;
        *state = 3;
      }
      if (*state == 3) {
        if (start_port >= 0 && start_port < kPorts && cycle_ == reset_release_ + 3) {
          uint64_t begun = 0;
          bool started = rx_[start_port].in_frame(begun);
          if (!started || begun != reset_release_ + 2)
            fail("Start character on port " + std::to_string(start_port) +
                 " not driven in the first cycle after reset");
        }
        return cycle_ > reset_release_ + 3 && axil_side_.idle();
      }
      return false;
    });
  } else if (op == "on-start" && words.size() == 6 && words[3] == "w") {
    // a register write timed from the next Start character on a port
    int port = int(number(words[1]));
    uint64_t delay = number(words[2]);
    uint32_t addr = uint32_t(number(words[4]));
    uint32_t data = uint32_t(number(words[5]));
    auto armed = std::make_shared<bool>(true);
    watchers_.push_back([=]() {
      if (!*armed || !tx_[port].in_frame()) return;
      *armed = false;
      AxilAccess a;
      a.write = true;
      a.addr = addr;
      a.data = data;
      a.user = kAdmin;
      a.not_before = cycle_ + delay;
      a.done = [=](int resp, uint32_t, uint64_t) {
        if (resp != expect_resp_) fail("timed write " + hex32(addr) + " response differs from the model");
      };
      axil_.push(a);
    });
  } else if (op == "quiet" && words.size() == 2) {
    // no receive frame on any port now, none due within the given cycles,
    // and every ended frame already with the model
    uint64_t margin = number(words[1]);
    steps_.push_back([=]() {
      for (int p = 0; p < kPorts; p++)
        if (!rx_[p].quiet(cycle_, margin)) return false;
      return to_model_.empty();
    });
  } else if (op == "start-within" && words.size() == 3) {
    // after the next accepted write, the port must show a Start character
    // within the given cycles
    int port = int(number(words[1]));
    uint64_t limit = number(words[2]);
    auto accepted = std::make_shared<uint64_t>(0);
    auto armed = std::make_shared<bool>(true);
    steps_.push_back([=]() {
      on_next_write_.push_back([=]() { *accepted = cycle_; });
      return true;
    });
    watchers_.push_back([=]() {
      if (!*armed || *accepted == 0) return;
      // the monitor has sampled cycle_ - 1
      if (tx_[port].in_frame()) {
        *armed = false;
        uint64_t start = cycle_ - 1;
        if (opt_.verbose)
          std::printf("port %d Start %llu cycles after the write\n", port, (unsigned long long)(start - *accepted));
        if (start > *accepted + limit)
          fail("port " + std::to_string(port) + " Start " + std::to_string(start - *accepted) +
               " cycles after the write accepted in cycle " + std::to_string(*accepted) + ", limit " +
               std::to_string(limit));
      } else if (cycle_ > *accepted + limit + 1) {
        *armed = false;
        fail("port " + std::to_string(port) + " shows no Start within " + std::to_string(limit) +
             " cycles of the write accepted in cycle " + std::to_string(*accepted));
      }
    });
  } else if (op == "allow" && words.size() == 2 && words[1] == "queue_full") {
    opt_.allow_queue_full = true;
  } else if (op == "allow" && words.size() == 2 && words[1] == "no_orders") {
    opt_.allow_no_orders = true;
  } else if (op == "reach" && words.size() == 2 &&
             (words[1] == "either_way" || words[1] == "free_first" || words[1] == "clear_missed")) {
    opt_.reach.push_back(words[1]);
  } else if (op == "regmap" && words.size() == 2) {
    regcheck_map(regcheck_, int(number(words[1])));
  } else if (op == "axil-pipe" && words.size() == 3) {
    int strat = int(number(words[2]));
    if (words[1] == "read")
      regcheck_read_pipeline(regcheck_, strat, false);
    else if (words[1] == "rready")
      regcheck_read_pipeline(regcheck_, strat, true);
    else if (words[1] == "mixed")
      regcheck_mixed(regcheck_, strat);
    else if (words[1] == "counters")
      regcheck_counters(regcheck_, strat, int(key("rounds", 20)));
    else
      return false;
    regcheck_report(regcheck_, true);
  } else if (op == "check") {
    steps_.push_back([=]() {
      final_reads();
      return true;
    });
  } else {
    return false;
  }
  return true;
}

// ----------------------------------------------------------------------------
// Order matching
// ----------------------------------------------------------------------------
void Harness::match_orders(bool final) {
  order_done_.resize(model_.orders.size(), 0);
  sent_.resize(model_.orders.size());
  std::stable_sort(seen_.begin(), seen_.end(),
                   [](const SeenFrame& a, const SeenFrame& b) { return a.frame.start_cycle < b.frame.start_cycle; });

  // An order whose verdict was bad well before a frame started cannot be
  // that frame, nor one whose verdict came well before a whole frame ended.
  // Feeds that carry the same messages give identical orders, and the good
  // copy's order is then the one sent.
  auto known_bad_before = [&](const ModelOrder& order, uint64_t cycle) {
    uint64_t verdict = kNever;
    if (order.bad) verdict = order.verdict_cycle;
    if (order.leg_bad) verdict = std::min(verdict, order.leg_verdict_cycle);
    return verdict != kNever && verdict + kVerdictSlack < cycle;
  };

  // open orders by order port, in model order
  for (; orders_indexed_ < model_.orders.size(); orders_indexed_++) {
    const ModelOrder& order = model_.orders[orders_indexed_];
    if (order.reason == kPass) open_[size_t(order.order_port)].push_back(int(orders_indexed_));
  }
  for (std::vector<int>& list : open_) {
    size_t kept = 0;
    for (int i : list)
      if (!order_done_[size_t(i)] && model_.orders[size_t(i)].reason == kPass) list[kept++] = i;
    list.resize(kept);
  }

  std::vector<SeenFrame> later;
  std::vector<char> port_waits(kPorts, 0);
  for (const SeenFrame& seen : seen_) {
    const TxFrame& frame = seen.frame;
    int order_port = seen.port - kFeedPorts;
    char where[96];
    std::snprintf(where, sizeof where, "order port %d frame at cycle %llu", order_port,
                  (unsigned long long)frame.start_cycle);
    if (order_port < 0) continue;
    if (!final && (port_waits[size_t(seen.port)] || frame.start_cycle >= fired_until())) {
      port_waits[size_t(seen.port)] = 1;
      later.push_back(seen);
      continue;
    }
    if (take_host_frame(seen)) continue;

    // The oldest open order of each strategy and feed, or any open one if
    // queues may overflow. Across feeds the earlier deciding byte goes first,
    // and on a tie with the same deciding offset feed 0 goes first.
    auto open_for = [&](size_t i) {
      const ModelOrder& order = model_.orders[i];
      return !order_done_[i] && order.reason == kPass && order.order_port == order_port &&
             !known_bad_before(order, frame.start_cycle) &&
             (frame.aborted || !known_bad_before(order, frame.end_cycle));
    };
    int found = -1;
    const std::vector<int>& open = open_[size_t(order_port)];

    // An order may have found its strategy's queue full when 4 orders of the
    // strategy that fired before it started after it could have passed the
    // risk gate. Only the reject counters can tell, so such an order holds
    // no later one back, and the later match counts it as a queue-full reject.
    auto may_find_full = [&](size_t i) {
      const ModelOrder& order = model_.orders[i];
      uint64_t gate = first_decide(i) + kReactionTarget;
      int queued = 0;
      for (size_t j = i; j-- > 0 && i - j <= 256 && queued < kQueueDepth;) {
        const ModelOrder& other = model_.orders[j];
        if (other.strat == order.strat && sent_[j].on_wire && sent_[j].start > gate) queued++;
      }
      return queued >= kQueueDepth;
    };

    // An optional order ahead of the head may never have fired.
    std::vector<std::vector<int>> head(kStrats, std::vector<int>(kFeeds, -1));
    for (int index : open) {
      size_t i = size_t(index);
      const ModelOrder& order = model_.orders[i];
      if (!open_for(i)) continue;
      int& first = head[order.strat][order.feed];
      if (first < 0 || model_.orders[size_t(first)].optional || may_find_full(size_t(first))) first = int(i);
    }
    auto in_turn = [&](size_t i) {
      const ModelOrder& order = model_.orders[i];
      int firm = head[order.strat][order.feed];
      if (int(i) > firm) return false;
      uint64_t mine = earliest_decide(i);
      for (int f = 0; f < kFeeds; f++) {
        int other = head[order.strat][f];
        // an optional order may never have fired, so it holds no other back
        if (other < 0 || f == order.feed || model_.orders[size_t(other)].optional) continue;
        uint64_t theirs = first_decide(size_t(other));
        if (theirs + kFeedOrderWindow < mine) return false;
        if (theirs == mine && f < order.feed && model_.orders[size_t(other)].decide_offset == order.decide_offset)
          return false;
      }
      return true;
    };

    // A frame cut by a verdict ends within a few cycles of it. Another order
    // of the strategy may have left its queue for its own verdict, so the
    // queue order does not apply.
    auto cut_by_verdict = [&](const ModelOrder& order) {
      uint64_t verdict = kNever;
      if (order.bad) verdict = order.verdict_cycle;
      if (order.leg_bad) verdict = std::min(verdict, order.leg_verdict_cycle);
      return verdict != kNever && verdict <= frame.end_cycle && verdict + kVerdictSlack >= frame.end_cycle;
    };

    // IPv4 ident and checksum are checked on their own below
    auto differs = [](size_t at) { return at != 18 && at != 19 && at != 24 && at != 25 && at != 50 && at != 51; };
    auto same_bytes = [&](const TxFrame& sent, const std::vector<uint8_t>& want) {
      if (!sent.aborted && sent.bytes.size() != want.size()) return false;
      size_t compare = sent.aborted ? std::min(sent.bytes.size(), want.size()) : want.size();
      for (size_t b = 0; b < compare; b++)
        if (differs(b) && sent.bytes[b] != want[b]) return false;
      return true;
    };

    // Whether an optional order fired is left open, so a whole frame that
    // fits both it and a firm order of its strategy behind it goes by the
    // port's later frames of the same bytes. Every order is sent after its
    // deciding byte, so when those frames cannot all follow the deciding
    // bytes of the firm orders, the optional order fired. When the optional
    // order has it, the next firm order must start within its bound of the
    // waits outside the target, so once that bound has passed with no frame,
    // the optional order never fired. Until either holds the frame waits.
    enum Choice { kTakeOptional, kPassOptional, kUndecided };
    auto optional_choice = [&](size_t optional_index) {
      const ModelOrder& optional = model_.orders[optional_index];
      std::vector<size_t> chain;
      for (int index : open) {
        size_t j = size_t(index);
        const ModelOrder& other = model_.orders[j];
        if (j > optional_index && open_for(j) && other.strat == optional.strat && other.session == optional.session &&
            other.frame == optional.frame)
          chain.push_back(j);
      }

      // later frames of the same order, whatever the session fields
      size_t clord = model_.clord_offset(optional);
      auto session_field = [&](size_t at) {
        return at == 18 || at == 19 || at == 24 || at == 25 || (at >= 38 && at < 46) || (at >= 48 && at < 52) ||
               (at >= clord && at < clord + 4);
      };
      std::vector<const TxFrame*> frames(1, &frame);
      for (const SeenFrame& other : seen_) {
        const std::vector<uint8_t>& b = other.frame.bytes;
        if (other.port != seen.port || other.frame.start_cycle <= frame.start_cycle) continue;
        if (other.frame.aborted ? b.size() > optional.frame.size() : b.size() != optional.frame.size()) continue;
        bool same = true;
        for (size_t at = 0; at < b.size() && same; at++)
          same = session_field(at) || b[at] == optional.frame[at];
        if (!same) continue;
        if (other.frame.aborted) break;
        frames.push_back(&other.frame);
      }

      // Frames given to the orders in turn, an optional one passed over when
      // the frame starts before its deciding byte. A frame left without an
      // order may still get one the model has not fired yet.
      enum Fit { kFits, kFitsSoFar, kNoFit };
      auto assign = [&](size_t from, size_t& next) {
        next = 0;
        for (size_t k = from; k < frames.size(); k++) {
          uint64_t start = frames[k]->start_cycle;
          while (next < chain.size() && model_.orders[chain[next]].optional &&
                 start <= earliest_decide(chain[next]))
            next++;
          if (next == chain.size()) return final || start < fired_until() ? kNoFit : kFitsSoFar;
          if (start <= earliest_decide(chain[next])) return kNoFit;
          next++;
        }
        return kFits;
      };
      size_t next = 0;
      Fit unfired = assign(0, next);
      if (unfired == kNoFit) return kTakeOptional;
      Fit fired = assign(1, next);
      if (final || fired == kNoFit) return kPassOptional;
      if (fired == kFitsSoFar || unfired == kFitsSoFar) return kUndecided;
      while (next < chain.size() && model_.orders[chain[next]].optional) next++;
      if (next == chain.size()) return kPassOptional;

      const TxFrame& last = *frames.back();
      uint64_t ahead = 0;
      for (const SeenFrame& other : seen_)
        ahead += other.port == seen.port && other.frame.start_cycle > last.start_cycle;
      uint64_t bound = std::max(first_decide(chain[next]) + kHeldReadSlack, last.end_cycle) + kReactionTarget +
                       kPortBusyMargin + kLongestFrameCycles * ahead +
                       stalls_between(seen.port, last.start_cycle, cycle_);
      if (cycle_ > bound && !tx_[seen.port].in_frame()) return kPassOptional;
      return kUndecided;
    };

    // An optional order is taken only when no other order matches, unless
    // the port's later frames show that it fired. A frame cut before its
    // headers have left can be told from no other order by its bytes, so it
    // first goes to an order whose bad verdict cut it and that could have
    // been granted by its Start, at the head of its strategy's queue if one
    // is, and a cut frame passes an optional order over for the firm order
    // behind it when it starts late enough to be the firm one's.
    // The order is sent as the first of its ways that fired, so the frame
    // may be any way that the model could not rule out.
    auto matching_way = [&](size_t i) {
      const ModelOrder& order = model_.orders[i];
      if (same_bytes(frame, model_.patch_session(order))) return 0;
      for (size_t k = 0; k < order.alternatives.size(); k++) {
        const ModelOrder& way = order.alternatives[k];
        if (way.reason == kPass && frame.start_cycle > way.decide_cycle && same_bytes(frame, model_.patch_session(way)))
          return int(k + 1);
      }
      return -1;
    };
    bool undecided = false;
    int found_way = -1, over_bound = -1, over_way = -1;
    for (int pass = frame.aborted ? -2 : 0; pass < 2 && found < 0 && !undecided; pass++) {
      for (int index : open) {
        size_t i = size_t(index);
        if (!open_for(i)) continue;
        if (frame.start_cycle <= earliest_decide(i)) continue;
        if (pass < 0 && (!cut_by_verdict(model_.orders[i]) ||
                         frame.start_cycle < earliest_decide(i) + kEarliestGrant || (pass == -2 && !in_turn(i))))
          continue;
        if (pass >= 0 && !opt_.allow_queue_full && strat_ttl(model_.orders[i].strat) == 0 && !in_turn(i)) continue;
        const ModelOrder& candidate = model_.orders[i];
        int way = matching_way(i);
        if (way < 0) continue;
        bool later_firm = false, later_same = false;
        for (int f = 0; f < kFeeds && pass <= 0 && candidate.optional; f++) {
          int firm = head[candidate.strat][f];
          if (firm >= 0 && !model_.orders[size_t(firm)].optional &&
              frame.start_cycle >= earliest_decide(size_t(firm)) + kEarliestGrant) {
            later_firm = true;
            later_same = later_same || same_bytes(frame, model_.patch_session(model_.orders[size_t(firm)]));
          }
        }
        if (later_firm && later_same && !frame.aborted) {
          Choice choice = optional_choice(i);
          if (choice == kUndecided) {
            undecided = true;
            break;
          }
          later_firm = choice == kPassOptional;
        }
        if (later_firm) continue;

        // Where queues may overflow, an identical order behind this one may
        // be the one sent, this one having found its queue full. A frame
        // goes to an order only within that order's own bound, unless no
        // order fits it.
        const ModelOrder& chosen = way > 0 ? candidate.alternatives[size_t(way - 1)] : candidate;
        if (opt_.allow_queue_full && pass >= 0 && !within_bound(chosen, i, seen.port, frame.start_cycle)) {
          if (over_bound < 0) {
            over_bound = int(i);
            over_way = way;
          }
          continue;
        }
        found = int(i);
        found_way = way;
        break;
      }
    }
    if (found >= 0 && over_bound >= 0) later_identical_++;
    if (found < 0 && over_bound >= 0) {
      found = over_bound;
      found_way = over_way;
      undecided = false;
    }
    if (found < 0 && !final) {
      port_waits[size_t(seen.port)] = 1;
      later.push_back(seen);
      continue;
    }
    if (!frame.problem.empty()) fail(std::string(where) + ": " + frame.problem);
    if (!frame.aborted && !frame.fcs_ok) fail(std::string(where) + ": bad FCS");
    if (!frame.aborted && pcap_out_.is_open())
      pcap_out_.write(uint64_t(double(frame.start_cycle) * kClockPeriodNs), frame.bytes);
    if (found < 0) {
      uint32_t seq = frame.bytes.size() >= 42 ? uint32_t(frame.bytes[38]) << 24 | frame.bytes[39] << 16 |
                                                    frame.bytes[40] << 8 | frame.bytes[41]
                                              : 0;
      auto word = [&](size_t at) {
        return at + 4 <= frame.bytes.size() ? uint32_t(frame.bytes[at]) << 24 | uint32_t(frame.bytes[at + 1]) << 16 |
                                                  uint32_t(frame.bytes[at + 2]) << 8 | frame.bytes[at + 3]
                                            : 0u;
      };
      fail(std::string(where) + ": no open model order matches (length " + std::to_string(frame.bytes.size()) +
           ", TCP sequence " + hex32(seq) + ", words at 56 and 60 " + hex32(word(56)) + " " + hex32(word(60)) +
           (frame.aborted ? ", aborted" : "") + ")");
      // the frame still held the port, for the idle-port check of later orders
      port_last_end_[size_t(seen.port)] = std::max(port_last_end_[size_t(seen.port)], frame.end_cycle);
      port_frame(seen.port, frame.start_cycle, frame.end_cycle);
      continue;
    }

    // the way sent, and with it what the message added to EXTRA
    if (found_way >= 0) {
      later_way_ += found_way > 0;
      model_.resolve(found, size_t(found_way));
      if (size_t(found) < decide_cache_.size()) decide_cache_[size_t(found)] = 0;
      if (size_t(found) < earliest_cache_.size()) earliest_cache_[size_t(found)] = 0;
    }

    // orders of that strategy passed over were rejected for a full queue,
    // unless their verdict turned out bad, which settles them on its own
    const ModelOrder& order = model_.orders[size_t(found)];
    for (int index : open) {
      size_t i = size_t(index);
      if (index >= found) break;
      ModelOrder& skipped = model_.orders[i];
      if (order_done_[i] || skipped.reason != kPass || skipped.strat != order.strat) continue;
      bool behind =
          skipped.feed == order.feed || first_decide(i) + kFeedOrderWindow < earliest_decide(size_t(found));
      if (skipped.optional && behind) {
        order_done_[i] = 1;
        model_.unfire(int(i));
        orders_optional_++;
        continue;
      }
      if (skipped.feed != order.feed && first_decide(i) + kFeedOrderWindow >= earliest_decide(size_t(found)))
        continue;
      if (skipped.bad || skipped.leg_bad) continue;
      order_done_[i] = 1;
      if (strat_ttl(skipped.strat) != 0) {
        skipped.reason = kRejTtl;
        model_.add_reject(skipped.strat, kRejTtl);
        model_.release(skipped.risk_slot, skipped.qty);
        orders_ttl_++;
        continue;
      }
      skipped.reason = kRejQueue;
      model_.add_reject(skipped.strat);
      model_.release(skipped.risk_slot, skipped.qty);
      orders_queue_rejected_++;
    }
    order_done_[size_t(found)] = 1;
    port_grants_[seen.port].push_back({frame.start_cycle, 0, false});
    Sent& sent = sent_[size_t(found)];
    sent.on_wire = true;
    sent.aborted = frame.aborted;
    sent.start = frame.start_cycle;
    sent.end = frame.end_cycle;

    // A frame is cut only for a bad verdict or a soft reset of its port.
    {
      std::vector<uint8_t> want = model_.patch_session(order);
      auto word = [&](size_t at) {
        return uint32_t(want[at]) << 24 | uint32_t(want[at + 1]) << 16 | uint32_t(want[at + 2]) << 8 | want[at + 3];
      };
      SessionFrame record;
      record.strat = order.strat;
      record.seq = word(38);
      record.length = uint32_t(want.size() - 54);
      record.clord = model_.session_clord(order.session);
      record.price = order.price;
      record.qty = order.qty;
      record.aborted = frame.aborted;
      record.start = frame.start_cycle;
      record.end = frame.end_cycle;
      record.order = found;
      session_frames_[order.session].push_back(record);
      sent.tcp_seq = record.seq;
      sent.clord = record.clord;
      if (!frame.aborted) {
        if (strat_sent_.size() < size_t(kStrats)) strat_sent_.resize(kStrats);
        strat_sent_[size_t(order.strat)].push_back(found);
      }
    }

    if (frame.aborted) {
      bool in_reset = false;
      for (const auto& span : reset_spans_[seen.port])
        if (span.first <= frame.end_cycle && span.second >= frame.start_cycle) in_reset = true;
      std::vector<uint8_t> want = model_.patch_session(order);
      if (frame.bytes.size() > 19 && (frame.bytes[18] != want[18] || frame.bytes[19] != want[19]))
        fail(std::string(where) + ": aborted frame with IPv4 ident " + std::to_string(frame.bytes[18] << 8 | frame.bytes[19]) +
             ", session IPID " + std::to_string(want[18] << 8 | want[19]));
      if (!order.bad && !order.leg_bad && !in_reset)
        fail(std::string(where) + ": order of strategy " + std::to_string(order.strat) +
             " ended with an Error character although its verdict is good and its port was not reset");
      model_.release(order.risk_slot, order.qty);
      model_.add_aborted(order.strat);
      if (strat_aborted_.size() < size_t(kStrats)) strat_aborted_.resize(kStrats);
      strat_aborted_[size_t(order.strat)].push_back(found);
      orders_aborted_++;
      port_last_end_[size_t(seen.port)] = std::max(port_last_end_[size_t(seen.port)], frame.end_cycle);
      port_frame(seen.port, frame.start_cycle, frame.end_cycle);
      order_buckets_take(order, frame.start_cycle);
      continue;
    }

    // IPv4 ident from the session and a header checksum that verifies
    const std::vector<uint8_t>& b = frame.bytes;
    std::vector<uint8_t> want = model_.patch_session(order);
    if (b[18] != want[18] || b[19] != want[19])
      fail(std::string(where) + ": IPv4 ident " + std::to_string(b[18] << 8 | b[19]) + ", session IPID " +
           std::to_string(want[18] << 8 | want[19]));
    uint32_t ip_sum = 0;
    for (size_t i = 14; i < 34; i += 2) ip_sum += uint32_t(b[i]) << 8 | b[i + 1];
    while (ip_sum >> 16) ip_sum = (ip_sum & 0xFFFF) + (ip_sum >> 16);
    if (ip_sum != 0xFFFF) fail(std::string(where) + ": IPv4 header checksum does not verify");

    // TCP checksum over the pseudo header must verify
    size_t ip_len = size_t(b[16]) << 8 | b[17];
    uint32_t sum = 6 + uint32_t(ip_len - 20);
    for (size_t i = 26; i < 34; i += 2) sum += uint32_t(b[i]) << 8 | b[i + 1];
    for (size_t i = 34; i < 14 + ip_len; i += 2) sum += uint32_t(b[i]) << 8 | (i + 1 < 14 + ip_len ? b[i + 1] : 0);
    while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
    if (sum != 0xFFFF) fail(std::string(where) + ": TCP checksum does not verify");

    // limits and bucket of the strategy, independent of the model's decision
    Model::Limits limit = model_.limits(order.strat);
    int64_t price = int32_t(order.price);
    uint64_t abs_price = uint64_t(price < 0 ? -price : price);
    if (limit.kill || order.qty == 0 || order.qty > limit.max_qty || abs_price * order.qty > limit.notional)
      fail(std::string(where) + ": order of strategy " + std::to_string(order.strat) + " breaks a limit");
    if (model_.killed_at(order.strat, order.risk_cycle))
      fail(std::string(where) + ": order of strategy " + std::to_string(order.strat) + " sent after its kill");
    else if (frame.start_cycle > kKillSlack && model_.killed_at(order.strat, frame.start_cycle - kKillSlack))
      fail(std::string(where) + ": queued order of strategy " + std::to_string(order.strat) +
           " starts after its kill switch was set");
    Bucket& bucket = bucket_[order.strat];
    uint64_t full = uint64_t(limit.depth) << UT_RATE_FRAC_BITS;
    bucket.level = std::min(full, bucket.level + uint64_t(limit.rate) * (frame.start_cycle - bucket.cycle));
    bucket.cycle = frame.start_cycle;
    if (bucket.level < UT_RATE_ONE)
      fail(std::string(where) + ": strategy " + std::to_string(order.strat) + " sent beyond its bucket");
    else
      bucket.level -= UT_RATE_ONE;

    // contiguous sequence numbers on each session, whatever the model says
    uint32_t tcp_seq = uint32_t(b[38]) << 24 | uint32_t(b[39]) << 16 | uint32_t(b[40]) << 8 | b[41];
    auto next = next_seq_.find(order.session);
    if (next != next_seq_.end() && next->second != tcp_seq)
      fail(std::string(where) + ": session " + std::to_string(order.session) + " sequence " + hex32(tcp_seq) +
           " after " + hex32(next->second));
    next_seq_[order.session] = tcp_seq + uint32_t(b.size() - 54);

    model_.session_advance(order.session, uint32_t(b.size() - 54), false);
    model_.order_sent(order.strat, seen.port);
    wire_strats_[size_t(order_port)].push_back(order.strat);
    wire_starts_[size_t(order_port)].push_back(frame.start_cycle);
    session_starts_[order.session].push_back(frame.start_cycle);
    strat_starts_[order.strat].push_back(frame.start_cycle);
    orders_sent_++;

    // Reaction runs from the deciding byte of the copy that the model's
    // arbiter delivered. A good copy whose byte came earlier must have
    // completed its header later, or lost to line A in the same cycle, or
    // been refused, otherwise the delivered copy breaks the arbitration
    // rules and the order is measured from the earlier byte. Copies that
    // both wait in their buffers are presented in the same cycle, so a
    // waiting line A copy wins whatever the headers' cycles.
    const DrivenFrame& decider = driven_[size_t(order.frame_id)];
    std::vector<uint8_t> payload(1, uint8_t(decider.port / 2));
    payload.insert(payload.end(), decider.frame.bytes.begin() + long(decider.payload_off), decider.frame.bytes.end());
    uint64_t decide = order.decide_cycle;
    uint64_t first_byte = decide;
    int decide_copy = order.frame_id;
    std::string copy_cycles;
    for (int id : copies_[payload]) {
      const DrivenFrame& copy = driven_[size_t(id)];
      if (copy.ghost || copy.ignored || copy.frame.corrupt_fcs || copy.frame.error_at >= 0) continue;
      for (const RxSent& rx_sent : rx_[copy.port].sent) {
        if (rx_sent.id != id) continue;
        uint64_t at = rx_sent.byte_cycle(copy.payload_off + order.decide_offset);
        uint64_t header = rx_sent.byte_cycle(copy.payload_off + model_.header_last(order.feed));
        copy_cycles += " port " + std::to_string(copy.port) + " at " + std::to_string(at) + " header " +
                       std::to_string(header);
        if (id == order.frame_id || at >= order.decide_cycle) continue;
        first_byte = std::min(first_byte, at);
        bool lost_race = header > order.header_cycle ||
                         (decider.port % 2 == 0 && (header == order.header_cycle || order.held));
        if (lost_race || model_.refused(id)) continue;
        if (!delivery_failed_) {
          delivery_failed_ = true;
          fail(std::string(where) + ": order of strategy " + std::to_string(order.strat) + " on message " +
               std::to_string(order.msg_seq) + " was decoded from port " + std::to_string(decider.port) +
               " (header at cycle " + std::to_string(order.header_cycle) + ") although port " +
               std::to_string(copy.port) + " completed its header at cycle " + std::to_string(header));
        }
        if (at < decide) decide_copy = id;
        decide = std::min(decide, at);
      }
    }
    int reaction = int(frame.start_cycle - decide);
    reaction_all_max_ = std::max(reaction_all_max_, reaction);
    if (first_byte < decide) {
      later_copy_orders_++;
      later_copy_worst_ = std::max(later_copy_worst_, int(frame.start_cycle - first_byte));
    }

    // Classes the target leaves out. Each names the cycle that ends its
    // wait, and the order then has its own 16 cycles, plus the frames that
    // the port sends ahead of it and the cycles its PCS is not ready.
    WaitBound wait = order_waits(order, size_t(found), seen.port, frame.start_cycle, decide);
    std::vector<OrderWait>& waits = wait.waits;
    uint64_t release = wait.release, ahead = wait.ahead, port_wait = wait.port_wait, stalls = wait.stalls;
    std::vector<const char*> excluded;
    for (const OrderWait& wait : waits) excluded.push_back(wait.name);
    excluded_flagged_ += !waits.empty();

    // A late order goes to the class that explains most of its wait, and
    // fails when it starts after the bound of every class that applies.
    if (reaction > kReactionTarget && !waits.empty()) {
      int64_t bound = int64_t(release - decide) + kReactionTarget + int64_t(port_wait + stalls);
      const OrderWait* cause = &waits.front();
      for (const OrderWait& wait : waits) {
        uint64_t part = wait.name == kExcludedPortBusy ? port_wait : wait.release - decide;
        uint64_t best = cause->name == kExcludedPortBusy ? port_wait : cause->release - decide;
        if (part > best) cause = &wait;
      }
      ClassWorst& worst = excluded_worst_[cause->name];
      worst.orders++;
      std::string pattern;
      if (reaction > worst.reaction || reaction - bound > worst.margin || reaction > bound) {
        char text[240];
        std::snprintf(text, sizeof text,
                      "strategy %d feed %d message %u, deciding byte at cycle %llu, released at %llu, %llu frames "
                      "ahead, %llu transmit stalls, Start at cycle %llu",
                      order.strat, order.feed, order.msg_seq, (unsigned long long)decide,
                      (unsigned long long)release, (unsigned long long)ahead, (unsigned long long)stalls,
                      (unsigned long long)frame.start_cycle);
        pattern = text;
      }
      if (reaction > worst.reaction) {
        worst.reaction = reaction;
        worst.bound = bound;
        worst.pattern = pattern;
      }
      worst.margin = std::max(worst.margin, int64_t(reaction) - bound);
      if (reaction > bound)
        fail(std::string(where) + ": reaction " + std::to_string(reaction) + " cycles over the bound of " +
             std::to_string(bound) + " of every class that applies (" + cause->name + "), " + pattern);
    }
    bool idle_port = excluded.empty();
    if (idle_port) {
      reaction_max_ = std::max(reaction_max_, reaction);

      // worst per path, an order counting in each path it takes
      std::vector<std::string> paths;
      if (order.decide_by < 0)
        paths.push_back("instrument field");
      else if (order.decide_cycle >= order.instr_cycle + kSlotReadCycles)
        paths.push_back("field after the slot read");
      else
        paths.push_back("field before the slot read");
      if (order.leg) paths.push_back("leg read");
      int previous = driven_[size_t(decide_copy)].previous;
      if (previous >= 0 && (driven_[size_t(previous)].frame.corrupt_fcs || driven_[size_t(previous)].frame.error_at >= 0))
        paths.push_back("first packet after a bad frame");
      if (driven_[size_t(decide_copy)].after_loss) paths.push_back("first packet after a loss on its line");
      std::string pattern;
      for (const std::string& path : paths) {
        PathWorst& worst = path_worst_[path];
        worst.orders++;
        if (reaction <= worst.reaction) continue;
        if (pattern.empty()) pattern = reaction_pattern(order, decide_copy, decide, frame.start_cycle);
        worst.reaction = reaction;
        worst.pattern = pattern;
      }
      if (reaction > kReactionTarget && !reaction_failed_) {
        reaction_failed_ = true;
        if (pattern.empty()) pattern = reaction_pattern(order, decide_copy, decide, frame.start_cycle);
        fail(std::string(where) + ": reaction " + std::to_string(reaction) + " cycles on an idle port, " + pattern);
      }
    }
    uint32_t ttl = strat_ttl(order.strat);
    if (ttl != 0 && frame.start_cycle > decide + ttl + kTtlSlack)
      fail(std::string(where) + ": order of strategy " + std::to_string(order.strat) + " starts " +
           std::to_string(frame.start_cycle - decide) + " cycles after its deciding byte, TTL " + std::to_string(ttl));
    // Phase figures leave out an order that finds its own strategy's
    // previous order still queued or on the wire, because that wait is the
    // strategy's own and not another's.
    uint64_t& own_end = strat_last_end_[size_t(order.strat)];
    if (!phases_.empty() && own_end + 4 <= decide) {
      std::string phase = phases_.front().second;
      for (const auto& mark : phases_)
        if (mark.first <= decide) phase = mark.second;
      std::vector<int>& worst = phase_reaction_[phase];
      worst.resize(kStrats, -1);
      worst[size_t(order.strat)] = std::max(worst[size_t(order.strat)], reaction);
    }
    own_end = std::max(own_end, frame.end_cycle);
    if (opt_.verbose)
      std::printf("order strat %d message %u price %d qty %u decide byte %zu at %llu start %llu reaction %d%s\n",
                  order.strat, order.msg_seq, int32_t(order.price), order.qty, order.decide_offset,
                  (unsigned long long)decide, (unsigned long long)frame.start_cycle, reaction,
                  idle_port ? "" : " (excluded from the target)");
    if (opt_.verbose) std::printf("  deciding byte on%s\n", copy_cycles.c_str());
    port_last_end_[size_t(seen.port)] = frame.end_cycle;
    port_frame(seen.port, frame.start_cycle, frame.end_cycle);
    order_buckets_take(order, frame.start_cycle);
  }
  seen_ = later;
}

// ----------------------------------------------------------------------------
// Waits the reaction target leaves out
// ----------------------------------------------------------------------------
// Classes of an order's wait, each with the cycle that ends it. The order
// then has its own 16 cycles, plus the frames that the port sends ahead of
// it and the cycles its PCS is not ready.
Harness::WaitBound Harness::order_waits(const ModelOrder& order, size_t index, int port, uint64_t start,
                                        uint64_t decide) {
  WaitBound result;
  std::vector<OrderWait>& waits = result.waits;
  if (order.held) {
    const char* name = order.held_for & kHeldHole      ? kExcludedHole
                       : order.held_for & kHeldPending ? kExcludedPending
                       : order.held_for & kHeldDecoder ? kExcludedDecoder
                                                       : kExcludedHeldOther;
    waits.push_back({name, std::max(decide, order.read_cycle)});
  }
  uint32_t rate = 0, depth = 0, share_rate = 0, share_depth = 0;
  {
    uint32_t mask = 0;
    model_.axil_read(UT_REG_SESS(order.session, UT_SE_RATE), kAdmin, rate, mask);
    model_.axil_read(UT_REG_SESS(order.session, UT_SE_DEPTH), kAdmin, depth, mask);
    model_.axil_read(UT_REG_STRAT(order.strat, UT_SR_SHARE_RATE), kAdmin, share_rate, mask);
    model_.axil_read(UT_REG_STRAT(order.strat, UT_SR_SHARE_DEPTH), kAdmin, share_depth, mask);
    depth &= UT_SE_DEPTH_MASK;
    share_depth &= UT_SR_SHARE_DEPTH_MASK;
  }
  if (depth || share_depth) {
    uint64_t release = decide;
    if (depth) release = std::max(release, bucket_release(session_replay_[order.session], rate, depth));
    if (share_depth) release = std::max(release, bucket_release(share_replay_[order.strat], share_rate, share_depth));
    waits.push_back({kExcludedThrottle, release});
  }
  // a session held by its full ring waits for the host to free a record
  if (model_.session_ring(order.session).enabled()) {
    const std::vector<uint64_t>& tails = tail_writes_[order.session];
    auto after = std::upper_bound(tails.begin(), tails.end(), start);
    if (after != tails.begin() && *(after - 1) >= decide) waits.push_back({kExcludedRingTail, *(after - 1)});
  }
  // and one held by a write error waits for the host to clear it or to
  // turn the ring off
  for (uint64_t error : ring_errors_[order.session]) {
    if (error > start) break;
    uint64_t release = kNever;
    for (const std::vector<uint64_t>* responses : {&clear_responses_[order.session], &off_responses_[order.session]}) {
      auto after = std::upper_bound(responses->begin(), responses->end(), error);
      if (after != responses->end()) release = std::min(release, *after);
    }
    if (release >= decide && release <= start) waits.push_back({kExcludedRingError, release});
  }
  // and one held by its full record queue waits for the event master to
  // take a record of the session
  uint64_t taken = record_taken_by(order.session, decide, start);
  if (taken != kNever) waits.push_back({kExcludedRecordQueue, taken});
  for (const auto& span : reset_spans_[port])
    if (span.first <= start && span.second >= decide) {
      waits.push_back({kExcludedSoftReset, span.second == ~0ull ? start : span.second + 2});
      break;
    }
  // A feed 1 order waits a cycle behind its strategy's feed 0 order fired
  // in the same cycle. The firing cycle is known only to within the window
  // of the feed order, so a feed 0 order that close counts. Model orders
  // are kept in firing order, so only neighbours are looked at.
  if (kFeeds > 1 && order.feed == 1) {
    uint64_t mine = first_decide(index);
    auto paired = [&](size_t i) {
      const ModelOrder& other = model_.orders[i];
      if (other.feed != 0 || other.strat != order.strat) return false;
      uint64_t theirs = first_decide(i);
      return theirs + kFeedOrderWindow >= mine && theirs <= mine + kFeedOrderWindow;
    };
    bool pair = false;
    for (size_t i = index; i-- > 0 && !pair && i + 64 >= index;) pair = paired(i);
    for (size_t i = index + 1; i < model_.orders.size() && !pair && i <= index + 64; i++)
      pair = paired(i);
    if (pair) waits.push_back({kExcludedFeedPair, decide + 1});
  }
  uint64_t release = decide;
  for (const OrderWait& wait : waits) release = std::max(release, wait.release);

  // frames on the wire at a release or started after it, ahead of this one
  const std::vector<PortFrame>& frames = port_frames_[port];
  auto frames_ahead = [&](uint64_t at) {
    uint64_t count = 0;
    for (size_t i = frames.size(); i-- > 0;) {
      if (frames[i].end + kPortBusyMargin <= at) break;
      if (frames[i].start < start) count++;
    }
    return count;
  };
  auto latest_start = [&](uint64_t at) {
    uint64_t count = frames_ahead(at);
    return at + (count ? kPortBusyMargin + kLongestFrameCycles * count : 0);
  };

  // The record queue's release is known only as a latest cycle, and the
  // order may have been released from the other waits' release on. Of those
  // cycles the bound takes the one that allows the latest Start, which is
  // the last cycle before a frame ahead stops counting, or either end.
  if (taken != kNever) {
    uint64_t earliest = decide;
    for (const OrderWait& wait : waits)
      if (wait.name != kExcludedRecordQueue) earliest = std::max(earliest, wait.release);
    uint64_t best = release;
    if (latest_start(earliest) > latest_start(best)) best = earliest;
    for (size_t i = frames.size(); i-- > 0;) {
      uint64_t at = frames[i].end + kPortBusyMargin - 1;
      if (at < earliest) break;
      if (at < release && latest_start(at) > latest_start(best)) best = at;
    }
    release = best;
  }
  uint64_t& ahead = result.ahead;
  ahead = frames_ahead(release);
  uint64_t port_wait = result.port_wait = ahead ? kPortBusyMargin + kLongestFrameCycles * ahead : 0;
  result.stalls = stalls_between(port, decide, start);
  if (ahead) waits.push_back({kExcludedPortBusy, decide + port_wait});
  result.release = release;
  return result;
}

// Frame m of a session since its ring was last turned on is granted once
// the event master has taken the session's record m - 4, which it has done
// by the first cycle that record's address is shown, and by the frame's
// Start at the latest. kNever when no record hold can apply.
uint64_t Harness::record_taken_by(int session, uint64_t decide, uint64_t start) {
  if (!model_.session_ring(session).enabled() || ring_on_[session].empty()) return kNever;
  const RingOn& on = ring_on_[session].back();
  if (on.on > decide) return kNever;
  uint64_t frames = 0;
  for (const SessionFrame& frame : session_frames_[session]) frames += frame.start >= on.on && frame.start < start;
  if (frames < kRecordQueue) return kNever;
  size_t index = on.shown + size_t(frames - kRecordQueue);
  uint64_t taken = index < shown_[session].size() ? std::min(shown_[session][index], start) : start;
  return taken >= decide ? taken : kNever;
}

bool Harness::within_bound(const ModelOrder& order, size_t index, int port, uint64_t start) {
  uint64_t decide = order.decide_cycle;
  if (start <= decide) return true;
  WaitBound wait = order_waits(order, index, port, start, decide);
  uint64_t reaction = start - decide;
  if (wait.waits.empty()) return reaction <= uint64_t(kReactionTarget);
  return reaction <= wait.release - decide + kReactionTarget + wait.port_wait + wait.stalls;
}

void Harness::port_frame(int port, uint64_t start, uint64_t end) { port_frames_[port].push_back({start, end}); }

uint64_t Harness::stalls_between(int port, uint64_t from, uint64_t to) const {
  const std::vector<uint64_t>& stalls = tx_stalls_[port];
  return uint64_t(std::lower_bound(stalls.begin(), stalls.end(), to) - std::lower_bound(stalls.begin(), stalls.end(), from));
}

// The replay takes a bucket as empty after each write of its rate or depth
// and takes one frame at each Start, so its level never exceeds the block's
// and the cycle it gives is never early.
uint64_t Harness::bucket_release(Replay& replay, uint32_t rate, uint32_t depth) const {
  uint64_t full = uint64_t(depth) << UT_RATE_FRAC_BITS;
  if (replay.level >= UT_RATE_ONE || full < UT_RATE_ONE) return replay.cycle;
  if (rate == 0) return kNever / 2;
  return replay.cycle + (UT_RATE_ONE - replay.level + rate - 1) / rate;
}

void Harness::bucket_take(Replay& replay, uint64_t start, uint32_t rate, uint32_t depth) {
  uint64_t full = uint64_t(depth) << UT_RATE_FRAC_BITS;
  if (start > replay.cycle) replay.level = std::min(full, replay.level + uint64_t(rate) * (start - replay.cycle));
  replay.cycle = std::max(replay.cycle, start);
  replay.level = replay.level >= UT_RATE_ONE ? replay.level - UT_RATE_ONE : 0;
}

// session and share buckets of an order frame that started on the wire
void Harness::order_buckets_take(const ModelOrder& order, uint64_t start) {
  uint32_t rate = 0, depth = 0, share_rate = 0, share_depth = 0, mask = 0;
  model_.axil_read(UT_REG_SESS(order.session, UT_SE_RATE), kAdmin, rate, mask);
  model_.axil_read(UT_REG_SESS(order.session, UT_SE_DEPTH), kAdmin, depth, mask);
  model_.axil_read(UT_REG_STRAT(order.strat, UT_SR_SHARE_RATE), kAdmin, share_rate, mask);
  model_.axil_read(UT_REG_STRAT(order.strat, UT_SR_SHARE_DEPTH), kAdmin, share_depth, mask);
  bucket_take(session_replay_[order.session], start, rate, depth & UT_SE_DEPTH_MASK);
  bucket_take(share_replay_[order.strat], start, share_rate, share_depth & UT_SR_SHARE_DEPTH_MASK);
}

// Message, deciding field, copy and line timing of a measured order
std::string Harness::reaction_pattern(const ModelOrder& order, int copy, uint64_t decide, uint64_t start) {
  const DrivenFrame& driven = driven_[size_t(copy)];
  std::string field = order.decide_by < 0 ? "the instrument field" : order.decide_by == 16 ? "book values"
                                                                   : "field " + std::to_string(order.decide_by);
  bool gap = false;
  for (const RxSent& sent : rx_[driven.port].sent) {
    if (sent.id != copy) continue;
    size_t word = (driven.payload_off + order.decide_offset + 8) / 4;
    for (size_t w = word >= 3 ? word - 3 : 1; w <= word && w < sent.word_cycle.size(); w++)
      if (sent.word_cycle[w] > sent.word_cycle[w - 1] + 1) gap = true;
  }
  int previous = driven.previous;
  bool after_bad = previous >= 0 && (driven_[size_t(previous)].frame.corrupt_fcs ||
                                     driven_[size_t(previous)].frame.error_at >= 0);
  char text[400];
  std::snprintf(text, sizeof text,
                "strategy %d, feed %d message %u (%u of %u in its packet, type entry %d), decided by %s at payload "
                "byte %zu in cycle %llu on port %d, line %s leading by %d cycles%s%s%s%s%s%s, Start in cycle %llu",
                order.strat, order.feed, order.msg_seq, order.msg_seq - order.packet_seq + 1, order.packet_count,
                order.type_index, field.c_str(), order.decide_offset, (unsigned long long)decide, driven.port,
                driven.lag < 0 ? "B" : "A", driven.lag < 0 ? -driven.lag : driven.lag,
                gap ? ", receive gap in the last four words" : "", after_bad ? ", after a bad frame on the port" : "",
                driven.after_loss ? ", after a loss on the line" : "", driven.spoiled ? ", leading copy spoiled" : "",
                order.leg ? ", leg read" : "", copy != order.frame_id ? ", decoded from the other copy" : "",
                (unsigned long long)start);
  return text;
}

// Orders whose deciding or leg frame turned out bad: sent whole before the
// verdict (late fail), cut on the wire (aborted) or never sent (dropped with
// reason 10).
void Harness::settle_verdicts(bool final) {
  order_done_.resize(model_.orders.size(), 0);
  sent_.resize(model_.orders.size());

  // only orders with a bad verdict and no outcome yet are visited
  for (; bad_indexed_ < model_.orders.size(); bad_indexed_++) {
    const ModelOrder& order = model_.orders[bad_indexed_];
    if (order.bad || order.leg_bad) bad_open_.push_back(bad_indexed_);
  }
  // a frame still waiting for its order may be that of a bad one
  uint64_t unmatched = kNever;
  for (const SeenFrame& seen : seen_)
    if (seen.port >= kFeedPorts) unmatched = std::min(unmatched, seen.frame.start_cycle);

  std::vector<size_t> visit;
  visit.swap(bad_open_);
  for (size_t i : visit) {
    ModelOrder& order = model_.orders[i];
    if (model_.outcome[i] != kOutcomeNone) continue;
    bad_open_.push_back(i);
    uint64_t verdict = kNever;
    if (order.bad) verdict = order.verdict_cycle;
    if (order.leg_bad) verdict = std::min(verdict, order.leg_verdict_cycle);
    if (!final && (cycle_ < verdict + kOutcomeSettle || fired_until() < verdict + kOutcomeSettle ||
                   unmatched <= verdict + kVerdictSlack))
      continue;
    if (order.reason != kPass) {
      model_.outcome[i] = kOutcomeDropped;
      continue;
    }
    char what[160];
    std::snprintf(what, sizeof what, "order of strategy %d on message %u with a bad verdict at cycle %llu",
                  order.strat, order.msg_seq, (unsigned long long)verdict);
    const Sent& sent = sent_[i];
    if (sent.on_wire && sent.aborted) {
      model_.outcome[i] = kOutcomeAborted;
      if (sent.end < verdict) fail(std::string(what) + " was cut at cycle " + std::to_string(sent.end) +
                                   ", before its frame ended");
      if (sent.start > verdict + kVerdictSlack)
        fail(std::string(what) + " was started at cycle " + std::to_string(sent.start) + ", after the verdict");
      // A cut long after the verdict was made by another frame's verdict.
      if (sent.start <= verdict && sent.end > verdict + kVerdictSlack)
        fail(std::string(what) + " was cut at cycle " + std::to_string(sent.end) + ", " +
             std::to_string(sent.end - verdict) + " cycles after the verdict of the frame it depends on");
    } else if (sent.on_wire) {
      model_.outcome[i] = kOutcomeLateFail;
      orders_late_failed_++;
      if (strat_late_.size() < size_t(kStrats)) strat_late_.resize(kStrats);
      strat_late_[size_t(order.strat)].push_back(int(i));
      if (sent.end > verdict + kVerdictSlack)
        fail(std::string(what) + " was sent whole to cycle " + std::to_string(sent.end) + " instead of aborted");
      for (int killed : model_.late_fail(int(i), verdict)) {
        orders_killed_++;
        if (sent_[size_t(killed)].on_wire && !sent_[size_t(killed)].aborted)
          fail("order " + std::to_string(killed) + " of strategy " + std::to_string(order.strat) +
               " was sent after a late fail killed its strategy");
        order_done_[size_t(killed)] = 1;
      }
    } else {
      model_.outcome[i] = kOutcomeDropped;
      order_done_[i] = 1;
      order.reason = kRejFrameBad;
      model_.release(order.risk_slot, order.qty);
      orders_bad_dropped_++;
      // An order the model leaves free may never have fired.
      bool may_vanish = order.optional;
      bool may_abort = verdict + kVerdictReach + 1 >= order.decide_cycle + kEarliestGrant;
      model_.add_reject(order.strat, kRejFrameBad);
      if (opt_.verbose)
        std::printf("order strat %d feed %d message %u dropped for a bad verdict at %llu, deciding byte at %llu%s%s%s%s%s\n",
                    order.strat, order.feed, order.msg_seq, (unsigned long long)verdict,
                    (unsigned long long)order.decide_cycle, order.bad ? ", own frame bad" : "",
                    order.leg_bad ? ", leg frame bad" : "", order.optional ? ", optional" : "",
                    order.held ? ", held" : "", may_vanish ? ", may vanish" : "");
      if (may_abort) {
        may_abort_.resize(model_.orders.size(), 0);
        may_abort_[i] = 1;
      }
      if (may_vanish || may_abort) {
        Unsure& unsure = unsure_[order.strat];
        unsure.orders++;
        unsure.may_vanish += may_vanish;
        unsure.may_abort += may_abort;
      }
    }
  }
}

// Latest cycle in which the deciding byte can reach the decoder: on the
// earliest copy of the deciding frame that the block received, or at the
// model's read of a held packet
uint64_t Harness::first_decide(size_t index) {
  if (decide_cache_.size() < model_.orders.size()) decide_cache_.resize(model_.orders.size(), 0);
  if (decide_cache_[index]) return decide_cache_[index];
  const ModelOrder& order = model_.orders[index];
  uint64_t decide = earliest_decide(index);
  // a packet read from its elastic buffer fires when the decoder reaches the byte
  if (order.held) decide = std::max(decide, order.read_cycle);
  decide_cache_[index] = decide;
  return decide;
}

// The model's read cycle of a held packet is the latest the specification
// allows, since the decoder may read a buffer faster than four bytes a
// cycle. Such an order may fire as early as its deciding byte at the pins.
uint64_t Harness::earliest_decide(size_t index) {
  if (earliest_cache_.size() < model_.orders.size()) earliest_cache_.resize(model_.orders.size(), 0);
  if (earliest_cache_[index]) return earliest_cache_[index];
  const ModelOrder& order = model_.orders[index];
  const DrivenFrame& decider = driven_[size_t(order.frame_id)];
  std::vector<uint8_t> payload(1, uint8_t(decider.port / 2));
  payload.insert(payload.end(), decider.frame.bytes.begin() + long(decider.payload_off), decider.frame.bytes.end());
  uint64_t decide = order.decide_cycle;
  for (int id : copies_[payload]) {
    const DrivenFrame& copy = driven_[size_t(id)];
    if (copy.ghost || copy.ignored) continue;
    for (const RxSent& sent : rx_[copy.port].sent)
      if (sent.id == id) decide = std::min(decide, sent.byte_cycle(copy.payload_off + order.decide_offset));
  }
  earliest_cache_[index] = decide;
  return decide;
}

// Orders the wire never carried: rejected for a full queue where that is
// allowed, lost otherwise, and void when a reset cut them off.
void Harness::close_orders(bool void_them) {
  order_done_.resize(model_.orders.size(), 0);
  for (size_t i = 0; i < model_.orders.size(); i++) {
    if (order_done_[i]) continue;
    ModelOrder& order = model_.orders[i];
    if (order.reason != kPass) continue;
    order_done_[i] = 1;
    if (void_them) {
      orders_void_++;
    } else if (order.optional) {
      model_.unfire(int(i));
      orders_optional_++;
    } else if (model_.killed_at(order.strat, kNever - 1) && !model_.killed_at(order.strat, order.risk_cycle)) {
      order.reason = kRejKill;
      model_.add_reject(order.strat, kRejKill);
      model_.release(order.risk_slot, order.qty);
      orders_killed_++;
    } else if (strat_ttl(order.strat) != 0) {
      // never sent, so dropped at the head of its queue
      order.reason = kRejTtl;
      model_.add_reject(order.strat, kRejTtl);
      model_.release(order.risk_slot, order.qty);
      orders_ttl_++;
    } else if (opt_.allow_queue_full) {
      order.reason = kRejQueue;
      model_.add_reject(order.strat);
      model_.release(order.risk_slot, order.qty);
      orders_queue_rejected_++;
    } else {
      char text[160];
      std::snprintf(text, sizeof text, "missing order: strategy %d message %u way %d price %d qty %u", order.strat,
                    order.msg_seq, order.way, int32_t(order.price), order.qty);
      fail(text);
    }
  }
}

void Harness::final_reads() {
  // counters
  for (int p = 0; p < kPorts; p++)
    for (uint32_t offset : {UT_PR_RX_FRAMES, UT_PR_RX_BAD, UT_PR_TX_FRAMES})
      access(false, UT_REG_PORT(p, offset), 0, kAdmin, kOkay, true);
  for (int f = 0; f < kFeeds; f++)
    for (uint32_t offset : {UT_FR_STATUS, UT_FR_OOR_COUNT, UT_FR_MSG_COUNT, UT_FR_DUP_COUNT, UT_FR_GAP_COUNT,
                            UT_FR_TRUNC, UT_FR_GAP_FIRST, UT_FR_GAP_LAST})
      access(false, UT_REG_FEED(f, offset), 0, kAdmin, kOkay, true);
  access(false, UT_GLOBAL_WINDOW | UT_REG_FW_COUNT, 0, kAdmin, kOkay, true);
  // Where queues may overflow, an order with a bad verdict that the wire
  // never carried may have been rejected for a full queue or for its
  // verdict, so only the total of rejects is compared.
  bool any_bad = false;
  for (const ModelOrder& order : model_.orders) any_bad = any_bad || order.bad || order.leg_bad;
  for (int s = 0; s < kStrats; s++) {
    if (unsure_[s].orders) {
      for (uint32_t offset : {UT_REG_S_STATUS, UT_REG_S_ORDERS, UT_REG_S_EXTRA, UT_REG_S_LEG_MISS, UT_REG_S_LATE_FAIL,
                              UT_REG_S_REASON(kRejTtl)})
        access(false, UT_STRAT_WINDOW(s) | offset, 0, uint8_t(s), kOkay, true);
      read_unsure(s);
      continue;
    }
    for (uint32_t offset : {UT_REG_S_STATUS, UT_REG_S_ORDERS, UT_REG_S_REJECTS, UT_REG_S_EXTRA, UT_REG_S_LEG_MISS,
                            UT_REG_S_ABORTED, UT_REG_S_LATE_FAIL})
      access(false, UT_STRAT_WINDOW(s) | offset, 0, uint8_t(s), kOkay, true);
    if (!opt_.allow_queue_full || !any_bad)
      for (uint32_t offset : {UT_REG_S_REASON(kRejTtl), UT_REG_S_REASON(kRejFrameBad)})
        access(false, UT_STRAT_WINDOW(s) | offset, 0, uint8_t(s), kOkay, true);
  }
}

// REJECTS, ABORTED and REASON10 of a strategy with open outcomes. The model
// counts each such order as a reason 10 reject, and the block may have
// aborted it after the grant instead, or fired nothing for a stale leg
// feed. Every other reject must match the model.
void Harness::read_unsure(int strat) {
  const uint32_t offsets[3] = {UT_REG_S_REJECTS, UT_REG_S_ABORTED, UT_REG_S_REASON(kRejFrameBad)};
  auto values = std::make_shared<std::array<uint32_t, 3>>();
  auto left = std::make_shared<int>(3);
  auto issued = std::make_shared<bool>(false);
  steps_.push_back([=]() {
    if (!*issued) {
      *issued = true;
      for (int i = 0; i < 3; i++) {
        AxilAccess a;
        a.addr = UT_STRAT_WINDOW(strat) | offsets[i];
        a.user = uint8_t(strat);
        a.done = [=](int, uint32_t rdata, uint64_t) {
          (*values)[size_t(i)] = rdata;
          --*left;
        };
        axil_.push(a);
      }
    }
    if (*left > 0) return false;

    uint32_t want[3], mask = 0;
    for (int i = 0; i < 3; i++) model_.axil_read(UT_STRAT_WINDOW(strat) | offsets[i], uint8_t(strat), want[i], mask);
    const Unsure& unsure = unsure_[strat];
    int64_t rejected = int64_t((*values)[0]) - want[0], aborted = int64_t((*values)[1]) - want[1];
    int64_t reason10 = int64_t((*values)[2]) - want[2];
    bool split = !opt_.allow_queue_full;
    bool ok = aborted >= 0 && aborted <= int64_t(unsure.may_abort) && rejected + aborted <= 0 &&
              rejected + aborted >= -int64_t(unsure.may_vanish) && (!split || reason10 == rejected);
    std::printf("strategy %d: %u orders with a bad verdict never sent (%u may have fired nothing, %u may have been "
                "granted), %lld aborted and %lld not fired\n",
                strat, unsure.orders, unsure.may_vanish, unsure.may_abort, (long long)aborted,
                (long long)(-rejected - aborted));
    if (!ok)
      fail("strategy " + std::to_string(strat) + ": REJECTS " + std::to_string((*values)[0]) + ", ABORTED " +
           std::to_string((*values)[1]) + ", REASON10 " + std::to_string((*values)[2]) + " against the model's " +
           std::to_string(want[0]) + ", " + std::to_string(want[1]) + ", " + std::to_string(want[2]) + " with " +
           std::to_string(unsure.orders) + " open outcomes");
    return true;
  });
}

// ----------------------------------------------------------------------------
// Main loop
// ----------------------------------------------------------------------------
int Harness::run() {
  // reset from random state, with rst_n falling before the first clock edge
  top_->clk = 0;
  top_->rst_n = 1;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();

  // Flops whose random power-up value already matches reset see no edge, so
  // checkers start only once two clock edges have reset them.
  for (int i = 0; i < 8; i++) {
    if (i == 2) context_->assertOn(true);
    tick();
  }
  top_->rst_n = 1;
  reset_release_ = cycle_;
  for (int i = 0; i < 2; i++) tick();
  in_reset_ = false;

  std::string config = opt_.config;
  if (!config.empty()) load_script(config);
  if (!opt_.feed.empty()) {
    if (opt_.feed == "gen:burst16") {
      parse_line("gen burst16");
      parse_line("drain");
      parse_line("lossless");
    } else {
      parse_line("feed " + opt_.feed);
    }
    parse_line("drain");
  }
  parse_line("drain");
  parse_line("check");
  parse_line("drain");

  std::signal(SIGTERM, request_stop);
  while (!steps_.empty() && cycle_ < opt_.max_cycles && !stop_requested) {
    while (!steps_.empty() && steps_.front()()) steps_.pop_front();
    for (auto& watcher : watchers_) watcher();
    if (steps_.empty()) break;
    tick();
  }
  if (cycle_ >= opt_.max_cycles) fail("watchdog: run did not finish in " + std::to_string(opt_.max_cycles) + " cycles");
  if (stop_requested) fail("stopped by SIGTERM at cycle " + std::to_string(cycle_) + " before the run finished");
  if (opt_.verbose)
    for (const ModelOrder& order : model_.orders)
      std::printf("model order %d: feed %d message %u strategy %d way %d price %d qty %u side %d reason %d "
                  "decide byte %zu cycle %llu frame %d%s leg frame %d%s%s%s, leg read %llu\n",
                  order.number, order.feed, order.msg_seq, order.strat, order.way, int32_t(order.price), order.qty,
                  order.side, order.reason, order.decide_offset, (unsigned long long)order.decide_cycle,
                  order.frame_id, order.bad ? " (bad)" : "", order.leg_frame_id, order.leg_bad ? " (bad)" : "",
                  order.held ? ", held" : "", order.optional ? ", optional" : "", (unsigned long long)order.leg_read);
  if (opt_.verbose)
    for (const ModelGap& gap : model_.gaps)
      std::printf("model gap: feed %d cause %d messages %u to %u at cycle %llu\n", gap.feed, gap.cause, gap.first,
                  gap.last, (unsigned long long)gap.cycle);
  if (orders_sent_ == 0 && !opt_.allow_no_orders) fail("no order was sent, so no order was checked");
  std::printf("sequence invariant: %llu good frames checked, %llu first frames, %llu cut, %llu retransmissions, "
              "%zu sessions\n",
              (unsigned long long)wire_checked_, (unsigned long long)wire_based_, (unsigned long long)wire_aborted_,
              (unsigned long long)wire_retx_seen_, wire_sessions_.size());
  {
    // an optional order may never have fired
    size_t passed = 0;
    for (const ModelOrder& order : model_.orders) passed += order.reason == kPass && !order.optional;
    if (wire_checked_ == 0 && (passed > 0 || orders_sent_ > 0))
      fail("sequence invariant: no good frame was checked, although " + std::to_string(passed) +
           " orders passed the model's risk gate");
  }
  if (axil_.late_accepts) fail("register access in the first cycle after reset was not accepted at once");
  if (!orders_pcap_.empty()) check_orders_pcap();
  for (const std::string& error : model_.errors) fail("model: " + error);
  top_->final();
#if VM_COVERAGE
  if (!opt_.coverage_out.empty()) context_->coveragep()->write(opt_.coverage_out.c_str());
#endif

  std::printf("%s: %llu cycles, %llu messages, %llu fired, %llu sent, %llu queue-full, %llu aborted, %llu void\n",
              opt_.name.c_str(), (unsigned long long)cycle_, (unsigned long long)model_.stats.messages,
              (unsigned long long)model_.stats.fires, (unsigned long long)orders_sent_,
              (unsigned long long)orders_queue_rejected_, (unsigned long long)orders_aborted_,
              (unsigned long long)orders_void_);
  std::printf("%s: %llu orders fired against a CLEAR in flight were not sent\n", opt_.name.c_str(),
              (unsigned long long)orders_optional_);
  {
    // every model order, firm or free, and whether a free one reached the wire
    size_t firm = 0, free_sent = 0, free_unsent = 0;
    for (size_t i = 0; i < model_.orders.size(); i++) {
      bool on_wire = i < sent_.size() && sent_[i].on_wire;
      if (!model_.orders[i].optional)
        firm++;
      else if (on_wire)
        free_sent++;
      else
        free_unsent++;
    }
    std::printf("orders firm %zu, free sent %zu, free unsent %zu\n", firm, free_sent, free_unsent);
    std::printf("%s: %llu ways on a stale feed waited for a CLEAR that left it stale\n",
                opt_.name.c_str(), (unsigned long long)model_.stats.clear_missed);
    std::printf("%s: %llu firm orders that may be sent as more than one way, %llu of them behind a free way, %llu "
                "sent as a later way\n",
                opt_.name.c_str(), (unsigned long long)model_.stats.either_way,
                (unsigned long long)model_.stats.free_first, (unsigned long long)later_way_);
    for (const std::string& name : opt_.reach) {
      uint64_t count = name == "either_way"   ? model_.stats.either_way
                       : name == "free_first" ? model_.stats.free_first
                                              : model_.stats.clear_missed;
      if (count == 0) fail("the run never reached the model case " + name);
    }
  }
  std::printf("%s: %llu dropped for a bad verdict, %llu late-failed, %llu killed, %llu gaps, %llu bad ranges, "
              "%llu dead lines, %llu messages on a stale feed\n",
              opt_.name.c_str(), (unsigned long long)orders_bad_dropped_, (unsigned long long)orders_late_failed_,
              (unsigned long long)orders_killed_, (unsigned long long)model_.stats.gaps,
              (unsigned long long)model_.stats.bad_ranges, (unsigned long long)model_.stats.dead,
              (unsigned long long)model_.stats.stale_fires);
  for (const auto& path : path_worst_)
    std::printf("reaction path %s: worst %d cycles over %zu orders, %s\n", path.first.c_str(), path.second.reaction,
                path.second.orders, path.second.pattern.c_str());
  std::printf("reaction excluded: %zu orders in a class the target leaves out, late ones by class below, %zu frames "
              "given to a later identical order because an earlier one could not have been sent so late\n",
              excluded_flagged_, later_identical_);
  for (const char* name : {kExcludedPending, kExcludedHole, kExcludedDecoder, kExcludedHeldOther, kExcludedPortBusy,
                           kExcludedRingTail, kExcludedThrottle, kExcludedSoftReset, kExcludedFeedPair,
                           kExcludedRingError, kExcludedRecordQueue}) {
    auto worst = excluded_worst_.find(name);
    if (worst == excluded_worst_.end())
      std::printf("reaction excluded %s max - cycles, 0 late orders\n", name);
    else
      std::printf("reaction excluded %s max %d cycles, bound %lld, %zu late orders, largest excess %lld, worst %s\n",
                  name, worst->second.reaction, (long long)worst->second.bound, worst->second.orders,
                  (long long)worst->second.margin, worst->second.pattern.c_str());
  }
  std::printf("reaction: %zu orders decoded from the copy whose deciding byte came later, worst %d cycles from "
              "the earlier byte\n",
              later_copy_orders_, later_copy_worst_);
  std::printf("reaction max %d cycles\n", reaction_max_);
  if (reaction_all_max_ != reaction_max_)
    std::printf("reaction max %d cycles including orders that waited for the port\n", reaction_all_max_);
  if (reaction_max_ > kReactionTarget)
    fail("reaction " + std::to_string(reaction_max_) + " cycles over the target of " +
         std::to_string(kReactionTarget));
  if (failures_.empty()) {
    std::printf("PASS %s\n", opt_.name.c_str());
    return 0;
  }
  std::printf("FAIL %s: %s\n", opt_.name.c_str(), failures_.front().c_str());
  return 1;
}

// ----------------------------------------------------------------------------
// Command line
// ----------------------------------------------------------------------------
int main(int argc, char** argv) {
  Options opt;
  std::string self = argv[0];
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto next = [&]() { return i + 1 < argc ? std::string(argv[++i]) : std::string(); };
    if (arg == "--feed") opt.feed = next();
    else if (arg == "--config") opt.config = next();
    else if (arg == "--pcap-out") opt.pcap_out = next();
    else if (arg == "--coverage-out") opt.coverage_out = next();
    else if (arg == "--name") opt.name = next();
    else if (arg == "--seed") opt.seed = number(next());
    else if (arg == "--drop-a") opt.drop_a = std::atof(next().c_str());
    else if (arg == "--drop-b") opt.drop_b = std::atof(next().c_str());
    else if (arg == "--bad-a") opt.bad_a = std::atof(next().c_str());
    else if (arg == "--bad-b") opt.bad_b = std::atof(next().c_str());
    else if (arg == "--rx-gaps") opt.rx_gap_rate = std::atof(next().c_str());
    else if (arg == "--tx-gaps") opt.tx_gap_rate = std::atof(next().c_str());
    else if (arg == "--axi-ready") opt.axi_ready = std::atof(next().c_str());
    else if (arg == "--packets") opt.packets = int(number(next()));
    else if (arg == "--max-cycles") opt.max_cycles = number(next());
    else if (arg == "--allow-queue-full") opt.allow_queue_full = true;
    else if (arg == "--rx-aligned") opt.rx_aligned = true;
    else if (arg == "-v" || arg == "--verbose") opt.verbose = true;
    else if (arg.rfind("+verilator", 0) == 0) continue;
    else {
      std::fprintf(stderr, "unknown option %s\n", arg.c_str());
      return 2;
    }
  }

  // without a script the run uses the standard set-up beside the binary
  if (opt.config.empty()) {
    size_t slash = self.rfind('/');
    opt.config = (slash == std::string::npos ? std::string(".") : self.substr(0, slash)) + "/std.cfg";
  }
  if (opt.feed == "gen:burst16") opt.allow_queue_full = true;
  Harness harness(opt);
  return harness.run();
}
