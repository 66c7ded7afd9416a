#include <cstdio>
#include <cstring>
#include <map>
#include <string>

#include "gsk_model.h"
#include "gsk_pcap.h"
#include "gsk_records.h"
#include "gsk_risk.h"

using namespace gsk;

namespace {

int checks = 0;
int failures = 0;

void expect(bool condition, const char* what, int line) {
  checks++;
  if (!condition) {
    failures++;
    std::printf("FAIL line %d: %s\n", line, what);
  }
}

#define EXPECT(condition) expect((condition), #condition, __LINE__)

Bytes from_hex(const char* text) {
  Bytes bytes;
  for (size_t i = 0; text[i] && text[i + 1]; i += 2) {
    unsigned value = 0;
    std::sscanf(text + i, "%2x", &value);
    bytes.push_back(static_cast<uint8_t>(value));
  }
  return bytes;
}

// published vectors
void test_vectors() {
  const char* digits = "123456789";
  EXPECT(crc32(reinterpret_cast<const uint8_t*>(digits), 9) == 0xCBF43926u);

  Bytes rfc1071 = from_hex("0001f203f4f5f6f7");
  EXPECT(ones_sum(rfc1071.data(), rfc1071.size()) == 0xDDF2);
  EXPECT(internet_checksum(rfc1071.data(), rfc1071.size()) == 0x220D);

  Bytes header = from_hex("450000730000400040110000c0a80001c0a800c7");
  EXPECT(internet_checksum(header.data(), header.size()) == 0xB861);

  // odd length pads with a zero byte
  Bytes odd = from_hex("0102ff");
  EXPECT(ones_sum(odd.data(), odd.size()) == 0x0003);

  // frame with a good FCS leaves the CRC residue
  Bytes frame(60, 0xA5);
  uint32_t fcs = crc32(frame);
  for (int i = 0; i < 4; i++) frame.push_back(static_cast<uint8_t>(fcs >> (8 * i)));
  EXPECT(crc32(frame) == 0x2144DF1Cu);

  EXPECT(seq_lt(0xFFFFFFF0u, 0x10u));
  EXPECT(!seq_lt(0x10u, 0xFFFFFFF0u));
  EXPECT(seq_le(5, 5));
  EXPECT(mac_to_u64(multicast_mac(0xEFC0A801)) == 0x01005E40A801ull);
}

BlockConfig make_config() {
  BlockConfig config;
  config.ports[0].local_mac = mac_from_u64(0x02000000AA00ull);
  config.ports[0].next_hop_mac = mac_from_u64(0x02000000BB00ull);
  config.ports[0].local_ip = 0x0A000001;
  config.ports[1].local_mac = mac_from_u64(0x02000000AA01ull);
  config.ports[1].next_hop_mac = mac_from_u64(0x02000000BB01ull);
  config.ports[1].local_ip = 0x0A000101;
  config.ports[1].vlan_enable = true;
  config.ports[1].vlan_pcp = 5;
  config.ports[1].vlan_id = 0x123;
  config.groups[3].valid = true;
  config.groups[3].ip = 0xEF010203;
  config.groups[3].udp_port = 30001;
  TemplateConfig& tpl = config.templates[7];
  tpl.enabled = true;
  tpl.payload.resize(33);
  for (size_t i = 0; i < tpl.payload.size(); i++) {
    tpl.payload[i] = static_cast<uint8_t>(i);
  }
  tpl.slot_count = 3;
  tpl.slots[0] = {1, 8};
  tpl.slots[1] = {10, 3};
  tpl.slots[2] = {32, 1};
  SessionConfig& session = config.sessions[5];
  session.installed = true;
  session.port = 1;
  session.local_port = 40000;
  session.remote_ip = 0x0A000102;
  session.remote_port = 9000;
  session.snd_una = 0xFFFFFFF0u;
  session.snd_nxt = 0xFFFFFFF0u;
  session.rcv_nxt = 1000;
  session.rcv_wnd_raw = 8192;
  return config;
}

Bytes trigger_frame(const BlockConfig& config, const Trigger& trigger,
                    bool vlan = false) {
  Packet packet;
  packet.eth.tci = 0x0456;
  packet.eth.destination = multicast_mac(config.groups[3].ip);
  packet.eth.source = mac_from_u64(0x020000001111ull);
  packet.eth.vlan = vlan;
  packet.ip.source = 0x0A090909;
  packet.ip.destination = config.groups[3].ip;
  packet.ip.protocol = kProtocolUdp;
  packet.ip.flags_fragment = 0;
  packet.udp.source_port = 1234;
  packet.udp.destination_port = config.groups[3].udp_port;
  packet.payload = encode_trigger(trigger);
  return build_frame(packet);
}

Trigger sample_trigger(uint64_t id) {
  Trigger trigger;
  trigger.id = id;
  trigger.session_byte = 5;
  trigger.template_byte = 7;
  trigger.patch_count = 3;
  trigger.patches[0] = 0x1122334455667788ull;
  trigger.patches[1] = 0xFFFFFFFFFFABCDEFull;
  trigger.patches[2] = 0x00000000000000C3ull;
  return trigger;
}

void test_template() {
  BlockConfig config = make_config();
  Trigger trigger = sample_trigger(1);
  Bytes payload = apply_template(config.templates[7], trigger);
  Bytes expected = config.templates[7].payload;
  const uint8_t first[8] = {0x11, 0x22, 0x33, 0x44, 0x55, 0x66, 0x77, 0x88};
  std::memcpy(&expected[1], first, 8);
  expected[10] = 0xAB;
  expected[11] = 0xCD;
  expected[12] = 0xEF;
  expected[32] = 0xC3;
  EXPECT(payload == expected);

  trigger.patch_count = 1;
  payload = apply_template(config.templates[7], trigger);
  EXPECT(payload[10] == 10 && payload[32] == 32 && payload[1] == 0x11);
}

void test_classify() {
  BlockConfig config = make_config();
  Trigger trigger = sample_trigger(42);
  Bytes frame = trigger_frame(config, trigger);
  CopyClass cls = classify_copy(config, 0, frame, {});
  EXPECT(cls.is_trigger && cls.good && !cls.malformed);
  EXPECT(cls.trigger.id == 42 && cls.trigger.patches[1] == trigger.patches[1]);

  Bytes bad_fcs = frame;
  bad_fcs.back() ^= 1;
  cls = classify_copy(config, 1, bad_fcs, {});
  EXPECT(cls.is_trigger && !cls.good && cls.reason == VerdictReason::kFcs);

  LineFlags error;
  error.error_char = true;
  cls = classify_copy(config, 0, frame, error);
  EXPECT(cls.is_trigger && cls.reason == VerdictReason::kErrorChar);

  Bytes truncated(frame.begin(), frame.end() - 6);
  cls = classify_copy(config, 0, truncated, {});
  EXPECT(cls.is_trigger && cls.reason == VerdictReason::kTruncated);

  Trigger wrong_count = trigger;
  wrong_count.patch_count = 5;
  cls = classify_copy(config, 0, trigger_frame(config, wrong_count), {});
  EXPECT(cls.is_trigger && cls.good && cls.malformed);

  Trigger long_tail = trigger;
  long_tail.trail.assign(32, 0xEE);
  cls = classify_copy(config, 0, trigger_frame(config, long_tail), {});
  EXPECT(cls.good && !cls.malformed);
  long_tail.trail.push_back(0);
  cls = classify_copy(config, 0, trigger_frame(config, long_tail), {});
  EXPECT(cls.good && cls.malformed);

  Trigger reserved = trigger;
  reserved.reserved = 1;
  EXPECT(classify_copy(config, 0, trigger_frame(config, reserved), {}).malformed);

  // session bytes up to the last built session, then past it
  for (int byte : {0, kBuiltSessions - 1, kBuiltSessions, 63, 64, 0x80, 0xFF}) {
    Trigger named = trigger;
    named.session_byte = static_cast<uint8_t>(byte);
    cls = classify_copy(config, 0, trigger_frame(config, named), {});
    EXPECT(cls.good && cls.malformed == (byte >= kBuiltSessions));
  }

  config.groups[3].feed_enable[1] = false;
  EXPECT(!classify_copy(config, 1, frame, {}).is_trigger);
  EXPECT(classify_copy(config, 0, frame, {}).is_trigger);

  // a tagged copy passes only with the feed's VLAN
  Bytes tagged = trigger_frame(config, trigger, true);
  EXPECT(!classify_copy(config, 0, tagged, {}).is_trigger);
  config.feed_vlan[0].vlan_id = 0x456;
  EXPECT(classify_copy(config, 0, tagged, {}).is_trigger);
}

FeedCopy copy_at(const Bytes& frame, int feed, uint64_t header, bool good) {
  FeedCopy copy;
  copy.feed = feed;
  copy.frame = frame;
  if (!good) copy.frame.back() ^= 0x40;
  copy.start_cycle = header - 13;
  copy.header_cycle = header;
  copy.fields_cycle = header + 6;
  copy.end_cycle = header + 8;
  return copy;
}

void test_dedup() {
  BlockConfig config = make_config();
  Bytes first = trigger_frame(config, sample_trigger(100));
  Bytes second = trigger_frame(config, sample_trigger(200));
  Bytes third = trigger_frame(config, sample_trigger(300));
  Bytes fourth = trigger_frame(config, sample_trigger(400));

  DedupModel model(config);
  int a0 = model.add(copy_at(first, 0, 1000, true));
  int b0 = model.add(copy_at(first, 1, 1000, true));
  int a1 = model.add(copy_at(second, 0, 2000, false));
  int b1 = model.add(copy_at(second, 1, 2003, true));
  int a2 = model.add(copy_at(third, 0, 3000, false));
  int b2 = model.add(copy_at(third, 1, 3001, false));
  int a3 = model.add(copy_at(fourth, 0, 4000, false));
  int b3 = model.add(copy_at(fourth, 1, 4500, true));
  int again = model.add(copy_at(first, 1, 5000, true));
  int same = model.add(copy_at(second, 1, 2010, true));
  model.resolve();

  const auto& results = model.results();
  EXPECT(results[a0].fate == CopyFate::kWinner);
  EXPECT(results[b0].fate == CopyFate::kDuplicate);
  EXPECT(results[a1].fate == CopyFate::kBad);
  EXPECT(results[b1].fate == CopyFate::kWinner);
  EXPECT(results[a2].fate == CopyFate::kBad);
  EXPECT(results[b2].fate == CopyFate::kBad);
  EXPECT(results[a3].fate == CopyFate::kBad);
  EXPECT(results[b3].fate == CopyFate::kWinner);
  EXPECT(results[again].fate == CopyFate::kDuplicate);
  EXPECT(results[same].fate == CopyFate::kDuplicate);
  EXPECT(model.stimulus_errors().empty());

  const auto& commits = model.commits();
  EXPECT(commits.size() == 3);
  if (commits.size() == 3) {
    EXPECT(commits[0].id == 100 && commits[0].feed == 0);
    EXPECT(commits[1].id == 200 && commits[1].feed == 1 &&
           commits[1].queue.earliest == 2000);
    EXPECT(commits[2].id == 400 && commits[2].queue.earliest == 4500);
    EXPECT(commits[0].outcome == Outcome::kSent &&
           commits[0].payload.size() == 33);
  }

  // a late copy near the free point is flagged once it could reorder
  DedupModel close_call(config);
  close_call.add(copy_at(second, 0, 2000, false));
  close_call.add(copy_at(second, 1, 2020, true));
  close_call.resolve();
  EXPECT(close_call.stimulus_errors().empty());
  close_call.add(copy_at(third, 0, 2015, true));
  close_call.resolve();
  EXPECT(!close_call.stimulus_errors().empty());

  // removal in progress, then released
  DedupModel removal(config);
  removal.removals[5] = {1000, 3000};
  removal.add(copy_at(first, 0, 990, true));
  removal.add(copy_at(second, 0, 1500, true));
  removal.add(copy_at(third, 0, 2995, true));
  removal.add(copy_at(fourth, 0, 3001, true));
  removal.resolve();
  const auto& removed = removal.commits();
  EXPECT(removed.size() == 4);
  if (removed.size() == 4) {
    EXPECT(removed[0].outcome == Outcome::kSent);
    EXPECT(removed[1].outcome == Outcome::kRemoved && removed[1].payload.empty());
    EXPECT(removed[3].outcome == Outcome::kNoSession);
  }
  EXPECT(removal.stimulus_errors().size() == 1);

  // reports after a good verdict
  config.sessions[5].installed = false;
  DedupModel reports(config);
  reports.add(copy_at(first, 0, 1000, true));
  reports.resolve();
  EXPECT(reports.commits().size() == 1 &&
         reports.commits()[0].outcome == Outcome::kNoSession);
}

// a takeover for another session joins its new queue after the failed
// copy's frame has ended, with a window of either order
void test_takeover_join() {
  BlockConfig config = make_config();
  config.sessions[6] = config.sessions[5];
  config.sessions[6].port = 0;
  Trigger moved = sample_trigger(500);
  Trigger wrong = moved;
  wrong.session_byte = 6;

  DedupModel model(config);
  model.add(copy_at(trigger_frame(config, wrong), 0, 1000, false));
  model.add(copy_at(trigger_frame(config, moved), 1, 1003, true));
  model.add(copy_at(trigger_frame(config, sample_trigger(501)), 1, 1014, true));
  model.add(copy_at(trigger_frame(config, sample_trigger(502)), 0, 1015, true));
  model.add(copy_at(trigger_frame(config, sample_trigger(503)), 0, 1021, true));
  model.resolve();
  EXPECT(model.stimulus_errors().empty());
  std::map<uint64_t, QueueJoin> joins;
  for (const Commit& commit : model.commits()) joins[commit.id] = commit.queue;
  EXPECT(joins.size() == 4 && model.commits().front().id == 501 &&
         model.commits().back().id == 503);
  const QueueJoin& join = joins[500];
  EXPECT(join.moved && join.anchor == 1008 && join.earliest == 1015 && join.latest == 1020);
  EXPECT(!may_overtake(join, joins[501]));
  EXPECT(may_overtake(join, joins[502]) && may_overtake(joins[502], join));
  EXPECT(!may_overtake(joins[503], join) && !may_overtake(joins[503], joins[502]));

  // the same session keeps the place of the first copy
  DedupModel same(config);
  same.add(copy_at(trigger_frame(config, moved), 0, 1000, false));
  same.add(copy_at(trigger_frame(config, moved), 1, 1003, true));
  same.resolve();
  EXPECT(same.commits().size() == 1 && !same.commits()[0].queue.moved &&
         same.commits()[0].queue.earliest == 1000);

  // a standby that arrives after the failed frame's end anchors the decision
  DedupModel late(config);
  late.add(copy_at(trigger_frame(config, wrong), 0, 2000, false));
  late.add(copy_at(trigger_frame(config, moved), 1, 2010, true));
  late.resolve();
  EXPECT(late.commits().size() == 1 && late.commits()[0].queue.moved &&
         late.commits()[0].queue.anchor == 2010 && late.commits()[0].queue.earliest == 2010 &&
         late.commits()[0].queue.latest == 2022);

  // a frame that runs on ends at its longest allowed length
  FeedCopy endless = copy_at(trigger_frame(config, wrong), 0, 3000, false);
  endless.end_cycle = 3600;
  EXPECT(frame_end_cycle(endless) == endless.start_cycle + (8 + 14 + 64 + 4) / 4);

  // two takeovers keep the order of their ends only when seven or more apart
  QueueJoin first{2007, 2012, true, 2000};
  QueueJoin near{2013, 2018, true, 2006};
  QueueJoin far{2014, 2019, true, 2007};
  EXPECT(may_overtake(near, first) && !may_overtake(far, first));
}

// exact lookups of one bucket pair, and copies sampled around a close
void test_tables() {
  std::vector<uint64_t> rows;
  for (int b = 0; b < kExactBanks; b++) {
    for (int j = 0; j < kExactHashBits; j++) rows.push_back(kExactRows[b][j]);
  }
  std::vector<uint64_t> basis = gf2_null_space(rows);
  uint64_t probe = 0x0123456789ABCDEFull;
  DedupTables tables;
  for (int i = 0; i < 8; i++) EXPECT(tables.insert(probe ^ basis[i]));
  EXPECT(tables.lookup(probe) == ExactResult::kFull);
  EXPECT(tables.lookup(probe ^ basis[3]) == ExactResult::kDuplicate);
  tables.close();
  EXPECT(!tables.insert(probe ^ basis[8]));
  EXPECT(tables.lookup(probe) == ExactResult::kPossibleDuplicate);
  EXPECT(tables.lookup(probe ^ basis[3]) == ExactResult::kDuplicate);
  tables.close();
  EXPECT(tables.lookup(probe) == ExactResult::kPossibleDuplicate);
  EXPECT(tables.lookup(probe ^ basis[3]) == ExactResult::kPossibleDuplicate);
  EXPECT(tables.insert(probe ^ basis[9]));
  tables.close();
  EXPECT(tables.lookup(probe) == ExactResult::kNew);

  // copies of IDs recorded before the close at 3000, late around the one at 6000
  BlockConfig config = make_config();
  auto late_fates = [&](const std::vector<std::pair<int, uint64_t>>& placed) {
    DedupModel model(config);
    model.close_margin = 0;
    model.closes = {3000, 6000};
    std::vector<int> late;
    for (size_t i = 0; i < placed.size(); i++) {
      Bytes frame = trigger_frame(config, sample_trigger(500 + i));
      model.add(copy_at(frame, 0, 1000 + 100 * i, true));
      late.push_back(model.add(copy_at(frame, placed[i].first, placed[i].second, true)));
    }
    model.resolve();
    EXPECT(model.stimulus_errors().empty());
    std::vector<CopyFate> fates;
    for (int index : late) fates.push_back(model.results()[index].fate);
    return fates;
  };
  std::vector<CopyFate> alone = late_fates({{0, 5997}, {1, 5998}});
  EXPECT(alone[0] == CopyFate::kDuplicate && alone[1] == CopyFate::kWinner);
  alone = late_fates({{0, 5998}, {1, 5997}});
  EXPECT(alone[0] == CopyFate::kWinner && alone[1] == CopyFate::kDuplicate);
  std::vector<CopyFate> behind = late_fates({{0, 5997}, {1, 5997}});
  EXPECT(behind[0] == CopyFate::kDuplicate && behind[1] == CopyFate::kWinner);
  behind = late_fates({{0, 5996}, {1, 5996}});
  EXPECT(behind[0] == CopyFate::kDuplicate && behind[1] == CopyFate::kDuplicate);
}

void test_order_frame(PcapWriter& pcap) {
  BlockConfig config = make_config();
  OrderFields fields;
  fields.session = 5;
  fields.seq = 0xFFFFFFF0u;
  fields.ack = 1000;
  fields.window = 8192;
  fields.payload = apply_template(config.templates[7], sample_trigger(9));
  Bytes frame = build_order_frame(config, fields);
  EXPECT(frame.size() == 18 + 20 + 20 + 33 + 4);

  ParsedFrame parsed = parse_frame(frame);
  EXPECT(parsed.fcs_ok && parsed.ip_checksum_ok && parsed.is_tcp &&
         parsed.l4_checksum_ok);
  EXPECT(parsed.packet.eth.vlan && parsed.packet.eth.tci == ((5 << 13) | 0x123));
  EXPECT(parsed.packet.ip.flags_fragment == 0x4000 &&
         parsed.packet.ip.identification == 0);
  EXPECT(parsed.packet.tcp.flags == (kTcpAck | kTcpPsh));
  EXPECT(parsed.packet.payload == fields.payload);
  EXPECT(find_session(config, 1, parsed.packet) < 0);
  pcap.write(1000, frame);

  // one payload byte pads to the minimum frame
  fields.payload = {0x5A};
  config.sessions[5].port = 0;
  frame = build_order_frame(config, fields);
  EXPECT(frame.size() == kMinFrameBytes);
  parsed = parse_frame(frame);
  EXPECT(parsed.fcs_ok && parsed.l4_checksum_ok && parsed.packet.payload.size() == 1);
  pcap.write(2000, frame);

  fields.payload.clear();
  fields.flags = kTcpAck;
  pcap.write(3000, build_order_frame(config, fields));

  // a peer frame maps back to its session
  Packet reply;
  reply.eth.destination = config.ports[0].local_mac;
  reply.eth.source = config.ports[0].next_hop_mac;
  reply.ip.protocol = kProtocolTcp;
  reply.ip.source = config.sessions[5].remote_ip;
  reply.ip.destination = config.ports[0].local_ip;
  reply.tcp.source_port = 9000;
  reply.tcp.destination_port = 40000;
  reply.payload = {1, 2, 3};
  Bytes reply_frame = build_frame(reply);
  EXPECT(find_session(config, 0, parse_frame(reply_frame).packet) == 5);
  pcap.write(4000, reply_frame);
  pcap.write(5000, trigger_frame(config, sample_trigger(77)));
  Trigger tail = sample_trigger(78);
  tail.trail.assign(17, 0x3C);
  pcap.write(6000, trigger_frame(config, tail, true));
}

void test_session() {
  SessionConfig config;
  config.snd_una = 0xFFFFFF00u;
  config.snd_nxt = 0xFFFFFF00u;
  config.snd_wnd_raw = 1000;
  config.snd_wscale = 2;
  config.rcv_nxt = 0xFFFFFFFEu;
  config.rcv_wnd_raw = 100;
  SessionModel session(config);
  EXPECT(session.snd_wnd == 4000);
  session.snd_nxt += 0x200;
  EXPECT(session.snd_nxt == 0x100);

  TcpFields tcp;
  tcp.flags = kTcpAck;
  tcp.seq = 0xFFFFFFFEu;
  tcp.ack = 0xFFFFFF80u;
  tcp.window = 500;
  Bytes data = {1, 2, 3, 4};
  SegmentAction action = session.receive(tcp, data);
  EXPECT(action.accepted && action.delivered == data && !action.duplicate_ack);
  EXPECT(session.rcv_nxt == 2 && session.snd_una == 0xFFFFFF80u);
  EXPECT(session.snd_wnd == 2000);

  // retransmitted front is trimmed
  Bytes more = {3, 4, 5, 6};
  tcp.seq = 0;
  action = session.receive(tcp, more);
  EXPECT(action.accepted && action.trimmed && action.delivered_seq == 2 &&
         action.delivered == Bytes({5, 6}));

  tcp.seq = 10;
  action = session.receive(tcp, more);
  EXPECT(action.out_of_order && action.duplicate_ack && !action.accepted);

  tcp.seq = 0;
  action = session.receive(tcp, more);
  EXPECT(action.out_of_order && action.duplicate_ack);

  // acknowledgment of data never sent drops the whole segment
  tcp.seq = 4;
  tcp.ack = 0x101;
  action = session.receive(tcp, more);
  EXPECT(action.ack_ahead && !action.accepted && session.rcv_nxt == 4);

  // an old segment cannot reopen the window
  tcp.ack = 0x100;
  tcp.seq = 10;
  tcp.window = 0;
  session.receive(tcp, {});
  EXPECT(session.snd_wnd == 0 && session.snd_una == 0x100);
  tcp.seq = 4;
  tcp.window = 900;
  session.receive(tcp, {});
  EXPECT(session.snd_wnd == 0);

  // an overtaken update and an advance without an update keep the right edge
  SessionModel edge(config);
  edge.snd_nxt = config.snd_una + 3000;
  TcpFields update;
  update.flags = kTcpAck;
  update.seq = config.rcv_nxt + 5;
  update.ack = config.snd_una + 1000;
  update.window = 800;
  action = edge.receive(update, {});
  uint32_t right = edge.snd_una + edge.snd_wnd;
  EXPECT(edge.snd_wnd == 3200 && !action.window_back);
  update.window = 700;
  edge.receive(update, {});
  EXPECT(edge.snd_wnd == 3200 && edge.snd_una + edge.snd_wnd == right);
  update.seq = config.rcv_nxt + 1;
  update.ack = config.snd_una + 2000;
  update.window = 900;
  edge.receive(update, {});
  EXPECT(edge.snd_una == config.snd_una + 2000 && edge.snd_una + edge.snd_wnd == right);
  update.ack = config.snd_una + 3000;
  update.window = 0;
  edge.receive(update, {});
  EXPECT(edge.snd_una == config.snd_una + 3000 && edge.snd_wnd == 1200);
  update.seq = config.rcv_nxt + 6;
  action = edge.receive(update, {});
  EXPECT(edge.snd_wnd == 0 && action.window_back && edge.window_back == 1);

  // a segment without ACK carries nothing
  tcp.flags = kTcpPsh;
  tcp.seq = 4;
  action = session.receive(tcp, more);
  EXPECT(action.dropped && !action.accepted && session.rcv_nxt == 4);

  // duplicates as RFC 5681 counts them
  SessionModel sender(config);
  sender.snd_nxt = 0xFFFFFF40u;
  TcpFields ack;
  ack.seq = config.rcv_nxt;
  ack.ack = config.snd_una;
  ack.window = 1000;
  sender.receive(ack, {});
  sender.receive(ack, {});
  EXPECT(sender.duplicate_acks == 2);
  sender.receive(ack, {9});
  EXPECT(sender.duplicate_acks == 2);

  // RST outside the window is ignored, inside it halts
  tcp.flags = kTcpRst;
  tcp.seq = 4 + 100;
  action = session.receive(tcp, {});
  EXPECT(action.dropped && action.event == SessionEvent::kNone && !session.halted);
  tcp.seq = 4 + 99;
  action = session.receive(tcp, {});
  EXPECT(action.event == SessionEvent::kRst && session.halted);

  // FIN at rcv_nxt takes one sequence number
  SessionModel closing(config);
  TcpFields fin;
  fin.flags = kTcpAck | kTcpFin;
  fin.seq = config.rcv_nxt;
  fin.ack = config.snd_una;
  action = closing.receive(fin, {7, 7});
  EXPECT(action.accepted && action.event == SessionEvent::kFin &&
         closing.rcv_nxt == config.rcv_nxt + 3);
}

// raw store and receive buffer admission, counted by hand
void test_stores() {
  EXPECT(raw_store_kept(std::vector<size_t>(33, 60)) == 32);
  EXPECT(raw_store_kept(std::vector<size_t>(32, 64)) == 32);
  EXPECT(raw_store_kept(std::vector<size_t>(21, 100)) == 20);
  EXPECT(raw_store_kept({61, 2044}) == 1);
  EXPECT(raw_store_kept({2048}) == 1);
  EXPECT(raw_store_kept({2049, 4}) == 0);
  // the frame that did not fit filled the store, so a short one after it is dropped too
  EXPECT(raw_store_kept({1600, 500, 4}) == 1);

  EXPECT(rx_buffer_taken(std::vector<size_t>(20, 64), 16) == 16);
  EXPECT(rx_buffer_taken({1522, 1522, 1522}, 0) == 2);
  // a refused frame takes no words, but the buffer stays above the limit
  EXPECT(rx_buffer_taken({1522, 1522, 64}, 0) == 2);
  EXPECT(rx_buffer_taken({1522, 64}, 261) == 2);
  EXPECT(rx_buffer_taken({1522, 64}, 262) == 1);
  EXPECT(rx_buffer_taken({64}, 643) == 0);

  // a bad frame taken at exactly the limit leaves room for the longest good one
  std::vector<bool> admits = rx_buffer_admits({2000, 1522, 64}, {false, true, true}, 642);
  EXPECT(admits == std::vector<bool>({true, true, false}));
  admits = rx_buffer_admits({64}, {true}, 643);
  EXPECT(admits == std::vector<bool>({false}));
}

// longest good frame on an order port
void test_order_length() {
  EXPECT(order_frame_good(true, 1522, {}));
  EXPECT(!order_frame_good(true, 1523, {}));
  EXPECT(!order_frame_good(true, 2000, {}));
  EXPECT(order_frame_good(true, 64, {}));
  EXPECT(!order_frame_good(true, 63, {}));
  EXPECT(!order_frame_good(false, 100, {}));
  LineFlags line;
  line.never_ends = true;
  EXPECT(!order_frame_good(true, 100, line));
}


// risk check: a buy template with quantity in slot 0 and price in slot 1
TemplateConfig risk_template(int quantity_width, int price_width) {
  TemplateConfig tpl;
  tpl.enabled = true;
  tpl.payload.assign(24, 0);
  tpl.slot_count = 3;
  tpl.slots[0] = {0, static_cast<uint8_t>(quantity_width)};
  tpl.slots[1] = {8, static_cast<uint8_t>(price_width)};
  tpl.slots[2] = {16, 8};
  return tpl;
}

Trigger risk_trigger(uint64_t quantity, uint64_t price, int count = 2) {
  Trigger trigger;
  trigger.patch_count = static_cast<uint8_t>(count);
  trigger.patches[0] = quantity;
  trigger.patches[1] = price;
  trigger.patches[2] = 0x1122334455667788ull;
  return trigger;
}

RiskDescriptor buy_descriptor() {
  RiskDescriptor descriptor;
  descriptor.risk_class = RiskClass::kBuy;
  descriptor.quantity_slot = 0;
  descriptor.price_slot = 1;
  descriptor.price_min = 100;
  descriptor.price_max = 200;
  return descriptor;
}

RiskLimits open_limits() {
  RiskLimits limits;
  limits.order_quantity = 50;
  limits.order_notional = 5000;
  limits.open_buy = 120;
  limits.open_sell = 80;
  limits.open_notional = 20000;
  return limits;
}

void test_risk_values() {
  RiskDescriptor descriptor = buy_descriptor();

  // low width bytes, big-endian as written into the payload
  RiskValues values = risk_values(risk_template(2, 4), descriptor, risk_trigger(0xABCD0012, 0xFF000096));
  EXPECT(!values.missing && !values.out_of_range);
  EXPECT(values.quantity == 0x12 && values.price == 0xFF000096u);
  EXPECT(values.notional == 0x12ull * 0xFF000096ull);

  // a width of 8 with a byte above the low four is out of range
  values = risk_values(risk_template(8, 4), descriptor, risk_trigger(0x100000000ull, 150));
  EXPECT(values.out_of_range);
  values = risk_values(risk_template(8, 8), descriptor, risk_trigger(0xFFFFFFFFull, 0xFFFFFFFFull));
  EXPECT(!values.out_of_range && values.notional == 0xFFFFFFFE00000001ull);
  values = risk_values(risk_template(5, 4), descriptor, risk_trigger(0x0100000000ull, 150));
  EXPECT(values.out_of_range);

  // a slot at or above the patch count is missing
  values = risk_values(risk_template(4, 4), descriptor, risk_trigger(5, 150, 1));
  EXPECT(values.missing);
  values = risk_values(risk_template(4, 4), descriptor, risk_trigger(5, 150, 0));
  EXPECT(values.missing);

  // both values from one slot
  RiskDescriptor same = descriptor;
  same.price_slot = 0;
  values = risk_values(risk_template(2, 4), same, risk_trigger(150, 7, 1));
  EXPECT(!values.missing && values.quantity == 150 && values.price == 150 && values.notional == 22500);
}

void test_risk_reasons() {
  RiskDescriptor descriptor = buy_descriptor();
  RiskLimits limits = open_limits();
  RiskExposure exposure;
  auto reason = [&](uint32_t quantity, uint32_t price, bool kill = false) {
    RiskValues values;
    values.quantity = quantity;
    values.price = price;
    values.notional = static_cast<uint64_t>(quantity) * price;
    return risk_reason(descriptor, values, limits, exposure, kill);
  };

  // each limit: equal passes, one more fails
  EXPECT(reason(10, 100) == RiskReason::kNone);
  EXPECT(reason(10, 99) == RiskReason::kBand);
  EXPECT(reason(10, 200) == RiskReason::kNone);
  EXPECT(reason(10, 201) == RiskReason::kBand);
  EXPECT(reason(25, 200) == RiskReason::kNone);
  limits.order_notional = 10000;
  EXPECT(reason(50, 200) == RiskReason::kNone);
  EXPECT(reason(51, 100) == RiskReason::kOrderQuantity);
  limits.order_notional = 4999;
  EXPECT(reason(25, 200) == RiskReason::kOrderNotional);
  limits = open_limits();
  exposure.buy = 70;
  EXPECT(reason(50, 100) == RiskReason::kNone);
  exposure.buy = 71;
  EXPECT(reason(50, 100) == RiskReason::kOpenQuantity);
  exposure.buy = 0;
  exposure.notional = 15000;
  EXPECT(reason(50, 100) == RiskReason::kNone);
  exposure.notional = 15001;
  EXPECT(reason(50, 100) == RiskReason::kOpenNotional);

  // precedence
  EXPECT(reason(60, 300, true) == RiskReason::kKill);
  exposure.buy = 200;
  EXPECT(reason(60, 300) == RiskReason::kBand);
  EXPECT(reason(60, 150) == RiskReason::kOrderQuantity);
  EXPECT(reason(40, 150) == RiskReason::kOrderNotional);

  // a counter above its limit rejects even a zero quantity
  descriptor.price_min = 0;
  EXPECT(reason(0, 150) == RiskReason::kOpenQuantity);
  exposure.buy = 0;
  exposure.notional = 20001;
  EXPECT(reason(0, 150) == RiskReason::kOpenNotional);

  // an inverted band rejects every order
  descriptor.price_min = 201;
  exposure = {};
  EXPECT(reason(1, 200) == RiskReason::kBand && reason(1, 201) == RiskReason::kBand);

  // a sell template counts against the sell side only
  descriptor = buy_descriptor();
  descriptor.risk_class = RiskClass::kSell;
  exposure.buy = 1000;
  EXPECT(reason(50, 100) == RiskReason::kNone);
  exposure = {};
  exposure.sell = 30;
  EXPECT(reason(50, 100) == RiskReason::kNone);
  exposure.sell = 31;
  EXPECT(reason(50, 100) == RiskReason::kOpenQuantity);

  // sums at full width never wrap
  descriptor = buy_descriptor();
  descriptor.price_max = 0xFFFFFFFFu;
  limits.order_quantity = 0xFFFFFFFFu;
  limits.order_notional = ~0ull;
  limits.open_buy = 0xFFFFFFFFu;
  limits.open_notional = ~0ull;
  exposure = {};
  exposure.buy = 0xFFFFFFFFu;
  EXPECT(reason(1, 100) == RiskReason::kOpenQuantity);
  exposure.buy = 0;
  EXPECT(reason(0xFFFFFFFFu, 0xFFFFFFFFu) == RiskReason::kNone);
  exposure.notional = 0x1FFFFFFFEull;
  EXPECT(reason(0xFFFFFFFFu, 0xFFFFFFFFu) == RiskReason::kNone);
  exposure.notional = 0x1FFFFFFFFull;
  EXPECT(reason(0xFFFFFFFFu, 0xFFFFFFFFu) == RiskReason::kOpenNotional);
  EXPECT(reason(0, 0xFFFFFFFFu) == RiskReason::kNone);

  // limits all zero after reset reject any nonzero quantity
  limits = RiskLimits{};
  exposure = {};
  descriptor.price_min = 0;
  EXPECT(reason(0, 0) == RiskReason::kNone);
  EXPECT(reason(1, 0) == RiskReason::kOrderQuantity);
}

void test_risk_commands() {
  EXPECT(risk_command_word(RiskOp::kAdjust, 5, 2) == 0x2305u);
  EXPECT(risk_command_word(RiskOp::kCommitDescriptor, 127) == 0x017Fu);
  EXPECT(risk_command_accepted(risk_command_word(RiskOp::kCommitLimits, 63), RiskClass::kBuy, true));
  EXPECT(!risk_command_accepted(risk_command_word(RiskOp::kCommitLimits, 64), RiskClass::kBuy, false));
  EXPECT(risk_command_accepted(risk_command_word(RiskOp::kCommitDescriptor, 100), RiskClass::kSell, false));
  EXPECT(!risk_command_accepted(risk_command_word(RiskOp::kCommitDescriptor, 100),
                                static_cast<RiskClass>(3), false));
  EXPECT(!risk_command_accepted(risk_command_word(RiskOp::kWriteExposure, 3), RiskClass::kExempt, true));
  EXPECT(risk_command_accepted(risk_command_word(RiskOp::kWriteExposure, 3), RiskClass::kExempt, false));
  EXPECT(!risk_command_accepted(risk_command_word(RiskOp::kAdjust, 3, 3), RiskClass::kExempt, false));
  EXPECT(!risk_command_accepted(0x400u | 3, RiskClass::kExempt, false));
  EXPECT(!risk_command_accepted(0x700u, RiskClass::kExempt, false));
  RiskDescriptor descriptor = buy_descriptor();
  descriptor.risk_class = RiskClass::kSell;
  descriptor.quantity_slot = 2;
  descriptor.price_slot = 3;
  EXPECT(risk_class_word(descriptor) == 0x322u);
}

void test_risk_state() {
  RiskState state;
  TemplateConfig tpl = risk_template(4, 4);
  state.descriptors[9] = buy_descriptor();
  state.limits[3] = open_limits();

  // exempt templates are never checked
  RiskVerdict verdict = state.evaluate(3, tpl, 8, risk_trigger(1000, 1));
  EXPECT(!verdict.checked && verdict.pass && !verdict.added);
  state.count(verdict);
  EXPECT(state.stats[kRiskStatChecks] == 0);
  state.kill_all = true;
  EXPECT(state.evaluate(3, tpl, 8, risk_trigger(1000, 1)).pass);
  verdict = state.evaluate(3, tpl, 9, risk_trigger(10, 150));
  EXPECT(verdict.checked && !verdict.pass && verdict.reason == RiskReason::kKill && !verdict.added);
  EXPECT(verdict.quantity == 0 && verdict.notional == 0);
  state.count(verdict);
  EXPECT(state.stats[kRiskStatChecks] == 1 && state.stats[1] == 1 && state.rejects[3] == 1);
  state.kill_all = false;

  // grow, shrink by exactly the amounts added
  verdict = state.evaluate(3, tpl, 9, risk_trigger(10, 150));
  EXPECT(verdict.pass && verdict.added && !verdict.sell && verdict.quantity == 10 &&
         verdict.notional == 1500);
  state.count(verdict);
  state.grow(verdict);
  EXPECT(state.exposure[3].buy == 10 && state.exposure[3].notional == 1500);
  state.adjust(3, RiskCounter::kOpenBuy, 4);
  state.shrink(verdict);
  EXPECT(state.exposure[3].buy == 0 && state.exposure[3].notional == 0);
  EXPECT(state.stats[kRiskStatChecks] == 2 && state.rejects[3] == 1);

  // adjusts saturate, and an amount above 32 bits clears a quantity counter
  state.exposure[3] = {0xFFFFFFFFu, 7, 9};
  state.adjust(3, RiskCounter::kOpenBuy, 0x100000000ull);
  state.adjust(3, RiskCounter::kOpenSell, 8);
  state.adjust(3, RiskCounter::kOpenNotional, 5);
  EXPECT(state.exposure[3].buy == 0 && state.exposure[3].sell == 0 && state.exposure[3].notional == 4);
}

// the adjust cycle A against a check picked in P, from the visibility table
void test_risk_visibility() {
  TemplateConfig tpl = risk_template(4, 4);
  const uint64_t pick = 1000;
  for (int64_t offset = -3; offset <= 10; offset++) {
    // counter at its limit: the check passes only if it sees the adjust
    RiskTimeline timeline;
    timeline.commit_descriptor(10, 9, buy_descriptor());
    timeline.commit_limits(10, 3, open_limits());
    timeline.write_exposure(10, 3, {120, 0, 0});
    timeline.adjust(pick + offset, 3, RiskCounter::kOpenBuy, 10);
    int check = timeline.check(pick, 3, 9, tpl, risk_trigger(10, 100));
    timeline.run();
    const RiskVerdict& verdict = timeline.verdict(check);
    if (offset <= 0) {
      EXPECT(verdict.pass && timeline.state().exposure[3].buy == 120);
    } else {
      EXPECT(!verdict.pass && verdict.reason == RiskReason::kOpenQuantity);
      EXPECT(timeline.state().exposure[3].buy == 110);
    }

    // an adjust larger than the counter: only the order of adjust and grow matters
    RiskTimeline order;
    order.commit_descriptor(10, 9, buy_descriptor());
    order.commit_limits(10, 3, open_limits());
    order.write_exposure(10, 3, {5, 0, 0});
    order.adjust(pick + offset, 3, RiskCounter::kOpenBuy, 20);
    order.check(pick, 3, 9, tpl, risk_trigger(10, 100));
    order.run();
    uint32_t expected = offset <= static_cast<int64_t>(kRiskVerdictCycles) ? 10 : 0;
    EXPECT(order.state().exposure[3].buy == expected);
    EXPECT(order.errors().empty());

    // the grow lands in P + 7
    RiskState during = order.state_at(pick + kRiskVerdictCycles - 1);
    RiskState after = order.state_at(pick + kRiskVerdictCycles);
    EXPECT(during.stats[kRiskStatChecks] == 0 && after.stats[kRiskStatChecks] == 1);
  }

  // a limit commit in the pick cycle is seen, one a cycle later is not
  for (int64_t offset = -1; offset <= 1; offset++) {
    RiskTimeline timeline;
    timeline.commit_descriptor(10, 9, buy_descriptor());
    timeline.commit_limits(10, 3, open_limits());
    RiskLimits cut = open_limits();
    cut.order_quantity = 9;
    timeline.commit_limits(pick + offset, 3, cut);
    int check = timeline.check(pick, 3, 9, tpl, risk_trigger(10, 100));
    timeline.run();
    EXPECT(timeline.verdict(check).pass == (offset > 0));
    // a cut after the read keeps the grow the check allowed
    EXPECT(timeline.state().exposure[3].buy == (offset > 0 ? 10u : 0u));
  }

  // kill written in the pick cycle is seen
  RiskTimeline kill;
  kill.commit_descriptor(10, 9, buy_descriptor());
  kill.commit_limits(10, 3, open_limits());
  kill.set_kill_all(pick, true);
  int killed = kill.check(pick, 3, 9, tpl, risk_trigger(10, 100));
  kill.set_kill_all(pick + 1, false);
  int free = kill.check(pick + 1, 4, 9, tpl, risk_trigger(10, 100));
  kill.run();
  EXPECT(kill.verdict(killed).reason == RiskReason::kKill);
  EXPECT(kill.verdict(free).reason == RiskReason::kOrderQuantity);
}

// orders of one session in sequence, with a rollback between them
void test_risk_sequence() {
  TemplateConfig tpl = risk_template(4, 4);
  RiskTimeline timeline;
  timeline.commit_descriptor(1, 9, buy_descriptor());
  timeline.commit_limits(1, 3, open_limits());

  // the next check of the session sees the grow of the last one in its verdict cycle
  int first = timeline.check(100, 3, 9, tpl, risk_trigger(50, 100));
  int second = timeline.check(107, 3, 9, tpl, risk_trigger(50, 100));
  int third = timeline.check(114, 3, 9, tpl, risk_trigger(50, 100));
  timeline.rollback(130, second);
  int fourth = timeline.check(131, 3, 9, tpl, risk_trigger(50, 100));
  timeline.run();
  EXPECT(timeline.verdict(first).pass && timeline.verdict(second).pass);
  EXPECT(timeline.verdict(third).reason == RiskReason::kOpenQuantity);
  EXPECT(timeline.verdict(fourth).pass);
  EXPECT(timeline.state().exposure[3].buy == 100 && timeline.state().exposure[3].notional == 10000);
  EXPECT(timeline.state().stats[kRiskStatChecks] == 4 && timeline.state().stats[6] == 1);
  EXPECT(timeline.state().rejects[3] == 1 && timeline.errors().empty());

  // the rollback of a reject takes nothing off
  timeline.rollback(200, third);
  timeline.run();
  EXPECT(timeline.state().exposure[3].buy == 100);

  // a rollback before its verdict is a harness error
  timeline.rollback(105, first);
  timeline.run();
  EXPECT(timeline.errors().size() == 1);

  // the shrink of a frame after the host took its amounts off saturates
  RiskTimeline taken;
  taken.commit_descriptor(1, 9, buy_descriptor());
  taken.commit_limits(1, 3, open_limits());
  int order = taken.check(100, 3, 9, tpl, risk_trigger(50, 100));
  taken.adjust(120, 3, RiskCounter::kOpenBuy, 45);
  taken.adjust(120, 3, RiskCounter::kOpenNotional, 6000);
  taken.rollback(121, order);
  taken.run();
  EXPECT(taken.state().exposure[3] == RiskExposure{});
}

// INFO bits 14:12 of the two reports
void test_risk_reports() {
  Bytes body;
  put_word_le(body, 0x01020304);
  put_word_le(body, 0x05060708);
  put_word_le(body, 11 | (6u << 12));
  for (int i = 0; i < 5; i++) put_word_le(body, 0);
  TriggerReport report;
  EXPECT(parse_trigger_report(decode_record(encode_record(RecordType::kTriggerFull, 5, body)), report));
  EXPECT(report.outcome == Outcome::kRisk && report.risk_reason == 6 && report.session == 5);

  Bytes abort;
  put_word_le(abort, 0);
  put_word_le(abort, 9);
  put_word_le(abort, static_cast<uint32_t>(kAbortRisk) | (1u << 9) | (3u << 12));
  for (int i = 0; i < 3; i++) put_word_le(abort, 0);
  AbortReport aborted;
  EXPECT(parse_abort_report(decode_record(encode_record(RecordType::kAbort, 2, abort)), aborted));
  EXPECT(aborted.reason == kAbortRisk && aborted.risk_reason == 3 && aborted.port == 1);
}

// the retire order of one trigger's outcomes
void test_outcome_order() {
  const Outcome order[] = {Outcome::kMalformed, Outcome::kRemoved,          Outcome::kNoSession,
                           Outcome::kClosing,   Outcome::kTemplateDisabled, Outcome::kRisk,
                           Outcome::kStale};
  for (size_t i = 0; i < 7; i++) {
    EXPECT(first_outcome(order[i], Outcome::kSent) == order[i]);
    EXPECT(first_outcome(Outcome::kSent, order[i]) == order[i]);
    for (size_t j = i + 1; j < 7; j++) {
      EXPECT(first_outcome(order[i], order[j]) == order[i]);
      EXPECT(first_outcome(order[j], order[i]) == order[i]);
    }
    EXPECT(first_outcome(order[i], Outcome::kBacklog) == order[i]);
  }
  EXPECT(first_outcome(Outcome::kSent, Outcome::kBacklog) == Outcome::kBacklog);
  EXPECT(first_outcome(Outcome::kSent, Outcome::kSent) == Outcome::kSent);
}

// block cap against the largest segment of a session
void test_install_refusal() {
  EXPECT(segment_blocks(1) == 1);
  EXPECT(segment_blocks(48) == 1);
  EXPECT(segment_blocks(49) == 2);
  EXPECT(segment_blocks(256) == 5);
  EXPECT(segment_blocks(1460) == 24);
  SessionConfig session;
  session.mss = 1460;
  session.token_burst = 1;
  session.rto_init = 1;
  session.rto_max = 1;
  session.retry_limit = 1;
  session.entry_cap = static_cast<uint8_t>(kNumEntries);
  session.block_cap = 24;
  EXPECT(!install_refused(session));
  session.block_cap = 23;
  EXPECT(install_refused(session));
  session.block_cap = static_cast<uint16_t>(kNumBlocks);
  EXPECT(!install_refused(session));
  session.block_cap = static_cast<uint16_t>(kNumBlocks + 1);
  EXPECT(install_refused(session));
  session.block_cap = 2049;
  EXPECT(install_refused(session));
  session.block_cap = 24;
  session.entry_cap = static_cast<uint8_t>(kNumEntries + 1);
  EXPECT(install_refused(session));
  session.entry_cap = 65;
  EXPECT(install_refused(session));
  session.entry_cap = static_cast<uint8_t>(kNumEntries);
  session.mss = 256;
  for (int cap = 0; cap <= 4; cap++) {
    session.block_cap = static_cast<uint16_t>(cap);
    EXPECT(install_refused(session));
  }
  session.block_cap = 5;
  EXPECT(!install_refused(session));
  session.mss = 255;
  EXPECT(install_refused(session));
}

}  // namespace

int main(int argc, char** argv) {
  std::string folder = argc > 1 ? argv[1] : ".";
  PcapWriter pcap;
  if (!pcap.open(folder + "/model_frames.pcap")) {
    std::printf("FAIL cannot write %s/model_frames.pcap\n", folder.c_str());
    return 1;
  }
  test_vectors();
  test_template();
  test_classify();
  test_dedup();
  test_takeover_join();
  test_tables();
  test_order_frame(pcap);
  test_session();
  test_stores();
  test_order_length();
  test_risk_values();
  test_risk_reasons();
  test_risk_commands();
  test_risk_state();
  test_risk_visibility();
  test_risk_sequence();
  test_risk_reports();
  test_outcome_order();
  test_install_refusal();
  pcap.close();
  std::printf("model self-check: %d checks, %d failed\n", checks, failures);
  std::printf("%s\n", failures == 0 && checks > 0 ? "PASS" : "FAIL");
  return failures == 0 ? 0 : 1;
}
