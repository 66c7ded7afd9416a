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
  void send_frame(const gsk::Bytes& frame, uint64_t earliest = 0);
  void send_ack(int session);
  void set_window(int session, uint16_t window_raw);

  gsk::Packet packet_for(int session) const;

  PeerFaults faults;
  std::map<int, PeerSession> sessions;
  std::vector<std::string> errors;
  uint64_t aborted_frames = 0;
  uint64_t unknown_frames = 0;
  std::function<void(const ReceivedFrame&, const gsk::ParsedFrame&)> on_unknown;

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
};

}  // namespace tb
