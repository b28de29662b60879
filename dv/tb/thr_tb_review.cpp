// Top-level review tests

#include <algorithm>
#include <cstdio>
#include <map>
#include <numeric>

#include "Vthr_top.h"
#include "thr_tb.h"
#include "thr_tb_traffic.h"

namespace thr_tb {

namespace {

constexpr uint64_t kContextBase = 0x0000007200000000ull;
constexpr uint8_t kFlowNet = 20;
constexpr int kTailBytes = 63;
constexpr int kMinLength[3] = {4, 8, 16};

// Context layout
constexpr int kTailLengthByte = 56;

// Bytes of an endless repetition of unit, from phase on
std::vector<uint8_t> cyclic(const std::vector<uint8_t>& unit, size_t phase, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (size_t i = 0; i < count; ++i) bytes[i] = unit[(phase + i) % unit.size()];
  return bytes;
}

void review_bring_up(Bench& bench, const thr::TableImage& image) {
  full_rate_bring_up(bench, image, kContextBase, true);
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
      uint32_t length = pick(bench.rng(), kMinLength[cls], kMaxLength[cls]);
      uint32_t choice = pick(bench.rng(), 0, 3);
      uint32_t period = choice < 2 ? pick(bench.rng(), 1, 4) : choice == 2 ? pick(bench.rng(), 1, length) : length;
      RepeatedString string;
      string.unit = random_bytes(bench, period);
      string.spec.bytes = cyclic(string.unit, 0, length);
      string.spec.lo = pick(bench.rng(), 0, 60);
      string.spec.hi = pick(bench.rng(), 0, 9) < 7 ? kNoLimit : string.spec.lo + pick(bench.rng(), 8, 150);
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
  window.lo = strings[string].spec.lo + pick(bench.rng(), 1, 2 * period + 8);
  if (pick(bench.rng(), 0, 9) < 7) window.hi = window.lo + pick(bench.rng(), 0, 2 * period + 4);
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
      id = pick(bench.rng(), 0, bench.build().rules - 1);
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
  std::vector<uint8_t> payload = random_bytes(bench, pick(bench.rng(), 0, 3) == 0 ? pick(bench.rng(), 1, 10) : 0);
  uint32_t runs = pick(bench.rng(), 1, 3);
  for (uint32_t run = 0; run < runs; ++run) {
    const std::vector<uint8_t>& unit = strings[bench.draw() % strings.size()].unit;
    std::vector<uint8_t> bytes = cyclic(unit, bench.draw() % unit.size(), pick(bench.rng(), 16, 260));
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
  review_bring_up(bench, build_image(bench, directed));
  std::vector<Flow> flows = make_flows(bench, 6, kFlowNet);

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
    bench.load_tables(build_image(bench, set));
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
    thr::RuleSpec rule{static_cast<uint32_t>(id), pick(bench.rng(), 0, build.header_classes - 1), {}};
    uint32_t count = pick(bench.rng(), 1, 4);
    std::set<uint32_t> chosen;
    while (chosen.size() < count) chosen.insert(pick(bench.rng(), 0, static_cast<uint32_t>(set.strings.size()) - 1));
    for (uint32_t index : chosen) rule.slots.push_back({index, 0, kNoLimit});
    std::shuffle(rule.slots.begin(), rule.slots.end(), bench.rng());
    set.rules.push_back(rule);
  }
  set.classes.push_back(thr::ClassSpec{});
  return set;
}

// Empty unless every group sits alone in one bucket without a valid link
std::string group_placement_fault(Bench& bench, const thr::RuleSet& set, const thr::BuiltTables& built) {
  for (int cls = 0; cls < 3; ++cls) {
    BucketMap map = bucket_map(built, cls);

    // Collect the buckets of each group, one group per offset
    std::map<std::vector<uint8_t>, std::set<uint32_t>> groups;
    for (size_t index = 0; index < set.strings.size(); ++index) {
      if (string_class(bench, built, index) != cls) continue;
      uint32_t id = built.string_ids[index];
      const std::vector<uint8_t>& bytes = set.strings[index].bytes;
      std::vector<uint8_t> window(bytes.begin(), bytes.begin() + kWindow[cls]);
      auto found = map.bucket_of.find(id);
      if (found == map.bucket_of.end()) {
        return "class " + std::to_string(cls) + " string " + std::to_string(id) + " not stored";
      }
      groups[window].insert(found->second);
    }
    for (const auto& group : groups) {
      uint32_t bucket = *group.second.begin();
      if (group.second.size() != 1 || map.linked[bucket] || map.held[bucket] != nested_lengths(cls).size()) {
        return "class " + std::to_string(cls) + " group in " + std::to_string(group.second.size()) +
               " buckets, bucket " + std::to_string(bucket) + " holding " + std::to_string(map.held[bucket]) +
               " strings" + (map.linked[bucket] ? ", linked" : "");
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
  std::vector<Flow> flows = make_flows(bench, 4, kFlowNet);
  for (Flow& flow : flows) bench.send(flow.segment(cyclic(block, 0, period)));
  drain_reporting(bench);

  const DistinctRun runs[] = {
      {"256-byte frames", 256, 40, 20},
      {"128-byte frames", 128, 64, 32},
      {"1,500-byte frames", 1500, 8, 4},
  };
  int missed = 0;
  for (const DistinctRun& run : runs) {
    std::array<uint64_t, 3> candidates_before = candidate_counts(bench);
    uint64_t rules_before = bench.totals().rules;
    uint64_t events_before = bench.totals().bloom_events;
    uint64_t packets_before = bench.totals().packets;
    int failures_before = bench.failures();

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
    uint64_t cycles = run_to_egress(bench);
    uint64_t beats = bench.ingress_beats - beats_before;
    double per_beat = static_cast<double>(cycles) / static_cast<double>(beats);
    double gbps = static_cast<double>(bytes) * 8 * kClockGhz / static_cast<double>(cycles);
    double share = gbps / line_rate_gbps(bench);

    std::array<uint64_t, 3> candidates = candidate_counts(bench);
    for (int cls = 0; cls < 3; ++cls) candidates[cls] -= candidates_before[cls];
    uint64_t packets = bench.totals().packets - packets_before;
    figure(bench, std::string(run.name) + ": " + fixed(per_beat, 1) + " cycles per beat (target at most 27), " +
                      fixed(100 * share, 2) + "% of line rate (target above 4%), " + std::to_string(beats) +
                      " beats in " + std::to_string(cycles) + " cycles");
    figure(bench, std::string(run.name) + ": candidates of classes 0, 1, 2: " + counts_text(candidates) + "; " +
                      std::to_string(bench.totals().bloom_events - events_before) + " Bloom-class events and " +
                      std::to_string(bench.totals().rules - rules_before) + " rules in the model over " +
                      std::to_string(packets) + " packets");
    bench.expect(per_beat <= 27.0, Target::kThroughput,
                 std::string(run.name) + ": " + fixed(per_beat, 1) + " cycles per beat, target at most 27");
    bench.expect(share > 0.04, Target::kThroughput,
                 std::string(run.name) + ": " + fixed(100 * share, 2) + "% of line rate, target above 4%");
    bench.check(bench.totals().bloom_events > events_before, std::string(run.name) + ": no Bloom-class event in the model");
    if (bench.failures() > failures_before) ++missed;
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

// Latency of one pure ACK measured alone, as latency_64 measures it. A segment without payload
// raises no Bloom candidate, so the 48-cycle target of a 64-byte frame applies whatever its tail holds.
void pure_ack_latency(Bench& bench, Flow& flow, const std::string& when) {
  bench.run(200);
  uint64_t hits = bench.read_counter(THR_CNT_CACHE_HITS);
  uint64_t candidates_before = candidate_total(bench);
  bench.send(flow.pure_ack());
  bench.drain();
  uint64_t latency = bench.last_egress_cycle - bench.last_egress_first_cycle;
  uint64_t candidates = candidate_total(bench) - candidates_before;
  bench.check(bench.read_counter(THR_CNT_CACHE_HITS) == hits + 1, when + ": the pure ACK did not hit the cache");
  figure(bench, when + ": pure ACK, first ingress beat to last egress beat " + std::to_string(latency) +
                    " cycles (target 48), " + std::to_string(candidates) + " Bloom candidates");
  bench.check(candidates == 0, when + ": the pure ACK raised " + std::to_string(candidates) + " Bloom candidates");
  bench.expect(latency <= 48, Target::kLatency, when + ": latency " + std::to_string(latency) + " cycles, target 48");
}

// Stamp of a context image
uint32_t stamp_of(const std::array<uint8_t, 128>& image) {
  uint32_t stamp = 0;
  for (int i = 0; i < 4; ++i) stamp |= static_cast<uint32_t>(image[44 + i]) << (8 * i);
  return stamp;
}

void pure_acks_after_swap(Bench& bench) {
  const thr::Build& build = bench.build();
  const uint8_t fill = static_cast<uint8_t>(bench.draw());
  thr::TableImage image = build_image(bench, fill_set(fill));
  review_bring_up(bench, image);
  std::vector<Flow> flows = make_flows(bench, static_cast<size_t>(build.cache_entries), kFlowNet);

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

  // Measure a pure ACK while the vector is current
  pure_ack_latency(bench, flows[1], "before the swap");

  // Swap to the same tables, so that only the tail vector's generation goes stale
  bench.load_tables(image);
  bench.swap();
  bench.note("swapped to generation " + std::to_string(bench.model().gen_number()));
  pure_ack_latency(bench, flows[0], "first pure ACK after the swap");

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
  RunFigures run = run_ingress(bench, kWarmupCycles);
  drain_reporting(bench);
  uint64_t hits = bench.read_counter(THR_CNT_CACHE_HITS) - hits_before;
  uint64_t misses = bench.read_counter(THR_CNT_CACHE_MISSES) - misses_before;
  uint64_t candidates = candidate_total(bench) - candidates_before;
  figure(bench, std::to_string(rounds) + " rounds of pure ACKs on " + std::to_string(flows.size()) + " flows: " +
                    fixed(run.rate(), 3) + " ingress beats per cycle (target 1), " + std::to_string(run.stalls) +
                    " stall cycles after warm-up, " + std::to_string(run.beats) + " beats in " +
                    std::to_string(run.cycles) + " cycles");
  figure(bench, "over the rounds: " + std::to_string(hits) + " cache hits, " + std::to_string(misses) + " misses, " +
                    std::to_string(candidates) + " Bloom candidates, " +
                    std::to_string(bench.memory().writes - writes_before) + " context write-backs");
  bench.check(run.cycles > 0 && run.beats > 0, "no beats measured after warm-up");
  bench.expect(run.stalls == 0, Target::kStalls,
               "pure ACKs: ingress stalled " + std::to_string(run.stalls) + " cycles after warm-up, first at cycle " +
                   std::to_string(run.first_stall));
  bench.check(candidates == 0, "pure ACKs raised " + std::to_string(candidates) + " Bloom candidates");

  // The model keeps every context as committed, since no pure ACK commits
  int changed = 0;
  for (size_t i = 0; i < flows.size(); ++i) {
    if (bench.model().context_bytes(flows[i].index) != committed[i]) ++changed;
  }
  bench.check(changed == 0, std::to_string(changed) + " contexts changed in the model after pure ACKs");
  pure_ack_latency(bench, flows[flows.size() / 2], "pure ACK after the rounds");

  // Close every flow with a FIN alone. It commits next only, so each stamp keeps naming the
  // generation before the swap, and the image check after the test reads the write-backs.
  candidates_before = candidate_total(bench);
  for (Flow& flow : flows) bench.send(flow.segment({}, 0x11, 64));
  drain_reporting(bench);
  candidates = candidate_total(bench) - candidates_before;
  int restamped = 0;
  for (const Flow& flow : flows) {
    if (stamp_of(bench.model().context_bytes(flow.index)) != old_generation) ++restamped;
  }
  figure(bench, std::to_string(flows.size()) + " FINs without payload: " + std::to_string(candidates) +
                    " Bloom candidates, " + std::to_string(restamped) + " stamps moved in the model");
  bench.check(candidates == 0, "FINs without payload raised " + std::to_string(candidates) + " Bloom candidates");
  bench.check(restamped == 0, std::to_string(restamped) + " FINs without payload moved the stamp in the model");
}

// FIN without payload between a swap and the next segment

void fin_after_swap(Bench& bench) {
  TestClock timer;
  const size_t lengths[3] = {7, 15, 64};
  std::vector<std::vector<uint8_t>> strings, fillers;
  for (size_t length : lengths) {
    strings.push_back(random_bytes(bench, length));
    fillers.push_back(random_bytes(bench, length));
  }

  // Odd generations hold the fillers only and even ones the strings too, so every swap flips them
  std::vector<std::vector<uint8_t>> both = fillers;
  both.insert(both.end(), strings.begin(), strings.end());
  review_bring_up(bench, build_image(bench, string_rule_set(fillers, 600)));
  bench.load_tables(build_image(bench, string_rule_set(both, 600)));
  std::vector<Flow> flows = make_flows(bench, 3, kFlowNet);
  for (Flow& flow : flows) bench.send(flow.segment(random_bytes(bench, 100)));
  drain_reporting(bench);

  // P0 leaves the string's head at each tail start, then a swap and a FIN alone, then P1 ends the string
  uint64_t expected = 0;
  uint64_t straddling = 0;
  uint64_t rules_before = bench.totals().rules;
  for (int start = 1; start <= kTailBytes; ++start) {
    for (size_t c = 0; c < flows.size(); ++c) {
      std::vector<uint8_t> p0 = random_bytes(bench, 100);
      size_t in_p0 = std::min<size_t>(static_cast<size_t>(start), lengths[c]);
      std::copy(strings[c].begin(), strings[c].begin() + static_cast<std::ptrdiff_t>(in_p0),
                p0.end() - start);
      bench.send(flows[c].segment(p0));
    }
    while (!bench.ingress_idle()) bench.tick();
    bool to_strings = bench.model().gen_number() % 2 == 1;
    bench.reg_write(THR_REG_GEN_CTRL, THR_PUT(THR_GEN_CTRL_SWAP, 1));
    for (Flow& flow : flows) {
      bench.send(flow.segment({}, 0x11, 64));
      flow.seq += 1;
    }
    for (size_t c = 0; c < flows.size(); ++c) {
      std::vector<uint8_t> p1;
      if (static_cast<size_t>(start) < lengths[c]) p1.assign(strings[c].begin() + start, strings[c].end());
      std::vector<uint8_t> rest = random_bytes(bench, 40);
      p1.insert(p1.end(), rest.begin(), rest.end());
      bench.send(flows[c].segment(p1));

      // A straddling string fires in P1 under the string generation, a whole one in P0
      bool straddles = static_cast<size_t>(start) < lengths[c];
      if (straddles == to_strings) ++expected;
      if (straddles && to_strings) ++straddling;
    }
    drain_reporting(bench);
    bench.wait_not_pending();
  }

  uint64_t fired = bench.totals().rules - rules_before;
  figure(bench, std::to_string(kTailBytes) + " swaps with a FIN alone before P1, tail starts -63 to -1 for strings of 7, "
                "15 and 64 bytes: " + std::to_string(fired) + " rules fired in the model, " + std::to_string(expected) +
                " expected, " + std::to_string(straddling) + " of them by straddling strings, " + timer.text());
  bench.check(fired == expected, std::to_string(fired) + " rules fired in the model, expected " +
                                     std::to_string(expected));
  bench.check(straddling > 0, "no straddling string under a generation that loads it");
}

// Write-backs after context read and write errors

// Remove the write-back hook however the test ends
struct WriteBackGuard {
  Bench& bench;
  ~WriteBackGuard() { bench.write_back_hook = nullptr; }
};

// Push every cached context out with fresh one-segment flows, none on the indexes kept
void evict_all(Bench& bench, uint8_t net, const std::set<uint32_t>& kept) {
  const size_t count = 2 * static_cast<size_t>(bench.build().cache_entries) + 64;
  std::vector<Flow> flushers = make_flows(bench, count + count / 4, net);
  size_t sent = 0;
  for (Flow& flow : flushers) {
    if (sent == count) break;
    if (kept.count(flow.index)) continue;
    bench.send(flow.segment(random_bytes(bench, 10)));
    ++sent;
  }
  drain_reporting(bench);
  for (int wait = 0; wait < 20000 && !bench.memory().idle(); ++wait) bench.tick();
  bench.run(200);
  bench.check(sent == count, "only " + std::to_string(sent) + " flushing flows of " + std::to_string(count));
  bench.check(bench.memory().idle(), "memory still busy after the eviction");
}

void context_error_writes(Bench& bench) {
  TestClock timer;
  const std::vector<uint8_t> string = random_bytes(bench, 12);
  review_bring_up(bench, build_image(bench, string_rule_set({string}, 620)));
  std::vector<Flow> flows = make_flows(bench, 8, kFlowNet);
  std::set<uint32_t> indexes;
  for (const Flow& flow : flows) indexes.insert(flow.index);
  std::map<uint32_t, std::vector<bool>> written;
  WriteBackGuard guard{bench};
  bench.write_back_hook = [&](uint32_t index, bool error, bool) {
    if (indexes.count(index)) written[index].push_back(error);
  };

  // Commit every flow and push the contexts out to memory
  bench.note("warming 8 flows and evicting them");
  for (Flow& flow : flows) bench.send(flow.segment(random_bytes(bench, 80)));
  drain_reporting(bench);
  evict_all(bench, 40, indexes);
  written.clear();

  // Flows 0 to 3: a failing read on a segment with a MAC error, so the marked entry never commits.
  // Flows 4 to 7: a clean segment that commits, then a failing write-back.
  bench.note("read errors on segments with a MAC error, clean segments on the others");
  for (size_t f = 0; f < flows.size(); ++f) {
    if (f < 4) {
      bench.memory().fail_next_read(flows[f].index);
      bench.context_read_errors.insert(flows[f].index);
      Frame damaged = flows[f].segment(random_bytes(bench, 60));
      flows[f].seq -= 60;
      damaged.beat_errors.assign((damaged.bytes.size() + bench.build().beat_bytes - 1) / bench.build().beat_bytes, 0);
      damaged.beat_errors.back() = 1;
      damaged.summary += ", MAC error";
      bench.send(damaged);
    } else {
      bench.send(flows[f].segment(random_bytes(bench, 60)));
    }
  }
  drain_reporting(bench);
  uint64_t flagged = bench.totals().flags[THR_VERDICT_CONTEXT_ERROR_SHIFT];
  for (size_t f = 4; f < flows.size(); ++f) {
    written.erase(flows[f].index);
    bench.memory().fail_next_write(flows[f].index);
  }
  std::map<uint32_t, std::array<uint8_t, 128>> held;
  for (size_t f = 0; f < 4; ++f) held[flows[f].index] = bench.memory().context(flows[f].index);

  // Evict again. The marked entries go without a write, the others with one write that fails.
  bench.note("evicting the marked entries and the entries whose write-back fails");
  evict_all(bench, 41, indexes);
  int marked_writes = 0;
  int repeated = 0;
  int unflagged = 0;
  for (size_t f = 0; f < flows.size(); ++f) {
    const std::vector<bool>& writes = written[flows[f].index];
    if (f < 4) {
      marked_writes += static_cast<int>(writes.size());
      bench.check(writes.empty(), "context " + std::to_string(flows[f].index) + " written back " +
                                      std::to_string(writes.size()) + " times after a read error without a commit");
      bench.check(bench.memory().context(flows[f].index) == held[flows[f].index],
                  "context " + std::to_string(flows[f].index) + " changed in memory after a read error without a commit");
    } else {
      if (writes.size() != 1) ++repeated;
      if (!writes.empty() && !writes.front()) ++unflagged;
      bench.check(writes.size() == 1 && writes.front(),
                  "context " + std::to_string(flows[f].index) + " written back " + std::to_string(writes.size()) +
                      " times after its failing write, expected once with the error");
    }
  }
  bench.check(bench.memory().read_errors == 4 && bench.memory().write_errors == 4,
              std::to_string(bench.memory().read_errors) + " read and " + std::to_string(bench.memory().write_errors) +
                  " write errors given, expected 4 of each");
  uint32_t status = bench.reg_read(THR_REG_ERR_STATUS);
  bench.check(THR_GET(status, THR_ERR_STATUS_AXI_READ) && THR_GET(status, THR_ERR_STATUS_AXI_WRITE),
              "ERR_STATUS " + hex(status) + " after read and write errors");
  bench.reg_write(THR_REG_ERR_STATUS, THR_ERR_STATUS_AXI_READ_MASK | THR_ERR_STATUS_AXI_WRITE_MASK);

  // The marks left with their entries, so the next segments read memory cleanly and continue
  for (size_t f = 0; f < 4; ++f) bench.context_read_errors.erase(flows[f].index);
  uint64_t rules_before = bench.totals().rules;
  for (size_t f = 0; f < flows.size(); ++f) {
    std::vector<uint8_t> head = random_bytes(bench, 40);
    std::copy(string.begin(), string.begin() + 5, head.end() - 5);
    bench.send(flows[f].segment(head));
    std::vector<uint8_t> rest(string.begin() + 5, string.end());
    std::vector<uint8_t> more = random_bytes(bench, 20);
    rest.insert(rest.end(), more.begin(), more.end());
    bench.send(flows[f].segment(rest));
  }
  drain_reporting(bench);
  uint64_t fired = bench.totals().rules - rules_before;
  uint64_t later_flags = bench.totals().flags[THR_VERDICT_CONTEXT_ERROR_SHIFT] - flagged;
  figure(bench, std::to_string(bench.memory().read_errors) + " read and " + std::to_string(bench.memory().write_errors) +
                    " write errors given, " + std::to_string(flagged) + " packets flagged CONTEXT_ERROR, " +
                    std::to_string(marked_writes) + " write-backs of marked entries, " + std::to_string(repeated) +
                    " failed write-backs not seen exactly once, " + std::to_string(unflagged) +
                    " without their error, " + std::to_string(fired) + " straddling rules fired after the errors, " +
                    timer.text());
  bench.check(flagged == 4, std::to_string(flagged) + " packets flagged CONTEXT_ERROR in the model, expected 4");
  bench.check(later_flags == 0, std::to_string(later_flags) + " later packets flagged CONTEXT_ERROR in the model");
  bench.check(fired == flows.size(), std::to_string(fired) + " straddling rules fired in the model, expected " +
                                         std::to_string(flows.size()));
}

// Bounds and rule lists carried across a swap

constexpr uint32_t kNearHi = 50;
constexpr uint32_t kFarLo = 60;
constexpr uint32_t kFarHi = 300;
constexpr size_t kCarriedStrings = 5;

// Strings of every Bloom class and two short ones. Each bank gives half of them the near bounds
// [0, 50] and the other half the far bounds [60, 300], the other way round from the other bank.
struct CarriedBanks {
  std::vector<std::vector<uint8_t>> strings;
  std::vector<uint8_t> filler;  // bytes that no string holds
  std::array<thr::RuleSet, 2> sets;
  std::array<thr::BuiltTables, 2> built;
};

bool near_bounds(int bank, size_t string) { return (string + static_cast<size_t>(bank)) % 2 == 0; }

// Rule of a bank for a string: kind 0 takes any event, kind 1 a near one and kind 2 a far one.
// Kind 1 and 2 rules only fire when a string has the bounds of the other kind, so they catch a
// bank's rule list walked with the other bank's bounds.
uint32_t carried_rule(int bank, uint32_t kind, size_t string) {
  return (bank ? 600u : 400u) + 10 * kind + static_cast<uint32_t>(string);
}

CarriedBanks carried_banks(Bench& bench) {
  CarriedBanks banks;
  const size_t lengths[kCarriedStrings] = {6, 12, 40, 2, 3};
  std::set<uint8_t> used;
  for (size_t length : lengths) {
    std::vector<uint8_t> bytes(length);
    for (auto& byte : bytes) {
      do {
        byte = static_cast<uint8_t>(bench.draw());
      } while (used.count(byte));
      used.insert(byte);
    }
    banks.strings.push_back(bytes);
  }
  for (uint32_t byte = 0; byte < 256; ++byte) {
    if (!used.count(static_cast<uint8_t>(byte))) banks.filler.push_back(static_cast<uint8_t>(byte));
  }

  for (int bank = 0; bank < 2; ++bank) {
    thr::RuleSet& set = banks.sets[bank];
    for (uint32_t i = 0; i < kCarriedStrings; ++i) {
      const bool near = near_bounds(bank, i);
      set.strings.push_back({banks.strings[i], near ? 0 : kFarLo, near ? kNearHi : kFarHi});
      set.rules.push_back(thr::RuleSpec{carried_rule(bank, 0, i), 0, {{i, 0, kNoLimit}}});
      set.rules.push_back(thr::RuleSpec{carried_rule(bank, 1, i), 0, {{i, 0, kNearHi}}});
      set.rules.push_back(thr::RuleSpec{carried_rule(bank, 2, i), 0, {{i, kFarLo, kNoLimit}}});
    }
    set.rules.push_back(thr::RuleSpec{carried_rule(bank, 3, 0), 0, {{0, 0, kNoLimit}, {3, 0, kNoLimit}}});
    set.classes.push_back(thr::ClassSpec{});
    banks.built[bank] = build_with_seed(bench, set, bench.table_seed);
  }
  return banks;
}

std::vector<uint8_t> filler_bytes(Bench& bench, const CarriedBanks& banks, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (auto& byte : bytes) byte = banks.filler[bench.draw() % banks.filler.size()];
  return bytes;
}

// Put a string somewhere in the positions first to last of a payload
void place(Bench& bench, std::vector<uint8_t>& payload, const std::vector<uint8_t>& string, size_t first, size_t last) {
  size_t start = first + bench.draw() % (last - first + 2 - string.size());
  std::copy(string.begin(), string.end(), payload.begin() + static_cast<std::ptrdiff_t>(start));
}

void carried_bounds(Bench& bench) {
  TestClock timer;
  CarriedBanks banks = carried_banks(bench);
  std::array<std::unique_ptr<ImageIndex>, 2> images;
  std::array<std::vector<StringFields>, 2> fields;
  for (int bank = 0; bank < 2; ++bank) {
    images[bank] = std::make_unique<ImageIndex>(banks.built[bank].image);
    fields[bank] = set_fields(*images[bank], banks.built[bank].string_ids);
    std::vector<std::set<std::pair<uint32_t, uint32_t>>> pairs = set_pairs(banks.sets[bank]);
    for (size_t i = 0; i < kCarriedStrings; ++i) {
      const StringFields& string = fields[bank][i];
      bench.check(string.found && string.lo == banks.sets[bank].strings[i].lo &&
                      string.hi == banks.sets[bank].strings[i].hi &&
                      list_pairs(*images[bank], string.pointer, string.count) == pairs[i],
                  "bank image " + std::to_string(bank) + ": fields of string " + std::to_string(i) +
                      " differ from the rule set");
    }
  }

  // Check each packet's rules in the model against its bank's fields, with the flow's tail in front
  std::map<uint32_t, int> bank_of;
  std::vector<uint8_t> stream;
  std::vector<thr::PacketResult> results;
  struct HookGuard {
    Bench& bench;
    ~HookGuard() { bench.ingress_hook = nullptr; }
  } guard{bench};
  bench.ingress_hook = [&](const Frame& frame, const thr::PacketResult& result) {
    results.push_back(result);
    const std::vector<uint8_t>& payload = result.parse.payload;
    auto found = bank_of.find(result.gen);
    if (found != bank_of.end() && !result.parse.not_inspected) {
      const int bank = found->second;
      bench.check(result.tail_len <= stream.size(), frame.summary + ": tail of " + std::to_string(result.tail_len) +
                                                        " bytes, the flow has sent " + std::to_string(stream.size()));
      std::vector<uint8_t> tail(stream.end() - std::min<size_t>(result.tail_len, stream.size()), stream.end());
      std::multiset<uint32_t> model(result.rules.begin(), result.rules.end());
      std::multiset<uint32_t> want = rules_from_fields(*images[bank], fields[bank], banks.strings, tail, payload);
      bench.check(model == want, frame.summary + " in generation " + std::to_string(result.gen) + ": the model fires " +
                                      rules_text(model) + ", the fields of bank image " + std::to_string(bank) +
                                      " give " + rules_text(want));
    }
    stream.insert(stream.end(), payload.begin(), payload.end());
  };

  // First bank in force, the second in the shadow bank, one warm flow
  review_bring_up(bench, banks.built[0].image);
  bank_of[bench.model().gen_number()] = 0;
  bench.load_tables(banks.built[1].image);
  std::vector<Flow> flows = make_flows(bench, 1, kFlowNet);
  Flow& flow = flows[0];
  bench.send(flow.segment(filler_bytes(bench, banks, 100)));
  drain_reporting(bench);

  // P0 ends with the head of one string, a swap follows, and P1 starts with the rest of it and
  // holds a second copy in the far bounds. Other strings sit on both sides of the near and far bounds.
  int rounds = 0;
  int near_straddles = 0;
  int far_straddles = 0;
  int missed = 0;
  uint64_t rules_before = bench.totals().rules;
  for (int pass = 0; pass < 2; ++pass) {
    for (size_t s = 0; s < kCarriedStrings; ++s) {
      const std::vector<uint8_t>& string = banks.strings[s];
      const size_t cut = 1 + bench.draw() % (string.size() - 1);
      const bool drained = (s + static_cast<size_t>(pass)) % 2 == 0;

      std::vector<uint8_t> p0 = filler_bytes(bench, banks, 200);
      place(bench, p0, banks.strings[(s + 1) % kCarriedStrings], 0, 55);
      place(bench, p0, banks.strings[(s + 2) % kCarriedStrings], 110, 160);
      std::copy(string.begin(), string.begin() + static_cast<std::ptrdiff_t>(cut), p0.end() - static_cast<std::ptrdiff_t>(cut));
      bench.send(flow.segment(p0));
      if (drained) {
        drain_reporting(bench);
      } else {
        while (!bench.ingress_idle()) bench.tick();
      }

      // Swap to the bank that P0 did not use
      const int next_bank = 1 - bank_of[bench.model().gen_number()];
      bank_of[bench.model().gen_number() + 1] = next_bank;
      bench.reg_write(THR_REG_GEN_CTRL, THR_PUT(THR_GEN_CTRL_SWAP, 1));

      std::vector<uint8_t> p1 = filler_bytes(bench, banks, 400);
      std::copy(string.begin() + static_cast<std::ptrdiff_t>(cut), string.end(), p1.begin());
      place(bench, p1, banks.strings[(s + 1) % kCarriedStrings], 40, 95);
      place(bench, p1, string, 100, 200);
      std::vector<size_t> others;
      for (size_t j = 0; j < kCarriedStrings; ++j) {
        if (j != s) others.push_back(j);
      }
      std::shuffle(others.begin(), others.end(), bench.rng());
      for (size_t k = 0; k < others.size(); ++k) {
        place(bench, p1, banks.strings[others[k]], 210 + 50 * k, std::min<size_t>(255 + 50 * k, p1.size() - 1));
      }
      size_t p1_result = results.size();
      bench.send(flow.segment(p1));
      drain_reporting(bench);
      bench.wait_not_pending();

      // The straddling copy is the event under near bounds, the second copy under far ones
      if (p1_result < results.size()) {
        const thr::PacketResult& result = results[p1_result];
        const bool near = near_bounds(next_bank, s);
        std::set<uint32_t> fired(result.rules.begin(), result.rules.end());
        const bool seen = fired.count(carried_rule(next_bank, near ? 1 : 2, s)) &&
                          !fired.count(carried_rule(next_bank, near ? 2 : 1, s));
        if (!seen) ++missed;
        (near ? near_straddles : far_straddles) += seen;
        bench.check(seen, "P1 of round " + std::to_string(rounds) + " under bank image " + std::to_string(next_bank) +
                              ": the model fires " + rules_text(fired) + ", expected rule " +
                              std::to_string(carried_rule(next_bank, near ? 1 : 2, s)) + " of the " +
                              (near ? "straddling copy" : "second copy") + " alone of its string's near and far rules");
      } else {
        bench.error("no model result for P1 of round " + std::to_string(rounds));
      }

      // Next round swaps back, so the shadow bank gets its image again
      bench.load_tables(banks.built[1 - next_bank].image);
      ++rounds;
    }
  }

  uint64_t fired = bench.totals().rules - rules_before;
  figure(bench, std::to_string(rounds) + " swaps between P0 and P1 of one flow: " + std::to_string(near_straddles) +
                    " straddling copies fired under near bounds, " + std::to_string(far_straddles) +
                    " second copies under far bounds, " + std::to_string(missed) + " missed in the model, " +
                    std::to_string(fired) + " rules fired in the model, " + timer.text());
  bench.check(near_straddles > 0 && far_straddles > 0, "no straddling string under one of the bounds");
}

}  // namespace

void test_review_same_cycle_duplicates(Bench& bench) { same_cycle_duplicates(bench); }

void test_review_all_hits_distinct(Bench& bench) { all_hits_distinct(bench); }

void test_review_pure_acks_after_swap(Bench& bench) { pure_acks_after_swap(bench); }

void test_review_fin_after_swap(Bench& bench) { fin_after_swap(bench); }

void test_review_context_error_writes(Bench& bench) { context_error_writes(bench); }

void test_review_carried_bounds(Bench& bench) { carried_bounds(bench); }

}  // namespace thr_tb
