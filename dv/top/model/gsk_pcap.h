#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

namespace gsk {

// nanosecond pcap, ethernet frames with their FCS
class PcapWriter {
 public:
  PcapWriter() = default;
  ~PcapWriter();
  PcapWriter(const PcapWriter&) = delete;
  PcapWriter& operator=(const PcapWriter&) = delete;

  bool open(const std::string& path);
  void write(uint64_t time_ns, const std::vector<uint8_t>& frame);
  void close();
  bool is_open() const { return file_ != nullptr; }

 private:
  std::FILE* file_ = nullptr;
};

struct PcapRecord {
  uint64_t time_ns = 0;
  std::vector<uint8_t> frame;
};

bool read_pcap(const std::string& path, std::vector<PcapRecord>& records);

}  // namespace gsk
