#include "gsk_records.h"

namespace gsk {

void put_word_le(Bytes& out, uint32_t value) {
  for (int i = 0; i < 4; i++) out.push_back(static_cast<uint8_t>(value >> (8 * i)));
}

uint32_t HostRecord::word(size_t index) const {
  size_t at = 4 * index;
  if (at + 4 > body.size()) return 0;
  return static_cast<uint32_t>(body[at]) | (static_cast<uint32_t>(body[at + 1]) << 8) |
         (static_cast<uint32_t>(body[at + 2]) << 16) |
         (static_cast<uint32_t>(body[at + 3]) << 24);
}

Bytes encode_record(RecordType type, int source, const Bytes& body, int flags) {
  Bytes stream;
  uint32_t header = (static_cast<uint32_t>(type) << 28) |
                    (static_cast<uint32_t>(flags & 0xF) << 24) |
                    (static_cast<uint32_t>(source & 0xFF) << 16) |
                    static_cast<uint32_t>(body.size() & 0xFFFF);
  put_word_le(stream, header);
  stream.insert(stream.end(), body.begin(), body.end());
  return stream;
}

HostRecord decode_record(const Bytes& stream) {
  HostRecord record;
  if (stream.size() < 4) {
    record.error = "record shorter than its header word";
    return record;
  }
  uint32_t header = static_cast<uint32_t>(stream[0]) | (static_cast<uint32_t>(stream[1]) << 8) |
                    (static_cast<uint32_t>(stream[2]) << 16) |
                    (static_cast<uint32_t>(stream[3]) << 24);
  record.type = static_cast<int>(header >> 28);
  record.flags = static_cast<int>((header >> 24) & 0xF);
  record.source = static_cast<int>((header >> 16) & 0xFF);
  record.length = static_cast<int>(header & 0xFFFF);
  record.body.assign(stream.begin() + 4, stream.end());
  if (record.body.size() != static_cast<size_t>(record.length)) {
    record.error = "LENGTH " + std::to_string(record.length) + " but " +
                   std::to_string(record.body.size()) + " bytes follow";
  }
  return record;
}

bool parse_trigger_report(const HostRecord& record, TriggerReport& report) {
  report = TriggerReport{};
  report.session = record.source;
  report.id = (static_cast<uint64_t>(record.word(0)) << 32) | record.word(1);
  if (record.type == static_cast<int>(RecordType::kTriggerFull)) {
    if (record.length != 32) return false;
    uint32_t info = record.word(2);
    report.outcome = static_cast<Outcome>(info & 0xF);
    report.feed = (info >> 8) & 1;
    report.port = (info >> 9) & 1;
    report.seq = record.word(3);
    report.arrival_ns = (static_cast<uint64_t>(record.word(4)) << 32) | record.word(5);
    report.order_ns = (static_cast<uint64_t>(record.word(6)) << 32) | record.word(7);
    report.risk_reason = (info >> 12) & 7;
    return (info & ~0x730Fu) == 0 && record.flags == 0;
  }
  if (record.type == static_cast<int>(RecordType::kTriggerCompact)) {
    if (record.length != 16) return false;
    report.compact = true;
    report.feed = record.flags & 1;
    report.seq = record.word(2);
    report.latency_ns = record.word(3);
    return (record.flags & ~1) == 0;
  }
  return false;
}

bool parse_abort_report(const HostRecord& record, AbortReport& report) {
  report = AbortReport{};
  if (record.type != static_cast<int>(RecordType::kAbort) || record.length != 24) {
    return false;
  }
  report.session = record.source;
  report.id = (static_cast<uint64_t>(record.word(0)) << 32) | record.word(1);
  uint32_t info = record.word(2);
  report.reason = info & 7;
  report.verdict_reason = (info >> 4) & 0xF;
  report.feed = (info >> 8) & 1;
  report.port = (info >> 9) & 1;
  report.seq = record.word(3);
  report.order_ns = (static_cast<uint64_t>(record.word(4)) << 32) | record.word(5);
  report.risk_reason = (info >> 12) & 7;
  return (info & ~0x73F7u) == 0;
}

uint64_t counter_ns(uint64_t cycles, uint32_t increment) {
  unsigned __int128 product = static_cast<unsigned __int128>(cycles) * increment;
  return static_cast<uint64_t>(product >> 28);
}

}  // namespace gsk
