// ============================================================================
// ut_xgmii.cpp : 10GBASE-R PCS models at the XGMII-32 pins
// ============================================================================
#include "ut_xgmii.h"

#include <zlib.h>

#include <algorithm>
#include <cstdio>

// ----------------------------------------------------------------------------
// FCS from zlib
// ----------------------------------------------------------------------------
uint32_t fcs_of(const std::vector<uint8_t>& frame) {
  return uint32_t(crc32(0L, frame.data(), uInt(frame.size())));
}

bool fcs_good(const std::vector<uint8_t>& frame_with_fcs) {
  if (frame_with_fcs.size() < 4) return false;
  size_t n = frame_with_fcs.size() - 4;
  uint32_t fcs = uint32_t(crc32(0L, frame_with_fcs.data(), uInt(n)));
  uint32_t carried = uint32_t(frame_with_fcs[n]) | uint32_t(frame_with_fcs[n + 1]) << 8 |
                     uint32_t(frame_with_fcs[n + 2]) << 16 | uint32_t(frame_with_fcs[n + 3]) << 24;
  return fcs == carried;
}

// ----------------------------------------------------------------------------
// Gap pattern
// ----------------------------------------------------------------------------
void PcsGaps::setup(std::mt19937_64& rng, double extra_rate) {
  rng_ = &rng;
  phase_ = int(rng() % kPcsGapPeriod);
  extra_rate_ = extra_rate;
}

bool PcsGaps::step() {
  bool gap = false;
  if (hold_off_ > 0) {
    hold_off_--;
    return false;
  }
  if (++phase_ >= kPcsGapPeriod) {
    phase_ = 0;
    gap = true;
  }
  if (forced_) gap = true;
  forced_ = false;
  if (rng_ && extra_rate_ > 0.0 && std::uniform_real_distribution<double>(0.0, 1.0)(*rng_) < extra_rate_)
    gap = true;
  return gap;
}

// ----------------------------------------------------------------------------
// Receive-side driver
// ----------------------------------------------------------------------------
void XgmiiDriver::encode(const RxFrame& frame) {
  std::vector<uint8_t> bytes = frame.bytes;
  uint32_t fcs = fcs_of(bytes);
  if (frame.corrupt_fcs) fcs ^= 0x00000001;
  for (int i = 0; i < 4; i++) bytes.push_back(uint8_t(fcs >> (8 * i)));

  // start word and preamble
  std::vector<uint8_t> lane = {kXgStart, kXgPre, kXgPre, kXgPre, kXgPre, kXgPre, kXgPre, kXgSfd};
  std::vector<bool> ctl = {true, false, false, false, false, false, false, false};
  for (size_t i = 0; i < bytes.size(); i++) {
    bool error = int(i) == frame.error_at;
    lane.push_back(error ? kXgError : bytes[i]);
    ctl.push_back(error);
  }
  lane.push_back(kXgTerm);
  ctl.push_back(true);
  while (lane.size() % 4) {
    lane.push_back(kXgIdle);
    ctl.push_back(true);
  }
  int idle_in_last = 0;
  for (size_t i = lane.size() - 4; i < lane.size(); i++)
    if (ctl[i] && (lane[i] == kXgIdle || lane[i] == kXgTerm)) idle_in_last++;

  for (size_t w = 0; w < lane.size() / 4; w++) {
    Word word{0, 0, false};
    for (int l = 0; l < 4; l++) {
      word.data |= uint32_t(lane[4 * w + l]) << (8 * l);
      word.control |= uint8_t(ctl[4 * w + l]) << l;
    }
    for (int b : frame.gap_before)
      if (size_t((b + 8) / 4) == w && w > 0) word.gap_before = true;
    words_.push_back(word);
  }
  idle_owed_ = std::max(0, kMinIdleBytes - idle_in_last);
}

void XgmiiDriver::step(uint64_t cycle, uint32_t& data, uint8_t& control, bool& valid) {
  bool gap = gaps_.step();
  data = 0x07070707;
  control = 0xF;
  valid = !gap;
  if (gap) return;

  if (words_.empty()) {
    if (in_frame_) {
      sent.push_back(current_);
      in_frame_ = false;
    }
    if (idle_owed_ > 0) {
      idle_owed_ -= 4;
      return;
    }
    if (queue_.empty() || queue_.front().not_before > cycle) return;
    encode(queue_.front());
    current_ = RxSent();
    current_.id = queue_.front().id;
    current_.start_cycle = cycle;
    queue_.pop_front();
    in_frame_ = true;
  }

  // a forced gap costs one cycle in front of its word
  if (words_.front().gap_before) {
    words_.front().gap_before = false;
    valid = false;
    return;
  }
  data = words_.front().data;
  control = words_.front().control;
  current_.word_cycle.push_back(cycle);
  words_.pop_front();
}

// ----------------------------------------------------------------------------
// Transmit-side monitor
// ----------------------------------------------------------------------------
bool XgmiiMonitor::ready_now() {
  ready_ = !gaps_.step();
  return ready_;
}

void XgmiiMonitor::sample(uint64_t cycle, uint32_t data, uint8_t control) {
  char text[160];

  // a word not taken must be presented again
  if (have_last_ && !last_ready_ && (data != last_data_ || control != last_control_)) {
    std::snprintf(text, sizeof text, "cycle %llu: word %08x/%x changed while tx_ready was low (was %08x/%x)",
                  (unsigned long long)cycle, data, control, last_data_, last_control_);
    faults.push_back(text);
  }
  have_last_ = true;
  last_ready_ = ready_;
  last_data_ = data;
  last_control_ = control;

  bool start_here = (control & 1) && (data & 0xFF) == kXgStart;
  if (start_here && !holding_start_) {
    holding_start_ = true;
    held_start_ = cycle;
  }
  if (!ready_) return;
  holding_start_ = false;

  for (int l = 0; l < 4; l++) {
    uint8_t byte = uint8_t(data >> (8 * l));
    bool is_control = (control >> l) & 1;
    switch (state_) {
      case IDLE:
        if (is_control && byte == kXgStart) {
          if (l != 0) {
            std::snprintf(text, sizeof text, "cycle %llu: start character in lane %d", (unsigned long long)cycle, l);
            faults.push_back(text);
          }
          if (idle_bytes_ < kMinIdleBytes) {
            std::snprintf(text, sizeof text, "cycle %llu: inter-packet gap of %d bytes", (unsigned long long)cycle,
                          idle_bytes_);
            faults.push_back(text);
          }
          current_ = TxFrame();
          current_.start_cycle = held_start_;
          state_ = PREAMBLE;
          preamble_count_ = 0;
        } else if (is_control && (byte == kXgIdle || byte == kXgTerm)) {
          idle_bytes_++;
        } else {
          std::snprintf(text, sizeof text, "cycle %llu: lane %d carries %02x%s outside a frame",
                        (unsigned long long)cycle, l, byte, is_control ? " (control)" : "");
          faults.push_back(text);
        }
        break;
      case PREAMBLE:
        // a frame cut in the word after its Start has no data byte
        if (is_control && byte == kXgError) {
          current_.aborted = true;
          state_ = DATA;
          break;
        }
        preamble_count_++;
        if (is_control || byte != (preamble_count_ == 7 ? kXgSfd : kXgPre)) {
          current_.problem = "bad preamble";
        }
        if (preamble_count_ == 7) state_ = DATA;
        break;
      case DATA:
        if (is_control && byte == kXgTerm) {
          current_.end_cycle = cycle;
          if (!current_.aborted && current_.problem.empty()) current_.fcs_ok = fcs_good(current_.bytes);
          if (current_.bytes.size() >= 4) current_.bytes.resize(current_.bytes.size() - 4);
          frames.push_back(current_);
          state_ = IDLE;
          idle_bytes_ = 1;
        } else if (is_control) {
          if (byte == kXgError) {
            current_.aborted = true;
          } else {
            current_.problem = "control character inside a frame";
          }
        } else {
          current_.bytes.push_back(byte);
        }
        break;
    }
  }
}
