// ============================================================================
// ut_axil.h : AXI4-Lite master with AxUSER
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <functional>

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
