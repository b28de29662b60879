// Model self-test
#include <algorithm>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>

#include "thr_model.h"

using namespace thr;

namespace {

int passed = 0;
int failed = 0;
const char* current = "";

void check(bool condition, const char* what, int line) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s: %s (line %d)\n", current, what, line);
  }
}

#define CHECK(condition) check((condition), #condition, __LINE__)

void begin(const char* name) {
  current = name;
  std::printf("test: %s\n", name);
}

// Frame construction
struct FrameSpec {
  std::vector<uint16_t> tags;
  uint16_t ether_type = 0;  // zero picks IPv4 or IPv6
  bool ipv6 = false;
  int version = 0;          // zero picks 4 or 6
  int ihl = 5;
  int total_adjust = 0;     // added to the IPv4 total length or IPv6 payload length
  uint16_t fragment = 0;    // flags and offset word
  uint8_t protocol = 6;
  uint8_t src_last = 1;
  uint16_t src_port = 1000;
  uint16_t dst_port = 80;
  uint32_t seq = 0;
  uint8_t tcp_flags = 0x10;
  int data_offset = 5;
  std::string payload;
  size_t pad_to = 0;
  size_t cut_to = 0;  // nonzero keeps only this many bytes
};

void put16(std::vector<uint8_t>& bytes, uint32_t value) {
  bytes.push_back(uint8_t(value >> 8));
  bytes.push_back(uint8_t(value));
}

std::vector<uint8_t> make_frame(const FrameSpec& spec) {
  std::vector<uint8_t> frame = {0x02, 0, 0, 0, 0, 2, 0x02, 0, 0, 0, 0, 1};
  for (uint16_t tag : spec.tags) {
    put16(frame, tag);
    put16(frame, 0x0005);
  }
  uint16_t ether_type = spec.ether_type ? spec.ether_type : (spec.ipv6 ? 0x86DD : 0x0800);
  put16(frame, ether_type);

  // L4 header and payload
  std::vector<uint8_t> l4;
  put16(l4, spec.src_port);
  put16(l4, spec.dst_port);
  if (spec.protocol == 6) {
    put16(l4, spec.seq >> 16);
    put16(l4, spec.seq & 0xFFFF);
    put16(l4, 0);
    put16(l4, 0);
    l4.push_back(uint8_t(spec.data_offset << 4));
    l4.push_back(spec.tcp_flags);
    put16(l4, 0xFFFF);
    put16(l4, 0);
    put16(l4, 0);
    while (l4.size() < size_t(spec.data_offset) * 4) l4.push_back(0);
  } else {
    put16(l4, uint32_t(8 + spec.payload.size()));
    put16(l4, 0);
  }
  l4.insert(l4.end(), spec.payload.begin(), spec.payload.end());

  // IP header
  if (!spec.ipv6) {
    int version = spec.version ? spec.version : 4;
    frame.push_back(uint8_t((version << 4) | spec.ihl));
    frame.push_back(0);
    put16(frame, uint32_t(std::max(spec.ihl, 5) * 4 + int(l4.size()) + spec.total_adjust));
    put16(frame, 1);
    put16(frame, spec.fragment);
    frame.push_back(64);
    frame.push_back(spec.protocol);
    put16(frame, 0);
    for (uint8_t byte : {10, 0, 0, int(spec.src_last)}) frame.push_back(byte);
    for (uint8_t byte : {10, 0, 0, 2}) frame.push_back(byte);
    for (int i = 20; i < spec.ihl * 4; ++i) frame.push_back(1);
  } else {
    int version = spec.version ? spec.version : 6;
    frame.push_back(uint8_t(version << 4));
    frame.push_back(0);
    put16(frame, 0);
    put16(frame, uint32_t(int(l4.size()) + spec.total_adjust));
    frame.push_back(spec.protocol);
    frame.push_back(64);
    for (int i = 0; i < 16; ++i) frame.push_back(i == 0 ? 0x20 : i == 15 ? spec.src_last : 0);
    for (int i = 0; i < 16; ++i) frame.push_back(i == 0 ? 0x20 : i == 15 ? 2 : 0);
  }
  frame.insert(frame.end(), l4.begin(), l4.end());
  while (frame.size() < spec.pad_to) frame.push_back(0xEE);
  if (spec.cut_to) frame.resize(spec.cut_to);
  return frame;
}

std::vector<uint8_t> bytes_of(const std::string& text) {
  return std::vector<uint8_t>(text.begin(), text.end());
}

// Table words as the formats define them
TableWords words(std::initializer_list<uint32_t> values) {
  TableWords result{};
  size_t i = 0;
  for (uint32_t value : values) result[i++] = value;
  return result;
}

uint32_t window_word(uint32_t lo, uint32_t hi) { return lo | (hi << 16); }

// Rule-list word naming (entry, slot) pairs, each in column entry mod 4
TableWords list_word(std::initializer_list<std::pair<uint32_t, uint32_t>> pairs) {
  TableWords result{};
  for (auto [entry, slot] : pairs) {
    uint32_t column = 1u | (slot << 1) | ((entry >> 2) << 3);
    result[(entry % 4) / 2] |= column << (16 * (entry % 2));
  }
  return result;
}

void add_any_class(Model& model, uint32_t entry) {
  model.table_write(kTableClass, entry, words({1u | (1u << 3), (1u << 8) | (1u << 24),
                                               (1u << 8) | (1u << 24), 0}));
}

uint32_t list_pointer_word(uint32_t pointer, uint32_t count) { return pointer | (count << 16); }

void add_short(Model& model, uint32_t entry, const std::string& text, uint32_t lo, uint32_t hi,
               uint32_t pointer = 0, uint32_t count = 0) {
  uint32_t word = uint32_t(text.size()) << 24;
  for (size_t i = 0; i < text.size(); ++i) word |= uint32_t(uint8_t(text[i])) << (8 * i);
  model.table_write(kTableShort, entry,
                    words({word, window_word(lo, hi), list_pointer_word(pointer, count)}));
}

// All-zero seeds give hash 0 for every window, so bit 0 of word 0 loads every string
// and every string of a class starts its chain at bucket 0.
void open_zero_hash(Model& model, int cls) {
  for (int hash = 0; hash < 4; ++hash)
    model.table_write(uint8_t(kTableBloomBase + 4 * cls + hash), 0, words({1}));
}

void add_signature(Model& model, int cls, uint32_t entry, uint32_t id, const std::string& text,
                   uint32_t lo = 0, uint32_t hi = 16383, uint32_t pointer = 0, uint32_t count = 0) {
  TableWords value{};
  value[0] = 1u | (uint32_t(text.size()) << 1) | (id << 16);
  for (size_t i = 0; i < text.size(); ++i)
    value[1 + i / 4] |= uint32_t(uint8_t(text[i])) << (8 * (i % 4));
  value[17] = list_pointer_word(pointer, count);
  value[18] = window_word(lo, hi);
  model.table_write(uint8_t(kTableSigBase + cls), entry, value);
}

// Rule-table entry, reporting its own entry number as rule ID unless given another
void add_rule(Model& model, uint32_t entry, uint32_t mask, uint32_t cls,
              std::array<uint32_t, 4> windows, int64_t rule_id = -1) {
  uint32_t id = rule_id < 0 ? entry : uint32_t(rule_id);
  model.table_write(kTableRule, entry,
                    words({1u | (mask << 1) | (cls << 8) | (id << 16), windows[0], windows[1],
                           windows[2], windows[3]}));
}

constexpr uint32_t kAny = (16383u << 16);

FrameSpec tcp(uint32_t seq, const std::string& payload, uint8_t flags = 0x10) {
  FrameSpec spec;
  spec.seq = seq;
  spec.payload = payload;
  spec.tcp_flags = flags;
  return spec;
}

// Parsing
void test_parse_basic() {
  begin("IPv4 TCP fields and padding");
  FrameSpec spec = tcp(0x01020304, "abcd", 0x18);
  spec.pad_to = 64;
  auto parse = parse_frame(make_frame(spec), false, true);

  // 14 + 20 + 20 + 4 = 58 bytes of headers and data, 6 bytes of padding not searched
  CHECK(parse.header.ip_valid && !parse.header.ipv6 && parse.header.l4_valid);
  CHECK(parse.header.tcp && parse.header.protocol == 6);
  CHECK(parse.header.src_port == 1000 && parse.header.dst_port == 80);
  CHECK(parse.header.seq == 0x01020304 && parse.header.tcp_flags == 0x18);
  CHECK(parse.header.payload_len == 4);
  CHECK(parse.payload == bytes_of("abcd"));
  CHECK(!parse.not_inspected && !parse.truncated && !parse.unsupported);

  // IPv4 a.b.c.d is held as ::ffff:a.b.c.d
  std::array<uint8_t, 16> mapped{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0xFF, 0xFF, 10, 0, 0, 1};
  CHECK(parse.header.src_addr == mapped);
  CHECK(parse.header.dst_addr[15] == 2 && parse.header.dst_addr[10] == 0xFF);

  // Inspection off empties the payload but keeps the fields
  auto off = parse_frame(make_frame(spec), false, false);
  CHECK(off.not_inspected && off.payload.empty() && off.header.l4_valid);
}

void test_parse_vlan() {
  begin("VLAN tags");
  FrameSpec spec = tcp(7, "xyz");
  spec.tags = {0x8100, 0x88A8};
  auto two = parse_frame(make_frame(spec), false, true);
  // Two tags are skipped, the IP header starts at 22
  CHECK(two.header.l4_valid && two.payload == bytes_of("xyz") && !two.unsupported);

  spec.tags = {0x88A8, 0x8100, 0x8100};
  auto three = parse_frame(make_frame(spec), false, true);
  // A third tag is unsupported
  CHECK(three.unsupported && three.not_inspected && !three.header.ip_valid);
  CHECK(three.payload.empty());

  FrameSpec arp;
  arp.ether_type = 0x0806;
  arp.pad_to = 60;
  auto other = parse_frame(make_frame(arp), false, true);
  // Any other EtherType is unsupported
  CHECK(other.unsupported && other.not_inspected && !other.truncated);
}

void test_parse_ipv4() {
  begin("IPv4 options, fragments and versions");
  FrameSpec spec = tcp(1, "data");
  spec.ihl = 7;
  auto options = parse_frame(make_frame(spec), false, true);
  // Options are skipped, the TCP header starts 28 bytes into the IP header
  CHECK(options.header.l4_valid && options.header.src_port == 1000);
  CHECK(options.payload == bytes_of("data") && options.header.payload_len == 4);

  spec = tcp(1, "data");
  spec.fragment = 0x0010;
  auto later = parse_frame(make_frame(spec), false, true);
  // Nonzero offset is a non-first fragment, not searched, nothing read past IP
  CHECK(later.fragment && !later.first_fragment && later.not_inspected);
  CHECK(later.header.ip_valid && !later.header.l4_valid && later.header.src_port == 0);

  spec.fragment = 0x2000;
  auto first = parse_frame(make_frame(spec), false, true);
  // MF with offset zero is a first fragment, parsed on
  CHECK(first.fragment && first.first_fragment && !first.not_inspected);
  CHECK(first.payload == bytes_of("data"));

  spec = tcp(1, "data");
  spec.version = 5;
  auto version = parse_frame(make_frame(spec), false, true);
  // EtherType IPv4 with version 5 is unsupported
  CHECK(version.unsupported && version.not_inspected && !version.header.ip_valid);

  spec = tcp(1, "data");
  spec.protocol = 1;
  auto icmp = parse_frame(make_frame(spec), false, true);
  // Protocol other than 6 or 17 is unsupported, but IP fields are valid
  CHECK(icmp.unsupported && icmp.header.ip_valid && icmp.header.protocol == 1);
  CHECK(!icmp.header.l4_valid);
}

void test_parse_ipv6_udp() {
  begin("IPv6 and UDP");
  FrameSpec spec = tcp(0xFFFFFFF0u, "v6 payload");
  spec.ipv6 = true;
  auto v6 = parse_frame(make_frame(spec), false, true);
  // Addresses are held as on the wire, byte 0 first
  CHECK(v6.header.ip_valid && v6.header.ipv6 && v6.header.l4_valid);
  CHECK(v6.header.src_addr[0] == 0x20 && v6.header.src_addr[15] == 1);
  CHECK(v6.header.seq == 0xFFFFFFF0u && v6.payload == bytes_of("v6 payload"));

  spec.protocol = 0;
  auto hop = parse_frame(make_frame(spec), false, true);
  // Every extension header is unsupported
  CHECK(hop.unsupported && hop.not_inspected && hop.header.protocol == 0);

  FrameSpec udp = tcp(0, "query");
  udp.protocol = 17;
  udp.pad_to = 60;
  auto datagram = parse_frame(make_frame(udp), false, true);
  // UDP header is 8 bytes, padding is not payload
  CHECK(datagram.header.l4_valid && !datagram.header.tcp && datagram.header.seq == 0);
  CHECK(datagram.payload == bytes_of("query") && datagram.header.payload_len == 5);
}

void test_parse_lengths() {
  begin("length errors and truncation");
  FrameSpec spec = tcp(1, "data");
  spec.ihl = 4;
  auto ihl = parse_frame(make_frame(spec), false, true);
  // IHL below 5 is a length error, and the IP header is not valid
  CHECK(ihl.length_error && ihl.not_inspected && !ihl.header.ip_valid);

  spec = tcp(1, "data");
  spec.total_adjust = -30;
  auto total = parse_frame(make_frame(spec), false, true);
  // Total length 14 is below IHL x 4
  CHECK(total.length_error && total.not_inspected && total.header.ip_valid);

  spec = tcp(1, "data");
  spec.data_offset = 4;
  auto offset = parse_frame(make_frame(spec), false, true);
  // Data offset below 5 is a length error
  CHECK(offset.length_error && !offset.header.l4_valid && offset.not_inspected);

  spec = tcp(1, "");
  spec.data_offset = 6;
  spec.total_adjust = -4;
  auto beyond = parse_frame(make_frame(spec), false, true);
  // Data offset x 4 = 24 above an IP payload of 20
  CHECK(beyond.length_error && !beyond.header.l4_valid);

  FrameSpec udp = tcp(0, "");
  udp.protocol = 17;
  udp.total_adjust = -2;
  auto short_udp = parse_frame(make_frame(udp), false, true);
  // UDP IP payload of 6 is below 8
  CHECK(short_udp.length_error && short_udp.not_inspected);

  spec = tcp(1, "0123456789");
  spec.cut_to = 14 + 20 + 10;
  auto inside = parse_frame(make_frame(spec), false, true);
  // Ends inside the TCP header, so truncated and not searched
  CHECK(inside.truncated && inside.ends_in_headers && inside.not_inspected);
  CHECK(inside.header.ip_valid && !inside.header.l4_valid && inside.payload.empty());

  spec.cut_to = 14 + 20 + 20 + 6;
  auto after = parse_frame(make_frame(spec), false, true);
  // Ends after the L4 header, searched over the 6 bytes present
  CHECK(after.truncated && !after.ends_in_headers && !after.not_inspected);
  CHECK(after.payload == bytes_of("012345") && after.header.payload_len == 10);

  std::vector<uint8_t> runt(10, 0);
  auto tiny = parse_frame(runt, true, true);
  // Ends before the EtherType
  CHECK(tiny.truncated && tiny.not_inspected && tiny.mac_error && !tiny.unsupported);
}

// Header classes
void test_classes() {
  begin("header classes");
  Build build = Build::large();
  TableBank bank(build);

  // Address 0 is 10.0.0.0/24 IPv4, address 1 is 2000::/16 IPv6
  bank.write(kTableAddress, 0, words({0x0A000000, 0x0000FFFF, 0, 0, 24u | (1u << 31)}));
  bank.write(kTableAddress, 1, words({0, 0, 0, 0x20000000, 16u | (1u << 8) | (1u << 31)}));
  bank.write(kTablePortRange, 0, words({80u | (80u << 16)}));
  bank.write(kTablePortRange, 1, words({1000u | (2000u << 16)}));

  // Class 0 any, 1 IPv4 TCP from address 0, 2 IPv6 source, 3 not from address 0
  bank.write(kTableClass, 0, words({1u | (1u << 3), (1u << 8) | (1u << 24),
                                    (1u << 8) | (1u << 24), 0}));
  bank.write(kTableClass, 1, words({1u | (1u << 1) | (6u << 8), 0u | (1u << 24),
                                    (1u << 8) | (1u << 24), 0}));
  bank.write(kTableClass, 2, words({1u | (2u << 1) | (1u << 3), 1u | (1u << 24),
                                    (1u << 8) | (1u << 24), 0}));
  bank.write(kTableClass, 3, words({1u | (1u << 3), (1u << 9) | (1u << 24),
                                    (1u << 8) | (1u << 24), 0}));
  // Class 4 source port in range 1, destination port 80; 5 SYN without ACK
  bank.write(kTableClass, 4, words({1u | (3u << 1) | (1u << 3), (1u << 8) | (1u << 24),
                                    1u | (0u << 16), 0}));
  bank.write(kTableClass, 5, words({1u | (1u << 3), (1u << 8) | (1u << 24),
                                    (1u << 8) | (1u << 24), 0x02u | (0x12u << 8)}));
  // Class 6 is not valid; class 7 uses address index 64, which drops to 0
  bank.write(kTableClass, 6, words({0u | (1u << 3), (1u << 8) | (1u << 24),
                                    (1u << 8) | (1u << 24), 0}));
  bank.write(kTableClass, 7, words({1u | (1u << 3), 64u | (1u << 24),
                                    (1u << 8) | (1u << 24), 0}));

  auto v4 = parse_frame(make_frame(tcp(1, "x", 0x02)), false, true).header;
  auto classes = class_vector(build, bank, v4);
  CHECK(classes.size() == 256);
  CHECK(classes[0] && classes[1] && !classes[2] && !classes[3]);
  CHECK(classes[4] && classes[5] && !classes[6] && classes[7]);

  FrameSpec spec = tcp(1, "x", 0x12);
  spec.ipv6 = true;
  auto v6 = parse_frame(make_frame(spec), false, true).header;
  classes = class_vector(build, bank, v6);
  // IPv6 fails family 1 and the IPv4 entry, so the inverted entry matches
  CHECK(classes[0] && !classes[1] && classes[2] && classes[3] && classes[4] && !classes[5]);

  spec = tcp(1, "x");
  spec.src_last = 1;
  spec.tags = {0x8100, 0x8100, 0x8100};
  auto none = parse_frame(make_frame(spec), false, true).header;
  classes = class_vector(build, bank, none);
  // No IP: only family 0 classes with "any" or inverted conditions hold
  CHECK(classes[0] && !classes[1] && !classes[2] && classes[3] && !classes[4] && !classes[5]);

  TableWords back = bank.read(kTableClass, 7);
  // Index fields keep only the table width, 6 bits for 64 addresses
  CHECK((back[1] & 0xFF) == 0);
}

// Table read-back
void test_tables() {
  begin("table bank shapes");
  Build build = Build::large();
  TableBank bank(build);
  CHECK(bank.valid_index(kTableAddress, 63) && !bank.valid_index(kTableAddress, 64));
  CHECK(bank.valid_index(kTableH3Seed, 895) && !bank.valid_index(kTableH3Seed, 896));
  CHECK(bank.valid_index(0x2B, 255) && !bank.valid_index(0x2C, 0));
  CHECK(bank.valid_index(0x36, 1279) && !bank.valid_index(0x36, 1280) && !bank.valid_index(0x37, 0));
  CHECK(!bank.valid_index(0x04, 0) && !bank.valid_index(0x12, 0));

  // The string table is gone, so selector 0x40 names no table
  CHECK(!bank.valid_index(0x40, 0) && !bank.valid_index(0x40, 3135));
  CHECK(bank.valid_index(kTableRuleList, 8191) && !bank.valid_index(kTableRuleList, 8192));

  // Unnamed bits read back as zero
  TableWords ones;
  ones.fill(0xFFFFFFFF);
  bank.write(kTableShort, 3, ones);
  TableWords back = bank.read(kTableShort, 3);
  CHECK(back[0] == 0x03FFFFFF && back[1] == 0x3FFF3FFF && back[2] == 0x1FFF1FFF && back[3] == 0);
  bank.write(0x34, 0, ones);
  back = bank.read(0x34, 0);
  // Class 0 keeps 7 string bytes; string ID has 12 bits, the list pointer 13
  CHECK(back[0] == 0x0FFF00FF && back[1] == 0xFFFFFFFF && back[2] == 0x00FFFFFF && !back[3]);
  CHECK(!back[16] && back[17] == 0x1FFF1FFF && back[18] == 0x3FFF3FFF);
  bank.write(0x36, 4, ones);
  back = bank.read(0x36, 4);
  CHECK(back[16] == 0xFFFFFFFF && back[17] == 0x1FFF1FFF && back[18] == 0x3FFF3FFF);
  bank.write(kTableRule, 5, ones);
  back = bank.read(kTableRule, 5);
  // Rule ID of 12 bits from bit 16
  CHECK(back[0] == 0x0FFFFF1F && back[4] == 0x3FFF3FFF && !back[5] && !back[17] && !back[18]);

  Build small = Build::small_build();
  TableBank small_bank(small);
  CHECK(!small_bank.valid_index(0x40, 0) && !small_bank.valid_index(0x40, 783));
  small_bank.write(kTableRule, 0, words({0xFFFFFFFF}));
  // Small build classes need 6 bits and rule IDs 10
  CHECK(small_bank.read(kTableRule, 0)[0] == (0x1Fu | (0x3Fu << 8) | (0x3FFu << 16)));

  // Small build list pointers keep 11 bits and counts all 13
  small_bank.write(kTableShort, 15, ones);
  small_bank.write(0x35, 319, ones);
  CHECK(small_bank.read(kTableShort, 15)[2] == 0x1FFF07FF);
  back = small_bank.read(0x35, 319);
  CHECK(back[0] == 0x03FF00FF && back[4] == 0x00FFFFFF && !back[5]);
  CHECK(back[17] == 0x1FFF07FF && back[18] == 0x3FFF3FFF);
}

// Verdict layout
void test_verdict() {
  begin("verdict bits");
  Verdict verdict;
  verdict.rule_count = 5;
  verdict.rule_ids = {1, 2, 0xFFF};
  verdict.overflow = true;
  verdict.gen_bit = true;
  uint64_t bits = verdict.pack();
  // Count at 12:0, IDs at 24:13, 36:25, 48:37, overflow 49, GEN 60
  CHECK(bits == (5ull | (1ull << 13) | (2ull << 25) | (0xFFFull << 37) | (1ull << 49) |
                 (1ull << 60)));
  Verdict flags;
  flags.not_inspected = flags.truncated = flags.context_error = true;
  CHECK(flags.pack() == ((1ull << 50) | (1ull << 54) | (1ull << 59)));
  Verdict round = Verdict::unpack(bits | (1ull << 57));
  CHECK(round.rule_count == 5 && round.rule_ids[2] == 0xFFF && round.overflow && round.gap);
  CHECK(round.gen_bit && !round.new_flow && round.pack() == (bits | (1ull << 57)));
}

// Flow hash
void test_crc() {
  begin("flow hash");
  // zlib crc32 of 37 zero bytes, computed with Python's zlib
  CHECK(flow_crc32(HeaderFields{}) == 0x24D17F64u);

  // 10.0.0.1:1000 to 10.0.0.2:80 TCP, also from zlib
  auto header = parse_frame(make_frame(tcp(1, "")), false, true).header;
  CHECK(flow_crc32(header) == 0x5B90AEF9u);

  Model model(Build::large());
  model.set_ctrl(true, true);
  model.swap();
  auto result = model.process(make_frame(tcp(1, "", 0x02)), false);
  // Low 16 bits index the context
  CHECK(result.uses_context && result.context_index == 0xAEF9);

  Model small(Build::small_build());
  small.set_ctrl(true, true);
  add_short(small, 0, "z", 0, 16383);
  small.swap();
  result = small.process(make_frame(tcp(1, "az", 0x02)), false);
  // Small build: 14 index bits, short entry 0 is string 768
  CHECK(result.context_index == (0xAEF9 & 0x3FFF));
  CHECK(result.events.size() == 1 && result.events[0].first == 768);
}

// Generations and strings
void load_basics(Model& model) {
  add_any_class(model, 0);
  open_zero_hash(model, 0);
  open_zero_hash(model, 1);
}

void test_generations() {
  begin("generations and short strings");
  Model model(Build::large());
  load_basics(model);
  model.set_ctrl(true, false);
  add_short(model, 0, "ab", 0, 16383, 0, 1);
  model.table_write(kTableRuleList, 0, list_word({{1, 0}}));
  // Rule 1 is column 1, W0[31:16]: valid, slot 0, field 0
  CHECK(model.table_read(kTableRuleList, 0)[0] == 0x00010000u);

  FrameSpec spec = tcp(1, "xxab");
  spec.protocol = 17;
  auto before = model.process(make_frame(spec), false);
  // No generation valid: not inspected, packet 0
  CHECK(before.verdict.not_inspected && before.pkt_num == 0 && before.rules.empty());

  model.swap();
  add_rule(model, 1, 1, 0, {kAny, 0, 0, 0});  // into the new shadow, bank 0
  auto missing = model.process(make_frame(spec), false);
  CHECK(!missing.verdict.not_inspected && missing.pkt_num == 1 && missing.verdict.gen_bit);
  CHECK(missing.events.size() == 1 && missing.events[0].first == 3072);
  // "ab" ends at 3, and the rule of its list went to the shadow bank
  CHECK(missing.events[0].second == 3);
  CHECK(missing.rules.empty() && !missing.duplicate_ids);

  model.table_write(kTableRule, 1, TableWords{});
  model.swap();
  // Bank 0 is active now and has no short string
  auto swapped = model.process(make_frame(spec), false);
  CHECK(swapped.gen == 2 && !swapped.verdict.gen_bit && swapped.events.empty());

  model.reset();
  model.set_ctrl(true, false);
  auto after_reset = model.process(make_frame(spec), false);
  // Reset leaves no generation valid and restarts packet numbers
  CHECK(after_reset.pkt_num == 0 && after_reset.gen == 0 && after_reset.verdict.not_inspected);
  CHECK(!model.gen_valid() && model.gen_number() == 0);
}

void test_bounds() {
  begin("string bounds");
  Model model(Build::large());
  load_basics(model);
  model.set_ctrl(true, false);
  add_short(model, 0, "a", 2, 5);
  add_short(model, 1, "b", 0, 1);
  add_signature(model, 0, 0, 5, "WXYZ", 3, 16383);
  add_signature(model, 0, 1, 6, "QRST", 0, 2);
  model.swap();

  FrameSpec spec = tcp(1, "a-a-bWXYZWXYZaQRSTb");
  spec.protocol = 17;
  auto result = model.process(make_frame(spec), false);
  std::map<uint32_t, uint32_t> events(result.events.begin(), result.events.end());
  // "a" ends at 0 and 2; LO 2 takes 2, inside HI 5
  CHECK(events.count(3072) && events[3072] == 2);
  // "b" first ends at 4, beyond HI 1, so no event although it also ends at 18
  CHECK(!events.count(3073));
  // "WXYZ" ends at 8, at or after LO 3
  CHECK(events.count(5) && events[5] == 8);
  // "QRST" first ends at 17, above HI 2
  CHECK(!events.count(6));
  CHECK(result.events.size() == 2);
}

void test_rules() {
  begin("rules, windows and classes");
  Model model(Build::large());
  load_basics(model);
  model.set_ctrl(true, false);

  // Class 1 needs destination port 443, which the packet does not have
  model.table_write(kTablePortRange, 0, words({443u | (443u << 16)}));
  model.table_write(kTableClass, 1, words({1u | (1u << 3), (1u << 8) | (1u << 24),
                                           (1u << 8) | (0u << 16), 0}));
  add_short(model, 0, "k", 0, 16383, 0, 2);
  add_short(model, 1, "m", 0, 16383, 2, 1);
  // "k" names rules 4 slot 0, 8 slot 0, 9 slot 1, 12, 13, 14 slot 0 and 21 slot 0
  model.table_write(kTableRuleList, 0, list_word({{4, 0}, {9, 1}, {14, 0}}));
  model.table_write(kTableRuleList, 1, list_word({{8, 0}, {13, 0}}));
  model.table_write(kTableRuleList, 2, list_word({{12, 0}, {9, 0}}));
  model.table_write(kTableRuleList, 3, list_word({{21, 0}}));

  add_rule(model, 4, 1, 0, {window_word(0, 3), 0, 0, 0});   // "k" at 5 is outside
  add_rule(model, 8, 1, 0, {window_word(5, 5), 0, 0, 0});   // exactly at 5
  add_rule(model, 9, 3, 0, {kAny, kAny, 0, 0});             // "m" slot 0, "k" slot 1
  add_rule(model, 12, 1, 0, {kAny, 0, 0, 0});               // "m"
  add_rule(model, 13, 1, 1, {kAny, 0, 0, 0});               // class 1 not set
  add_rule(model, 14, 1, 0, {kAny, 0, 0, 0});
  add_rule(model, 21, 1, 0, {kAny, 0, 0, 0});               // not in any read list
  model.swap();

  FrameSpec spec = tcp(1, "mm---k--");
  spec.protocol = 17;
  auto result = model.process(make_frame(spec), false);
  // Fired: 8, 9, 12, 14 in ascending order
  CHECK((result.rules == std::vector<uint32_t>{8, 9, 12, 14}));
  CHECK(result.verdict.rule_count == 4 && result.verdict.overflow);
  CHECK(result.verdict.rule_ids == (std::array<uint32_t, 3>{8, 9, 12}));

  spec.payload = "k";
  result = model.process(make_frame(spec), false);
  // "k" at 0 fires 4 and 14 only; 9 lacks "m"
  CHECK((result.rules == std::vector<uint32_t>{4, 14}) && !result.verdict.overflow);
  CHECK(result.verdict.rule_ids == (std::array<uint32_t, 3>{4, 14, 0}));
}

// Flow tracking
struct FlowModel {
  Model model{Build::large()};
  FlowModel() {
    load_basics(model);
    model.set_ctrl(true, true);
    // Class 1 string "SECRETKEY", ID 1024, rule 5 slot 0
    add_signature(model, 1, 0, 1024, "SECRETKEY", 0, 16383, 0, 1);
    model.table_write(kTableRuleList, 0, list_word({{5, 0}}));
    add_rule(model, 5, 1, 0, {kAny, 0, 0, 0});
    model.swap();
  }
  PacketResult send(uint32_t seq, const std::string& payload, uint8_t flags = 0x10,
                    bool mac_error = false, bool read_error = false) {
    return model.process(make_frame(tcp(seq, payload, flags)), mac_error, read_error);
  }
};

void test_straddle() {
  begin("string across segments");
  FlowModel flow;
  auto syn = flow.send(100, "", 0x02);
  // SYN creates, next = 100 + 0 + 1
  CHECK(syn.uses_context && syn.verdict.new_flow && !syn.carried);

  auto first = flow.send(101, "xxxxSECR");
  CHECK(first.carried && first.tail_len == 0 && first.rules.empty() && !first.verdict.new_flow);

  auto keepalive = flow.send(108, "");
  // Length 0 and seq before next 109: row 6, no flag, no change
  CHECK(!keepalive.carried && !keepalive.verdict.gap && !keepalive.verdict.retransmission);
  CHECK(keepalive.context_index == first.context_index);

  auto second = flow.send(109, "ETKEYzz");
  // Tail "xxxxSECR" in front, the string ends at payload position 4
  CHECK(second.carried && second.tail_len == 8);
  CHECK(second.events.size() == 1 && second.events[0].first == 1024 &&
        second.events[0].second == 4);
  CHECK((second.rules == std::vector<uint32_t>{5}) && second.verdict.rule_ids[0] == 5);

  auto image = flow.model.context_bytes(second.context_index);
  // next = 109 + 7 = 116, tail is the last 15 stream bytes
  CHECK(image[37] == 1 && image[40] == 116 && image[41] == 0 && image[56] == 15);
  CHECK(std::memcmp(image.data() + 112, "xxxxSECRETKEYzz", 15) == 0 && image[127] == 0);
  CHECK(image[36] == 6 && image[32] == 0x03 && image[33] == 0xE8 && image[35] == 80);
  CHECK(image[10] == 0xFF && image[15] == 1 && image[31] == 2);

  auto again = flow.send(116, "zz");
  // The occurrence lies wholly in the tail and is not reported again
  CHECK(again.carried && again.events.empty() && again.rules.empty());
}

void test_flow_rows() {
  begin("sequence classification rows");
  FlowModel flow;
  flow.send(1000, "", 0x02);                       // next 1001
  flow.send(1001, "xxxxSECR");                     // next 1009

  auto retransmit = flow.send(1001, "xxxxSECR");
  // Length 8 and 1001 + 8 at next: row 7, no advance
  CHECK(retransmit.verdict.retransmission && !retransmit.carried);

  auto bad = flow.send(1009, "ETKEY", 0x10, true);
  // MAC error: carried and searched, but the context does not commit
  CHECK(bad.carried && bad.verdict.mac_error && bad.rules.size() == 1);
  auto good = flow.send(1009, "ETKEY");
  CHECK(good.carried && good.rules.size() == 1);  // next still 1009

  auto gap = flow.send(2000, "ETKEY");
  // Ahead of next 1014: row 5, no tail, restarted
  CHECK(gap.verdict.gap && !gap.carried && gap.rules.empty());
  auto after_gap = flow.send(2005, "SECRETKEY");
  CHECK(after_gap.carried && after_gap.tail_len == 5 && after_gap.rules.size() == 1);

  auto overlap = flow.send(2010, "ABCDEFGHIJ");
  // 2010 before next 2014, 2020 beyond it: row 8, restarted at this packet
  CHECK(overlap.verdict.retransmission && !overlap.carried);
  auto image = flow.model.context_bytes(overlap.context_index);
  CHECK(image[40] == (2020 & 0xFF) && image[41] == (2020 >> 8) && image[56] == 10);

  auto reset = flow.send(2020, "", 0x14);
  // RST: row 3, invalidated, no flag
  CHECK(!reset.verdict.new_flow && !reset.verdict.gap && !reset.carried);
  CHECK((flow.model.context_bytes(reset.context_index)[37] & 1) == 0);
  auto reopen = flow.send(2020, "abc");
  // Valid bit clear: row 2, new flow
  CHECK(reopen.verdict.new_flow && !reopen.carried);

  auto error = flow.send(2023, "abc", 0x10, false, true);
  // Read error: row 1, created from this packet
  CHECK(error.verdict.context_error && !error.verdict.new_flow && !error.carried);

  FrameSpec cut = tcp(2026, "SECRETKEY");
  cut.cut_to = 14 + 20 + 20 + 4;
  auto truncated = flow.model.process(make_frame(cut), false);
  // Truncated after the header: searched over 4 bytes, no commit
  CHECK(truncated.carried && truncated.verdict.truncated && truncated.events.empty());
  auto follow = flow.send(2026, "x");
  CHECK(follow.carried && follow.tail_len == 3);
}

void test_flow_wrap_and_syn() {
  begin("serial wrap, FIN, SYN and other flows");
  FlowModel flow;
  flow.send(0xFFFFFFF0u, "", 0x02);                // next FFFFFFF1
  auto wrap = flow.send(0xFFFFFFF1u, "0123456789abcdefSECR");
  // next wraps to 0xFFFFFFF1 + 20 = 5
  CHECK(wrap.carried);
  auto image = flow.model.context_bytes(wrap.context_index);
  CHECK(image[40] == 5 && image[41] == 0 && image[43] == 0);
  auto old = flow.send(0xFFFFFFF8u, "89");
  // 0xFFFFFFF8 + 2 = 0xFFFFFFFA is before 5 across the wrap: row 7
  CHECK(old.verdict.retransmission && !old.verdict.gap);
  auto ahead = flow.send(0x7FFFFFFFu, "x");
  // 0x7FFFFFFF - 5 is below 2^31: ahead, row 5
  CHECK(ahead.verdict.gap);

  auto syn = flow.send(0x80000000u, "ab", 0x02);
  // SYN recreates regardless of seq: next = seq + 2 + 1
  CHECK(syn.verdict.new_flow);
  auto fin = flow.send(0x80000003u, "cd", 0x11);
  // Continued with FIN: next = next + 2 + 1
  CHECK(fin.carried && fin.tail_len == 2);
  image = flow.model.context_bytes(fin.context_index);
  CHECK(image[40] == 6 && image[43] == 0x80 && image[56] == 4);

  // Another source is another tuple, so it gets its own context or takes one over
  FrameSpec other = tcp(5, "SECRETKEY");
  other.src_last = 9;
  auto third = flow.model.process(make_frame(other), false);
  CHECK(third.verdict.new_flow && third.rules.size() == 1);

  // UDP and first fragments never use a context
  FrameSpec udp = tcp(0, "SECRETKEY");
  udp.protocol = 17;
  auto datagram = flow.model.process(make_frame(udp), false);
  CHECK(!datagram.uses_context && datagram.rules.size() == 1);
  FrameSpec fragment = tcp(0, "SECRETKEY");
  fragment.fragment = 0x2000;
  auto first = flow.model.process(make_frame(fragment), false);
  CHECK(!first.uses_context && first.verdict.fragment && first.rules.size() == 1);
}

void test_vector_generation() {
  begin("generation of the tail hit vector");
  FlowModel flow;
  auto generation = [&](uint32_t index) {
    auto image = flow.model.context_bytes(index);
    return uint32_t(image[44]) | uint32_t(image[45]) << 8 | uint32_t(image[46]) << 16 |
           uint32_t(image[47]) << 24;
  };
  flow.send(500, "", 0x02);                        // next 501
  auto data = flow.send(501, "abcdef");            // next 507
  CHECK(generation(data.context_index) == 1);

  // Row 4 at length 0 without FIN carries no tail and changes nothing, so the vector keeps generation 1
  flow.model.swap();
  auto before = flow.model.context_bytes(data.context_index);
  auto empty = flow.send(507, "");
  CHECK(!empty.carried && empty.tail_len == 0 && empty.gen == 2);
  CHECK(flow.model.context_bytes(empty.context_index) == before);

  // A FIN alone advances next by one and keeps generation 1 with its bits and tail
  auto fin = flow.send(507, "", 0x11);
  auto image = flow.model.context_bytes(fin.context_index);
  CHECK(!fin.carried && fin.tail_len == 0 && fin.events.empty());
  CHECK(image[40] == (508 & 0xFF) && image[41] == (508 >> 8) && image[56] == 6);
  CHECK(generation(fin.context_index) == 1);
  CHECK(std::equal(image.begin() + 44, image.end(), before.begin() + 44));
  CHECK(std::equal(image.begin(), image.begin() + 40, before.begin()));

  // RST keeps every field but the valid bit, then a new flow takes generation 3
  auto reset = flow.send(508, "", 0x14);
  CHECK((flow.model.context_bytes(reset.context_index)[37] & 1) == 0);
  CHECK(generation(reset.context_index) == 1 && flow.model.context_bytes(reset.context_index)[56] == 6);
  flow.model.swap();
  auto reopen = flow.send(508, "xy");
  CHECK(reopen.verdict.new_flow && generation(reopen.context_index) == 3);
}

void test_vector_bits() {
  begin("tail hit vector bits");
  FlowModel flow;
  auto vector_in = [](const std::array<uint8_t, 128>& image) {
    uint64_t vector = 0;
    for (int byte = 0; byte < 8; ++byte) vector |= uint64_t(image[48 + byte]) << (8 * byte);
    return vector;
  };
  auto stamp_in = [](const std::array<uint8_t, 128>& image) {
    return uint32_t(image[44]) | uint32_t(image[45]) << 8 | uint32_t(image[46]) << 16 |
           uint32_t(image[47]) << 24;
  };
  auto zero_below_tail = [](const std::array<uint8_t, 128>& image) {
    for (int byte = 64; byte < 127 - image[56]; ++byte) {
      if (image[byte]) return false;
    }
    return image[127] == 0;
  };

  // Generation 1 opens classes 0 and 1 to every window and closes class 2
  flow.send(500, "", 0x02);
  std::string payload(40, 'B');
  payload[0] = payload[10] = payload[24] = payload[30] = 'A';
  auto data = flow.send(501, payload);
  auto image = flow.model.context_bytes(data.context_index);
  uint64_t vector = 0;
  // Class 0 starts -6 to -4 and class 1 starts -14 to -8 all lie in the 40-byte tail
  CHECK(image[56] == 40 && stamp_in(image) == 1 && vector_in(image) == 0x3FFu);
  CHECK(flow.model.tail_vector(image, 1, vector) && vector == 0x3FFu);
  CHECK(zero_below_tail(image) && image[87] == 'A' && image[126] == 'B');

  // A 5-byte tail leaves out the class 0 window at -6, whatever the tables hold
  FrameSpec other = tcp(900, "vwxyz", 0x02);
  other.src_port = 2000;
  auto short_tail = flow.model.process(make_frame(other), false);
  auto short_image = flow.model.context_bytes(short_tail.context_index);
  CHECK(short_tail.context_index != data.context_index && short_image[56] == 5);
  CHECK(vector_in(short_image) == 0x6u && zero_below_tail(short_image));

  // Generation 2 closes classes 0 and 1, and its class 2 hash 0 is 1 for a window whose
  // first byte is odd, so a class 2 window hits when it starts on an 'A'
  flow.model.table_write(kTableH3Seed, 96, words({1}));
  flow.model.table_write(kTableBloomBase + 8, 0, words({2}));
  for (int hash = 1; hash < 4; ++hash) flow.model.table_write(uint8_t(kTableBloomBase + 8 + hash), 0, words({1}));
  flow.model.swap();

  // Starts -40, -30 and -16 are bits 33, 43 and 57; bits 10 to 32 start before the tail
  const uint64_t second = (uint64_t(1) << 33) | (uint64_t(1) << 43) | (uint64_t(1) << 57);
  CHECK(flow.model.tail_vector(image, 2, vector) && vector == second);
  CHECK(flow.model.tail_vector(image, 1, vector) && vector == 0x3FFu);

  // Count payload windows the same way, complete class 2 windows starting at 0, 10 and 24
  CHECK(flow.model.bloom_hits(bytes_of(payload), 2) == 3);
  CHECK(flow.model.bloom_hits(bytes_of(payload), 0) == 0 && flow.model.bloom_hits(bytes_of(payload), 1) == 0);
  CHECK(flow.model.bloom_hits(bytes_of(payload.substr(0, 15)), 2) == 0);

  // A pure ACK and a FIN alone both keep stamp 1 and its bits, and the FIN moves next only
  flow.send(541, "");
  CHECK(flow.model.context_bytes(data.context_index) == image);
  flow.send(541, "", 0x11);
  auto fin_image = flow.model.context_bytes(data.context_index);
  CHECK(stamp_in(fin_image) == 1 && vector_in(fin_image) == 0x3FFu && fin_image[56] == 40);
  CHECK(fin_image[40] == (542 & 0xFF) && fin_image[41] == (542 >> 8));
  CHECK(std::equal(fin_image.begin() + 44, fin_image.end(), image.begin() + 44));

  // Generation 1 stays alive while the FIN's image carries it, and a segment with payload
  // then computes the bits again under generation 2
  flow.model.swap();
  flow.model.swap();
  CHECK(flow.model.tail_vector(fin_image, 1, vector) && vector == 0x3FFu);
  CHECK(!flow.model.tail_vector(fin_image, 3, vector));
  auto restamp = flow.send(542, "BBBB");
  auto restamp_image = flow.model.context_bytes(data.context_index);
  // Generation 4 uses bank 0 as generation 2 did, so the 'A' bytes now at -44, -34 and -20 hit
  const uint64_t fourth = (uint64_t(1) << 29) | (uint64_t(1) << 39) | (uint64_t(1) << 53);
  CHECK(restamp.carried && restamp.tail_len == 40 && stamp_in(restamp_image) == 4 && restamp_image[56] == 44);
  CHECK(vector_in(restamp_image) == fourth);
  CHECK(flow.model.tail_vector(restamp_image, 4, vector) && vector == fourth);

  // RST keeps the stamp and bits of generation 4
  flow.send(546, "", 0x14);
  auto reset_image = flow.model.context_bytes(data.context_index);
  CHECK((reset_image[37] & 1) == 0 && stamp_in(reset_image) == 4 && vector_in(reset_image) == fourth);

  // A 3-byte tail is too short for any window
  auto restart = flow.send(546, "xyz", 0x02);
  auto restart_image = flow.model.context_bytes(restart.context_index);
  CHECK(restart.verdict.new_flow && stamp_in(restart_image) == 4 && restart_image[56] == 3);
  CHECK(vector_in(restart_image) == 0 && zero_below_tail(restart_image));

  // Tables of a generation are dropped at the first swap after no context carries its number
  other.seq = 950;
  other.payload.clear();
  flow.model.process(make_frame(other), false);
  flow.model.swap();
  CHECK(!flow.model.tail_vector(image, 1, vector));
  CHECK(flow.model.tail_vector(image, 4, vector) && vector == second);
  CHECK(flow.model.tail_vector(image, 5, vector) && vector == 0x3FFu);
}

void test_chain() {
  begin("bucket chains");
  Model model(Build::large());
  load_basics(model);
  model.set_ctrl(true, false);

  // Ten strings share the prefix "AAAA", so nine links chain buckets 0 to 9
  for (uint32_t i = 0; i < 10; ++i) {
    std::string text = "AAAA" + std::string(1, char('0' + i));
    add_signature(model, 0, i * 5, i, text);
    model.table_write(kTableLinkBase + 0, i, words({(i + 1) | (1u << 31)}));
  }
  // String 20 is valid but its Bloom bit is clear in class 2
  add_signature(model, 2, 0, 2048 + 20, "0123456789abcdefg");
  model.swap();

  FrameSpec spec = tcp(0, "AAAA0 AAAA7 AAAA8 AAAA9 0123456789abcdefg");
  spec.protocol = 17;
  auto result = model.process(make_frame(spec), false);
  std::map<uint32_t, uint32_t> events(result.events.begin(), result.events.end());
  // Buckets 0 to 7 are visited, so strings 0 and 7 are found and 8 and 9 are not
  CHECK(events.count(0) && events.count(7) && !events.count(8) && !events.count(9));
  CHECK(!events.count(2068) && result.events.size() == 2);
}

void test_hashes() {
  begin("H3 hashes and first buckets");
  Model model(Build::large());
  model.set_ctrl(true, false);
  add_any_class(model, 0);

  // Class 0 window 01 00 00 00 sets input bit 0 only, so hash h is seed 224h
  for (uint32_t hash = 0; hash < 4; ++hash) {
    model.table_write(kTableH3Seed, 224 * hash, words({100 + hash}));
    if (hash < 3) model.table_write(uint8_t(0x20 + hash), 3, words({0xFFu << 4}));
  }
  // Bloom bit 103 (word 3 bit 7) of hash 3 is set later; first bucket (100 ^ 7) = 99
  model.table_write(0x30, 101, words({7}));
  const std::string four("\x01\x00\x00\x00Q", 5);
  add_signature(model, 0, 99 * 5 + 2, 17, four);
  add_signature(model, 0, 100 * 5, 18, std::string("\x01\x00\x00\x00R", 5));

  // Class 1 window 00 02 00.. sets input bit 9: seed rows 32 + 9 + 224h hold 2000 + h
  for (uint32_t hash = 0; hash < 4; ++hash) {
    model.table_write(kTableH3Seed, 41 + 224 * hash, words({2000 + hash}));
    model.table_write(uint8_t(0x24 + hash), 62, words({0xFu << 16}));
  }
  // 2001 mod 256 = 209 has displacement 0, so the first bucket is 2000 mod 256 = 208
  const std::string eight("\x00\x02\x00\x00\x00\x00\x00\x00!", 9);
  add_signature(model, 1, 208 * 5, 1030, eight);
  model.swap();

  FrameSpec spec = tcp(0, "--" + four + "--" + std::string("\x01\x00\x00\x00R", 5) + eight);
  spec.protocol = 17;
  auto result = model.process(make_frame(spec), false);
  std::map<uint32_t, uint32_t> events(result.events.begin(), result.events.end());
  // Hash 3 misses its Bloom bit, so no class 0 string; "R" sits in the wrong bucket anyway
  CHECK(!events.count(17) && !events.count(18));
  // The class 1 string ends at 2 + 5 + 2 + 5 + 9 - 1 = 22
  CHECK(events.count(1030) && events[1030] == 22 && events.size() == 1);

  // Load every entry again into the shadow bank, now with hash 3 bit 103 set
  model.table_write(0x23, 3, words({0xFFu << 4}));
  for (uint32_t hash = 0; hash < 4; ++hash) {
    model.table_write(kTableH3Seed, 224 * hash, words({100 + hash}));
    model.table_write(kTableH3Seed, 41 + 224 * hash, words({2000 + hash}));
    model.table_write(uint8_t(0x20 + hash), 3, words({0xFFu << 4}));
    model.table_write(uint8_t(0x24 + hash), 62, words({0xFu << 16}));
  }
  model.table_write(0x30, 101, words({7}));
  add_signature(model, 0, 99 * 5 + 2, 17, four);
  add_signature(model, 0, 100 * 5, 18, std::string("\x01\x00\x00\x00R", 5));
  add_signature(model, 1, 208 * 5, 1030, eight);
  add_any_class(model, 0);
  model.swap();
  // Bank 0 is active; "01 00 00 00 Q" ends at 2 + 5 - 1 = 6
  result = model.process(make_frame(spec), false);
  events = std::map<uint32_t, uint32_t>(result.events.begin(), result.events.end());
  CHECK(events.count(17) && events[17] == 6 && !events.count(18) && events.count(1030));
}

// Bounds and rule lists held in the string entries
void test_string_lists() {
  begin("rule lists of signature and short entries");
  Model model(Build::large());
  load_basics(model);
  model.set_ctrl(true, false);

  // A class 1 list of three words wraps from word 8191 to words 0 and 1, and word 2 is not read
  add_signature(model, 1, 0, 1030, "WRAPWORD", 0, 16383, 8191, 3);
  model.table_write(kTableRuleList, 8191, list_word({{3, 0}}));
  model.table_write(kTableRuleList, 0, list_word({{6, 0}}));
  model.table_write(kTableRuleList, 1, list_word({{9, 1}}));
  model.table_write(kTableRuleList, 2, list_word({{10, 0}}));
  add_short(model, 0, "@", 0, 16383, 8190, 2);
  model.table_write(kTableRuleList, 8190, list_word({{9, 0}}));

  // Count 0 reads no word, although the pointer names the word of rule 10
  add_signature(model, 0, 0, 40, "NONE", 0, 16383, 2, 0);
  add_short(model, 1, "#", 0, 16383, 2, 0);
  for (uint32_t rule : {3u, 6u, 10u}) add_rule(model, rule, 1, 0, {kAny, 0, 0, 0});
  add_rule(model, 9, 3, 0, {kAny, kAny, 0, 0});
  model.swap();

  FrameSpec spec = tcp(0, "WRAPWORD@NONE#");
  spec.protocol = 17;
  auto result = model.process(make_frame(spec), false);
  std::map<uint32_t, uint32_t> events(result.events.begin(), result.events.end());
  CHECK(events.size() == 4 && events[1030] == 7 && events[3072] == 8 && events[40] == 12 &&
        events[3073] == 13);
  // Words 8191, 0 and 1 give rules 3, 6 and slot 1 of rule 9, and word 8190 slot 0 of rule 9
  CHECK((result.rules == std::vector<uint32_t>{3, 6, 9}));

  spec.payload = "WRAPWORD";
  result = model.process(make_frame(spec), false);
  CHECK((result.rules == std::vector<uint32_t>{3, 6}));

  spec.payload = "NONE#";
  result = model.process(make_frame(spec), false);
  CHECK(result.events.size() == 2 && result.rules.empty() && result.verdict.rule_count == 0);

  // A small build pointer keeps 11 bits, so 0x1FFF is word 2047 and the list wraps to word 0
  Model small(Build::small_build());
  load_basics(small);
  small.set_ctrl(true, false);
  add_signature(small, 0, 0, 7, "TINY", 0, 16383, 0x1FFF, 2);
  small.table_write(kTableRuleList, 2047, list_word({{1, 0}}));
  small.table_write(kTableRuleList, 0, list_word({{2, 0}}));
  add_rule(small, 1, 1, 0, {kAny, 0, 0, 0});
  add_rule(small, 2, 1, 0, {kAny, 0, 0, 0});
  small.swap();
  spec.payload = "TINY";
  result = small.process(make_frame(spec), false);
  CHECK(small.bank(1).read(0x34, 0)[17] == (2047u | (2u << 16)));
  CHECK(result.events.size() == 1 && (result.rules == std::vector<uint32_t>{1, 2}));
}

void test_bound_limits() {
  begin("bounds of 16,383");
  Model model(Build::large());
  load_basics(model);
  model.set_ctrl(true, false);

  // LO 16,383 lies beyond every frame. The other bounds lie above 8,191, so they need all 14 bits.
  add_signature(model, 0, 0, 1, "LOWX", 16383, 16383);
  add_signature(model, 0, 1, 2, "HIGH", 0, 16383, 0, 1);
  add_signature(model, 0, 2, 3, "EDGE", 0, 8900);
  add_signature(model, 0, 3, 4, "EDGX", 0, 8903);
  add_signature(model, 0, 4, 5, "LATE", 8900, 16383);
  add_short(model, 0, "+", 16383, 16383);
  model.table_write(kTableRuleList, 0, list_word({{11, 0}}));
  add_rule(model, 11, 1, 0, {window_word(8800, 16383), 0, 0, 0});
  model.swap();
  CHECK(model.bank(1).read(0x34, 0)[18] == 0x3FFF3FFFu && model.bank(1).read(kTableShort, 0)[1] == 0x3FFF3FFFu);

  // LOWX and LATE at 0 to 7, HIGH ends at 8896, EDGE 8900, EDGX 8904 and LATE again at 8908
  std::string payload = "LOWXLATE+" + std::string(8884, '.') + "HIGHEDGEEDGXLATELOWX+";
  FrameSpec spec = tcp(0, payload);
  spec.protocol = 17;
  auto frame = make_frame(spec);
  CHECK(frame.size() <= 9216);
  auto result = model.process(frame, false);
  std::map<uint32_t, uint32_t> events(result.events.begin(), result.events.end());
  CHECK(!events.count(1) && !events.count(3072));
  CHECK(events.count(2) && events[2] == 8896);
  CHECK(events.count(3) && events[3] == 8900);
  CHECK(!events.count(4));
  CHECK(events.count(5) && events[5] == 8908);
  CHECK(events.size() == 3 && (result.rules == std::vector<uint32_t>{11}));
}

void test_high_ids() {
  begin("signature entries with short or unused string IDs");
  Model model(Build::large());
  load_basics(model);
  model.set_ctrl(true, false);

  // ID 3,071 loads from the class-2 store; IDs 3,072 and 4,095 load nothing, and neither
  // does a class-2 ID in the class-0 store or a class-0 ID in the class-2 store, so "Z"
  // keeps the short entry's bounds and list
  open_zero_hash(model, 2);
  add_signature(model, 2, 0, 3071, "IDOK-SIXTEEN-BYT");
  add_signature(model, 0, 1, 3072, "ZZZZ", 16383, 16383, 1, 1);
  add_signature(model, 0, 2, 4095, "IDNO", 0, 16383, 1, 1);
  add_signature(model, 0, 3, 2500, "IDOK", 0, 16383, 1, 1);
  add_signature(model, 2, 1, 20, "-IDNO-ZZZZ-ZZZZZ", 0, 16383, 1, 1);
  add_short(model, 0, "Z", 0, 16383, 0, 1);
  model.table_write(kTableRuleList, 0, list_word({{8, 0}}));
  model.table_write(kTableRuleList, 1, list_word({{7, 0}}));
  add_rule(model, 7, 1, 0, {kAny, 0, 0, 0});
  add_rule(model, 8, 1, 0, {kAny, 0, 0, 0});
  model.swap();

  FrameSpec spec = tcp(0, "IDOK-SIXTEEN-BYT-IDNO-ZZZZ-ZZZZZ");
  spec.protocol = 17;
  auto result = model.process(make_frame(spec), false);
  std::map<uint32_t, uint32_t> events(result.events.begin(), result.events.end());
  CHECK(events.size() == 2 && events.count(3071) && events[3071] == 15);
  CHECK(events.count(3072) && events[3072] == 22 && !events.count(4095) && !events.count(2500) &&
        !events.count(20));
  CHECK((result.rules == std::vector<uint32_t>{8}) && !result.duplicate_ids);

  // Small build: 767 loads, 768 and 1,023 do not
  Model small(Build::small_build());
  load_basics(small);
  small.set_ctrl(true, false);
  add_signature(small, 0, 0, 767, "IDOK");
  add_signature(small, 0, 1, 768, "IDNO");
  add_signature(small, 0, 2, 1023, "IDXX");
  open_zero_hash(small, 2);
  add_signature(small, 2, 3, 767, "IDXX-IDNO-IDOK-S");
  add_signature(small, 1, 4, 300, "IDNO-IDOK-S", 0, 16383, 1, 1);
  add_signature(small, 1, 3, 200, "IDXX-IDNO", 0, 16383, 1, 1);
  small.swap();
  spec.payload = "IDXX-IDNO-IDOK-S";
  result = small.process(make_frame(spec), false);
  std::map<uint32_t, uint32_t> small_events(result.events.begin(), result.events.end());
  CHECK(small_events.size() == 2 && small_events.count(767) && small_events[767] == 15 &&
        small_events.count(300) && small_events[300] == 15);
}

void test_bank_fields() {
  begin("string entry fields of both banks across swaps");
  Model model(Build::large());
  model.set_ctrl(true, false);
  auto load = [&](uint32_t lo, uint32_t sig_word, uint32_t sig_rule, uint32_t short_hi,
                  uint32_t short_word, uint32_t short_rule) {
    load_basics(model);
    add_signature(model, 1, 0, 1100, "BANKWORD", lo, 16383, sig_word, 1);
    add_short(model, 5, "!", 0, short_hi, short_word, 1);
    model.table_write(kTableRuleList, sig_word, list_word({{sig_rule, 0}}));
    model.table_write(kTableRuleList, short_word, list_word({{short_rule, 0}}));
    add_rule(model, sig_rule, 1, 0, {kAny, 0, 0, 0});
    add_rule(model, short_rule, 1, 0, {kAny, 0, 0, 0});
  };

  // Generation 1 runs on bank 1 and generation 2 on bank 0
  load(0, 100, 1, 16383, 101, 2);
  model.swap();
  load(9, 200, 3, 0, 201, 4);
  model.swap();
  CHECK(model.bank(1).read(0x35, 0)[17] == (100u | (1u << 16)) && model.bank(1).read(0x35, 0)[18] == kAny);
  CHECK(model.bank(0).read(0x35, 0)[17] == (200u | (1u << 16)) && model.bank(0).read(0x35, 0)[18] == (9u | kAny));
  CHECK(model.bank(1).read(kTableShort, 5)[2] == (101u | (1u << 16)) &&
        model.bank(0).read(kTableShort, 5)[2] == (201u | (1u << 16)));

  FrameSpec spec = tcp(0, "BANKWORD!BANKWORD!");
  spec.protocol = 17;
  auto second = model.process(make_frame(spec), false);
  std::map<uint32_t, uint32_t> events(second.events.begin(), second.events.end());
  // LO 9 skips the occurrence ending at 7, and HI 0 drops "!" at 8
  CHECK(second.gen == 2 && events.size() == 1 && events[1100] == 16);
  CHECK((second.rules == std::vector<uint32_t>{3}));

  model.swap();
  auto third = model.process(make_frame(spec), false);
  events = std::map<uint32_t, uint32_t>(third.events.begin(), third.events.end());
  CHECK(third.gen == 3 && events.size() == 2 && events[1100] == 7 && events[3077] == 8);
  CHECK((third.rules == std::vector<uint32_t>{1, 2}));

  model.swap();
  auto fourth = model.process(make_frame(spec), false);
  CHECK(fourth.events == second.events && fourth.rules == second.rules);
}

void test_duplicate_ids() {
  begin("one string ID in two signature entries");
  Model model(Build::large());
  load_basics(model);
  model.set_ctrl(true, false);
  add_signature(model, 0, 0, 9, "DUPA", 0, 16383, 0, 1);
  add_signature(model, 0, 1, 9, "DUPLICA", 4, 16383, 1, 1);
  model.table_write(kTableRuleList, 0, list_word({{1, 0}}));
  model.table_write(kTableRuleList, 1, list_word({{2, 0}}));
  add_rule(model, 1, 1, 0, {kAny, 0, 0, 0});
  add_rule(model, 2, 1, 0, {kAny, 0, 0, 0});
  model.swap();

  // The model keeps one of the entries, and the packet is marked as having unspecified rules
  FrameSpec spec = tcp(0, "DUPLICA-DUPA");
  spec.protocol = 17;
  auto result = model.process(make_frame(spec), false);
  CHECK(result.duplicate_ids && result.events.size() == 1 && result.events[0].first == 9);
  CHECK(result.verdict.rule_count == result.rules.size() && result.rules.size() == 1);

  // A packet that is not searched has nothing unspecified
  model.set_ctrl(false, false);
  result = model.process(make_frame(spec), false);
  CHECK(result.verdict.not_inspected && !result.duplicate_ids && result.rules.empty());

  // The next generation gives the ID one entry again
  model.set_ctrl(true, false);
  load_basics(model);
  add_signature(model, 0, 0, 9, "DUPA", 0, 16383, 0, 1);
  model.table_write(kTableRuleList, 0, list_word({{1, 0}}));
  add_rule(model, 1, 1, 0, {kAny, 0, 0, 0});
  model.swap();
  result = model.process(make_frame(spec), false);
  CHECK(!result.duplicate_ids && result.events.size() == 1 && result.events[0].second == 11);
  CHECK((result.rules == std::vector<uint32_t>{1}));
}

void test_entry_ids() {
  begin("rule IDs stored in entries");
  Model model(Build::large());
  load_basics(model);
  model.set_ctrl(true, false);

  // "e" names entries 0, 1, 2, 3, 64 and 4095, whose IDs descend as the entries ascend. Entry 7
  // holds ID 0 and fires with "f" only, and entry 2's number is the ID of entry 64.
  add_short(model, 0, "e", 0, 16383, 0, 2);
  add_short(model, 1, "f", 0, 16383, 2, 1);
  model.table_write(kTableRuleList, 0, list_word({{0, 0}, {1, 0}, {2, 0}, {3, 0}}));
  model.table_write(kTableRuleList, 1, list_word({{64, 0}, {4095, 0}}));
  model.table_write(kTableRuleList, 2, list_word({{7, 0}}));
  add_rule(model, 0, 1, 0, {kAny, 0, 0, 0}, 4000);
  add_rule(model, 1, 1, 0, {kAny, 0, 0, 0}, 3000);
  add_rule(model, 2, 1, 0, {kAny, 0, 0, 0}, 900);
  add_rule(model, 3, 1, 0, {kAny, 0, 0, 0}, 65);
  add_rule(model, 64, 1, 0, {kAny, 0, 0, 0}, 2);
  add_rule(model, 4095, 1, 0, {kAny, 0, 0, 0}, 1);
  add_rule(model, 7, 1, 0, {kAny, 0, 0, 0}, 0);
  model.swap();

  FrameSpec spec = tcp(0, "e");
  spec.protocol = 17;
  auto result = model.process(make_frame(spec), false);
  // The three lowest stored IDs come from the three highest entries
  CHECK((result.rules == std::vector<uint32_t>{1, 2, 65, 900, 3000, 4000}));
  CHECK(result.verdict.rule_count == 6 && result.verdict.overflow);
  CHECK(result.verdict.rule_ids == (std::array<uint32_t, 3>{1, 2, 65}));

  // ID 0 fires like any other and reads as zero in the verdict
  spec.payload = "f";
  result = model.process(make_frame(spec), false);
  CHECK((result.rules == std::vector<uint32_t>{0}) && result.verdict.rule_count == 1);
  CHECK(result.verdict.rule_ids == (std::array<uint32_t, 3>{0, 0, 0}) && !result.verdict.overflow);
  CHECK(model.bank(1).read(kTableRule, 4095)[0] == 0x00010003u &&
        model.bank(1).read(kTableRule, 0)[0] == 0x0FA00003u);

  begin("one rule ID in two fired entries");
  Model twice(Build::large());
  load_basics(twice);
  twice.set_ctrl(true, false);

  // Entries 10 and 75 (banks 10 and 11) both report ID 42, and entry 5 reports 50 and entry 6 60
  add_short(twice, 0, "d", 0, 16383, 0, 1);
  add_short(twice, 1, "g", 0, 16383, 1, 2);
  twice.table_write(kTableRuleList, 0, list_word({{10, 0}, {75, 0}, {5, 0}}));
  twice.table_write(kTableRuleList, 1, list_word({{75, 1}, {6, 0}}));
  twice.table_write(kTableRuleList, 2, list_word({{10, 1}}));
  add_rule(twice, 10, 1, 0, {kAny, kAny, 0, 0}, 42);
  add_rule(twice, 75, 3, 0, {kAny, kAny, 0, 0}, 42);
  add_rule(twice, 5, 1, 0, {kAny, 0, 0, 0}, 50);
  add_rule(twice, 6, 1, 0, {kAny, 0, 0, 0}, 60);
  twice.swap();

  // "d" alone fires entries 10 and 5, and entry 75 lacks slot 1
  spec.payload = "d";
  result = twice.process(make_frame(spec), false);
  CHECK((result.rules == std::vector<uint32_t>{42, 50}) && result.verdict.rule_count == 2);

  // With "g" both entries of ID 42 fire, so the ID is counted twice and takes two places
  spec.payload = "dg";
  result = twice.process(make_frame(spec), false);
  CHECK((result.rules == std::vector<uint32_t>{42, 42, 50, 60}));
  CHECK(result.verdict.rule_count == 4 && result.verdict.overflow);
  CHECK(result.verdict.rule_ids == (std::array<uint32_t, 3>{42, 42, 50}) && !result.duplicate_ids);

  begin("rule ID field read back");
  Model small(Build::small_build());
  load_basics(small);
  small.set_ctrl(true, false);

  // A small build keeps 10 ID bits, so ID 0xABC is stored, read and reported as 0x2BC
  add_short(small, 0, "s", 0, 16383, 0, 1);
  small.table_write(kTableRuleList, 0, list_word({{1023, 0}}));
  add_rule(small, 1023, 1, 0, {kAny, 0, 0, 0}, 0xABC);
  CHECK(small.table_read(kTableRule, 1023)[0] == (0x3u | (0x2BCu << 16)));
  small.swap();
  spec.payload = "s";
  result = small.process(make_frame(spec), false);
  CHECK((result.rules == std::vector<uint32_t>{0x2BC}) && result.verdict.rule_ids[0] == 0x2BC);

  // The large build keeps all 12 bits, and each bank keeps its own IDs across a swap
  Model large(Build::large());
  add_rule(large, 9, 1, 0, {kAny, 0, 0, 0}, 0xABC);
  large.swap();
  add_rule(large, 9, 1, 0, {kAny, 0, 0, 0}, 0x123);
  CHECK(large.bank(1).read(kTableRule, 9)[0] == (0x3u | (0xABCu << 16)));
  CHECK(large.bank(0).read(kTableRule, 9)[0] == (0x3u | (0x123u << 16)));
  CHECK(large.table_read(kTableRule, 9)[0] >> 16 == 0x123);
}

// Brute-force search over the whole stream of one flow cut into random segments
void test_random_stream() {
  begin("random segments against a search of the whole stream");
  std::mt19937 rng(1);
  auto random_text = [&](size_t length) {
    std::string text;
    for (size_t i = 0; i < length; ++i) text += char('a' + rng() % 2);
    return text;
  };

  for (int round = 0; round < 20; ++round) {
    Model model(Build::large());
    model.set_ctrl(true, true);
    add_any_class(model, 0);
    std::vector<std::pair<uint32_t, std::string>> strings;

    // Three short strings and four strings per Bloom class, all in bucket 0
    for (uint32_t entry = 0; entry < 3; ++entry) {
      strings.emplace_back(3072 + entry, random_text(1 + rng() % 3));
      add_short(model, entry, strings.back().second, 0, 16383);
    }
    const uint32_t min_length[3] = {4, 8, 16};
    const uint32_t spread[3] = {4, 8, 49};
    for (int cls = 0; cls < 3; ++cls) {
      open_zero_hash(model, cls);
      for (uint32_t slot = 0; slot < 4; ++slot) {
        uint32_t id = 1024 * cls + slot;
        strings.emplace_back(id, random_text(min_length[cls] + rng() % spread[cls]));
        add_signature(model, cls, slot, id, strings.back().second);
      }
    }
    model.swap();

    // Plant every string a few times in the stream
    std::string stream = random_text(1500);
    for (const auto& [id, text] : strings) {
      for (int copy = 0; copy < 3; ++copy) {
        size_t at = rng() % (stream.size() - text.size());
        stream.replace(at, text.size(), text);
      }
    }

    uint32_t seq = rng();
    model.process(make_frame(tcp(seq, "", 0x02)), false);
    seq += 1;
    int mismatches = 0;
    for (size_t start = 0; start < stream.size();) {
      size_t length = std::min<size_t>(rng() % 150, stream.size() - start);
      auto result = model.process(make_frame(tcp(seq, stream.substr(start, length))), false);
      std::map<uint32_t, uint32_t> got(result.events.begin(), result.events.end());

      // First end inside this segment of each string
      std::map<uint32_t, uint32_t> want;
      for (const auto& [id, text] : strings) {
        for (size_t end = start; end < start + length; ++end) {
          if (end + 1 < text.size()) continue;
          if (stream.compare(end + 1 - text.size(), text.size(), text) == 0) {
            want[id] = uint32_t(end - start);
            break;
          }
        }
      }
      if (got != want || result.carried != (length > 0)) ++mismatches;
      seq += uint32_t(length);
      start += length;
    }
    CHECK(mismatches == 0);
  }
}

}  // namespace

int main() {
  test_parse_basic();
  test_parse_vlan();
  test_parse_ipv4();
  test_parse_ipv6_udp();
  test_parse_lengths();
  test_classes();
  test_tables();
  test_verdict();
  test_crc();
  test_generations();
  test_bounds();
  test_rules();
  test_straddle();
  test_flow_rows();
  test_flow_wrap_and_syn();
  test_vector_generation();
  test_vector_bits();
  test_chain();
  test_hashes();
  test_string_lists();
  test_bound_limits();
  test_high_ids();
  test_bank_fields();
  test_duplicate_ids();
  test_entry_ids();
  test_random_stream();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
