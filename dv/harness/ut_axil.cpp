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

// ----------------------------------------------------------------------------
// Pipelined master
// ----------------------------------------------------------------------------
bool AxilPipe::idle() const {
  return reads_.empty() && writes_.empty() && read_open_.empty() && write_open_.empty() && !ar_on_ && !aw_on_ &&
         !w_on_ && !aw_done_ && !w_done_;
}

void AxilPipe::drive(uint64_t cycle, AxilPins& pins) {
  if (!ar_on_ && !reads_.empty() && reads_.front().access.not_before <= cycle && read_open_.size() < most_reads)
    ar_on_ = true;
  if (!aw_on_ && !w_on_ && !aw_done_ && !w_done_ && !writes_.empty() &&
      writes_.front().access.not_before <= cycle && write_open_.size() < most_writes) {
    aw_on_ = true;
    w_on_ = true;
  }

  pins_ = AxilPins();
  if (ar_on_) {
    const AxilAccess& a = reads_.front().access;
    pins_.arvalid = true;
    pins_.araddr = a.addr;
    pins_.aruser = a.user;
  }
  if (aw_on_ || w_on_) {
    const AxilAccess& a = writes_.front().access;
    pins_.awvalid = aw_on_;
    pins_.awaddr = a.addr;
    pins_.awuser = a.user;
    pins_.wvalid = w_on_;
    pins_.wdata = a.data;
    pins_.wstrb = a.strb;
  }
  pins_.rready = rready ? rready(cycle) : true;
  pins_.bready = bready ? bready(cycle) : true;
  pins = pins_;
}

void AxilPipe::observe(uint64_t cycle, const AxilSeen& seen,
                       std::function<void(const AxilAccess&, uint64_t)> on_accept,
                       std::function<void(const AxilAccess&, int, uint64_t)> on_response) {
  std::string when = " in cycle " + std::to_string(cycle);

  // read responses, in address order
  bool r_taken = false;
  if (seen.rvalid) {
    if (read_open_.empty()) {
      faults.push_back("RVALID without an outstanding read" + when);
    } else {
      if (r_held_ && (seen.rdata != last_.rdata || seen.rresp != last_.rresp))
        faults.push_back("RDATA or RRESP changed while RVALID waited for RREADY" + when);
      Pending& front = read_open_.front();
      if (!front.times.first_valid) front.times.first_valid = cycle;
      if (pins_.rready) {
        Pending done = front;
        read_open_.pop_front();
        done.times.response = cycle;
        r_taken = true;
        if (done.done) done.done(done.access, seen.rresp, seen.rdata, done.times);
      }
    }
  } else if (r_held_) {
    faults.push_back("RVALID fell before RREADY" + when);
  }
  r_held_ = seen.rvalid && !pins_.rready;

  // write responses
  if (seen.bvalid) {
    if (write_open_.empty()) {
      faults.push_back("BVALID without an outstanding write" + when);
    } else {
      if (b_held_ && seen.bresp != last_.bresp) faults.push_back("BRESP changed while BVALID waited for BREADY" + when);
      Pending& front = write_open_.front();
      if (!front.times.first_valid) {
        front.times.first_valid = cycle;
        if (on_response) on_response(front.access, seen.bresp, cycle);
      }
      if (pins_.bready) {
        Pending done = front;
        write_open_.pop_front();
        done.times.response = cycle;
        if (done.done) done.done(done.access, seen.bresp, 0, done.times);
      }
    }
  } else if (b_held_) {
    faults.push_back("BVALID fell before BREADY" + when);
  }
  b_held_ = seen.bvalid && !pins_.bready;
  last_ = seen;

  // read address
  if (pins_.arvalid && seen.arready) {
    Pending taken = reads_.front();
    reads_.pop_front();
    ar_on_ = false;
    taken.times.address = cycle;
    read_accepts++;
    if (last_ar_ + 1 == cycle) back_to_back_reads++;
    if (!read_open_.empty() || r_taken) overlapped_reads++;
    last_ar_ = cycle;
    on_accept(taken.access, cycle);
    read_open_.push_back(taken);
  }

  // write address and data, taken together or apart
  if (pins_.awvalid && seen.awready) {
    aw_on_ = false;
    aw_done_ = true;
  }
  if (pins_.wvalid && seen.wready) {
    w_on_ = false;
    w_done_ = true;
  }
  if (aw_done_ && w_done_) {
    Pending taken = writes_.front();
    writes_.pop_front();
    aw_done_ = w_done_ = false;
    taken.times.address = cycle;
    on_accept(taken.access, cycle);
    write_open_.push_back(taken);
  }
}
