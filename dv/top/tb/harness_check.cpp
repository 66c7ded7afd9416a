#include <cstdio>
#include <fstream>
#include <memory>
#include <regex>
#include <string>
#include <vector>

#include "check.h"
#include "../model/gsk_model.h"
#include "../model/gsk_records.h"
#include "peer.h"
#include "scoreboard.h"
#include "xgmii.h"

using namespace tb;
using gsk::Bytes;
using gsk::seq_le;
using gsk::seq_lt;

namespace {

Checker check;

Bytes random_bytes(Random& random, size_t size) {
  Bytes bytes(size);
  for (uint8_t& byte : bytes) byte = static_cast<uint8_t>(random());
  return bytes;
}

gsk::BlockConfig make_config() {
  gsk::BlockConfig config;
  config.ports[0].local_mac = gsk::mac_from_u64(0x02000000AA00ull);
  config.ports[0].next_hop_mac = gsk::mac_from_u64(0x06000000BB00ull);
  config.ports[0].local_ip = 0x0A000001;
  gsk::SessionConfig& session = config.sessions[3];
  session.installed = true;
  session.port = 0;
  session.local_port = 40003;
  session.remote_ip = 0x0A000064;
  session.remote_port = 9009;
  session.snd_una = 0xFFFFFF00u;
  session.snd_nxt = 0xFFFFFF00u;
  session.snd_wnd_raw = 0xFFFF;
  session.rcv_nxt = 5000;
  session.rcv_wnd_raw = 4096;
  return config;
}

// a source's frames come out of a sink unchanged, with the gaps the
// deficit idle count allows
void check_xgmii(Random& random) {
  XgmiiSource source("source");
  XgmiiSink sink("sink");
  std::vector<ReceivedFrame> received;
  sink.on_frame = [&](const ReceivedFrame& frame) { received.push_back(frame); };
  std::vector<ScheduledFrame> sent;
  uint64_t earliest = 1;
  for (int i = 0; i < 400; i++) {
    Bytes frame = random_bytes(random, 64 + random() % 300);
    LineFault fault;
    if (i % 37 == 5) fault.error_char_at = static_cast<int>(frame.size() / 2 & ~3u);
    if (i % 5 == 0) earliest = source.next_free() + random() % 9;
    sent.push_back(source.enqueue(frame, earliest, fault));
  }
  for (uint64_t cycle = 0; cycle < sent.back().end_cycle + 10; cycle++) {
    XgmiiWord word = source.word(cycle);
    sink.sample(cycle, word.data, word.control);
  }
  check.expect(received.size() == sent.size(), "loopback frame count");
  for (size_t i = 0; i < received.size() && i < sent.size(); i++) {
    bool faulted = sent[i].fault.error_char_at >= 0;
    check.expect(received[i].error_char == faulted, "error character seen");
    if (!faulted) check.expect(received[i].bytes == sent[i].bytes, "loopback bytes");
    check.expect(received[i].start_cycle == sent[i].start_cycle, "start cycle");
    check.expect(received[i].end_cycle == sent[i].end_cycle, "end cycle");
  }
  for (const std::string& error : sink.errors) {
    // the error character inside a data word is reported as not a whole word
    if (error.find("whole word") == std::string::npos) check.fail(error);
  }
  check.expect(sink.min_gap >= 9 && sink.max_gap >= 12, "gap range");

  // a short gap is caught
  XgmiiSink strict("strict");
  auto put = [&](uint64_t cycle, uint32_t data, uint8_t control) { strict.sample(cycle, data, control); };
  uint64_t cycle = 0;
  for (int frame = 0; frame < 2; frame++) {
    put(cycle++, 0x555555FBu, 0x1);
    put(cycle++, 0xD5555555u, 0x0);
    for (int i = 0; i < 16; i++) put(cycle++, 0x01020304u, 0x0);
    put(cycle++, 0x070707FDu, 0xF);
  }
  check.expect(!strict.errors.empty(), "a four-byte gap is reported");
}

// the peer takes order frames as a TCP receiver and acknowledges them
void check_peer(Random& random) {
  gsk::BlockConfig config = make_config();
  XgmiiSource line("peer line");
  ExchangePeer peer(0, config, line, random);
  peer.start_session(3);
  XgmiiSink acks("acks");
  std::vector<gsk::ParsedFrame> replies;
  acks.on_frame = [&](const ReceivedFrame& frame) { replies.push_back(gsk::parse_frame(frame.bytes)); };

  Bytes stream;
  uint32_t seq = config.sessions[3].snd_nxt;
  uint64_t cycle = 0;
  for (int i = 0; i < 20; i++) {
    gsk::OrderFields fields;
    fields.session = 3;
    fields.seq = seq;
    fields.ack = config.sessions[3].rcv_nxt;
    fields.window = 4096;
    fields.payload = random_bytes(random, 1 + random() % 256);
    ReceivedFrame frame;
    frame.bytes = gsk::build_order_frame(config, fields);
    frame.end_cycle = cycle;
    peer.on_frame(frame);
    stream.insert(stream.end(), fields.payload.begin(), fields.payload.end());
    seq += static_cast<uint32_t>(fields.payload.size());
    for (int step = 0; step < 100; step++, cycle++) {
      peer.step(cycle);
      XgmiiWord word = line.word(cycle);
      acks.sample(cycle, word.data, word.control);
    }
  }
  check.expect(peer.sessions[3].delivered == stream, "peer stream");
  check.expect(peer.errors.empty(), "peer found no fault");
  check.expect(!replies.empty() && replies.back().is_tcp &&
                   replies.back().packet.tcp.ack == seq && replies.back().l4_checksum_ok,
               "peer acknowledged the whole stream");

  // a damaged frame is refused
  gsk::OrderFields fields;
  fields.session = 3;
  fields.seq = seq;
  fields.ack = config.sessions[3].rcv_nxt;
  fields.payload = {1, 2, 3};
  ReceivedFrame frame;
  frame.bytes = gsk::build_order_frame(config, fields);
  frame.bytes[40] ^= 1;
  frame.bytes.resize(frame.bytes.size() - 4);
  uint32_t fcs = gsk::crc32(frame.bytes);
  for (int i = 0; i < 4; i++) frame.bytes.push_back(static_cast<uint8_t>(fcs >> (8 * i)));
  peer.on_frame(frame);
  check.expect(!peer.errors.empty(), "peer reports a bad checksum");
}

// impairments of the peer and its bound on the block's send window
void check_peer_impairments(Random& random) {
  gsk::BlockConfig config = make_config();
  const gsk::SessionConfig& session = config.sessions[3];
  XgmiiSource line("impaired line");
  auto peer = std::make_unique<ExchangePeer>(0, config, line, random);
  std::vector<gsk::ParsedFrame> replies;
  std::vector<uint64_t> reply_cycles;
  line.on_frame_done = [&](const ScheduledFrame& frame) {
    peer->line_done(frame);
    replies.push_back(gsk::parse_frame(frame.bytes));
    reply_cycles.push_back(frame.end_cycle);
  };
  uint64_t cycle = 0;
  auto run = [&](int cycles) {
    for (int i = 0; i < cycles; i++, cycle++) {
      peer->step(cycle);
      line.word(cycle);
    }
  };
  auto deliver = [&](uint32_t seq, const Bytes& payload, uint8_t flags = gsk::kTcpAck | gsk::kTcpPsh) {
    gsk::OrderFields fields;
    fields.session = 3;
    fields.seq = seq;
    fields.ack = session.rcv_nxt;
    fields.window = 4096;
    fields.flags = flags;
    fields.payload = payload;
    ReceivedFrame frame;
    frame.bytes = gsk::build_order_frame(config, fields);
    frame.start_cycle = cycle;
    frame.end_cycle = cycle + 20;
    peer->on_frame(frame);
  };
  auto restart = [&] {
    peer = std::make_unique<ExchangePeer>(0, config, line, random);
    peer->start_session(3);
    run(3000);
    replies.clear();
    reply_cycles.clear();
  };

  std::vector<Bytes> pieces;
  std::vector<uint32_t> starts;
  Bytes stream;
  uint32_t seq = session.snd_nxt;
  for (int i = 0; i < 8; i++) {
    pieces.push_back(random_bytes(random, 1 + random() % 200));
    starts.push_back(seq);
    stream.insert(stream.end(), pieces.back().begin(), pieces.back().end());
    seq += static_cast<uint32_t>(pieces.back().size());
  }
  uint32_t stream_end = seq;
  auto send_all = [&](int gap) {
    for (size_t i = 0; i < pieces.size(); i++) {
      deliver(starts[i], pieces[i]);
      run(gap);
    }
  };

  // first segment of a burst lost, then resent
  restart();
  peer->drop_segment_if = [](const SegmentSeen& seen) { return !seen.resent && seen.index == 0; };
  send_all(30);
  PeerSession& lost_first = peer->sessions[3];
  check.expect(lost_first.dropped_segments == 1 && lost_first.delivered.empty() &&
                   lost_first.out_of_order.size() == pieces.size() - 1,
               "first segment lost, the rest held out of order");
  size_t duplicates = 0;
  for (const auto& reply : replies) duplicates += reply.packet.tcp.ack == session.snd_nxt;
  check.expect(duplicates >= pieces.size() - 1, "every held segment answered with a duplicate ACK");
  deliver(starts[0], pieces[0]);
  run(200);
  check.expect(lost_first.delivered == stream && lost_first.resends.size() == 1,
               "resent first segment completes the stream");
  check.expect(!replies.empty() && replies.back().packet.tcp.ack == stream_end, "whole stream acknowledged");

  // last segment of a burst lost
  restart();
  peer->drop_segment_if = [&](const SegmentSeen& seen) { return seen.seq == starts.back() && !seen.resent; };
  send_all(30);
  check.expect(peer->sessions[3].delivered.size() == stream.size() - pieces.back().size(),
               "last segment lost");
  deliver(starts.back(), pieces.back());
  run(200);
  check.expect(peer->sessions[3].delivered == stream, "last segment resent");

  // duplicated and delayed segments reach the stream once, in order
  restart();
  peer->faults.duplicate_data = 1.0;
  send_all(30);
  run(200);
  check.expect(peer->sessions[3].delivered == stream && peer->sessions[3].duplicated_segments == pieces.size(),
               "duplicated segments delivered once");
  restart();
  peer->faults.duplicate_data = 0.0;
  peer->faults.delay_data = 0.5;
  send_all(5);
  check.expect(peer->busy() && peer->sessions[3].delayed_segments > 0, "delayed segments held");
  run(peer->faults.data_delay_max + 200);
  check.expect(!peer->busy() && peer->sessions[3].delivered == stream, "reordered segments reassembled");
  peer->faults.delay_data = 0.0;

  // every ACK lost for a while, then held back on the way
  restart();
  peer->sessions[3].drop_acks_until = cycle + 1000;
  send_all(30);
  check.expect(replies.empty() && peer->sessions[3].dropped_acks > 0, "no ACK while they are lost");
  run(1000);
  deliver(starts[0], pieces[0]);
  run(200);
  check.expect(!replies.empty() && replies.back().packet.tcp.ack == stream_end, "ACKs resume");
  restart();
  peer->faults.delay_ack = 1.0;
  peer->faults.ack_hold_min = 500;
  peer->faults.ack_hold_max = 500;
  uint64_t sent_at = cycle;
  deliver(starts[0], pieces[0]);
  run(peer->faults.ack_delay_max + 10);
  check.expect(replies.empty() && peer->busy(), "delayed ACK held");
  run(600);
  check.expect(replies.size() == 1 && reply_cycles[0] >= sent_at + 500, "delayed ACK released");
  peer->faults.delay_ack = 0.0;

  // storm and an acknowledgment of data not yet sent
  restart();
  deliver(starts[0], pieces[0]);
  run(200);
  replies.clear();
  peer->ack_storm(3, 6);
  peer->send_ack_ahead(3, 1000);
  run(400);
  check.expect(replies.size() == 7, "storm of six ACKs and one ahead");
  bool storm_same = replies.size() == 7;
  for (size_t i = 0; storm_same && i < 6; i++) storm_same = replies[i].packet.tcp.ack == replies[0].packet.tcp.ack;
  check.expect(storm_same, "storm ACKs identical");
  check.expect(replies.size() == 7 && replies[6].packet.tcp.ack == starts[1] + 1000, "ACK ahead of snd_nxt");

  // held edge: the window closes, a probe is answered, an update can be lost
  restart();
  PeerSession& held = peer->sessions[3];
  held.hold_edge = true;
  held.right_edge = session.snd_nxt + static_cast<uint32_t>(pieces[0].size() + pieces[1].size());
  deliver(starts[0], pieces[0]);
  deliver(starts[1], pieces[1]);
  run(200);
  check.expect(!replies.empty() && replies.back().packet.tcp.window == 0, "window closed at the held edge");
  replies.clear();
  peer->open_window(3, 10, false);
  run(100);
  check.expect(replies.empty(), "lost window update not sent");
  deliver(starts[2] - 1, {}, gsk::kTcpAck);
  run(200);
  check.expect(held.probes.size() == 1 && held.probes[0].seq == starts[2] - 1, "probe seen");
  check.expect(replies.size() == 1 && replies[0].packet.tcp.window == 10, "probe answered with the open window");
  peer->open_window(3, 5);
  check.expect(!peer->errors.empty(), "moving the edge back is refused");

  // the window bound catches a segment past the edge and a gap
  restart();
  PeerSession& bound = peer->sessions[3];
  bound.edge_history = {{0, session.snd_nxt + 100}};
  deliver(session.snd_nxt, random_bytes(random, 100));
  check.expect(peer->errors.empty() && bound.window_checks == 1, "segment within the window passes");
  deliver(session.snd_nxt + 100, random_bytes(random, 1));
  check.expect(!peer->errors.empty(), "segment past snd_una + snd_wnd caught");
  restart();
  deliver(session.snd_nxt + 8, random_bytes(random, 10));
  check.expect(!peer->errors.empty(), "segment after a gap caught");
}

// a sender that keeps the rules, against every impairment at once: the peer
// must reassemble the stream and find no fault
void check_impaired_sender(Random& random) {
  gsk::BlockConfig config = make_config();
  config.sessions[3].snd_wnd_raw = 3000;
  const gsk::SessionConfig& session = config.sessions[3];
  XgmiiSource line("impaired acks");
  ExchangePeer peer(0, config, line, random);
  peer.start_session(3);
  peer.faults.drop_data = 0.05;
  peer.faults.duplicate_data = 0.05;
  peer.faults.delay_data = 0.05;
  peer.faults.drop_ack = 0.05;
  peer.faults.duplicate_ack = 0.05;
  peer.faults.reorder = 0.05;
  peer.faults.delay_ack = 0.05;

  uint32_t una = session.snd_una;
  uint32_t nxt = session.snd_nxt;
  uint32_t edge = una + session.snd_wnd_raw;
  int duplicates = 0;
  // the sender sees an acknowledgment one cycle after its last byte
  std::vector<gsk::ParsedFrame> arrived;
  line.on_frame_done = [&](const ScheduledFrame& frame) {
    peer.line_done(frame);
    arrived.push_back(gsk::parse_frame(frame.bytes));
  };
  auto take_acks = [&] {
    for (const gsk::ParsedFrame& parsed : arrived) {
      const gsk::TcpFields& tcp = parsed.packet.tcp;
      if (seq_lt(nxt, tcp.ack) || seq_lt(tcp.ack, una)) continue;
      duplicates = tcp.ack == una && parsed.packet.payload.empty() ? duplicates + 1 : 0;
      una = tcp.ack;
      uint32_t offered = tcp.ack + tcp.window;
      if (seq_lt(edge, offered)) edge = offered;
    }
    arrived.clear();
  };

  Bytes stream = random_bytes(random, 40000);
  uint32_t base = session.snd_nxt;
  uint64_t cycle = 0;
  uint64_t busy_until = 0;
  uint64_t timer = 0;
  auto send = [&](uint32_t seq, size_t length) {
    gsk::OrderFields fields;
    fields.session = 3;
    fields.seq = seq;
    fields.ack = session.rcv_nxt;
    fields.window = 4096;
    fields.payload.assign(stream.begin() + (seq - base), stream.begin() + (seq - base) + length);
    ReceivedFrame frame;
    frame.bytes = gsk::build_order_frame(config, fields);
    frame.start_cycle = cycle;
    frame.end_cycle = cycle + (frame.bytes.size() + 12) / 4;
    busy_until = frame.end_cycle + 3;
    peer.on_frame(frame);
  };
  const uint32_t end = base + static_cast<uint32_t>(stream.size());
  for (; cycle < 3000000 && una != end; cycle++) {
    take_acks();
    peer.step(cycle);
    line.word(cycle);
    if (cycle < busy_until) continue;
    if (una != nxt && (cycle >= timer || duplicates == 3)) {
      // resend the first unacknowledged segment, as the timer or a third duplicate asks
      send(una, std::min<size_t>(500, nxt - una));
      duplicates = duplicates == 3 ? 4 : duplicates;
      timer = cycle + 4000;
      continue;
    }
    size_t length = std::min<size_t>(500, end - nxt);
    if (length > 0 && seq_le(nxt + static_cast<uint32_t>(length), edge)) {
      if (una == nxt) timer = cycle + 4000;
      send(nxt, length);
      nxt += static_cast<uint32_t>(length);
    }
  }
  const PeerSession& state = peer.sessions[3];
  check.expect(una == end && state.delivered == stream, "impaired stream delivered whole and in order");
  check.expect(peer.errors.empty(), "no fault found in a sender that keeps the rules");
  for (const std::string& text : peer.errors) std::printf("  %s\n", text.c_str());
  check.expect(state.window_checks > 80 && state.dropped_segments > 0 && state.delayed_segments > 0 &&
                   state.duplicated_segments > 0 && state.dropped_acks > 0 && state.delayed_acks > 0,
               "every impairment applied");
}

// the scoreboard passes ideal traffic and fails damaged traffic
void check_scoreboard(Random& random) {
  gsk::BlockConfig config = make_config();
  std::vector<gsk::Commit> commits;
  for (int i = 0; i < 10; i++) {
    gsk::Commit commit;
    commit.id = 100 + i;
    commit.session = 3;
    commit.payload = random_bytes(random, 1 + random() % 200);
    commits.push_back(commit);
  }

  auto traffic = [&](int damage, bool acknowledge, std::vector<ReceivedFrame>& block,
                     std::vector<ScheduledFrame>& peer, bool repeat = false) {
    uint32_t seq = config.sessions[3].snd_nxt;
    uint32_t rcv = config.sessions[3].rcv_nxt;
    uint64_t cycle = 100;
    for (size_t i = 0; i < commits.size(); i++) {
      gsk::OrderFields fields;
      fields.session = 3;
      fields.seq = seq;
      fields.ack = rcv;
      fields.window = config.sessions[3].rcv_wnd_raw;
      fields.payload = commits[i].payload;
      ReceivedFrame frame;
      frame.bytes = gsk::build_order_frame(config, fields);
      if (damage == static_cast<int>(i)) frame.bytes[20] ^= 0x80;
      frame.start_cycle = cycle;
      frame.end_cycle = cycle + 30;
      block.push_back(frame);
      seq += static_cast<uint32_t>(fields.payload.size());
      cycle += 100;
      if (i == 4) {
        // peer data, owed an acknowledgment
        gsk::Packet packet;
        packet.eth.destination = config.ports[0].local_mac;
        packet.eth.source = config.ports[0].next_hop_mac;
        packet.ip.protocol = gsk::kProtocolTcp;
        packet.ip.source = config.sessions[3].remote_ip;
        packet.ip.destination = config.ports[0].local_ip;
        packet.tcp.source_port = config.sessions[3].remote_port;
        packet.tcp.destination_port = config.sessions[3].local_port;
        packet.tcp.seq = rcv;
        packet.tcp.ack = seq;
        packet.tcp.flags = gsk::kTcpAck | gsk::kTcpPsh;
        packet.tcp.window = 1000;
        packet.payload = {9, 8, 7};
        ScheduledFrame in;
        in.bytes = gsk::build_frame(packet);
        in.start_cycle = cycle;
        in.end_cycle = cycle + 20;
        peer.push_back(in);
        if (acknowledge) rcv += 3;
        cycle += 40;
        if (acknowledge) {
          gsk::OrderFields pure;
          pure.session = 3;
          pure.seq = seq;
          pure.ack = rcv;
          pure.window = config.sessions[3].rcv_wnd_raw;
          pure.flags = gsk::kTcpAck;
          ReceivedFrame ack;
          ack.bytes = gsk::build_order_frame(config, pure);
          ack.start_cycle = cycle;
          ack.end_cycle = cycle + 16;
          block.push_back(ack);
          cycle += 40;
          if (repeat) {
            ack.start_cycle = cycle;
            ack.end_cycle = cycle + 16;
            block.push_back(ack);
            cycle += 40;
          }
        }
      }
    }
  };

  // variants: ideal, a damaged byte, a missing ACK, data beyond a closed
  // window, a repeated pure ACK
  const char* failing[] = {"", "a damaged byte", "a missing ACK", "data beyond the window",
                           "a repeated pure ACK"};
  for (int variant = 0; variant < 5; variant++) {
    Checker local;
    local.quiet = true;
    gsk::BlockConfig installed = config;
    if (variant == 3) installed.sessions[3].snd_wnd_raw = 100;
    Scoreboard scoreboard(installed, local);
    scoreboard.check_due_acks = true;
    scoreboard.expect_commits(commits);
    std::vector<ReceivedFrame> block;
    std::vector<ScheduledFrame> peer;
    traffic(variant == 1 ? 6 : -1, variant != 2, block, peer, variant == 4);
    scoreboard.check_port(0, block, peer);
    scoreboard.finish();
    if (variant == 0) {
      check.expect(local.failures.empty() && scoreboard.orders_compared == commits.size() &&
                       scoreboard.window_checks == commits.size() &&
                       scoreboard.tracks[3].host_payload == Bytes({9, 8, 7}),
                   "scoreboard passes ideal traffic");
      for (const std::string& text : local.failures) std::printf("  %s\n", text.c_str());
    } else {
      const char* reason[] = {"", "differs", "not seen", "beyond snd_una", "repeats acknowledgment"};
      bool named = false;
      for (const std::string& text : local.failures) named |= text.find(reason[variant]) != std::string::npos;
      check.expect(named, std::string("scoreboard fails ") + failing[variant]);
    }
  }
}

// a takeover for another session may leave ahead of a trigger that joined
// before it only inside its window, and the reverse likewise
void check_takeover_order(Random& random) {
  gsk::BlockConfig config = make_config();
  struct Case {
    uint64_t trigger_byte11;
    bool takeover_first;
    bool passes;
  };
  // the takeover's failed copy ends at cycle 1000, so its window is 1007 to 1012
  const Case cases[] = {{1006, false, true}, {1006, true, false}, {1007, true, true},
                        {1007, false, true}, {1012, false, true}, {1013, true, true},
                        {1013, false, false}};
  for (const Case& item : cases) {
    gsk::Commit moved;
    moved.id = 1;
    moved.session = 3;
    moved.payload = random_bytes(random, 7);
    moved.queue = {1007, 1012, true, 1000};
    gsk::Commit later;
    later.id = 2;
    later.session = 3;
    later.payload = random_bytes(random, 32);
    later.queue = {item.trigger_byte11, item.trigger_byte11};
    std::vector<gsk::Commit> joined = {moved, later};
    if (item.trigger_byte11 < moved.queue.earliest) std::swap(joined[0], joined[1]);

    Checker local;
    local.quiet = true;
    Scoreboard scoreboard(config, local);
    scoreboard.expect_commits(joined);
    std::vector<ReceivedFrame> block;
    uint32_t seq = config.sessions[3].snd_nxt;
    uint64_t cycle = 2000;
    std::vector<const gsk::Commit*> sent = {&later, &moved};
    if (item.takeover_first) std::swap(sent[0], sent[1]);
    for (const gsk::Commit* commit : sent) {
      gsk::OrderFields fields;
      fields.session = 3;
      fields.seq = seq;
      fields.ack = config.sessions[3].rcv_nxt;
      fields.window = config.sessions[3].rcv_wnd_raw;
      fields.payload = commit->payload;
      ReceivedFrame frame;
      frame.bytes = gsk::build_order_frame(config, fields);
      frame.start_cycle = cycle;
      frame.end_cycle = cycle + 30;
      block.push_back(frame);
      seq += static_cast<uint32_t>(fields.payload.size());
      cycle += 100;
    }
    scoreboard.check_port(0, block, {});
    scoreboard.finish();
    std::string what = "takeover window: trigger byte 11 at " + std::to_string(item.trigger_byte11) +
                       (item.takeover_first ? ", takeover sent first" : ", trigger sent first");
    if (item.passes) {
      check.expect(local.failures.empty() && scoreboard.orders_compared == 2, what + " passes");
      for (const std::string& text : local.failures) std::printf("  %s\n", text.c_str());
    } else {
      bool named = local.failures.size() == 1 &&
                   local.failures[0].find("left ahead of") != std::string::npos;
      check.expect(named, what + " fails once, as a reordering");
    }
  }
}

// Python's random.Random(seed).getrandbits(64): MT19937 seeded by init_by_array
class PythonRandom {
 public:
  explicit PythonRandom(uint32_t seed) {
    state_[0] = 19650218u;
    for (int i = 1; i < 624; i++) {
      state_[i] = 1812433253u * (state_[i - 1] ^ (state_[i - 1] >> 30)) + i;
    }
    int i = 1;
    for (int k = 624; k > 0; k--) {
      state_[i] = (state_[i] ^ ((state_[i - 1] ^ (state_[i - 1] >> 30)) * 1664525u)) + seed;
      if (++i >= 624) {
        state_[0] = state_[623];
        i = 1;
      }
    }
    for (int k = 623; k > 0; k--) {
      state_[i] = (state_[i] ^ ((state_[i - 1] ^ (state_[i - 1] >> 30)) * 1566083941u)) - i;
      if (++i >= 624) {
        state_[0] = state_[623];
        i = 1;
      }
    }
    state_[0] = 0x80000000u;
    index_ = 624;
  }
  uint32_t next32() {
    if (index_ >= 624) twist();
    uint32_t y = state_[index_++];
    y ^= y >> 11;
    y ^= (y << 7) & 0x9D2C5680u;
    y ^= (y << 15) & 0xEFC60000u;
    return y ^ (y >> 18);
  }
  // the first word drawn is the low half
  uint64_t bits64() {
    uint64_t low = next32();
    return low | static_cast<uint64_t>(next32()) << 32;
  }

 private:
  void twist() {
    for (int i = 0; i < 624; i++) {
      uint32_t y = (state_[i] & 0x80000000u) | (state_[(i + 1) % 624] & 0x7FFFFFFFu);
      state_[i] = state_[(i + 397) % 624] ^ (y >> 1) ^ ((y & 1) ? 0x9908B0DFu : 0);
    }
    index_ = 0;
  }
  uint32_t state_[624];
  int index_ = 0;
};

// hex rows of one list-table in the specification, row by row
std::vector<std::vector<uint64_t>> spec_rows(const std::string& caption) {
  std::ifstream file("doc/interface.rst");
  std::vector<std::vector<uint64_t>> rows;
  std::string line;
  bool inside = false;
  const std::regex row_start(R"(^   \* - (\d+)\s*$)");
  const std::regex cell(R"(^     - ``([0-9a-f]{16})``\s*$)");
  std::smatch match;
  while (std::getline(file, line)) {
    if (line.find(".. list-table:: " + caption) != std::string::npos) {
      inside = true;
      continue;
    }
    if (!inside) continue;
    if (line.rfind(".. ", 0) == 0 || (!line.empty() && line[0] != ' ')) break;
    if (std::regex_match(line, match, row_start)) {
      rows.emplace_back();
    } else if (!rows.empty() && std::regex_match(line, match, cell)) {
      rows.back().push_back(std::stoull(match[1].str(), nullptr, 16));
    }
  }
  return rows;
}

// hash rows against the specification's tables and its generator, then the
// parity rule and the null-space solver
void check_hashes() {
  std::vector<std::vector<uint64_t>> bloom = spec_rows("Bloom hash rows");
  std::vector<std::vector<uint64_t>> exact = spec_rows("Exact-table hash rows");
  check.expect(bloom.size() == gsk::kBloomHashBits && exact.size() == gsk::kExactHashBits,
               "hash tables found in doc/interface.rst (" + std::to_string(bloom.size()) + " and " +
                   std::to_string(exact.size()) + " rows)");
  for (size_t j = 0; j < bloom.size(); j++) {
    check.expect(bloom[j].size() == gsk::kBloomHashes, "Bloom table row " + std::to_string(j));
    for (size_t k = 0; k < bloom[j].size() && k < gsk::kBloomHashes; k++) {
      check.expect(bloom[j][k] == gsk::kBloomRows[k][j],
                   "Bloom hash " + std::to_string(k) + " row " + std::to_string(j));
    }
  }
  for (size_t j = 0; j < exact.size(); j++) {
    check.expect(exact[j].size() == gsk::kExactBanks, "exact table row " + std::to_string(j));
    for (size_t b = 0; b < exact[j].size() && b < gsk::kExactBanks; b++) {
      check.expect(exact[j][b] == gsk::kExactRows[b][j],
                   "exact hash " + std::to_string(b) + " row " + std::to_string(j));
    }
  }

  PythonRandom generator(gsk::kHashSeed);
  for (int k = 0; k < gsk::kBloomHashes; k++) {
    for (int j = 0; j < gsk::kBloomHashBits; j++) {
      check.expect(generator.bits64() == gsk::kBloomRows[k][j],
                   "generated Bloom hash " + std::to_string(k) + " row " + std::to_string(j));
    }
  }
  for (int b = 0; b < gsk::kExactBanks; b++) {
    for (int j = 0; j < gsk::kExactHashBits; j++) {
      check.expect(generator.bits64() == gsk::kExactRows[b][j],
                   "generated exact hash " + std::to_string(b) + " row " + std::to_string(j));
    }
  }

  // bit j of the hash of a one-bit ID is bit i of row j
  for (int i = 0; i < 64; i += 7) {
    uint64_t id = 1ull << i;
    uint32_t wanted = 0;
    for (int j = 0; j < gsk::kExactHashBits; j++) {
      wanted |= static_cast<uint32_t>((gsk::kExactRows[1][j] >> i) & 1) << j;
    }
    check.expect(gsk::exact_hash(1, id) == wanted, "exact hash of bit " + std::to_string(i));
  }
  check.expect(gsk::bloom_hash(2, 0) == 0, "hash of zero");

  // IDs from the null space share both bucket indices and one Bloom index
  std::vector<uint64_t> rows;
  for (int b = 0; b < gsk::kExactBanks; b++) {
    for (int j = 0; j < gsk::kExactHashBits; j++) rows.push_back(gsk::kExactRows[b][j]);
  }
  for (int j = 0; j < gsk::kBloomHashBits; j++) rows.push_back(gsk::kBloomRows[3][j]);
  std::vector<uint64_t> basis = gsk::gf2_null_space(rows);
  check.expect(basis.size() >= 64 - rows.size(), "null space of " + std::to_string(basis.size()));
  const uint64_t base = 0x0123456789ABCDEFull;
  for (uint64_t vector : basis) {
    uint64_t id = base ^ vector;
    check.expect(vector != 0 && gsk::exact_hash(0, id) == gsk::exact_hash(0, base) &&
                     gsk::exact_hash(1, id) == gsk::exact_hash(1, base) &&
                     gsk::bloom_hash(3, id) == gsk::bloom_hash(3, base),
                 "null-space vector shares the indices");
  }
}

void check_records() {
  Bytes body;
  gsk::put_word_le(body, 0x01234567);
  gsk::put_word_le(body, 0x89ABCDEF);
  gsk::put_word_le(body, 0x0000010A);
  for (int i = 0; i < 5; i++) gsk::put_word_le(body, 7 + i);
  gsk::HostRecord record = gsk::decode_record(gsk::encode_record(gsk::RecordType::kTriggerFull, 9, body));
  gsk::TriggerReport report;
  check.expect(record.error.empty() && gsk::parse_trigger_report(record, report), "report decodes");
  check.expect(report.id == 0x0123456789ABCDEFull && report.session == 9 &&
                   report.outcome == gsk::Outcome::kPossibleDuplicate && report.feed == 1 &&
                   report.seq == 7 && report.arrival_ns == ((8ull << 32) | 9),
               "report fields");
  Bytes stream = gsk::encode_record(gsk::RecordType::kPayload, 3, {1, 2});
  check.expect(stream[0] == 2 && stream[2] == 3 && stream[3] == 0x30, "header word in lane order");
  stream.pop_back();
  check.expect(!gsk::decode_record(stream).error.empty(), "length mismatch caught");
  check.expect(gsk::counter_ns(1) == 3 && gsk::counter_ns(5) == 15 && gsk::counter_ns(10) == 31,
               "nanosecond counter");
}

}  // namespace

int main() {
  Random random(12345);
  check_xgmii(random);
  check_peer(random);
  check_peer_impairments(random);
  check_impaired_sender(random);
  check_scoreboard(random);
  check_takeover_order(random);
  check_records();
  check_hashes();
  std::printf("harness self-check: %llu checks, %zu failed\n",
              static_cast<unsigned long long>(check.checks), check.failures.size());
  std::printf("%s\n", check.failures.empty() && check.checks > 0 ? "PASS" : "FAIL");
  return check.failures.empty() ? 0 : 1;
}
