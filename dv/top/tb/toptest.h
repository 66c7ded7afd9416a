#pragma once

#include <cstdint>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "block.h"
#include "env.h"
#include "../model/gsk_model.h"
#include "../model/gsk_records.h"
#include "../model/gsk_risk.h"
#include "scoreboard.h"

namespace tb {

// a host payload record and the cycle its last word was accepted
struct HostSegment {
  int session = 0;
  gsk::Bytes payload;
  uint64_t accept_cycle = 0;
};

// one copy pair as placed on the feeds
struct PairTiming {
  int index_a = -1;
  int index_b = -1;
};

class TopTest {
 public:
  explicit TopTest(Env& env) : env(env), driver(env) {}

  // setup
  void default_config(int sessions);
  gsk::SessionConfig session_defaults(int session, int port);
  void set_template(int tpl, int length, std::vector<gsk::SlotConfig> slots);
  bool bring_up();
  bool program_after_reset();

  // stimulus
  gsk::Trigger random_trigger(int session = -1, int tpl = -1);
  // tagged below zero follows the feed's tag rule
  gsk::Bytes trigger_frame(int feed, const gsk::Trigger& trigger, int group = -1,
                           bool zero_udp_checksum = false, int tagged = -1);
  PairTiming send_pair(const gsk::Trigger& trigger, int skew, const LineFault& fault_a = {},
                       const LineFault& fault_b = {}, bool send_a = true, bool send_b = true,
                       uint64_t earliest = 0);
  int send_one(int feed, const gsk::Bytes& frame, uint64_t earliest = 0,
               const LineFault& fault = {});
  uint64_t feeds_free() const;
  void run_until_quiet(uint64_t limit = 200000);

  // checking
  gsk::DedupModel& model();
  bool finish();
  void figure(const std::string& name, double value, const std::string& unit,
              const std::string& target);
  uint64_t cycle0() const { return env.reset_end_cycle; }

  Env& env;
  BlockDriver driver;
  std::unique_ptr<gsk::DedupModel> dedup;
  std::unique_ptr<Scoreboard> scoreboard;
  uint64_t min_orders = 0;
  uint64_t copies_from_cycle = 0;
  uint64_t frames_from_index[gsk::kNumPorts] = {0, 0};
  uint64_t host_records_from = 0;
  bool check_pcaps = true;
  bool check_feed_pcaps = true;
  bool rebuild_frames = true;
  std::vector<std::string> allowed_flags;
  // analysis flags taken only on the peer's frames
  std::vector<std::string> allowed_peer_flags;
  std::vector<std::string> figures;
  bool allow_aborts = false;
  bool check_abort_frames = false;
  bool check_due_acks = false;
  // generation closes the model applies to the dedup window
  std::vector<uint64_t> generation_closes;
  uint64_t close_margin = 1500;
  std::map<uint64_t, gsk::Outcome> outcome_override;
  // reject reasons of the triggers retired with OUT_RISK
  std::map<uint64_t, gsk::RiskReason> risk_reasons;
  std::map<uint64_t, gsk::Outcome> duplicate_report;
  std::vector<int> sessions;
  std::vector<int> templates;
  std::vector<int> groups;
  uint64_t id_counter = 0x1000;
  std::map<int, std::vector<std::pair<int, uint32_t>>> expected_events;
  std::vector<gsk::Bytes> raw_from_host[gsk::kNumPorts];
  std::vector<HostSegment> host_segments;
  // unacknowledged data handed to the host, in stream order
  std::vector<gsk::HostRecord> unacked_records;
  std::map<int, uint64_t> removed_at;
  std::map<int, Reinstall> reinstalls;
  std::map<int, gsk::Removal> removals;
  // peer frames the receive buffer refuses, by port and start cycle
  std::set<uint64_t> refused_starts[gsk::kNumPorts];

 private:
  void expect_session_queues();
  void check_host_records();
  void check_peer_streams();
  void run_packet_checks();
  std::vector<gsk::Bytes> expected_raw_feed(int feed);
};

}  // namespace tb
