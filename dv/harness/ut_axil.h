// ============================================================================
// ut_axil.h : AXI4-Lite master with AxUSER
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

struct AxilAccess {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  uint8_t user = 0;
  uint64_t not_before = 0;      // first cycle the address may be presented
  bool must_accept_at_once = false;
  uint64_t accept_by = 0;       // when non-zero, the cycle by which the block must take it
  // response, read data, cycle of the address handshake
  std::function<void(int, uint32_t, uint64_t)> done;
};

struct AxilPins {
  bool awvalid = false, wvalid = false, bready = false, arvalid = false, rready = false;
  uint32_t awaddr = 0, wdata = 0, araddr = 0;
  uint8_t awuser = 0, wstrb = 0, aruser = 0;
};

struct AxilSeen {
  bool awready, wready, bvalid, arready, rvalid;
  uint8_t bresp, rresp;
  uint32_t rdata;
};

class AxilMaster {
 public:
  void push(const AxilAccess& access) { queue_.push_back(access); }
  bool idle() const { return queue_.empty() && !active_; }
  // drive the pins for the coming cycle
  void drive(uint64_t cycle, AxilPins& pins);
  // outputs seen in the cycle, whose handshakes complete at its end
  void observe(uint64_t cycle, const AxilSeen& seen, std::function<void(const AxilAccess&, uint64_t)> on_accept);
  void clear() {
    queue_.clear();
    active_ = false;
  }
  int late_accepts = 0;  // addresses not taken in their first cycle when they had to be
  // a write response first presented, with its cycle
  std::function<void(const AxilAccess&, int, uint64_t)> on_response;

 private:
  std::deque<AxilAccess> queue_;
  AxilAccess current_;
  bool active_ = false;
  bool address_done_ = false, data_done_ = false, response_seen_ = false;
  uint64_t accept_cycle_ = 0;
  uint64_t first_cycle_ = 0;
  AxilPins pins_;
};

// ----------------------------------------------------------------------------
// Pipelined master: several accesses outstanding, ready patterns
// ----------------------------------------------------------------------------
struct AxilTimes {
  uint64_t address = 0;     // address handshake (write: the later of AW and W)
  uint64_t first_valid = 0; // first cycle the response was presented
  uint64_t response = 0;    // response handshake
};

class AxilPipe {
 public:
  using Done = std::function<void(const AxilAccess&, int, uint32_t, const AxilTimes&)>;

  // Reads and writes queue separately, so that a read and a write can be
  // presented in one cycle. Each channel presents its next address in the
  // cycle after the last one was taken, up to the outstanding limit.
  void read(const AxilAccess& access, Done done) { reads_.push_back({access, done, {}}); }
  void write(const AxilAccess& access, Done done) { writes_.push_back({access, done, {}}); }
  bool idle() const;
  size_t reads_open() const { return read_open_.size(); }
  size_t writes_open() const { return write_open_.size(); }

  size_t most_reads = 8, most_writes = 8;
  // response ready per cycle, always high when unset
  std::function<bool(uint64_t)> rready, bready;

  void drive(uint64_t cycle, AxilPins& pins);
  void observe(uint64_t cycle, const AxilSeen& seen, std::function<void(const AxilAccess&, uint64_t)> on_accept,
               std::function<void(const AxilAccess&, int, uint64_t)> on_response);

  // protocol faults seen on the response channels
  std::vector<std::string> faults;
  uint64_t read_accepts = 0, back_to_back_reads = 0, overlapped_reads = 0;

 private:
  struct Pending {
    AxilAccess access;
    Done done;
    AxilTimes times;
  };
  std::deque<Pending> reads_, writes_, read_open_, write_open_;
  bool ar_on_ = false, aw_on_ = false, w_on_ = false;
  bool aw_done_ = false, w_done_ = false;
  uint64_t last_ar_ = ~0ull;
  AxilPins pins_;
  bool r_held_ = false, b_held_ = false;
  AxilSeen last_;
};
