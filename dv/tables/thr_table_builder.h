// Test-table builder: strings, rules and classes into table images
#pragma once

#include <array>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "thr_build.h"
#include "thr_tables.h"

namespace thr {

struct StringSpec {
  std::vector<uint8_t> bytes;  // 1 to 64 bytes
  uint32_t lo = 0;              // lowest end position
  uint32_t hi = 16383;          // highest end position, 16383 means no limit
};

struct SlotSpec {
  uint32_t string_index;  // index into RuleSet::strings
  uint32_t lo = 0;
  uint32_t hi = 16383;
};

struct RuleSpec {
  uint32_t rule_id;
  uint32_t header_class;
  std::vector<SlotSpec> slots;  // 1 to 4
  int32_t entry = -1;           // rule-table entry, -1 lets the builder place the rule
};

struct AddressSpec {
  std::array<uint8_t, 16> value{};  // byte 0 first, IPv4-mapped for IPv4
  uint32_t prefix_len = 0;
  bool ipv6 = false;
  bool valid = true;
};

struct PortRangeSpec {
  uint16_t low = 0;
  uint16_t high = 65535;
};

struct ClassSpec {
  bool valid = true;
  uint32_t family = 0;  // 0 any, 1 IPv4, 2 IPv6, 3 IP
  bool proto_any = true;
  uint8_t proto = 0;
  bool src_addr_any = true, src_addr_inv = false;
  uint32_t src_addr = 0;
  bool dst_addr_any = true, dst_addr_inv = false;
  uint32_t dst_addr = 0;
  bool src_range_any = true, src_range_inv = false;
  uint32_t src_range = 0;
  bool dst_range_any = true, dst_range_inv = false;
  uint32_t dst_range = 0;
  uint8_t flags_value = 0;
  uint8_t flags_mask = 0;
};

struct RuleSet {
  std::vector<StringSpec> strings;
  std::vector<RuleSpec> rules;
  std::vector<AddressSpec> addresses;
  std::vector<PortRangeSpec> ranges;
  std::vector<ClassSpec> classes;
};

// Result of a build: the image, the string ID given to each string and the entry of each rule
struct BuiltTables {
  TableImage image;
  std::vector<uint32_t> string_ids;    // per RuleSet::strings entry
  std::vector<uint32_t> rule_entries;  // per RuleSet::rules entry
  std::vector<int32_t> id_entries;     // per rule ID, -1 for none, the first rule's when IDs repeat
  bool ok = false;
  std::string error;                    // why the set could not be placed
};

// Scoreboard banks, entry e lives in bank e mod banks at row e / banks
inline int scoreboard_banks(const Build& build) { return build.small ? 32 : 64; }

// Build every table of one bank, seeds drawn from rng
BuiltTables build_tables(const Build& build, const RuleSet& set, std::mt19937_64& rng);

// Sizes of a random rule set
struct RuleSetShape {
  int bloom_strings;              // strings of each Bloom class
  int short_strings;
  uint32_t short_max_length = 3;  // short strings are 1 to this many bytes
  int rules;                      // IDs 0 upward
};

// Random tables of the given sizes, drawn as full tables are
RuleSet random_rule_set(const Build& build, const RuleSetShape& shape, std::mt19937_64& rng);

// Rules of one to four distinct strings of a set and random header classes, IDs 0 upward
std::vector<RuleSpec> random_rules(const Build& build, const RuleSet& set, int count, std::mt19937_64& rng);

// Random full tables as the specification defines them
RuleSet full_rule_set(const Build& build, std::mt19937_64& rng);

}  // namespace thr

namespace thr {

// Read a rule set from the text format of dv/tests/cases/*.rules
bool load_rule_set(const std::string& path, RuleSet& set, std::string& error);

}  // namespace thr
