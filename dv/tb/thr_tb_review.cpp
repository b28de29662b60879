// Top-level review tests

#include <algorithm>
#include <cstdio>
#include <map>
#include <numeric>

#include "Vthr_top.h"
#include "thr_tb.h"

namespace thr_tb {

namespace {

constexpr uint64_t kContextBase = 0x0000007200000000ull;
constexpr int kHeaderBytes = 54;
constexpr int kTailBytes = 63;
constexpr int kWindow[3] = {4, 8, 16};
constexpr int kMinLength[3] = {4, 8, 16};
constexpr int kMaxLength[3] = {7, 15, 64};
constexpr uint32_t kNoLimit = 16383;
constexpr size_t kBucketEntries = 5;
constexpr double kClockGhz = 0.425;
constexpr uint64_t kWarmupCycles = 100;

// Context layout
constexpr int kTailLengthByte = 56;

// Figures go on lines that start with the build and test, as the run script echoes them
void figure(Bench& bench, const std::string& text) {
  std::printf("%s %s: %s\n", bench.build().small ? "small" : "large", bench.test().c_str(), text.c_str());
  std::fflush(stdout);
}

std::string fixed(double value, int digits) {
  char text[40];
  std::snprintf(text, sizeof text, "%.*f", digits, value);
  return text;
}

uint32_t uniform(Bench& bench, uint32_t low, uint32_t high) {
  return low + static_cast<uint32_t>(bench.draw() % (high - low + 1));
}

std::vector<uint8_t> random_bytes(Bench& bench, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (auto& byte : bytes) byte = static_cast<uint8_t>(bench.draw());
  return bytes;
}

// Bytes of an endless repetition of unit, from phase on
std::vector<uint8_t> cyclic(const std::vector<uint8_t>& unit, size_t phase, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (size_t i = 0; i < count; ++i) bytes[i] = unit[(phase + i) % unit.size()];
  return bytes;
}

// Reset, context region, tables, swap and control
void review_bring_up(Bench& bench, const thr::TableImage& image) {
  bench.reset();
  bench.reg_write(THR_REG_CTX_BASE_LO, static_cast<uint32_t>(kContextBase));
  bench.reg_write(THR_REG_CTX_BASE_HI, static_cast<uint32_t>(kContextBase >> 32));
  bench.memory().set_region(kContextBase);
  bench.load_tables(image);
  bench.swap();
  bench.set_ctrl(true, true);
  bench.egress_ready = Readiness{};
  bench.match_ready = Readiness{};
  bench.ingress_gap_percent = 0;
  bench.note("tables loaded, generation " + std::to_string(bench.model().gen_number()));
}

thr::BuiltTables build_with_seed(Bench& bench, const thr::RuleSet& set, uint64_t seed) {
  std::mt19937_64 rng(seed);
  thr::BuiltTables built = thr::build_tables(bench.build(), set, rng);
  if (!built.ok) throw TestFailure("table builder refused the rule set: " + built.error);
  return built;
}

void drain_reporting(Bench& bench) {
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

uint64_t candidate_total(Bench& bench) {
  uint64_t total = 0;
  for (uint32_t cls = 0; cls < THR_BLOOM_CLASSES; ++cls) total += bench.read_counter(THR_CNT_CANDIDATES(cls));
  return total;
}

// TCP flows

struct Flow {
  std::array<uint8_t, 4> src{};
  std::array<uint8_t, 4> dst{};
  uint16_t src_port = 0;
  uint16_t dst_port = 0;
  uint32_t seq = 0;
  uint32_t index = 0;
  size_t phase = 0;  // position in a repeated payload block

  Frame segment(const std::vector<uint8_t>& payload, uint8_t flags = 0x18, int pad_to = 0) {
    Frame frame = tcp_frame(src, dst, src_port, dst_port, seq, flags, payload, pad_to);
    seq += static_cast<uint32_t>(payload.size());
    frame.summary = "context " + std::to_string(index) + " " + frame.summary;
    return frame;
  }

  Frame pure_ack() { return segment({}, 0x10, 64); }
};

uint32_t context_index(const Bench& bench, const Frame& frame) {
  thr::HeaderFields header = thr::parse_frame(frame.bytes, false, true).header;
  return thr::flow_crc32(header) & ((1u << bench.build().flow_index_w) - 1);
}

// Flows of distinct context indexes
std::vector<Flow> make_flows(Bench& bench, size_t count) {
  std::set<uint32_t> indexes;
  std::vector<Flow> flows;
  while (flows.size() < count) {
    Flow flow;
    uint64_t draw = bench.draw();
    flow.src = {10, static_cast<uint8_t>(draw), static_cast<uint8_t>(draw >> 8), static_cast<uint8_t>(draw >> 16)};
    flow.dst = {172, 20, static_cast<uint8_t>(draw >> 24), static_cast<uint8_t>(draw >> 32)};
    flow.src_port = static_cast<uint16_t>(1024 + (draw >> 40) % 60000);
    flow.dst_port = (draw >> 60) & 1 ? 443 : 80;
    flow.seq = static_cast<uint32_t>(bench.draw());
    flow.index = context_index(bench, flow.segment({}));
    if (!indexes.insert(flow.index).second) continue;
    flows.push_back(flow);
  }
  return flows;
}

// Same-cycle duplicates

struct RepeatedString {
  std::vector<uint8_t> unit;  // the string is this unit repeated from its first byte
  thr::StringSpec spec;
};

struct SlotWindow {
  size_t string;
  uint32_t lo;
  uint32_t hi;
};

// End positions of every occurrence that lies wholly in the payload
std::vector<uint32_t> occurrence_ends(const std::vector<uint8_t>& payload, const std::vector<uint8_t>& bytes) {
  std::vector<uint32_t> ends;
  if (payload.size() < bytes.size()) return ends;
  for (size_t start = 0; start + bytes.size() <= payload.size(); ++start) {
    if (std::equal(bytes.begin(), bytes.end(), payload.begin() + start)) {
      ends.push_back(static_cast<uint32_t>(start + bytes.size() - 1));
    }
  }
  return ends;
}

// Count slots whose window misses the first occurrence at or above the string's LO but holds a
// later one, which only a duplicate let through could satisfy
int masked_duplicates(const std::vector<uint8_t>& payload, const std::vector<RepeatedString>& strings,
                      const std::vector<SlotWindow>& windows) {
  int cases = 0;
  for (const SlotWindow& window : windows) {
    const thr::StringSpec& spec = strings[window.string].spec;
    std::vector<uint32_t> ends = occurrence_ends(payload, spec.bytes);
    auto first = std::find_if(ends.begin(), ends.end(), [&](uint32_t end) { return end >= spec.lo; });
    if (first == ends.end() || *first >= window.lo) continue;
    if (std::any_of(first + 1, ends.end(), [&](uint32_t end) { return end >= window.lo && end <= window.hi; })) {
      ++cases;
    }
  }
  return cases;
}

// Strings of one batch, each a short unit repeated, two of every Bloom class
std::vector<RepeatedString> repeated_strings(Bench& bench) {
  std::vector<RepeatedString> strings;
  std::set<std::vector<uint8_t>> seen;
  for (int cls = 0; cls < 3; ++cls) {
    for (int count = 0; count < 2;) {
      uint32_t length = uniform(bench, kMinLength[cls], kMaxLength[cls]);
      uint32_t choice = uniform(bench, 0, 3);
      uint32_t period = choice < 2 ? uniform(bench, 1, 4) : choice == 2 ? uniform(bench, 1, length) : length;
      RepeatedString string;
      string.unit = random_bytes(bench, period);
      string.spec.bytes = cyclic(string.unit, 0, length);
      string.spec.lo = uniform(bench, 0, 60);
      string.spec.hi = uniform(bench, 0, 9) < 7 ? kNoLimit : string.spec.lo + uniform(bench, 8, 150);
      if (!seen.insert(string.spec.bytes).second) continue;
      strings.push_back(string);
      ++count;
    }
  }
  return strings;
}

// Window of a slot naming string, starting above the string's LO
SlotWindow window_above(Bench& bench, const std::vector<RepeatedString>& strings, size_t string) {
  uint32_t period = static_cast<uint32_t>(strings[string].unit.size());
  SlotWindow window{string, 0, kNoLimit};
  window.lo = strings[string].spec.lo + uniform(bench, 1, 2 * period + 8);
  if (uniform(bench, 0, 9) < 7) window.hi = window.lo + uniform(bench, 0, 2 * period + 4);
  return window;
}

// Rules of one batch: two single-slot rules per string and four of two slots
thr::RuleSet duplicates_rule_set(Bench& bench, const std::vector<RepeatedString>& strings,
                                 std::vector<SlotWindow>& windows) {
  thr::RuleSet set;
  for (const RepeatedString& string : strings) set.strings.push_back(string.spec);
  std::set<uint32_t> ids;
  auto rule_id = [&]() {
    uint32_t id;
    do {
      id = uniform(bench, 0, bench.build().rules - 1);
    } while (!ids.insert(id).second);
    return id;
  };
  for (size_t string = 0; string < strings.size(); ++string) {
    for (int copy = 0; copy < 2; ++copy) {
      SlotWindow window = window_above(bench, strings, string);
      windows.push_back(window);
      set.rules.push_back(thr::RuleSpec{rule_id(), 0, {{static_cast<uint32_t>(string), window.lo, window.hi}}});
    }
  }
  for (int pair = 0; pair < 4; ++pair) {
    size_t first = bench.draw() % strings.size();
    size_t second = (first + 1 + bench.draw() % (strings.size() - 1)) % strings.size();
    SlotWindow one = window_above(bench, strings, first);
    SlotWindow two = window_above(bench, strings, second);
    windows.push_back(one);
    windows.push_back(two);
    set.rules.push_back(thr::RuleSpec{rule_id(),
                                      0,
                                      {{static_cast<uint32_t>(first), one.lo, one.hi},
                                       {static_cast<uint32_t>(second), two.lo, two.hi}}});
  }
  set.classes.push_back(thr::ClassSpec{});
  return set;
}

// Payload of one to three runs of the batch's units, each from a random phase
std::vector<uint8_t> repeated_payload(Bench& bench, const std::vector<RepeatedString>& strings) {
  std::vector<uint8_t> payload = random_bytes(bench, uniform(bench, 0, 3) == 0 ? uniform(bench, 1, 10) : 0);
  uint32_t runs = uniform(bench, 1, 3);
  for (uint32_t run = 0; run < runs; ++run) {
    const std::vector<uint8_t>& unit = strings[bench.draw() % strings.size()].unit;
    std::vector<uint8_t> bytes = cyclic(unit, bench.draw() % unit.size(), uniform(bench, 16, 260));
    payload.insert(payload.end(), bytes.begin(), bytes.end());
  }
  return payload;
}

std::string bytes_text(const std::vector<uint8_t>& bytes) {
  std::string text;
  char part[4];
  for (uint8_t byte : bytes) {
    std::snprintf(part, sizeof part, "%02x", byte);
    text += part;
  }
  return text;
}

// List a failing batch's strings, rules and payloads, so that a fault can be replayed by hand
void describe_batch(Bench& bench, const thr::RuleSet& set, uint64_t first_packet,
                    const std::vector<std::pair<uint32_t, std::vector<uint8_t>>>& payloads) {
  for (size_t index = 0; index < set.strings.size(); ++index) {
    const thr::StringSpec& spec = set.strings[index];
    bench.note("string " + std::to_string(index) + " " + bytes_text(spec.bytes) + " LO " + std::to_string(spec.lo) +
               " HI " + std::to_string(spec.hi));
  }
  for (const thr::RuleSpec& rule : set.rules) {
    std::string text = "rule " + std::to_string(rule.rule_id) + ":";
    for (const thr::SlotSpec& slot : rule.slots) {
      text += " string " + std::to_string(slot.string_index) + " [" + std::to_string(slot.lo) + ", " +
              std::to_string(slot.hi) + "]";
    }
    bench.note(text);
  }
  for (size_t i = 0; i < payloads.size(); ++i) {
    bench.note("packet " + std::to_string(first_packet + i) + " context " + std::to_string(payloads[i].first) +
               " payload " + bytes_text(payloads[i].second));
  }
}

void same_cycle_duplicates(Bench& bench) {
  const thr::Build& build = bench.build();

  // Load the string of eight 'a' bytes and the rule whose slot wants it ending at 8 to 100
  const std::vector<uint8_t> string(8, 'a');
  const uint32_t rule = 1;
  thr::RuleSet directed;
  directed.strings.push_back({string, 0, kNoLimit});
  directed.rules.push_back(thr::RuleSpec{rule, 0, {{0, 8, 100}}});
  directed.classes.push_back(thr::ClassSpec{});
  review_bring_up(bench, build_with_seed(bench, directed, bench.table_seed).image);
  std::vector<Flow> flows = make_flows(bench, 6);

  // Send the directed frames, fresh flows without a tail first
  auto run_of = [](size_t count, uint8_t byte) { return std::vector<uint8_t>(count, byte); };
  std::vector<uint8_t> late = run_of(5, 'b');
  std::vector<uint8_t> tail_of_a = run_of(100, 'a');
  late.insert(late.end(), tail_of_a.begin(), tail_of_a.end());
  std::vector<uint8_t> broken = run_of(8, 'a');
  broken.push_back('b');
  broken.insert(broken.end(), tail_of_a.begin(), tail_of_a.end());
  for (size_t length : {8u, 9u, 12u, 40u, 200u, 1000u}) bench.send(flows[0].segment(run_of(length, 'a')));
  bench.send(flows[1].segment(run_of(200, 'a')));
  bench.send(flows[1].segment(run_of(200, 'a')));
  bench.send(flows[2].segment(broken));
  bench.send(flows[3].segment(late));
  drain_reporting(bench);

  // Only the frame whose run of 'a' starts at position 5 fires, with its first end at 12
  bench.note("directed frames: " + std::to_string(bench.totals().rules) + " rules fired in the model over " +
             std::to_string(bench.totals().packets) + " packets");
  bench.check(bench.totals().rules == 1, "the model fired " + std::to_string(bench.totals().rules) +
                                             " rules on the directed frames, expected exactly the one of the "
                                             "frame whose first end position is 12");

  // Run random batches, each with its own tables behind a swap
  const int batches = 8;
  const int frames_per_batch = 40;
  uint64_t rules_before = bench.totals().rules;
  uint64_t packets_before = bench.totals().packets;
  int masked = 0;
  for (int batch = 0; batch < batches; ++batch) {
    std::vector<RepeatedString> strings = repeated_strings(bench);
    std::vector<SlotWindow> windows;
    thr::RuleSet set = duplicates_rule_set(bench, strings, windows);
    bench.load_tables(build_with_seed(bench, set, bench.table_seed).image);
    bench.swap();
    int errors = bench.errors();
    uint64_t first_packet = bench.ingress_packets();
    std::vector<std::pair<uint32_t, std::vector<uint8_t>>> payloads;
    for (int frame = 0; frame < frames_per_batch; ++frame) {
      std::vector<uint8_t> payload = repeated_payload(bench, strings);
      masked += masked_duplicates(payload, strings, windows);
      Flow& flow = flows[bench.draw() % flows.size()];
      bench.send(flow.segment(payload));
      payloads.push_back({flow.index, payload});
    }
    drain_reporting(bench);
    if (bench.errors() > errors) describe_batch(bench, set, first_packet, payloads);
    bench.note("batch " + std::to_string(batch + 1) + " of " + std::to_string(batches) + " done, generation " +
               std::to_string(bench.model().gen_number()));
  }

  uint64_t packets = bench.totals().packets - packets_before;
  figure(bench, std::to_string(packets) + " random frames over " + std::to_string(batches) + " table sets, " +
                    std::to_string(bench.totals().rules - rules_before) + " rules fired in the model, " +
                    std::to_string(masked) + " slots whose window holds only a later duplicate, " +
                    std::to_string(build.lanes) + " verifier lanes");
  bench.check(masked > 0, "no random frame placed a later duplicate alone in a slot window");
  bench.check(bench.totals().rules > rules_before, "no rule fired in the model on the random frames");
}

// Every offset hits a distinct prefix group

// Strings per prefix group of each class, all nested on the group's window
const std::vector<int>& nested_lengths(int cls) {
  static const std::vector<int> lengths[3] = {{4, 5, 6, 7}, {8, 9, 10, 11, 12}, {16, 17, 18, 19, 20}};
  return lengths[cls];
}

// Random block whose windows of every class are distinct, read round the end
std::vector<uint8_t> distinct_block(Bench& bench, size_t period) {
  for (int attempt = 0; attempt < 100; ++attempt) {
    std::vector<uint8_t> block = random_bytes(bench, period);
    bool distinct = true;
    for (int cls = 0; cls < 3 && distinct; ++cls) {
      std::set<std::vector<uint8_t>> windows;
      for (size_t offset = 0; offset < period && distinct; ++offset) {
        distinct = windows.insert(cyclic(block, offset, kWindow[cls])).second;
      }
    }
    if (distinct) return block;
  }
  throw TestFailure("no random block with distinct windows");
}

// Nested strings at every offset of the block, then rules drawn as in full tables
thr::RuleSet distinct_groups_set(Bench& bench, const std::vector<uint8_t>& block) {
  const thr::Build& build = bench.build();
  thr::RuleSet set;
  for (int cls = 0; cls < 3; ++cls) {
    for (size_t offset = 0; offset < block.size(); ++offset) {
      for (int length : nested_lengths(cls)) set.strings.push_back({cyclic(block, offset, length), 0, kNoLimit});
    }
  }

  // Only class 0 is valid, so about one rule in HDR_CLASSES can fire and the match stream stays
  // below one record per cycle, as the throughput targets assume
  for (int id = 0; id < build.rules; ++id) {
    thr::RuleSpec rule{static_cast<uint32_t>(id), uniform(bench, 0, build.header_classes - 1), {}};
    uint32_t count = uniform(bench, 1, 4);
    std::set<uint32_t> chosen;
    while (chosen.size() < count) chosen.insert(uniform(bench, 0, static_cast<uint32_t>(set.strings.size()) - 1));
    for (uint32_t index : chosen) rule.slots.push_back({index, 0, kNoLimit});
    std::shuffle(rule.slots.begin(), rule.slots.end(), bench.rng());
    set.rules.push_back(rule);
  }
  set.classes.push_back(thr::ClassSpec{});
  return set;
}

// Empty unless every group sits alone in one bucket without a valid link
std::string group_placement_fault(Bench& bench, const thr::RuleSet& set, const thr::BuiltTables& built) {
  const uint32_t class_strings = static_cast<uint32_t>(bench.build().class_strings);
  for (int cls = 0; cls < 3; ++cls) {
    std::map<uint32_t, uint32_t> bucket_of;
    std::map<uint32_t, size_t> held;
    std::map<uint32_t, bool> linked;
    for (const thr::TableEntry& entry : built.image) {
      if (entry.table == thr::kTableSigBase + cls && (entry.words[0] & 1)) {
        uint32_t bucket = entry.index / kBucketEntries;
        bucket_of[(entry.words[0] >> 16) & 0xFFF] = bucket;
        ++held[bucket];
      }
      if (entry.table == thr::kTableLinkBase + cls) linked[entry.index] = entry.words[0] >> 31;
    }

    // Collect the buckets of each group, one group per offset
    std::map<std::vector<uint8_t>, std::set<uint32_t>> groups;
    for (size_t index = 0; index < set.strings.size(); ++index) {
      uint32_t id = built.string_ids[index];
      if (id / class_strings != static_cast<uint32_t>(cls)) continue;
      const std::vector<uint8_t>& bytes = set.strings[index].bytes;
      std::vector<uint8_t> window(bytes.begin(), bytes.begin() + kWindow[cls]);
      auto found = bucket_of.find(id);
      if (found == bucket_of.end()) return "class " + std::to_string(cls) + " string " + std::to_string(id) + " not stored";
      groups[window].insert(found->second);
    }
    for (const auto& group : groups) {
      uint32_t bucket = *group.second.begin();
      if (group.second.size() != 1 || linked[bucket] ||
          held[bucket] != nested_lengths(cls).size()) {
        return "class " + std::to_string(cls) + " group in " + std::to_string(group.second.size()) +
               " buckets, bucket " + std::to_string(bucket) + " holding " + std::to_string(held[bucket]) +
               " strings" + (linked[bucket] ? ", linked" : "");
      }
    }
  }
  return "";
}

struct DistinctRun {
  const char* name;
  int frame_length;
  int large_frames;
  int small_frames;
};

void all_hits_distinct(Bench& bench) {
  const thr::Build& build = bench.build();

  // Repeat a block as long as the payload of a 256-byte frame, cut to the groups of five that one
  // class holds, so the small build repeats a shorter block
  const size_t period = std::min<size_t>({256 - kHeaderBytes, build.class_strings / kBucketEntries,
                                          static_cast<size_t>(build.buckets)});
  std::vector<uint8_t> block = distinct_block(bench, period);
  thr::RuleSet set = distinct_groups_set(bench, block);

  // Build until every group has a bucket of its own
  thr::BuiltTables built;
  std::string fault = "not built";
  int attempts = 0;
  while (!fault.empty() && attempts < 8) {
    built = build_with_seed(bench, set, bench.table_seed + attempts++);
    fault = group_placement_fault(bench, set, built);
    if (!fault.empty()) bench.note("table seed " + std::to_string(attempts) + ": " + fault);
  }
  if (!fault.empty()) throw TestFailure("the table builder placed no set with every group alone in a bucket");
  double pairs = 0;
  for (const thr::RuleSpec& rule : set.rules) pairs += static_cast<double>(rule.slots.size());
  bench.note(std::to_string(period) + "-byte block, " + std::to_string(set.strings.size()) + " strings in " +
             std::to_string(3 * period) + " groups, " + std::to_string(set.rules.size()) + " rules, " +
             fixed(pairs / static_cast<double>(set.strings.size()), 2) + " (rule, slot) pairs a string");
  review_bring_up(bench, built.image);

  // Warm four flows so that every tail already continues the block
  std::vector<Flow> flows = make_flows(bench, 4);
  for (Flow& flow : flows) bench.send(flow.segment(cyclic(block, 0, period)));
  drain_reporting(bench);

  const DistinctRun runs[] = {
      {"256-byte frames", 256, 40, 20},
      {"128-byte frames", 128, 64, 32},
      {"1,500-byte frames", 1500, 8, 4},
  };
  int missed = 0;
  for (const DistinctRun& run : runs) {
    std::array<uint64_t, 3> candidates_before{};
    for (uint32_t cls = 0; cls < 3; ++cls) candidates_before[cls] = bench.read_counter(THR_CNT_CANDIDATES(cls));
    uint64_t rules_before = bench.totals().rules;
    uint64_t events_before = bench.totals().bloom_events;
    uint64_t packets_before = bench.totals().packets;
    int errors_before = bench.errors();

    // Queue the run, each flow going on through the block where its last segment ended
    int frames = build.small ? run.small_frames : run.large_frames;
    size_t payload = static_cast<size_t>(run.frame_length - kHeaderBytes);
    uint64_t bytes = 0;
    for (int i = 0; i < frames; ++i) {
      Flow& flow = flows[static_cast<size_t>(i) % flows.size()];
      bench.send(flow.segment(cyclic(block, flow.phase, payload)));
      flow.phase = (flow.phase + payload) % period;
      bytes += static_cast<uint64_t>(run.frame_length);
    }

    // Time the run from its first ingress beat to its last egress beat
    uint64_t beats_before = bench.ingress_beats;
    uint64_t first = 0;
    while (bench.outstanding()) {
      bench.tick();
      if (!first && bench.ingress_beats > beats_before) first = bench.cycle();
    }
    bench.drain();
    uint64_t cycles = bench.last_egress_cycle - first + 1;
    uint64_t beats = bench.ingress_beats - beats_before;
    double per_beat = static_cast<double>(cycles) / static_cast<double>(beats);
    double gbps = static_cast<double>(bytes) * 8 * kClockGhz / static_cast<double>(cycles);
    double share = gbps / (build.small ? 50.0 : 100.0);

    std::string candidates;
    for (uint32_t cls = 0; cls < 3; ++cls) {
      candidates += (cls ? ", " : "") +
                    std::to_string(bench.read_counter(THR_CNT_CANDIDATES(cls)) - candidates_before[cls]);
    }
    uint64_t packets = bench.totals().packets - packets_before;
    figure(bench, std::string(run.name) + ": " + fixed(per_beat, 1) + " cycles per beat (target at most 27), " +
                      fixed(100 * share, 2) + "% of line rate (target above 4%), " + std::to_string(beats) +
                      " beats in " + std::to_string(cycles) + " cycles");
    figure(bench, std::string(run.name) + ": candidates of classes 0, 1, 2: " + candidates + "; " +
                      std::to_string(bench.totals().bloom_events - events_before) + " Bloom-class events and " +
                      std::to_string(bench.totals().rules - rules_before) + " rules in the model over " +
                      std::to_string(packets) + " packets");
    bench.check(per_beat <= 27.0, std::string(run.name) + ": " + fixed(per_beat, 1) +
                                      " cycles per beat, target at most 27");
    bench.check(share > 0.04, std::string(run.name) + ": " + fixed(100 * share, 2) +
                                  "% of line rate, target above 4%");
    bench.check(bench.totals().bloom_events > events_before, std::string(run.name) + ": no Bloom-class event in the model");
    if (bench.errors() > errors_before) ++missed;
  }
  bench.check(bench.totals().rules > 0, "no rule fired in the model");
  figure(bench, std::to_string(missed) + " of 3 runs failed");
}

// Pure ACKs after a swap

// Strings of the fill byte in every class, so that every window of a tail of it hits
thr::RuleSet fill_set(uint8_t fill) {
  thr::RuleSet set;
  for (int length : {4, 5, 6, 7, 8, 12, 15, 16, 32, 64}) {
    set.strings.push_back({std::vector<uint8_t>(static_cast<size_t>(length), fill), 0, kNoLimit});
    set.rules.push_back(thr::RuleSpec{static_cast<uint32_t>(set.rules.size()) + 10, 0,
                                      {{static_cast<uint32_t>(set.strings.size() - 1)}}});
  }
  set.classes.push_back(thr::ClassSpec{});
  return set;
}

// Latency of one pure ACK measured alone, as latency_64 measures it. The payload is empty, so
// no window of it can raise a candidate, and any candidate the block raises is only reported.
uint64_t pure_ack_latency(Bench& bench, Flow& flow, const std::string& when) {
  bench.run(200);
  uint64_t hits = bench.read_counter(THR_CNT_CACHE_HITS);
  uint64_t candidates = candidate_total(bench);
  bench.send(flow.pure_ack());
  bench.drain();
  uint64_t latency = bench.last_egress_cycle - bench.last_egress_first_cycle;
  bench.check(bench.read_counter(THR_CNT_CACHE_HITS) == hits + 1, when + ": the pure ACK did not hit the cache");
  figure(bench, when + ": pure ACK, first ingress beat to last egress beat " + std::to_string(latency) +
                    " cycles (target 48), " + std::to_string(candidate_total(bench) - candidates) +
                    " Bloom candidates");
  return latency;
}

void pure_acks_after_swap(Bench& bench) {
  const thr::Build& build = bench.build();
  const uint8_t fill = static_cast<uint8_t>(bench.draw());
  thr::TableImage image = build_with_seed(bench, fill_set(fill), bench.table_seed).image;
  review_bring_up(bench, image);
  std::vector<Flow> flows = make_flows(bench, static_cast<size_t>(build.cache_entries));

  // Commit a 63-byte tail of the fill byte on every flow
  for (Flow& flow : flows) bench.send(flow.segment(std::vector<uint8_t>(100, fill)));
  drain_reporting(bench);
  const uint32_t old_generation = bench.model().gen_number();
  std::vector<std::array<uint8_t, 128>> committed;
  int hitting = 0;
  for (const Flow& flow : flows) {
    committed.push_back(bench.model().context_bytes(flow.index));
    uint64_t vector = 0;
    if (committed.back()[kTailLengthByte] == kTailBytes &&
        bench.model().tail_vector(committed.back(), old_generation, vector) && vector == (1ull << 58) - 1) {
      ++hitting;
    }
  }
  bench.note(std::to_string(flows.size()) + " flows warm, " + std::to_string(hitting) +
             " with a 63-byte tail whose every window hits, generation " + std::to_string(old_generation));
  bench.check(hitting == static_cast<int>(flows.size()), "not every flow committed a 63-byte tail that hits");

  // Measure a pure ACK while the vector is current, for reference only
  pure_ack_latency(bench, flows[1], "before the swap");

  // Swap to the same tables, so that only the tail vector's generation goes stale
  bench.load_tables(image);
  bench.swap();
  bench.note("swapped to generation " + std::to_string(bench.model().gen_number()));
  uint64_t latency = pure_ack_latency(bench, flows[0], "first pure ACK after the swap");
  bench.check(latency <= 48, "first pure ACK after the swap: latency " + std::to_string(latency) +
                                 " cycles, target 48");

  // Send rounds of pure ACKs on every flow back to back
  const int rounds = 4;
  uint64_t hits_before = bench.read_counter(THR_CNT_CACHE_HITS);
  uint64_t misses_before = bench.read_counter(THR_CNT_CACHE_MISSES);
  uint64_t candidates_before = candidate_total(bench);
  uint64_t writes_before = bench.memory().writes;
  std::vector<size_t> order(flows.size());
  std::iota(order.begin(), order.end(), 0);
  for (int round = 0; round < rounds; ++round) {
    std::shuffle(order.begin(), order.end(), bench.rng());
    for (size_t flow : order) bench.send(flows[flow].pure_ack());
  }
  bench.note(std::to_string(rounds * flows.size()) + " pure ACKs queued");

  // Count ingress beats and stalls once warm-up is over
  uint64_t stalls = 0;
  uint64_t first_stall = 0;
  uint64_t start = 0;
  uint64_t beats_at_warmup = 0;
  bool started = false;
  while (!bench.ingress_idle()) {
    uint64_t stalls_now = bench.ingress_stalls;
    uint64_t beats_now = bench.ingress_beats;
    bench.tick();
    if (!started && bench.ingress_beats > beats_now) {
      started = true;
      start = bench.cycle();
    }
    if (!started) continue;
    if (bench.cycle() - start == kWarmupCycles) beats_at_warmup = bench.ingress_beats;
    if (bench.cycle() - start > kWarmupCycles && bench.ingress_stalls > stalls_now) {
      if (stalls == 0) first_stall = bench.cycle();
      ++stalls;
    }
  }
  uint64_t cycles = started && bench.cycle() - start > kWarmupCycles ? bench.cycle() - start - kWarmupCycles : 0;
  uint64_t beats = bench.ingress_beats - beats_at_warmup;
  drain_reporting(bench);
  uint64_t hits = bench.read_counter(THR_CNT_CACHE_HITS) - hits_before;
  uint64_t misses = bench.read_counter(THR_CNT_CACHE_MISSES) - misses_before;
  double rate = cycles ? static_cast<double>(beats) / static_cast<double>(cycles) : 0.0;
  figure(bench, std::to_string(rounds) + " rounds of pure ACKs on " + std::to_string(flows.size()) + " flows: " +
                    fixed(rate, 3) + " ingress beats per cycle (target 1), " + std::to_string(stalls) +
                    " stall cycles after warm-up, " + std::to_string(beats) + " beats in " + std::to_string(cycles) +
                    " cycles");
  figure(bench, "over the rounds: " + std::to_string(hits) + " cache hits, " + std::to_string(misses) + " misses, " +
                    std::to_string(candidate_total(bench) - candidates_before) + " Bloom candidates, " +
                    std::to_string(bench.memory().writes - writes_before) + " context write-backs");
  bench.check(cycles > 0 && beats > 0, "no beats measured after warm-up");
  bench.check(stalls == 0, "pure ACKs: ingress stalled " + std::to_string(stalls) +
                               " cycles after warm-up, first at cycle " + std::to_string(first_stall));

  // The model keeps every context as committed, since no pure ACK commits
  int changed = 0;
  for (size_t i = 0; i < flows.size(); ++i) {
    if (bench.model().context_bytes(flows[i].index) != committed[i]) ++changed;
  }
  bench.check(changed == 0, std::to_string(changed) + " contexts changed in the model after pure ACKs");

  latency = pure_ack_latency(bench, flows[flows.size() / 2], "pure ACK after the rounds");
  bench.check(latency <= 48, "pure ACK after the rounds: latency " + std::to_string(latency) + " cycles, target 48");
}

}  // namespace

void test_review_same_cycle_duplicates(Bench& bench) { same_cycle_duplicates(bench); }

void test_review_all_hits_distinct(Bench& bench) { all_hits_distinct(bench); }

void test_review_pure_acks_after_swap(Bench& bench) { pure_acks_after_swap(bench); }

}  // namespace thr_tb
