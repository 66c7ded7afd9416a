#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

namespace gsk {

using Bytes = std::vector<uint8_t>;
using MacAddress = std::array<uint8_t, 6>;

constexpr uint16_t kEtherTypeIpv4 = 0x0800;
constexpr uint16_t kEtherTypeVlan = 0x8100;
constexpr uint8_t kProtocolTcp = 6;
constexpr uint8_t kProtocolUdp = 17;
constexpr size_t kMinFrameBytes = 64;
constexpr size_t kFcsBytes = 4;

constexpr uint8_t kTcpFin = 0x01;
constexpr uint8_t kTcpSyn = 0x02;
constexpr uint8_t kTcpRst = 0x04;
constexpr uint8_t kTcpPsh = 0x08;
constexpr uint8_t kTcpAck = 0x10;

uint32_t crc32(const uint8_t* data, size_t length);
uint32_t crc32(const Bytes& data);

// one's-complement sum folded to 16 bits, not inverted
uint16_t ones_sum(const uint8_t* data, size_t length, uint32_t start = 0);
uint16_t ones_add(uint16_t a, uint16_t b);
uint16_t internet_checksum(const uint8_t* data, size_t length,
                           uint32_t start = 0);

MacAddress multicast_mac(uint32_t group_ip);
MacAddress mac_from_u64(uint64_t value);
uint64_t mac_to_u64(const MacAddress& mac);

struct EthernetFields {
  MacAddress destination{};
  MacAddress source{};
  bool vlan = false;
  uint16_t tci = 0;
  uint16_t ether_type = kEtherTypeIpv4;
};

struct Ipv4Fields {
  uint8_t ihl = 5;
  uint8_t tos = 0;
  uint16_t total_length = 0;
  uint16_t identification = 0;
  uint16_t flags_fragment = 0x4000;
  uint8_t ttl = 64;
  uint8_t protocol = kProtocolUdp;
  uint16_t checksum = 0;
  uint32_t source = 0;
  uint32_t destination = 0;
};

struct UdpFields {
  uint16_t source_port = 0;
  uint16_t destination_port = 0;
  uint16_t length = 0;
  uint16_t checksum = 0;
};

struct TcpFields {
  uint16_t source_port = 0;
  uint16_t destination_port = 0;
  uint32_t seq = 0;
  uint32_t ack = 0;
  uint8_t data_offset = 5;
  uint8_t flags = kTcpAck;
  uint16_t window = 0;
  uint16_t checksum = 0;
  uint16_t urgent = 0;
};

struct Packet {
  EthernetFields eth;
  Ipv4Fields ip;
  UdpFields udp;
  TcpFields tcp;
  Bytes payload;
};

struct BuildOptions {
  bool fill_lengths = true;
  bool fill_ip_checksum = true;
  bool fill_l4_checksum = true;
  bool udp_checksum_zero = false;
  bool pad = true;
  bool append_fcs = true;
};

// frame from destination MAC to FCS, without preamble
Bytes build_frame(Packet& packet, const BuildOptions& options = {});
inline Bytes build_frame(const Packet& packet, const BuildOptions& options = {}) {
  Packet copy = packet;
  return build_frame(copy, options);
}
inline Bytes build_frame(Packet&& packet, const BuildOptions& options = {}) {
  return build_frame(static_cast<const Packet&>(packet), options);
}

uint16_t tcp_checksum(uint32_t source, uint32_t destination,
                      const uint8_t* segment, size_t length);
uint16_t udp_checksum(uint32_t source, uint32_t destination,
                      const uint8_t* datagram, size_t length);

struct ParsedFrame {
  bool fcs_ok = false;
  bool is_ipv4 = false;
  bool ip_header_ok = false;
  bool ip_length_ok = false;
  bool ip_checksum_ok = false;
  bool is_udp = false;
  bool is_tcp = false;
  bool l4_length_ok = false;
  bool l4_checksum_ok = false;
  size_t l2_bytes = 0;
  size_t l4_offset = 0;
  Packet packet;
};

// input includes the FCS
ParsedFrame parse_frame(const Bytes& frame);

std::string hex(const uint8_t* data, size_t length);
std::string hex(const Bytes& data);

inline void put16(Bytes& out, uint16_t value) {
  out.push_back(static_cast<uint8_t>(value >> 8));
  out.push_back(static_cast<uint8_t>(value));
}

inline void put32(Bytes& out, uint32_t value) {
  put16(out, static_cast<uint16_t>(value >> 16));
  put16(out, static_cast<uint16_t>(value));
}

inline void put64(Bytes& out, uint64_t value) {
  put32(out, static_cast<uint32_t>(value >> 32));
  put32(out, static_cast<uint32_t>(value));
}

inline uint16_t get16(const uint8_t* p) {
  return static_cast<uint16_t>((p[0] << 8) | p[1]);
}

inline uint32_t get32(const uint8_t* p) {
  return (static_cast<uint32_t>(get16(p)) << 16) | get16(p + 2);
}

inline uint64_t get64(const uint8_t* p) {
  return (static_cast<uint64_t>(get32(p)) << 32) | get32(p + 4);
}

// sequence arithmetic modulo 2^32
inline bool seq_lt(uint32_t a, uint32_t b) {
  return static_cast<int32_t>(a - b) < 0;
}
inline bool seq_le(uint32_t a, uint32_t b) { return a == b || seq_lt(a, b); }

}  // namespace gsk
