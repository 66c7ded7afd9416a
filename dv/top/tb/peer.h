#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "../model/gsk_model.h"
#include "random.h"
#include "xgmii.h"

namespace tb {

// faults the peer can apply, all off by default
struct PeerFaults {
  double drop_data = 0.0;
  double drop_ack = 0.0;
  double duplicate_ack = 0.0;
  double reorder = 0.0;
  int ack_delay_min = 4;
  int ack_delay_max = 40;
  // the peer's own data is sent again when unacknowledged this long
  uint64_t retransmit_cycles = 1500;

  // block segments seen twice, or held back so that later ones overtake them
  double duplicate_data = 0.0;
  double delay_data = 0.0;
  int data_delay_min = 20;
  int data_delay_max = 1500;
  // acknowledgments held back on their way to the block
  double delay_ack = 0.0;
  int ack_hold_min = 20;
  int ack_hold_max = 2500;
};

// a data segment of the block as the peer's input sees it
struct SegmentSeen {
  int session = 0;
  uint32_t seq = 0;
  size_t length = 0;
  bool resent = false;
  uint64_t cycle = 0;
  // new segments of the session before this one, resends not counted
  uint64_t index = 0;
};

// a persist probe of the block
struct ProbeSeen {
  uint32_t seq = 0;
  uint64_t start_cycle = 0;
};

// a resend of the block
struct ResendSeen {
  uint32_t seq = 0;
  size_t length = 0;
  uint64_t start_cycle = 0;
};

struct PeerSession {
  bool active = false;
  uint32_t rcv_nxt = 0;
  uint32_t snd_nxt = 0;
  uint32_t highest_ack_seen = 0;
  bool ack_seen = false;
  uint16_t window_raw = 0xFFFF;
  uint8_t window_scale = 0;
  uint32_t right_edge = 0;
  bool ack_scheduled = false;
  bool withhold_acks = false;
  uint64_t ack_due = 0;
  gsk::Bytes delivered;
  std::map<uint32_t, gsk::Bytes> out_of_order;
  std::map<uint32_t, gsk::Bytes> sent_segments;
  uint32_t snd_una = 0;
  uint64_t retransmit_due = 0;
  uint64_t peer_retransmits = 0;
  uint64_t data_frames = 0;
  uint64_t retransmits = 0;
  uint64_t pure_acks = 0;

  // the application stops reading, so the window closes as data arrives
  bool hold_edge = false;
  // the peer moved its edge back to shrunk_edge in an update that repeats its
  // last sequence and acknowledgment, so the block keeps the older edge and
  // segments past the new one are dropped until the window opens again
  bool shrunk = false;
  uint32_t shrunk_edge = 0;
  uint64_t dropped_past_edge = 0;
  uint64_t drop_acks_until = 0;
  uint64_t new_segments = 0;
  uint64_t dropped_segments = 0;
  uint64_t dropped_acks = 0;
  uint64_t duplicated_segments = 0;
  uint64_t delayed_segments = 0;
  uint64_t delayed_acks = 0;
  uint64_t first_data_cycle = 0;
  std::vector<ProbeSeen> probes;
  std::vector<ResendSeen> resends;

  // send state of the block as the wire shows it: wire_nxt is the end of the
  // highest good data frame, wire_una the highest acknowledgment at or below
  // it that has reached the block, and the edge history the largest ack plus
  // scaled window among those, which bounds the block's own snd_una + snd_wnd
  uint32_t wire_nxt = 0;
  uint32_t wire_una = 0;
  std::vector<std::pair<uint64_t, uint32_t>> edge_history;
  uint64_t window_checks = 0;
};

// an exchange gateway on one order port: a TCP receiver for every session
// the block owns there, and a sender of data and crafted segments
class ExchangePeer {
 public:
  ExchangePeer(int port, const gsk::BlockConfig& config, XgmiiSource& line,
               Random& random);

  void start_session(int session);
  void on_frame(const ReceivedFrame& frame);
  void step(uint64_t cycle);

  void send_data(int session, const gsk::Bytes& data);
  void send_segment(int session, const gsk::TcpFields& tcp,
                    const gsk::Bytes& payload, uint64_t earliest = 0);
  // returns the frame's start cycle on the line
  uint64_t send_frame(const gsk::Bytes& frame, uint64_t earliest = 0);
  void send_ack(int session);
  void set_window(int session, uint16_t window_raw);

  // directed impairments
  void open_window(int session, uint32_t bytes, bool deliver = true);
  void shrink_window(int session, uint32_t bytes);
  void ack_storm(int session, int count);
  void send_ack_ahead(int session, uint32_t distance);
  void line_done(const ScheduledFrame& frame);
  uint32_t edge_at(const PeerSession& state, uint64_t cycle) const;
  uint16_t advertised_window(const PeerSession& state) const;
  bool busy() const { return !outbox_.empty() || !delayed_.empty(); }

  gsk::Packet packet_for(int session) const;

  PeerFaults faults;
  std::map<int, PeerSession> sessions;
  std::vector<std::string> errors;
  uint64_t aborted_frames = 0;
  uint64_t unknown_frames = 0;
  std::function<void(const ReceivedFrame&, const gsk::ParsedFrame&)> on_unknown;
  // asked before the random rates, true loses the segment or the ACK
  std::function<bool(const SegmentSeen&)> drop_segment_if;
  std::function<bool(int)> drop_ack_if;
  bool check_window = true;

 private:
  void error(uint64_t cycle, const std::string& what);
  void receive_data(PeerSession& state, int session, uint32_t seq,
                    const gsk::Bytes& payload, uint64_t cycle);

  int port_;
  const gsk::BlockConfig& config_;
  XgmiiSource& line_;
  Random& random_;
  uint64_t cycle_ = 0;
  std::deque<gsk::Bytes> held_;

  struct Delayed {
    uint64_t release = 0;
    int session = 0;
    uint32_t seq = 0;
    gsk::Bytes payload;
  };
  std::vector<Delayed> delayed_;
  std::multimap<uint64_t, gsk::Bytes> outbox_;
  void transmit_ack(const gsk::Bytes& frame);
};

}  // namespace tb
