// Top-level performance tests

#include <algorithm>
#include <cstdio>
#include <numeric>

#include "Vthr_top.h"
#include "thr_tb.h"
#include "thr_tb_traffic.h"

namespace thr_tb {

namespace {

constexpr uint64_t kContextBase = 0x0000006c00000000ull;
constexpr uint8_t kFlowNet = 16;

// Full tables drawn from a fixed seed, so that every test of a run loads nearly the same image.
// The short strings are the last ones the set draws, and the one-byte variant swaps only them.
thr::RuleSet full_set(Bench& bench, bool one_byte_short) {
  std::mt19937_64 rng(bench.table_seed ^ 0x5eed);
  thr::RuleSet set = thr::full_rule_set(bench.build(), rng);
  if (!one_byte_short) return set;
  const size_t shorts = static_cast<size_t>(bench.build().short_entries);
  std::vector<uint8_t> bytes(256);
  std::iota(bytes.begin(), bytes.end(), 0);
  std::shuffle(bytes.begin(), bytes.end(), rng);
  for (size_t i = 0; i < shorts; ++i) {
    thr::StringSpec& string = set.strings[set.strings.size() - shorts + i];
    if (string.bytes.size() > 3) throw TestFailure("full rule set does not end with its short strings");
    string.bytes = {bytes[i]};
  }
  return set;
}

// Report a run's stalls and fail on any after warm-up
void judge_run(Bench& bench, const std::string& run, const RunFigures& figures) {
  double rate = figures.cycles ? static_cast<double>(figures.beats) / figures.cycles : 0.0;
  figure(bench, run + ": " + std::to_string(figures.stalls) + " ingress stall cycles after warm-up (target 0), " +
                    std::to_string(figures.beats) + " beats in " + std::to_string(figures.cycles) + " cycles, " +
                    fixed(rate, 3) + " beats per cycle, " + std::to_string(figures.warmup_stalls) +
                    " stalls in the first " + std::to_string(kWarmupCycles) + " cycles");
  bench.expect(figures.stalls == 0, Target::kStalls, run + ": ingress stalled " + std::to_string(figures.stalls) +
                                       " cycles after warm-up, first at cycle " + std::to_string(figures.first_stall));
  bench.check(figures.cycles > 0 && figures.beats > 0, run + ": no beats measured after warm-up");
}

// Frame lengths of the full-rate runs, each run about the same number of bytes
struct LengthRun {
  std::string name;
  int fixed_length;  // zero for random lengths
};

const std::vector<LengthRun>& length_runs() {
  static const std::vector<LengthRun> runs = {
      {"64-byte frames", 64},     {"128-byte frames", 128},     {"256-byte frames", 256},
      {"512-byte frames", 512},   {"1,514-byte frames", 1514},  {"9,000-byte frames", 9000},
      {"random 64 to 9,000-byte frames", 0},
  };
  return runs;
}

// Full tables, active flows warm in the cache, one run per frame length
void full_rate_runs(Bench& bench, bool one_byte_short) {
  TestClock timer;
  const thr::Build& build = bench.build();
  const thr::RuleSet set = full_set(bench, one_byte_short);
  full_rate_bring_up(bench, build_image(bench, set), kContextBase, true);
  const size_t flow_count = static_cast<size_t>(build.cache_entries);
  std::vector<Flow> flows = make_flows(bench, flow_count, kFlowNet);

  // Warm every flow so that its context is cached
  bench.note("warming " + std::to_string(flow_count) + " flows");
  for (Flow& flow : flows) bench.send(flow.segment(random_bytes(bench, 10)));
  drain_reporting(bench);
  uint64_t misses_before = bench.read_counter(THR_CNT_CACHE_MISSES);
  uint64_t hits_before = bench.read_counter(THR_CNT_CACHE_HITS);
  uint64_t rules_before = bench.totals().rules;

  // Same bytes per run whatever the frame length
  const uint64_t run_bytes = 128 * 1024;
  std::vector<size_t> order(flows.size());
  std::iota(order.begin(), order.end(), 0);
  size_t next_flow = 0;
  uint64_t failed_runs = 0;
  for (const LengthRun& run : length_runs()) {
    std::shuffle(order.begin(), order.end(), bench.rng());
    uint64_t bytes = 0;
    size_t frames = 0;
    while (bytes < run_bytes) {
      size_t length = run.fixed_length ? static_cast<size_t>(run.fixed_length) : 64 + bench.draw() % (9000 - 64 + 1);
      Flow& flow = flows[order[next_flow++ % order.size()]];
      bench.send(flow.segment(random_bytes(bench, length - kHeaderBytes)));
      bytes += length;
      ++frames;
    }
    bench.note(run.name + ": " + std::to_string(frames) + " frames, " + std::to_string(bytes) + " bytes over " +
               std::to_string(std::min(frames, flows.size())) + " flows");
    int failures = bench.failures();
    RunFigures figures = run_ingress(bench, kWarmupCycles);
    judge_run(bench, run.name, figures);
    drain_reporting(bench);
    if (bench.failures() > failures) ++failed_runs;
  }

  // Count lookups over the runs
  uint64_t misses = bench.read_counter(THR_CNT_CACHE_MISSES) - misses_before;
  uint64_t hits = bench.read_counter(THR_CNT_CACHE_HITS) - hits_before;
  figure(bench, std::to_string(hits) + " cache hits and " + std::to_string(misses) + " misses over the runs, " +
                    std::to_string(bench.totals().rules - rules_before) + " rules fired in the model, " +
                    std::to_string(failed_runs) + " of " + std::to_string(length_runs().size()) + " runs failed");

  // Random payload fires almost no rule of full tables, so a last run plants the strings of one
  // random rule in every frame. Its stalls are only reported, since it is not the random-payload case.
  rules_before = bench.totals().rules;
  uint64_t bytes = 0;
  size_t frames = 0;
  while (bytes < 32 * 1024) {
    size_t length = 512 + bench.draw() % (1514 - 512 + 1);
    std::vector<uint8_t> payload = random_bytes(bench, length - kHeaderBytes);
    const thr::RuleSpec& rule = set.rules[bench.draw() % set.rules.size()];
    std::vector<uint8_t> planted;
    for (const thr::SlotSpec& slot : rule.slots) {
      const std::vector<uint8_t>& string = set.strings[slot.string_index].bytes;
      planted.insert(planted.end(), string.begin(), string.end());
    }
    size_t at = bench.draw() % (payload.size() - planted.size() + 1);
    std::copy(planted.begin(), planted.end(), payload.begin() + static_cast<std::ptrdiff_t>(at));
    bench.send(flows[order[next_flow++ % order.size()]].segment(payload));
    bytes += length;
    ++frames;
  }
  RunFigures figures = run_ingress(bench, kWarmupCycles);
  drain_reporting(bench);
  uint64_t fired = bench.totals().rules - rules_before;
  figure(bench, "planted run, " + std::to_string(frames) + " frames of 512 to 1,514 bytes with the strings of one "
                "rule each: " + std::to_string(fired) + " rules fired in the model, " + std::to_string(figures.stalls) +
                    " ingress stall cycles after warm-up, " + fixed(figures.rate(), 3) + " beats per cycle, " +
                    timer.text());
  bench.check(fired > 0, "no planted rule fired in the model, so no rule could be missed");

  // Rules of random classes may never fire, so the string events measure the load
  bench.check(bench.totals().short_events + bench.totals().bloom_events > 0,
              "no string event in the model, so the correlator saw no load");
}

// Every context missing: flows touched in the same order pass after pass, twice as many as the cache holds
void context_miss_runs(Bench& bench) {
  TestClock timer;
  const thr::Build& build = bench.build();
  full_rate_bring_up(bench, build_image(bench, full_set(bench, false)), kContextBase, true);
  bench.memory().config().read_latency = 100;
  const size_t flow_count = 2 * static_cast<size_t>(build.cache_entries);
  std::vector<Flow> flows = make_flows(bench, flow_count, kFlowNet);

  struct Pass {
    std::string name;
    size_t flows;
    int length;  // zero for random lengths of 256 to 9,000 bytes
    bool measured;
  };
  const Pass passes[] = {
      {"warm-up pass, 256-byte frames", flow_count, 256, false},
      {"256-byte frames", flow_count, 256, true},
      {"random 256 to 9,000-byte frames", build.small ? 48u : 96u, 0, true},
  };
  for (const Pass& pass : passes) {
    uint64_t misses_before = bench.read_counter(THR_CNT_CACHE_MISSES);
    uint64_t hits_before = bench.read_counter(THR_CNT_CACHE_HITS);
    uint64_t bytes = 0;
    for (size_t i = 0; i < pass.flows; ++i) {
      size_t length = pass.length ? static_cast<size_t>(pass.length) : 256 + bench.draw() % (9000 - 256 + 1);
      bench.send(flows[i].segment(random_bytes(bench, length - kHeaderBytes)));
      bytes += length;
    }
    bench.note(pass.name + ": " + std::to_string(pass.flows) + " flows, " + std::to_string(bytes) + " bytes");
    RunFigures figures = run_ingress(bench, kWarmupCycles);
    drain_reporting(bench);
    uint64_t misses = bench.read_counter(THR_CNT_CACHE_MISSES) - misses_before;
    uint64_t hits = bench.read_counter(THR_CNT_CACHE_HITS) - hits_before;
    figure(bench, pass.name + ": " + std::to_string(misses) + " cache misses and " + std::to_string(hits) +
                      " hits over " + std::to_string(pass.flows) + " segments");
    if (!pass.measured) continue;
    judge_run(bench, pass.name, figures);
    bench.check(hits == 0 && misses == pass.flows,
                pass.name + ": " + std::to_string(hits) + " hits and " + std::to_string(misses) +
                    " misses, so not every context missed");
  }
  figure(bench, std::to_string(bench.memory().reads) + " context reads, " + std::to_string(bench.memory().writes) +
                    " write-backs, read latency 100 cycles, " + timer.text());
}

// Longest prefix group, eight buckets of five entries
constexpr size_t kLongestGroup = 40;

// What the hit windows lead into
enum class HitGroups { kFour, kChains, kNested };

const char* hit_groups_text(HitGroups groups) {
  switch (groups) {
    case HitGroups::kFour:
      return "prefix groups of four";
    case HitGroups::kChains:
      return "eight-bucket chains of 40 strings";
    case HitGroups::kNested:
      return "nested groups of five in one bucket";
  }
  return "";
}

bool all_fill(const std::vector<uint8_t>& bytes, uint8_t fill) {
  return std::all_of(bytes.begin(), bytes.end(), [&](uint8_t byte) { return byte == fill; });
}

// Strings of one repeated byte, with prefix groups of four, eight-bucket chains or nested groups of
// five on the hit windows
thr::RuleSet all_hits_set(Bench& bench, uint8_t fill, HitGroups shape) {
  thr::RuleSet set;
  std::set<std::vector<uint8_t>> seen;
  auto add = [&](const std::vector<uint8_t>& bytes) {
    if (!seen.insert(bytes).second) return false;
    set.strings.push_back({bytes, 0, 16383});
    return true;
  };
  auto other_byte = [&]() {
    uint8_t byte;
    do {
      byte = static_cast<uint8_t>(bench.draw());
    } while (byte == fill);
    return byte;
  };
  const int* max_length = kMaxLength;
  const bool long_chains = shape == HitGroups::kChains;

  // Nested strings of the fill byte, short ones included
  for (int length = 1; length <= 3; ++length) add(std::vector<uint8_t>(length, fill));
  for (int cls = 0; cls < 3; ++cls) {
    std::vector<int> lengths;
    if (shape == HitGroups::kFour) {
      const int four[3][4] = {{4, 5, 6, 7}, {8, 10, 12, 15}, {16, 24, 40, 64}};
      lengths.assign(four[cls], four[cls] + 4);
    } else if (shape == HitGroups::kNested) {
      const int five[3][5] = {{4, 5, 6, 7, 0}, {8, 10, 12, 14, 15}, {16, 28, 40, 52, 64}};
      for (int length : five[cls]) {
        if (length) lengths.push_back(length);
      }
    } else {
      for (int length = kWindow[cls]; length <= max_length[cls] && lengths.size() < kLongestGroup; ++length) {
        lengths.push_back(length);
      }
    }
    for (int length : lengths) add(std::vector<uint8_t>(length, fill));

    // Class 0 has only four nested lengths, so its fifth member leaves the fill byte after the window
    size_t group = lengths.size();
    while (shape == HitGroups::kNested && group < kBucketEntries) {
      std::vector<uint8_t> bytes(kWindow[cls], fill);
      bytes.push_back(other_byte());
      int length = kWindow[cls] + 1 + static_cast<int>(bench.draw() % (max_length[cls] - kWindow[cls]));
      while (static_cast<int>(bytes.size()) < length) bytes.push_back(static_cast<uint8_t>(bench.draw()));
      if (add(bytes)) ++group;
    }

    // Fill the hit window's chain to its eight buckets with strings that leave the fill byte
    while (long_chains && group < kLongestGroup) {
      int length = kWindow[cls] + 1 + static_cast<int>(bench.draw() % (max_length[cls] - kWindow[cls]));
      std::vector<uint8_t> bytes(kWindow[cls], fill);
      bytes.push_back(other_byte());
      while (static_cast<int>(bytes.size()) < length) bytes.push_back(static_cast<uint8_t>(bench.draw()));
      if (add(bytes)) ++group;
    }
  }

  // Other prefix groups of four, and in the first two shapes one eight-bucket chain, under windows
  // the payload never holds
  for (int cls = 0; cls < 3; ++cls) {
    for (int groups = 0; groups < 9; ++groups) {
      std::vector<uint8_t> window(kWindow[cls]);
      for (auto& byte : window) byte = other_byte();
      size_t members = groups == 8 && shape != HitGroups::kNested ? kLongestGroup : 4;
      for (size_t member = 0; member < members;) {
        std::vector<uint8_t> bytes = window;
        int length = kWindow[cls] + static_cast<int>(bench.draw() % (max_length[cls] - kWindow[cls] + 1));
        while (static_cast<int>(bytes.size()) < length) bytes.push_back(static_cast<uint8_t>(bench.draw()));
        if (add(bytes)) ++member;
      }
    }
  }

  // One rule per string, and rules of two to four fill-byte strings
  uint32_t rule = 0;
  for (uint32_t index = 0; index < set.strings.size(); ++index) {
    set.rules.push_back(thr::RuleSpec{rule++, 0, {{index}}});
  }
  std::vector<uint32_t> fill_strings;
  for (uint32_t index = 0; index < set.strings.size(); ++index) {
    if (all_fill(set.strings[index].bytes, fill)) fill_strings.push_back(index);
  }
  for (int extra = 0; extra < 16; ++extra) {
    std::shuffle(fill_strings.begin(), fill_strings.end(), bench.rng());
    thr::RuleSpec spec{rule++, 0, {}};
    size_t slots = 2 + bench.draw() % 3;
    for (size_t slot = 0; slot < slots; ++slot) spec.slots.push_back({fill_strings[slot]});
    set.rules.push_back(spec);
  }
  set.classes.push_back(thr::ClassSpec{});
  return set;
}

// Fail unless every hit window's group sits whole in one bucket without a valid link
void check_hit_buckets(Bench& bench, const thr::RuleSet& set, const thr::BuiltTables& built, uint8_t fill) {
  for (int cls = 0; cls < 3; ++cls) {
    std::set<uint32_t> members;
    for (size_t index = 0; index < set.strings.size(); ++index) {
      const std::vector<uint8_t>& bytes = set.strings[index].bytes;
      if (string_class(bench, built, index) != cls) continue;
      if (all_fill(std::vector<uint8_t>(bytes.begin(), bytes.begin() + kWindow[cls]), fill)) {
        members.insert(built.string_ids[index]);
      }
    }

    // Find the buckets that hold the group and the links out of them
    BucketMap map = bucket_map(built, cls);
    std::set<uint32_t> buckets;
    for (uint32_t id : members) {
      auto found = map.bucket_of.find(id);
      if (found != map.bucket_of.end()) buckets.insert(found->second);
    }
    bool linked = !buckets.empty() && map.linked[*buckets.begin()];
    bool whole = members.size() == kBucketEntries && buckets.size() == 1 && !linked;
    bench.note("class " + std::to_string(cls) + ": " + std::to_string(members.size()) + " strings on the hit window in " +
               std::to_string(buckets.size()) + " bucket(s)" +
               (buckets.size() == 1 ? ", bucket " + std::to_string(*buckets.begin()) +
                                          (linked ? " linked" : " without a link")
                                    : std::string()));
    if (!whole) throw TestFailure("the table builder did not place the class " + std::to_string(cls) +
                                  " group of five in one bucket without a link");
  }
}

// Segments of a few flows carrying only the fill byte, so every offset of every class hits
void all_hits(Bench& bench, HitGroups shape, int frames) {
  TestClock timer;
  uint8_t fill = static_cast<uint8_t>(bench.draw());
  thr::RuleSet set = all_hits_set(bench, fill, shape);
  thr::BuiltTables built = build_with_seed(bench, set, bench.table_seed);
  if (shape == HitGroups::kNested) check_hit_buckets(bench, set, built, fill);
  full_rate_bring_up(bench, built.image, kContextBase, true);
  std::vector<Flow> flows = make_flows(bench, 4, kFlowNet);

  // Every Bloom-class string of the fill byte has one event in every packet
  uint64_t fill_strings = 0;
  for (size_t index = 0; index < set.strings.size(); ++index) {
    if (string_class(bench, built, index) >= 0 && all_fill(set.strings[index].bytes, fill)) ++fill_strings;
  }

  // Warm the flows with the fill byte so that the tails carry it too
  for (Flow& flow : flows) bench.send(flow.segment(std::vector<uint8_t>(100, fill)));
  drain_reporting(bench);
  std::vector<size_t> tail_length(flows.size(), 63);
  uint64_t rules_before = bench.totals().rules;
  uint64_t packets_before = bench.totals().packets;
  uint64_t events_before = bench.totals().bloom_events;
  std::array<uint64_t, 3> candidates_before = candidate_counts(bench);
  uint64_t confirmed_before = bench.read_counter(THR_CNT_CONFIRMED);

  // Frames back to back. Chains cost each candidate up to eight lane cycles, so their
  // frames are kept short enough that one verdict comes well inside the watchdog.
  const size_t frame_length = shape == HitGroups::kChains ? 512 : 1514;
  const size_t payload = frame_length - kHeaderBytes;
  uint64_t bytes = 0;
  std::array<uint64_t, 3> offsets{};
  for (int i = 0; i < frames; ++i) {
    size_t flow = static_cast<size_t>(i) % flows.size();
    bench.send(flows[flow].segment(std::vector<uint8_t>(payload, fill)));
    bytes += frame_length;

    // Count the windows of the payload and those starting in the tail that can reach it
    for (int cls = 0; cls < 3; ++cls) {
      offsets[cls] += payload - kWindow[cls] + 1 + std::min<size_t>(tail_length[flow], kMaxLength[cls] - 1);
    }
    tail_length[flow] = std::min<size_t>(63, tail_length[flow] + payload);
  }
  bench.note(std::to_string(frames) + " frames of byte " + hex(fill) + ", " + std::to_string(set.strings.size()) +
             " strings, " + std::to_string(set.rules.size()) + " rules");
  uint64_t cycles = run_to_egress(bench);
  double gbps = static_cast<double>(bytes) * 8 * kClockGhz / static_cast<double>(cycles);
  double share = gbps / line_rate_gbps(bench);
  double payload_beats = static_cast<double>(bytes) / bench.build().beat_bytes;
  std::array<uint64_t, 3> candidates = candidate_counts(bench);
  for (int cls = 0; cls < 3; ++cls) candidates[cls] -= candidates_before[cls];
  uint64_t confirmed = bench.read_counter(THR_CNT_CONFIRMED) - confirmed_before;
  uint64_t events = bench.totals().bloom_events - events_before;
  uint64_t packets = bench.totals().packets - packets_before;
  figure(bench, std::string(hit_groups_text(shape)) + " on the hit windows: " + fixed(100 * share, 2) +
                    "% of line rate (target above 4%), " + fixed(gbps, 2) + " Gb/s, " +
                    fixed(cycles / payload_beats, 1) + " cycles per beat, " + std::to_string(bytes) + " bytes in " +
                    std::to_string(cycles) + " cycles");
  figure(bench, "candidates of classes 0, 1, 2: " + counts_text(candidates) + " over " + counts_text(offsets) +
                    " hitting offsets; " + std::to_string(confirmed) + " strings confirmed, " +
                    std::to_string(events) + " Bloom-class events and " +
                    std::to_string(bench.totals().rules - rules_before) + " rules in the model over " +
                    std::to_string(packets) + " packets, " + timer.text());
  bench.expect(share > 0.04, Target::kThroughput, "throughput " + fixed(100 * share, 2) + "% of line rate, target above 4%");
  bench.check(bench.totals().rules > rules_before, "no rule fired in the model");

  // A hitting window without a candidate could hide a string, so each class needs one per offset
  for (int cls = 0; cls < 3; ++cls) {
    bench.check(candidates[cls] >= offsets[cls], "class " + std::to_string(cls) + ": " +
                                                     std::to_string(candidates[cls]) + " candidates for " +
                                                     std::to_string(offsets[cls]) + " offsets that hit");
  }
  bench.check(events == fill_strings * packets, std::to_string(events) + " Bloom-class events in the model over " +
                                                    std::to_string(packets) + " packets, expected " +
                                                    std::to_string(fill_strings) + " a packet");
}

// Bloom candidates per offset and class on random payload with full tables
void bloom_rate(Bench& bench) {
  TestClock timer;
  full_rate_bring_up(bench, build_image(bench, full_set(bench, false)), kContextBase, false);
  std::array<uint64_t, 3> before = candidate_counts(bench);

  // Send at least a million offsets per class, every complete window of a payload being one
  const uint64_t target = 1000000;
  std::vector<Flow> flows = make_flows(bench, 16, kFlowNet);
  std::array<uint64_t, 3> offsets{};
  std::array<uint64_t, 3> hits{};
  size_t frames = 0;
  while (offsets[2] < target + target / 20) {
    size_t length = 64 + bench.draw() % (9000 - 64 + 1);
    std::vector<uint8_t> payload = random_bytes(bench, length - kHeaderBytes);
    bench.send(flows[frames % flows.size()].segment(payload));
    for (int cls = 0; cls < 3; ++cls) {
      if (payload.size() >= static_cast<size_t>(kWindow[cls])) offsets[cls] += payload.size() - kWindow[cls] + 1;
      hits[cls] += bench.model().bloom_hits(payload, cls);
    }
    ++frames;
  }
  bench.note(std::to_string(frames) + " frames queued");
  drain_reporting(bench);

  // Every window whose four Bloom bits are set must become a candidate, and the rate must stay under the bound
  const double bound = 1.5 / 4096.0;
  for (uint32_t cls = 0; cls < 3; ++cls) {
    uint64_t candidates = bench.read_counter(THR_CNT_CANDIDATES(cls)) - before[cls];
    double rate = static_cast<double>(candidates) / static_cast<double>(offsets[cls]);
    char text[240];
    std::snprintf(text, sizeof text,
                  "class %u: %llu candidates over %llu offsets, %.3g per offset (bound %.3g), %llu windows hit "
                  "in the model's tables",
                  cls, static_cast<unsigned long long>(candidates), static_cast<unsigned long long>(offsets[cls]), rate,
                  bound, static_cast<unsigned long long>(hits[cls]));
    figure(bench, text);
    bench.expect(rate <= bound, Target::kCandidates, std::string("class ") + std::to_string(cls) + " candidate rate above the bound: " + text);
    bench.check(candidates >= hits[cls], std::string("class ") + std::to_string(cls) +
                                             " passed fewer candidates than windows hit: " + text);
    bench.check(hits[cls] > 0, std::string("class ") + std::to_string(cls) + " had no window hit in the model");
  }
  figure(bench, std::to_string(frames) + " frames, " + timer.text());
}

}  // namespace

void test_perf_full_tables(Bench& bench) { full_rate_runs(bench, false); }

void test_perf_short_bytes(Bench& bench) { full_rate_runs(bench, true); }

void test_perf_context_miss(Bench& bench) { context_miss_runs(bench); }

void test_perf_all_hits(Bench& bench) { all_hits(bench, HitGroups::kFour, bench.build().small ? 10 : 16); }

void test_perf_all_hits_chain(Bench& bench) { all_hits(bench, HitGroups::kChains, bench.build().small ? 8 : 12); }

void test_perf_all_hits_nested(Bench& bench) { all_hits(bench, HitGroups::kNested, bench.build().small ? 10 : 16); }

void test_perf_bloom_rate(Bench& bench) { bloom_rate(bench); }

}  // namespace thr_tb
