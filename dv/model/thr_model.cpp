// Transaction-level model
#include "thr_model.h"

#include <algorithm>
#include <iterator>
#include <set>

namespace thr {

namespace {

constexpr uint32_t kBucketEntries = 5;
constexpr int kSignatureBytesKept[3] = {7, 15, 64};
constexpr int kBloomWindow[3] = {4, 8, 16};
constexpr int kBloomMinLength[3] = {4, 8, 16};
constexpr int kBloomMaxLength[3] = {7, 15, 64};
constexpr uint32_t kUnlimited = 16383;

uint32_t read_be16(const std::vector<uint8_t>& bytes, size_t offset) {
  return (uint32_t(bytes[offset]) << 8) | bytes[offset + 1];
}

uint32_t read_be32(const std::vector<uint8_t>& bytes, size_t offset) {
  return (read_be16(bytes, offset) << 16) | read_be16(bytes, offset + 2);
}

uint32_t low_mask(int bits) { return bits >= 32 ? 0xFFFFFFFFu : (1u << bits) - 1; }

int index_bits(uint32_t entries) {
  int bits = 0;
  while ((1u << bits) < entries) ++bits;
  return bits;
}

// Entry count and stored bits of one table
bool table_shape(const Build& build, uint8_t table, uint32_t& entries, TableWords& mask) {
  mask.fill(0);
  const uint32_t window = 0x3FFFu | (0x3FFFu << 16);
  const uint32_t list = low_mask(index_bits(build.rule_list_words)) | (0x1FFFu << 16);

  if (table == kTableAddress) {
    entries = build.addr_entries;
    for (int word = 0; word < 4; ++word) mask[word] = 0xFFFFFFFFu;
    mask[4] = 0xFFu | (1u << 8) | (1u << 31);
    return true;
  }
  if (table == kTablePortRange) {
    entries = build.port_ranges;
    mask[0] = 0xFFFFFFFFu;
    return true;
  }
  if (table == kTableClass) {
    entries = build.header_classes;
    uint32_t addr = low_mask(index_bits(build.addr_entries));
    uint32_t range = low_mask(index_bits(build.port_ranges));
    mask[0] = 1u | (3u << 1) | (1u << 3) | (0xFFu << 8);
    mask[1] = addr | (3u << 8) | (addr << 16) | (3u << 24);
    mask[2] = range | (3u << 8) | (range << 16) | (3u << 24);
    mask[3] = 0xFFFFu;
    return true;
  }
  if (table == kTableH3Seed) {
    entries = 4 * 8 * (4 + 8 + 16);
    mask[0] = low_mask(build.bloom_hash_w);
    return true;
  }
  if (table == kTableShort) {
    entries = build.short_entries;
    mask[0] = 0x03FFFFFFu;
    mask[kShortBoundsWord] = window;
    mask[kShortListWord] = list;
    return true;
  }
  if (table >= kTableBloomBase && table < kTableBloomBase + 12) {
    entries = build.bloom_words();
    mask[0] = 0xFFFFFFFFu;
    return true;
  }
  if (table >= kTableDispBase && table < kTableDispBase + 3) {
    entries = build.buckets;
    mask[0] = low_mask(build.bucket_w());
    return true;
  }
  if (table >= kTableSigBase && table < kTableSigBase + 3) {
    entries = kBucketEntries * build.buckets;
    mask[0] = 1u | (0x7Fu << 1) | (low_mask(index_bits(build.strings())) << 16);
    int kept = kSignatureBytesKept[table - kTableSigBase];
    for (int byte = 0; byte < kept; ++byte) mask[1 + byte / 4] |= 0xFFu << (8 * (byte % 4));
    mask[kSigListWord] = list;
    mask[kSigBoundsWord] = window;
    return true;
  }
  if (table >= kTableLinkBase && table < kTableLinkBase + 3) {
    entries = build.buckets;
    mask[0] = low_mask(build.bucket_w()) | (1u << 31);
    return true;
  }
  if (table == kTableRuleList) {
    entries = build.rule_list_words;
    uint32_t column = 1u | (3u << 1) | (low_mask(index_bits(build.rules / 4)) << 3);
    mask[0] = column | (column << 16);
    mask[1] = mask[0];
    return true;
  }
  if (table == kTableRule) {
    entries = build.rules;
    mask[0] = 1u | (0xFu << 1) | (low_mask(index_bits(build.header_classes)) << 8) |
              (low_mask(index_bits(build.rules)) << 16);
    for (int word = 1; word <= 4; ++word) mask[word] = window;
    return true;
  }
  entries = 0;
  return false;
}

}  // namespace

// Table bank
TableBank::TableBank(const Build& build) : build_(build) {}

bool TableBank::valid_index(uint8_t table, uint32_t index) const {
  uint32_t entries;
  TableWords mask;
  return table_shape(build_, table, entries, mask) && index < entries;
}

void TableBank::write(uint8_t table, uint32_t index, const TableWords& words) {
  uint32_t entries;
  TableWords mask;
  if (!table_shape(build_, table, entries, mask) || index >= entries) return;
  TableWords stored;
  for (int word = 0; word < kTableWords; ++word) stored[word] = words[word] & mask[word];
  entries_[(uint32_t(table) << 16) | index] = stored;
}

TableWords TableBank::read(uint8_t table, uint32_t index) const {
  auto found = entries_.find((uint32_t(table) << 16) | index);
  if (found == entries_.end()) return TableWords{};
  return found->second;
}

// Frame parser
ParseResult parse_frame(const std::vector<uint8_t>& frame, bool mac_error,
                        bool inspect_allowed) {
  ParseResult result;
  HeaderFields& header = result.header;
  result.mac_error = mac_error;
  const size_t length = frame.size();

  // Needed is the end of the header bytes read so far, and the parser stops at its first
  // decision.
  size_t needed = 0;
  bool have_ip_end = false;
  size_t ip_end = 0;
  bool non_first = false;
  size_t l4_end = 0;

  auto parse = [&]() {
    // Ethernet and up to two tags
    size_t type_offset = 12;
    uint32_t ether_type = 0;
    for (int tags = 0;; ++tags) {
      needed = type_offset + 2;
      if (length < needed) return;
      ether_type = read_be16(frame, type_offset);
      if (ether_type != 0x8100 && ether_type != 0x88A8) break;
      if (tags == 2) {
        result.unsupported = true;
        return;
      }
      type_offset += 4;
    }
    const size_t ip = type_offset + 2;

    // IP header
    size_t l4 = 0;
    uint32_t ip_payload = 0;
    if (ether_type == 0x0800) {
      needed = ip + 1;
      if (length < needed) return;
      if ((frame[ip] >> 4) != 4) {
        result.unsupported = true;
        return;
      }
      uint32_t header_bytes = (frame[ip] & 0xF) * 4;
      needed = ip + 4;
      if (length < needed) return;
      uint32_t total = read_be16(frame, ip + 2);
      have_ip_end = true;
      ip_end = ip + total;

      // IP fields are valid whenever the whole header is present
      if (header_bytes >= 20 && length >= ip + header_bytes) {
        header.ip_valid = true;
        header.src_addr[10] = header.src_addr[11] = 0xFF;
        header.dst_addr[10] = header.dst_addr[11] = 0xFF;
        std::copy_n(frame.begin() + ip + 12, 4, header.src_addr.begin() + 12);
        std::copy_n(frame.begin() + ip + 16, 4, header.dst_addr.begin() + 12);
        header.protocol = frame[ip + 9];
      }
      if (header_bytes < 20 || total < header_bytes) {
        result.length_error = true;
        return;
      }
      needed = ip + header_bytes;
      if (length < needed) return;

      uint32_t fragment_field = read_be16(frame, ip + 6);
      if ((fragment_field & 0x1FFF) != 0) {
        result.fragment = true;
        non_first = true;
        return;
      }
      if (fragment_field & 0x2000) {
        result.fragment = true;
        result.first_fragment = true;
      }
      l4 = ip + header_bytes;
      ip_payload = total - header_bytes;
    } else if (ether_type == 0x86DD) {
      needed = ip + 1;
      if (length < needed) return;
      if ((frame[ip] >> 4) != 6) {
        result.unsupported = true;
        return;
      }
      needed = ip + 40;
      if (length < needed) return;
      ip_payload = read_be16(frame, ip + 4);
      have_ip_end = true;
      ip_end = ip + 40 + ip_payload;

      header.ip_valid = true;
      header.ipv6 = true;
      std::copy_n(frame.begin() + ip + 8, 16, header.src_addr.begin());
      std::copy_n(frame.begin() + ip + 24, 16, header.dst_addr.begin());
      header.protocol = frame[ip + 6];
      l4 = ip + 40;
    } else {
      result.unsupported = true;
      return;
    }

    // L4 header
    if (header.protocol == 6) {
      if (ip_payload < 20) {
        result.length_error = true;
        return;
      }
      needed = l4 + 13;
      if (length < needed) return;
      uint32_t header_bytes = (frame[l4 + 12] >> 4) * 4;
      if (header_bytes < 20 || header_bytes > ip_payload) {
        result.length_error = true;
        return;
      }
      needed = l4 + header_bytes;
      if (length < needed) return;
      header.tcp = true;
      header.tcp_flags = frame[l4 + 13];
      header.seq = read_be32(frame, l4 + 4);
      l4_end = l4 + header_bytes;
    } else if (header.protocol == 17) {
      if (ip_payload < 8) {
        result.length_error = true;
        return;
      }
      needed = l4 + 8;
      if (length < needed) return;
      l4_end = l4 + 8;
    } else {
      result.unsupported = true;
      return;
    }
    header.l4_valid = true;
    header.src_port = uint16_t(read_be16(frame, l4));
    header.dst_port = uint16_t(read_be16(frame, l4 + 2));
    header.payload_len = uint32_t(ip_end - l4_end);
  };
  parse();

  // Flags
  result.ends_in_headers = length < needed;
  result.truncated = result.ends_in_headers || (have_ip_end && length < ip_end);
  result.not_inspected = !inspect_allowed || result.unsupported || result.length_error ||
                         non_first || result.ends_in_headers;

  // Payload up to the IP end, padding excluded
  if (!result.not_inspected && header.l4_valid) {
    size_t end = std::min(ip_end, length);
    result.payload.assign(frame.begin() + l4_end, frame.begin() + end);
  }
  return result;
}

// Flow hash
namespace {

uint32_t crc32_bytes(const uint8_t* bytes, size_t count) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < count; ++i) {
    crc ^= bytes[i];
    for (int bit = 0; bit < 8; ++bit) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1)));
  }
  return ~crc;
}

std::array<uint8_t, 37> flow_key(const HeaderFields& header) {
  std::array<uint8_t, 37> key{};
  std::copy(header.src_addr.begin(), header.src_addr.end(), key.begin());
  std::copy(header.dst_addr.begin(), header.dst_addr.end(), key.begin() + 16);
  key[32] = uint8_t(header.src_port >> 8);
  key[33] = uint8_t(header.src_port);
  key[34] = uint8_t(header.dst_port >> 8);
  key[35] = uint8_t(header.dst_port);
  key[36] = header.protocol;
  return key;
}

}  // namespace

uint32_t flow_crc32(const HeaderFields& header) {
  auto key = flow_key(header);
  return crc32_bytes(key.data(), key.size());
}

// Header classes
namespace {

bool address_matches(const Build& build, const TableBank& bank, uint32_t entry,
                     const HeaderFields& header, const std::array<uint8_t, 16>& address) {
  TableWords words = bank.read(kTableAddress, entry & low_mask(index_bits(build.addr_entries)));
  bool valid = (words[4] >> 31) & 1;
  bool ipv6 = (words[4] >> 8) & 1;
  if (!valid || !header.ip_valid || ipv6 != header.ipv6) return false;

  uint32_t prefix = words[4] & 0xFF;
  prefix = ipv6 ? std::min(prefix, 128u) : std::min(prefix, 32u) + 96;

  // Address byte 0 is bits 127:120, held in W3[31:24]
  for (uint32_t bit = 0; bit < prefix; ++bit) {
    uint32_t value_bit = 127 - bit;
    uint32_t table_bit = (words[value_bit / 32] >> (value_bit % 32)) & 1;
    uint32_t packet_bit = (address[bit / 8] >> (7 - bit % 8)) & 1;
    if (table_bit != packet_bit) return false;
  }
  return true;
}

bool range_holds(const Build& build, const TableBank& bank, uint32_t entry,
                 const HeaderFields& header, uint16_t port) {
  TableWords words = bank.read(kTablePortRange, entry & low_mask(index_bits(build.port_ranges)));
  uint32_t low = words[0] & 0xFFFF;
  uint32_t high = words[0] >> 16;
  return header.l4_valid && low <= port && port <= high;
}

}  // namespace

std::vector<bool> class_vector(const Build& build, const TableBank& bank,
                               const HeaderFields& header) {
  std::vector<bool> classes(build.header_classes, false);
  for (int entry = 0; entry < build.header_classes; ++entry) {
    TableWords words = bank.read(kTableClass, entry);
    if (!(words[0] & 1)) continue;

    // Family and protocol
    uint32_t family = (words[0] >> 1) & 3;
    bool family_ok = family == 0 || (family == 1 && header.ip_valid && !header.ipv6) ||
                     (family == 2 && header.ip_valid && header.ipv6) ||
                     (family == 3 && header.ip_valid);
    bool proto_any = (words[0] >> 3) & 1;
    bool proto_ok = proto_any || (header.ip_valid && header.protocol == ((words[0] >> 8) & 0xFF));

    // Addresses and port ranges
    auto address_ok = [&](uint32_t field, const std::array<uint8_t, 16>& address) {
      if ((field >> 8) & 1) return true;
      bool match = address_matches(build, bank, field & 0xFF, header, address);
      return match != bool((field >> 9) & 1);
    };
    auto range_ok = [&](uint32_t field, uint16_t port) {
      if ((field >> 8) & 1) return true;
      bool holds = range_holds(build, bank, field & 0xFF, header, port);
      return holds != bool((field >> 9) & 1);
    };
    bool src_addr_ok = address_ok(words[1] & 0xFFFF, header.src_addr);
    bool dst_addr_ok = address_ok(words[1] >> 16, header.dst_addr);
    bool src_range_ok = range_ok(words[2] & 0xFFFF, header.src_port);
    bool dst_range_ok = range_ok(words[2] >> 16, header.dst_port);

    // TCP flags
    uint32_t flags_value = words[3] & 0xFF;
    uint32_t flags_mask = (words[3] >> 8) & 0xFF;
    bool flags_ok = flags_mask == 0 || (header.l4_valid && header.tcp &&
                                        (header.tcp_flags & flags_mask) == flags_value);

    classes[entry] = family_ok && proto_ok && src_addr_ok && dst_addr_ok && src_range_ok &&
                     dst_range_ok && flags_ok;
  }
  return classes;
}

// Verdict layout
uint64_t Verdict::pack() const {
  uint64_t bits = uint64_t(rule_count & 0x1FFF);
  bits |= uint64_t(rule_ids[0] & 0xFFF) << 13;
  bits |= uint64_t(rule_ids[1] & 0xFFF) << 25;
  bits |= uint64_t(rule_ids[2] & 0xFFF) << 37;
  bits |= uint64_t(overflow) << 49;
  bits |= uint64_t(not_inspected) << 50;
  bits |= uint64_t(unsupported) << 51;
  bits |= uint64_t(fragment) << 52;
  bits |= uint64_t(length_error) << 53;
  bits |= uint64_t(truncated) << 54;
  bits |= uint64_t(mac_error) << 55;
  bits |= uint64_t(new_flow) << 56;
  bits |= uint64_t(gap) << 57;
  bits |= uint64_t(retransmission) << 58;
  bits |= uint64_t(context_error) << 59;
  bits |= uint64_t(gen_bit) << 60;
  return bits;
}

Verdict Verdict::unpack(uint64_t bits) {
  Verdict verdict;
  verdict.rule_count = uint32_t(bits & 0x1FFF);
  verdict.rule_ids[0] = uint32_t((bits >> 13) & 0xFFF);
  verdict.rule_ids[1] = uint32_t((bits >> 25) & 0xFFF);
  verdict.rule_ids[2] = uint32_t((bits >> 37) & 0xFFF);
  verdict.overflow = (bits >> 49) & 1;
  verdict.not_inspected = (bits >> 50) & 1;
  verdict.unsupported = (bits >> 51) & 1;
  verdict.fragment = (bits >> 52) & 1;
  verdict.length_error = (bits >> 53) & 1;
  verdict.truncated = (bits >> 54) & 1;
  verdict.mac_error = (bits >> 55) & 1;
  verdict.new_flow = (bits >> 56) & 1;
  verdict.gap = (bits >> 57) & 1;
  verdict.retransmission = (bits >> 58) & 1;
  verdict.context_error = (bits >> 59) & 1;
  verdict.gen_bit = (bits >> 60) & 1;
  return verdict;
}

// Model state and flow tracking
namespace {

// Context image offsets
constexpr int kCtxFlags = 37;
constexpr int kCtxNext = 40;
constexpr int kCtxVectorGen = 44;
constexpr int kCtxVector = 48;
constexpr int kCtxTailLen = 56;
constexpr int kCtxTail = 64;
constexpr int kTailBytes = 63;

using ContextImage = std::array<uint8_t, 128>;

uint32_t get_le32(const ContextImage& image, int offset) {
  return uint32_t(image[offset]) | (uint32_t(image[offset + 1]) << 8) |
         (uint32_t(image[offset + 2]) << 16) | (uint32_t(image[offset + 3]) << 24);
}

void put_le32(ContextImage& image, int offset, uint32_t value) {
  for (int i = 0; i < 4; ++i) image[offset + i] = uint8_t(value >> (8 * i));
}

std::vector<uint8_t> context_tail(const ContextImage& image) {
  int count = std::min<int>(image[kCtxTailLen], kTailBytes);
  return std::vector<uint8_t>(image.begin() + kCtxTail + kTailBytes - count,
                              image.begin() + kCtxTail + kTailBytes);
}

// Build a context, zero in tail bytes beyond the valid length
ContextImage make_context(const HeaderFields& header, uint32_t next, uint32_t gen,
                          const std::vector<uint8_t>& tail) {
  ContextImage image{};
  auto key = flow_key(header);
  std::copy(key.begin(), key.end(), image.begin());
  image[kCtxFlags] = uint8_t(1 | (header.ipv6 ? 2 : 0));
  put_le32(image, kCtxNext, next);
  put_le32(image, kCtxVectorGen, gen);
  image[kCtxTailLen] = uint8_t(tail.size());
  std::copy(tail.begin(), tail.end(), image.begin() + kCtxTail + kTailBytes - tail.size());
  return image;
}

std::vector<uint8_t> last_bytes(const std::vector<uint8_t>& bytes, size_t count) {
  count = std::min(count, bytes.size());
  return std::vector<uint8_t>(bytes.end() - count, bytes.end());
}

// Serial-number arithmetic on 32 bits
bool serial_ahead(uint32_t seq, uint32_t next) {
  uint32_t difference = seq - next;
  return difference >= 1 && difference <= 0x7FFFFFFFu;
}

bool serial_before(uint32_t seq, uint32_t next) { return (seq - next) >= 0x80000000u; }

// A string as the bank loads it
struct LoadedString {
  uint32_t id;
  std::vector<uint8_t> bytes;
  uint32_t lo;
  uint32_t hi;
  uint32_t list_pointer;
  uint32_t list_count;
};

// Strings derived from one bank, rebuilt after writes
struct BankStrings {
  bool stale = true;
  bool duplicate_ids = false;
  std::vector<LoadedString> strings;
  std::map<uint32_t, uint32_t> by_id;  // index into strings
  std::array<std::vector<uint32_t>, 256> by_first_byte;
};

// Bounds word, W1 of a short entry and W18 of a signature entry
void read_bounds(uint32_t word, LoadedString& loaded) {
  loaded.lo = word & 0x3FFF;
  loaded.hi = (word >> 16) & 0x3FFF;
}

// Rule-list word, W2 of a short entry and W17 of a signature entry
void read_list(uint32_t word, LoadedString& loaded) {
  loaded.list_pointer = word & 0x1FFF;
  loaded.list_count = (word >> 16) & 0x1FFF;
}

// Bloom tables and H3 seeds of one generation, as its bank held them while it was in force
struct GenerationTables {
  std::vector<uint32_t> seeds;
  std::array<std::vector<uint32_t>, 12> bloom;  // class * 4 + hash
};

// Tail hit vector bits: class, window and first bit of each class
constexpr int kVectorBits = 58;
constexpr int kVectorFirstBit[3] = {0, 3, 10};
constexpr int kVectorStartOffset[3] = {6, 17, 73};  // window start = bit - offset

}  // namespace

struct Model::State {
  Build build;
  std::array<TableBank, 2> banks;
  std::array<BankStrings, 2> derived;
  bool inspect_en = false;
  bool flow_en = false;
  uint32_t gen = 0;
  bool gen_valid = false;
  uint16_t pkt_num = 0;
  std::map<uint32_t, ContextImage> contexts;
  std::vector<uint32_t> seeds;  // H3 rows of the bank being derived
  std::map<uint32_t, GenerationTables> generations;

  explicit State(const Build& b) : build(b), banks{TableBank(b), TableBank(b)} {}

  int shadow() const { return int((gen + 1) & 1); }

  bool bloom_hit(const TableBank& bank, int cls, const uint8_t* window) const;
  std::vector<uint32_t> chain(const TableBank& bank, int cls, const uint8_t* window) const;
  void derive(int bank_index);
  std::vector<std::pair<uint32_t, uint32_t>> search(int bank_index,
                                                    const std::vector<uint8_t>& tail,
                                                    const std::vector<uint8_t>& payload);
  std::vector<uint32_t> fire(int bank_index, const std::vector<bool>& classes,
                             const std::vector<std::pair<uint32_t, uint32_t>>& events) const;
  void keep_generation();
};

// H3 hash of one window
namespace {

uint32_t h3_hash(const std::vector<uint32_t>& seeds, int cls, int hash, const uint8_t* window) {
  static const int kSeedBase[3] = {0, 32, 96};
  uint32_t value = 0;
  for (int row = 0; row < 8 * kBloomWindow[cls]; ++row) {
    if ((window[row / 8] >> (row % 8)) & 1) value ^= seeds[kSeedBase[cls] + row + 224 * hash];
  }
  return value;
}

// Tail hit vector of an image's tail under one generation's tables
uint64_t vector_of(const GenerationTables& tables, const ContextImage& image) {
  const int tail_len = std::min<int>(image[kCtxTailLen], kTailBytes);
  uint64_t vector = 0;
  for (int bit = 0; bit < kVectorBits; ++bit) {
    int cls = bit < kVectorFirstBit[1] ? 0 : bit < kVectorFirstBit[2] ? 1 : 2;
    int start = bit - kVectorStartOffset[cls];
    if (start < -tail_len) continue;

    // Position p of the stream sits at byte 127 + p
    const uint8_t* window = image.data() + kCtxTail + kTailBytes + start;
    bool hit = true;
    for (int hash = 0; hash < 4 && hit; ++hash) {
      uint32_t value = h3_hash(tables.seeds, cls, hash, window);
      const std::vector<uint32_t>& words = tables.bloom[4 * cls + hash];
      hit = value / 32 < words.size() && ((words[value / 32] >> (value % 32)) & 1);
    }
    if (hit) vector |= uint64_t(1) << bit;
  }
  return vector;
}

}  // namespace

// Capture the tables of the generation now in force, and drop those no context carries
void Model::State::keep_generation() {
  const TableBank& bank = banks[gen & 1];
  GenerationTables& tables = generations[gen];
  tables.seeds.assign(4 * 224, 0);
  for (uint32_t row = 0; row < tables.seeds.size(); ++row) tables.seeds[row] = bank.read(kTableH3Seed, row)[0];
  for (int table = 0; table < 12; ++table) {
    tables.bloom[table].assign(size_t(build.bloom_words()), 0);
    for (uint32_t word = 0; word < tables.bloom[table].size(); ++word)
      tables.bloom[table][word] = bank.read(uint8_t(kTableBloomBase + table), word)[0];
  }

  std::set<uint32_t> carried{gen};
  for (const auto& [index, image] : contexts) carried.insert(get_le32(image, kCtxVectorGen));
  for (auto it = generations.begin(); it != generations.end();) {
    it = carried.count(it->first) ? std::next(it) : generations.erase(it);
  }
}

bool Model::State::bloom_hit(const TableBank& bank, int cls, const uint8_t* window) const {
  for (int hash = 0; hash < 4; ++hash) {
    uint32_t value = h3_hash(seeds, cls, hash, window);
    uint32_t word = bank.read(uint8_t(kTableBloomBase + 4 * cls + hash), value / 32)[0];
    if (!((word >> (value % 32)) & 1)) return false;
  }
  return true;
}

// Buckets a candidate with this window visits
std::vector<uint32_t> Model::State::chain(const TableBank& bank, int cls,
                                          const uint8_t* window) const {
  const uint32_t buckets = uint32_t(build.buckets);
  const int width = kBloomWindow[cls];
  uint32_t h0 = h3_hash(seeds, cls, 0, window);
  uint32_t h1 = h3_hash(seeds, cls, 1, window);
  uint32_t disp = bank.read(uint8_t(kTableDispBase + cls), h1 % buckets)[0];
  uint32_t bucket = (h0 ^ disp) % buckets;

  std::vector<uint32_t> visited;
  for (int step = 0; step < 8; ++step) {
    visited.push_back(bucket);
    if (step == 7) break;
    TableWords link = bank.read(uint8_t(kTableLinkBase + cls), bucket);
    if (!((link[0] >> 31) & 1)) break;

    // Follow only when a valid entry here shares the window
    bool shares = false;
    for (uint32_t slot = 0; slot < kBucketEntries && !shares; ++slot) {
      TableWords entry = bank.read(uint8_t(kTableSigBase + cls), bucket * kBucketEntries + slot);
      if (!(entry[0] & 1)) continue;
      bool equal = true;
      for (int byte = 0; byte < width && equal; ++byte)
        equal = uint8_t(entry[1 + byte / 4] >> (8 * (byte % 4))) == window[byte];
      shares = equal;
    }
    if (!shares) break;
    bucket = link[0] & (buckets - 1);
  }
  return visited;
}

// Decode the strings a bank loads
void Model::State::derive(int bank_index) {
  BankStrings& out = derived[bank_index];
  const TableBank& bank = banks[bank_index];
  out.strings.clear();
  out.by_id.clear();
  out.duplicate_ids = false;
  seeds.assign(4 * 224, 0);
  for (uint32_t row = 0; row < seeds.size(); ++row) seeds[row] = bank.read(kTableH3Seed, row)[0];
  for (auto& list : out.by_first_byte) list.clear();

  // Short comparator entries
  for (int entry = 0; entry < build.short_entries; ++entry) {
    TableWords words = bank.read(kTableShort, uint32_t(entry));
    uint32_t length = (words[0] >> 24) & 3;
    if (length == 0) continue;
    LoadedString loaded;
    loaded.id = uint32_t(build.short_id_base() + entry);
    for (uint32_t byte = 0; byte < length; ++byte)
      loaded.bytes.push_back(uint8_t(words[0] >> (8 * byte)));
    read_bounds(words[kShortBoundsWord], loaded);
    read_list(words[kShortListWord], loaded);
    out.strings.push_back(loaded);
  }

  // Signature entries that a candidate can reach, whose ID and length lie in their class's ranges
  std::set<uint32_t> valid_ids;
  for (int cls = 0; cls < 3; ++cls) {
    const uint32_t first_id = uint32_t(cls * build.class_strings);
    for (int entry = 0; entry < int(kBucketEntries) * build.buckets; ++entry) {
      TableWords words = bank.read(uint8_t(kTableSigBase + cls), uint32_t(entry));
      if (!(words[0] & 1)) continue;
      LoadedString loaded;
      loaded.id = (words[0] >> 16) & 0xFFF;
      if (loaded.id < first_id || loaded.id >= first_id + uint32_t(build.class_strings)) continue;
      int length = int((words[0] >> 1) & 0x7F);
      if (length < kBloomMinLength[cls] || length > kBloomMaxLength[cls]) continue;
      if (!valid_ids.insert(loaded.id).second) out.duplicate_ids = true;
      for (int byte = 0; byte < length; ++byte)
        loaded.bytes.push_back(uint8_t(words[1 + byte / 4] >> (8 * (byte % 4))));
      if (!bloom_hit(bank, cls, loaded.bytes.data())) continue;
      auto visited = chain(bank, cls, loaded.bytes.data());
      if (std::find(visited.begin(), visited.end(), uint32_t(entry) / kBucketEntries) == visited.end())
        continue;
      read_list(words[kSigListWord], loaded);
      read_bounds(words[kSigBoundsWord], loaded);
      out.strings.push_back(loaded);
    }
  }

  // Keep the first string of each ID. Two valid entries with one ID leave the bank's rules
  // unspecified, so the choice is free, and the packets are marked instead.
  std::vector<LoadedString> kept;
  for (LoadedString& loaded : out.strings) {
    if (out.by_id.count(loaded.id)) continue;
    out.by_id[loaded.id] = uint32_t(kept.size());
    kept.push_back(std::move(loaded));
  }
  out.strings = std::move(kept);
  for (uint32_t i = 0; i < out.strings.size(); ++i)
    out.by_first_byte[out.strings[i].bytes[0]].push_back(i);
  out.stale = false;
}

// Exact search over tail and payload, one event per string ID
std::vector<std::pair<uint32_t, uint32_t>> Model::State::search(
    int bank_index, const std::vector<uint8_t>& tail, const std::vector<uint8_t>& payload) {
  if (derived[bank_index].stale) derive(bank_index);
  const BankStrings& loaded = derived[bank_index];

  std::vector<uint8_t> buffer(tail);
  buffer.insert(buffer.end(), payload.begin(), payload.end());
  const long tail_len = long(tail.size());
  const long total = long(buffer.size());

  // First end position at or after LO, per string
  std::map<uint32_t, long> first_end;
  std::vector<bool> done(loaded.strings.size(), false);
  for (long start = 0; start < total; ++start) {
    for (uint32_t index : loaded.by_first_byte[buffer[start]]) {
      if (done[index]) continue;
      const LoadedString& string = loaded.strings[index];
      long length = long(string.bytes.size());
      long end = start - tail_len + length - 1;
      if (start + length > total || end < 0 || end < long(string.lo)) continue;
      if (!std::equal(string.bytes.begin(), string.bytes.end(), buffer.begin() + start))
        continue;
      done[index] = true;
      first_end[string.id] = end;
    }
  }

  // Keep events at or below HI
  std::vector<std::pair<uint32_t, uint32_t>> events;
  for (const auto& [id, end] : first_end) {
    uint32_t hi = loaded.strings[loaded.by_id.at(id)].hi;
    if (hi == kUnlimited || end <= long(hi)) events.emplace_back(id, uint32_t(end));
  }
  return events;
}

// Rules fired by a packet's events, as the stored IDs of the fired entries in ascending order
std::vector<uint32_t> Model::State::fire(
    int bank_index, const std::vector<bool>& classes,
    const std::vector<std::pair<uint32_t, uint32_t>>& events) const {
  const TableBank& bank = banks[bank_index];
  const BankStrings& loaded = derived[bank_index];
  const uint32_t list_words = uint32_t(build.rule_list_words);
  std::map<uint32_t, uint32_t> satisfied;

  // Walk each event's list, wrapping past the last rule-list word
  for (const auto& [id, end] : events) {
    const LoadedString& string = loaded.strings[loaded.by_id.at(id)];
    for (uint32_t word = 0; word < string.list_count; ++word) {
      TableWords list = bank.read(kTableRuleList, (string.list_pointer + word) % list_words);
      for (uint32_t column = 0; column < 4; ++column) {
        uint32_t field = (list[column / 2] >> (16 * (column % 2))) & 0xFFFF;
        if (!(field & 1)) continue;
        uint32_t slot = (field >> 1) & 3;
        uint32_t entry = ((field >> 3) & 0x7FF) * 4 + column;
        TableWords rule_entry = bank.read(kTableRule, entry);
        uint32_t lo = rule_entry[1 + slot] & 0x3FFF;
        uint32_t hi = (rule_entry[1 + slot] >> 16) & 0x3FFF;
        if (end >= lo && (hi == kUnlimited || end <= hi)) satisfied[entry] |= 1u << slot;
      }
    }
  }

  // Every fired entry reports its stored ID, so two entries with one ID report it twice
  std::vector<uint32_t> fired;
  for (const auto& [entry, slots] : satisfied) {
    TableWords rule_entry = bank.read(kTableRule, entry);
    bool valid = rule_entry[0] & 1;
    uint32_t mask = (rule_entry[0] >> 1) & 0xF;
    uint32_t cls = (rule_entry[0] >> 8) & 0xFF;
    bool class_set = cls < classes.size() && classes[cls];
    if (valid && mask != 0 && (slots & mask) == mask && class_set)
      fired.push_back(rule_entry[0] >> 16);
  }
  std::sort(fired.begin(), fired.end());
  return fired;
}

// Model
Model::Model(const Build& build) : state_(std::make_unique<State>(build)) {}

Model::~Model() = default;

void Model::set_ctrl(bool inspect_en, bool flow_en) {
  state_->inspect_en = inspect_en;
  state_->flow_en = flow_en;
}

void Model::table_write(uint8_t table, uint32_t index, const TableWords& words) {
  int shadow = state_->shadow();
  state_->banks[shadow].write(table, index, words);
  state_->derived[shadow].stale = true;
}

TableWords Model::table_read(uint8_t table, uint32_t index) const {
  return state_->banks[state_->shadow()].read(table, index);
}

bool Model::table_index_valid(uint8_t table, uint32_t index) const {
  return state_->banks[0].valid_index(table, index);
}

void Model::swap() {
  state_->gen += 1;
  state_->gen_valid = true;
  state_->keep_generation();
}

uint32_t Model::gen_number() const { return state_->gen; }

bool Model::gen_valid() const { return state_->gen_valid; }

void Model::reset() {
  state_->inspect_en = false;
  state_->flow_en = false;
  state_->gen = 0;
  state_->gen_valid = false;
  state_->pkt_num = 0;
  state_->generations.clear();
}

void Model::clear_contexts() { state_->contexts.clear(); }

const TableBank& Model::bank(int index) const { return state_->banks[index & 1]; }

std::array<uint8_t, 128> Model::context_bytes(uint32_t index) const {
  auto found = state_->contexts.find(index);
  if (found == state_->contexts.end()) return ContextImage{};
  return found->second;
}

bool Model::tail_vector(const std::array<uint8_t, 128>& image, uint32_t generation, uint64_t& vector) const {
  // A tail shorter than the class 0 window has no bit to set under any tables
  vector = 0;
  if (image[kCtxTailLen] < kBloomWindow[0]) return true;
  auto found = state_->generations.find(generation);
  if (found == state_->generations.end()) return false;
  vector = vector_of(found->second, image);
  return true;
}

uint64_t Model::bloom_hits(const std::vector<uint8_t>& bytes, int cls) const {
  const size_t width = size_t(kBloomWindow[cls]);
  auto found = state_->generations.find(state_->gen);
  if (found == state_->generations.end() || bytes.size() < width) return 0;
  const GenerationTables& tables = found->second;

  // Fold the seed rows of each window byte into a table per hash, position and value
  static const int kSeedBase[3] = {0, 32, 96};
  std::vector<uint32_t> folded(4 * width * 256, 0);
  for (int hash = 0; hash < 4; ++hash) {
    for (size_t position = 0; position < width; ++position) {
      for (uint32_t value = 0; value < 256; ++value) {
        uint32_t hashed = 0;
        for (int bit = 0; bit < 8; ++bit) {
          if ((value >> bit) & 1) hashed ^= tables.seeds[kSeedBase[cls] + 8 * position + bit + 224 * hash];
        }
        folded[(hash * width + position) * 256 + value] = hashed;
      }
    }
  }

  uint64_t hits = 0;
  for (size_t start = 0; start + width <= bytes.size(); ++start) {
    bool hit = true;
    for (int hash = 0; hash < 4 && hit; ++hash) {
      uint32_t value = 0;
      for (size_t position = 0; position < width; ++position) {
        value ^= folded[(hash * width + position) * 256 + bytes[start + position]];
      }
      const std::vector<uint32_t>& words = tables.bloom[4 * cls + hash];
      hit = value / 32 < words.size() && ((words[value / 32] >> (value % 32)) & 1);
    }
    if (hit) ++hits;
  }
  return hits;
}

PacketResult Model::process(const std::vector<uint8_t>& frame, bool mac_error,
                            bool read_error) {
  State& s = *state_;
  PacketResult result;
  result.pkt_num = s.pkt_num++;
  result.gen = s.gen;
  const int bank_index = int(s.gen & 1);

  // Parse and classify
  result.parse = parse_frame(frame, mac_error, s.inspect_en && s.gen_valid);
  const ParseResult& parse = result.parse;
  const HeaderFields& header = parse.header;
  Verdict& verdict = result.verdict;
  verdict.not_inspected = parse.not_inspected;
  verdict.unsupported = parse.unsupported;
  verdict.fragment = parse.fragment;
  verdict.length_error = parse.length_error;
  verdict.truncated = parse.truncated;
  verdict.mac_error = parse.mac_error;
  verdict.gen_bit = s.gen & 1;

  // Classify against the flow context
  std::vector<uint8_t> tail;
  result.uses_context = !parse.not_inspected && header.l4_valid && header.tcp &&
                        !parse.first_fragment && s.flow_en;
  if (result.uses_context) {
    const uint32_t index = flow_crc32(header) & ((1u << s.build.flow_index_w) - 1);
    result.context_index = index;
    ContextImage old_image = context_bytes(index);

    const bool syn = header.tcp_flags & 0x02;
    const bool fin = header.tcp_flags & 0x01;
    const bool rst = header.tcp_flags & 0x04;
    const uint32_t seq = header.seq;
    const uint32_t length = header.payload_len;
    const uint32_t next = get_le32(old_image, kCtxNext);
    auto key = flow_key(header);
    const bool valid = old_image[kCtxFlags] & 1;
    const bool same_key = std::equal(key.begin(), key.end(), old_image.begin()) &&
                          bool(old_image[kCtxFlags] & 2) == header.ipv6;

    enum class Action { kNone, kCreate, kInvalidate, kContinue };
    Action action = Action::kNone;
    if (read_error) {
      verdict.context_error = true;
      action = Action::kCreate;
    } else if (!valid || !same_key || syn) {
      verdict.new_flow = true;
      action = Action::kCreate;
    } else if (rst) {
      action = Action::kInvalidate;
    } else if (seq == next) {
      // An in-order segment of length 0 carries no tail, and only a FIN makes it commit
      result.carried = length > 0;
      action = length > 0 || fin ? Action::kContinue : Action::kNone;
    } else if (serial_ahead(seq, next)) {
      verdict.gap = true;
      action = Action::kCreate;
    } else if (length == 0) {
      action = Action::kNone;
    } else if (seq + length == next || serial_before(seq + length, next)) {
      verdict.retransmission = true;
    } else {
      verdict.retransmission = true;
      action = Action::kCreate;
    }

    if (result.carried) {
      tail = context_tail(old_image);
      result.tail_len = uint32_t(tail.size());
    }

    // Commit at packet end unless the frame is damaged
    if (!parse.mac_error && !parse.truncated && action != Action::kNone) {
      ContextImage image = old_image;
      bool stamped = true;
      if (action == Action::kCreate) {
        uint32_t new_next = seq + length + (syn ? 1 : 0) + (fin ? 1 : 0);
        image = make_context(header, new_next, s.gen, last_bytes(parse.payload, kTailBytes));
      } else if (action == Action::kContinue && length > 0) {
        std::vector<uint8_t> stream(tail);
        stream.insert(stream.end(), parse.payload.begin(), parse.payload.end());
        image = make_context(header, next + length + (fin ? 1 : 0), s.gen,
                             last_bytes(stream, kTailBytes));
      } else if (action == Action::kContinue) {
        // A FIN without payload moves next only, so bytes 44 to 127 keep the stamp, bits and tail read
        put_le32(image, kCtxNext, next + 1);
        stamped = false;
      } else {
        image[kCtxFlags] &= uint8_t(~1u);
        stamped = false;
      }

      // Compute the vector under the packet's own tables whenever the stamp is written
      if (stamped) {
        uint64_t vector = vector_of(s.generations.at(s.gen), image);
        for (int byte = 0; byte < 8; ++byte) image[kCtxVector + byte] = uint8_t(vector >> (8 * byte));
      }
      s.contexts[index] = image;
    }
  }

  // Search and correlate
  if (!parse.not_inspected) {
    result.events = s.search(bank_index, tail, parse.payload);
    result.duplicate_ids = s.derived[bank_index].duplicate_ids;
    auto classes = class_vector(s.build, s.banks[bank_index], header);
    result.rules = s.fire(bank_index, classes, result.events);
  }

  // Verdict fields
  verdict.rule_count = uint32_t(result.rules.size());
  for (size_t i = 0; i < 3 && i < result.rules.size(); ++i) verdict.rule_ids[i] = result.rules[i];
  verdict.overflow = result.rules.size() > 3;
  return result;
}

}  // namespace thr
