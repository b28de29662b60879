// Top-level traffic helpers
#pragma once

#include <algorithm>
#include <array>
#include <chrono>
#include <cstdio>
#include <ctime>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "thr_tb.h"

namespace thr_tb {

constexpr int kHeaderBytes = 54;
constexpr int kWindow[3] = {4, 8, 16};
constexpr int kMaxLength[3] = {7, 15, 64};
constexpr size_t kBucketEntries = 5;
constexpr uint32_t kNoLimit = 16383;
constexpr double kClockGhz = 0.425;
constexpr uint64_t kWarmupCycles = 100;

// Figures go on lines that start with the build and test, as the run script echoes them
inline void figure(Bench& bench, const std::string& text) {
  std::printf("%s %s: %s\n", bench.build().small ? "small" : "large", bench.test().c_str(), text.c_str());
  std::fflush(stdout);
}

inline std::string fixed(double value, int digits) {
  char text[40];
  std::snprintf(text, sizeof text, "%.*f", digits, value);
  return text;
}

// Line rate of the port each build serves
inline double line_rate_gbps(const Bench& bench) { return bench.build().small ? 50.0 : 100.0; }

// Wall and processor time of a test, since a loaded machine stretches the wall time
class TestClock {
 public:
  TestClock() : start_(std::chrono::steady_clock::now()), cpu_start_(std::clock()) {}
  std::string text() const {
    double wall = std::chrono::duration<double>(std::chrono::steady_clock::now() - start_).count();
    double cpu = static_cast<double>(std::clock() - cpu_start_) / CLOCKS_PER_SEC;
    char buffer[80];
    std::snprintf(buffer, sizeof buffer, "%.0f s wall, %.0f s processor", wall, cpu);
    return buffer;
  }

 private:
  std::chrono::steady_clock::time_point start_;
  std::clock_t cpu_start_;
};

inline std::vector<uint8_t> random_bytes(std::mt19937_64& rng, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (auto& byte : bytes) byte = static_cast<uint8_t>(rng());
  return bytes;
}

inline std::vector<uint8_t> random_bytes(Bench& bench, size_t count) { return random_bytes(bench.rng(), count); }

// Reset, context region, tables, swap and control
inline void bring_up(Bench& bench, const thr::TableImage& image, uint64_t context_base, bool inspect, bool flow) {
  bench.reset();
  bench.reg_write(THR_REG_CTX_BASE_LO, static_cast<uint32_t>(context_base));
  bench.reg_write(THR_REG_CTX_BASE_HI, static_cast<uint32_t>(context_base >> 32));
  bench.memory().set_region(context_base);
  bench.load_tables(image);
  bench.swap();
  bench.set_ctrl(inspect, flow);
  bench.note("tables loaded, generation " + std::to_string(bench.model().gen_number()));
}

// Inspecting bring-up with every sink ready and no ingress gaps
inline void full_rate_bring_up(Bench& bench, const thr::TableImage& image, uint64_t context_base, bool flow) {
  bring_up(bench, image, context_base, true, flow);
  bench.egress_ready = Readiness{};
  bench.match_ready = Readiness{};
  bench.ingress_gap_percent = 0;
}

inline thr::BuiltTables build_with_seed(Bench& bench, const thr::RuleSet& set, uint64_t seed) {
  std::mt19937_64 rng(seed);
  thr::BuiltTables built = thr::build_tables(bench.build(), set, rng);
  if (!built.ok) throw TestFailure("table builder refused the rule set: " + built.error);
  return built;
}

// Every image of a run draws the same seeds, so that reloads rewrite only what differs
inline thr::TableImage build_image(Bench& bench, const thr::RuleSet& set) {
  return build_with_seed(bench, set, bench.table_seed).image;
}

// Rule set of one rule per string, with rule IDs from first_rule
inline thr::RuleSet string_rule_set(const std::vector<std::vector<uint8_t>>& strings, uint32_t first_rule) {
  thr::RuleSet set;
  for (size_t i = 0; i < strings.size(); ++i) {
    thr::StringSpec string;
    string.bytes = strings[i];
    set.strings.push_back(string);
    set.rules.push_back(thr::RuleSpec{first_rule + static_cast<uint32_t>(i), 0, {{static_cast<uint32_t>(i)}}});
  }
  set.classes.push_back(thr::ClassSpec{});
  return set;
}

// Full tables drawn from a fixed seed, so that every test of a run loads nearly the same image,
// optionally with a short table of distinct one-byte strings
thr::RuleSet full_set(Bench& bench, bool one_byte_short);

inline void drain_reporting(Bench& bench) {
  uint64_t next_report = bench.cycle() + 200000;
  while (bench.outstanding()) {
    bench.tick();
    if (bench.cycle() >= next_report) {
      bench.note(std::to_string(bench.egress_packets) + " of " + std::to_string(bench.ingress_packets()) +
                 " packets out");
      next_report += 200000;
    }
  }
  bench.drain();
}

inline std::array<uint64_t, 3> candidate_counts(Bench& bench) {
  std::array<uint64_t, 3> counts{};
  for (uint32_t cls = 0; cls < 3; ++cls) counts[cls] = bench.read_counter(THR_CNT_CANDIDATES(cls));
  return counts;
}

inline uint64_t candidate_total(Bench& bench) {
  std::array<uint64_t, 3> counts = candidate_counts(bench);
  return counts[0] + counts[1] + counts[2];
}

inline std::string counts_text(const std::array<uint64_t, 3>& counts) {
  return std::to_string(counts[0]) + ", " + std::to_string(counts[1]) + ", " + std::to_string(counts[2]);
}

inline uint32_t context_index(const Bench& bench, const Frame& frame) {
  thr::HeaderFields header = thr::parse_frame(frame.bytes, false, true).header;
  return thr::flow_crc32(header) & ((1u << bench.build().flow_index_w) - 1);
}

// One TCP flow and its next sequence number
struct Flow {
  std::array<uint8_t, 4> src{};
  std::array<uint8_t, 4> dst{};
  uint16_t src_port = 0;
  uint16_t dst_port = 0;
  uint32_t seq = 0;
  uint32_t index = 0;
  size_t phase = 0;  // position in a repeated payload block
  HeaderShape shape;

  int header_bytes() const { return shape.bytes(); }

  Frame segment(const std::vector<uint8_t>& payload, uint8_t flags = 0x18, int pad_to = 0) {
    Frame frame = tcp_frame(src, dst, src_port, dst_port, seq, flags, payload, pad_to, shape);
    seq += static_cast<uint32_t>(payload.size());
    frame.summary = "context " + std::to_string(index) + " " + frame.summary;
    return frame;
  }

  Frame pure_ack() { return segment({}, 0x10, 64); }
};

// Flows of distinct context indexes, from 10.x.x.x to 172.net.x.x
inline std::vector<Flow> make_flows(Bench& bench, size_t count, uint8_t net) {
  std::set<uint32_t> indexes;
  std::vector<Flow> flows;
  while (flows.size() < count) {
    Flow flow;
    uint64_t draw = bench.draw();
    flow.src = {10, static_cast<uint8_t>(draw), static_cast<uint8_t>(draw >> 8), static_cast<uint8_t>(draw >> 16)};
    flow.dst = {172, net, static_cast<uint8_t>(draw >> 24), static_cast<uint8_t>(draw >> 32)};
    flow.src_port = static_cast<uint16_t>(1024 + (draw >> 40) % 60000);
    flow.dst_port = (draw >> 60) & 1 ? 443 : 80;
    flow.seq = static_cast<uint32_t>(bench.draw());
    flow.index = context_index(bench, flow.segment({}));
    if (!indexes.insert(flow.index).second) continue;
    flows.push_back(flow);
  }
  return flows;
}

// Ingress figures of one run sent back to back
struct RunFigures {
  uint64_t beats = 0;   // after warm-up
  uint64_t cycles = 0;  // after warm-up
  uint64_t stalls = 0;  // after warm-up
  uint64_t warmup_stalls = 0;
  uint64_t first_stall = 0;  // cycle of the first stall after warm-up

  double rate() const { return cycles ? static_cast<double>(beats) / static_cast<double>(cycles) : 0.0; }
};

// Run until every queued frame has entered, counting stalls once warm-up is over
inline RunFigures run_ingress(Bench& bench, uint64_t warmup) {
  RunFigures figures;
  bool started = false;
  uint64_t start = 0;
  uint64_t beats_at_warmup = 0;
  while (!bench.ingress_idle()) {
    uint64_t stalls = bench.ingress_stalls;
    uint64_t beats = bench.ingress_beats;
    bench.tick();
    if (!started && bench.ingress_beats > beats) {
      started = true;
      start = bench.cycle();
      beats_at_warmup = beats;
    }
    if (!started) continue;
    uint64_t since = bench.cycle() - start;
    if (since == warmup) beats_at_warmup = bench.ingress_beats;
    if (bench.ingress_stalls > stalls) {
      if (since <= warmup) {
        ++figures.warmup_stalls;
      } else {
        if (figures.stalls == 0) figures.first_stall = bench.cycle();
        ++figures.stalls;
      }
    }
  }
  uint64_t total = started ? bench.cycle() - start : 0;
  figures.cycles = total > warmup ? total - warmup : 0;
  figures.beats = bench.ingress_beats - beats_at_warmup;
  return figures;
}

// Run until everything queued has left, and give the cycles from the first ingress beat to the last egress beat
inline uint64_t run_to_egress(Bench& bench) {
  uint64_t beats = bench.ingress_beats;
  uint64_t first = 0;
  while (bench.outstanding()) {
    bench.tick();
    if (!first && bench.ingress_beats > beats) first = bench.cycle();
  }
  bench.drain();
  return first ? bench.last_egress_cycle - first + 1 : 0;
}

// Where the signature entries of one class sit in a built image
struct BucketMap {
  std::map<uint32_t, uint32_t> bucket_of;  // string ID to bucket
  std::map<uint32_t, size_t> held;         // valid entries per bucket
  std::map<uint32_t, bool> linked;         // valid link per bucket
};

inline BucketMap bucket_map(const thr::BuiltTables& built, int cls) {
  const uint32_t id_mask = 0xFFF;
  BucketMap map;
  for (const thr::TableEntry& entry : built.image) {
    if (entry.table == thr::kTableSigBase + cls && (entry.words[0] & 1)) {
      uint32_t bucket = entry.index / kBucketEntries;
      map.bucket_of[(entry.words[0] >> 16) & id_mask] = bucket;
      ++map.held[bucket];
    }
    if (entry.table == thr::kTableLinkBase + cls) map.linked[entry.index] = entry.words[0] >> 31;
  }
  return map;
}

// Entries of an image by table and index
class ImageIndex {
 public:
  explicit ImageIndex(const thr::TableImage& image) {
    for (const thr::TableEntry& entry : image) entries_[key(entry.table, entry.index)] = &entry.words;
  }

  // Entry words, zero when the image does not hold the entry
  thr::TableWords at(uint32_t table, uint32_t index) const {
    auto found = entries_.find(key(table, index));
    return found == entries_.end() ? thr::TableWords{} : *found->second;
  }

  // Valid signature entry that holds a string ID, as table and index
  bool signature_of(uint32_t string_id, uint8_t& table, uint32_t& index) const {
    table = static_cast<uint8_t>(THR_TABLE_SIG(string_id / THR_CLASS_STRINGS));
    for (uint32_t entry = 0; entry < THR_SIG_ENTRIES; ++entry) {
      thr::TableWords words = at(table, entry);
      if (THR_GET(words[0], THR_SIG_W0_VALID) && THR_GET(words[0], THR_SIG_W0_STRING_ID) == string_id) {
        index = entry;
        return true;
      }
    }
    return false;
  }

 private:
  static uint32_t key(uint32_t table, uint32_t index) { return table << 16 | index; }
  std::map<uint32_t, const thr::TableWords*> entries_;
};

// Bounds and rule list of one string, from its signature or short entry
struct StringFields {
  bool found = false;
  uint8_t table = 0;
  uint32_t index = 0;
  uint32_t lo = 0;
  uint32_t hi = 0;
  uint32_t pointer = 0;
  uint32_t count = 0;
};

inline StringFields string_fields(const ImageIndex& image, uint32_t string_id) {
  StringFields fields;
  if (string_id >= THR_STRING_ID_SHORT) {
    fields.found = string_id < THR_STRINGS;
    fields.table = THR_TABLE_SHORT;
    fields.index = string_id - THR_STRING_ID_SHORT;
    thr::TableWords words = image.at(fields.table, fields.index);
    fields.lo = THR_GET(words[1], THR_SHORT_W1_LO);
    fields.hi = THR_GET(words[1], THR_SHORT_W1_HI);
    fields.pointer = THR_GET(words[2], THR_SHORT_W2_LIST_PTR);
    fields.count = THR_GET(words[2], THR_SHORT_W2_LIST_COUNT);
    return fields;
  }
  fields.found = image.signature_of(string_id, fields.table, fields.index);
  if (!fields.found) return fields;
  thr::TableWords words = image.at(fields.table, fields.index);
  fields.lo = THR_GET(words[18], THR_SIG_W18_LO);
  fields.hi = THR_GET(words[18], THR_SIG_W18_HI);
  fields.pointer = THR_GET(words[17], THR_SIG_W17_LIST_PTR);
  fields.count = THR_GET(words[17], THR_SIG_W17_LIST_COUNT);
  return fields;
}

// (entry, slot) pairs that a run of rule-list words names
inline std::set<std::pair<uint32_t, uint32_t>> list_entries(const ImageIndex& image, uint32_t pointer, uint32_t count) {
  std::set<std::pair<uint32_t, uint32_t>> pairs;
  for (uint32_t word = 0; word < count; ++word) {
    thr::TableWords words = image.at(THR_TABLE_RULE_LIST, (pointer + word) % THR_RULE_LIST_ENTRIES);
    for (uint32_t position = 0; position < 4; ++position) {
      uint32_t column = (words[THR_RULE_LIST_COLUMN_WORD(position)] >> THR_RULE_LIST_COLUMN_SHIFT(position)) &
                        THR_RULE_LIST_COLUMN_MASK;
      if (THR_GET(column, THR_COLUMN_VALID)) {
        pairs.insert({thr_column_entry(column, position), THR_GET(column, THR_COLUMN_SLOT)});
      }
    }
  }
  return pairs;
}

// Rule ID that a rule-table entry reports
inline uint32_t entry_rule_id(const ImageIndex& image, uint32_t entry) {
  return THR_GET(image.at(THR_TABLE_RULE, entry)[0], THR_RULE_W0_RULE_ID);
}

// (rule ID, slot) pairs that a run of rule-list words names, through the entries' stored IDs
inline std::set<std::pair<uint32_t, uint32_t>> list_pairs(const ImageIndex& image, uint32_t pointer, uint32_t count) {
  std::set<std::pair<uint32_t, uint32_t>> pairs;
  for (const auto& [entry, slot] : list_entries(image, pointer, count)) pairs.insert({entry_rule_id(image, entry), slot});
  return pairs;
}

// (rule, slot) pairs that name each string of a rule set
inline std::vector<std::set<std::pair<uint32_t, uint32_t>>> set_pairs(const thr::RuleSet& set) {
  std::vector<std::set<std::pair<uint32_t, uint32_t>>> pairs(set.strings.size());
  for (const thr::RuleSpec& rule : set.rules) {
    for (uint32_t slot = 0; slot < rule.slots.size(); ++slot) pairs[rule.slots[slot].string_index].insert({rule.rule_id, slot});
  }
  return pairs;
}

// Fields of every string of a set under one image
inline std::vector<StringFields> set_fields(const ImageIndex& image, const std::vector<uint32_t>& string_ids) {
  std::vector<StringFields> fields;
  for (uint32_t id : string_ids) fields.push_back(string_fields(image, id));
  return fields;
}

// Rule IDs that an image reports for a packet of header class 0, with the bounds and rule lists
// given per string, following the Search and Rules sections. Lists name entries, and each fired
// entry reports the ID it stores, so an ID held by two fired entries is counted twice. The tail
// bytes stand in front of the payload at negative positions.
inline std::multiset<uint32_t> rules_from_fields(const ImageIndex& image, const std::vector<StringFields>& fields,
                                                 const std::vector<std::vector<uint8_t>>& strings,
                                                 const std::vector<uint8_t>& tail, const std::vector<uint8_t>& payload) {
  std::vector<uint8_t> buffer = tail;
  buffer.insert(buffer.end(), payload.begin(), payload.end());
  const long tail_length = static_cast<long>(tail.size());
  const long payload_length = static_cast<long>(payload.size());

  // Event of each string, its first occurrence ending at or after LO, kept when at or below HI
  std::map<std::pair<uint32_t, uint32_t>, std::vector<long>> slot_events;
  for (size_t i = 0; i < strings.size(); ++i) {
    if (!fields[i].found) continue;
    const std::vector<uint8_t>& bytes = strings[i];
    const long length = static_cast<long>(bytes.size());
    for (long start = 0; start + length <= static_cast<long>(buffer.size()); ++start) {
      long end = start - tail_length + length - 1;
      if (end < 0 || end < static_cast<long>(fields[i].lo) || end >= payload_length) continue;
      if (!std::equal(bytes.begin(), bytes.end(), buffer.begin() + start)) continue;
      if (end <= static_cast<long>(fields[i].hi)) {
        for (const auto& pair : list_entries(image, fields[i].pointer, fields[i].count)) slot_events[pair].push_back(end);
      }
      break;
    }
  }

  // Entries of class 0 whose every slot of the mask holds an event inside its window
  std::multiset<uint32_t> fired;
  std::set<uint32_t> named;
  for (const auto& item : slot_events) named.insert(item.first.first);
  for (uint32_t entry : named) {
    thr::TableWords words = image.at(THR_TABLE_RULE, entry);
    uint32_t mask = THR_GET(words[0], THR_RULE_W0_SLOT_MASK);
    if (!THR_GET(words[0], THR_RULE_W0_VALID) || mask == 0 || THR_GET(words[0], THR_RULE_W0_CLASS) != 0) continue;
    bool satisfied = true;
    for (uint32_t slot = 0; slot < 4 && satisfied; ++slot) {
      if (!((mask >> slot) & 1)) continue;
      uint32_t window = words[THR_RULE_WINDOW_WORD(slot)];
      long lo = THR_GET(window, THR_RULE_WINDOW_LO);
      long hi = THR_GET(window, THR_RULE_WINDOW_HI);
      auto found = slot_events.find({entry, slot});
      satisfied = found != slot_events.end() &&
                  std::any_of(found->second.begin(), found->second.end(), [&](long end) { return end >= lo && end <= hi; });
    }
    if (satisfied) fired.insert(THR_GET(words[0], THR_RULE_W0_RULE_ID));
  }
  return fired;
}

// The same rules with the bounds of every string taken from other fields, as a design that mixed
// up the banks would fire them
inline std::multiset<uint32_t> rules_with_bounds(const ImageIndex& image, std::vector<StringFields> fields,
                                                 const std::vector<StringFields>& bounds,
                                                 const std::vector<std::vector<uint8_t>>& strings,
                                                 const std::vector<uint8_t>& tail, const std::vector<uint8_t>& payload) {
  for (size_t i = 0; i < fields.size(); ++i) {
    fields[i].lo = bounds[i].lo;
    fields[i].hi = bounds[i].hi;
  }
  return rules_from_fields(image, fields, strings, tail, payload);
}

template <typename Rules>
std::string rules_text(const Rules& rules) {
  std::string text;
  for (uint32_t rule : rules) text += (text.empty() ? "" : " ") + std::to_string(rule);
  return text.empty() ? "none" : text;
}

// Bloom class of a built string, or -1 for a short one
inline int string_class(const Bench& bench, const thr::BuiltTables& built, size_t index) {
  uint32_t cls = built.string_ids[index] / static_cast<uint32_t>(bench.build().class_strings);
  return cls < 3 ? static_cast<int>(cls) : -1;
}

}  // namespace thr_tb
