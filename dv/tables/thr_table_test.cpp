// Table builder self-test

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <dirent.h>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "thr_table_builder.h"

using namespace thr;

namespace {

constexpr int kBucketEntries = 5;

int passed = 0;
int failed = 0;

bool quiet = false;

void check(bool condition, const std::string& name) {
  if (condition) {
    passed++;
  } else {
    failed++;
    if (!quiet) printf("FAIL %s\n", name.c_str());
  }
}

// Table sizes and word counts from the table list
struct TableShape {
  uint32_t entries;
  int words;
};

std::map<uint8_t, TableShape> table_shapes(const Build& build) {
  uint32_t buckets = build.buckets;
  std::map<uint8_t, TableShape> shapes = {
      {0x01, {(uint32_t)build.addr_entries, 5}},
      {0x02, {(uint32_t)build.port_ranges, 1}},
      {0x03, {(uint32_t)build.header_classes, 4}},
      {0x10, {896, 1}},
      {0x11, {(uint32_t)build.short_entries, 3}},
      {0x41, {(uint32_t)build.rule_list_words, 2}},
      {0x42, {(uint32_t)build.rules, 5}},
  };
  for (int c = 0; c < 3; c++) {
    for (int h = 0; h < 4; h++) shapes[0x20 + 4 * c + h] = {(uint32_t)(1 << build.bloom_hash_w) / 32, 1};
    shapes[0x30 + c] = {buckets, 1};
    shapes[0x34 + c] = {kBucketEntries * buckets, 19};
    shapes[0x38 + c] = {buckets, 1};
  }
  return shapes;
}

// Bits each table may set, per word
uint32_t named_bits(const Build& build, uint8_t table, int word) {
  uint32_t bucket_mask = (1u << build.bucket_w()) - 1;
  uint32_t list_mask = (uint32_t)(build.rule_list_words - 1) | 0x1fffu << 16;
  if (table == 0x01) return word < 4 ? 0xffffffff : 0x800001ff;
  if (table == 0x02) return 0xffffffff;
  if (table == 0x03) return word == 0 ? 0xff0f : word == 3 ? 0xffff : 0x03ff03ff;
  if (table == 0x10) return (1u << build.bloom_hash_w) - 1;
  if (table == 0x11) return word == 0 ? 0x03ffffff : word == 1 ? 0x3fff3fff : list_mask;
  if (table >= 0x20 && table < 0x2c) return 0xffffffff;
  if (table >= 0x30 && table < 0x33) return bucket_mask;
  if (table >= 0x34 && table < 0x37) {
    int kept = table == 0x34 ? 7 : table == 0x35 ? 15 : 64;
    if (word == 0) return 0x0fff00ff;
    if (word == 17) return list_mask;
    if (word == 18) return 0x3fff3fff;
    int first = 4 * (word - 1);
    uint32_t mask = 0;
    for (int b = 0; b < 4; b++)
      if (first + b < kept) mask |= 0xffu << 8 * b;
    return mask;
  }
  if (table >= 0x38 && table < 0x3b) return bucket_mask | 1u << 31;
  if (table == 0x41) return 0x3fff3fff;
  if (table == 0x42) return word == 0 ? 0xff1fu | (uint32_t)(build.rules - 1) << 16 : 0x3fff3fff;
  return 0;
}

// One bank read back from an image
class Bank {
 public:
  Bank(const Build& build, const TableImage& image) : build_(build), shapes_(table_shapes(build)) {
    for (const TableEntry& entry : image) {
      auto shape = shapes_.find(entry.table);
      if (shape == shapes_.end() || entry.index >= shape->second.entries) {
        errors.push_back("entry outside the table list");
        continue;
      }
      for (int w = 0; w < kTableWords; w++) {
        uint32_t allowed = w < shape->second.words ? named_bits(build, entry.table, w) : 0;
        if (entry.words[w] & ~allowed) {
          char text[96];
          snprintf(text, sizeof text, "table 0x%02x entry %u word %d sets unnamed bits", entry.table,
                   entry.index, w);
          errors.push_back(text);
        }
      }
      words_[{entry.table, entry.index}] = entry.words;
    }
    for (const auto& [table, shape] : shapes_)
      for (uint32_t index = 0; index < shape.entries; index++)
        if (!words_.count({table, index})) missing++;
  }

  uint32_t word(uint8_t table, uint32_t index, int w) const {
    auto found = words_.find({table, index});
    return found == words_.end() ? 0 : found->second[w];
  }

  std::vector<std::string> errors;
  int missing = 0;

 private:
  const Build& build_;
  std::map<uint8_t, TableShape> shapes_;
  std::map<std::pair<uint8_t, uint32_t>, TableWords> words_;
};

int window_of(int cls) { return 4 << cls; }

int class_of_length(size_t length) {
  return length <= 3 ? 3 : length <= 7 ? 0 : length <= 15 ? 1 : 2;
}

// H3 hash h of class c over the first W bytes
uint32_t hash_of(const Bank& bank, int cls, int hash, const std::vector<uint8_t>& bytes) {
  static const int first_row[3] = {0, 32, 96};
  uint32_t value = 0;
  for (int byte = 0; byte < window_of(cls); byte++)
    for (int bit = 0; bit < 8; bit++)
      if (bytes[byte] >> bit & 1) value ^= bank.word(0x10, 224 * hash + first_row[cls] + 8 * byte + bit, 0);
  return value;
}

struct Walk {
  std::vector<uint32_t> confirmed_ids;
  int buckets = 0;
  bool chain_error = false;
};

// Lane rule over a payload that starts with the candidate
Walk walk_chain(const Build& build, const Bank& bank, int cls, const std::vector<uint8_t>& payload) {
  Walk walk;
  uint32_t h0 = hash_of(bank, cls, 0, payload);
  uint32_t h1 = hash_of(bank, cls, 1, payload);
  uint32_t disp_mask = (1u << build.bucket_w()) - 1;
  uint32_t bucket = (h0 ^ (bank.word(0x30 + cls, h1 % build.buckets, 0) & disp_mask)) % build.buckets;
  int window = window_of(cls);
  while (true) {
    walk.buckets++;
    bool window_seen = false;
    for (int slot = 0; slot < kBucketEntries; slot++) {
      uint32_t index = bucket * kBucketEntries + slot;
      uint32_t head = bank.word(0x34 + cls, index, 0);
      if (!(head & 1)) continue;
      uint32_t length = head >> 1 & 0x7f;
      std::vector<uint8_t> stored;
      for (uint32_t b = 0; b < length && b < 64; b++) stored.push_back(bank.word(0x34 + cls, index, 1 + b / 4) >> 8 * (b % 4));
      if (length >= (uint32_t)window && std::equal(stored.begin(), stored.begin() + window, payload.begin()))
        window_seen = true;
      if (length <= payload.size() && std::equal(stored.begin(), stored.end(), payload.begin()))
        walk.confirmed_ids.push_back(head >> 16 & 0xfff);
    }
    uint32_t link = bank.word(0x38 + cls, bucket, 0);
    if (!(link >> 31) || !window_seen) break;
    if (walk.buckets == 8) {
      walk.chain_error = true;
      break;
    }
    bucket = link & disp_mask;
  }
  return walk;
}

struct Report {
  double fill[3][4] = {};
  int store_used[3] = {};
  int list_words = 0;
  int list_shortest = 0;           // sum of the shortest list each string can have
  int one_byte_list_words = 0;
  int one_byte_list_shortest = 0;
  std::vector<int> string_words;   // per string, from the image
  std::vector<int> string_shortest;
  int longest_walk = 0;
  int one_byte_pairs = 0;  // P, from the rule set
  int bank_most = 0;       // most one-byte pairs in one scoreboard bank, from the image
  std::vector<int> bank_load;
};

// A rule as the image holds it, with the (string, slot) pairs that name its entry
struct DecodedRule {
  uint32_t id;
  uint32_t header_class;
  uint32_t mask;
  std::array<uint32_t, 4> windows;
  std::multiset<std::pair<uint32_t, uint32_t>> named_by;

  bool operator<(const DecodedRule& other) const {
    return std::tie(id, header_class, mask, windows, named_by) <
           std::tie(other.id, other.header_class, other.mask, other.windows, other.named_by);
  }
  bool operator==(const DecodedRule& other) const { return !(*this < other) && !(other < *this); }
};

DecodedRule expected_rule(const RuleSpec& rule) {
  DecodedRule expected{rule.rule_id, rule.header_class, (1u << rule.slots.size()) - 1, {0, 0, 0, 0}, {}};
  for (size_t slot = 0; slot < rule.slots.size(); slot++) {
    expected.windows[slot] = rule.slots[slot].lo | rule.slots[slot].hi << 16;
    expected.named_by.insert({rule.slots[slot].string_index, (uint32_t)slot});
  }
  return expected;
}

bool one_byte_string(const RuleSet& set, uint32_t string_index) { return set.strings[string_index].bytes.size() == 1; }

// Greedy placement written from the rule: rules by descending one-byte pairs, pairs and ascending
// ID, each to the lowest row of the bank with the fewest one-byte pairs, then the fewest entries in
// its column already named by the rule's strings (unless columns is false), then pairs, then the
// lowest bank
std::vector<uint32_t> greedy_entries(const Build& build, const RuleSet& set, bool columns = true) {
  const int banks = scoreboard_banks(build);
  const int rows = build.rules / banks;
  std::vector<std::tuple<int, int, uint32_t, size_t>> order;
  for (size_t r = 0; r < set.rules.size(); r++) {
    int one_byte = 0;
    for (const SlotSpec& slot : set.rules[r].slots) one_byte += one_byte_string(set, slot.string_index);
    order.emplace_back(-one_byte, -(int)set.rules[r].slots.size(), set.rules[r].rule_id, r);
  }
  std::sort(order.begin(), order.end());
  std::vector<std::pair<int, int>> load(banks, {0, 0});
  std::vector<int> used(banks, 0);
  std::vector<std::set<uint32_t>> string_entries(set.strings.size());
  std::vector<uint32_t> entries(set.rules.size());
  for (const auto& [minus_one_byte, minus_pairs, id, r] : order) {
    std::set<uint32_t> named;
    for (const SlotSpec& slot : set.rules[r].slots)
      named.insert(string_entries[slot.string_index].begin(), string_entries[slot.string_index].end());
    std::tuple<int, int, int, int> best{INT32_MAX, INT32_MAX, INT32_MAX, INT32_MAX};
    for (int bank = 0; bank < banks; bank++) {
      if (used[bank] == rows) continue;
      int column = !columns ? 0 : std::count_if(named.begin(), named.end(), [&](uint32_t entry) {
        return entry % 4 == bank % 4u;
      });
      best = std::min(best, std::make_tuple(load[bank].first, column, load[bank].second, bank));
    }
    int bank = std::get<3>(best);
    entries[r] = used[bank]++ * banks + bank;
    load[bank].first -= minus_one_byte;
    load[bank].second -= minus_pairs;
    for (const SlotSpec& slot : set.rules[r].slots) string_entries[slot.string_index].insert(entries[r]);
  }
  return entries;
}

// Shortest list each string can have under any placement: a word holds four entries, and a rule
// that names the string in several slots puts all of them in one column
std::vector<int> shortest_lists(const RuleSet& set) {
  std::vector<int> pairs(set.strings.size(), 0), shortest(set.strings.size(), 0);
  for (const RuleSpec& rule : set.rules) {
    std::map<uint32_t, int> slots;
    for (const SlotSpec& slot : rule.slots) slots[slot.string_index]++;
    for (const auto& [index, count] : slots) {
      pairs[index] += count;
      shortest[index] = std::max(shortest[index], count);
    }
  }
  for (size_t i = 0; i < set.strings.size(); i++) shortest[i] = std::max(shortest[i], (pairs[i] + 3) / 4);
  return shortest;
}

// Read the image back and compare it with the rule set
Report verify(const Build& build, const RuleSet& set, const BuiltTables& built, const std::string& name) {
  Report report;
  Bank bank(build, built.image);
  check(bank.errors.empty(), name + ": every entry inside its table with no unnamed bits" +
                                 (bank.errors.empty() ? "" : " (" + bank.errors[0] + ")"));
  check(bank.missing == 0, name + ": every entry of every table written (" + std::to_string(bank.missing) +
                               " missing)");
  check(built.string_ids.size() == set.strings.size(), name + ": one ID per string");
  if (built.string_ids.size() != set.strings.size()) return report;

  // IDs by class in order of appearance
  uint32_t next_id[4] = {0, (uint32_t)build.class_strings, 2u * build.class_strings, (uint32_t)build.short_id_base()};
  bool ids_ok = true;
  for (size_t i = 0; i < set.strings.size(); i++)
    ids_ok &= built.string_ids[i] == next_id[class_of_length(set.strings[i].bytes.size())]++;
  check(ids_ok, name + ": string IDs by class in order of appearance");

  // Bloom bits and chains
  bool bloom_ok = true, chains_ok = true, store_ok = true;
  std::string first_error;
  for (size_t i = 0; i < set.strings.size(); i++) {
    const std::vector<uint8_t>& bytes = set.strings[i].bytes;
    int cls = class_of_length(bytes.size());
    if (cls == 3) continue;
    for (int hash = 0; hash < 4; hash++) {
      uint32_t value = hash_of(bank, cls, hash, bytes);
      bloom_ok &= bank.word(0x20 + 4 * cls + hash, value / 32, 0) >> (value % 32) & 1;
    }
    Walk walk = walk_chain(build, bank, cls, bytes);
    report.longest_walk = std::max(report.longest_walk, walk.buckets);
    int own = std::count(walk.confirmed_ids.begin(), walk.confirmed_ids.end(), built.string_ids[i]);
    std::multiset<uint32_t> expected, seen(walk.confirmed_ids.begin(), walk.confirmed_ids.end());
    for (size_t j = 0; j < set.strings.size(); j++) {
      const std::vector<uint8_t>& other = set.strings[j].bytes;
      if (class_of_length(other.size()) == cls && other.size() <= bytes.size() &&
          std::equal(other.begin(), other.end(), bytes.begin()))
        expected.insert(built.string_ids[j]);
    }
    if (own != 1 || walk.chain_error || seen != expected) {
      chains_ok = false;
      if (first_error.empty())
        first_error = "string " + std::to_string(i) + " confirmed " + std::to_string(own) + " times in " +
                      std::to_string(walk.buckets) + " buckets";
    }
  }
  check(bloom_ok, name + ": every Bloom bit of every string set");
  check(chains_ok, name + ": every string reached under the lane rule and confirmed by its own entry" +
                       (first_error.empty() ? "" : " (" + first_error + ")"));

  // Store holds exactly the loaded strings, each ID in one entry of the bank
  std::map<uint32_t, int> store_count;
  std::map<uint32_t, std::pair<uint8_t, uint32_t>> entry_of_id;
  bool unused_zero = true, ids_below_short = true;
  for (int cls = 0; cls < 3; cls++)
    for (int index = 0; index < kBucketEntries * build.buckets; index++) {
      uint32_t head = bank.word(0x34 + cls, index, 0);
      if (head & 1) {
        uint32_t id = head >> 16 & 0xfff;
        store_count[id]++;
        entry_of_id[id] = {uint8_t(0x34 + cls), (uint32_t)index};
        ids_below_short &= id < (uint32_t)build.short_id_base();
        report.store_used[cls]++;
      } else {
        for (int w = 0; w < kTableWords; w++) unused_zero &= bank.word(0x34 + cls, index, w) == 0;
      }
    }
  size_t bloom_strings = 0;
  for (size_t i = 0; i < set.strings.size(); i++) {
    if (class_of_length(set.strings[i].bytes.size()) == 3) continue;
    bloom_strings++;
    store_ok &= store_count[built.string_ids[i]] == 1;
  }
  check(store_ok && store_count.size() == bloom_strings, name + ": one signature entry per Bloom-class string");
  bool unique = std::all_of(store_count.begin(), store_count.end(), [](const auto& item) { return item.second == 1; });
  check(unique && ids_below_short, name + ": every signature ID in one valid entry and below the short IDs");

  // Short entries
  bool short_ok = true;
  std::set<uint32_t> short_used;
  for (size_t i = 0; i < set.strings.size(); i++) {
    const StringSpec& spec = set.strings[i];
    if (class_of_length(spec.bytes.size()) != 3) continue;
    uint32_t index = built.string_ids[i] - build.short_id_base();
    short_used.insert(index);
    uint32_t w0 = bank.word(0x11, index, 0);
    short_ok &= (w0 >> 24 & 3) == spec.bytes.size();
    for (size_t b = 0; b < spec.bytes.size(); b++) short_ok &= (w0 >> 8 * b & 0xff) == spec.bytes[b];
  }
  for (int index = 0; index < build.short_entries; index++)
    if (!short_used.count(index))
      for (int w = 0; w < kTableWords; w++) unused_zero &= bank.word(0x11, index, w) == 0;
  check(short_ok, name + ": short entries hold bytes and length");
  check(unused_zero, name + ": signature and short entries without a string are zero");

  // Rule table entries by entry number
  std::map<uint32_t, DecodedRule> decoded;
  for (int index = 0; index < build.rules; index++) {
    uint32_t w0 = bank.word(0x42, index, 0);
    if (!(w0 & 1)) continue;
    DecodedRule rule{w0 >> 16 & (uint32_t)(build.rules - 1), w0 >> 8 & 0xff, w0 >> 1 & 0xf, {}, {}};
    for (int slot = 0; slot < 4; slot++) rule.windows[slot] = bank.word(0x42, index, 1 + slot);
    decoded.emplace(index, rule);
  }

  // Bounds and rule lists, in W17 and W18 of a signature entry or W1 and W2 of a short entry
  bool bounds_ok = true, lists_ok = true, dense_ok = true, counts_ok = true;
  std::vector<int> owner(build.rule_list_words, -1);
  const int banks = scoreboard_banks(build);
  report.bank_load.assign(banks, 0);
  report.string_words.assign(set.strings.size(), 0);
  report.string_shortest = shortest_lists(set);
  for (size_t i = 0; i < set.strings.size(); i++) {
    uint32_t id = built.string_ids[i];
    uint32_t list_word, bounds;
    if (class_of_length(set.strings[i].bytes.size()) == 3) {
      bounds = bank.word(0x11, id - build.short_id_base(), 1);
      list_word = bank.word(0x11, id - build.short_id_base(), 2);
    } else {
      auto found = entry_of_id.find(id);
      if (found == entry_of_id.end()) {
        bounds_ok = lists_ok = false;
        continue;
      }
      bounds = bank.word(found->second.first, found->second.second, 18);
      list_word = bank.word(found->second.first, found->second.second, 17);
    }
    bounds_ok &= (bounds & 0x3fff) == set.strings[i].lo && (bounds >> 16 & 0x3fff) == set.strings[i].hi;

    // Walk the list, each column naming entry (field x 4) + column
    uint32_t pointer = list_word & 0x1fff, count = list_word >> 16 & 0x1fff;
    std::array<uint32_t, 4> per_column{};
    for (uint32_t word = pointer; word < pointer + count; word++) {
      if (word >= (uint32_t)build.rule_list_words || owner[word] >= 0) {
        dense_ok = false;
        continue;
      }
      owner[word] = i;
      for (int column = 0; column < 4; column++) {
        uint32_t field = bank.word(0x41, word, column / 2) >> 16 * (column % 2) & 0xffff;
        if (!(field & 1)) continue;
        uint32_t rule_entry = (field >> 3) * 4 + column;
        per_column[column]++;
        auto found = decoded.find(rule_entry);
        if (found == decoded.end()) {
          lists_ok = false;
          continue;
        }
        found->second.named_by.insert({(uint32_t)i, field >> 1 & 3});
        if (one_byte_string(set, i)) report.bank_load[rule_entry % banks]++;
      }
    }

    // A list needs exactly its longest column, because each column holds one residue of the entry mod 4
    counts_ok &= count == *std::max_element(per_column.begin(), per_column.end());
    report.list_words += count;
    report.string_words[i] = count;
    report.list_shortest += report.string_shortest[i];
    if (one_byte_string(set, i)) {
      report.one_byte_list_words += count;
      report.one_byte_list_shortest += report.string_shortest[i];
    }
  }
  check(bounds_ok, name + ": string bounds in the signature and short entries");
  check(dense_ok, name + ": rule lists inside the table and disjoint");
  check(counts_ok, name + ": rule-list word counts as short as the columns allow");

  // The valid entries, read through their rule IDs and the lists naming them, give back the rule set
  std::multiset<DecodedRule> from_image, from_set;
  for (const auto& [index, rule] : decoded) from_image.insert(rule);
  for (const RuleSpec& rule : set.rules) from_set.insert(expected_rule(rule));
  check(lists_ok && from_image == from_set, name + ": rule table and rule lists decode back to the rule set (" +
                                                std::to_string(from_image.size()) + " valid entries for " +
                                                std::to_string(from_set.size()) + " rules)");

  // Entries reported by the builder, forced ones where asked
  bool entries_ok = built.rule_entries.size() == set.rules.size() && built.id_entries.size() == (size_t)build.rules;
  bool forced_ok = true;
  std::vector<int32_t> first_entry(build.rules, -1);
  for (size_t r = 0; entries_ok && r < set.rules.size(); r++) {
    auto found = decoded.find(built.rule_entries[r]);
    entries_ok &= found != decoded.end() && found->second == expected_rule(set.rules[r]);
    if (set.rules[r].entry >= 0) forced_ok &= built.rule_entries[r] == (uint32_t)set.rules[r].entry;
    if (first_entry[set.rules[r].rule_id] < 0) first_entry[set.rules[r].rule_id] = built.rule_entries[r];
  }
  entries_ok &= built.id_entries == first_entry;
  check(entries_ok, name + ": the entry reported for each rule and rule ID holds that rule");
  check(forced_ok, name + ": forced entries hold their rules");

  // One-byte pairs per scoreboard bank
  for (const RuleSpec& rule : set.rules)
    for (const SlotSpec& slot : rule.slots) report.one_byte_pairs += one_byte_string(set, slot.string_index);
  report.bank_most = *std::max_element(report.bank_load.begin(), report.bank_load.end());

  // Without forced entries every rule sits where the greedy placement puts it, within the bank bound
  bool builder_placed =
      std::all_of(set.rules.begin(), set.rules.end(), [](const RuleSpec& rule) { return rule.entry == -1; });
  if (builder_placed && built.rule_entries.size() == set.rules.size()) {
    check(built.rule_entries == greedy_entries(build, set), name + ": rules placed by the greedy rule");
    int bound = report.one_byte_pairs / banks + 4;
    check(report.bank_most <= bound, name + ": at most " + std::to_string(bound) + " one-byte pairs in a bank (" +
                                         std::to_string(report.bank_most) + ")");
  }

  // Classifier tables
  bool classifier_ok = true;
  for (size_t index = 0; index < set.addresses.size(); index++) {
    const AddressSpec& spec = set.addresses[index];
    uint32_t w4 = bank.word(0x01, index, 4);
    classifier_ok &= (w4 >> 31) == spec.valid;
    if (!spec.valid) continue;
    classifier_ok &= (w4 & 0xff) == spec.prefix_len && (w4 >> 8 & 1) == spec.ipv6;
    for (int bit = 0; bit < 128; bit++) {
      int byte = bit / 8;
      uint32_t stored = bank.word(0x01, index, (127 - bit) / 32) >> ((127 - bit) % 32) & 1;
      classifier_ok &= stored == (spec.value[byte] >> (7 - bit % 8) & 1u);
    }
  }
  for (size_t index = 0; index < set.ranges.size(); index++)
    classifier_ok &= bank.word(0x02, index, 0) == (set.ranges[index].low | (uint32_t)set.ranges[index].high << 16);
  for (size_t index = 0; index < set.classes.size(); index++) {
    const ClassSpec& spec = set.classes[index];
    uint32_t w[4];
    for (int k = 0; k < 4; k++) w[k] = bank.word(0x03, index, k);
    classifier_ok &= (w[0] & 1) == spec.valid;
    if (!spec.valid) continue;
    classifier_ok &= (w[0] >> 1 & 3) == spec.family && (w[0] >> 3 & 1) == spec.proto_any && (w[0] >> 8 & 0xff) == spec.proto;
    classifier_ok &= (w[1] & 0xff) == spec.src_addr && (w[1] >> 8 & 1) == spec.src_addr_any &&
                     (w[1] >> 9 & 1) == spec.src_addr_inv && (w[1] >> 16 & 0xff) == spec.dst_addr &&
                     (w[1] >> 24 & 1) == spec.dst_addr_any && (w[1] >> 25 & 1) == spec.dst_addr_inv;
    classifier_ok &= (w[2] & 0xff) == spec.src_range && (w[2] >> 8 & 1) == spec.src_range_any &&
                     (w[2] >> 9 & 1) == spec.src_range_inv && (w[2] >> 16 & 0xff) == spec.dst_range &&
                     (w[2] >> 24 & 1) == spec.dst_range_any && (w[2] >> 25 & 1) == spec.dst_range_inv;
    classifier_ok &= (w[3] & 0xff) == spec.flags_value && (w[3] >> 8 & 0xff) == spec.flags_mask;
  }
  for (size_t index = set.classes.size(); index < (size_t)build.header_classes; index++)
    classifier_ok &= !(bank.word(0x03, index, 0) & 1);
  check(classifier_ok, name + ": address, port-range and class entries");

  // Bloom fill
  int bloom_words = (1 << build.bloom_hash_w) / 32;
  for (int cls = 0; cls < 3; cls++)
    for (int hash = 0; hash < 4; hash++) {
      int ones = 0;
      for (int word = 0; word < bloom_words; word++) ones += __builtin_popcount(bank.word(0x20 + 4 * cls + hash, word, 0));
      report.fill[cls][hash] = (double)ones / (32 * bloom_words);
    }
  return report;
}

// Random strings of a given length
std::vector<uint8_t> random_bytes(std::mt19937_64& rng, size_t length) {
  std::vector<uint8_t> bytes(length);
  for (uint8_t& byte : bytes) byte = rng();
  return bytes;
}

std::vector<uint8_t> text_bytes(const std::string& text) { return std::vector<uint8_t>(text.begin(), text.end()); }

// Random set with shared prefixes, classes and classifier entries
RuleSet random_set(const Build& build, std::mt19937_64& rng) {
  RuleSet set;
  auto pick = [&](uint32_t high) { return (uint32_t)(rng() % (high + 1)); };
  int strings = 50 + pick(200);
  std::vector<std::vector<uint8_t>> stems;
  for (int i = 0; i < strings; i++) {
    size_t length = 1 + pick(63);
    std::vector<uint8_t> bytes = random_bytes(rng, length);
    if (!stems.empty() && pick(3) == 0) {
      const std::vector<uint8_t>& stem = stems[pick(stems.size() - 1)];
      std::copy(stem.begin(), stem.begin() + std::min(stem.size(), bytes.size()), bytes.begin());
    }
    stems.push_back(bytes);
    if (bytes.size() <= 3 && std::count_if(set.strings.begin(), set.strings.end(),
                                           [](const StringSpec& s) { return s.bytes.size() <= 3; }) >= build.short_entries)
      continue;
    uint32_t lo = pick(3) ? 0 : pick(2000);
    uint32_t hi = pick(3) ? 16383 : lo + pick(3000);
    set.strings.push_back({bytes, lo, hi});
  }
  int rules = 1 + pick(300);
  for (int r = 0; r < rules; r++) {
    RuleSpec rule{(uint32_t)(r * 3 + pick(2)), pick(build.header_classes - 1), {}};
    for (uint32_t slot = 0, count = 1 + pick(3); slot < count; slot++) {
      uint32_t index = pick(set.strings.size() - 1);
      rule.slots.push_back({index, set.strings[index].lo, pick(1) ? set.strings[index].hi : pick(16383)});
    }
    set.rules.push_back(rule);
  }
  for (int index = 0, count = pick(build.addr_entries); index < count; index++) {
    AddressSpec address;
    address.ipv6 = pick(1);
    address.valid = pick(4);
    address.value = {};
    for (auto& byte : address.value) byte = rng();
    address.prefix_len = pick(255);
    set.addresses.push_back(address);
  }
  for (int index = 0, count = pick(build.port_ranges); index < count; index++)
    set.ranges.push_back({(uint16_t)rng(), (uint16_t)rng()});
  for (int index = 0, count = pick(build.header_classes); index < count; index++) {
    ClassSpec cls;
    cls.valid = pick(4);
    cls.family = pick(3);
    cls.proto_any = pick(1);
    cls.proto = rng();
    cls.src_addr_any = pick(1), cls.src_addr_inv = pick(1), cls.src_addr = pick(build.addr_entries - 1);
    cls.dst_addr_any = pick(1), cls.dst_addr_inv = pick(1), cls.dst_addr = pick(build.addr_entries - 1);
    cls.src_range_any = pick(1), cls.src_range_inv = pick(1), cls.src_range = pick(build.port_ranges - 1);
    cls.dst_range_any = pick(1), cls.dst_range_inv = pick(1), cls.dst_range = pick(build.port_ranges - 1);
    cls.flags_mask = rng();
    cls.flags_value = rng() & cls.flags_mask;
    set.classes.push_back(cls);
  }
  return set;
}

// Prefix group of a given size in a class, plus unrelated strings
RuleSet prefix_set(std::mt19937_64& rng, const std::vector<uint8_t>& window, int members, size_t max_len) {
  RuleSet set;
  std::set<std::vector<uint8_t>> seen;
  while ((int)set.strings.size() < members) {
    std::vector<uint8_t> bytes = window;
    std::vector<uint8_t> tail = random_bytes(rng, rng() % (max_len - window.size() + 1));
    bytes.insert(bytes.end(), tail.begin(), tail.end());
    if (seen.insert(bytes).second) set.strings.push_back({bytes, 0, 16383});
  }
  for (int i = 0; i < 40; i++) set.strings.push_back({random_bytes(rng, window.size() + rng() % 4), 0, 16383});
  for (uint32_t i = 0; i < set.strings.size(); i++) set.rules.push_back({i, 0, {{i, 0, 16383}}});
  set.classes.push_back(ClassSpec());
  return set;
}

void print_fill(const Build& build, const Report& report, const std::string& name) {
  double strings = build.class_strings, bits = 1 << build.bloom_hash_w;
  double expected = 1 - std::pow(1 - 1 / bits, strings);
  double target = 1.5 * std::pow(1.0 / 8, 4);
  for (int cls = 0; cls < 3; cls++) {
    double candidates = 1;
    bool close = true;
    for (int hash = 0; hash < 4; hash++) {
      candidates *= report.fill[cls][hash];
      close &= std::fabs(report.fill[cls][hash] - expected) < 0.1 * expected;
    }
    printf("  %s class %d fill %.4f %.4f %.4f %.4f (expected %.4f), candidates per offset %.3g, target %.3g\n",
           name.c_str(), cls, report.fill[cls][0], report.fill[cls][1], report.fill[cls][2], report.fill[cls][3],
           expected, candidates, target);
    check(close, name + ": class " + std::to_string(cls) + " Bloom fill within 10% of 1 - (1 - 1/m)^n");
    check(candidates <= target, name + ": class " + std::to_string(cls) + " candidates per offset within target");
  }
}

// Rule-list words a set needs under the column rule, of every string or of the one-byte strings
int list_words(const RuleSet& set, const std::vector<uint32_t>& entries, bool one_byte_only = false) {
  std::vector<std::array<int, 4>> columns(set.strings.size(), {0, 0, 0, 0});
  for (size_t r = 0; r < set.rules.size(); r++)
    for (const SlotSpec& slot : set.rules[r].slots) columns[slot.string_index][entries[r] % 4]++;
  int total = 0;
  for (size_t i = 0; i < set.strings.size(); i++)
    if (!one_byte_only || one_byte_string(set, i)) total += *std::max_element(columns[i].begin(), columns[i].end());
  return total;
}

// Short table of distinct one-byte strings, Bloom classes of as many strings and rules of random
// strings, as many as give each string 3.27 (rule, slot) pairs on average, with random IDs
RuleSet one_byte_table(const Build& build, std::mt19937_64& rng) {
  RuleSet set = random_rule_set(build, {build.short_entries, build.short_entries, 1, 0}, rng);
  set.rules = random_rules(build, set, (int)(3.27 * set.strings.size() / 2.5), rng);
  std::vector<uint32_t> ids(build.rules);
  for (int id = 0; id < build.rules; id++) ids[id] = id;
  std::shuffle(ids.begin(), ids.end(), rng);
  for (size_t r = 0; r < set.rules.size(); r++) set.rules[r].rule_id = ids[r];
  return set;
}

int one_byte_slots(const RuleSet& set, const RuleSpec& rule) {
  int count = 0;
  for (const SlotSpec& slot : rule.slots) count += one_byte_string(set, slot.string_index);
  return count;
}

// Give rules IDs of one residue until they hold the given number of one-byte pairs, or every
// rule with one-byte pairs when limit is zero, and return the pairs so crowded
int crowd_ids(const Build& build, RuleSet& set, std::mt19937_64& rng, uint32_t modulus, int limit) {
  uint32_t residue = rng() % modulus;
  std::vector<uint32_t> same, other;
  for (int id = 0; id < build.rules; id++) (id % modulus == residue ? same : other).push_back(id);
  std::shuffle(same.begin(), same.end(), rng);
  std::shuffle(other.begin(), other.end(), rng);
  std::vector<size_t> order(set.rules.size());
  for (size_t r = 0; r < order.size(); r++) order[r] = r;
  std::stable_sort(order.begin(), order.end(), [&](size_t a, size_t b) {
    return one_byte_slots(set, set.rules[a]) > one_byte_slots(set, set.rules[b]);
  });
  int crowded = 0;
  size_t next_same = 0, next_other = 0;
  for (size_t r : order) {
    int count = one_byte_slots(set, set.rules[r]);
    bool fits = limit == 0 || crowded + count <= limit;
    if (count > 0 && fits && next_same < same.size()) {
      set.rules[r].rule_id = same[next_same++];
      crowded += count;
    } else {
      set.rules[r].rule_id = other[next_other++];
    }
  }
  return crowded;
}

// Most one-byte pairs in one bank if the bank were fixed by the rule ID
int id_bank_most(const Build& build, const RuleSet& set) {
  std::vector<int> load(scoreboard_banks(build), 0);
  for (const RuleSpec& rule : set.rules) load[rule.rule_id % load.size()] += one_byte_slots(set, rule);
  return *std::max_element(load.begin(), load.end());
}

void placement_tests(const Build& build, const std::string& tag) {
  const int banks = scoreboard_banks(build);
  const int rows = build.rules / banks;

  // One-byte tables with random IDs and with IDs crowding one residue
  struct Crowding {
    uint32_t modulus;  // zero for random IDs
    int limit;         // one-byte pairs on the residue, zero for as many as IDs allow
  };
  int table = 0;
  for (Crowding crowding : {Crowding{0, 0}, Crowding{0, 0}, Crowding{0, 0}, Crowding{0, 0}, Crowding{0, 0},
                            Crowding{0, 0}, Crowding{32, 19}, Crowding{64, 19}, Crowding{32, 0}, Crowding{64, 0}}) {
    std::mt19937_64 rng(2000 + table++);
    RuleSet set = one_byte_table(build, rng);
    std::string name = tag + " one-byte table " + std::to_string(table);
    if (crowding.modulus) {
      int crowded = crowd_ids(build, set, rng, crowding.modulus, crowding.limit);
      name += ", " + std::to_string(crowded) + " one-byte pairs on one residue mod " + std::to_string(crowding.modulus);
      if (crowding.limit) check(crowded == crowding.limit, name + ": IDs crowded as asked");
    } else {
      name += ", random IDs";
    }
    BuiltTables built = build_tables(build, set, rng);
    check(built.ok, name + ": builds" + (built.ok ? "" : " (" + built.error + ")"));
    if (!built.ok) continue;
    Report report = verify(build, set, built, name);
    printf("  %s: %zu rules, %d one-byte pairs, at most %d in a bank (%d with banks by rule ID), one-byte lists %d "
           "words for %d at the shortest (%d without the column preference)\n",
           name.c_str(), set.rules.size(), report.one_byte_pairs, report.bank_most, id_bank_most(build, set),
           report.one_byte_list_words, report.one_byte_list_shortest,
           list_words(set, greedy_entries(build, set, false), true));
    if (!build.small) check(report.bank_most <= 13, name + ": at most 13 one-byte pairs in a bank");
  }

  // Full tables with a one-byte short table
  {
    std::mt19937_64 rng(2100);
    RuleSet set = random_rule_set(build, {build.class_strings, build.short_entries, 1, build.rules}, rng);
    std::string name = tag + " full tables with a one-byte short table";
    BuiltTables built = build_tables(build, set, rng);
    check(built.ok, name + ": builds" + (built.ok ? "" : " (" + built.error + ")"));
    if (built.ok) {
      Report report = verify(build, set, built, name);
      printf("  %s: %d one-byte pairs, at most %d in a bank (%d with banks by rule ID), %d rule-list words for %d at "
             "the shortest (%d without the column preference)\n",
             name.c_str(), report.one_byte_pairs, report.bank_most, id_bank_most(build, set), report.list_words,
             report.list_shortest, list_words(set, greedy_entries(build, set, false)));
      if (!build.small) check(report.bank_most <= 13, name + ": at most 13 one-byte pairs in a bank");
    }
  }

  // Each one-byte string named by four one-slot rules whose IDs differ by the string count, so
  // that banks chosen by load alone put all four in one column
  {
    std::mt19937_64 rng(2150);
    RuleSet set;
    const uint32_t strings = build.short_entries;
    for (uint32_t s = 0; s < strings; s++) set.strings.push_back({{(uint8_t)s}, 0, 16383});
    for (uint32_t r = 0; r < 4 * strings; r++) set.rules.push_back({r, 0, {{r % strings, 0, 16383}}});
    set.classes.push_back(ClassSpec());
    std::string name = tag + " " + std::to_string(set.rules.size()) + " rules, string s named by rules s + " +
                       std::to_string(strings) + "k";
    BuiltTables built = build_tables(build, set, rng);
    check(built.ok, name + ": builds" + (built.ok ? "" : " (" + built.error + ")"));
    if (built.ok) {
      Report report = verify(build, set, built, name);
      int without = list_words(set, greedy_entries(build, set, false), true);
      int longest = *std::max_element(report.string_words.begin(), report.string_words.end());
      printf("  %s: one-byte lists %d words for %d at the shortest, longest %d (%d words without the column "
             "preference)\n",
             name.c_str(), report.one_byte_list_words, report.one_byte_list_shortest, longest, without);
      check(without == 4 * (int)strings, name + ": banks by load alone give four words a string (" +
                                             std::to_string(without) + ")");
      check(report.string_words == report.string_shortest && longest == 1,
            name + ": every one-byte list one word (" + std::to_string(report.one_byte_list_words) + " words)");
    }
  }

  // Every rule of a table forced into one bank, the rest of a bank's rows left to the builder
  {
    std::mt19937_64 rng(2200);
    RuleSet set = one_byte_table(build, rng);
    const int bank = 5;
    for (int r = 0; r < rows; r++) set.rules[r].entry = bank + banks * (rows - 1 - r);
    std::string name = tag + " " + std::to_string(rows) + " rules forced into bank " + std::to_string(bank);
    BuiltTables built = build_tables(build, set, rng);
    check(built.ok, name + ": builds" + (built.ok ? "" : " (" + built.error + ")"));
    if (built.ok) {
      Report report = verify(build, set, built, name);
      int forced_pairs = 0;
      for (int r = 0; r < rows; r++) forced_pairs += one_byte_slots(set, set.rules[r]);
      bool only_forced = true;
      for (size_t r = rows; r < set.rules.size(); r++) only_forced &= (int)built.rule_entries[r] % banks != bank;
      int other_most = 0;
      for (int other = 0; other < banks; other++)
        if (other != bank) other_most = std::max(other_most, report.bank_load[other]);
      printf("  %s: %d one-byte pairs in it, at most %d in another bank\n", name.c_str(), report.bank_load[bank],
             other_most);
      check(report.bank_load[bank] == forced_pairs && only_forced, name + ": the bank holds exactly the forced rules");
    }

    RuleSet alone;
    alone.strings = set.strings;
    alone.classes = set.classes;
    for (int r = 0; r < 20; r++) {
      alone.rules.push_back(set.rules[r]);
      alone.rules.back().entry = bank + banks * r;
    }
    name = tag + " table of 20 rules all in bank " + std::to_string(bank);
    built = build_tables(build, alone, rng);
    check(built.ok, name + ": builds" + (built.ok ? "" : " (" + built.error + ")"));
    if (built.ok) {
      Report report = verify(build, alone, built, name);
      int pairs = 0;
      for (const RuleSpec& rule : alone.rules) pairs += one_byte_slots(alone, rule);
      check(report.bank_load[bank] == pairs && report.one_byte_pairs == pairs,
            name + ": every one-byte pair in that bank (" + std::to_string(report.bank_load[bank]) + ")");
    }
  }

  // IDs descending while entries ascend, and two rules with one ID
  {
    std::mt19937_64 rng(2300);
    RuleSet set = one_byte_table(build, rng);
    set.rules.resize(40);
    for (size_t r = 0; r < set.rules.size(); r++) {
      set.rules[r].rule_id = build.rules - 1 - 3 * r;
      set.rules[r].entry = 2 * r;
    }
    std::string name = tag + " IDs descending over ascending entries";
    BuiltTables built = build_tables(build, set, rng);
    check(built.ok, name + ": builds" + (built.ok ? "" : " (" + built.error + ")"));
    if (built.ok) verify(build, set, built, name);

    set.rules[7].rule_id = set.rules[3].rule_id;
    for (RuleSpec& rule : set.rules) rule.entry = -1;
    name = tag + " two rules with one ID";
    built = build_tables(build, set, rng);
    check(built.ok, name + ": builds" + (built.ok ? "" : " (" + built.error + ")"));
    if (built.ok) {
      verify(build, set, built, name);
      check(built.rule_entries[3] != built.rule_entries[7] &&
                built.id_entries[set.rules[3].rule_id] == (int32_t)built.rule_entries[3],
            name + ": two entries, the ID reported at the first rule's");
    }
  }

  // Forced entries out of range or clashing, and more rules than entries
  {
    std::mt19937_64 rng(2400);
    RuleSet set = one_byte_table(build, rng);
    set.rules.resize(10);
    for (int32_t entry : {build.rules, -2}) {
      RuleSet bad = set;
      bad.rules[4].entry = entry;
      BuiltTables built = build_tables(build, bad, rng);
      check(!built.ok && !built.error.empty(),
            tag + " forced entry " + std::to_string(entry) + ": refused (" + built.error + ")");
    }
    RuleSet clash = set;
    clash.rules[2].entry = clash.rules[6].entry = 9;
    BuiltTables built = build_tables(build, clash, rng);
    check(!built.ok && !built.error.empty(), tag + " two rules forced to one entry: refused (" + built.error + ")");

    RuleSet crowded = set;
    crowded.rules.clear();
    for (int r = 0; r <= build.rules; r++) crowded.rules.push_back({(uint32_t)(r % build.rules), 0, {{0, 0, 16383}}});
    built = build_tables(build, crowded, rng);
    check(!built.ok && !built.error.empty(), tag + " more rules than entries: refused (" + built.error + ")");
    crowded.rules.pop_back();
    built = build_tables(build, crowded, rng);
    check(built.ok, tag + " a rule in every entry: builds" + (built.ok ? "" : " (" + built.error + ")"));
  }
  printf("  placement done\n");
}

void run_build(const Build& build, const std::string& cases_dir) {
  const std::string tag = build.small ? "small" : "large";
  printf("%s build\n", tag.c_str());

  // Random sets
  for (int seed = 1; seed <= 6; seed++) {
    std::mt19937_64 rng(seed);
    RuleSet set = random_set(build, rng);
    BuiltTables built = build_tables(build, set, rng);
    std::string name = tag + " random set " + std::to_string(seed);
    check(built.ok, name + ": builds" + (built.ok ? "" : " (" + built.error + ")"));
    if (built.ok) verify(build, set, built, name);
  }
  printf("  random sets done\n");

  placement_tests(build, tag);

  // Full tables
  for (int seed = 1; seed <= 2; seed++) {
    std::mt19937_64 rng(100 + seed);
    RuleSet set = full_rule_set(build, rng);
    std::string name = tag + " full tables " + std::to_string(seed);
    bool full = (int)set.strings.size() == build.strings() && (int)set.rules.size() == build.rules &&
                (int)set.classes.size() == build.header_classes && (int)set.addresses.size() == build.addr_entries &&
                (int)set.ranges.size() == build.port_ranges;
    check(full, name + ": every table at its entry count");
    BuiltTables built = build_tables(build, set, rng);
    check(built.ok, name + ": builds" + (built.ok ? "" : " (" + built.error + ")"));
    if (!built.ok) continue;
    Report report = verify(build, set, built, name);
    printf("  %s: %d rule-list words of %d for %d at the shortest (%d without the column preference), longest "
           "walk %d buckets\n",
           name.c_str(), report.list_words, build.rule_list_words, report.list_shortest,
           list_words(set, greedy_entries(build, set, false)), report.longest_walk);
    for (int cls = 0; cls < 3; cls++)
      printf("  %s class %d: %d signature entries of %d in %d buckets of %d\n", name.c_str(), cls,
             report.store_used[cls], kBucketEntries * build.buckets, build.buckets, kBucketEntries);
    print_fill(build, report, name);
  }

  // Full tables in which one class holds a longest prefix group
  for (int cls = 0; cls < 3; cls++) {
    for (int members : {32, kBucketEntries * 8}) {
      for (int seed = 1; seed <= 2; seed++) {
        std::mt19937_64 rng(400 + 100 * cls + 10 * members + seed);
        RuleSet set = full_rule_set(build, rng);
        size_t max_len = cls == 0 ? 7 : cls == 1 ? 15 : 64;
        std::vector<uint8_t> window = random_bytes(rng, 4 << cls);
        std::set<std::vector<uint8_t>> seen;
        int replaced = 0;
        for (StringSpec& spec : set.strings) {
          if (replaced == members) break;
          if (class_of_length(spec.bytes.size()) != cls) continue;
          std::vector<uint8_t> bytes;
          do {
            bytes = window;
            std::vector<uint8_t> tail = random_bytes(rng, rng() % (max_len - window.size() + 1));
            bytes.insert(bytes.end(), tail.begin(), tail.end());
          } while (!seen.insert(bytes).second);
          spec.bytes = bytes;
          replaced++;
        }
        std::string name = tag + " full tables, class " + std::to_string(cls) + " group of " +
                           std::to_string(members) + ", seed " + std::to_string(seed);
        BuiltTables built = build_tables(build, set, rng);
        check(built.ok, name + ": builds" + (built.ok ? "" : " (" + built.error + ")"));
        if (!built.ok) continue;
        Report report = verify(build, set, built, name);
        int needed = (members + kBucketEntries - 1) / kBucketEntries;
        printf("  %s: longest walk %d buckets, %d signature entries of %d\n", name.c_str(), report.longest_walk,
               report.store_used[cls], kBucketEntries * build.buckets);
        check(report.longest_walk == needed, name + ": walk of " + std::to_string(needed) + " buckets");
      }
    }
  }

  // Full classes in prefix groups of one size, alone or with singletons
  struct Mix {
    int cls;
    int size;
    int grouped;  // strings per 1,024 in groups of this size, the rest alone
  };
  for (Mix mix : {Mix{0, 3, 1024}, Mix{0, 6, 1024}, Mix{0, 6, 600}, Mix{1, 2, 1024}, Mix{1, 3, 1024},
                  Mix{1, 4, 1024}, Mix{1, 5, 1024}, Mix{1, 7, 700}, Mix{1, 9, 1024}, Mix{2, 3, 1024},
                  Mix{2, 6, 1024}, Mix{2, 7, 1024}, Mix{2, 17, 1024}}) {
    std::mt19937_64 rng(600 + 100 * mix.cls + 10 * mix.size + mix.grouped % 7);
    RuleSet set = full_rule_set(build, rng);
    size_t max_len = mix.cls == 0 ? 7 : mix.cls == 1 ? 15 : 64;
    int grouped = mix.grouped * build.class_strings / 1024;
    std::set<std::vector<uint8_t>> windows, seen;
    std::vector<uint8_t> window;
    int index = 0;
    for (StringSpec& spec : set.strings) {
      if (class_of_length(spec.bytes.size()) != mix.cls) continue;
      if (index % (index < grouped ? mix.size : 1) == 0 || index >= grouped) {
        do window = random_bytes(rng, 4 << mix.cls);
        while (!windows.insert(window).second);
      }
      std::vector<uint8_t> bytes;
      do {
        bytes = window;
        std::vector<uint8_t> tail = random_bytes(rng, rng() % (max_len - window.size() + 1));
        bytes.insert(bytes.end(), tail.begin(), tail.end());
      } while (!seen.insert(bytes).second);
      spec.bytes = bytes;
      index++;
    }
    std::string name = tag + " full class " + std::to_string(mix.cls) + ", " + std::to_string(grouped) +
                       " strings in groups of " + std::to_string(mix.size);
    BuiltTables built = build_tables(build, set, rng);
    check(built.ok, name + ": builds" + (built.ok ? "" : " (" + built.error + ")"));
    if (!built.ok) continue;
    Report report = verify(build, set, built, name);
    printf("  %s: longest walk %d buckets, %d signature entries of %d\n", name.c_str(), report.longest_walk,
           report.store_used[mix.cls], kBucketEntries * build.buckets);
  }

  // Corrupted images must be caught
  {
    std::mt19937_64 rng(300);
    RuleSet set = random_set(build, rng);
    BuiltTables built = build_tables(build, set, rng);
    struct Corruption {
      const char* name;
      uint8_t table;
    };
    for (Corruption corruption : {Corruption{"Bloom word cleared", 0x20}, Corruption{"displacement changed", 0x31},
                                  Corruption{"signature byte changed", 0x36}, Corruption{"rule-list word changed", 0x41},
                                  Corruption{"rule window changed", 0x42}, Corruption{"seed changed", 0x10}}) {
      BuiltTables broken = built;
      for (TableEntry& entry : broken.image) {
        if (entry.table != corruption.table) continue;
        if (corruption.table == 0x20 && entry.words[0] == 0) continue;
        if ((corruption.table == 0x36 || corruption.table == 0x42) && !(entry.words[0] & 1)) continue;
        if (corruption.table == 0x41 && !(entry.words[0] & 1)) continue;
        if (corruption.table == 0x20) entry.words[0] = 0;
        if (corruption.table == 0x31) entry.words[0] ^= 1;
        if (corruption.table == 0x36) entry.words[1] ^= 0x10;
        if (corruption.table == 0x41) entry.words[0] ^= 1u << 4;
        if (corruption.table == 0x42) entry.words[1] ^= 1;
        if (corruption.table == 0x10) entry.words[0] ^= 1;
        if (corruption.table != 0x31 && corruption.table != 0x10) break;
      }
      int failed_before = failed, passed_before = passed;
      quiet = true;
      verify(build, set, broken, "corrupted");
      quiet = false;
      int caught = failed - failed_before;
      failed = failed_before;
      passed = passed_before;
      check(caught > 0, tag + " " + corruption.name + ": caught by the decoder");
    }

    // Change the list or bounds word of the first signature or short entry that has a list
    struct FieldCorruption {
      const char* name;
      bool in_short;
      int word;
      uint32_t flip;
    };
    for (FieldCorruption corruption : {FieldCorruption{"signature list pointer changed", false, 17, 1},
                                       FieldCorruption{"signature list count changed", false, 17, 1u << 16},
                                       FieldCorruption{"signature LO changed", false, 18, 1},
                                       FieldCorruption{"signature HI changed", false, 18, 1u << 16},
                                       FieldCorruption{"short list pointer changed", true, 2, 1},
                                       FieldCorruption{"short list count changed", true, 2, 1u << 16},
                                       FieldCorruption{"short HI changed", true, 1, 1u << 16}}) {
      BuiltTables broken = built;
      bool changed = false;
      for (TableEntry& entry : broken.image) {
        bool signature = entry.table >= 0x34 && entry.table < 0x37;
        if (changed || !(corruption.in_short ? entry.table == 0x11 : signature)) continue;
        if (!(entry.words[corruption.in_short ? 2 : 17] >> 16)) continue;
        entry.words[corruption.word] ^= corruption.flip;
        changed = true;
      }
      int failed_before = failed, passed_before = passed;
      quiet = true;
      verify(build, set, broken, "corrupted");
      quiet = false;
      int caught = failed - failed_before;
      failed = failed_before;
      passed = passed_before;
      check(changed && caught > 0, tag + " " + corruption.name + ": caught by the decoder");
    }

    // Change a rule-table entry or the entries the builder reports
    struct RuleCorruption {
      const char* name;
      int kind;
    };
    for (RuleCorruption corruption : {RuleCorruption{"rule ID changed", 0}, RuleCorruption{"rule class changed", 1},
                                      RuleCorruption{"rule moved to a free entry", 2},
                                      RuleCorruption{"rule IDs of two entries swapped", 3},
                                      RuleCorruption{"reported entry changed", 4}}) {
      BuiltTables broken = built;
      std::vector<TableEntry*> valid, free;
      for (TableEntry& entry : broken.image)
        if (entry.table == 0x42) (entry.words[0] & 1 ? valid : free).push_back(&entry);
      if (corruption.kind == 0) valid[0]->words[0] ^= 1u << 16;
      if (corruption.kind == 1) valid[0]->words[0] ^= 1u << 8;
      if (corruption.kind == 2) std::swap(valid[0]->words, free[0]->words);
      if (corruption.kind == 3) {
        uint32_t ids = (valid[0]->words[0] ^ valid[1]->words[0]) & 0xffff0000u;
        valid[0]->words[0] ^= ids;
        valid[1]->words[0] ^= ids;
      }
      if (corruption.kind == 4) broken.rule_entries[0] = free[0]->index;
      int failed_before = failed, passed_before = passed;
      quiet = true;
      verify(build, set, broken, "corrupted");
      quiet = false;
      int caught = failed - failed_before;
      failed = failed_before;
      passed = passed_before;
      check(caught > 0, tag + " " + corruption.name + ": caught by the decoder");
    }
  }

  // Prefix groups of 1 to 5, 9 and 32 in each class
  for (int cls = 0; cls < 3; cls++) {
    for (int members : {1, 2, 3, 4, 5, 6, 9, 32, 40}) {
      std::mt19937_64 rng(1000 + 10 * cls + members);
      RuleSet set = prefix_set(rng, random_bytes(rng, 4 << cls), members, cls == 0 ? 7 : cls == 1 ? 15 : 64);
      BuiltTables built = build_tables(build, set, rng);
      std::string name = tag + " class " + std::to_string(cls) + " prefix group of " + std::to_string(members);
      check(built.ok, name + ": builds" + (built.ok ? "" : " (" + built.error + ")"));
      if (built.ok) {
        Report report = verify(build, set, built, name);
        int needed = (members + kBucketEntries - 1) / kBucketEntries;
        check(report.longest_walk == needed, name + ": walk of " + std::to_string(report.longest_walk) +
                                                 " buckets for a group needing " + std::to_string(needed));
      }
    }
  }

  // Five CGI paths in the 8-byte class
  {
    std::mt19937_64 rng(7);
    RuleSet set;
    for (const char* text : {"/cgi-bin/phf", "/cgi-bin/test", "/cgi-bin/count", "/cgi-bin/php", "/cgi-bin/view"})
      set.strings.push_back({text_bytes(text), 0, 16383});
    for (uint32_t i = 0; i < 5; i++) set.rules.push_back({i, 0, {{i, 0, 16383}}});
    set.classes.push_back(ClassSpec());
    BuiltTables built = build_tables(build, set, rng);
    check(built.ok, tag + " CGI group: builds");
    if (built.ok) {
      Report report = verify(build, set, built, tag + " CGI group");
      check(report.longest_walk == 1, tag + " CGI group: five strings walk one bucket");
      bool class_one = true;
      for (uint32_t id : built.string_ids)
        class_one &= id >= (uint32_t)build.class_strings && id < 2u * build.class_strings;
      check(class_one, tag + " CGI group: IDs in the 8-byte class");
    }
  }

  // One content at two offsets
  {
    std::mt19937_64 rng(8);
    RuleSet set;
    std::vector<uint8_t> content = text_bytes("User-Agent: probe");
    set.strings.push_back({content, 0, 40});
    set.strings.push_back({content, 200, 16383});
    set.rules.push_back({5, 0, {{0, 0, 40}}});
    set.rules.push_back({6, 0, {{1, 200, 300}, {1, 400, 16383}}});
    set.classes.push_back(ClassSpec());
    BuiltTables built = build_tables(build, set, rng);
    check(built.ok, tag + " two offsets: builds");
    if (built.ok) {
      verify(build, set, built, tag + " two offsets");
      check(built.string_ids[0] != built.string_ids[1], tag + " two offsets: two string IDs");
    }
  }

  // Refusals
  {
    std::mt19937_64 rng(9);
    RuleSet set = prefix_set(rng, random_bytes(rng, 8), 41, 15);
    BuiltTables built = build_tables(build, set, rng);
    check(!built.ok && !built.error.empty(), tag + " prefix group of 41: refused with a reason");

    RuleSet crowded;
    for (int i = 0; i <= build.class_strings; i++) crowded.strings.push_back({random_bytes(rng, 6), 0, 16383});
    built = build_tables(build, crowded, rng);
    check(!built.ok && !built.error.empty(), tag + " class overflow: refused (" + built.error + ")");

    RuleSet shorts;
    for (int i = 0; i <= build.short_entries; i++) shorts.strings.push_back({random_bytes(rng, 2), 0, 16383});
    built = build_tables(build, shorts, rng);
    check(!built.ok, tag + " short overflow: refused");

    // Each string named only by entries of one residue, so every pair takes a word
    RuleSet skewed;
    for (int i = 0; i < 16; i++) skewed.strings.push_back({random_bytes(rng, 5 + i % 3), 0, 16383});
    skewed.classes.push_back(ClassSpec());
    std::vector<uint32_t> skewed_entries;
    for (int id = 0; id < build.rules; id++) {
      uint32_t group = 4 * (id % 4);
      skewed.rules.push_back(
          {(uint32_t)id, 0, {{group, 0, 16383}, {group + 1, 0, 16383}, {group + 2, 0, 16383}, {group + 3, 0, 16383}}, id});
      skewed_entries.push_back(id);
    }
    int words = list_words(skewed, skewed_entries);
    built = build_tables(build, skewed, rng);
    printf("  %s: four strings per rule, one column per string, %d rule-list words of %d\n", tag.c_str(), words,
           build.rule_list_words);
    check(words > build.rule_list_words && !built.ok, tag + " rule list of " + std::to_string(words) + " words: refused");
  }

  // Worst spread of four-string rules over columns
  {
    int worst = 0;
    for (int seed = 1; seed <= 8; seed++) {
      std::mt19937_64 rng(200 + seed);
      RuleSet set = full_rule_set(build, rng);
      for (RuleSpec& rule : set.rules) {
        std::set<uint32_t> chosen;
        for (const SlotSpec& slot : rule.slots) chosen.insert(slot.string_index);
        while (chosen.size() < 4) chosen.insert(rng() % set.strings.size());
        rule.slots.clear();
        for (uint32_t index : chosen) rule.slots.push_back({index, 0, 16383});
      }
      worst = std::max(worst, list_words(set, greedy_entries(build, set)));
      if (seed == 1) {
        BuiltTables built = build_tables(build, set, rng);
        check(built.ok, tag + " four strings per rule: builds" + (built.ok ? "" : " (" + built.error + ")"));
        if (built.ok) verify(build, set, built, tag + " four strings per rule");
      }
    }
    int pairs = 4 * build.rules;
    printf("  %s: four strings per rule, worst of 8 draws %d rule-list words of %d (%s), %d pairs\n", tag.c_str(),
           worst, build.rule_list_words, worst <= build.rule_list_words ? "fits" : "does not fit", pairs);
    check(worst <= build.rule_list_words, tag + " four strings per rule fit the rule list");
  }

  // Committed case rule sets
  DIR* dir = opendir(cases_dir.c_str());
  check(dir != nullptr, "cases folder " + cases_dir + " readable");
  if (!dir) return;
  std::vector<std::string> files;
  while (dirent* item = readdir(dir)) {
    std::string file = item->d_name;
    if (file.size() > 6 && file.substr(file.size() - 6) == ".rules") files.push_back(file);
  }
  closedir(dir);
  std::sort(files.begin(), files.end());
  check(!files.empty(), "rule files found in " + cases_dir);
  for (const std::string& file : files) {
    RuleSet set;
    std::string error;
    bool loaded = load_rule_set(cases_dir + "/" + file, set, error);
    check(loaded, tag + " " + file + ": loads" + (loaded ? "" : " (" + error + ")"));
    if (!loaded) continue;
    std::mt19937_64 rng(11);
    BuiltTables built = build_tables(build, set, rng);
    check(built.ok, tag + " " + file + ": builds" + (built.ok ? "" : " (" + built.error + ")"));
    if (built.ok) verify(build, set, built, tag + " " + file);
  }
  printf("  %zu rule files done\n", files.size());
}

}  // namespace

int main(int argc, char** argv) {
  std::string build_name = argc > 1 ? argv[1] : "large";
  std::string cases_dir = argc > 2 ? argv[2] : "dv/tests/cases";
  run_build(build_name == "small" ? Build::small_build() : Build::large(), cases_dir);
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
