// ============================================================================
// ut_xgmii.h : 10GBASE-R PCS models at the XGMII-32 pins
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

// ----------------------------------------------------------------------------
// XGMII characters
// ----------------------------------------------------------------------------
constexpr uint8_t kXgIdle = 0x07;
constexpr uint8_t kXgStart = 0xFB;
constexpr uint8_t kXgTerm = 0xFD;
constexpr uint8_t kXgError = 0xFE;
constexpr uint8_t kXgPre = 0x55;
constexpr uint8_t kXgSfd = 0xD5;
constexpr int kPcsGapPeriod = 33;
constexpr int kMinIdleBytes = 12;

uint32_t fcs_of(const std::vector<uint8_t>& frame);
bool fcs_good(const std::vector<uint8_t>& frame_with_fcs);

// ----------------------------------------------------------------------------
// Gap pattern shared by both directions
// ----------------------------------------------------------------------------
class PcsGaps {
 public:
  void setup(std::mt19937_64& rng, double extra_rate);
  // gap flag of the next cycle, called once a cycle
  bool step();
  void force_gap() { forced_ = true; }
  void set_phase(int phase) { phase_ = phase % kPcsGapPeriod; }
  // no gap in the next `cycles` cycles; a periodic gap due then comes later
  void hold_off(int cycles) { hold_off_ = cycles; }

 private:
  std::mt19937_64* rng_ = nullptr;
  int phase_ = 0;
  double extra_rate_ = 0.0;
  bool forced_ = false;
  int hold_off_ = 0;
};

// ----------------------------------------------------------------------------
// Receive-side driver: frames to the block's xgmii_rx pins
// ----------------------------------------------------------------------------
struct RxFrame {
  std::vector<uint8_t> bytes;  // frame without FCS
  uint64_t not_before = 0;     // earliest cycle of the start word
  bool corrupt_fcs = false;
  int error_at = -1;           // frame byte replaced by an error character
  std::vector<int> gap_before; // frame bytes whose word follows a forced gap
  int id = -1;                 // caller's reference
};

struct RxSent {
  int id = -1;
  uint64_t start_cycle = 0;
  std::vector<uint64_t> word_cycle;  // cycle of every word from the start word
  uint64_t byte_cycle(size_t offset) const {
    size_t word = (offset + 8) / 4;
    return word < word_cycle.size() ? word_cycle[word] : 0;
  }
};

class XgmiiDriver {
 public:
  void setup(std::mt19937_64& rng, double extra_gap_rate) { gaps_.setup(rng, extra_gap_rate); }
  void push(const RxFrame& frame) { queue_.push_back(frame); }
  // produce the pins for cycle `cycle`
  void step(uint64_t cycle, uint32_t& data, uint8_t& control, bool& valid);
  bool idle() const { return queue_.empty() && words_.empty(); }
  // no frame on the pins now and none due within `margin` cycles
  bool quiet(uint64_t cycle, uint64_t margin) const {
    return words_.empty() && !in_frame_ && idle_owed_ <= 0 &&
           (queue_.empty() || queue_.front().not_before > cycle + margin);
  }
  PcsGaps& gaps() { return gaps_; }
  // start cycle of the frame on the pins, if any
  bool in_frame(uint64_t& start) const {
    start = current_.start_cycle;
    return in_frame_;
  }
  std::vector<RxSent> sent;

 private:
  struct Word {
    uint32_t data;
    uint8_t control;
    bool gap_before;
  };
  void encode(const RxFrame& frame);
  PcsGaps gaps_;
  std::deque<RxFrame> queue_;
  std::deque<Word> words_;
  int idle_owed_ = 0;
  bool in_frame_ = false;
  RxSent current_;
};

// ----------------------------------------------------------------------------
// Transmit-side monitor: frames from the block's xgmii_tx pins
// ----------------------------------------------------------------------------
struct TxFrame {
  std::vector<uint8_t> bytes;  // frame without FCS
  uint64_t start_cycle = 0;    // first cycle the start character was on the pins
  uint64_t end_cycle = 0;
  bool fcs_ok = false;
  bool aborted = false;        // error character seen
  std::string problem;         // framing fault, empty when none
};

class XgmiiMonitor {
 public:
  void setup(std::mt19937_64& rng, double extra_gap_rate) { gaps_.setup(rng, extra_gap_rate); }
  // ready for the coming cycle
  bool ready_now();
  // pins seen in this cycle with the ready given
  void sample(uint64_t cycle, uint32_t data, uint8_t control);
  bool in_frame() const { return state_ != IDLE || holding_start_; }
  PcsGaps& gaps() { return gaps_; }
  std::vector<TxFrame> frames;
  std::vector<std::string> faults;

 private:
  PcsGaps gaps_;
  bool ready_ = true;
  bool have_last_ = false;
  bool last_ready_ = true;
  uint32_t last_data_ = 0;
  uint8_t last_control_ = 0;
  uint64_t held_start_ = 0;
  bool holding_start_ = false;
  enum { IDLE, PREAMBLE, DATA } state_ = IDLE;
  int preamble_count_ = 0;
  int idle_bytes_ = 1000;
  TxFrame current_;
};
