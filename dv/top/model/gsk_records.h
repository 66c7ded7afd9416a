#pragma once

#include <cstdint>
#include <string>

#include "gsk_model.h"

namespace gsk {

enum class RecordType : uint8_t {
  kRawFeed = 1,
  kRawPort = 2,
  kPayload = 3,
  kTriggerFull = 4,
  kTriggerCompact = 5,
  kAbort = 6,
  kSessionEvent = 7,
  kUnacked = 8,
};

struct HostRecord {
  int type = 0;
  int flags = 0;
  int source = 0;
  int length = 0;
  Bytes body;
  std::string error;

  uint32_t word(size_t index) const;
};

// a stream record is the header word then its body, words sent in lane order
Bytes encode_record(RecordType type, int source, const Bytes& body, int flags = 0);
HostRecord decode_record(const Bytes& stream);

struct TriggerReport {
  uint64_t id = 0;
  int session = 0;
  Outcome outcome = Outcome::kSent;
  int feed = 0;
  int port = 0;
  uint32_t seq = 0;
  uint64_t arrival_ns = 0;
  uint64_t order_ns = 0;
  uint32_t latency_ns = 0;
  bool compact = false;
  // INFO bits 14:12, the reject reason of OUT_RISK
  int risk_reason = 0;
};

bool parse_trigger_report(const HostRecord& record, TriggerReport& report);

struct AbortReport {
  uint64_t id = 0;
  int session = 0;
  int reason = 0;
  int verdict_reason = 0;
  int feed = 0;
  int port = 0;
  uint32_t seq = 0;
  uint64_t order_ns = 0;
  // INFO bits 14:12, the reject reason of ABORT_RISK
  int risk_reason = 0;
};

bool parse_abort_report(const HostRecord& record, AbortReport& report);

// nanosecond counter at cycle n after reset, with the default increment
uint64_t counter_ns(uint64_t cycles, uint32_t increment = 0x33333333u);

void put_word_le(Bytes& out, uint32_t value);

}  // namespace gsk
