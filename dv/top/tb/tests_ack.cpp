#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "../model/gsk_records.h"
#include "regs.h"
#include "tests.h"
#include "toptest.h"

namespace tb {

using gsk::Bytes;
using gsk::seq_le;
using gsk::seq_lt;

namespace {

std::string text(uint64_t value) { return std::to_string(value); }

// a whole or aborted frame of the block on one order port
struct WireFrame {
  int session = -1;
  uint64_t start = 0;
  uint64_t end = 0;
  uint32_t seq = 0;
  uint32_t ack = 0;
  size_t payload = 0;
  bool aborted = false;
};

std::vector<WireFrame> wire_frames(Env& env, int port) {
  std::vector<WireFrame> list;
  for (const ReceivedFrame& frame : env.block_frames[port]) {
    WireFrame wire;
    wire.start = frame.start_cycle;
    wire.end = frame.end_cycle;
    wire.aborted = frame.error_char;
    gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
    if (!frame.error_char && parsed.is_tcp) {
      wire.session = parsed.packet.tcp.source_port - 40000;
      wire.seq = parsed.packet.tcp.seq;
      wire.ack = parsed.packet.tcp.ack;
      wire.payload = parsed.packet.payload.size();
    }
    list.push_back(wire);
  }
  return list;
}

// receive-side acknowledgment of the model in effect at a cycle
uint32_t rcv_at(const SessionTrack& track, uint64_t cycle) {
  uint32_t value = track.rcv_history.front().second;
  for (const auto& [when, rcv] : track.rcv_history) {
    if (when <= cycle) value = rcv;
  }
  return value;
}

// cycle of the peer frame end that first took the model to a value
uint64_t rcv_reached(const SessionTrack& track, uint32_t value) {
  for (const auto& [when, rcv] : track.rcv_history) {
    if (rcv == value) return when;
  }
  return 0;
}

uint64_t rcv_change_after(const SessionTrack& track, uint64_t cycle) {
  for (const auto& [when, rcv] : track.rcv_history) {
    if (when > cycle) return when;
  }
  return UINT64_MAX;
}

// a trigger that ends 32 bytes after its fields, so its order starts before
// the verdict
gsk::Trigger late_trigger(TopTest& test, int session) {
  gsk::Trigger trigger = test.random_trigger(session, 0);
  trigger.patch_count = 0;
  trigger.trail.assign(gsk::kMaxTrailBytes, 0);
  for (uint8_t& byte : trigger.trail) byte = static_cast<uint8_t>(test.env.random());
  return trigger;
}

Bytes random_bytes(Env& env, size_t size) {
  Bytes data(size);
  for (uint8_t& byte : data) byte = static_cast<uint8_t>(env.random());
  return data;
}

// a well-formed 1,500-byte frame of a local EtherType, so the packet checks
// can read it
Bytes long_raw_frame(const gsk::PortConfig& port) {
  Bytes raw;
  for (int i = 5; i >= 0; i--) raw.push_back(static_cast<uint8_t>(gsk::mac_to_u64(port.next_hop_mac) >> (8 * i)));
  for (int i = 5; i >= 0; i--) raw.push_back(static_cast<uint8_t>(gsk::mac_to_u64(port.local_mac) >> (8 * i)));
  raw.push_back(0x88);
  raw.push_back(0xB5);
  while (raw.size() < 1500) raw.push_back(static_cast<uint8_t>(raw.size()));
  return raw;
}

Bytes with_fcs(const Bytes& frame) {
  Bytes wire = frame;
  uint32_t crc = gsk::crc32(wire);
  for (int i = 0; i < 4; i++) wire.push_back(static_cast<uint8_t>(crc >> (8 * i)));
  return wire;
}

}  // namespace

void expect_acks_after_aborts(TopTest& test, size_t& due, size_t& not_due) {
  constexpr uint64_t kSettle = 64;
  // o_rcv_nxt of TCP receive follows the terminate character by 10 cycles
  constexpr uint64_t kRcvNxtCycles = 10;
  Env& env = test.env;
  Checker& check = env.check;
  Scoreboard& board = *test.scoreboard;
  due = 0;
  not_due = 0;

  // the abort reports name the session of every aborted frame
  for (const StreamRecord& stream : env.host_rx->records) {
    gsk::HostRecord record = gsk::decode_record(stream.bytes);
    if (!record.error.empty() || record.type != static_cast<int>(gsk::RecordType::kAbort)) continue;
    int session = record.source;
    int port = (record.word(2) >> 9) & 1;
    uint64_t order_ns = (static_cast<uint64_t>(record.word(4)) << 32) | record.word(5);
    std::vector<WireFrame> frames = wire_frames(env, port);
    auto aborted = std::find_if(frames.begin(), frames.end(), [&](const WireFrame& frame) {
      return frame.aborted && gsk::counter_ns(frame.start - test.cycle0()) == order_ns;
    });
    std::string where = "session " + text(session) + " abort report at " + text(order_ns) + " ns";
    if (aborted == frames.end() || !board.tracks.count(session)) {
      check.fail(where + ": no aborted frame starts then");
      continue;
    }

    // acknowledgment of the session's last whole frame before the abort
    const SessionTrack& track = board.tracks.at(session);
    uint32_t whole = env.config.sessions[session].rcv_nxt;
    for (auto frame = frames.begin(); frame != aborted; ++frame) {
      if (frame->session == session) whole = frame->ack;
    }
    uint64_t after = aborted->end;
    uint32_t rcv = rcv_at(track, after + kSettle);
    std::vector<WireFrame> later;
    for (auto frame = aborted + 1; frame != frames.end(); ++frame) {
      if (frame->session == session) later.push_back(*frame);
    }

    if (rcv != whole) {
      // due: the next frame of the session carries it, unless that frame
      // started by the cycle in which the block's rcv_nxt reached it
      due++;
      uint64_t seen = rcv_reached(track, rcv) + kRcvNxtCycles;
      auto carrier = std::find_if(later.begin(), later.end(),
                                  [&](const WireFrame& frame) { return seq_le(rcv, frame.ack); });
      for (auto frame = later.begin(); frame != carrier; ++frame) {
        check.expect(frame->start <= seen,
                     where + ": acknowledgment " + text(rcv) + " due after the abort from cycle " +
                         text(seen) + ", frame at cycle " + text(frame->start) + " carries " +
                         text(frame->ack));
      }
      check.expect(carrier != later.end() && carrier->start <= after + board.ack_bound,
                   where + ": acknowledgment " + text(rcv) + " due after the abort, " +
                       (carrier == later.end() ? std::string("no later frame carries it")
                                               : "first carried at cycle " + text(carrier->start)));
    } else {
      // not due: no pure ACK until new peer data
      not_due++;
      uint64_t until = rcv_change_after(track, after);
      for (const WireFrame& frame : later) {
        if (frame.start >= until) break;
        check.expect(frame.payload != 0 || frame.ack != whole,
                     where + ": pure ACK at cycle " + text(frame.start) + " repeats " + text(whole) +
                         " with no acknowledgment due");
      }
    }
  }
}

namespace {

// first cycle of a session event record, zero if none
uint64_t event_cycle(Env& env, int session, gsk::SessionEvent event) {
  for (const StreamRecord& record : env.host_rx->records) {
    gsk::HostRecord decoded = gsk::decode_record(record.bytes);
    if (decoded.error.empty() &&
        decoded.type == static_cast<int>(gsk::RecordType::kSessionEvent) &&
        decoded.source == session && decoded.length == 12 &&
        (decoded.word(0) & 7) == static_cast<uint32_t>(event)) {
      return record.first_cycle;
    }
  }
  return 0;
}

// Triggers of a session whose removal waits for acknowledgments get
// OUT_REMOVED, a takeover copy among them, and triggers after the release get
// OUT_NO_SESSION. The host stream is always ready, so the first beat of the
// SEV_REMOVED record is the first cycle it was valid.
bool tc_remove_outcomes(Env& env) {
  TopTest test(env);
  test.default_config(4);
  if (!test.bring_up()) return false;
  env.host_rx->ready_probability = 1.0;
  // one feed A copy carries a bad FCS on purpose
  test.check_feed_pcaps = false;
  Checker& check = env.check;
  int victim = test.sessions[0];
  int other = test.sessions[2];
  int port = env.config.sessions[victim].port;
  PeerSession& peer = env.peers[port]->sessions[victim];

  // orders left unacknowledged keep the removal waiting
  peer.withhold_acks = true;
  for (int i = 0; i < 3; i++) {
    test.send_pair(test.random_trigger(victim, 1), 1, {}, {}, true, true, test.feeds_free() + 40);
  }
  env.run(test.feeds_free() - env.cycle + 400);
  uint32_t una = env.read(reg::session_word(victim, 1));
  uint32_t nxt = env.read(reg::session_word(victim, 2));
  check.expect(una != nxt, "orders of session " + text(victim) + " acknowledged while withheld");

  check.expect(test.driver.session_command(victim, 1) == reg::kOkay, "remove refused");
  uint64_t response = env.cycle;
  test.expected_events[victim].push_back({static_cast<int>(gsk::SessionEvent::kRemoved), 0});

  // copies during the removal, one pair with a bad first copy
  std::vector<uint64_t> during;
  for (int i = 0; i < 4; i++) {
    gsk::Trigger trigger = test.random_trigger(victim, 1);
    if (i == 2) {
      gsk::Bytes bad = test.trigger_frame(0, trigger);
      bad.back() ^= 0x40;
      uint64_t start = test.feeds_free() + 60;
      test.send_one(0, bad, start);
      test.send_one(1, test.trigger_frame(1, trigger), start);
    } else {
      test.send_pair(trigger, 3, {}, {}, true, true, test.feeds_free() + 60);
    }
    during.push_back(trigger.id);
    test.send_pair(test.random_trigger(other, 1), 0, {}, {}, true, true, test.feeds_free() + 20);
  }
  env.run(test.feeds_free() - env.cycle + 1000);
  check.expect((env.read(reg::kStatus) & reg::kStatusCommandBusy) != 0,
               "removal completed with data outstanding");
  check.expect(event_cycle(env, victim, gsk::SessionEvent::kRemoved) == 0,
               "SEV_REMOVED before the acknowledgment");

  // the acknowledgment lets the removal complete
  peer.withhold_acks = false;
  env.peers[port]->send_ack(victim);
  env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusCommandBusy) == 0; }, 20000,
                "remove completing");
  env.run_until([&] { return event_cycle(env, victim, gsk::SessionEvent::kRemoved) != 0; }, 20000,
                "SEV_REMOVED record");
  uint64_t released = event_cycle(env, victim, gsk::SessionEvent::kRemoved);
  test.removals[victim] = {response, released};
  test.removed_at[victim] = released;

  // copies after the release
  std::vector<uint64_t> after;
  for (int i = 0; i < 3; i++) {
    gsk::Trigger trigger = test.random_trigger(victim, 1);
    test.send_pair(trigger, 0, {}, {}, true, true, test.feeds_free() + 60);
    after.push_back(trigger.id);
  }
  test.send_pair(test.random_trigger(other, 1), 0, {}, {}, true, true, test.feeds_free() + 20);

  test.min_orders = 3 + 5;
  bool ok = test.finish();

  // the model's outcomes are the ones the specification gives
  size_t removed = 0;
  size_t no_session = 0;
  for (const gsk::Commit& commit : test.dedup->commits()) {
    for (uint64_t id : during) removed += commit.id == id && commit.outcome == gsk::Outcome::kRemoved;
    for (uint64_t id : after) no_session += commit.id == id && commit.outcome == gsk::Outcome::kNoSession;
  }
  check.expect(removed == during.size(), "model gave OUT_REMOVED to " + text(removed) + " of " +
                                             text(during.size()) + " triggers during the removal");
  check.expect(no_session == after.size(), "model gave OUT_NO_SESSION to " + text(no_session) +
                                               " of " + text(after.size()) +
                                               " triggers after the release");
  std::printf("removal of session %d from cycle %llu to %llu\n", victim,
              static_cast<unsigned long long>(response), static_cast<unsigned long long>(released));
  return ok && check.failures.empty();
}


// Speculative orders whose only copy fails, with peer data long before the
// order, just before it, or not at all. A pure ACK follows an abort only when
// rcv_nxt is ahead of the acknowledgment of the session's last whole frame.
// A takeover order carries the acknowledgment itself, unless its header was
// built before rcv_nxt moved, and then the pure ACK follows it.
bool tc_ack_after_abort(Env& env) {
  TopTest test(env);
  test.default_config(4);
  env.config.speculation = true;
  test.allow_aborts = true;
  test.check_abort_frames = true;
  test.check_feed_pcaps = false;
  test.check_due_acks = true;
  if (!test.bring_up()) return false;

  for (int round = 0; round < 48; round++) {
    int session = test.sessions[round % test.sessions.size()];
    ExchangePeer& peer = *env.peers[env.config.sessions[session].port];
    gsk::Trigger trigger = late_trigger(test, session);
    Bytes frame_a = test.trigger_frame(0, trigger);
    frame_a[frame_a.size() - 3] ^= 0x04;
    uint64_t start = test.feeds_free() + 700;
    int index = test.send_one(0, frame_a, start);
    if (round % 5 == 4) test.send_one(1, test.trigger_frame(1, trigger), start);

    uint64_t fields = env.sent_copies[index].frame.byte_cycle(gsk::parse_frame(frame_a).l4_offset + 19);
    // data long before the order is acknowledged ahead of it, data that ends
    // around the order's start makes an ACK due after the abort
    int kind = static_cast<int>(env.random() % 3);
    uint64_t lead = kind == 1 ? 500 : env.random() % 60;
    if (kind != 0) {
      env.run(fields > env.cycle + lead ? fields - lead - env.cycle : 0);
      peer.send_data(session, random_bytes(env, 8 + env.random() % 40));
    }
    env.run(test.feeds_free() - env.cycle + 300);
  }
  test.min_orders = 48 / 5;
  bool ok = test.finish();

  size_t due = 0;
  size_t not_due = 0;
  expect_acks_after_aborts(test, due, not_due);
  std::printf("aborts with an acknowledgment due %zu, without %zu, pure ACKs %llu\n", due, not_due,
              static_cast<unsigned long long>(test.scoreboard->pure_acks));
  env.check.expect(due >= 4 && not_due >= 4, "aborts with and without an acknowledgment due: " +
                                                 text(due) + " and " + text(not_due));

  // an ACK lost after an abort shows as a resend of the peer
  for (int session : test.sessions) {
    ExchangePeer& peer = *env.peers[env.config.sessions[session].port];
    uint64_t resent = peer.sessions[session].peer_retransmits;
    env.check.expect(resent == 0, "session " + text(session) + ": the peer resent its data " +
                                      text(resent) + " times");
  }
  return ok && env.check.failures.empty();
}

// Peer data lands while a long order of another session holds the port, and
// an order of the data's session is issued behind it. The pure ACK offered
// for the data is withdrawn when the order leaves first with the same
// acknowledgment, so no pure ACK repeats the acknowledgment of the frame
// before it.
bool tc_ack_withdrawn(Env& env) {
  TopTest test(env);
  test.default_config(4);
  test.check_due_acks = true;
  if (!test.bring_up()) return false;

  for (int round = 0; round < 160; round++) {
    int index = round % static_cast<int>(test.sessions.size());
    int session = test.sessions[index];
    int other = test.sessions[(index + 2) % test.sessions.size()];
    int port = env.config.sessions[session].port;
    uint64_t start = test.feeds_free() + 10;
    test.send_one(0, test.trigger_frame(0, test.random_trigger(other, 3)), start);
    env.run(start + 30 + env.random() % 16 - env.cycle);
    env.peers[port]->send_data(session, random_bytes(env, 16 + env.random() % 40));
    test.send_pair(test.random_trigger(session, static_cast<int>(env.random() % 2)), 0, {}, {}, true,
                   true, env.cycle + env.random() % 24);
    env.run(250 + env.random() % 100);
  }
  test.min_orders = 2 * 160;
  bool ok = test.finish();

  // an order that carried a new acknowledgment met the ACK due before it
  size_t carried_by_order = 0;
  size_t pure = 0;
  for (int port = 0; port < gsk::kNumPorts; port++) {
    std::map<int, uint32_t> last;
    for (const WireFrame& frame : wire_frames(env, port)) {
      if (frame.session < 0) continue;
      auto found = last.find(frame.session);
      uint32_t before = found != last.end() ? found->second : env.config.sessions[frame.session].rcv_nxt;
      if (frame.ack != before) {
        carried_by_order += frame.payload != 0;
        pure += frame.payload == 0;
      }
      last[frame.session] = frame.ack;
    }
  }
  std::printf("new acknowledgments carried by orders %zu, by pure ACKs %zu, undue pure ACKs %llu\n",
              carried_by_order, pure, static_cast<unsigned long long>(test.scoreboard->undue_acks));
  env.check.expect(carried_by_order >= 20 && pure >= 20,
                   "too few races to judge: " + text(carried_by_order) + " acknowledgments first in orders, " +
                       text(pure) + " in pure ACKs");
  return ok && env.check.failures.empty();
}

// Sessions halt by RST during a resend sweep, by SYN just after peer data
// that makes an ACK due, by RST between persist probes and by the retry
// limit, and one is released by the acknowledgment that also brings peer
// data. Long orders of other sessions hold both ports. No pure ACK, probe or
// resend of a stopped session starts after the cycle that carries the header
// word of its event record, which the host takes at once.
bool tc_halt_no_frames(Env& env) {
  TopTest test(env);
  test.default_config(8);
  env.watchdog_cycles = 3000000;
  int rst_sweep = test.sessions[0];
  int syn_data = test.sessions[1];
  int retry = test.sessions[2];
  int probe = test.sessions[3];
  int release = test.sessions[4];
  int filler[gsk::kNumPorts] = {test.sessions[6], test.sessions[7]};
  for (int session : {rst_sweep, retry, probe}) {
    gsk::SessionConfig& config = env.config.sessions[session];
    config.rto_init = 1;
    config.rto_max = 2;
    config.retry_limit = session == retry ? 2 : 15;
  }
  env.config.sessions[probe].snd_wnd_raw = 0;
  if (!test.bring_up()) return false;
  env.host_rx->ready_probability = 1.0;
  // the peer drops data, and persist probes repeat one sequence and acknowledgment
  test.allowed_flags = {"tcp.analysis.retransmission", "tcp.analysis.zero_window_probe",
                        "tcp.analysis.duplicate_ack"};
  test.allowed_peer_flags = {"tcp.analysis.zero_window", "tcp.analysis.zero_window_probe_ack",
                             "tcp.analysis.ack_lost_segment", "tcp.analysis.reused_ports",
                             "tcp.analysis.out_of_order"};
  Checker& check = env.check;
  auto peer_of = [&](int session) -> ExchangePeer& { return *env.peers[env.config.sessions[session].port]; };
  auto filler_orders = [&](int count) {
    for (int i = 0; i < count; i++) {
      for (int session : filler) {
        test.send_pair(test.random_trigger(session, 3), 0, {}, {}, true, true, test.feeds_free() + 4);
      }
    }
  };
  auto control = [&](int session, uint8_t flags, uint64_t at) {
    PeerSession& state = peer_of(session).sessions[session];
    gsk::TcpFields tcp;
    tcp.seq = state.snd_nxt;
    tcp.ack = state.rcv_nxt;
    tcp.window = state.window_raw;
    tcp.flags = flags;
    peer_of(session).send_segment(session, tcp, {}, at);
  };
  auto forget = [&](int session) { peer_of(session).sessions.erase(session); };

  // every data segment of the sweep and retry sessions is lost
  for (int session : {rst_sweep, retry}) {
    peer_of(session).drop_segment_if = [rst_sweep, retry](const SegmentSeen& seen) {
      return seen.session == rst_sweep || seen.session == retry;
    };
  }
  for (int i = 0; i < 8; i++) {
    test.send_pair(test.random_trigger(rst_sweep, 3), 0, {}, {}, true, true, test.feeds_free() + 4);
  }
  for (int i = 0; i < 3; i++) {
    test.send_pair(test.random_trigger(retry, 2), 0, {}, {}, true, true, test.feeds_free() + 4);
  }
  gsk::Trigger waiting = test.random_trigger(probe, 1);
  test.send_pair(waiting, 0, {}, {}, true, true, test.feeds_free() + 4);
  test.outcome_override[waiting.id] = gsk::Outcome::kClosing;
  for (int i = 0; i < 2; i++) {
    test.send_pair(test.random_trigger(release, 1), 0, {}, {}, true, true, test.feeds_free() + 4);
  }
  peer_of(release).sessions[release].withhold_acks = true;
  filler_orders(6);
  env.run(test.feeds_free() - env.cycle + 500);

  // the release session waits for its acknowledgment
  check.expect(test.driver.session_command(release, 1) == reg::kOkay, "remove refused");
  test.expected_events[release].push_back({static_cast<int>(gsk::SessionEvent::kRemoved), 0});

  // RST inside the first resend sweep of eight segments
  uint64_t sweep_start = 0;
  int first_segment = 0;
  env.on_block_frame = [&](int port, const ReceivedFrame& frame) {
    gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
    if (sweep_start || frame.error_char || !parsed.is_tcp) return;
    const gsk::SessionConfig& config = env.config.sessions[rst_sweep];
    if (port != config.port || parsed.packet.tcp.source_port != config.local_port) return;
    if (!parsed.packet.payload.empty() && parsed.packet.tcp.seq == config.snd_nxt && ++first_segment == 2) {
      sweep_start = frame.start_cycle;
    }
  };
  env.run_until([&] { return sweep_start != 0; }, 20000, "first resend sweep");
  env.on_block_frame = nullptr;
  filler_orders(3);
  control(rst_sweep, gsk::kTcpRst | gsk::kTcpAck, env.cycle + 40 + env.random() % 200);
  test.expected_events[rst_sweep].push_back({static_cast<int>(gsk::SessionEvent::kRst), 0});

  // SYN right behind peer data, while a long order holds the port
  filler_orders(2);
  env.run(60);
  peer_of(syn_data).send_data(syn_data, random_bytes(env, 40));
  control(syn_data, gsk::kTcpSyn | gsk::kTcpAck, env.cycle + 1);
  test.expected_events[syn_data].push_back({static_cast<int>(gsk::SessionEvent::kSyn), 0});

  // RST between persist probes
  env.run_until([&] { return peer_of(probe).sessions[probe].probes.size() >= 2; }, 20000, "persist probes");
  control(probe, gsk::kTcpRst | gsk::kTcpAck, env.cycle + 300 + env.random() % 600);
  test.expected_events[probe].push_back({static_cast<int>(gsk::SessionEvent::kRst), 0});

  // the acknowledgment that releases the removed session brings data
  filler_orders(2);
  env.run(80);
  peer_of(release).sessions[release].withhold_acks = false;
  peer_of(release).send_data(release, random_bytes(env, 24));

  env.run_until([&] { return event_cycle(env, retry, gsk::SessionEvent::kRtoHalt) != 0; }, 40000,
                "retry limit");
  test.expected_events[retry].push_back({static_cast<int>(gsk::SessionEvent::kRtoHalt), 0});
  env.run(6000);
  uint64_t released = event_cycle(env, release, gsk::SessionEvent::kRemoved);
  test.removed_at[release] = released;

  // the peer would resend its unacknowledged data to the stopped sessions for good
  for (int session : {rst_sweep, syn_data, retry, probe, release}) forget(session);
  filler_orders(2);
  test.min_orders = 8 + 3 + 2 + 2 * (6 + 3 + 2 + 2);
  bool ok = test.finish();

  // no frame of a stopped session after its event record but granted orders
  struct Stop {
    int session;
    gsk::SessionEvent event;
  };
  const Stop stops[] = {{rst_sweep, gsk::SessionEvent::kRst},
                        {syn_data, gsk::SessionEvent::kSyn},
                        {retry, gsk::SessionEvent::kRtoHalt},
                        {probe, gsk::SessionEvent::kRst},
                        {release, gsk::SessionEvent::kRemoved}};
  size_t resends_before = 0;
  size_t probes_before = 0;
  for (const Stop& stop : stops) {
    uint64_t header = event_cycle(env, stop.session, stop.event);
    std::string where = "session " + text(stop.session);
    if (header == 0) {
      check.fail(where + ": no event " + text(static_cast<int>(stop.event)));
      continue;
    }
    int port = env.config.sessions[stop.session].port;
    uint32_t sent_end = env.config.sessions[stop.session].snd_nxt;
    for (const WireFrame& frame : wire_frames(env, port)) {
      if (frame.session != stop.session) continue;
      bool resend = frame.payload != 0 && seq_lt(frame.seq, sent_end);
      if (frame.payload != 0 && !resend) sent_end = frame.seq + static_cast<uint32_t>(frame.payload);
      if (frame.start <= header) {
        resends_before += resend;
        probes_before += frame.payload == 0 && stop.session == probe;
        continue;
      }
      check.expect(frame.payload != 0 && !resend,
                   where + ": " + (resend ? "resend" : "pure ACK or probe") + " at cycle " +
                       text(frame.start) + " after its event record at cycle " + text(header));
    }
    std::printf("%s stopped, event record at cycle %llu\n", where.c_str(),
                static_cast<unsigned long long>(header));
  }
  check.expect(resends_before > 0 && probes_before > 0,
               text(resends_before) + " resends and " + text(probes_before) + " probes before the stops");
  return ok && check.failures.empty();
}

// Each victim session on port 0 gets one order while a 1,500-byte host raw
// frame holds the port, so the order is granted behind it, and the peer
// resets the session before that frame ends. The host removes the session as
// soon as the SEV_RST record arrives. A granted order may still start after
// the record, but the removal must wait for it: its bytes belong in snd_nxt
// and in the REC_UNACKED records, all before SEV_REMOVED, and no frame of the
// session may start after SEV_REMOVED, when the host owns the connection again.
bool tc_halt_granted_order(Env& env) {
  TopTest test(env);
  test.default_config(14);
  env.watchdog_cycles = 3000000;
  std::vector<int> victims;
  for (int session : test.sessions) {
    if (env.config.sessions[session].port == 0) victims.push_back(session);
  }
  if (!test.bring_up()) return false;
  env.host_rx->ready_probability = 1.0;
  env.host_tx->valid_probability = 1.0;
  test.allowed_peer_flags = {"tcp.analysis.reused_ports"};
  Checker& check = env.check;
  ExchangePeer& peer = *env.peers[0];
  const gsk::PortConfig& port = env.config.ports[0];

  Bytes raw = long_raw_frame(port);
  Bytes raw_wire = with_fcs(raw);

  struct Case {
    int session;
    uint64_t trigger_cycle = 0;
    uint64_t reset_cycle = 0;
  };
  std::vector<Case> cases;

  for (size_t i = 0; i < victims.size(); i++) {
    int session = victims[i];
    Case item{session};
    peer.sessions[session].withhold_acks = true;

    // the trigger once the long raw frame is on the wire, except for the
    // last session, whose order has ended before the RST
    bool control = i + 1 == victims.size();
    if (!control) {
      env.host_tx->send(gsk::encode_record(gsk::RecordType::kRawPort, 0, raw));
      test.raw_from_host[0].push_back(raw_wire);
      env.run_until([&] { return env.port_tx[0]->in_frame(); }, 20000, "raw frame start");
    }
    gsk::Trigger trigger = test.random_trigger(session, 1);
    test.send_pair(trigger, 0, {}, {}, true, true, env.cycle);
    item.trigger_cycle = env.cycle;
    if (control) {
      uint64_t frames_before = env.block_frames[0].size();
      env.run_until([&] { return env.block_frames[0].size() > frames_before; }, 20000, "control order");
    }

    // RST in window, 60 to 260 cycles later, well inside the raw frame
    PeerSession& state = peer.sessions[session];
    gsk::TcpFields tcp;
    tcp.seq = state.snd_nxt;
    tcp.ack = state.rcv_nxt;
    tcp.window = state.window_raw;
    tcp.flags = gsk::kTcpRst | gsk::kTcpAck;
    item.reset_cycle = env.cycle + 60 + 40 * i;
    peer.send_segment(session, tcp, {}, item.reset_cycle);
    test.expected_events[session].push_back({static_cast<int>(gsk::SessionEvent::kRst), 0});

    // the host takes the session back at once
    env.run_until([&] { return event_cycle(env, session, gsk::SessionEvent::kRst) != 0; }, 20000,
                  "SEV_RST of session " + text(session));
    check.expect(test.driver.session_command(session, 1) == reg::kOkay,
                 "remove of session " + text(session) + " refused");
    test.expected_events[session].push_back({static_cast<int>(gsk::SessionEvent::kRemoved), 0});
    env.run_until([&] { return event_cycle(env, session, gsk::SessionEvent::kRemoved) != 0; }, 40000,
                  "SEV_REMOVED of session " + text(session));
    test.removed_at[session] = event_cycle(env, session, gsk::SessionEvent::kRemoved);
    env.run(1500);
    cases.push_back(item);
  }

  // the grant is not seen at the pins, so the order's presence decides its outcome
  size_t late_orders = 0;
  std::vector<WireFrame> frames = wire_frames(env, 0);
  std::vector<gsk::HostRecord> decoded;
  for (const StreamRecord& record : env.host_rx->records) decoded.push_back(gsk::decode_record(record.bytes));
  for (const Case& item : cases) {
    int session = item.session;
    const gsk::SessionConfig& config = env.config.sessions[session];
    std::string where = "session " + text(session);
    uint64_t reset = event_cycle(env, session, gsk::SessionEvent::kRst);
    uint64_t removed = event_cycle(env, session, gsk::SessionEvent::kRemoved);
    if (reset == 0 || removed == 0) {
      check.fail(where + ": SEV_RST at cycle " + text(reset) + ", SEV_REMOVED at cycle " + text(removed));
      continue;
    }

    // committed bytes on the wire, in order
    Bytes sent;
    uint32_t sent_seq = config.snd_nxt;
    bool order_seen = false;
    for (const ReceivedFrame& frame : env.block_frames[0]) {
      if (frame.error_char) continue;
      gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
      if (!parsed.is_tcp || parsed.packet.tcp.source_port != config.local_port) continue;
      check.expect(frame.start_cycle <= removed,
                   where + ": frame starts at cycle " + text(frame.start_cycle) +
                       " after SEV_REMOVED at cycle " + text(removed));
      if (parsed.packet.payload.empty()) continue;
      check.expect(frame.end_cycle < removed, where + ": order ends at cycle " + text(frame.end_cycle) +
                                                  ", SEV_REMOVED at cycle " + text(removed));
      check.expect(parsed.packet.tcp.seq == sent_seq + static_cast<uint32_t>(sent.size()),
                   where + ": order sequence " + text(parsed.packet.tcp.seq));
      sent.insert(sent.end(), parsed.packet.payload.begin(), parsed.packet.payload.end());
      order_seen = true;
      late_orders += frame.start_cycle > reset;
      std::printf("%s: trigger at cycle %llu, RST sent at %llu, SEV_RST header at %llu, order %llu to %llu, "
                  "SEV_REMOVED header at %llu\n",
                  where.c_str(), static_cast<unsigned long long>(item.trigger_cycle),
                  static_cast<unsigned long long>(item.reset_cycle), static_cast<unsigned long long>(reset),
                  static_cast<unsigned long long>(frame.start_cycle),
                  static_cast<unsigned long long>(frame.end_cycle), static_cast<unsigned long long>(removed));
    }
    if (!order_seen) {
      std::printf("%s: no order, SEV_RST header at %llu\n", where.c_str(), static_cast<unsigned long long>(reset));
    }

    // the peer acknowledged nothing, so every committed byte comes back
    Bytes handed;
    uint32_t handed_seq = config.snd_nxt;
    size_t removed_index = 0;
    for (size_t k = 0; k < decoded.size(); k++) {
      const gsk::HostRecord& record = decoded[k];
      if (record.source != session) continue;
      if (record.type == static_cast<int>(gsk::RecordType::kSessionEvent) && (record.word(0) & 7) == 4) {
        removed_index = k;
        check.expect(record.word(1) == config.snd_una &&
                         record.word(2) == config.snd_nxt + static_cast<uint32_t>(sent.size()),
                     where + ": SEV_REMOVED carries snd_una " + text(record.word(1)) + " and snd_nxt " +
                         text(record.word(2)) + ", expected " + text(config.snd_una) + " and " +
                         text(config.snd_nxt + static_cast<uint32_t>(sent.size())));
      }
      if (record.type != static_cast<int>(gsk::RecordType::kUnacked)) continue;
      check.expect(record.word(0) == handed_seq + static_cast<uint32_t>(handed.size()),
                   where + ": REC_UNACKED sequence " + text(record.word(0)));
      check.expect(removed_index == 0, where + ": REC_UNACKED after SEV_REMOVED");
      if (record.body.size() > 4) handed.insert(handed.end(), record.body.begin() + 4, record.body.end());
    }
    check.expect(handed == sent, where + ": " + text(sent.size()) + " bytes committed on the wire, " +
                                     text(handed.size()) + " handed back in REC_UNACKED, or the bytes differ");
    check.expect(env.read(reg::session_word(session, 2)) == config.snd_nxt + static_cast<uint32_t>(sent.size()),
                 where + ": final R_SND_NXT does not count the bytes sent");
    peer.sessions.erase(session);
  }
  for (const gsk::HostRecord& record : decoded) {
    if (record.type != static_cast<int>(gsk::RecordType::kTriggerFull)) continue;
    uint64_t id = (static_cast<uint64_t>(record.word(0)) << 32) | record.word(1);
    if ((record.word(2) & 0xF) == static_cast<uint32_t>(gsk::Outcome::kClosing)) {
      test.outcome_override[id] = gsk::Outcome::kClosing;
    }
  }
  std::printf("orders that started after their session's SEV_RST record: %zu of %zu\n", late_orders, cases.size());
  check.expect(late_orders + 1 >= cases.size(),
               "orders that started after their SEV_RST record: " + text(late_orders) + " of " +
                   text(cases.size() - 1) + " cases");
  test.min_orders = late_orders;
  bool ok = test.finish();
  size_t unacked_total = 0;
  for (const StreamRecord& record : env.host_rx->records) {
    unacked_total += gsk::decode_record(record.bytes).type == static_cast<int>(gsk::RecordType::kUnacked);
  }
  std::printf("REC_UNACKED records by the end of the run: %zu\n", unacked_total);
  return ok && check.failures.empty();
}

// The race of tc_halt_granted_order on port 0, played four ways in one run: a
// SYN instead of the RST, the retry limit of a session whose peer stops
// acknowledging, a host segment instead of an order, and an RST whose session
// is installed again as soon as its SEV_REMOVED arrives. The new segment is
// granted behind a 1,500-byte host raw frame and the halt comes before that
// frame ends, so the segment starts after the halt record.
bool tc_halt_granted_variants(Env& env) {
  enum class Kind { kSyn, kRetry, kHostSegment, kReinstall };
  struct Case {
    int session = 0;
    Kind kind = Kind::kSyn;
    // cycles from the raw frame's start to the halt
    uint64_t offset = 0;
    gsk::SessionConfig install;
    uint64_t raw_start = 0;
    uint64_t segment_cycle = 0;
    uint32_t final_una = 0;
    uint32_t final_nxt = 0;
    Bytes delivered;
    uint64_t reinstall_cycle = 0;
    gsk::SessionConfig reinstall;
    uint32_t reinstall_bytes = 0;
  };
  const std::pair<Kind, uint64_t> plan[] = {{Kind::kSyn, 100},        {Kind::kRetry, 160},
                                            {Kind::kHostSegment, 140}, {Kind::kReinstall, 100},
                                            {Kind::kRetry, 240},      {Kind::kSyn, 200}};
  const char* names[] = {"SYN", "retry limit", "host segment", "reinstall"};

  TopTest test(env);
  test.default_config(12);
  env.watchdog_cycles = 3000000;
  std::vector<Case> cases;
  for (int session : test.sessions) {
    if (env.config.sessions[session].port != 0 || cases.size() == std::size(plan)) continue;
    Case item;
    item.session = session;
    item.kind = plan[cases.size()].first;
    item.offset = plan[cases.size()].second;
    if (item.kind == Kind::kRetry) {
      gsk::SessionConfig& config = env.config.sessions[session];
      config.rto_init = 1;
      config.rto_max = 1;
      config.retry_limit = 2;
    }
    cases.push_back(item);
  }
  if (!test.bring_up()) return false;
  env.host_rx->ready_probability = 1.0;
  env.host_tx->valid_probability = 1.0;
  test.allowed_flags = {"tcp.analysis.retransmission", "tcp.analysis.lost_segment",
                        "tcp.analysis.ack_lost_segment"};
  test.allowed_peer_flags = {"tcp.analysis.reused_ports"};
  Checker& check = env.check;
  ExchangePeer& peer = *env.peers[0];
  Bytes raw = long_raw_frame(env.config.ports[0]);
  Bytes raw_wire = with_fcs(raw);

  auto data_frames = [&](int session) {
    std::vector<WireFrame> list;
    for (const WireFrame& frame : wire_frames(env, 0)) {
      if (frame.session == session && frame.payload != 0) list.push_back(frame);
    }
    return list;
  };
  // cycles from the raw record's first word to the frame's start character
  uint64_t staging = 400;
  auto start_raw = [&](Case& item) {
    uint64_t sent = env.cycle;
    env.host_tx->send(gsk::encode_record(gsk::RecordType::kRawPort, 0, raw));
    test.raw_from_host[0].push_back(raw_wire);
    env.run_until([&] { return env.port_tx[0]->in_frame(); }, 20000, "raw frame start");
    item.raw_start = env.cycle;
    staging = env.cycle - sent;
  };
  auto control = [&](int session, uint8_t flags, uint64_t at) {
    PeerSession& state = peer.sessions[session];
    gsk::TcpFields tcp;
    tcp.seq = state.snd_nxt;
    tcp.ack = state.rcv_nxt;
    tcp.window = state.window_raw;
    tcp.flags = flags;
    peer.send_segment(session, tcp, {}, at);
  };

  for (Case& item : cases) {
    int session = item.session;
    std::string where = "session " + text(session) + " (" + names[static_cast<int>(item.kind)] + ")";
    item.install = env.config.sessions[session];
    peer.sessions[session].withhold_acks = true;
    gsk::SessionEvent halt = item.kind == Kind::kSyn     ? gsk::SessionEvent::kSyn
                             : item.kind == Kind::kRetry ? gsk::SessionEvent::kRtoHalt
                                                         : gsk::SessionEvent::kRst;

    // the retry limit: one order, two resends one tick apart, then the halt
    if (item.kind == Kind::kRetry) {
      test.send_pair(test.random_trigger(session, 1), 0, {}, {}, true, true, env.cycle);
      env.run_until([&] { return data_frames(session).size() >= 3; }, 20000, "two resends of " + where);
      std::vector<WireFrame> frames = data_frames(session);
      uint64_t interval = frames[2].start - frames[1].start;
      uint64_t predicted = frames[2].start + interval;
      uint64_t send_at = predicted - item.offset - staging;
      check.expect(send_at > env.cycle, where + ": no time to place the raw frame before the halt");
      if (send_at > env.cycle) env.run(send_at - env.cycle);
      std::printf("%s: resends at cycles %llu and %llu, halt expected near %llu\n", where.c_str(),
                  static_cast<unsigned long long>(frames[1].start),
                  static_cast<unsigned long long>(frames[2].start), static_cast<unsigned long long>(predicted));
    }

    // the new segment once the long raw frame is on the wire
    start_raw(item);
    if (item.kind == Kind::kHostSegment) {
      Bytes payload = random_bytes(env, 200);
      size_t accepted = env.host_tx->accept_cycles.size();
      env.host_tx->send(gsk::encode_record(gsk::RecordType::kPayload, session, payload));
      env.run_until([&] { return env.host_tx->accept_cycles.size() > accepted; }, 2000, "host segment");
      test.host_segments.push_back({session, payload, env.host_tx->accept_cycles.back()});
    } else {
      test.send_pair(test.random_trigger(session, 1), 0, {}, {}, true, true, env.cycle);
    }
    item.segment_cycle = env.cycle;

    // SYN or RST in window, well inside the raw frame
    if (item.kind == Kind::kSyn) {
      control(session, gsk::kTcpSyn | gsk::kTcpAck, item.raw_start + item.offset);
    } else if (item.kind != Kind::kRetry) {
      control(session, gsk::kTcpRst | gsk::kTcpAck, item.raw_start + item.offset);
    }
    test.expected_events[session].push_back({static_cast<int>(halt), 0});

    // the host takes the session back at once
    env.run_until([&] { return event_cycle(env, session, halt) != 0; }, 20000, "halt of " + where);
    check.expect(test.driver.session_command(session, 1) == reg::kOkay, "remove of " + where + " refused");
    test.expected_events[session].push_back({static_cast<int>(gsk::SessionEvent::kRemoved), 0});
    env.run_until([&] { return event_cycle(env, session, gsk::SessionEvent::kRemoved) != 0; }, 40000,
                  "SEV_REMOVED of " + where);
    test.removed_at[session] = event_cycle(env, session, gsk::SessionEvent::kRemoved);
    item.final_una = env.read(reg::session_word(session, 1));
    item.final_nxt = env.read(reg::session_word(session, 2));
    item.delivered = peer.sessions[session].delivered;
    peer.sessions.erase(session);

    // the same index again with new sequence numbers, and one order on it
    if (item.kind == Kind::kReinstall) {
      item.reinstall_cycle = env.cycle;
      // the new numbers lie ahead of the old ones, so the packet check sees the
      // 4-tuple jump forward once and flags it as lost segments
      gsk::SessionConfig fresh = test.session_defaults(session, 0);
      fresh.snd_una = item.final_nxt + 0x10000 + static_cast<uint32_t>(env.random() % 0x10000);
      fresh.snd_nxt = fresh.snd_una;
      fresh.rcv_nxt = item.install.rcv_nxt + 0x10000 + static_cast<uint32_t>(env.random() % 0x10000);
      env.config.sessions[session] = fresh;
      item.reinstall = fresh;
      test.reinstalls[session] = {item.reinstall_cycle, item.install, false};
      check.expect(test.driver.install_session(session), "reinstall of " + where + " refused");
      check.expect(env.read(reg::session_word(session, 1)) == item.reinstall.snd_una &&
                       env.read(reg::session_word(session, 2)) == item.reinstall.snd_nxt,
                   where + ": R_SND_UNA or R_SND_NXT after the reinstall is not the new install's");
      size_t before = data_frames(session).size();
      test.send_pair(test.random_trigger(session, 2), 0, {}, {}, true, true, env.cycle);
      env.run_until([&] { return data_frames(session).size() > before; }, 20000, "order after the reinstall");
    }
    env.run(1500);
  }
  env.run(3000);

  std::vector<gsk::HostRecord> decoded;
  for (const StreamRecord& record : env.host_rx->records) decoded.push_back(gsk::decode_record(record.bytes));
  size_t late = 0;
  size_t orders = 0;
  for (Case& item : cases) {
    int session = item.session;
    const gsk::SessionConfig& config = item.install;
    std::string where = "session " + text(session) + " (" + names[static_cast<int>(item.kind)] + ")";
    gsk::SessionEvent halt_event = item.kind == Kind::kSyn     ? gsk::SessionEvent::kSyn
                                   : item.kind == Kind::kRetry ? gsk::SessionEvent::kRtoHalt
                                                               : gsk::SessionEvent::kRst;
    uint64_t halt = event_cycle(env, session, halt_event);
    uint64_t removed = event_cycle(env, session, gsk::SessionEvent::kRemoved);
    if (halt == 0 || removed == 0) {
      check.fail(where + ": halt record at cycle " + text(halt) + ", SEV_REMOVED at cycle " + text(removed));
      continue;
    }
    uint64_t epoch_end = item.reinstall_cycle ? item.reinstall_cycle : UINT64_MAX;

    // new data in sequence with no gap or repeat, resends only before the halt record
    Bytes sent;
    std::map<uint32_t, Bytes> segments;
    uint64_t last_start = 0;
    uint64_t last_end = 0;
    for (const ReceivedFrame& frame : env.block_frames[0]) {
      gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
      if (frame.error_char || !parsed.is_tcp || parsed.packet.tcp.source_port != config.local_port) continue;
      if (frame.start_cycle >= epoch_end) continue;
      check.expect(frame.start_cycle <= removed, where + ": frame starts at cycle " + text(frame.start_cycle) +
                                                     " after SEV_REMOVED at cycle " + text(removed));
      const Bytes& payload = parsed.packet.payload;
      if (payload.empty()) continue;
      uint32_t seq = parsed.packet.tcp.seq;
      uint32_t point = config.snd_nxt + static_cast<uint32_t>(sent.size());
      if (seq == point) {
        segments[seq] = payload;
        sent.insert(sent.end(), payload.begin(), payload.end());
        last_start = frame.start_cycle;
        last_end = frame.end_cycle;
        orders += item.kind != Kind::kHostSegment;
      } else if (segments.count(seq) && segments[seq] == payload) {
        check.expect(frame.start_cycle <= halt, where + ": resend at cycle " + text(frame.start_cycle) +
                                                    " after the halt record at cycle " + text(halt));
      } else {
        check.fail(where + ": data at sequence " + text(seq) + " at cycle " + text(frame.start_cycle) +
                   ", send point " + text(point));
      }
    }
    check.expect(last_end != 0 && last_end < removed, where + ": last segment ends at cycle " + text(last_end) +
                                                          ", SEV_REMOVED at cycle " + text(removed));
    late += last_start > halt;
    check.expect(last_start > halt, where + ": the new segment started at cycle " + text(last_start) +
                                        ", not after the halt record at cycle " + text(halt) +
                                        ", so the race was not played");
    std::printf("%s: raw frame from cycle %llu, segment given at %llu, halt record at %llu, segment %llu to "
                "%llu, SEV_REMOVED at %llu\n",
                where.c_str(), static_cast<unsigned long long>(item.raw_start),
                static_cast<unsigned long long>(item.segment_cycle), static_cast<unsigned long long>(halt),
                static_cast<unsigned long long>(last_start), static_cast<unsigned long long>(last_end),
                static_cast<unsigned long long>(removed));

    // the peer acknowledged nothing, so every committed byte comes back
    uint32_t final_nxt = config.snd_nxt + static_cast<uint32_t>(sent.size());
    Bytes handed;
    bool removed_seen = false;
    for (const gsk::HostRecord& record : decoded) {
      if (record.source != session || !record.error.empty()) continue;
      bool event = record.type == static_cast<int>(gsk::RecordType::kSessionEvent);
      if (event && (record.word(0) & 7) == static_cast<uint32_t>(gsk::SessionEvent::kRemoved)) {
        removed_seen = true;
        check.expect(record.word(1) == config.snd_una && record.word(2) == final_nxt,
                     where + ": SEV_REMOVED carries snd_una " + text(record.word(1)) + " and snd_nxt " +
                         text(record.word(2)) + ", expected " + text(config.snd_una) + " and " + text(final_nxt));
      }
      if (event && item.kind == Kind::kRetry && (record.word(0) & 7) == static_cast<uint32_t>(halt_event)) {
        check.expect(record.word(1) == config.snd_una,
                     where + ": SEV_RTO_HALT carries snd_una " + text(record.word(1)));
      }
      if (record.type != static_cast<int>(gsk::RecordType::kUnacked)) continue;
      check.expect(!removed_seen, where + ": REC_UNACKED after SEV_REMOVED");
      check.expect(record.word(0) == config.snd_una + static_cast<uint32_t>(handed.size()),
                   where + ": REC_UNACKED sequence " + text(record.word(0)) + ", expected " +
                       text(config.snd_una + static_cast<uint32_t>(handed.size())));
      if (record.body.size() > 4) handed.insert(handed.end(), record.body.begin() + 4, record.body.end());
    }
    check.expect(handed == sent, where + ": " + text(sent.size()) + " bytes committed on the wire, " +
                                     text(handed.size()) + " handed back in REC_UNACKED, or the bytes differ");
    check.expect(item.final_una == config.snd_una && item.final_nxt == final_nxt,
                 where + ": R_SND_UNA " + text(item.final_una) + " and R_SND_NXT " + text(item.final_nxt) +
                     " after SEV_REMOVED, expected " + text(config.snd_una) + " and " + text(final_nxt));
    check.expect(item.delivered == sent, where + ": peer reassembled " + text(item.delivered.size()) +
                                             " bytes, committed stream has " + text(sent.size()));
    if (item.kind != Kind::kReinstall) continue;

    // the new install sends from its own sequence numbers only
    const gsk::SessionConfig& fresh = item.reinstall;
    size_t after = 0;
    for (const WireFrame& frame : wire_frames(env, 0)) {
      if (frame.session != session || frame.start < item.reinstall_cycle) continue;
      item.reinstall_bytes += static_cast<uint32_t>(frame.payload);
      if (frame.payload != 0 && after++ == 0) {
        check.expect(frame.seq == fresh.snd_nxt && frame.ack == fresh.rcv_nxt,
                     where + ": first order after the reinstall has sequence " + text(frame.seq) +
                         " and acknowledgment " + text(frame.ack) + ", new install " + text(fresh.snd_nxt) +
                         " and " + text(fresh.rcv_nxt));
      }
      check.expect(frame.seq == fresh.snd_nxt || (frame.payload == 0 && seq_le(fresh.snd_nxt, frame.seq)),
                   where + ": frame at cycle " + text(frame.start) + " after the reinstall has sequence " +
                       text(frame.seq) + ", new install starts at " + text(fresh.snd_nxt));
    }
    check.expect(after == 1, where + ": " + text(after) + " data frames after the reinstall, expected 1");
  }
  for (const gsk::HostRecord& record : decoded) {
    if (record.type != static_cast<int>(gsk::RecordType::kTriggerFull)) continue;
    uint64_t id = (static_cast<uint64_t>(record.word(0)) << 32) | record.word(1);
    if ((record.word(2) & 0xF) == static_cast<uint32_t>(gsk::Outcome::kClosing)) {
      test.outcome_override[id] = gsk::Outcome::kClosing;
    }
  }
  std::printf("segments that started after their session's halt record: %zu of %zu\n", late, cases.size());

  // the reinstalled session's order is acknowledged like any other
  for (const Case& item : cases) {
    if (item.kind != Kind::kReinstall) continue;
    uint32_t una = env.read(reg::session_word(item.session, 1));
    uint32_t nxt = env.read(reg::session_word(item.session, 2));
    check.expect(una == nxt && nxt == item.reinstall.snd_nxt + item.reinstall_bytes && item.reinstall_bytes != 0,
                 "session " + text(item.session) + " after the reinstall: R_SND_UNA " + text(una) +
                     " and R_SND_NXT " + text(nxt) + ", install at " + text(item.reinstall.snd_nxt));
  }
  test.min_orders = orders;
  bool ok = test.finish();
  return ok && check.failures.empty();
}

// send state of a session in the reference model after every peer frame that
// has reached the block, with snd_nxt at the end of the block's highest data
gsk::SessionModel send_state(Env& env, int session) {
  const gsk::SessionConfig& config = env.config.sessions[session];
  gsk::SessionModel model(config);
  model.snd_nxt = env.peers[config.port]->sessions[session].wire_nxt;
  for (const ScheduledFrame& frame : env.peer_frames[config.port]) {
    gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
    if (!parsed.fcs_ok || !parsed.is_tcp) continue;
    if (gsk::find_session(env.config, config.port, parsed.packet) != session) continue;
    model.receive(parsed.packet.tcp, parsed.packet.payload);
  }
  return model;
}

std::vector<gsk::HostRecord> event_records(Env& env, int session, gsk::SessionEvent event) {
  std::vector<gsk::HostRecord> list;
  for (const StreamRecord& record : env.host_rx->records) {
    gsk::HostRecord decoded = gsk::decode_record(record.bytes);
    if (decoded.error.empty() &&
        decoded.type == static_cast<int>(gsk::RecordType::kSessionEvent) &&
        decoded.source == session && decoded.length == 12 &&
        (decoded.word(0) & 7) == static_cast<uint32_t>(event)) {
      list.push_back(decoded);
    }
  }
  return list;
}

std::vector<uint32_t> tcp_tx_counters(Env& env) {
  std::vector<uint32_t> values;
  for (int i = 0; i < reg::kTcpTxCounters; i++) values.push_back(env.read(reg::tcp_tx_counter(i)));
  return values;
}

// send state as read back against the reference model
void expect_send_state(Env& env, int session, const gsk::SessionModel& reference, uint32_t snd_nxt,
                       const std::string& where) {
  const char* names[] = {"R_SND_UNA", "R_SND_NXT", "R_SND_WND", "R_SND_WL1", "R_SND_WL2"};
  uint32_t expected[] = {reference.snd_una, snd_nxt, reference.snd_wnd, reference.snd_wl1,
                         reference.snd_wl2};
  for (int word = 1; word <= 5; word++) {
    uint32_t value = env.read(reg::session_word(session, word));
    env.check.expect(value == expected[word - 1], where + ": " + names[word - 1] + " reads " +
                                                      text(value) + ", reference model " +
                                                      text(expected[word - 1]));
  }
}

// Two pure window updates with one sequence number and acknowledgment reach
// the block in reverse order, the larger first, while the session has orders
// that need the larger window. The late smaller one is an overtaken update.
// On the first session it arrives right behind the larger one, on the second
// after the orders up to the larger edge have left. Then each peer shrinks its
// window for real in an update that repeats the sequence and acknowledgment.
// The block keeps the older edge until a newer acknowledgment, the peer drops
// the orders past its new edge, and retransmission completes the stream.
bool tc_window_update_overtaken(Env& env) {
  TopTest test(env);
  test.default_config(2);
  for (int session : test.sessions) {
    gsk::SessionConfig& config = env.config.sessions[session];
    config.snd_wnd_raw = 0;
    config.rto_init = 4;
    config.rto_max = 16;
  }
  if (!test.bring_up()) return false;
  // the resend sweep goes on past segments acknowledged after their selection
  test.allowed_flags = {"tcp.analysis.retransmission", "tcp.analysis.fast_retransmission",
                        "tcp.analysis.spurious_retransmission"};
  test.allowed_peer_flags = {"tcp.analysis.window_update", "tcp.analysis.zero_window",
                             "tcp.analysis.duplicate_ack"};
  Checker& check = env.check;

  // orders of template 1 are 32 bytes, a whole number of window units
  constexpr uint32_t kOrderBytes = 32;
  constexpr int kFirstOrders = 12;
  constexpr uint16_t kSmallWindow = 8;
  constexpr uint16_t kLargeWindow = 18;
  constexpr uint32_t kReopenBytes = 416;
  constexpr int kSecondOrders = 13;
  constexpr uint32_t kShrunkBytes = 128;
  constexpr uint32_t kFinalBytes = 1024;
  constexpr int kLateHold = 1500;
  check.expect(env.config.templates[1].payload.size() == kOrderBytes, "template 1 is not 32 bytes");

  auto queue_orders = [&](int session, int count) {
    for (int i = 0; i < count; i++) {
      test.send_pair(test.random_trigger(session, 1), 0, {}, {}, true, true, test.feeds_free() + 20);
    }
    env.run(test.feeds_free() - env.cycle + 400);
  };
  auto read_back = [&] { return env.read(reg::tcp_tx_counter(reg::kTcpTxWindowBack)); };
  uint32_t back_start = read_back();

  // overtaken update, early on the first session and late on the second
  for (size_t index = 0; index < test.sessions.size(); index++) {
    int session = test.sessions[index];
    bool late = index == 1;
    int port = env.config.sessions[session].port;
    ExchangePeer& peer = *env.peers[port];
    PeerSession& state = peer.sessions[session];
    std::string where = "session " + text(session) + (late ? " late update" : " early update");
    uint32_t una = state.rcv_nxt;
    uint64_t frames_before = state.new_segments;
    uint32_t back_before = read_back();
    state.hold_edge = true;
    state.withhold_acks = true;

    queue_orders(session, kFirstOrders);
    check.expect(state.new_segments == frames_before, where + ": an order left on a closed window");

    // the peer opens to the smaller window and then to the larger one, and
    // the smaller update is held back on its way
    uint32_t small_edge = una + (static_cast<uint32_t>(kSmallWindow) << state.window_scale);
    uint32_t large_edge = una + (static_cast<uint32_t>(kLargeWindow) << state.window_scale);
    size_t updates_at = env.peer_frames[port].size();
    state.withhold_acks = false;
    if (late) {
      peer.faults.delay_ack = 1.0;
      peer.faults.ack_hold_min = kLateHold;
      peer.faults.ack_hold_max = kLateHold;
    } else {
      peer.faults.reorder = 1.0;
    }
    peer.open_window(session, small_edge - una);
    peer.faults.delay_ack = 0.0;
    peer.faults.reorder = 0.0;
    peer.open_window(session, large_edge - una);
    state.withhold_acks = true;

    std::vector<uint32_t> counters_before;
    if (late) {
      env.run(300);
      gsk::SessionModel taken = send_state(env, session);
      uint32_t fit = std::min<uint32_t>(kFirstOrders, (taken.snd_una + taken.snd_wnd - una) / kOrderBytes);
      env.run_until([&] { return state.new_segments - frames_before >= fit; }, kLateHold,
                    where + ": orders up to the larger edge");
      env.run(100);
      counters_before = tcp_tx_counters(env);
    }
    uint64_t snapshot = env.cycle;
    env.run_until([&] { return env.peer_frames[port].size() >= updates_at + 2; }, 2 * kLateHold,
                  where + ": both updates on the line");
    env.run(1000);

    // the stimulus is the one intended
    if (env.peer_frames[port].size() >= updates_at + 2) {
      const ScheduledFrame& first = env.peer_frames[port][updates_at];
      const ScheduledFrame& second = env.peer_frames[port][updates_at + 1];
      gsk::ParsedFrame larger = gsk::parse_frame(first.bytes);
      gsk::ParsedFrame smaller = gsk::parse_frame(second.bytes);
      bool shape = larger.packet.tcp.window == kLargeWindow && smaller.packet.tcp.window == kSmallWindow &&
                   larger.packet.tcp.seq == smaller.packet.tcp.seq &&
                   larger.packet.tcp.ack == una && smaller.packet.tcp.ack == una &&
                   larger.packet.payload.empty() && smaller.packet.payload.empty();
      check.expect(shape, where + ": stimulus is not the larger update and then the smaller one");
      check.expect(!late || second.start_cycle > snapshot,
                   where + ": stimulus: the smaller update started at cycle " + text(second.start_cycle) +
                       ", before the orders had left");
    }

    // orders up to the larger edge and none past it
    gsk::SessionModel reference = send_state(env, session);
    uint32_t edge = reference.snd_una + reference.snd_wnd;
    uint32_t fit = std::min<uint32_t>(kFirstOrders, (edge - una) / kOrderBytes);
    check.expect(edge == large_edge && reference.window_back == 0,
                 where + ": reference model edge " + text(edge) + " after the overtaken update, " +
                     "larger edge " + text(large_edge));
    uint64_t sent = state.new_segments - frames_before;
    check.expect(sent == fit, where + ": " + text(sent) + " orders left, the reference edge " +
                                  text(edge) + " holds " + text(fit));
    check.expect(state.wire_nxt == una + fit * kOrderBytes,
                 where + ": data up to " + text(state.wire_nxt) + ", expected " +
                     text(una + fit * kOrderBytes));
    expect_send_state(env, session, reference, una + fit * kOrderBytes, where);

    // nothing reports a window that moved back
    check.expect(read_back() == back_before, where + ": CST_WND_BACK counted an overtaken update");
    check.expect(event_records(env, session, gsk::SessionEvent::kWindowBack).empty(),
                 where + ": SEV_WND_BACK for an overtaken update");
    if (late) {
      // the update is one ACK event and changes nothing else
      const char* names[] = {"CST_ACK_EVT", "CST_ACK_OLD", "CST_ACK_AHEAD", "CST_DUP_ACK",
                             "CST_WND_UPD", "CST_WND_BACK", "CST_PURE_ACK"};
      std::vector<uint32_t> counters_after = tcp_tx_counters(env);
      for (int i = 0; i < reg::kTcpTxCounters && !counters_before.empty(); i++) {
        uint32_t rise = counters_after[i] - counters_before[i];
        check.expect(rise == (i == 0 ? 1u : 0u), where + ": " + names[i] + " rose by " + text(rise) +
                                                    " for the overtaken update");
      }
    }

    // the peer reads the data and opens its window for the rest
    state.withhold_acks = false;
    peer.open_window(session, kReopenBytes);
    env.run_until([&] { return state.rcv_nxt == una + kFirstOrders * kOrderBytes; }, 20000,
                  where + ": first orders delivered");
    env.run(600);
  }

  // a real shrink that repeats the sequence and acknowledgment
  struct BackEvent {
    int session;
    uint32_t seq;
    uint32_t ack;
  };
  std::vector<BackEvent> back_events;
  for (int session : test.sessions) {
    ExchangePeer& peer = *env.peers[env.config.sessions[session].port];
    PeerSession& state = peer.sessions[session];
    std::string where = "session " + text(session) + " shrink";
    uint32_t base = state.rcv_nxt;
    uint64_t frames_before = state.new_segments;
    uint64_t resends_before = state.resends.size();
    gsk::SessionModel before = send_state(env, session);
    uint32_t old_edge = before.snd_una + before.snd_wnd;

    peer.shrink_window(session, kShrunkBytes);
    env.run(300);
    gsk::SessionModel kept = send_state(env, session);
    check.expect(kept.snd_una + kept.snd_wnd == old_edge && kept.window_back == before.window_back,
                 where + ": reference model took the equal update");
    expect_send_state(env, session, kept, base, where + " before the orders");

    // orders up to the older edge leave while no newer acknowledgment arrives
    state.withhold_acks = true;
    queue_orders(session, kSecondOrders);
    uint32_t fit = std::min<uint32_t>(kSecondOrders, (old_edge - base) / kOrderBytes);
    env.run_until([&] { return state.new_segments - frames_before >= fit; }, 5000,
                  where + ": orders up to the older edge");
    env.run(300);
    uint64_t sent = state.new_segments - frames_before;
    uint32_t past = fit - std::min<uint32_t>(fit, kShrunkBytes / kOrderBytes);
    check.expect(sent == fit, where + ": " + text(sent) + " orders left, the older edge " +
                                  text(old_edge) + " holds " + text(fit));
    check.expect(state.dropped_past_edge == past,
                 where + ": peer dropped " + text(state.dropped_past_edge) + " orders past its edge, " +
                     text(past) + " expected");

    // the first newer acknowledgment moves the edge back
    uint32_t back_before = read_back();
    state.withhold_acks = false;
    back_events.push_back({session, state.snd_nxt, state.rcv_nxt});
    peer.send_ack(session);
    env.run(500);
    gsk::SessionModel moved = send_state(env, session);
    check.expect(moved.window_back == kept.window_back + 1,
                 where + ": reference model saw no window moved back");
    check.expect(read_back() - back_before == moved.window_back - kept.window_back,
                 where + ": CST_WND_BACK rose by " + text(read_back() - back_before));
    expect_send_state(env, session, moved, base + fit * kOrderBytes, where + " after the newer ACK");
    check.expect(state.new_segments - frames_before == fit,
                 where + ": new data while the usable window is below zero");
    test.expected_events[session].push_back({static_cast<int>(gsk::SessionEvent::kWindowBack), 0});

    // the peer reads again, and the dropped orders are sent again
    peer.open_window(session, kFinalBytes);
    uint32_t end = base + kSecondOrders * kOrderBytes;
    env.run_until([&] { return state.rcv_nxt == end; }, 60000, where + ": stream complete");
    check.expect(state.resends.size() > resends_before, where + ": no resend after the drops");
    check.expect(state.dropped_past_edge == past, where + ": peer dropped more past its edge");
    env.run(200);
    uint32_t una = env.read(reg::session_word(session, 1));
    uint32_t nxt = env.read(reg::session_word(session, 2));
    check.expect(una == end && nxt == end, where + ": R_SND_UNA " + text(una) + " and R_SND_NXT " +
                                               text(nxt) + " at the end of the stream " + text(end));
    env.run(600);
  }

  test.min_orders = test.sessions.size() * (kFirstOrders + kSecondOrders);
  bool ok = test.finish();

  // the move back as the host sees it
  uint32_t modelled = 0;
  for (const BackEvent& back : back_events) {
    std::string where = "session " + text(back.session);
    const gsk::SessionModel& model = test.scoreboard->tracks.at(back.session).model;
    modelled += static_cast<uint32_t>(model.window_back);
    check.expect(model.window_back == 1,
                 where + ": reference model moved the edge back " + text(model.window_back) + " times");
    std::vector<gsk::HostRecord> records = event_records(env, back.session, gsk::SessionEvent::kWindowBack);
    if (records.size() != 1) continue;
    check.expect(records[0].word(1) == back.seq && records[0].word(2) == back.ack,
                 where + ": SEV_WND_BACK carries " + text(records[0].word(1)) + " and " +
                     text(records[0].word(2)) + ", the segment " + text(back.seq) + " and " +
                     text(back.ack));
  }
  check.expect(read_back() - back_start == modelled,
               "CST_WND_BACK rose by " + text(read_back() - back_start) + ", reference model " +
                   text(modelled));
  std::printf("orders past the shrunk edge dropped %llu, resends %llu\n",
              static_cast<unsigned long long>(
                  env.peers[0]->sessions[test.sessions[0]].dropped_past_edge +
                  env.peers[1]->sessions[test.sessions[1]].dropped_past_edge),
              static_cast<unsigned long long>(test.scoreboard->retransmits));
  return ok && check.failures.empty();
}

const bool registered = [] {
  auto& tests = added_tests();
  tests["tc_remove_outcomes"] = tc_remove_outcomes;
  tests["tc_ack_after_abort"] = tc_ack_after_abort;
  tests["tc_ack_withdrawn"] = tc_ack_withdrawn;
  tests["tc_halt_no_frames"] = tc_halt_no_frames;
  tests["tc_halt_granted_order"] = tc_halt_granted_order;
  tests["tc_halt_granted_variants"] = tc_halt_granted_variants;
  tests["tc_window_update_overtaken"] = tc_window_update_overtaken;
  return true;
}();

}  // namespace

}  // namespace tb
