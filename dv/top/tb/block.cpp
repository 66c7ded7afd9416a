#include "block.h"

#include <cstdio>

#include "regs.h"

namespace tb {

bool BlockDriver::expect_ok(uint8_t response, const std::string& what) {
  env_.check.expect(response == reg::kOkay,
                    what + " answered " + std::to_string(response) + ", not OKAY");
  return response == reg::kOkay;
}

bool BlockDriver::wait_init(uint64_t limit) {
  uint64_t end = env_.cycle + limit;
  while (env_.cycle < end) {
    if (env_.read(reg::kStatus) & reg::kStatusInitDone) return true;
  }
  env_.check.fail("INIT_DONE not set " + std::to_string(limit) +
                  " cycles after reset");
  return false;
}

bool BlockDriver::expect_sizes() {
  uint32_t want = reg::caps_value(gsk::kBuiltSessions, gsk::kNumGroups, gsk::kNumTemplates);
  uint8_t response = 0;
  uint32_t caps = env_.read(reg::kCaps, &response);
  char text[96];
  std::snprintf(text, sizeof text, "CAPS reads 0x%08X with response %u, the build's sizes give 0x%08X",
                caps, response, want);
  env_.check.expect(caps == want && response == reg::kOkay, text);
  return caps == want && response == reg::kOkay;
}

uint32_t BlockDriver::ctrl_value() const {
  const gsk::BlockConfig& config = env_.config;
  uint32_t value = 0;
  if (config.enable) value |= reg::kCtrlEnable;
  if (config.speculation) value |= reg::kCtrlSpecEnable;
  if (config.raw_forward[0]) value |= reg::kCtrlRawForwardA;
  if (config.raw_forward[1]) value |= reg::kCtrlRawForwardB;
  if (config.sent_reports) value |= reg::kCtrlSentReports;
  if (config.compact_reports) value |= reg::kCtrlCompactReports;
  if (config.risk_enable) value |= reg::kCtrlRiskEnable;
  if (config.risk_kill) value |= reg::kCtrlRiskKill;
  return value;
}

void BlockDriver::program_globals() {
  const gsk::BlockConfig& config = env_.config;
  expect_ok(env_.write(reg::kIpTtl, config.ip_ttl), "IP_TTL write");
  for (int f = 0; f < gsk::kNumFeeds; f++) {
    const gsk::FeedVlanConfig& vlan = config.feed_vlan[f];
    uint32_t value = (vlan.vlan_id & 0xFFF) | (vlan.untagged_ok ? 1u << 12 : 0) |
                     (vlan.tag_required ? 1u << 13 : 0);
    expect_ok(env_.write(reg::feed_vlan(f), value), "FEED_VLAN write");
  }
  for (int p = 0; p < gsk::kNumPorts; p++) {
    const gsk::PortConfig& port = config.ports[p];
    uint32_t base = reg::port_base(p);
    uint64_t local = gsk::mac_to_u64(port.local_mac);
    uint64_t next_hop = gsk::mac_to_u64(port.next_hop_mac);
    expect_ok(env_.write(base + reg::kLocalMacLo, static_cast<uint32_t>(local)), "LOCAL_MAC_LO");
    expect_ok(env_.write(base + reg::kLocalMacHi, static_cast<uint32_t>(local >> 32)), "LOCAL_MAC_HI");
    expect_ok(env_.write(base + reg::kLocalIp, port.local_ip), "LOCAL_IP");
    expect_ok(env_.write(base + reg::kNextHopMacLo, static_cast<uint32_t>(next_hop)), "NEXT_HOP_MAC_LO");
    expect_ok(env_.write(base + reg::kNextHopMacHi, static_cast<uint32_t>(next_hop >> 32)),
              "NEXT_HOP_MAC_HI");
    uint32_t vlan = (port.vlan_id & 0xFFF) | ((port.vlan_pcp & 7u) << 12) |
                    (port.vlan_enable ? 1u << 15 : 0);
    expect_ok(env_.write(base + reg::kPortVlan, vlan), "PORT_VLAN");
  }
  for (int g = 0; g < gsk::kNumGroups; g++) {
    const gsk::GroupConfig& group = config.groups[g];
    if (!group.valid) continue;
    expect_ok(env_.write(reg::group_ip(g), group.ip), "GROUP_IP");
    uint32_t value = group.udp_port | (group.feed_enable[0] ? 1u << 16 : 0) |
                     (group.feed_enable[1] ? 1u << 17 : 0);
    expect_ok(env_.write(reg::group_port(g), value), "GROUP_PORT");
  }
  expect_ok(env_.write(reg::kCtrl, ctrl_value()), "CTRL write");
}

bool BlockDriver::write_template(int tpl, bool enable) {
  const gsk::TemplateConfig& config = env_.config.templates[tpl];
  bool ok = true;
  for (size_t b = 0; b < config.payload.size(); b += 4) {
    uint32_t word = 0;
    for (size_t i = 0; i < 4 && b + i < config.payload.size(); i++) {
      word |= static_cast<uint32_t>(config.payload[b + i]) << (8 * i);
    }
    ok &= expect_ok(env_.write(reg::template_byte_word(tpl, static_cast<int>(b)), word),
                    "template byte write");
  }
  uint32_t slots[2] = {0, 0};
  for (int k = 0; k < gsk::kNumSlots; k++) {
    const gsk::SlotConfig& slot = config.slots[k];
    uint32_t field = (slot.offset & 0xFFu) | ((slot.width & 0xFu) << 8) |
                     (k < config.slot_count ? 1u << 15 : 0);
    slots[k / 2] |= field << (16 * (k % 2));
  }
  uint32_t base = reg::template_descriptor(tpl);
  ok &= expect_ok(env_.write(base + reg::kTemplateLength,
                             static_cast<uint32_t>(config.payload.size())),
                  "TPL_LEN write");
  ok &= expect_ok(env_.write(base + reg::kTemplateSlot01, slots[0]), "TPL_SLOT01 write");
  ok &= expect_ok(env_.write(base + reg::kTemplateSlot23, slots[1]), "TPL_SLOT23 write");
  if (enable) {
    ok &= expect_ok(env_.write(base + reg::kTemplateControl, 1), "template enable");
  }
  return ok;
}

void BlockDriver::stage_session(const gsk::SessionConfig& session) {
  expect_ok(env_.write(reg::kStagePorts, session.local_port |
                                             (static_cast<uint32_t>(session.remote_port) << 16)),
            "S_PORTS");
  expect_ok(env_.write(reg::kStageRemoteIp, session.remote_ip), "S_REMOTE_IP");
  expect_ok(env_.write(reg::kStageSndUna, session.snd_una), "S_SND_UNA");
  expect_ok(env_.write(reg::kStageSndNxt, session.snd_nxt), "S_SND_NXT");
  expect_ok(env_.write(reg::kStageSndWnd, session.snd_wnd_raw |
                                              (static_cast<uint32_t>(session.snd_wscale) << 16)),
            "S_SND_WND");
  expect_ok(env_.write(reg::kStageRcvNxt, session.rcv_nxt), "S_RCV_NXT");
  expect_ok(env_.write(reg::kStageRcvWnd, session.rcv_wnd_raw |
                                              (static_cast<uint32_t>(session.rcv_wscale) << 16)),
            "S_RCV_WND");
  expect_ok(env_.write(reg::kStageMss, session.mss | (static_cast<uint32_t>(session.port) << 16)),
            "S_MSS");
  expect_ok(env_.write(reg::kStageToken, session.token_rate |
                                             (static_cast<uint32_t>(session.token_burst) << 8)),
            "S_TOKEN");
  expect_ok(env_.write(reg::kStageDeadline, session.deadline), "S_DEADLINE");
  expect_ok(env_.write(reg::kStageRto, session.rto_init |
                                           (static_cast<uint32_t>(session.rto_max) << 16)),
            "S_RTO");
  expect_ok(env_.write(reg::kStageLimits, (session.retry_limit & 0xFu) |
                                              ((session.entry_cap & 0x7Fu) << 8) |
                                              ((session.block_cap & 0xFFFu) << 16)),
            "S_LIMITS");
}

// the same staging writes posted without waiting for their responses
std::vector<int> BlockDriver::post_stage_session(const gsk::SessionConfig& session) {
  AxilMaster& axil = *env_.axil;
  return {
      axil.post_write(reg::kStagePorts,
                      session.local_port | (static_cast<uint32_t>(session.remote_port) << 16)),
      axil.post_write(reg::kStageRemoteIp, session.remote_ip),
      axil.post_write(reg::kStageSndUna, session.snd_una),
      axil.post_write(reg::kStageSndNxt, session.snd_nxt),
      axil.post_write(reg::kStageSndWnd,
                      session.snd_wnd_raw | (static_cast<uint32_t>(session.snd_wscale) << 16)),
      axil.post_write(reg::kStageRcvNxt, session.rcv_nxt),
      axil.post_write(reg::kStageRcvWnd,
                      session.rcv_wnd_raw | (static_cast<uint32_t>(session.rcv_wscale) << 16)),
      axil.post_write(reg::kStageMss, session.mss | (static_cast<uint32_t>(session.port) << 16)),
      axil.post_write(reg::kStageToken,
                      session.token_rate | (static_cast<uint32_t>(session.token_burst) << 8)),
      axil.post_write(reg::kStageDeadline, session.deadline),
      axil.post_write(reg::kStageRto,
                      session.rto_init | (static_cast<uint32_t>(session.rto_max) << 16)),
      axil.post_write(reg::kStageLimits, (session.retry_limit & 0xFu) |
                                             ((session.entry_cap & 0x7Fu) << 8) |
                                             ((session.block_cap & 0xFFFu) << 16)),
  };
}

uint8_t BlockDriver::session_command(int session, int operation) {
  return env_.write(reg::kSessionCommand,
                    (session & 0x3F) | (static_cast<uint32_t>(operation & 3) << 8));
}

void BlockDriver::stage_limits(const gsk::RiskLimits& limits) {
  expect_ok(env_.write(reg::kLimitOrderQuantity, limits.order_quantity), "L_ORDER_QTY");
  expect_ok(env_.write(reg::kLimitOrderNotionalLo, static_cast<uint32_t>(limits.order_notional)),
            "L_ORDER_NOTIONAL_LO");
  expect_ok(env_.write(reg::kLimitOrderNotionalHi,
                       static_cast<uint32_t>(limits.order_notional >> 32)),
            "L_ORDER_NOTIONAL_HI");
  expect_ok(env_.write(reg::kLimitOpenBuy, limits.open_buy), "L_OPEN_BUY");
  expect_ok(env_.write(reg::kLimitOpenSell, limits.open_sell), "L_OPEN_SELL");
  expect_ok(env_.write(reg::kLimitOpenNotionalLo, static_cast<uint32_t>(limits.open_notional)),
            "L_OPEN_NOTIONAL_LO");
  expect_ok(env_.write(reg::kLimitOpenNotionalHi, static_cast<uint32_t>(limits.open_notional >> 32)),
            "L_OPEN_NOTIONAL_HI");
}

void BlockDriver::stage_descriptor(const gsk::RiskDescriptor& descriptor) {
  expect_ok(env_.write(reg::kDescriptorClass, gsk::risk_class_word(descriptor)), "D_CLASS");
  expect_ok(env_.write(reg::kDescriptorPriceMin, descriptor.price_min), "D_PRICE_MIN");
  expect_ok(env_.write(reg::kDescriptorPriceMax, descriptor.price_max), "D_PRICE_MAX");
}

void BlockDriver::stage_exposure(const gsk::RiskExposure& exposure) {
  expect_ok(env_.write(reg::kExposureBuy, exposure.buy), "X_BUY");
  expect_ok(env_.write(reg::kExposureSell, exposure.sell), "X_SELL");
  expect_ok(env_.write(reg::kExposureNotionalLo, static_cast<uint32_t>(exposure.notional)),
            "X_NOTIONAL_LO");
  expect_ok(env_.write(reg::kExposureNotionalHi, static_cast<uint32_t>(exposure.notional >> 32)),
            "X_NOTIONAL_HI");
}

void BlockDriver::stage_adjust(uint64_t amount) {
  expect_ok(env_.write(reg::kAdjustAmountLo, static_cast<uint32_t>(amount)), "A_AMOUNT_LO");
  expect_ok(env_.write(reg::kAdjustAmountHi, static_cast<uint32_t>(amount >> 32)), "A_AMOUNT_HI");
}

uint8_t BlockDriver::risk_command(gsk::RiskOp op, int index, int counter) {
  return env_.write(reg::kRiskCommand, gsk::risk_command_word(op, index, counter));
}

int BlockDriver::post_risk_command(gsk::RiskOp op, int index, int counter) {
  return env_.axil->post_write(reg::kRiskCommand, gsk::risk_command_word(op, index, counter));
}

void BlockDriver::write_kill_bits(uint64_t bits) {
  expect_ok(env_.write(reg::kRiskKillLo, static_cast<uint32_t>(bits)), "RISK_KILL_LO");
  expect_ok(env_.write(reg::kRiskKillHi, static_cast<uint32_t>(bits >> 32)), "RISK_KILL_HI");
}

// the low notional word holds the high one for the read that follows
gsk::RiskExposure BlockDriver::read_exposure(int session) {
  gsk::RiskExposure exposure;
  exposure.buy = env_.read(reg::exposure_word(session, reg::kExposureReadBuy));
  exposure.sell = env_.read(reg::exposure_word(session, reg::kExposureReadSell));
  uint64_t low = env_.read(reg::exposure_word(session, reg::kExposureReadNotionalLo));
  uint64_t high = env_.read(reg::exposure_word(session, reg::kExposureReadNotionalHi));
  exposure.notional = high << 32 | low;
  return exposure;
}

bool BlockDriver::install_session(int session) {
  stage_session(env_.config.sessions[session]);
  bool ok = expect_ok(session_command(session, 0),
                      "install of session " + std::to_string(session));
  env_.run(8);
  uint32_t state = env_.read(reg::session_word(session, 0));
  env_.check.expect((state & 1) == 1, "session " + std::to_string(session) +
                                          " reads as not installed after install");
  if (ok) env_.peers[env_.config.sessions[session].port]->start_session(session);
  return ok;
}

}  // namespace tb
