// ============================================================================
// ut_pcap.cpp : pcap file reader and writer
// ============================================================================
#include "ut_pcap.h"

#include <cstring>

// ----------------------------------------------------------------------------
// Format constants
// ----------------------------------------------------------------------------
static const uint32_t kMagicMicro = 0xA1B2C3D4;
static const uint32_t kMagicNano = 0xA1B23C4D;
static const uint32_t kLinkEthernet = 1;
static const uint32_t kSnapLength = 65535;

static uint32_t swap32(uint32_t v) {
  return (v >> 24) | ((v >> 8) & 0xFF00) | ((v << 8) & 0xFF0000) | (v << 24);
}

// ----------------------------------------------------------------------------
// Reader
// ----------------------------------------------------------------------------
bool pcap_read(const std::string& path, std::vector<PcapPacket>& packets, std::string& error) {
  FILE* file = std::fopen(path.c_str(), "rb");
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  uint32_t header[6];
  if (std::fread(header, 4, 6, file) != 6) {
    error = "short pcap header in " + path;
    std::fclose(file);
    return false;
  }

  bool swapped = false;
  bool nano = false;
  uint32_t magic = header[0];
  if (magic == swap32(kMagicMicro) || magic == swap32(kMagicNano)) {
    swapped = true;
    magic = swap32(magic);
  }
  if (magic == kMagicNano) {
    nano = true;
  } else if (magic != kMagicMicro) {
    error = "not a pcap file: " + path;
    std::fclose(file);
    return false;
  }
  uint32_t link = swapped ? swap32(header[5]) : header[5];
  if (link != kLinkEthernet) {
    error = "pcap link type is not Ethernet in " + path;
    std::fclose(file);
    return false;
  }

  for (;;) {
    uint32_t record[4];
    size_t got = std::fread(record, 4, 4, file);
    if (got == 0) break;
    if (got != 4) {
      error = "truncated record in " + path;
      std::fclose(file);
      return false;
    }
    if (swapped)
      for (uint32_t& word : record) word = swap32(word);
    PcapPacket packet;
    packet.time_ns = uint64_t(record[0]) * 1000000000ull + uint64_t(record[1]) * (nano ? 1 : 1000);
    packet.data.resize(record[2]);
    if (record[2] && std::fread(packet.data.data(), 1, record[2], file) != record[2]) {
      error = "truncated packet in " + path;
      std::fclose(file);
      return false;
    }
    packets.push_back(std::move(packet));
  }
  std::fclose(file);
  return true;
}

// ----------------------------------------------------------------------------
// Writer
// ----------------------------------------------------------------------------
PcapWriter::~PcapWriter() { close(); }

bool PcapWriter::open(const std::string& path) {
  file_ = std::fopen(path.c_str(), "wb");
  if (!file_) return false;
  uint32_t header[6] = {kMagicNano, 0x00040002, 0, 0, kSnapLength, kLinkEthernet};
  std::fwrite(header, 4, 6, file_);
  return true;
}

void PcapWriter::write(uint64_t time_ns, const std::vector<uint8_t>& data) {
  if (!file_) return;
  uint32_t record[4] = {uint32_t(time_ns / 1000000000ull), uint32_t(time_ns % 1000000000ull),
                        uint32_t(data.size()), uint32_t(data.size())};
  std::fwrite(record, 4, 4, file_);
  std::fwrite(data.data(), 1, data.size(), file_);
}

void PcapWriter::close() {
  if (file_) std::fclose(file_);
  file_ = nullptr;
}
