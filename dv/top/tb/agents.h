#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "Vgsk_toe.h"
#include "random.h"

namespace tb {

struct AxilResult {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint8_t response = 0;
  uint64_t cycle = 0;
};

class AxilMaster {
 public:
  AxilMaster(Vgsk_toe& top, Random& random) : top_(top), random_(random) {}

  int post_write(uint32_t address, uint32_t data, uint8_t strobe = 0xF);
  int post_read(uint32_t address);
  bool done(int id) const { return results_.count(id) != 0; }
  const AxilResult& result(int id) const { return results_.at(id); }
  bool idle() const;

  void sample(uint64_t cycle);
  void drive(uint64_t cycle);
  void reset();
  void hold();

  int max_delay = 3;
  double ready_probability = 0.7;
  std::vector<std::string> errors;
  // cycle in which each request's address was accepted, and for a write the
  // cycle in which its address and data had both been accepted
  std::map<int, uint64_t> address_cycles;
  std::map<int, uint64_t> complete_cycles;

 private:
  struct Pending {
    int id = 0;
    uint32_t address = 0;
    uint32_t data = 0;
    uint8_t strobe = 0;
    int address_delay = 0;
    int data_delay = 0;
    bool address_done = false;
    bool data_done = false;
  };
  void error(uint64_t cycle, const std::string& what);

  Vgsk_toe& top_;
  Random& random_;
  int next_id_ = 1;
  std::deque<Pending> writes_;
  std::deque<Pending> reads_;
  std::deque<int> write_responses_;
  std::deque<int> read_responses_;
  std::map<int, AxilResult> results_;
  std::map<int, Pending> issued_;
  bool bvalid_seen_ = false;
  bool rvalid_seen_ = false;
  uint32_t last_rdata_ = 0;
  uint8_t last_bresp_ = 0;
  uint8_t last_rresp_ = 0;
};

// one record on a 32-bit stream, bytes in lane order
struct StreamRecord {
  std::vector<uint8_t> bytes;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
};

class HostRxSink {
 public:
  HostRxSink(Vgsk_toe& top, Random& random) : top_(top), random_(random) {}

  void sample(uint64_t cycle);
  void drive(uint64_t cycle);
  void discard_partial() { current_ = StreamRecord{}; held_ = false; }

  double ready_probability = 0.8;
  bool stalled = false;
  std::vector<StreamRecord> records;
  std::vector<std::string> errors;
  uint64_t beats = 0;

 private:
  Vgsk_toe& top_;
  Random& random_;
  StreamRecord current_;
  bool held_ = false;
  uint32_t held_data_ = 0;
  uint8_t held_keep_ = 0;
  bool held_last_ = false;
};

class HostTxSource {
 public:
  HostTxSource(Vgsk_toe& top, Random& random) : top_(top), random_(random) {}

  void send(const std::vector<uint8_t>& record) {
    queue_.push_back(record);
    keeps_.push_back({-1, 0});
  }
  // the same with the byte enables of one word forced
  void send_with_keep(const std::vector<uint8_t>& record, int word, uint8_t keep) {
    queue_.push_back(record);
    keeps_.push_back({word, keep});
  }
  void sample(uint64_t cycle);
  void drive(uint64_t cycle);
  bool idle() const { return queue_.empty() && !valid_; }
  void reset();
  void restart();

  double valid_probability = 0.8;
  uint64_t accepted_records = 0;
  std::vector<uint64_t> accept_cycles;

 private:
  Vgsk_toe& top_;
  Random& random_;
  std::deque<std::vector<uint8_t>> queue_;
  std::deque<std::pair<int, uint8_t>> keeps_;
  size_t offset_ = 0;
  bool valid_ = false;
};

}  // namespace tb
