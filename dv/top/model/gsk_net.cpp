#include "gsk_net.h"

#include <algorithm>
#include <cstdio>

namespace gsk {

namespace {

struct CrcTable {
  uint32_t entry[256];
  CrcTable() {
    for (uint32_t i = 0; i < 256; i++) {
      uint32_t value = i;
      for (int bit = 0; bit < 8; bit++) {
        value = (value & 1) ? (value >> 1) ^ 0xEDB88320u : value >> 1;
      }
      entry[i] = value;
    }
  }
};

const CrcTable crc_table;

uint32_t pseudo_header_sum(uint32_t source, uint32_t destination,
                           uint8_t protocol, size_t length) {
  uint32_t sum = 0;
  sum += source >> 16;
  sum += source & 0xFFFF;
  sum += destination >> 16;
  sum += destination & 0xFFFF;
  sum += protocol;
  sum += static_cast<uint32_t>(length);
  return sum;
}

}  // namespace

uint32_t crc32(const uint8_t* data, size_t length) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < length; i++) {
    crc = crc_table.entry[(crc ^ data[i]) & 0xFF] ^ (crc >> 8);
  }
  return ~crc;
}

uint32_t crc32(const Bytes& data) { return crc32(data.data(), data.size()); }

uint16_t ones_sum(const uint8_t* data, size_t length, uint32_t start) {
  uint64_t sum = start;
  for (size_t i = 0; i + 1 < length; i += 2) {
    sum += static_cast<uint32_t>((data[i] << 8) | data[i + 1]);
  }
  if (length & 1) sum += static_cast<uint32_t>(data[length - 1] << 8);
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return static_cast<uint16_t>(sum);
}

uint16_t ones_add(uint16_t a, uint16_t b) {
  uint32_t sum = static_cast<uint32_t>(a) + b;
  return static_cast<uint16_t>((sum & 0xFFFF) + (sum >> 16));
}

uint16_t internet_checksum(const uint8_t* data, size_t length,
                           uint32_t start) {
  return static_cast<uint16_t>(~ones_sum(data, length, start));
}

uint16_t tcp_checksum(uint32_t source, uint32_t destination,
                      const uint8_t* segment, size_t length) {
  return internet_checksum(
      segment, length,
      pseudo_header_sum(source, destination, kProtocolTcp, length));
}

uint16_t udp_checksum(uint32_t source, uint32_t destination,
                      const uint8_t* datagram, size_t length) {
  uint16_t value = internet_checksum(
      datagram, length,
      pseudo_header_sum(source, destination, kProtocolUdp, length));
  // a computed zero is sent as all ones, zero meaning no checksum
  return value == 0 ? 0xFFFF : value;
}

MacAddress multicast_mac(uint32_t group_ip) {
  return MacAddress{0x01,
                    0x00,
                    0x5E,
                    static_cast<uint8_t>((group_ip >> 16) & 0x7F),
                    static_cast<uint8_t>(group_ip >> 8),
                    static_cast<uint8_t>(group_ip)};
}

MacAddress mac_from_u64(uint64_t value) {
  MacAddress mac;
  for (int i = 0; i < 6; i++) mac[i] = static_cast<uint8_t>(value >> (40 - 8 * i));
  return mac;
}

uint64_t mac_to_u64(const MacAddress& mac) {
  uint64_t value = 0;
  for (int i = 0; i < 6; i++) value = (value << 8) | mac[i];
  return value;
}

Bytes build_frame(Packet& packet, const BuildOptions& options) {
  Bytes frame;
  frame.insert(frame.end(), packet.eth.destination.begin(),
               packet.eth.destination.end());
  frame.insert(frame.end(), packet.eth.source.begin(),
               packet.eth.source.end());
  if (packet.eth.vlan) {
    put16(frame, kEtherTypeVlan);
    put16(frame, packet.eth.tci);
  }
  put16(frame, packet.eth.ether_type);
  size_t ip_offset = frame.size();

  // layer 4 first, its length sets the ip total length
  Bytes segment;
  Ipv4Fields& ip = packet.ip;
  if (ip.protocol == kProtocolTcp) {
    TcpFields& tcp = packet.tcp;
    put16(segment, tcp.source_port);
    put16(segment, tcp.destination_port);
    put32(segment, tcp.seq);
    put32(segment, tcp.ack);
    segment.push_back(static_cast<uint8_t>(tcp.data_offset << 4));
    segment.push_back(tcp.flags);
    put16(segment, tcp.window);
    put16(segment, options.fill_l4_checksum ? 0 : tcp.checksum);
    put16(segment, tcp.urgent);
    segment.resize(4u * tcp.data_offset, 0);
    segment.insert(segment.end(), packet.payload.begin(), packet.payload.end());
    if (options.fill_l4_checksum) {
      tcp.checksum =
          tcp_checksum(ip.source, ip.destination, segment.data(), segment.size());
      segment[16] = static_cast<uint8_t>(tcp.checksum >> 8);
      segment[17] = static_cast<uint8_t>(tcp.checksum);
    }
  } else {
    UdpFields& udp = packet.udp;
    if (options.fill_lengths) {
      udp.length = static_cast<uint16_t>(8 + packet.payload.size());
    }
    put16(segment, udp.source_port);
    put16(segment, udp.destination_port);
    put16(segment, udp.length);
    put16(segment, options.fill_l4_checksum ? 0 : udp.checksum);
    segment.insert(segment.end(), packet.payload.begin(), packet.payload.end());
    if (options.fill_l4_checksum) {
      udp.checksum = options.udp_checksum_zero
                         ? 0
                         : udp_checksum(ip.source, ip.destination,
                                        segment.data(), segment.size());
      segment[6] = static_cast<uint8_t>(udp.checksum >> 8);
      segment[7] = static_cast<uint8_t>(udp.checksum);
    }
  }

  // ipv4 header
  if (options.fill_lengths) {
    ip.total_length = static_cast<uint16_t>(4u * ip.ihl + segment.size());
  }
  frame.push_back(static_cast<uint8_t>(0x40 | ip.ihl));
  frame.push_back(ip.tos);
  put16(frame, ip.total_length);
  put16(frame, ip.identification);
  put16(frame, ip.flags_fragment);
  frame.push_back(ip.ttl);
  frame.push_back(ip.protocol);
  put16(frame, options.fill_ip_checksum ? 0 : ip.checksum);
  put32(frame, ip.source);
  put32(frame, ip.destination);
  frame.resize(ip_offset + 4u * ip.ihl, 0);
  if (options.fill_ip_checksum) {
    ip.checksum = internet_checksum(&frame[ip_offset], 4u * ip.ihl);
    frame[ip_offset + 10] = static_cast<uint8_t>(ip.checksum >> 8);
    frame[ip_offset + 11] = static_cast<uint8_t>(ip.checksum);
  }
  frame.insert(frame.end(), segment.begin(), segment.end());

  if (options.pad && frame.size() < kMinFrameBytes - kFcsBytes) {
    frame.resize(kMinFrameBytes - kFcsBytes, 0);
  }
  if (options.append_fcs) {
    uint32_t fcs = crc32(frame);
    for (int i = 0; i < 4; i++) frame.push_back(static_cast<uint8_t>(fcs >> (8 * i)));
  }
  return frame;
}

ParsedFrame parse_frame(const Bytes& frame) {
  ParsedFrame parsed;
  if (frame.size() < 14 + kFcsBytes) return parsed;
  size_t body = frame.size() - kFcsBytes;
  uint32_t fcs = crc32(frame.data(), body);
  uint32_t carried = static_cast<uint32_t>(frame[body]) |
                     (static_cast<uint32_t>(frame[body + 1]) << 8) |
                     (static_cast<uint32_t>(frame[body + 2]) << 16) |
                     (static_cast<uint32_t>(frame[body + 3]) << 24);
  parsed.fcs_ok = fcs == carried;

  // ethernet and one optional tag
  Packet& packet = parsed.packet;
  const uint8_t* p = frame.data();
  std::copy(p, p + 6, packet.eth.destination.begin());
  std::copy(p + 6, p + 12, packet.eth.source.begin());
  size_t offset = 12;
  uint16_t ether_type = get16(p + offset);
  if (ether_type == kEtherTypeVlan && body >= 18) {
    packet.eth.vlan = true;
    packet.eth.tci = get16(p + 14);
    offset += 4;
    ether_type = get16(p + offset);
  }
  packet.eth.ether_type = ether_type;
  offset += 2;
  parsed.l2_bytes = offset;
  if (ether_type != kEtherTypeIpv4 || body < offset + 20) return parsed;
  parsed.is_ipv4 = true;

  // ipv4
  Ipv4Fields& ip = packet.ip;
  const uint8_t* h = p + offset;
  ip.ihl = h[0] & 0x0F;
  ip.tos = h[1];
  ip.total_length = get16(h + 2);
  ip.identification = get16(h + 4);
  ip.flags_fragment = get16(h + 6);
  ip.ttl = h[8];
  ip.protocol = h[9];
  ip.checksum = get16(h + 10);
  ip.source = get32(h + 12);
  ip.destination = get32(h + 16);
  size_t header_bytes = 4u * ip.ihl;
  parsed.ip_header_ok = (h[0] >> 4) == 4 && ip.ihl >= 5 &&
                        offset + header_bytes <= body;
  if (!parsed.ip_header_ok) return parsed;
  parsed.ip_checksum_ok = ones_sum(h, header_bytes) == 0xFFFF;
  parsed.l4_offset = offset + header_bytes;
  parsed.ip_length_ok = ip.total_length >= header_bytes &&
                        offset + ip.total_length <= body;
  if (!parsed.ip_length_ok) return parsed;

  // layer 4
  const uint8_t* l4 = h + header_bytes;
  size_t l4_length = ip.total_length - header_bytes;
  if (ip.protocol == kProtocolUdp && l4_length >= 8) {
    parsed.is_udp = true;
    UdpFields& udp = packet.udp;
    udp.source_port = get16(l4);
    udp.destination_port = get16(l4 + 2);
    udp.length = get16(l4 + 4);
    udp.checksum = get16(l4 + 6);
    parsed.l4_length_ok = udp.length == l4_length;
    if (parsed.l4_length_ok) {
      uint32_t start = 0;
      start += (ip.source >> 16) + (ip.source & 0xFFFF);
      start += (ip.destination >> 16) + (ip.destination & 0xFFFF);
      start += kProtocolUdp + static_cast<uint32_t>(l4_length);
      parsed.l4_checksum_ok =
          udp.checksum == 0 || ones_sum(l4, l4_length, start) == 0xFFFF;
      packet.payload.assign(l4 + 8, l4 + l4_length);
    }
  } else if (ip.protocol == kProtocolTcp && l4_length >= 20) {
    parsed.is_tcp = true;
    TcpFields& tcp = packet.tcp;
    tcp.source_port = get16(l4);
    tcp.destination_port = get16(l4 + 2);
    tcp.seq = get32(l4 + 4);
    tcp.ack = get32(l4 + 8);
    tcp.data_offset = l4[12] >> 4;
    tcp.flags = l4[13];
    tcp.window = get16(l4 + 14);
    tcp.checksum = get16(l4 + 16);
    tcp.urgent = get16(l4 + 18);
    size_t tcp_header = 4u * tcp.data_offset;
    parsed.l4_length_ok = tcp.data_offset >= 5 && tcp_header <= l4_length;
    if (parsed.l4_length_ok) {
      uint32_t start = 0;
      start += (ip.source >> 16) + (ip.source & 0xFFFF);
      start += (ip.destination >> 16) + (ip.destination & 0xFFFF);
      start += kProtocolTcp + static_cast<uint32_t>(l4_length);
      parsed.l4_checksum_ok = ones_sum(l4, l4_length, start) == 0xFFFF;
      packet.payload.assign(l4 + tcp_header, l4 + l4_length);
    }
  }
  return parsed;
}

std::string hex(const uint8_t* data, size_t length) {
  std::string text;
  char buffer[4];
  for (size_t i = 0; i < length; i++) {
    std::snprintf(buffer, sizeof buffer, "%02x", data[i]);
    text += buffer;
  }
  return text;
}

std::string hex(const Bytes& data) { return hex(data.data(), data.size()); }

}  // namespace gsk
