// ============================================================================
// ut_pcap.h : pcap file reader and writer
// ============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

struct PcapPacket {
  uint64_t time_ns = 0;
  std::vector<uint8_t> data;
};

// Frames are kept without FCS, as scapy writes them
bool pcap_read(const std::string& path, std::vector<PcapPacket>& packets, std::string& error);

class PcapWriter {
 public:
  ~PcapWriter();
  bool open(const std::string& path);
  void write(uint64_t time_ns, const std::vector<uint8_t>& data);
  void close();
  bool is_open() const { return file_ != nullptr; }

 private:
  FILE* file_ = nullptr;
};
