// ============================================================================
// ut_model_util.h : byte helpers and constants shared by the model files
// ============================================================================
#pragma once

#include <cstdint>
#include <vector>

// ----------------------------------------------------------------------------
// Constants of the specification
// ----------------------------------------------------------------------------
namespace ut_model {

constexpr uint32_t kIdValue = 0x55540001;
constexpr uint32_t kTimeIncrReset = 0x031A6032;
constexpr int kBookRoleFirst = 2;
constexpr int kOpdZero = 31;
constexpr int kCmpTrue = 0;
constexpr int kCmpFalse = 7;
constexpr uint64_t kBucketUnit = 65536;

// The risk gate sees an order about ten cycles after its deciding byte. Only
// the token bucket depends on this, and the bucket tests leave many cycles of
// margin on each side.
constexpr uint64_t kRiskDelay = 10;

inline uint64_t get_bytes(const std::vector<uint8_t>& bytes, size_t at, int width, bool big) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    uint64_t byte = bytes[at + i];
    if (big)
      value = (value << 8) | byte;
    else
      value |= byte << (8 * i);
  }
  return value;
}

inline int64_t sign_extend(uint64_t value, int bits) {
  if (bits >= 64) return int64_t(value);
  uint64_t sign = 1ull << (bits - 1);
  value &= (1ull << bits) - 1;
  return int64_t((value ^ sign) - sign);
}

inline uint16_t csum_add(uint32_t sum, const std::vector<uint8_t>& bytes, size_t from, size_t to) {
  for (size_t i = from; i < to; i += 2) {
    uint32_t word = uint32_t(bytes[i]) << 8;
    if (i + 1 < to) word |= bytes[i + 1];
    sum += word;
  }
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return uint16_t(sum);
}

}  // namespace ut_model

using namespace ut_model;
