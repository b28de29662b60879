// Frame generation and pcap input

#include <cstdio>
#include <fstream>
#include <iterator>

#include "thr_tb.h"

namespace thr_tb {

namespace {

enum Kind {
  kIpv4Tcp,
  kIpv4Udp,
  kIpv6Tcp,
  kIpv6Udp,
  kFirstFragment,
  kLaterFragment,
  kIpv4Other,
  kIpv6Extension,
  kOtherEtherType,
  kThirdTag,
  kBadVersion,
  kLengthError,
  kShortIpLength,
  kLongIpLength,
  kCutInHeaders,
  kTiny,
  kKinds
};

const int kWeights[kKinds] = {24, 12, 12, 8, 4, 4, 3, 3, 3, 2, 3, 6, 5, 6, 3, 2};
const char* const kNames[kKinds] = {
    "ipv4/tcp",       "ipv4/udp",        "ipv6/tcp",   "ipv6/udp",         "ipv4 first fragment",
    "ipv4 later fragment", "ipv4 other protocol", "ipv6 extension", "other ethertype",
    "three tags",     "bad ip version",  "length error", "padded (ip length short)",
    "truncated (ip length long)", "cut in headers", "tiny"};

struct Writer {
  std::vector<uint8_t> bytes;
  void u8(uint32_t value) { bytes.push_back(static_cast<uint8_t>(value)); }
  void u16(uint32_t value) {
    u8(value >> 8);
    u8(value);
  }
  void u32(uint32_t value) {
    u16(value >> 16);
    u16(value);
  }
  void random(std::mt19937_64& rng, size_t count) {
    for (size_t i = 0; i < count; ++i) u8(static_cast<uint32_t>(rng()));
  }
  void put16(size_t at, uint32_t value) {
    bytes[at] = static_cast<uint8_t>(value >> 8);
    bytes[at + 1] = static_cast<uint8_t>(value);
  }
};

int frame_length(std::mt19937_64& rng, const FrameOptions& options) {
  int low = options.min_length;
  int high = options.max_length;
  int length;
  uint32_t draw = rng() % 100;
  if (draw < 50) {
    length = static_cast<int>(pick(rng, 40, 200));
  } else if (draw < 85) {
    length = static_cast<int>(pick(rng, 200, 1600));
  } else {
    length = static_cast<int>(pick(rng, 1600, 9216));
  }
  return std::max(low, std::min(high, length));
}

}  // namespace

uint32_t pick(std::mt19937_64& rng, uint32_t low, uint32_t high) {
  return low + static_cast<uint32_t>(rng() % (high - low + 1));
}

Frame random_frame(std::mt19937_64& rng, const FrameOptions& options) {
  int total_weight = 0;
  for (int w : kWeights) total_weight += w;
  Kind kind = kIpv4Tcp;
  for (int attempt = 0;; ++attempt) {
    int draw = static_cast<int>(rng() % total_weight);
    int k = 0;
    while (draw >= kWeights[k]) draw -= kWeights[k++];
    kind = static_cast<Kind>(k);
    if (!options.tcp_only || kind == kIpv4Tcp || kind == kIpv6Tcp) break;
  }
  int length = frame_length(rng, options);
  Frame frame;

  // Tiny frames of raw bytes
  if (kind == kTiny || length < 14) {
    length = static_cast<int>(pick(rng, std::max(1, options.min_length),
                                   std::min(options.max_length, 60)));
    Writer raw;
    raw.random(rng, length);
    frame.bytes = raw.bytes;
    frame.summary = "raw bytes";
    return frame;
  }

  Writer out;
  out.random(rng, 12);

  // Tags
  int tags = kind == kThirdTag ? 3 : static_cast<int>(pick(rng, 0, 5) / 2 % 3);
  for (int t = 0; t < tags; ++t) {
    out.u16((rng() & 1) ? 0x8100 : 0x88A8);
    out.u16(static_cast<uint32_t>(rng()));
  }

  bool ipv6 = kind == kIpv6Tcp || kind == kIpv6Udp || kind == kIpv6Extension ||
              ((kind == kBadVersion || kind == kLengthError || kind == kShortIpLength ||
                kind == kLongIpLength || kind == kCutInHeaders || kind == kThirdTag) &&
               (rng() & 1));
  uint32_t ether_type = ipv6 ? 0x86DD : 0x0800;
  if (kind == kOtherEtherType) {
    do {
      ether_type = static_cast<uint32_t>(rng() & 0xffff);
    } while (ether_type == 0x0800 || ether_type == 0x86DD || ether_type == 0x8100 ||
             ether_type == 0x88A8);
  }
  out.u16(ether_type);

  bool tcp = kind == kIpv4Tcp || kind == kIpv6Tcp || (kind != kIpv4Udp && kind != kIpv6Udp && (rng() & 1));
  uint32_t protocol = tcp ? 6 : 17;
  if (kind == kIpv4Other) {
    do {
      protocol = static_cast<uint32_t>(rng() & 0xff);
    } while (protocol == 6 || protocol == 17);
  }
  if (kind == kIpv6Extension) protocol = (rng() & 1) ? 0 : 44;
  size_t ip_start = out.bytes.size();

  // IP header
  uint32_t ihl = (rng() % 4 == 0) ? pick(rng, 6, 15) : 5;
  bool bad_length = kind == kLengthError;
  int bad_length_kind = static_cast<int>(rng() % 3);
  if (kind == kOtherEtherType) {
    out.random(rng, 40);
  } else if (!ipv6) {
    uint32_t version = kind == kBadVersion ? pick(rng, 5, 15) : 4;
    if (bad_length && bad_length_kind == 0) ihl = pick(rng, 0, 4);
    out.u8(version << 4 | ihl);
    out.u8(static_cast<uint32_t>(rng()));
    out.u16(0);
    out.u16(static_cast<uint32_t>(rng()));
    uint32_t fragment = 0;
    if (kind == kFirstFragment) fragment = 0x2000;
    if (kind == kLaterFragment) fragment = ((rng() & 1) ? 0x2000 : 0) | pick(rng, 1, 0x1fff);
    if (kind != kFirstFragment && kind != kLaterFragment && (rng() % 4 == 0)) fragment = 0x4000;
    out.u16(fragment);
    out.u8(64);
    out.u8(protocol);
    out.u16(0);
    out.random(rng, 8);
    out.random(rng, (std::max<uint32_t>(ihl, 5) - 5) * 4);
  } else {
    uint32_t version = kind == kBadVersion ? ((rng() & 1) ? 4 : pick(rng, 7, 15)) : 6;
    out.u32(version << 28 | static_cast<uint32_t>(rng() & 0xfffffff));
    out.u16(0);
    out.u8(protocol);
    out.u8(64);
    out.random(rng, 32);
  }
  size_t l4_start = out.bytes.size();

  // L4 header
  if (kind == kIpv6Extension || kind == kIpv4Other) {
    out.random(rng, 8);
  } else if (tcp) {
    uint32_t offset = (rng() % 4 == 0) ? pick(rng, 6, 15) : 5;
    if (bad_length && bad_length_kind == 1) offset = pick(rng, 0, 4);
    out.u16(static_cast<uint32_t>(rng()));
    out.u16(static_cast<uint32_t>(rng()));
    out.u32(static_cast<uint32_t>(rng()));
    out.u32(static_cast<uint32_t>(rng()));
    uint32_t flags = 0x10 | (rng() % 8 == 0 ? 0x02 : 0) | (rng() % 8 == 0 ? 0x01 : 0) |
                     (rng() % 16 == 0 ? 0x04 : 0) | (rng() % 2 ? 0x08 : 0);
    out.u8(offset << 4);
    out.u8(flags);
    out.u16(static_cast<uint32_t>(rng()));
    out.u16(0);
    out.u16(0);
    out.random(rng, (std::max<uint32_t>(offset, 5) - 5) * 4);
  } else {
    out.u16(static_cast<uint32_t>(rng()));
    out.u16(static_cast<uint32_t>(rng()));
    out.u16(0);
    out.u16(0);
  }

  // Payload up to the drawn length, then the IP length fields
  size_t header_end = out.bytes.size();
  if (static_cast<size_t>(length) > header_end) out.random(rng, length - header_end);
  size_t ip_end = out.bytes.size();
  if (kind == kShortIpLength) ip_end = pick(rng, static_cast<uint32_t>(header_end), static_cast<uint32_t>(ip_end));
  if (kind == kLongIpLength) ip_end += pick(rng, 1, 3000);
  if (bad_length && bad_length_kind == 2) ip_end = pick(rng, static_cast<uint32_t>(ip_start), static_cast<uint32_t>(l4_start + 3));
  if (kind != kOtherEtherType) {
    if (!ipv6) {
      out.put16(ip_start + 2, static_cast<uint32_t>(std::min<size_t>(ip_end - ip_start, 0xffff)));
    } else {
      size_t payload = ip_end >= ip_start + 40 ? ip_end - ip_start - 40 : 0;
      out.put16(ip_start + 4, static_cast<uint32_t>(std::min<size_t>(payload, 0xffff)));
    }
    if (!tcp && kind != kIpv4Other && kind != kIpv6Extension) {
      out.put16(l4_start + 4, static_cast<uint32_t>(std::min<size_t>(ip_end - l4_start, 0xffff)));
    }
  }
  if (kind == kCutInHeaders) {
    out.bytes.resize(pick(rng, 14, static_cast<uint32_t>(header_end - 1)));
  }
  if (static_cast<int>(out.bytes.size()) > options.max_length) out.bytes.resize(options.max_length);

  frame.bytes = std::move(out.bytes);
  frame.summary = std::string(kNames[kind]) + (tags ? ", " + std::to_string(tags) + " tags" : "");
  if (kind == kLengthError) frame.summary += " (case " + std::to_string(bad_length_kind) + ")";
  return frame;
}

Frame tcp_frame(const std::array<uint8_t, 4>& src, const std::array<uint8_t, 4>& dst,
                uint16_t src_port, uint16_t dst_port, uint32_t seq, uint8_t flags,
                const std::vector<uint8_t>& payload, int pad_to, const HeaderShape& shape) {
  Writer out;
  for (int i = 0; i < 6; ++i) out.u8(0x02);
  for (int i = 0; i < 6; ++i) out.u8(0x04);

  // Service tag outside a customer tag
  for (int tag = 0; tag < shape.tags; ++tag) {
    out.u16(shape.tags == 2 && tag == 0 ? 0x88A8 : 0x8100);
    out.u16(static_cast<uint32_t>(100 + tag));
  }
  out.u16(0x0800);
  out.u8(0x40 | (5 + shape.ip_option_words));
  out.u8(0);
  out.u16(static_cast<uint32_t>(40 + 4 * (shape.ip_option_words + shape.tcp_option_words) + payload.size()));
  out.u16(1);
  out.u16(0x4000);
  out.u8(64);
  out.u8(6);
  out.u16(0);
  for (uint8_t b : src) out.u8(b);
  for (uint8_t b : dst) out.u8(b);

  // Options of no-operation bytes
  for (int i = 0; i < 4 * shape.ip_option_words; ++i) out.u8(0x01);
  out.u16(src_port);
  out.u16(dst_port);
  out.u32(seq);
  out.u32(0);
  out.u8((5 + shape.tcp_option_words) << 4);
  out.u8(flags);
  out.u16(0xffff);
  out.u16(0);
  out.u16(0);
  for (int i = 0; i < 4 * shape.tcp_option_words; ++i) out.u8(0x01);
  out.bytes.insert(out.bytes.end(), payload.begin(), payload.end());
  while (static_cast<int>(out.bytes.size()) < pad_to) out.u8(0);
  Frame frame;
  frame.bytes = std::move(out.bytes);
  frame.summary = "ipv4/tcp seq " + std::to_string(seq) + ", payload " + std::to_string(payload.size());
  if (shape.tags) frame.summary += ", " + std::to_string(shape.tags) + (shape.tags == 1 ? " tag" : " tags");
  if (shape.ip_option_words) frame.summary += ", IP options " + std::to_string(4 * shape.ip_option_words);
  if (shape.tcp_option_words) frame.summary += ", TCP options " + std::to_string(4 * shape.tcp_option_words);
  return frame;
}

void set_beat_errors(Frame& frame, int beat_bytes, std::mt19937_64& rng, int percent) {
  if (percent <= 0 || static_cast<int>(rng() % 100) >= percent) return;
  size_t beats = (frame.bytes.size() + beat_bytes - 1) / beat_bytes;
  frame.beat_errors.assign(beats, 0);
  int marked = 1 + static_cast<int>(rng() % 2);
  for (int i = 0; i < marked; ++i) frame.beat_errors[rng() % beats] = 1;
  frame.summary += ", MAC error";
}

bool read_pcap(const std::string& path, std::vector<std::vector<uint8_t>>& frames,
               std::string& error) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::vector<uint8_t> data((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  if (data.size() < 24) {
    error = path + ": no pcap header";
    return false;
  }

  // Byte order from the magic number
  uint32_t magic = data[0] | data[1] << 8 | data[2] << 16 | static_cast<uint32_t>(data[3]) << 24;
  bool swapped;
  if (magic == 0xa1b2c3d4u || magic == 0xa1b23c4du) {
    swapped = false;
  } else if (magic == 0xd4c3b2a1u || magic == 0x4d3cb2a1u) {
    swapped = true;
  } else {
    error = path + ": not a classic pcap file";
    return false;
  }
  auto word = [&](size_t at) {
    uint32_t value = data[at] | data[at + 1] << 8 | data[at + 2] << 16 |
                     static_cast<uint32_t>(data[at + 3]) << 24;
    if (swapped) value = __builtin_bswap32(value);
    return value;
  };
  if (word(20) != 1) {
    error = path + ": link type " + std::to_string(word(20)) + " is not Ethernet";
    return false;
  }

  // Records
  size_t at = 24;
  while (at + 16 <= data.size()) {
    uint32_t captured = word(at + 8);
    uint32_t original = word(at + 12);
    at += 16;
    if (at + captured > data.size()) {
      error = path + ": record cut short";
      return false;
    }
    if (captured != original) {
      error = path + ": record captured short of its length";
      return false;
    }
    frames.emplace_back(data.begin() + at, data.begin() + at + captured);
    at += captured;
  }
  return true;
}

}  // namespace thr_tb
