#include "toptest.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <set>

#include "regs.h"

namespace tb {

using gsk::Bytes;

gsk::SessionConfig TopTest::session_defaults(int session, int port) {
  gsk::SessionConfig config;
  config.installed = true;
  config.port = port;
  config.local_port = static_cast<uint16_t>(40000 + session);
  config.remote_ip = 0x0A000064u + (static_cast<uint32_t>(port) << 8) + (session % 5);
  config.remote_port = static_cast<uint16_t>(9000 + 3 * session);
  uint32_t iss = static_cast<uint32_t>(env.random());
  config.snd_una = iss;
  config.snd_nxt = iss;
  config.snd_wnd_raw = 0xFFFF;
  config.snd_wscale = 4;
  config.rcv_nxt = static_cast<uint32_t>(env.random());
  config.rcv_wnd_raw = static_cast<uint16_t>(8192 + 16 * session);
  config.rcv_wscale = 2;
  config.mss = 1460;
  config.token_rate = 255;
  config.token_burst = 255;
  config.deadline = 0;
  config.rto_init = 64;
  config.rto_max = 1024;
  config.retry_limit = 8;
  config.entry_cap = gsk::kNumEntries;
  config.block_cap = gsk::kNumBlocks;
  return config;
}

void TopTest::set_template(int tpl, int length, std::vector<gsk::SlotConfig> slots) {
  gsk::TemplateConfig& config = env.config.templates[tpl];
  config.enabled = true;
  config.payload.resize(length);
  for (int i = 0; i < length; i++) config.payload[i] = static_cast<uint8_t>(env.random());
  config.slot_count = static_cast<int>(slots.size());
  for (int k = 0; k < gsk::kNumSlots; k++) {
    config.slots[k] = k < config.slot_count ? slots[k] : gsk::SlotConfig{0, 0};
  }
  if (std::find(templates.begin(), templates.end(), tpl) == templates.end()) {
    templates.push_back(tpl);
  }
}

void TopTest::default_config(int count) {
  gsk::BlockConfig& config = env.config;
  config = gsk::BlockConfig{};
  config.enable = true;
  config.speculation = false;
  config.sent_reports = true;
  config.compact_reports = false;
  config.ip_ttl = 61;
  config.feed_vlan[0] = {false, true, 0x045};
  config.feed_vlan[1] = {true, false, 0x045};
  for (int p = 0; p < gsk::kNumPorts; p++) {
    gsk::PortConfig& port = config.ports[p];
    port.local_mac = gsk::mac_from_u64(0x02000000AA00ull + p);
    port.next_hop_mac = gsk::mac_from_u64(0x0600000BB000ull + p);
    port.local_ip = 0x0A000001u + (static_cast<uint32_t>(p) << 8);
  }
  config.ports[1].vlan_enable = true;
  config.ports[1].vlan_pcp = 3;
  config.ports[1].vlan_id = 0x123;

  groups = {0, 5, 17, 63};
  for (int g : groups) {
    config.groups[g].valid = true;
    config.groups[g].ip = 0xEF010001u + static_cast<uint32_t>(g);
    config.groups[g].udp_port = static_cast<uint16_t>(30000 + g);
  }

  templates.clear();
  set_template(0, 1, {});
  set_template(1, 32, {{3, 8}, {17, 4}});
  set_template(2, 100, {{1, 1}, {2, 2}, {9, 5}, {50, 8}});
  set_template(3, 256, {{0, 8}, {101, 3}, {255, 1}});
  set_template(4, 7, {{0, 7}});

  sessions.clear();
  for (int i = 0; i < count; i++) {
    int session = (i * 7 + 1) % gsk::kBuiltSessions;
    config.sessions[session] = session_defaults(session, i % 2);
    sessions.push_back(session);
  }
}

bool TopTest::program_after_reset() {
  if (!driver.wait_init()) return false;
  // the product build's register traffic stays as it was
  if (gsk::kLayoutSizes && !driver.expect_sizes()) return false;
  driver.program_globals();
  bool ok = true;
  for (int tpl : templates) ok &= driver.write_template(tpl, env.config.templates[tpl].enabled);
  for (int session : sessions) ok &= driver.install_session(session);
  return ok;
}

bool TopTest::bring_up() {
  env.apply_reset(4);
  bool ok = program_after_reset();
  copies_from_cycle = env.cycle;
  return ok;
}

gsk::Trigger TopTest::random_trigger(int session, int tpl) {
  gsk::Trigger trigger;
  trigger.id = (env.random() & 0xFFFFFFFF00000000ull) | id_counter++;
  if (session < 0) session = sessions[env.random() % sessions.size()];
  if (tpl < 0) tpl = templates[env.random() % templates.size()];
  trigger.session_byte = static_cast<uint8_t>(session);
  trigger.template_byte = static_cast<uint8_t>(tpl);
  int slots = env.config.templates[tpl].slot_count;
  trigger.patch_count = static_cast<uint8_t>(env.random() % (slots + 1));
  for (int k = 0; k < gsk::kNumSlots; k++) trigger.patches[k] = env.random();
  if (env.random() % 4 == 0) trigger.trail.resize(env.random() % 33);
  for (uint8_t& byte : trigger.trail) byte = static_cast<uint8_t>(env.random());
  return trigger;
}

Bytes TopTest::trigger_frame(int feed, const gsk::Trigger& trigger, int group,
                             bool zero_udp_checksum, int tagged) {
  if (group < 0) group = groups[trigger.id % groups.size()];
  const gsk::GroupConfig& config = env.config.groups[group];
  gsk::Packet packet;
  packet.eth.destination = gsk::multicast_mac(config.ip);
  packet.eth.source = gsk::mac_from_u64(0x0A0000F00000ull + feed);
  packet.eth.vlan = tagged < 0 ? env.config.feed_vlan[feed].tag_required : tagged != 0;
  packet.eth.tci = static_cast<uint16_t>((5 << 13) | env.config.feed_vlan[feed].vlan_id);
  packet.ip.source = 0x0A090901u + feed;
  packet.ip.destination = config.ip;
  packet.ip.protocol = gsk::kProtocolUdp;
  packet.ip.ttl = 32;
  packet.ip.flags_fragment = 0;
  packet.ip.identification = static_cast<uint16_t>(trigger.id);
  packet.udp.source_port = static_cast<uint16_t>(5000 + feed);
  packet.udp.destination_port = config.udp_port;
  packet.payload = gsk::encode_trigger(trigger);
  gsk::BuildOptions options;
  options.udp_checksum_zero = zero_udp_checksum;
  return gsk::build_frame(packet, options);
}

uint64_t TopTest::feeds_free() const {
  return std::max({env.feeds[0]->next_free(), env.feeds[1]->next_free(), env.cycle + 1});
}

int TopTest::send_one(int feed, const Bytes& frame, uint64_t earliest,
                      const LineFault& fault) {
  env.send_copy(feed, frame, earliest, fault);
  return static_cast<int>(env.sent_copies.size()) - 1;
}

namespace {

uint64_t header_offset(const Bytes& frame) {
  gsk::ParsedFrame parsed = gsk::parse_frame(frame);
  return (kPreambleBytes + parsed.l4_offset + 8 + 11) / 4;
}

}  // namespace

PairTiming TopTest::send_pair(const gsk::Trigger& trigger, int skew, const LineFault& fault_a,
                              const LineFault& fault_b, bool send_a, bool send_b,
                              uint64_t earliest) {
  PairTiming timing;
  Bytes frame_a = trigger_frame(0, trigger);
  Bytes frame_b = trigger_frame(1, trigger);
  uint64_t free_a = std::max({env.feeds[0]->next_free(), env.cycle + 1, earliest});
  uint64_t free_b = std::max({env.feeds[1]->next_free(), env.cycle + 1, earliest});
  int64_t offset = static_cast<int64_t>(header_offset(frame_a)) + skew -
                   static_cast<int64_t>(header_offset(frame_b));
  int64_t start_a = std::max<int64_t>(free_a, static_cast<int64_t>(free_b) - offset);
  int64_t start_b = start_a + offset;
  if (!send_b) start_a = free_a;
  if (!send_a) start_b = free_b;
  if (send_a) timing.index_a = send_one(0, frame_a, start_a, fault_a);
  if (send_b) timing.index_b = send_one(1, frame_b, start_b, fault_b);
  return timing;
}

void TopTest::run_until_quiet(uint64_t limit) { env.drain(limit); }

gsk::DedupModel& TopTest::model() {
  dedup = std::make_unique<gsk::DedupModel>(env.config);
  dedup->closes = generation_closes;
  dedup->close_margin = close_margin;
  dedup->outcome_override = outcome_override;
  dedup->duplicate_report = duplicate_report;
  dedup->removals = removals;
  for (const SentCopy& sent : env.sent_copies) {
    gsk::FeedCopy copy;
    copy.feed = sent.feed;
    copy.line = sent.line;
    copy.frame = sent.frame.bytes;
    if (sent.frame.fault.truncate_to >= 0) {
      copy.frame.resize(std::min<size_t>(copy.frame.size(), sent.frame.fault.truncate_to));
    }
    gsk::ParsedFrame parsed = gsk::parse_frame(sent.frame.bytes);
    size_t header = parsed.l4_offset + 8 + 11;
    size_t count = sent.frame.bytes.size() > header - 1 ? sent.frame.bytes[header - 1] : 0;
    size_t fields = header + 8 * std::min<size_t>(count, gsk::kNumSlots);
    copy.start_cycle = sent.frame.start_cycle;
    copy.header_cycle = sent.frame.byte_cycle(header);
    copy.fields_cycle = sent.frame.byte_cycle(fields);
    copy.end_cycle = sent.frame.end_cycle;
    const LineFault& fault = sent.frame.fault;
    if (fault.error_char_at >= 0) {
      copy.verdict_cycle = sent.frame.byte_cycle(fault.error_char_at);
    } else if (fault.bad_preamble) {
      copy.verdict_cycle = sent.frame.start_cycle + 1;
    } else if (fault.never_ends_bytes > 0 && parsed.ip_header_ok) {
      size_t longest = parsed.l2_bytes + std::max<size_t>(parsed.packet.ip.total_length, 46) + 4;
      copy.verdict_cycle = sent.frame.byte_cycle(longest);
    }
    if (sent.frame.start_cycle < copies_from_cycle) {
      copy.frame.clear();
    }
    dedup->add(copy);
  }
  dedup->resolve();
  return *dedup;
}

void TopTest::figure(const std::string& name, double value, const std::string& unit,
                     const std::string& target) {
  char text[200];
  std::snprintf(text, sizeof text, "FIGURE %s %.6g %s %s", name.c_str(), value, unit.c_str(),
                target.c_str());
  std::printf("%s\n", text);
  figures.push_back(text);
}

std::vector<Bytes> TopTest::expected_raw_feed(int feed) {
  std::vector<Bytes> frames;
  if (!env.config.raw_forward[feed]) return frames;
  const auto& copies = dedup->copies();
  for (size_t i = 0; i < copies.size(); i++) {
    const gsk::FeedCopy& copy = copies[i];
    if (copy.feed != feed || copy.frame.empty()) continue;
    if (dedup->results()[i].copy_class.is_trigger) continue;
    gsk::ParsedFrame parsed = gsk::parse_frame(copy.frame);
    bool good = parsed.fcs_ok && !copy.line.error_char && !copy.line.truncated &&
                !copy.line.never_ends && !copy.line.bad_preamble &&
                copy.frame.size() >= gsk::kMinFrameBytes;
    if (good) frames.push_back(Bytes(copy.frame.begin(), copy.frame.end() - 4));
  }
  return frames;
}

void TopTest::check_host_records() {
  Checker& check = env.check;
  const auto& records = env.host_rx->records;
  std::map<uint64_t, std::vector<std::pair<gsk::TriggerReport, uint64_t>>> reports;
  std::map<int, std::vector<gsk::HostRecord>> payloads;
  std::vector<Bytes> raw_port[gsk::kNumPorts];
  std::vector<Bytes> raw_feed[gsk::kNumFeeds];
  std::map<int, std::vector<std::pair<int, uint32_t>>> events;
  size_t aborts = 0;

  for (size_t i = host_records_from; i < records.size(); i++) {
    gsk::HostRecord record = gsk::decode_record(records[i].bytes);
    std::string where = "host record " + std::to_string(i) + " at cycle " +
                        std::to_string(records[i].last_cycle);
    if (!record.error.empty()) {
      check.fail(where + ": " + record.error);
      continue;
    }
    check.note_check();
    switch (static_cast<gsk::RecordType>(record.type)) {
      case gsk::RecordType::kTriggerFull:
      case gsk::RecordType::kTriggerCompact: {
        gsk::TriggerReport report;
        if (!gsk::parse_trigger_report(record, report)) {
          check.fail(where + ": malformed trigger report " + gsk::hex(records[i].bytes));
          break;
        }
        reports[report.id].push_back({report, records[i].last_cycle});
        break;
      }
      case gsk::RecordType::kPayload:
        payloads[record.source].push_back(record);
        break;
      case gsk::RecordType::kRawPort:
        if (record.source < gsk::kNumPorts) {
          raw_port[record.source].push_back(record.body);
        } else {
          check.fail(where + ": raw port record from port " + std::to_string(record.source));
        }
        break;
      case gsk::RecordType::kRawFeed:
        if (record.source < gsk::kNumFeeds) {
          raw_feed[record.source].push_back(record.body);
        } else {
          check.fail(where + ": raw feed record from feed " + std::to_string(record.source));
        }
        break;
      case gsk::RecordType::kAbort: {
        aborts++;
        if (!allow_aborts) check.fail(where + ": abort report with no abort expected");
        gsk::AbortReport report;
        if (!gsk::parse_abort_report(record, report)) {
          check.fail(where + ": malformed abort report " + gsk::hex(records[i].bytes));
        } else if (report.reason == gsk::kAbortRisk) {
          check.expect(report.risk_reason != 0, where + ": ABORT_RISK with reason bits zero");
        } else {
          check.expect(report.risk_reason == 0, where + ": abort reason " +
                                                    std::to_string(report.reason) +
                                                    " with risk reason bits " +
                                                    std::to_string(report.risk_reason));
        }
        break;
      }
      case gsk::RecordType::kUnacked:
        unacked_records.push_back(record);
        break;
      case gsk::RecordType::kSessionEvent:
        if (record.length != 12) {
          check.fail(where + ": session event of length " + std::to_string(record.length));
        } else {
          events[record.source].push_back({static_cast<int>(record.word(0)), record.word(1)});
        }
        break;
      default:
        check.fail(where + ": record of type " + std::to_string(record.type));
    }
  }

  // trigger reports against the model's outcomes
  const gsk::BlockConfig& config = env.config;
  std::map<uint64_t, bool> committed;
  std::map<uint64_t, size_t> commits_of_id;
  for (const gsk::Commit& commit : dedup->commits()) {
    bool wanted_report = commit.outcome != gsk::Outcome::kSent || config.sent_reports;
    commits_of_id[commit.id] += wanted_report;
  }
  std::map<uint64_t, size_t> nth_commit;
  std::map<uint64_t, size_t> nth_order;
  for (const gsk::Commit& commit : dedup->commits()) {
    committed[commit.id] = true;
    bool sent = commit.outcome == gsk::Outcome::kSent;
    bool wanted = !sent || config.sent_reports;
    auto found = reports.find(commit.id);
    std::string what = "trigger " + std::to_string(commit.id);
    if (!wanted) {
      check.expect(found == reports.end(), what + ": report while sent reports are off");
      continue;
    }
    if (found == reports.end()) {
      check.fail(what + ": no report, expected " + gsk::outcome_name(commit.outcome));
      continue;
    }
    // an ID can commit once in each dedup window
    size_t nth = nth_commit[commit.id]++;
    if (found->second.size() != commits_of_id[commit.id]) {
      if (nth == 0) {
        check.fail(what + ": " + std::to_string(found->second.size()) + " reports for " +
                   std::to_string(commits_of_id[commit.id]) + " commits");
      }
      if (nth >= found->second.size()) continue;
    }
    const gsk::TriggerReport& report = found->second[nth].first;
    uint64_t made = found->second[nth].second;
    const gsk::FeedCopy& winner = dedup->copies()[commit.copy_index];
    uint64_t arrival = gsk::counter_ns(winner.start_cycle - cycle0());
    bool compact = sent && config.compact_reports;
    check.expect(report.compact == compact, what + ": report format");
    check.expect(report.session == commit.session, what + ": report session " +
                                                       std::to_string(report.session));
    check.expect(report.feed == commit.feed, what + ": report feed " + std::to_string(report.feed) +
                                                 ", model " + std::to_string(commit.feed));
    if (!compact) {
      check.expect(report.outcome == commit.outcome,
                   what + ": report outcome " +
                       gsk::outcome_name(static_cast<gsk::Outcome>(report.outcome)) +
                       ", model " + gsk::outcome_name(commit.outcome));
      int reason = 0;
      if (commit.outcome == gsk::Outcome::kRisk) {
        auto wanted_reason = risk_reasons.find(commit.id);
        reason = wanted_reason == risk_reasons.end() ? -1 : static_cast<int>(wanted_reason->second);
      }
      if (reason < 0) {
        check.expect(report.risk_reason != 0, what + ": OUT_RISK with reason bits zero");
      } else {
        check.expect(report.risk_reason == reason,
                     what + ": risk reason bits " + std::to_string(report.risk_reason) +
                         ", model " + std::to_string(reason));
      }
      check.expect(report.arrival_ns == arrival,
                   what + ": arrival time " + std::to_string(report.arrival_ns) + ", expected " +
                       std::to_string(arrival));
      if (commit.outcome != gsk::Outcome::kNoSession) {
        check.expect(report.port == config.sessions[commit.session].port, what + ": report port");
      }
    }
    if (sent) {
      size_t nth_sent = nth_order[commit.id]++;
      auto orders = scoreboard->orders_by_id.find(commit.id);
      if (orders == scoreboard->orders_by_id.end() || nth_sent >= orders->second.size()) continue;
      const SentOrder& order = orders->second[nth_sent];
      uint64_t order_ns = gsk::counter_ns(order.start_cycle - cycle0());
      check.expect(report.seq == order.seq, what + ": report sequence " +
                                                        std::to_string(report.seq));
      if (compact) {
        check.expect(report.latency_ns == static_cast<uint32_t>(order_ns - arrival),
                     what + ": latency " + std::to_string(report.latency_ns) + ", expected " +
                         std::to_string(order_ns - arrival));
      } else {
        check.expect(report.order_ns == order_ns, what + ": order time " +
                                                      std::to_string(report.order_ns) +
                                                      ", expected " + std::to_string(order_ns));
      }
    } else {
      check.expect(report.seq == 0, what + ": unsent report with a sequence number");
      check.expect(report.order_ns >= arrival &&
                       report.order_ns <= gsk::counter_ns(made - cycle0()),
                   what + ": decision time " + std::to_string(report.order_ns) +
                       " outside arrival " + std::to_string(arrival) + " and report " +
                       std::to_string(gsk::counter_ns(made - cycle0())));
    }
  }
  for (const auto& [id, list] : reports) {
    if (!committed.count(id)) {
      check.fail("trigger " + std::to_string(id) + ": report with outcome " +
                 gsk::outcome_name(list.front().first.outcome) + " for an ID the model never committed");
    }
  }

  // in-order session payload
  for (const auto& [session, state] : scoreboard->tracks) {
    Bytes received;
    uint32_t next = config.sessions[session].rcv_nxt;
    for (const gsk::HostRecord& record : payloads[session]) {
      check.expect(record.word(0) == next, "session " + std::to_string(session) +
                                               ": payload record sequence " +
                                               std::to_string(record.word(0)) + ", expected " +
                                               std::to_string(next));
      received.insert(received.end(), record.body.begin() + 4, record.body.end());
      next += static_cast<uint32_t>(record.body.size() - 4);
    }
    check.expect(received == state.host_payload,
                 "session " + std::to_string(session) + ": host got " +
                     std::to_string(received.size()) + " payload bytes, model " +
                     std::to_string(state.host_payload.size()));
    payloads.erase(session);
  }
  for (const auto& [session, list] : payloads) {
    check.fail("payload records for session " + std::to_string(session) + " with no data expected");
  }

  // raw frames
  for (int p = 0; p < gsk::kNumPorts; p++) {
    std::vector<Bytes> expected;
    for (const Bytes& frame : scoreboard->raw_to_host[p]) {
      expected.push_back(Bytes(frame.begin(), frame.end() - 4));
    }
    check.expect(raw_port[p] == expected, "port " + std::to_string(p) + ": " +
                                              std::to_string(raw_port[p].size()) +
                                              " raw records, expected " +
                                              std::to_string(expected.size()) + " or bytes differ");
    for (const Bytes& frame : expected) {
      if (std::find(raw_port[p].begin(), raw_port[p].end(), frame) == raw_port[p].end()) {
        check.fail("port " + std::to_string(p) + ": no raw record of " + gsk::hex(frame));
      }
    }
    for (const Bytes& body : raw_port[p]) {
      if (std::find(expected.begin(), expected.end(), body) == expected.end()) {
        check.fail("port " + std::to_string(p) + ": unexpected raw record " + gsk::hex(body));
      }
    }
  }
  for (int f = 0; f < gsk::kNumFeeds; f++) {
    std::vector<Bytes> expected = expected_raw_feed(f);
    check.expect(raw_feed[f] == expected, "feed " + std::to_string(f) + ": " +
                                              std::to_string(raw_feed[f].size()) +
                                              " raw records, expected " +
                                              std::to_string(expected.size()) + " or bytes differ");
  }

  // session events, also of sessions that never sent an order
  std::set<int> event_sessions;
  for (const auto& [session, list] : scoreboard->tracks) event_sessions.insert(session);
  for (const auto& [session, list] : expected_events) event_sessions.insert(session);
  for (int session : event_sessions) {
    auto wanted = expected_events[session];
    auto seen = events[session];
    check.expect(seen.size() == wanted.size(),
                 "session " + std::to_string(session) + ": " + std::to_string(seen.size()) +
                     " session events, expected " + std::to_string(wanted.size()));
    for (size_t i = 0; i < std::min(seen.size(), wanted.size()); i++) {
      check.expect(seen[i].first == wanted[i].first,
                   "session " + std::to_string(session) + ": event " + std::to_string(seen[i].first));
    }
    events.erase(session);
  }
  for (const auto& [session, list] : events) {
    check.fail("session " + std::to_string(session) + ": unexpected session events");
  }
  if (allow_aborts) {
    check.expect(aborts == scoreboard->aborted, "abort reports " + std::to_string(aborts) +
                                                    " for " + std::to_string(scoreboard->aborted) +
                                                    " aborted frames");
  }
}

void TopTest::check_peer_streams() {
  for (const auto& [session, state] : scoreboard->tracks) {
    const gsk::SessionConfig& config = env.config.sessions[session];
    auto& peer = env.peers[config.port];
    if (!peer->sessions.count(session)) continue;
    Bytes want;
    uint32_t at = config.snd_nxt;
    while (state.sent.count(at)) {
      const Bytes& piece = state.sent.at(at);
      want.insert(want.end(), piece.begin(), piece.end());
      at += static_cast<uint32_t>(piece.size());
    }
    const Bytes& delivered = peer->sessions[session].delivered;
    env.check.expect(delivered == want, "session " + std::to_string(session) +
                                            ": peer received " + std::to_string(delivered.size()) +
                                            " bytes in order, committed stream has " +
                                            std::to_string(want.size()));
  }
}

void TopTest::run_packet_checks() {
  env.close_captures();
  std::string scripts = "dv/scripts";
  if (const char* value = Verilated::commandArgsPlusMatch("scripts=")) {
    std::string text = value;
    if (text.size() > 9) scripts = text.substr(9);
  }
  std::string ports;
  for (int p = 0; p < gsk::kNumPorts; p++) {
    if (env.block_frames[p].empty() && env.peer_frames[p].empty()) continue;
    ports += " " + env.folder + "/port" + std::to_string(p) + ".pcap";
  }
  if (ports.empty()) {
    env.check.fail("no frame on any order port to check");
    return;
  }
  std::string allow;
  for (const std::string& flag : allowed_flags) allow += " --allow " + flag;
  for (const std::string& flag : allowed_peer_flags) allow += " --allow-peer " + flag;
  for (int p = 0; p < gsk::kNumPorts; p++) {
    const gsk::MacAddress& mac = env.config.ports[p].local_mac;
    char text[24];
    std::snprintf(text, sizeof text, "%02x:%02x:%02x:%02x:%02x:%02x", mac[0], mac[1], mac[2],
                  mac[3], mac[4], mac[5]);
    allow += std::string(" --block-mac ") + text;
  }
  std::string command = "bash " + scripts + "/check_pcap.sh" + allow + ports;
  std::printf("running %s\n", command.c_str());
  std::fflush(stdout);
  int status = std::system(command.c_str());
  env.check.expect(status == 0, "packet check by tshark failed");

  if (!rebuild_frames) return;
  std::string files = ports;
  if (check_feed_pcaps) {
    for (const char* name : {"feed_a", "feed_b"}) {
      files += " " + env.folder + "/" + name + ".pcap";
    }
  }
  command = "python3 " + scripts + "/rebuild_frames.py" + files;
  std::printf("running %s\n", command.c_str());
  std::fflush(stdout);
  status = std::system(command.c_str());
  env.check.expect(status == 0, "frame rebuild by scapy failed");
}

// orders and host segments join a session queue in arrival order, and the
// tests keep the two far enough apart that the accept cycles decide it
void TopTest::expect_session_queues() {
  if (host_segments.empty()) {
    scoreboard->expect_commits(dedup->commits());
    return;
  }
  struct Arrival {
    uint64_t cycle = 0;
    const gsk::Commit* commit = nullptr;
    const HostSegment* segment = nullptr;
  };
  std::vector<Arrival> arrivals;
  for (const gsk::Commit& commit : dedup->commits()) {
    arrivals.push_back({commit.queue.earliest, &commit, nullptr});
  }
  for (const HostSegment& segment : host_segments) {
    arrivals.push_back({segment.accept_cycle, nullptr, &segment});
  }
  std::stable_sort(arrivals.begin(), arrivals.end(),
                   [](const Arrival& a, const Arrival& b) { return a.cycle < b.cycle; });
  for (const Arrival& arrival : arrivals) {
    if (arrival.commit) {
      scoreboard->expect_commits({*arrival.commit});
    } else {
      scoreboard->expect_host_segment(arrival.segment->session, arrival.segment->payload,
                                       arrival.segment->accept_cycle);
    }
  }
}

bool TopTest::finish() {
  uint64_t busy = std::max(env.feeds[0]->next_free(), env.feeds[1]->next_free());
  env.drain(busy - std::min(busy, env.cycle) + 200000);
  model();
  for (const std::string& text : dedup->stimulus_errors()) {
    env.check.fail("stimulus: " + text);
  }
  scoreboard = std::make_unique<Scoreboard>(env.config, env.check);
  scoreboard->allow_aborts = allow_aborts;
  scoreboard->check_abort_frames = check_abort_frames;
  scoreboard->check_due_acks = check_due_acks;
  scoreboard->removed_at = removed_at;
  scoreboard->reinstalls = reinstalls;
  for (int p = 0; p < gsk::kNumPorts; p++) scoreboard->refused_starts[p] = refused_starts[p];
  expect_session_queues();
  for (int p = 0; p < gsk::kNumPorts; p++) {
    for (const Bytes& frame : raw_from_host[p]) scoreboard->expect_raw_frame(p, frame);
  }
  for (int p = 0; p < gsk::kNumPorts; p++) {
    std::vector<ReceivedFrame> block(env.block_frames[p].begin() + frames_from_index[p],
                                     env.block_frames[p].end());
    std::vector<ScheduledFrame> peer;
    for (const ScheduledFrame& frame : env.peer_frames[p]) {
      if (frame.start_cycle >= copies_from_cycle) peer.push_back(frame);
    }
    scoreboard->check_port(p, block, peer);
  }
  scoreboard->finish();
  check_host_records();
  check_peer_streams();
  env.collect_agent_errors();
  if (check_pcaps) run_packet_checks();

  size_t sent = 0;
  for (const gsk::Commit& commit : dedup->commits()) sent += commit.outcome == gsk::Outcome::kSent;
  std::printf("copies %zu, winners %zu, duplicates %zu, bad %zu, orders expected %zu\n",
              dedup->copies().size(), dedup->count(gsk::CopyFate::kWinner),
              dedup->count(gsk::CopyFate::kDuplicate) + dedup->count(gsk::CopyFate::kLoser),
              dedup->count(gsk::CopyFate::kBad), sent);
  std::printf("orders compared %llu, frames compared %llu, window checks %llu, pure ACKs %llu, "
              "retransmissions %llu, host records %zu, checks %llu, cycles %llu\n",
              static_cast<unsigned long long>(scoreboard->orders_compared),
              static_cast<unsigned long long>(scoreboard->frames_compared),
              static_cast<unsigned long long>(scoreboard->window_checks),
              static_cast<unsigned long long>(scoreboard->pure_acks),
              static_cast<unsigned long long>(scoreboard->retransmits),
              env.host_rx->records.size(), static_cast<unsigned long long>(env.check.checks),
              static_cast<unsigned long long>(env.cycle));
  env.check.expect(scoreboard->orders_compared >= min_orders,
                   "only " + std::to_string(scoreboard->orders_compared) +
                       " orders compared, at least " + std::to_string(min_orders) + " needed");
  return env.check.failures.empty() && env.check.checks > 0;
}

}  // namespace tb
