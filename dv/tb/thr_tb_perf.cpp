// Top-level performance tests

#include <algorithm>
#include <cstdio>
#include <numeric>

#include "Vthr_top.h"
#include "thr_tb.h"
#include "thr_tb_traffic.h"

namespace thr_tb {

// The short strings are the last ones the set draws, and the one-byte variant swaps only them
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

namespace {

constexpr uint64_t kContextBase = 0x0000006c00000000ull;
constexpr uint8_t kFlowNet = 16;

// Report a run's stalls and, where the rate is required, fail on any after warm-up
void judge_run(Bench& bench, const std::string& run, const RunFigures& figures, bool required) {
  double rate = figures.cycles ? static_cast<double>(figures.beats) / figures.cycles : 0.0;
  figure(bench, run + ": " + std::to_string(figures.stalls) + " ingress stall cycles after warm-up (target 0), " +
                    std::to_string(figures.beats) + " beats in " + std::to_string(figures.cycles) + " cycles, " +
                    fixed(rate, 3) + " beats per cycle, " + std::to_string(figures.warmup_stalls) +
                    " stalls in the first " + std::to_string(kWarmupCycles) + " cycles" +
                    (required ? "" : ", rate reported only"));
  bench.expect(!required || figures.stalls == 0, Target::kStalls, run + ": ingress stalled " + std::to_string(figures.stalls) +
                                       " cycles after warm-up, first at cycle " + std::to_string(figures.first_stall));
  bench.check(figures.cycles > 0 && figures.beats > 0, run + ": no beats measured after warm-up");
}

// Frame lengths of the full-rate runs
struct LengthRun {
  std::string name;
  int fixed_length;    // zero for random lengths
  uint64_t bytes = 0;  // zero for the bytes of every run of the set
};

const std::vector<LengthRun>& length_runs() {
  static const std::vector<LengthRun> runs = {
      {"64-byte frames", 64},     {"128-byte frames", 128},     {"256-byte frames", 256},
      {"512-byte frames", 512},   {"1,514-byte frames", 1514},  {"9,000-byte frames", 9000},
      {"random 64 to 9,000-byte frames", 0},
  };
  return runs;
}

// What a set of full-rate runs sends, each run about the same number of bytes
struct RateRuns {
  std::string tables;  // names the tables in each run's figures
  std::vector<LengthRun> lengths = length_runs();
  uint64_t run_bytes = 128 * 1024;
  bool varied_headers = false;  // VLAN tags and IP and TCP options on every other flow
  bool planted = true;          // a last run with the strings of one rule in every frame
  bool rate_required = true;    // false for tables beyond the bank limit, whose rate is only reported
};

// Figures of one measured run
struct RunResult {
  std::string name;
  RunFigures figures;
};

// Give every other flow one or two VLAN tags, IP options or TCP options, so that the plain
// flows still fit in the shortest frames
void vary_headers(Bench& bench, std::vector<Flow>& flows) {
  for (size_t i = 1; i < flows.size(); i += 2) {
    HeaderShape& shape = flows[i].shape;
    do {
      shape.tags = static_cast<int>(bench.draw() % 3);
      shape.ip_option_words = bench.draw() % 2 ? 0 : 1 + static_cast<int>(bench.draw() % 10);
      shape.tcp_option_words = bench.draw() % 2 ? 0 : 1 + static_cast<int>(bench.draw() % 10);
    } while (shape.tags + shape.ip_option_words + shape.tcp_option_words == 0);
  }
}

// Full-rate runs on the given tables, with active flows warm in the cache, one run per frame length
std::vector<RunResult> full_rate_runs(Bench& bench, const thr::RuleSet& set, const thr::TableImage& image,
                                      const RateRuns& runs) {
  TestClock timer;
  const thr::Build& build = bench.build();
  full_rate_bring_up(bench, image, kContextBase, true);
  const size_t flow_count = static_cast<size_t>(build.cache_entries);
  std::vector<Flow> flows = make_flows(bench, flow_count, kFlowNet);
  if (runs.varied_headers) vary_headers(bench, flows);
  const std::string prefix = runs.tables.empty() ? std::string() : runs.tables + ", ";

  // Warm every flow so that its context is cached
  bench.note("warming " + std::to_string(flow_count) + " flows");
  for (Flow& flow : flows) bench.send(flow.segment(random_bytes(bench, 10)));
  drain_reporting(bench);
  uint64_t misses_before = bench.read_counter(THR_CNT_CACHE_MISSES);
  uint64_t hits_before = bench.read_counter(THR_CNT_CACHE_HITS);
  uint64_t rules_before = bench.totals().rules;

  // Flows in a shuffled order, skipping those whose headers leave no payload in the frame
  std::vector<size_t> order(flows.size());
  std::iota(order.begin(), order.end(), 0);
  size_t next_flow = 0;
  auto next = [&](size_t length) -> Flow& {
    while (true) {
      Flow& flow = flows[order[next_flow++ % order.size()]];
      if (static_cast<size_t>(flow.header_bytes()) < length) return flow;
    }
  };

  // Same bytes per run whatever the frame length
  std::vector<RunResult> results;
  uint64_t failed_runs = 0;
  for (const LengthRun& run : runs.lengths) {
    std::shuffle(order.begin(), order.end(), bench.rng());
    uint64_t bytes = 0;
    size_t frames = 0;
    std::set<uint32_t> used;
    while (bytes < (run.bytes ? run.bytes : runs.run_bytes)) {
      size_t length = run.fixed_length ? static_cast<size_t>(run.fixed_length) : 64 + bench.draw() % (9000 - 64 + 1);
      Flow& flow = next(length);
      bench.send(flow.segment(random_bytes(bench, length - flow.header_bytes())));
      used.insert(flow.index);
      bytes += length;
      ++frames;
    }
    bench.note(prefix + run.name + ": " + std::to_string(frames) + " frames, " + std::to_string(bytes) +
               " bytes over " + std::to_string(used.size()) + " flows");
    int failures = bench.failures();
    RunFigures figures = run_ingress(bench, kWarmupCycles);
    judge_run(bench, prefix + run.name, figures, runs.rate_required);
    drain_reporting(bench);
    if (bench.failures() > failures) ++failed_runs;
    results.push_back({prefix + run.name, figures});
  }

  // Count lookups over the runs
  uint64_t misses = bench.read_counter(THR_CNT_CACHE_MISSES) - misses_before;
  uint64_t hits = bench.read_counter(THR_CNT_CACHE_HITS) - hits_before;
  figure(bench, prefix + std::to_string(hits) + " cache hits and " + std::to_string(misses) +
                    " misses over the runs, " + std::to_string(bench.totals().rules - rules_before) +
                    " rules fired in the model, " + std::to_string(failed_runs) + " of " +
                    std::to_string(runs.lengths.size()) + " runs failed");

  // Random payload fires almost no rule of full tables, so a last run plants the strings of one
  // random rule in every frame. Its stalls are only reported, since it is not the random-payload case.
  if (runs.planted) {
    rules_before = bench.totals().rules;
    uint64_t bytes = 0;
    size_t frames = 0;
    while (bytes < 32 * 1024) {
      size_t length = 512 + bench.draw() % (1514 - 512 + 1);
      Flow& flow = next(length);
      std::vector<uint8_t> payload = random_bytes(bench, length - flow.header_bytes());
      const thr::RuleSpec& rule = set.rules[bench.draw() % set.rules.size()];
      std::vector<uint8_t> planted;
      for (const thr::SlotSpec& slot : rule.slots) {
        const std::vector<uint8_t>& string = set.strings[slot.string_index].bytes;
        planted.insert(planted.end(), string.begin(), string.end());
      }
      size_t at = bench.draw() % (payload.size() - planted.size() + 1);
      std::copy(planted.begin(), planted.end(), payload.begin() + static_cast<std::ptrdiff_t>(at));
      bench.send(flow.segment(payload));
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
  }

  // Rules of random classes may never fire, so the string events measure the load
  bench.check(bench.totals().short_events + bench.totals().bloom_events > 0,
              "no string event in the model, so the correlator saw no load");
  return results;
}

std::vector<RunResult> full_rate_runs(Bench& bench, const thr::RuleSet& set, const RateRuns& runs) {
  return full_rate_runs(bench, set, build_image(bench, set), runs);
}

// Tables of one-byte short strings

// (rule, slot) pairs per string of full tables, and slots per rule on average
constexpr double kPairsPerString = 3.27;
constexpr double kSlotsPerRule = 2.5;
constexpr size_t kSameBankPairs = 19;

// Beats measured in each run of the one-byte tables, more for short frames, whose headers make
// the demand peak, so that a slow steady rate shows
constexpr uint64_t kShortFrameBeats = 4000;
constexpr uint64_t kLongFrameBeats = 2000;

size_t one_byte_slots(const thr::RuleSet& set, const thr::RuleSpec& rule) {
  return static_cast<size_t>(std::count_if(rule.slots.begin(), rule.slots.end(), [&](const thr::SlotSpec& slot) {
    return set.strings[slot.string_index].bytes.size() == 1;
  }));
}

// Spread the rule IDs at random over the whole range. With a modulus, exactly 19 (rule, slot) pairs
// that name one-byte strings go on IDs of one residue, which is returned, and no other rule takes it.
uint32_t spread_rule_ids(Bench& bench, thr::RuleSet& set, uint32_t modulus) {
  std::vector<uint32_t> ids(static_cast<size_t>(bench.build().rules));
  std::iota(ids.begin(), ids.end(), 0);
  std::shuffle(ids.begin(), ids.end(), bench.rng());
  if (modulus == 0) {
    for (size_t i = 0; i < set.rules.size(); ++i) set.rules[i].rule_id = ids[i];
    return 0;
  }
  uint32_t residue = static_cast<uint32_t>(bench.draw() % modulus);
  std::vector<uint32_t> same, other;
  for (uint32_t id : ids) (id % modulus == residue ? same : other).push_back(id);

  // Take rules with more one-byte slots first, because the small build has only 16 IDs of one
  // residue mod 64
  std::vector<size_t> order(set.rules.size());
  std::iota(order.begin(), order.end(), 0);
  std::shuffle(order.begin(), order.end(), bench.rng());
  std::stable_sort(order.begin(), order.end(), [&](size_t a, size_t b) {
    return one_byte_slots(set, set.rules[a]) > one_byte_slots(set, set.rules[b]);
  });
  size_t placed = 0;
  size_t next_same = 0;
  size_t next_other = 0;
  for (size_t rule : order) {
    size_t count = one_byte_slots(set, set.rules[rule]);
    if (count > 0 && placed + count <= kSameBankPairs && next_same < same.size()) {
      set.rules[rule].rule_id = same[next_same++];
      placed += count;
    } else {
      set.rules[rule].rule_id = other[next_other++];
    }
  }
  if (placed != kSameBankPairs) {
    throw TestFailure("only " + std::to_string(placed) + " one-byte pairs fit on rule IDs of one residue mod " +
                      std::to_string(modulus));
  }
  return residue;
}

// Bloom strings and classifier tables that every one-byte table of a test shares, so that each
// load rewrites mainly the short table and the rules. Each Bloom class holds as many strings as
// the short table.
thr::RuleSet one_byte_base(Bench& bench) {
  const thr::Build& build = bench.build();
  thr::RuleSetShape shape;
  shape.bloom_strings = build.short_entries;
  shape.short_strings = build.short_entries;
  shape.short_max_length = 1;
  shape.rules = 0;
  return thr::random_rule_set(build, shape, bench.rng());
}

// Distinct one-byte strings in the short table and rules of random strings, as many as give each
// string the (rule, slot) pairs of full tables on average
thr::RuleSet one_byte_set(Bench& bench, const thr::RuleSet& base, uint32_t modulus, uint32_t& residue) {
  const thr::Build& build = bench.build();
  const size_t shorts = static_cast<size_t>(build.short_entries);
  thr::RuleSet set = base;
  std::vector<uint8_t> bytes(256);
  std::iota(bytes.begin(), bytes.end(), 0);
  std::shuffle(bytes.begin(), bytes.end(), bench.rng());
  for (size_t i = 0; i < shorts; ++i) set.strings[set.strings.size() - shorts + i].bytes = {bytes[i]};
  int rules = static_cast<int>(kPairsPerString * static_cast<double>(set.strings.size()) / kSlotsPerRule);
  set.rules = thr::random_rules(build, set, rules, bench.rng());
  residue = spread_rule_ids(bench, set, modulus);
  return set;
}

// Pairs per string, and the most one-byte pairs that fall on one residue of the rule ID
std::string pairs_text(const thr::RuleSet& set, uint32_t modulus) {
  size_t pairs = 0;
  std::map<uint32_t, size_t> by_residue;
  for (const thr::RuleSpec& rule : set.rules) {
    pairs += rule.slots.size();
    by_residue[rule.rule_id % modulus] += one_byte_slots(set, rule);
  }
  size_t most = 0;
  for (const auto& item : by_residue) most = std::max(most, item.second);
  return fixed(static_cast<double>(pairs) / set.strings.size(), 2) + " (rule, slot) pairs per string, at most " +
         std::to_string(most) + " one-byte pairs on one residue mod " + std::to_string(modulus);
}

// Scoreboard bank whose rules take the crowded table's one-byte pairs in the forced placement
constexpr uint32_t kCrowdedBank = 16;

// Most one-byte pairs in one scoreboard bank at which the specification's line rate holds
size_t bank_limit(const thr::Build& build) { return build.small ? 26 : 13; }

// One-byte pairs that each scoreboard bank holds, from the rule lists and entries of a built image
std::vector<size_t> one_byte_bank_load(Bench& bench, const thr::RuleSet& set, const thr::BuiltTables& built) {
  const size_t banks = static_cast<size_t>(thr::scoreboard_banks(bench.build()));
  std::vector<size_t> load(banks, 0);
  ImageIndex image(built.image);
  for (size_t i = 0; i < set.strings.size(); ++i) {
    if (set.strings[i].bytes.size() != 1) continue;
    StringFields fields = string_fields(image, built.string_ids[i]);
    if (!fields.found) throw TestFailure("no short entry holds one-byte string " + std::to_string(i));
    for (const auto& pair : list_entries(image, fields.pointer, fields.count)) ++load[pair.first % banks];
  }
  return load;
}

// Report the busiest bank of a placement, and give the table builder's bound for its pairs
size_t report_bank_load(Bench& bench, const std::string& tables, const std::vector<size_t>& load, bool placed) {
  const size_t pairs = std::accumulate(load.begin(), load.end(), size_t{0});
  const size_t limit = (pairs < 4 ? 0 : (pairs - 4) / load.size()) + 4;
  const size_t busiest = static_cast<size_t>(std::max_element(load.begin(), load.end()) - load.begin());
  figure(bench, tables + ": busiest scoreboard bank " + std::to_string(busiest) + " with " +
                    std::to_string(load[busiest]) + " of " + std::to_string(pairs) + " one-byte pairs over " +
                    std::to_string(load.size()) + " banks" +
                    (placed ? " (builder bound " + std::to_string(limit) + ")" : std::string()));
  return limit;
}

// Several one-byte tables at line rate, among them one whose one-byte pairs crowd one residue of
// the rule ID mod 32 and one mod 64, each placed by the table builder. A last table forces the
// rules of the mod-64 residue into one bank, whose rate is required only within the bank limit.
void short_bytes_tables(Bench& bench) {
  TestClock timer;
  const thr::Build& build = bench.build();
  std::vector<uint32_t> moduli(build.small ? 2 : 6, 0);
  moduli.push_back(32);
  moduli.push_back(64);

  RateRuns runs;
  const uint64_t short_run = (kShortFrameBeats + kWarmupCycles) * static_cast<uint64_t>(build.beat_bytes);
  const uint64_t long_run = (kLongFrameBeats + kWarmupCycles) * static_cast<uint64_t>(build.beat_bytes);
  runs.lengths = {{"64-byte frames", 64, short_run},     {"128-byte frames", 128, short_run},
                  {"192-byte frames", 192, short_run},   {"256-byte frames", 256, short_run},
                  {"512-byte frames", 512, long_run},    {"1,514-byte frames", 1514, long_run},
                  {"9,000-byte frames", 9000, long_run}};
  runs.varied_headers = true;
  runs.planted = false;

  RunResult worst{"", {}};
  double worst_rate = 2.0;
  const thr::RuleSet base = one_byte_base(bench);
  thr::RuleSet crowded;
  uint32_t crowded_residue = 0;
  for (size_t table = 0; table < moduli.size(); ++table) {
    TestClock table_timer;
    uint32_t modulus = moduli[table];
    uint32_t residue = 0;
    thr::RuleSet set = one_byte_set(bench, base, modulus, residue);
    runs.tables = "table " + std::to_string(table + 1) +
                  (modulus ? ", IDs crowded mod " + std::to_string(modulus) : std::string(", random IDs"));
    figure(bench, runs.tables + ": " + std::to_string(set.strings.size()) + " strings, " +
                      std::to_string(set.rules.size()) + " rules, " + pairs_text(set, modulus ? modulus : 32));

    // Placement by the table builder
    thr::BuiltTables built = build_with_seed(bench, set, bench.table_seed);
    std::vector<size_t> load = one_byte_bank_load(bench, set, built);
    size_t limit = report_bank_load(bench, runs.tables, load, true);
    size_t most = *std::max_element(load.begin(), load.end());
    bench.check(most <= limit, runs.tables + ": the table builder put " + std::to_string(most) +
                                   " one-byte pairs in one bank, above its bound of " + std::to_string(limit));

    for (const RunResult& result : full_rate_runs(bench, set, built.image, runs)) {
      if (result.figures.rate() < worst_rate) {
        worst_rate = result.figures.rate();
        worst = result;
      }
    }
    bench.note(runs.tables + " done, " + table_timer.text());
    if (modulus == 64) {
      crowded = set;
      crowded_residue = residue;
    }
  }
  figure(bench, "slowest of " + std::to_string(moduli.size() * runs.lengths.size()) + " runs: " + worst.name + ", " +
                    fixed(worst_rate, 3) + " beats per cycle, " + std::to_string(worst.figures.stalls) +
                    " stall cycles in " + std::to_string(worst.figures.beats) + " beats, " + timer.text());

  // The crowded rules forced into consecutive rows of one bank, the others placed by the builder
  TestClock table_timer;
  const uint32_t banks = static_cast<uint32_t>(thr::scoreboard_banks(build));
  uint32_t row = 0;
  size_t forced_pairs = 0;
  for (thr::RuleSpec& rule : crowded.rules) {
    if (rule.rule_id % 64 != crowded_residue) continue;
    rule.entry = static_cast<int32_t>(kCrowdedBank + banks * row++);
    forced_pairs += one_byte_slots(crowded, rule);
  }
  runs.tables = "table " + std::to_string(moduli.size() + 1) + ", the rules of table " + std::to_string(moduli.size()) +
                " with " + std::to_string(forced_pairs) + " one-byte pairs forced into bank " +
                std::to_string(kCrowdedBank);
  runs.rate_required = forced_pairs <= bank_limit(build);
  thr::BuiltTables built = build_with_seed(bench, crowded, bench.table_seed);
  for (size_t i = 0; i < crowded.rules.size(); ++i) {
    const thr::RuleSpec& rule = crowded.rules[i];
    if (rule.entry >= 0 && built.rule_entries[i] != static_cast<uint32_t>(rule.entry)) {
      throw TestFailure("the table builder put rule " + std::to_string(rule.rule_id) + " in entry " +
                        std::to_string(built.rule_entries[i]) + ", not in its forced entry " +
                        std::to_string(rule.entry));
    }
  }
  std::vector<size_t> load = one_byte_bank_load(bench, crowded, built);
  report_bank_load(bench, runs.tables, load, false);
  bench.check(forced_pairs == kSameBankPairs && load[kCrowdedBank] >= forced_pairs,
              runs.tables + ": bank " + std::to_string(kCrowdedBank) + " holds " +
                  std::to_string(load[kCrowdedBank]) + " one-byte pairs, so the forced placement does not crowd it");
  RunResult slowest{"", {}};
  double slowest_rate = 2.0;
  for (const RunResult& result : full_rate_runs(bench, crowded, built.image, runs)) {
    if (result.figures.rate() < slowest_rate) {
      slowest_rate = result.figures.rate();
      slowest = result;
    }
  }
  figure(bench, "slowest run of the forced placement, " +
                    std::string(runs.rate_required ? "required" : "reported only") + " with " +
                    std::to_string(forced_pairs) + " one-byte pairs in one bank against a bank limit of " +
                    std::to_string(bank_limit(build)) + ": " + slowest.name + ", " +
                    fixed(slowest_rate, 3) + " beats per cycle, " + std::to_string(slowest.figures.stalls) +
                    " stall cycles in " + std::to_string(slowest.figures.beats) + " beats, " + table_timer.text());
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
    judge_run(bench, pass.name, figures, true);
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

void test_perf_full_tables(Bench& bench) { full_rate_runs(bench, full_set(bench, false), RateRuns{}); }

void test_perf_short_bytes(Bench& bench) { full_rate_runs(bench, full_set(bench, true), RateRuns{}); }

void test_perf_short_bytes_tables(Bench& bench) { short_bytes_tables(bench); }

void test_perf_context_miss(Bench& bench) { context_miss_runs(bench); }

void test_perf_all_hits(Bench& bench) { all_hits(bench, HitGroups::kFour, bench.build().small ? 10 : 16); }

void test_perf_all_hits_chain(Bench& bench) { all_hits(bench, HitGroups::kChains, bench.build().small ? 8 : 12); }

void test_perf_all_hits_nested(Bench& bench) { all_hits(bench, HitGroups::kNested, bench.build().small ? 10 : 16); }

void test_perf_bloom_rate(Bench& bench) { bloom_rate(bench); }

}  // namespace thr_tb
