#include "gsk_pcap.h"

namespace gsk {

namespace {

constexpr uint32_t kMagicNanoseconds = 0xA1B23C4D;
constexpr uint32_t kLinkEthernet = 1;

void put_le32(std::FILE* file, uint32_t value) {
  uint8_t bytes[4] = {static_cast<uint8_t>(value), static_cast<uint8_t>(value >> 8),
                      static_cast<uint8_t>(value >> 16),
                      static_cast<uint8_t>(value >> 24)};
  std::fwrite(bytes, 1, 4, file);
}

void put_le16(std::FILE* file, uint16_t value) {
  uint8_t bytes[2] = {static_cast<uint8_t>(value), static_cast<uint8_t>(value >> 8)};
  std::fwrite(bytes, 1, 2, file);
}

bool get_le32(std::FILE* file, uint32_t& value) {
  uint8_t bytes[4];
  if (std::fread(bytes, 1, 4, file) != 4) return false;
  value = bytes[0] | (bytes[1] << 8) | (bytes[2] << 16) |
          (static_cast<uint32_t>(bytes[3]) << 24);
  return true;
}

}  // namespace

PcapWriter::~PcapWriter() { close(); }

bool PcapWriter::open(const std::string& path) {
  close();
  file_ = std::fopen(path.c_str(), "wb");
  if (!file_) return false;
  put_le32(file_, kMagicNanoseconds);
  put_le16(file_, 2);
  put_le16(file_, 4);
  put_le32(file_, 0);
  put_le32(file_, 0);
  put_le32(file_, 65535);
  put_le32(file_, kLinkEthernet);
  return true;
}

void PcapWriter::write(uint64_t time_ns, const std::vector<uint8_t>& frame) {
  if (!file_) return;
  put_le32(file_, static_cast<uint32_t>(time_ns / 1000000000u));
  put_le32(file_, static_cast<uint32_t>(time_ns % 1000000000u));
  put_le32(file_, static_cast<uint32_t>(frame.size()));
  put_le32(file_, static_cast<uint32_t>(frame.size()));
  std::fwrite(frame.data(), 1, frame.size(), file_);
}

void PcapWriter::close() {
  if (file_) std::fclose(file_);
  file_ = nullptr;
}

bool read_pcap(const std::string& path, std::vector<PcapRecord>& records) {
  std::FILE* file = std::fopen(path.c_str(), "rb");
  if (!file) return false;
  uint32_t magic = 0;
  bool ok = get_le32(file, magic) && magic == kMagicNanoseconds;
  uint8_t rest[20];
  ok = ok && std::fread(rest, 1, 20, file) == 20;
  while (ok) {
    uint32_t seconds, nanoseconds, captured, length;
    if (!get_le32(file, seconds)) break;
    ok = get_le32(file, nanoseconds) && get_le32(file, captured) &&
         get_le32(file, length);
    if (!ok) break;
    PcapRecord record;
    record.time_ns = seconds * 1000000000ull + nanoseconds;
    record.frame.resize(captured);
    ok = std::fread(record.frame.data(), 1, captured, file) == captured;
    if (ok) records.push_back(record);
  }
  std::fclose(file);
  return ok;
}

}  // namespace gsk
