// Top-level performance tests

#include <algorithm>
#include <chrono>
#include <ctime>
#include <cstdio>
#include <numeric>

#include "Vthr_top.h"
#include "thr_tb.h"

namespace thr_tb {

namespace {

constexpr uint64_t kContextBase = 0x0000006c00000000ull;
constexpr uint64_t kWarmupCycles = 100;
constexpr int kHeaderBytes = 54;
constexpr double kClockGhz = 0.425;
constexpr int kWindow[3] = {4, 8, 16};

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

// Line rate of the port each build serves
double line_rate_gbps(const Bench& bench) { return bench.build().small ? 50.0 : 100.0; }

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

// Reset, context region, tables, swap and control
void perf_bring_up(Bench& bench, const thr::TableImage& image, bool flow) {
  bench.reset();
  bench.reg_write(THR_REG_CTX_BASE_LO, static_cast<uint32_t>(kContextBase));
  bench.reg_write(THR_REG_CTX_BASE_HI, static_cast<uint32_t>(kContextBase >> 32));
  bench.memory().set_region(kContextBase);
  bench.load_tables(image);
  bench.swap();
  bench.set_ctrl(true, flow);
  bench.egress_ready = Readiness{};
  bench.match_ready = Readiness{};
  bench.ingress_gap_percent = 0;
  bench.note("tables loaded, generation " + std::to_string(bench.model().gen_number()));
}

thr::TableImage perf_image(Bench& bench, const thr::RuleSet& set) {
  std::mt19937_64 rng(bench.table_seed);
  thr::BuiltTables built = thr::build_tables(bench.build(), set, rng);
  if (!built.ok) throw TestFailure("table builder refused the rule set: " + built.error);
  return built.image;
}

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

// TCP flows with distinct context indexes
struct Flow {
  std::array<uint8_t, 4> src{};
  std::array<uint8_t, 4> dst{};
  uint16_t src_port = 0;
  uint16_t dst_port = 0;
  uint32_t seq = 0;
};

std::vector<Flow> make_flows(Bench& bench, size_t count) {
  const uint32_t mask = (1u << bench.build().flow_index_w) - 1;
  std::set<uint32_t> indexes;
  std::vector<Flow> flows;
  while (flows.size() < count) {
    Flow flow;
    uint64_t draw = bench.draw();
    flow.src = {10, static_cast<uint8_t>(draw), static_cast<uint8_t>(draw >> 8), static_cast<uint8_t>(draw >> 16)};
    flow.dst = {172, 16, static_cast<uint8_t>(draw >> 24), static_cast<uint8_t>(draw >> 32)};
    flow.src_port = static_cast<uint16_t>(1024 + (draw >> 40) % 60000);
    flow.dst_port = (draw >> 60) & 1 ? 443 : 80;
    flow.seq = static_cast<uint32_t>(bench.draw());

    // Keep the flow only when its context index is new
    thr::HeaderFields header;
    header.ip_valid = true;
    header.l4_valid = true;
    header.tcp = true;
    header.protocol = 6;
    header.src_addr[10] = header.src_addr[11] = 0xff;
    header.dst_addr[10] = header.dst_addr[11] = 0xff;
    std::copy(flow.src.begin(), flow.src.end(), header.src_addr.begin() + 12);
    std::copy(flow.dst.begin(), flow.dst.end(), header.dst_addr.begin() + 12);
    header.src_port = flow.src_port;
    header.dst_port = flow.dst_port;
    if (!indexes.insert(thr::flow_crc32(header) & mask).second) continue;
    flows.push_back(flow);
  }
  return flows;
}

std::vector<uint8_t> random_payload(Bench& bench, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (auto& byte : bytes) byte = static_cast<uint8_t>(bench.draw());
  return bytes;
}

// Next in-order segment of a flow
Frame segment(Flow& flow, const std::vector<uint8_t>& payload, size_t flow_number) {
  Frame frame = tcp_frame(flow.src, flow.dst, flow.src_port, flow.dst_port, flow.seq, 0x18, payload);
  flow.seq += static_cast<uint32_t>(payload.size());
  frame.summary = "flow " + std::to_string(flow_number) + " segment of " + std::to_string(payload.size()) + " bytes";
  return frame;
}

// Ingress figures of one run sent back to back
struct RunFigures {
  uint64_t beats = 0;           // after warm-up
  uint64_t cycles = 0;          // after warm-up
  uint64_t stalls = 0;          // after warm-up
  uint64_t warmup_stalls = 0;
  uint64_t first_stall = 0;     // cycle of the first stall after warm-up
};

// Run until every queued frame has entered, counting stalls once warm-up is over
RunFigures run_ingress(Bench& bench, uint64_t warmup) {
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

// Report a run's stalls and fail on any after warm-up
void judge_run(Bench& bench, const std::string& run, const RunFigures& figures) {
  double rate = figures.cycles ? static_cast<double>(figures.beats) / figures.cycles : 0.0;
  figure(bench, run + ": " + std::to_string(figures.stalls) + " ingress stall cycles after warm-up (target 0), " +
                    std::to_string(figures.beats) + " beats in " + std::to_string(figures.cycles) + " cycles, " +
                    fixed(rate, 3) + " beats per cycle, " + std::to_string(figures.warmup_stalls) +
                    " stalls in the first " + std::to_string(kWarmupCycles) + " cycles");
  bench.check(figures.stalls == 0, run + ": ingress stalled " + std::to_string(figures.stalls) +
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
  perf_bring_up(bench, perf_image(bench, full_set(bench, one_byte_short)), true);
  const size_t flow_count = static_cast<size_t>(build.cache_entries);
  std::vector<Flow> flows = make_flows(bench, flow_count);

  // Warm every flow so that its context is cached
  bench.note("warming " + std::to_string(flow_count) + " flows");
  for (size_t i = 0; i < flows.size(); ++i) bench.send(segment(flows[i], random_payload(bench, 10), i));
  drain_reporting(bench);
  uint64_t misses_before = bench.read_counter(THR_CNT_CACHE_MISSES);
  uint64_t hits_before = bench.read_counter(THR_CNT_CACHE_HITS);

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
      size_t flow = order[next_flow++ % order.size()];
      bench.send(segment(flows[flow], random_payload(bench, length - kHeaderBytes), flow));
      bytes += length;
      ++frames;
    }
    bench.note(run.name + ": " + std::to_string(frames) + " frames, " + std::to_string(bytes) + " bytes over " +
               std::to_string(std::min(frames, flows.size())) + " flows");
    int errors = bench.errors();
    RunFigures figures = run_ingress(bench, kWarmupCycles);
    judge_run(bench, run.name, figures);
    drain_reporting(bench);
    if (bench.errors() > errors) ++failed_runs;
  }

  // Count lookups over the runs
  uint64_t misses = bench.read_counter(THR_CNT_CACHE_MISSES) - misses_before;
  uint64_t hits = bench.read_counter(THR_CNT_CACHE_HITS) - hits_before;
  figure(bench, std::to_string(hits) + " cache hits and " + std::to_string(misses) + " misses over the runs, " +
                    std::to_string(failed_runs) + " of " + std::to_string(length_runs().size()) + " runs failed, " +
                    timer.text());
  // Rules of random classes may never fire, so the string events measure the load
  bench.check(bench.totals().short_events + bench.totals().bloom_events > 0,
              "no string event in the model, so the correlator saw no load");
}

// Every context missing: flows touched in the same order pass after pass, twice as many as the cache holds
void context_miss_runs(Bench& bench) {
  TestClock timer;
  const thr::Build& build = bench.build();
  perf_bring_up(bench, perf_image(bench, full_set(bench, false)), true);
  bench.memory().config().read_latency = 100;
  const size_t flow_count = 2 * static_cast<size_t>(build.cache_entries);
  std::vector<Flow> flows = make_flows(bench, flow_count);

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
      bench.send(segment(flows[i], random_payload(bench, length - kHeaderBytes), i));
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
constexpr size_t kBucketEntries = 5;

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
  const int max_length[3] = {7, 15, 64};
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
      uint32_t id = built.string_ids[index];
      if (id / static_cast<uint32_t>(bench.build().class_strings) != static_cast<uint32_t>(cls)) continue;
      if (all_fill(std::vector<uint8_t>(bytes.begin(), bytes.begin() + kWindow[cls]), fill)) members.insert(id);
    }

    // Find the buckets that hold the group and the links out of them
    const uint32_t id_mask = 0xFFF;
    std::set<uint32_t> buckets;
    std::map<uint32_t, bool> linked;
    for (const thr::TableEntry& entry : built.image) {
      if (entry.table == thr::kTableSigBase + cls && (entry.words[0] & 1) &&
          members.count((entry.words[0] >> 16) & id_mask)) {
        buckets.insert(entry.index / kBucketEntries);
      }
      if (entry.table == thr::kTableLinkBase + cls) linked[entry.index] = entry.words[0] >> 31;
    }
    bool whole = members.size() == kBucketEntries && buckets.size() == 1 && !linked[*buckets.begin()];
    bench.note("class " + std::to_string(cls) + ": " + std::to_string(members.size()) + " strings on the hit window in " +
               std::to_string(buckets.size()) + " bucket(s)" +
               (buckets.size() == 1 ? ", bucket " + std::to_string(*buckets.begin()) +
                                          (linked[*buckets.begin()] ? " linked" : " without a link")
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
  std::mt19937_64 table_rng(bench.table_seed);
  thr::BuiltTables built = thr::build_tables(bench.build(), set, table_rng);
  if (!built.ok) throw TestFailure("table builder refused the rule set: " + built.error);
  if (shape == HitGroups::kNested) check_hit_buckets(bench, set, built, fill);
  perf_bring_up(bench, built.image, true);
  std::vector<Flow> flows = make_flows(bench, 4);

  // Warm the flows with the fill byte so that the tails carry it too
  for (size_t i = 0; i < flows.size(); ++i) {
    bench.send(segment(flows[i], std::vector<uint8_t>(100, fill), i));
  }
  drain_reporting(bench);
  uint64_t rules_before = bench.totals().rules;
  uint64_t packets_before = bench.totals().packets;
  uint64_t events_before = bench.totals().bloom_events;
  std::array<uint64_t, 3> candidates_before{};
  for (uint32_t cls = 0; cls < 3; ++cls) candidates_before[cls] = bench.read_counter(THR_CNT_CANDIDATES(cls));
  uint64_t confirmed_before = bench.read_counter(THR_CNT_CONFIRMED);

  // Frames back to back. Chains cost each candidate up to eight lane cycles, so their
  // frames are kept short enough that one verdict comes well inside the watchdog.
  const size_t frame_length = shape == HitGroups::kChains ? 512 : 1514;
  uint64_t bytes = 0;
  for (int i = 0; i < frames; ++i) {
    size_t flow = static_cast<size_t>(i) % flows.size();
    bench.send(segment(flows[flow], std::vector<uint8_t>(frame_length - kHeaderBytes, fill), flow));
    bytes += frame_length;
  }
  bench.note(std::to_string(frames) + " frames of byte " + hex(fill) + ", " + std::to_string(set.strings.size()) +
             " strings, " + std::to_string(set.rules.size()) + " rules");
  uint64_t first = 0;
  uint64_t beats = bench.ingress_beats;
  while (bench.outstanding()) {
    bench.tick();
    if (!first && bench.ingress_beats > beats) first = bench.cycle();
  }
  bench.drain();
  uint64_t cycles = bench.last_egress_cycle - first + 1;
  double gbps = static_cast<double>(bytes) * 8 * kClockGhz / static_cast<double>(cycles);
  double share = gbps / line_rate_gbps(bench);
  double payload_beats = static_cast<double>(bytes) / bench.build().beat_bytes;
  std::string candidates;
  for (uint32_t cls = 0; cls < 3; ++cls) {
    candidates += (cls ? ", " : "") +
                  std::to_string(bench.read_counter(THR_CNT_CANDIDATES(cls)) - candidates_before[cls]);
  }
  uint64_t confirmed = bench.read_counter(THR_CNT_CONFIRMED) - confirmed_before;
  uint64_t events = bench.totals().bloom_events - events_before;
  uint64_t packets = bench.totals().packets - packets_before;
  figure(bench, std::string(hit_groups_text(shape)) + " on the hit windows: " + fixed(100 * share, 2) +
                    "% of line rate (target above 4%), " + fixed(gbps, 2) + " Gb/s, " +
                    fixed(cycles / payload_beats, 1) + " cycles per beat, " + std::to_string(bytes) + " bytes in " +
                    std::to_string(cycles) + " cycles");
  figure(bench, "candidates of classes 0, 1, 2: " + candidates + "; " + std::to_string(confirmed) +
                    " strings confirmed, " + std::to_string(events) + " Bloom-class events and " +
                    std::to_string(bench.totals().rules - rules_before) + " rules in the model over " +
                    std::to_string(packets) + " packets, " + timer.text());
  bench.check(share > 0.04, "throughput " + fixed(100 * share, 2) + "% of line rate, target above 4%");
  bench.check(bench.totals().rules > rules_before, "no rule fired in the model");

  // Every packet must see each nested string of the hit windows, four in class 0 and five in the others
  if (shape == HitGroups::kNested) {
    const uint64_t nested = 4 + 5 + 5;
    bench.check(events == nested * packets, std::to_string(events) + " Bloom-class events in the model over " +
                                                std::to_string(packets) + " packets, expected " +
                                                std::to_string(nested) + " a packet");
  }
}

// Bloom candidates per offset and class on random payload with full tables
void bloom_rate(Bench& bench) {
  TestClock timer;
  perf_bring_up(bench, perf_image(bench, full_set(bench, false)), false);
  std::array<uint64_t, 3> before{};
  for (uint32_t cls = 0; cls < 3; ++cls) before[cls] = bench.read_counter(THR_CNT_CANDIDATES(cls));

  // Send at least a million offsets per class, every complete window of a payload being one
  const uint64_t target = 1000000;
  std::vector<Flow> flows = make_flows(bench, 16);
  std::array<uint64_t, 3> offsets{};
  size_t frames = 0;
  while (offsets[2] < target + target / 20) {
    size_t length = 64 + bench.draw() % (9000 - 64 + 1);
    size_t payload = length - kHeaderBytes;
    size_t flow = frames % flows.size();
    bench.send(segment(flows[flow], random_payload(bench, payload), flow));
    for (int cls = 0; cls < 3; ++cls) {
      if (payload >= static_cast<size_t>(kWindow[cls])) offsets[cls] += payload - kWindow[cls] + 1;
    }
    ++frames;
  }
  bench.note(std::to_string(frames) + " frames queued");
  drain_reporting(bench);

  const double bound = 1.5 / 4096.0;
  for (uint32_t cls = 0; cls < 3; ++cls) {
    uint64_t candidates = bench.read_counter(THR_CNT_CANDIDATES(cls)) - before[cls];
    double rate = static_cast<double>(candidates) / static_cast<double>(offsets[cls]);
    char text[200];
    std::snprintf(text, sizeof text,
                  "class %u: %llu candidates over %llu offsets, %.3g per offset (bound %.3g)", cls,
                  static_cast<unsigned long long>(candidates), static_cast<unsigned long long>(offsets[cls]), rate,
                  bound);
    figure(bench, text);
    bench.check(rate <= bound, std::string("class ") + std::to_string(cls) + " candidate rate above the bound: " + text);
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
