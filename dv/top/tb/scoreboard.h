#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "check.h"
#include "../model/gsk_model.h"
#include "xgmii.h"

namespace tb {

struct ExpectedSegment {
  uint64_t id = 0;
  bool host_segment = false;
  gsk::Bytes payload;
  gsk::QueueJoin queue;
};

// an acknowledgment the block owes the peer
struct AckDue {
  int session = 0;
  uint32_t ack = 0;
  uint64_t after = 0;
  bool pure = false;
  bool met = false;
  std::string reason;
  // cycles allowed, zero for the default of its kind
  uint64_t bound = 0;
};

// a frame the block aborted on the wire
struct AbortSeen {
  int port = 0;
  int session = -1;
  uint32_t seq = 0;
  uint64_t start_cycle = 0;
  uint64_t end_cycle = 0;
  size_t bytes_before_error = 0;
};

struct SentOrder {
  int session = 0;
  int port = 0;
  uint32_t seq = 0;
  uint64_t start_cycle = 0;
};

// a session index installed again after a removal, with the settings of the
// install before it. Headers are built from the last settings, so a reinstall
// must keep the addresses, ports and windows.
struct Reinstall {
  uint64_t cycle = 0;
  gsk::SessionConfig before;
  bool entered = false;
};

struct SessionTrack {
  gsk::SessionModel model;
  std::deque<ExpectedSegment> queue;
  uint32_t stream_end = 0;
  uint32_t previous_end = 0;
  std::map<uint32_t, gsk::Bytes> sent;
  std::vector<std::pair<uint64_t, uint32_t>> rcv_history;
  uint32_t last_ack = 0;
  bool control_seen = false;
  gsk::Bytes host_payload;
  uint64_t orders = 0;
  uint64_t retransmits = 0;
  uint64_t pure_acks = 0;
  std::vector<uint64_t> order_start_cycles;
  // right edge snd_una + snd_wnd of the model after each peer frame, and the
  // last frame that moved it back
  std::vector<std::pair<uint64_t, uint32_t>> edge_history;
  uint64_t edge_back_cycle = 0;
  bool edge_back_seen = false;
  // acknowledgment of the last frame that left whole, and the pure ACKs that
  // forced answers (out-of-order data, an ACK of unsent data) may repeat it
  uint32_t whole_ack = 0;
  int forced_acks = 0;
  uint64_t undue_acks = 0;
  // end of the SYN or RST that halted the session, zero while it runs
  uint64_t halt_cycle = 0;
};

// receive outcomes of the peer's frames on one order port, as the model
// counts them
struct PortRxCounts {
  uint64_t frames = 0;
  uint64_t bad = 0;
  uint64_t unknown = 0;
  uint64_t not_tcp = 0;
  uint64_t in_order = 0;
  uint64_t out_of_order = 0;
  uint64_t fins = 0;
  uint64_t buffer_full = 0;
};

class Scoreboard {
 public:
  Scoreboard(const gsk::BlockConfig& config, Checker& check)
      : config_(config), check_(check) {}

  void expect_commits(const std::vector<gsk::Commit>& commits);
  void expect_host_segment(int session, const gsk::Bytes& payload, uint64_t accept_cycle = 0);
  void expect_raw_frame(int port, const gsk::Bytes& frame) {
    raw_expected_[port].push_back(frame);
  }
  void check_port(int port, const std::vector<ReceivedFrame>& block,
                  const std::vector<ScheduledFrame>& peer);
  void finish();

  std::function<uint16_t(int)> expected_window;
  uint64_t ack_bound = 3000;
  // payload refused for lack of FIFO room is acknowledged only after the
  // peer sends it again
  uint64_t data_ack_bound = 20000;
  // a segment issued before a newer update moved the right edge back can
  // still leave this long after it, behind the frames ahead of it
  uint64_t edge_back_slack = 1000;
  uint64_t window_checks = 0;
  // a pure ACK that repeats the session's last whole acknowledgment fails,
  // unless it is a probe or answers a segment that forces one
  bool check_due_acks = false;
  uint64_t undue_acks = 0;
  bool allow_aborts = false;
  // check the shape, FCS and sequence of every aborted frame
  bool check_abort_frames = false;
  std::vector<AbortSeen> aborts_seen;
  // every order by trigger ID, for IDs that commit again in a later window
  std::map<uint64_t, std::vector<SentOrder>> orders_by_id;
  // frames of a removed session after this cycle go to no session
  std::map<int, uint64_t> removed_at;
  // frames and segments from this cycle on belong to the new install
  std::map<int, Reinstall> reinstalls;
  // tracks of installs that a reinstall ended
  std::vector<std::pair<int, SessionTrack>> retired;
  // start cycles of peer frames that the receive buffer refuses
  std::set<uint64_t> refused_starts[gsk::kNumPorts];
  PortRxCounts rx_counts[gsk::kNumPorts];

  uint64_t orders_compared = 0;
  // segments that left ahead of one that joined before them, inside a
  // takeover's window
  uint64_t overtakes = 0;
  uint64_t frames_compared = 0;
  uint64_t retransmits = 0;
  uint64_t pure_acks = 0;
  uint64_t probes = 0;
  uint64_t aborted = 0;
  uint64_t out_of_order = 0;
  uint64_t trimmed = 0;
  uint64_t ack_ahead = 0;
  uint64_t data_segments = 0;
  uint64_t ip_checksum_drops = 0;
  uint64_t tcp_checksum_drops = 0;
  uint64_t not_ours_drops = 0;
  std::vector<std::pair<int, int>> events;
  std::map<int, SessionTrack> tracks;
  std::map<uint64_t, SentOrder> sent_orders;
  std::vector<AckDue> acks_due;
  // peer frames the block must hand to the host raw, per port
  std::vector<gsk::Bytes> raw_to_host[gsk::kNumPorts];

 private:
  SessionTrack& track(int session);
  const gsk::SessionConfig& install_config(int session) const;
  // port below zero enters the reinstalls of every port
  void enter_reinstalls(uint64_t cycle, int port = -1);
  void block_frame(int port, const ReceivedFrame& frame);
  void peer_frame(int port, const ScheduledFrame& frame);
  void abort_frame(int port, const ReceivedFrame& frame);
  bool compare(const gsk::Bytes& expected, const gsk::Bytes& observed,
               const std::string& what);

  const gsk::BlockConfig& config_;
  Checker& check_;
  std::deque<gsk::Bytes> raw_expected_[gsk::kNumPorts];
};

}  // namespace tb
