#pragma once

#include <cstdint>

namespace tb {
namespace reg {

constexpr uint32_t kId = 0x000;
constexpr uint32_t kVersion = 0x004;
constexpr uint32_t kCaps = 0x008;
constexpr uint32_t kCtrl = 0x010;
constexpr uint32_t kStatus = 0x014;
constexpr uint32_t kIrqStatus = 0x018;
constexpr uint32_t kIrqMask = 0x01C;
constexpr uint32_t kIpTtl = 0x020;
constexpr uint32_t kGenPeriod = 0x024;
constexpr uint32_t kEntryReserve = 0x028;
constexpr uint32_t kNsLo = 0x030;
constexpr uint32_t kNsHi = 0x034;
constexpr uint32_t kNsInc = 0x038;

constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kCtrlSpecEnable = 1u << 1;
constexpr uint32_t kCtrlRawForwardA = 1u << 2;
constexpr uint32_t kCtrlRawForwardB = 1u << 3;
constexpr uint32_t kCtrlSentReports = 1u << 4;
constexpr uint32_t kCtrlCompactReports = 1u << 5;
constexpr uint32_t kCtrlRiskEnable = 1u << 6;
constexpr uint32_t kCtrlRiskKill = 1u << 7;

constexpr uint32_t caps_value(int sessions, int groups, int templates) {
  return static_cast<uint32_t>(sessions) | static_cast<uint32_t>(groups) << 8 |
         static_cast<uint32_t>(templates) << 16;
}

constexpr uint32_t kStatusInitDone = 1u << 0;
constexpr uint32_t kStatusCommandBusy = 1u << 1;

constexpr uint32_t feed_vlan(int feed) { return 0x100 + 0x10 * feed; }

constexpr uint32_t port_base(int port) { return 0x180 + 0x40 * port; }
constexpr uint32_t kLocalMacLo = 0x00;
constexpr uint32_t kLocalMacHi = 0x04;
constexpr uint32_t kLocalIp = 0x08;
constexpr uint32_t kNextHopMacLo = 0x0C;
constexpr uint32_t kNextHopMacHi = 0x10;
constexpr uint32_t kPortVlan = 0x14;
constexpr uint32_t kPortEntryCap = 0x18;
constexpr uint32_t kQuantum0 = 0x1C;
constexpr uint32_t kQuantum1 = 0x20;

// counter block bases, counter i at base + 4i
constexpr uint32_t feed_counter(int feed, int index) { return 0x400 + 0x80 * feed + 4 * index; }
constexpr uint32_t dedup_counter(int index) { return 0x500 + 4 * index; }
constexpr uint32_t exact_counter(int index) { return 0x580 + 4 * index; }
constexpr uint32_t sched_counter(int index) { return 0x600 + 4 * index; }
constexpr uint32_t build_counter(int index) { return 0x680 + 4 * index; }
constexpr uint32_t tcp_tx_counter(int index) { return 0x700 + 4 * index; }
constexpr uint32_t retx_counter(int index) { return 0x780 + 4 * index; }
constexpr uint32_t port_rx_counter(int port, int index) { return 0x800 + 0x80 * port + 4 * index; }
constexpr uint32_t port_tx_counter(int port, int index) { return 0x900 + 0x80 * port + 4 * index; }
constexpr uint32_t host_counter(int index) { return 0xA00 + 4 * index; }
constexpr uint32_t risk_counter(int index) { return 0xA80 + 4 * index; }
constexpr uint32_t session_rejects(int session) { return 0xB00 + 4 * session; }

// counter indices used by the tests
constexpr int kFeedFrames = 0;
constexpr int kFeedTriggers = 1;
constexpr int kFeedNotTrigger = 2;
constexpr int kFeedFcsError = 3;
constexpr int kFeedInitDrop = 18;
constexpr int kFeedBadVerdict = 19;
constexpr int kFeedCounters = 20;
constexpr int kDedupHeaders = 0;
constexpr int kDedupNew = 1;
constexpr int kDedupOverload = 7;
constexpr int kDedupOverloadDrop = 15;
constexpr int kDedupCounters = 16;
constexpr int kExactLookup = 0;
constexpr int kExactFound = 1;
constexpr int kExactCounters = 5;
constexpr int kSchedCounters = 12;
constexpr int kBuildCounters = 3;
constexpr int kTcpTxAckAhead = 2;
constexpr int kTcpTxWindowBack = 5;
constexpr int kTcpTxCounters = 7;
constexpr int kRetxCounters = 4;
constexpr int kPortRxInitDrop = 13;
constexpr int kPortRxOutOfOrder = 7;
constexpr int kPortRxCounters = 17;
constexpr int kPortTxFrames = 0;
constexpr int kPortTxCounters = 7;
constexpr int kHostCounters = 9;

constexpr uint32_t group_ip(int group) { return 0x1000 + 8 * group; }
constexpr uint32_t group_port(int group) { return 0x1004 + 8 * group; }

constexpr uint32_t kSessionCommand = 0x2000;
constexpr uint32_t kStagePorts = 0x2010;
constexpr uint32_t kStageRemoteIp = 0x2014;
constexpr uint32_t kStageSndUna = 0x2018;
constexpr uint32_t kStageSndNxt = 0x201C;
constexpr uint32_t kStageSndWnd = 0x2020;
constexpr uint32_t kStageRcvNxt = 0x2024;
constexpr uint32_t kStageRcvWnd = 0x2028;
constexpr uint32_t kStageMss = 0x202C;
constexpr uint32_t kStageToken = 0x2030;
constexpr uint32_t kStageDeadline = 0x2034;
constexpr uint32_t kStageRto = 0x2038;
constexpr uint32_t kStageLimits = 0x203C;
constexpr uint32_t session_word(int session, int word) { return 0x3000 + 32 * session + 4 * word; }

constexpr uint32_t template_byte_word(int tpl, int byte) { return 0x10000 + 256 * tpl + byte; }
constexpr uint32_t template_descriptor(int tpl) { return 0x18000 + 16 * tpl; }
constexpr uint32_t kTemplateLength = 0x0;
constexpr uint32_t kTemplateSlot01 = 0x4;
constexpr uint32_t kTemplateSlot23 = 0x8;
constexpr uint32_t kTemplateControl = 0xC;

// risk window
constexpr uint32_t kRiskCommand = 0x4000;
constexpr uint32_t kRiskKillLo = 0x4004;
constexpr uint32_t kRiskKillHi = 0x4008;
constexpr uint32_t kLimitOrderQuantity = 0x4010;
constexpr uint32_t kLimitOrderNotionalLo = 0x4014;
constexpr uint32_t kLimitOrderNotionalHi = 0x4018;
constexpr uint32_t kLimitOpenBuy = 0x401C;
constexpr uint32_t kLimitOpenSell = 0x4020;
constexpr uint32_t kLimitOpenNotionalLo = 0x4024;
constexpr uint32_t kLimitOpenNotionalHi = 0x4028;
constexpr uint32_t kDescriptorClass = 0x4030;
constexpr uint32_t kDescriptorPriceMin = 0x4034;
constexpr uint32_t kDescriptorPriceMax = 0x4038;
constexpr uint32_t kExposureBuy = 0x4040;
constexpr uint32_t kExposureSell = 0x4044;
constexpr uint32_t kExposureNotionalLo = 0x4048;
constexpr uint32_t kExposureNotionalHi = 0x404C;
constexpr uint32_t kAdjustAmountLo = 0x4050;
constexpr uint32_t kAdjustAmountHi = 0x4054;
constexpr uint32_t exposure_word(int session, int word) { return 0x4400 + 16 * session + 4 * word; }
constexpr int kExposureReadBuy = 0;
constexpr int kExposureReadSell = 1;
constexpr int kExposureReadNotionalLo = 2;
constexpr int kExposureReadNotionalHi = 3;

constexpr uint8_t kOkay = 0;
constexpr uint8_t kSlaveError = 2;
constexpr uint8_t kDecodeError = 3;

}  // namespace reg
}  // namespace tb
