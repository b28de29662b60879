// Test-table builder

#include "thr_table_builder.h"

#include <arpa/inet.h>

#include <algorithm>
#include <fstream>
#include <map>
#include <set>
#include <sstream>
#include <tuple>

namespace thr {
namespace {

constexpr int kBloomClasses = 3;
constexpr int kHashes = 4;
constexpr int kWindow[kBloomClasses] = {4, 8, 16};
constexpr int kSeedBase[kBloomClasses] = {0, 32, 96};
constexpr int kSeedsPerHash = 224;
constexpr int kBucketEntries = 5;
constexpr int kChainBuckets = 8;
constexpr int kSeedDraws = 64;
constexpr uint32_t kNoLimit = 16383;

// Length class: 0 to 2 Bloom, 3 short, -1 out of range
int length_class(size_t length) {
  if (length >= 1 && length <= 3) return 3;
  if (length >= 4 && length <= 7) return 0;
  if (length >= 8 && length <= 15) return 1;
  if (length >= 16 && length <= 64) return 2;
  return -1;
}

uint32_t bounds_word(uint32_t lo, uint32_t hi) { return (lo & 0x3fff) | (hi & 0x3fff) << 16; }

TableEntry entry(uint8_t table, uint32_t index) {
  TableEntry result{table, index, {}};
  result.words.fill(0);
  return result;
}

uint32_t h3_hash(const std::vector<uint32_t>& seeds, int cls, int hash, const uint8_t* window) {
  uint32_t value = 0;
  for (int bit = 0; bit < 8 * kWindow[cls]; bit++)
    if (window[bit / 8] >> (bit % 8) & 1) value ^= seeds[kSeedsPerHash * hash + kSeedBase[cls] + bit];
  return value;
}

// Strings of one class that share their window
struct PrefixGroup {
  std::vector<uint8_t> window;
  std::vector<uint32_t> members;  // indices into RuleSet::strings
  uint32_t h0 = 0, h1 = 0;
};

struct ClassLayout {
  std::vector<uint32_t> disp;
  std::vector<std::array<int, kBucketEntries>> slots;  // string index or -1
  std::vector<int> link;                              // next bucket or -1
};

// Perfect-hash placement of one class with the current seeds
class Placer {
 public:
  Placer(int buckets, std::mt19937_64& rng) : buckets_(buckets), rng_(rng) {}

  bool place(std::vector<PrefixGroup>& groups, ClassLayout& layout) {
    layout.disp.assign(buckets_, 0);
    layout.slots.assign(buckets_, {-1, -1, -1, -1, -1});
    layout.link.assign(buckets_, -1);
    used_.assign(buckets_, 0);
    exclusive_.assign(buckets_, false);
    eighth_.assign(buckets_, false);

    // Gather groups by H1
    std::map<uint32_t, std::vector<size_t>> by_h1;
    for (size_t g = 0; g < groups.size(); g++) {
      if (groups[g].members.size() > kBucketEntries * kChainBuckets) return false;
      by_h1[groups[g].h1 % buckets_].push_back(g);
    }
    std::vector<std::pair<uint32_t, std::vector<size_t>>> order(by_h1.begin(), by_h1.end());
    for (auto& item : order)
      std::stable_sort(item.second.begin(), item.second.end(), [&](size_t a, size_t b) {
        return groups[a].members.size() > groups[b].members.size();
      });
    auto weight = [&](const std::vector<size_t>& list) {
      size_t total = 0;
      for (size_t g : list) total += groups[g].members.size();
      return total;
    };
    std::stable_sort(order.begin(), order.end(), [&](const auto& a, const auto& b) {
      return weight(a.second) > weight(b.second);
    });

    // Try displacements per H1 group, largest first. Groups go whole into
    // unlinked buckets where any displacement allows it, and are split along
    // a chain only where none does.
    std::vector<uint32_t> trials(buckets_);
    for (auto& [h1, list] : order) {
      for (int d = 0; d < buckets_; d++) trials[d] = d;
      std::shuffle(trials.begin(), trials.end(), rng_);
      bool placed = false;
      for (bool split : {false, true}) {
        for (uint32_t d : trials) {
          if (try_displacement(groups, list, d, split, layout)) {
            layout.disp[h1] = d;
            placed = true;
            break;
          }
        }
        if (placed) break;
      }
      if (!placed) return false;
    }
    return true;
  }

 private:
  struct Undo {
    int bucket;
    int used;
    bool exclusive;
    bool eighth;
    int link;
    std::array<int, kBucketEntries> slots;
  };

  void save(int bucket, const ClassLayout& layout) {
    undo_.push_back({bucket, used_[bucket], exclusive_[bucket], eighth_[bucket], layout.link[bucket],
                     layout.slots[bucket]});
  }

  bool try_displacement(const std::vector<PrefixGroup>& groups, const std::vector<size_t>& list,
                        uint32_t d, bool split, ClassLayout& layout) {
    undo_.clear();
    for (size_t g : list) {
      int first = (groups[g].h0 ^ d) % buckets_;
      if (!put_whole(groups[g], first, layout) && !(split && put_split(groups[g], first, layout))) {
        for (auto it = undo_.rbegin(); it != undo_.rend(); ++it) {
          used_[it->bucket] = it->used;
          exclusive_[it->bucket] = it->exclusive;
          eighth_[it->bucket] = it->eighth;
          layout.link[it->bucket] = it->link;
          layout.slots[it->bucket] = it->slots;
        }
        return false;
      }
    }
    return true;
  }

  int room(int bucket) const { return kBucketEntries - used_[bucket]; }

  void fill(int bucket, const PrefixGroup& group, size_t& next, ClassLayout& layout) {
    save(bucket, layout);
    while (used_[bucket] < kBucketEntries && next < group.members.size())
      layout.slots[bucket][used_[bucket]++] = group.members[next++];
  }

  // Unlinked bucket with the least room that still takes count members
  int tail_bucket(int count, const std::vector<int>& path, const ClassLayout& layout) const {
    int best = -1;
    for (int bucket = 0; bucket < buckets_; bucket++) {
      if (layout.link[bucket] >= 0 || exclusive_[bucket] || room(bucket) < count) continue;
      if (std::find(path.begin(), path.end(), bucket) != path.end()) continue;
      if (best < 0 || room(bucket) < room(best)) best = bucket;
    }
    return best;
  }

  // A short group shares an unlinked bucket. A longer group owns an empty
  // first bucket and empty middle buckets, full and linked, and ends in any
  // unlinked bucket with room for the rest.
  bool put_whole(const PrefixGroup& group, int first, ClassLayout& layout) {
    int size = group.members.size();
    if (size <= kBucketEntries) {
      if (exclusive_[first] || layout.link[first] >= 0 || room(first) < size) return false;
      size_t next = 0;
      fill(first, group, next, layout);
      return true;
    }

    if (used_[first] != 0 || layout.link[first] >= 0) return false;
    int chain = (size + kBucketEntries - 1) / kBucketEntries;
    int rest = size - kBucketEntries * (chain - 1);
    std::vector<int> empty;
    for (int bucket = 0; bucket < buckets_; bucket++)
      if (used_[bucket] == 0 && layout.link[bucket] < 0 && bucket != first) empty.push_back(bucket);
    std::shuffle(empty.begin(), empty.end(), rng_);
    std::vector<int> path{first};
    for (int bucket : empty) {
      if ((int)path.size() == chain - 1) break;
      path.push_back(bucket);
    }
    if ((int)path.size() < chain - 1) return false;
    int tail = tail_bucket(rest, path, layout);
    if (tail < 0) return false;
    path.push_back(tail);

    size_t next = 0;
    for (int step = 0; step < chain; step++) {
      fill(path[step], group, next, layout);
      if (step + 1 < chain) {
        layout.link[path[step]] = path[step + 1];
        exclusive_[path[step]] = true;
      }
    }
    if (chain == kChainBuckets) eighth_[tail] = true;
    return true;
  }

  // Spread a group over the chain from its first bucket, every bucket taking
  // at least one member, and link the chain's end to an unlinked bucket with
  // room where the chain runs out. A bucket that ends a group at the eighth
  // step never gets a link, so no chain error is raised for it.
  bool put_split(const PrefixGroup& group, int first, ClassLayout& layout) {
    std::vector<int> path;
    size_t next = 0;
    int bucket = first;
    for (int step = 0; step < kChainBuckets; step++) {
      if (room(bucket) == 0 || std::find(path.begin(), path.end(), bucket) != path.end()) return false;
      path.push_back(bucket);
      fill(bucket, group, next, layout);
      if (next == group.members.size()) {
        if (step == kChainBuckets - 1) {
          if (layout.link[bucket] >= 0) return false;
          eighth_[bucket] = true;
        }
        return true;
      }
      if (layout.link[bucket] < 0) {
        if (eighth_[bucket]) return false;
        int tail = tail_bucket(std::min<int>(group.members.size() - next, kBucketEntries), path, layout);
        if (tail < 0) tail = tail_bucket(1, path, layout);
        if (tail < 0) return false;
        layout.link[bucket] = tail;
      }
      bucket = layout.link[bucket];
    }
    return false;
  }

  int buckets_;
  std::mt19937_64& rng_;
  std::vector<int> used_;
  std::vector<bool> exclusive_;
  std::vector<bool> eighth_;  // ends a group at its eighth bucket
  std::vector<Undo> undo_;
};

// Place forced rules, then the rest by descending one-byte pairs, all pairs and ascending ID, each at
// the lowest free row of the bank with the fewest one-byte pairs. Ties go to the column (bank mod 4)
// holding the fewest entries already named by the rule's strings, which keeps their lists short,
// then to the fewest pairs in all, then to the lowest bank.
bool place_rules(const Build& build, const RuleSet& set, std::vector<uint32_t>& entries, std::string& error) {
  const int banks = scoreboard_banks(build);
  const int rows = build.rules / banks;
  std::vector<int> one_byte(set.rules.size(), 0);
  for (size_t r = 0; r < set.rules.size(); r++)
    for (const SlotSpec& slot : set.rules[r].slots) one_byte[r] += set.strings[slot.string_index].bytes.size() == 1;

  entries.assign(set.rules.size(), 0);
  std::vector<int> owner(build.rules, -1);
  std::vector<int> bank_one_byte(banks, 0), bank_pairs(banks, 0), bank_used(banks, 0);
  std::vector<std::vector<uint32_t>> named(set.strings.size());
  auto take = [&](size_t r, uint32_t entry) {
    owner[entry] = r;
    entries[r] = entry;
    for (const SlotSpec& slot : set.rules[r].slots) named[slot.string_index].push_back(entry);
    bank_one_byte[entry % banks] += one_byte[r];
    bank_pairs[entry % banks] += set.rules[r].slots.size();
    bank_used[entry % banks]++;
  };

  // Forced entries
  std::vector<size_t> free_rules;
  for (size_t r = 0; r < set.rules.size(); r++) {
    int32_t forced = set.rules[r].entry;
    if (forced == -1) {
      free_rules.push_back(r);
      continue;
    }
    if (forced < 0 || forced >= build.rules) {
      error = "rule " + std::to_string(set.rules[r].rule_id) + " forced to entry " + std::to_string(forced) +
              " outside the rule table";
      return false;
    }
    if (owner[forced] >= 0) {
      error = "rules " + std::to_string(set.rules[owner[forced]].rule_id) + " and " +
              std::to_string(set.rules[r].rule_id) + " forced to entry " + std::to_string(forced);
      return false;
    }
    take(r, forced);
  }

  // Greedy placement of the rest
  std::stable_sort(free_rules.begin(), free_rules.end(), [&](size_t a, size_t b) {
    if (one_byte[a] != one_byte[b]) return one_byte[a] > one_byte[b];
    size_t pairs_a = set.rules[a].slots.size(), pairs_b = set.rules[b].slots.size();
    if (pairs_a != pairs_b) return pairs_a > pairs_b;
    return set.rules[a].rule_id < set.rules[b].rule_id;
  });
  for (size_t r : free_rules) {
    // Count each entry named by the rule's strings once per column
    std::vector<uint32_t> sharing;
    for (const SlotSpec& slot : set.rules[r].slots)
      sharing.insert(sharing.end(), named[slot.string_index].begin(), named[slot.string_index].end());
    std::sort(sharing.begin(), sharing.end());
    sharing.erase(std::unique(sharing.begin(), sharing.end()), sharing.end());
    std::array<int, 4> column_named{};
    for (uint32_t entry : sharing) column_named[entry % 4]++;

    int best = -1;
    auto key = [&](int bank) {
      return std::make_tuple(bank_one_byte[bank], column_named[bank % 4], bank_pairs[bank]);
    };
    for (int bank = 0; bank < banks; bank++) {
      if (bank_used[bank] == rows) continue;
      if (best < 0 || key(bank) < key(best)) best = bank;
    }
    int row = 0;
    while (owner[row * banks + best] >= 0) row++;
    take(r, row * banks + best);
  }
  return true;
}

}  // namespace

BuiltTables build_tables(const Build& build, const RuleSet& set, std::mt19937_64& rng) {
  BuiltTables result;
  const uint32_t hash_mask = (1u << build.bloom_hash_w) - 1;
  const int buckets = build.buckets;

  // Assign string IDs by class
  const uint32_t class_base[4] = {0, (uint32_t)build.class_strings, 2u * build.class_strings,
                                  (uint32_t)build.short_id_base()};
  const uint32_t class_size[4] = {(uint32_t)build.class_strings, (uint32_t)build.class_strings,
                                  (uint32_t)build.class_strings, (uint32_t)build.short_entries};
  uint32_t class_count[4] = {0, 0, 0, 0};
  std::vector<int> string_class(set.strings.size());
  result.string_ids.resize(set.strings.size());
  for (size_t i = 0; i < set.strings.size(); i++) {
    int cls = length_class(set.strings[i].bytes.size());
    if (cls < 0) {
      result.error = "string " + std::to_string(i) + " has length " +
                     std::to_string(set.strings[i].bytes.size());
      return result;
    }
    if (class_count[cls] == class_size[cls]) {
      static const char* names[4] = {"4 to 7", "8 to 15", "16 to 64", "1 to 3"};
      result.error = std::string("more than ") + std::to_string(class_size[cls]) +
                     " strings of " + names[cls] + " bytes";
      return result;
    }
    string_class[i] = cls;
    result.string_ids[i] = class_base[cls] + class_count[cls]++;
  }

  // Check rules before placing anything
  if (set.rules.size() > (size_t)build.rules) {
    result.error = std::to_string(set.rules.size()) + " rules for " + std::to_string(build.rules) + " entries";
    return result;
  }
  for (const RuleSpec& rule : set.rules) {
    if (rule.rule_id >= (uint32_t)build.rules) {
      result.error = "rule ID " + std::to_string(rule.rule_id) + " out of range";
      return result;
    }
    if (rule.slots.empty() || rule.slots.size() > 4 || rule.header_class >= (uint32_t)build.header_classes) {
      result.error = "rule " + std::to_string(rule.rule_id) + " has a bad slot count or class";
      return result;
    }
    for (const SlotSpec& slot : rule.slots) {
      if (slot.string_index >= set.strings.size()) {
        result.error = "rule " + std::to_string(rule.rule_id) + " names a missing string";
        return result;
      }
    }
  }
  if (set.addresses.size() > (size_t)build.addr_entries || set.ranges.size() > (size_t)build.port_ranges ||
      set.classes.size() > (size_t)build.header_classes) {
    result.error = "too many address, port-range or class entries";
    return result;
  }

  // Place rules in entries
  if (!place_rules(build, set, result.rule_entries, result.error)) return result;
  result.id_entries.assign(build.rules, -1);
  for (size_t r = 0; r < set.rules.size(); r++)
    if (result.id_entries[set.rules[r].rule_id] < 0) result.id_entries[set.rules[r].rule_id] = result.rule_entries[r];

  // Gather (entry, slot) pairs of each string
  std::vector<std::vector<std::pair<uint32_t, uint32_t>>> pairs(set.strings.size());
  for (size_t r = 0; r < set.rules.size(); r++)
    for (size_t slot = 0; slot < set.rules[r].slots.size(); slot++)
      pairs[set.rules[r].slots[slot].string_index].push_back({result.rule_entries[r], (uint32_t)slot});

  // Draw seeds and place each Bloom class
  std::vector<uint32_t> seeds(kSeedsPerHash * kHashes);
  for (uint32_t& seed : seeds) seed = rng() & hash_mask;
  ClassLayout layouts[kBloomClasses];
  for (int cls = 0; cls < kBloomClasses; cls++) {
    std::map<std::vector<uint8_t>, size_t> group_of;
    std::vector<PrefixGroup> groups;
    for (size_t i = 0; i < set.strings.size(); i++) {
      if (string_class[i] != cls) continue;
      std::vector<uint8_t> window(set.strings[i].bytes.begin(), set.strings[i].bytes.begin() + kWindow[cls]);
      auto found = group_of.find(window);
      if (found == group_of.end()) {
        found = group_of.emplace(window, groups.size()).first;
        groups.push_back({window, {}, 0, 0});
      }
      groups[found->second].members.push_back(i);
    }
    for (const PrefixGroup& group : groups) {
      if (group.members.size() > kBucketEntries * kChainBuckets) {
        result.error = "a prefix group of class " + std::to_string(cls) + " holds more than " +
                       std::to_string(kBucketEntries * kChainBuckets) + " strings";
        return result;
      }
    }

    bool placed = false;
    for (int draw = 0; draw < kSeedDraws && !placed; draw++) {
      if (draw > 0)
        for (int hash = 0; hash < 2; hash++)
          for (int row = 0; row < 8 * kWindow[cls]; row++)
            seeds[kSeedsPerHash * hash + kSeedBase[cls] + row] = rng() & hash_mask;
      for (PrefixGroup& group : groups) {
        group.h0 = h3_hash(seeds, cls, 0, group.window.data());
        group.h1 = h3_hash(seeds, cls, 1, group.window.data());
      }
      Placer placer(buckets, rng);
      placed = placer.place(groups, layouts[cls]);
    }
    if (!placed) {
      result.error = "no displacement table found for class " + std::to_string(cls) + " after " +
                     std::to_string(kSeedDraws) + " seed draws";
      return result;
    }
  }

  // Check every Bloom-class string sits in exactly one signature entry, because two entries
  // with one string ID leave the rules of the bank unspecified
  std::vector<int> placements(set.strings.size(), 0);
  for (int cls = 0; cls < kBloomClasses; cls++)
    for (const auto& bucket : layouts[cls].slots)
      for (int member : bucket)
        if (member >= 0) placements[member]++;
  for (size_t i = 0; i < set.strings.size(); i++) {
    if (string_class[i] != 3 && placements[i] != 1) {
      result.error = "string " + std::to_string(i) + " placed in " + std::to_string(placements[i]) +
                     " signature entries";
      return result;
    }
  }

  // Rule list, one run of words per string
  std::vector<uint32_t> list_field(set.strings.size(), 0);
  std::vector<TableEntry> list;
  for (size_t i = 0; i < set.strings.size(); i++) {
    std::array<std::vector<std::pair<uint32_t, uint32_t>>, 4> columns;
    for (const auto& pair : pairs[i]) columns[pair.first % 4].push_back(pair);
    size_t count = 0;
    for (const auto& column : columns) count = std::max(count, column.size());
    if (list.size() + count > (size_t)build.rule_list_words) {
      result.error = "rule list overflows " + std::to_string(build.rule_list_words) + " words";
      return result;
    }

    list_field[i] = (count ? (uint32_t)list.size() : 0) | (uint32_t)count << 16;
    for (size_t row = 0; row < count; row++) {
      TableEntry word = entry(kTableRuleList, list.size());
      for (int column = 0; column < 4; column++) {
        if (row >= columns[column].size()) continue;
        auto [rule_entry, slot] = columns[column][row];
        uint32_t field = 1 | slot << 1 | (rule_entry >> 2) << 3;
        word.words[column / 2] |= field << 16 * (column % 2);
      }
      list.push_back(word);
    }
  }
  TableImage& image = result.image;

  // H3 seeds
  for (size_t row = 0; row < seeds.size(); row++) {
    TableEntry seed = entry(kTableH3Seed, row);
    seed.words[0] = seeds[row];
    image.push_back(seed);
  }

  // Bloom tables
  const int bloom_words = build.bloom_words();
  for (int cls = 0; cls < kBloomClasses; cls++) {
    for (int hash = 0; hash < kHashes; hash++) {
      std::vector<uint32_t> bits(bloom_words, 0);
      for (size_t i = 0; i < set.strings.size(); i++) {
        if (string_class[i] != cls) continue;
        uint32_t value = h3_hash(seeds, cls, hash, set.strings[i].bytes.data());
        bits[value / 32] |= 1u << (value % 32);
      }
      for (int word = 0; word < bloom_words; word++) {
        TableEntry bloom = entry(kTableBloomBase + 4 * cls + hash, word);
        bloom.words[0] = bits[word];
        image.push_back(bloom);
      }
    }
  }

  // Displacement, signature store and links
  for (int cls = 0; cls < kBloomClasses; cls++) {
    const ClassLayout& layout = layouts[cls];
    for (int bucket = 0; bucket < buckets; bucket++) {
      TableEntry disp = entry(kTableDispBase + cls, bucket);
      disp.words[0] = layout.disp[bucket];
      image.push_back(disp);
    }
    const int kept = cls == 0 ? 7 : cls == 1 ? 15 : 64;
    for (int bucket = 0; bucket < buckets; bucket++) {
      for (int slot = 0; slot < kBucketEntries; slot++) {
        TableEntry sig = entry(kTableSigBase + cls, bucket * kBucketEntries + slot);
        int member = layout.slots[bucket][slot];
        if (member >= 0) {
          const StringSpec& spec = set.strings[member];
          sig.words[0] = 1 | (uint32_t)spec.bytes.size() << 1 | result.string_ids[member] << 16;
          for (int b = 0; b < (int)spec.bytes.size() && b < kept; b++)
            sig.words[1 + b / 4] |= (uint32_t)spec.bytes[b] << 8 * (b % 4);
          sig.words[kSigListWord] = list_field[member];
          sig.words[kSigBoundsWord] = bounds_word(spec.lo, spec.hi);
        }
        image.push_back(sig);
      }
    }
    for (int bucket = 0; bucket < buckets; bucket++) {
      TableEntry link = entry(kTableLinkBase + cls, bucket);
      if (layout.link[bucket] >= 0) link.words[0] = (uint32_t)layout.link[bucket] | 1u << 31;
      image.push_back(link);
    }
  }

  // Short strings
  std::vector<TableEntry> shorts;
  for (int index = 0; index < build.short_entries; index++) shorts.push_back(entry(kTableShort, index));
  for (size_t i = 0; i < set.strings.size(); i++) {
    if (string_class[i] != 3) continue;
    const StringSpec& spec = set.strings[i];
    TableWords& words = shorts[result.string_ids[i] - build.short_id_base()].words;
    for (size_t b = 0; b < spec.bytes.size(); b++) words[0] |= (uint32_t)spec.bytes[b] << 8 * b;
    words[0] |= (uint32_t)spec.bytes.size() << 24;
    words[kShortBoundsWord] = bounds_word(spec.lo, spec.hi);
    words[kShortListWord] = list_field[i];
  }
  image.insert(image.end(), shorts.begin(), shorts.end());

  // Rule list, the unused words cleared
  image.insert(image.end(), list.begin(), list.end());
  for (int index = list.size(); index < build.rule_list_words; index++)
    image.push_back(entry(kTableRuleList, index));

  // Rule table
  std::vector<TableEntry> rules;
  for (int index = 0; index < build.rules; index++) rules.push_back(entry(kTableRule, index));
  for (size_t r = 0; r < set.rules.size(); r++) {
    const RuleSpec& rule = set.rules[r];
    TableWords& words = rules[result.rule_entries[r]].words;
    words[0] = 1 | ((1u << rule.slots.size()) - 1) << 1 | (rule.header_class & 0xff) << 8 | rule.rule_id << 16;
    for (size_t slot = 0; slot < rule.slots.size(); slot++)
      words[1 + slot] = bounds_word(rule.slots[slot].lo, rule.slots[slot].hi);
  }
  image.insert(image.end(), rules.begin(), rules.end());

  // Address entries
  for (int index = 0; index < build.addr_entries; index++) {
    TableEntry address = entry(kTableAddress, index);
    if (index < (int)set.addresses.size() && set.addresses[index].valid) {
      const AddressSpec& spec = set.addresses[index];
      for (int b = 0; b < 16; b++) address.words[3 - b / 4] |= (uint32_t)spec.value[b] << (24 - 8 * (b % 4));
      address.words[4] = (spec.prefix_len & 0xff) | (spec.ipv6 ? 1u << 8 : 0) | 1u << 31;
    }
    image.push_back(address);
  }

  // Port ranges
  for (int index = 0; index < build.port_ranges; index++) {
    TableEntry range = entry(kTablePortRange, index);
    if (index < (int)set.ranges.size()) range.words[0] = set.ranges[index].low | (uint32_t)set.ranges[index].high << 16;
    image.push_back(range);
  }

  // Header classes
  for (int index = 0; index < build.header_classes; index++) {
    TableEntry cls = entry(kTableClass, index);
    if (index < (int)set.classes.size() && set.classes[index].valid) {
      const ClassSpec& spec = set.classes[index];
      cls.words[0] = 1 | (spec.family & 3) << 1 | (spec.proto_any ? 1u << 3 : 0) | (uint32_t)spec.proto << 8;
      cls.words[1] = (spec.src_addr & 0xff) | spec.src_addr_any << 8 | spec.src_addr_inv << 9 |
                     (spec.dst_addr & 0xff) << 16 | spec.dst_addr_any << 24 | spec.dst_addr_inv << 25;
      cls.words[2] = (spec.src_range & 0xff) | spec.src_range_any << 8 | spec.src_range_inv << 9 |
                     (spec.dst_range & 0xff) << 16 | spec.dst_range_any << 24 | spec.dst_range_inv << 25;
      cls.words[3] = spec.flags_value | (uint32_t)spec.flags_mask << 8;
    }
    image.push_back(cls);
  }

  result.ok = true;
  return result;
}

RuleSet full_rule_set(const Build& build, std::mt19937_64& rng) {
  return random_rule_set(build, {build.class_strings, build.short_entries, 3, build.rules}, rng);
}

std::vector<RuleSpec> random_rules(const Build& build, const RuleSet& set, int count, std::mt19937_64& rng) {
  auto uniform = [&](uint32_t low, uint32_t high) {
    return std::uniform_int_distribution<uint32_t>(low, high)(rng);
  };
  std::vector<RuleSpec> rules;
  for (int id = 0; id < count; id++) {
    RuleSpec rule{(uint32_t)id, uniform(0, build.header_classes - 1), {}};
    uint32_t slots = uniform(1, 4);
    std::set<uint32_t> chosen;
    while (chosen.size() < slots) chosen.insert(uniform(0, set.strings.size() - 1));
    for (uint32_t index : chosen) {
      const StringSpec& spec = set.strings[index];
      rule.slots.push_back({index, spec.lo, spec.hi});
    }
    std::shuffle(rule.slots.begin(), rule.slots.end(), rng);
    rules.push_back(rule);
  }
  return rules;
}

RuleSet random_rule_set(const Build& build, const RuleSetShape& shape, std::mt19937_64& rng) {
  RuleSet set;
  auto uniform = [&](uint32_t low, uint32_t high) {
    return std::uniform_int_distribution<uint32_t>(low, high)(rng);
  };

  // Distinct strings of uniform length in each class
  std::set<std::vector<uint8_t>> seen;
  auto add_strings = [&](int count, uint32_t min_len, uint32_t max_len) {
    for (int n = 0; n < count;) {
      std::vector<uint8_t> bytes(uniform(min_len, max_len));
      for (uint8_t& byte : bytes) byte = uniform(0, 255);
      if (!seen.insert(bytes).second) continue;
      set.strings.push_back({bytes, 0, kNoLimit});
      n++;
    }
  };
  add_strings(shape.bloom_strings, 4, 7);
  add_strings(shape.bloom_strings, 8, 15);
  add_strings(shape.bloom_strings, 16, 64);
  add_strings(shape.short_strings, 1, shape.short_max_length);

  set.rules = random_rules(build, set, shape.rules, rng);

  // Address entries, both families
  for (int index = 0; index < build.addr_entries; index++) {
    AddressSpec address;
    address.ipv6 = index % 2;
    for (uint8_t& byte : address.value) byte = uniform(0, 255);
    if (!address.ipv6) {
      std::fill(address.value.begin(), address.value.begin() + 10, 0);
      address.value[10] = address.value[11] = 0xff;
    }
    address.prefix_len = address.ipv6 ? uniform(0, 128) : uniform(0, 32);
    set.addresses.push_back(address);
  }

  // Port ranges
  for (int index = 0; index < build.port_ranges; index++) {
    uint16_t a = uniform(0, 65535), b = uniform(0, 65535);
    set.ranges.push_back({std::min(a, b), std::max(a, b)});
  }

  // Header classes, each condition used one time in four
  for (int index = 0; index < build.header_classes; index++) {
    ClassSpec cls;
    cls.family = uniform(0, 3);
    cls.proto_any = uniform(0, 3) != 0;
    cls.proto = uniform(0, 1) ? 6 : 17;
    cls.src_addr_any = uniform(0, 3) != 0;
    cls.src_addr_inv = uniform(0, 1);
    cls.src_addr = uniform(0, build.addr_entries - 1);
    cls.dst_addr_any = uniform(0, 3) != 0;
    cls.dst_addr_inv = uniform(0, 1);
    cls.dst_addr = uniform(0, build.addr_entries - 1);
    cls.src_range_any = uniform(0, 3) != 0;
    cls.src_range_inv = uniform(0, 1);
    cls.src_range = uniform(0, build.port_ranges - 1);
    cls.dst_range_any = uniform(0, 3) != 0;
    cls.dst_range_inv = uniform(0, 1);
    cls.dst_range = uniform(0, build.port_ranges - 1);
    if (uniform(0, 3) == 0) {
      cls.flags_mask = uniform(1, 255);
      cls.flags_value = uniform(0, 255) & cls.flags_mask;
    }
    set.classes.push_back(cls);
  }
  return set;
}

namespace {

bool parse_number(const std::string& text, uint32_t& value) {
  try {
    size_t used = 0;
    unsigned long parsed = std::stoul(text, &used, 0);
    if (used != text.size() || parsed > 0xffffffffUL) return false;
    value = parsed;
    return true;
  } catch (...) {
    return false;
  }
}

bool parse_hex(const std::string& text, std::vector<uint8_t>& bytes) {
  if (text.empty() || text.size() % 2) return false;
  bytes.clear();
  for (size_t at = 0; at < text.size(); at += 2) {
    uint32_t value;
    if (!isxdigit(text[at]) || !isxdigit(text[at + 1]) || !parse_number("0x" + text.substr(at, 2), value))
      return false;
    bytes.push_back(value);
  }
  return true;
}

// Index field with an optional leading '!' for inversion
bool parse_reference(const std::string& text, uint32_t& index, bool& inverted) {
  inverted = !text.empty() && text[0] == '!';
  return parse_number(inverted ? text.substr(1) : text, index);
}

template <typename T>
T& slot_at(std::vector<T>& table, uint32_t index, const T& unused) {
  if (table.size() <= index) table.resize(index + 1, unused);
  return table[index];
}

}  // namespace

bool load_rule_set(const std::string& path, RuleSet& set, std::string& error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  set = RuleSet();
  std::vector<int> string_seen;
  std::string line;
  int number = 0;
  auto fail = [&](const std::string& why) {
    error = path + ":" + std::to_string(number) + ": " + why;
    return false;
  };

  while (std::getline(file, line)) {
    number++;
    line = line.substr(0, line.find('#'));
    std::istringstream stream(line);
    std::vector<std::string> fields;
    for (std::string field; stream >> field;) fields.push_back(field);
    if (fields.empty()) continue;
    const std::string& kind = fields[0];
    uint32_t index;
    if (fields.size() < 2 || !parse_number(fields[1], index)) return fail("missing index");

    if (kind == "string") {
      // string INDEX HEX LO HI
      StringSpec spec;
      if (fields.size() != 5 || !parse_hex(fields[2], spec.bytes) || !parse_number(fields[3], spec.lo) ||
          !parse_number(fields[4], spec.hi))
        return fail("expected: string INDEX HEX LO HI");
      slot_at(set.strings, index, StringSpec()) = spec;
      slot_at(string_seen, index, 0) = 1;
    } else if (kind == "rule") {
      // rule ID CLASS STRING[:LO:HI] ...
      RuleSpec rule{index, 0, {}};
      if (fields.size() < 4 || fields.size() > 7 || !parse_number(fields[2], rule.header_class))
        return fail("expected: rule ID CLASS SLOT [SLOT ...]");
      for (size_t at = 3; at < fields.size(); at++) {
        std::vector<std::string> parts;
        std::istringstream slot_stream(fields[at]);
        for (std::string part; std::getline(slot_stream, part, ':');) parts.push_back(part);
        SlotSpec slot{0, 0, kNoLimit};
        if ((parts.size() != 1 && parts.size() != 3) || !parse_number(parts[0], slot.string_index) ||
            (parts.size() == 3 && (!parse_number(parts[1], slot.lo) || !parse_number(parts[2], slot.hi))))
          return fail("bad slot " + fields[at]);
        if (parts.size() == 1) slot.lo = slot.hi = UINT32_MAX;
        rule.slots.push_back(slot);
      }
      set.rules.push_back(rule);
    } else if (kind == "class") {
      // class INDEX [family=any|ipv4|ipv6|ip] [proto=N] [src=[!]N] [dst=[!]N]
      //   [sport=[!]N] [dport=[!]N] [flags=VALUE/MASK] [off]
      ClassSpec cls;
      for (size_t at = 2; at < fields.size(); at++) {
        const std::string& field = fields[at];
        size_t equals = field.find('=');
        std::string key = field.substr(0, equals);
        std::string value = equals == std::string::npos ? "" : field.substr(equals + 1);
        uint32_t number_value;
        bool inverted;
        if (key == "off") {
          cls.valid = false;
        } else if (key == "family") {
          static const std::map<std::string, uint32_t> families = {{"any", 0}, {"ipv4", 1}, {"ipv6", 2}, {"ip", 3}};
          if (!families.count(value)) return fail("bad family " + value);
          cls.family = families.at(value);
        } else if (key == "proto" && parse_number(value, number_value) && number_value < 256) {
          cls.proto_any = false;
          cls.proto = number_value;
        } else if (key == "flags" && value.find('/') != std::string::npos) {
          uint32_t flags, mask;
          if (!parse_number(value.substr(0, value.find('/')), flags) ||
              !parse_number(value.substr(value.find('/') + 1), mask))
            return fail("bad flags " + value);
          cls.flags_value = flags;
          cls.flags_mask = mask;
        } else if (parse_reference(value, number_value, inverted) &&
                   (key == "src" || key == "dst" || key == "sport" || key == "dport")) {
          if (key == "src") cls.src_addr_any = false, cls.src_addr = number_value, cls.src_addr_inv = inverted;
          if (key == "dst") cls.dst_addr_any = false, cls.dst_addr = number_value, cls.dst_addr_inv = inverted;
          if (key == "sport") cls.src_range_any = false, cls.src_range = number_value, cls.src_range_inv = inverted;
          if (key == "dport") cls.dst_range_any = false, cls.dst_range = number_value, cls.dst_range_inv = inverted;
        } else {
          return fail("bad class field " + field);
        }
      }
      ClassSpec unused;
      unused.valid = false;
      slot_at(set.classes, index, unused) = cls;
    } else if (kind == "address") {
      // address INDEX ADDRESS/PREFIX, IPv4 dotted or IPv6 text
      AddressSpec address;
      size_t slash = fields.size() == 3 ? fields[2].find('/') : std::string::npos;
      if (slash == std::string::npos || !parse_number(fields[2].substr(slash + 1), address.prefix_len))
        return fail("expected: address INDEX ADDRESS/PREFIX");
      std::string text = fields[2].substr(0, slash);
      uint8_t raw[16];
      if (inet_pton(AF_INET, text.c_str(), raw) == 1) {
        address.value[10] = address.value[11] = 0xff;
        std::copy(raw, raw + 4, address.value.begin() + 12);
      } else if (inet_pton(AF_INET6, text.c_str(), raw) == 1) {
        address.ipv6 = true;
        std::copy(raw, raw + 16, address.value.begin());
      } else {
        return fail("bad address " + text);
      }
      AddressSpec unused;
      unused.valid = false;
      slot_at(set.addresses, index, unused) = address;
    } else if (kind == "range") {
      // range INDEX LOW HIGH
      uint32_t low, high;
      if (fields.size() != 4 || !parse_number(fields[2], low) || !parse_number(fields[3], high) ||
          low > 65535 || high > 65535)
        return fail("expected: range INDEX LOW HIGH");
      slot_at(set.ranges, index, PortRangeSpec{0, 0}) = PortRangeSpec{(uint16_t)low, (uint16_t)high};
    } else {
      return fail("unknown line kind " + kind);
    }
  }

  // Check strings are dense, then default slot windows to the string bounds
  for (size_t index = 0; index < set.strings.size(); index++)
    if (!string_seen[index]) return fail("string " + std::to_string(index) + " is missing");
  for (RuleSpec& rule : set.rules) {
    for (SlotSpec& slot : rule.slots) {
      if (slot.string_index >= set.strings.size())
        return fail("rule " + std::to_string(rule.rule_id) + " names a missing string");
      if (slot.lo == UINT32_MAX) {
        slot.lo = set.strings[slot.string_index].lo;
        slot.hi = set.strings[slot.string_index].hi;
      }
    }
  }
  return true;
}

}  // namespace thr
