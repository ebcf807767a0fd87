// ============================================================================
// ut_axil.cpp : AXI4-Lite master with AxUSER
// ============================================================================
#include "ut_axil.h"

void AxilMaster::drive(uint64_t cycle, AxilPins& pins) {
  if (!active_ && !queue_.empty() && queue_.front().not_before <= cycle) {
    current_ = queue_.front();
    queue_.pop_front();
    active_ = true;
    address_done_ = data_done_ = response_seen_ = false;
    first_cycle_ = cycle;
  }
  pins_ = AxilPins();
  if (active_) {
    if (current_.write) {
      pins_.awvalid = !address_done_;
      pins_.awaddr = current_.addr;
      pins_.awuser = current_.user;
      pins_.wvalid = !data_done_;
      pins_.wdata = current_.data;
      pins_.wstrb = current_.strb;
      pins_.bready = address_done_ && data_done_;
    } else {
      pins_.arvalid = !address_done_;
      pins_.araddr = current_.addr;
      pins_.aruser = current_.user;
      pins_.rready = address_done_;
    }
  }
  pins = pins_;
}

void AxilMaster::observe(uint64_t cycle, const AxilSeen& seen,
                         std::function<void(const AxilAccess&, uint64_t)> on_accept) {
  if (!active_) return;
  if (current_.write) {
    bool address_now = pins_.awvalid && seen.awready;
    bool data_now = pins_.wvalid && seen.wready;
    if (current_.must_accept_at_once && cycle == first_cycle_ && !(address_now && data_now)) late_accepts++;
    bool taken = (address_now || address_done_) && (data_now || data_done_);
    if (current_.accept_by && cycle == current_.accept_by && !taken) late_accepts++;
    if (address_now) address_done_ = true;
    if (data_now) data_done_ = true;
    if ((address_now || data_now) && address_done_ && data_done_) {
      accept_cycle_ = cycle;
      on_accept(current_, cycle);
    }
    if (address_done_ && data_done_ && seen.bvalid && !response_seen_) {
      response_seen_ = true;
      if (on_response) on_response(current_, seen.bresp, cycle);
    }
    if (pins_.bready && seen.bvalid) {
      active_ = false;
      if (current_.done) current_.done(seen.bresp, 0, accept_cycle_);
    }
  } else {
    bool address_now = pins_.arvalid && seen.arready;
    if (current_.must_accept_at_once && cycle == first_cycle_ && !address_now) late_accepts++;
    if (current_.accept_by && cycle == current_.accept_by && !address_now && !address_done_) late_accepts++;
    if (address_now) {
      address_done_ = true;
      accept_cycle_ = cycle;
      on_accept(current_, cycle);
    }
    if (pins_.rready && seen.rvalid) {
      active_ = false;
      if (current_.done) current_.done(seen.rresp, seen.rdata, accept_cycle_);
    }
  }
}
