// Parser fields of every frame in a pcap
#include <cstdio>
#include <cstring>
#include <fstream>
#include <string>
#include <vector>

#include "thr_model.h"

namespace {

uint32_t swap32(uint32_t value) {
  return (value >> 24) | ((value >> 8) & 0xFF00) | ((value << 8) & 0xFF0000) | (value << 24);
}

std::string address_text(const std::array<uint8_t, 16>& address, bool ipv6) {
  char text[64];
  if (!ipv6) {
    std::snprintf(text, sizeof text, "%u.%u.%u.%u", address[12], address[13], address[14],
                  address[15]);
    return text;
  }
  std::string out;
  for (int i = 0; i < 16; i += 2) {
    std::snprintf(text, sizeof text, "%s%02x%02x", i ? ":" : "", address[i], address[i + 1]);
    out += text;
  }
  return out;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 2) {
    std::fprintf(stderr, "usage: thr_fields FILE.pcap\n");
    return 2;
  }
  std::ifstream file(argv[1], std::ios::binary);
  if (!file) {
    std::fprintf(stderr, "thr_fields: cannot open %s\n", argv[1]);
    return 1;
  }

  // Read the global header
  uint32_t header[6];
  if (!file.read(reinterpret_cast<char*>(header), sizeof header)) {
    std::fprintf(stderr, "thr_fields: %s has no pcap header\n", argv[1]);
    return 1;
  }
  bool swapped = false;
  if (header[0] == 0xD4C3B2A1u || header[0] == 0x4D3CB2A1u) {
    swapped = true;
  } else if (header[0] != 0xA1B2C3D4u && header[0] != 0xA1B23C4Du) {
    std::fprintf(stderr, "thr_fields: %s is not a classic pcap file\n", argv[1]);
    return 1;
  }
  uint32_t linktype = swapped ? swap32(header[5]) : header[5];
  if ((linktype & 0xFFFF) != 1) {
    std::fprintf(stderr, "thr_fields: %s has link type %u, not Ethernet\n", argv[1], linktype);
    return 1;
  }

  // Print one line per record
  uint32_t record[4];
  for (unsigned number = 1; file.read(reinterpret_cast<char*>(record), sizeof record); ++number) {
    uint32_t captured = swapped ? swap32(record[2]) : record[2];
    uint32_t original = swapped ? swap32(record[3]) : record[3];
    std::vector<uint8_t> frame(captured);
    if (!file.read(reinterpret_cast<char*>(frame.data()), captured)) {
      std::fprintf(stderr, "thr_fields: %s ends inside record %u\n", argv[1], number);
      return 1;
    }
    if (captured != original) {
      std::fprintf(stderr, "thr_fields: record %u of %s was cut by the capture\n", number,
                   argv[1]);
      return 1;
    }

    auto parse = thr::parse_frame(frame, false, true);
    const thr::HeaderFields& fields = parse.header;
    std::printf("frame=%u len=%zu ip=%d", number, frame.size(), fields.ip_valid);
    if (fields.ip_valid) {
      std::printf(" family=%d src=%s dst=%s proto=%u", fields.ipv6 ? 6 : 4,
                  address_text(fields.src_addr, fields.ipv6).c_str(),
                  address_text(fields.dst_addr, fields.ipv6).c_str(), fields.protocol);
    }
    std::printf(" l4=%d", fields.l4_valid);
    if (fields.l4_valid) {
      std::printf(" sport=%u dport=%u plen=%u present=%zu", fields.src_port, fields.dst_port,
                  fields.payload_len, parse.payload.size());
      if (fields.tcp) std::printf(" tcpflags=%u seq=%u", fields.tcp_flags, fields.seq);
    }
    std::printf(
        " unsupported=%d fragment=%d first_fragment=%d length_error=%d truncated=%d"
        " ends_in_headers=%d not_inspected=%d\n",
        parse.unsupported, parse.fragment, parse.first_fragment, parse.length_error,
        parse.truncated, parse.ends_in_headers, parse.not_inspected);
  }
  return 0;
}
