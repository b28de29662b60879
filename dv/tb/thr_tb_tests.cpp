// Top-level tests

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <dirent.h>
#include <fstream>
#include <functional>
#include <sstream>

#include "thr_tb.h"

namespace thr_tb {

namespace {

const char* const kCasesDir = "dv/tests/cases";
constexpr uint64_t kContextBase = 0x0000004a12340000ull;

// Spec tables

struct TableSpec {
  uint8_t selector;
  int entries;
};

std::vector<TableSpec> table_specs(const thr::Build& build) {
  std::vector<TableSpec> specs = {
      {thr::kTableAddress, build.addr_entries},
      {thr::kTablePortRange, build.port_ranges},
      {thr::kTableClass, build.header_classes},
      {thr::kTableH3Seed, 896},
      {thr::kTableShort, build.short_entries},
  };
  for (int cls = 0; cls < 3; ++cls) {
    for (int hash = 0; hash < 4; ++hash) {
      specs.push_back({static_cast<uint8_t>(thr::kTableBloomBase + 4 * cls + hash), build.bloom_words()});
    }
  }
  for (int cls = 0; cls < 3; ++cls) {
    specs.push_back({static_cast<uint8_t>(thr::kTableDispBase + cls), build.buckets});
    specs.push_back({static_cast<uint8_t>(thr::kTableSigBase + cls), build.buckets * 4});
    specs.push_back({static_cast<uint8_t>(thr::kTableLinkBase + cls), build.buckets});
  }
  specs.push_back({thr::kTableString, build.strings()});
  specs.push_back({thr::kTableRuleList, build.rule_list_words});
  specs.push_back({thr::kTableRule, build.rules});
  return specs;
}

// Random entry with only the named fields set
thr::TableWords random_entry(const thr::Build& build, uint8_t selector, std::mt19937_64& rng) {
  thr::TableWords words{};
  auto draw = [&](uint32_t mask) { return static_cast<uint32_t>(rng()) & mask; };
  const uint32_t bounds = 0x3fff3fff;
  const uint32_t bucket_mask = (1u << build.bucket_w()) - 1;
  if (selector == thr::kTableAddress) {
    for (int w = 0; w < 4; ++w) words[w] = draw(~0u);
    words[4] = draw(0x800001ff);
  } else if (selector == thr::kTablePortRange) {
    words[0] = draw(~0u);
  } else if (selector == thr::kTableClass) {
    words[0] = draw(0xff0f);
    words[1] = draw(0x03ff03ff);
    words[2] = draw(0x03ff03ff);
    words[3] = draw(0xffff);
  } else if (selector == thr::kTableH3Seed) {
    words[0] = draw((1u << build.bloom_hash_w) - 1);
  } else if (selector == thr::kTableShort) {
    words[0] = draw(0x03ffffff);
    words[1] = draw(bounds);
  } else if (selector >= thr::kTableBloomBase && selector < thr::kTableBloomBase + 12) {
    words[0] = draw(~0u);
  } else if (selector >= thr::kTableDispBase && selector < thr::kTableDispBase + 3) {
    words[0] = draw(bucket_mask);
  } else if (selector >= thr::kTableSigBase && selector < thr::kTableSigBase + 3) {
    int cls = selector - thr::kTableSigBase;
    int low[] = {4, 8, 16}, high[] = {7, 15, 64}, kept[] = {7, 15, 64};
    int length = low[cls] + static_cast<int>(rng() % (high[cls] - low[cls] + 1));
    words[0] = draw(1) | static_cast<uint32_t>(length) << 1 | draw(0xfff) << 16;
    for (int b = 0; b < std::min(length, kept[cls]); ++b) {
      words[1 + b / 4] |= draw(0xff) << (8 * (b % 4));
    }
  } else if (selector >= thr::kTableLinkBase && selector < thr::kTableLinkBase + 3) {
    words[0] = draw(bucket_mask | 0x80000000u);
  } else if (selector == thr::kTableString) {
    words[0] = draw(0x1fff1fff);
    words[1] = draw(bounds);
  } else if (selector == thr::kTableRuleList) {
    words[0] = draw(0x3fff3fff);
    words[1] = draw(0x3fff3fff);
  } else if (selector == thr::kTableRule) {
    words[0] = draw(0xff1f);
    for (int w = 1; w <= 4; ++w) words[w] = draw(bounds);
  }
  return words;
}

std::string words_text(const thr::TableWords& words) {
  std::ostringstream text;
  int used = thr::kTableWords;
  while (used > 1 && words[used - 1] == 0) --used;
  for (int w = 0; w < used; ++w) text << (w ? " " : "") << hex(words[w]);
  return text.str();
}

// Rule set whose strings random payload practically never holds
thr::RuleSet quiet_rule_set(std::mt19937_64& rng) {
  thr::RuleSet set;
  for (int i = 0; i < 6; ++i) {
    thr::StringSpec string;
    string.bytes.resize(8 + rng() % 40);
    for (auto& byte : string.bytes) byte = static_cast<uint8_t>(rng());
    set.strings.push_back(string);
  }
  for (uint32_t id = 0; id < 3; ++id) {
    thr::RuleSpec rule{id * 7 + 1, 0, {}};
    rule.slots.push_back({2 * id});
    rule.slots.push_back({2 * id + 1});
    set.rules.push_back(rule);
  }
  set.classes.push_back(thr::ClassSpec{});
  return set;
}

// Every image of a run draws the same seeds, so that reloads rewrite only what differs
thr::TableImage build_image(Bench& bench, const thr::RuleSet& set) {
  std::mt19937_64 rng(bench.table_seed);
  thr::BuiltTables built = thr::build_tables(bench.build(), set, rng);
  if (!built.ok) throw TestFailure("table builder refused the rule set: " + built.error);
  return built.image;
}

// Reset, context region, tables, swap and control
void bring_up(Bench& bench, const thr::TableImage& image, bool inspect, bool flow) {
  bench.reset();
  bench.reg_write(kRegCtxBaseLo, static_cast<uint32_t>(kContextBase));
  bench.reg_write(kRegCtxBaseHi, static_cast<uint32_t>(kContextBase >> 32));
  bench.memory().set_region(kContextBase);
  bench.load_tables(image);
  bench.swap();
  bench.set_ctrl(inspect, flow);
  bench.note("tables loaded, generation " + std::to_string(bench.model().gen_number()));
}

void drain_with_progress(Bench& bench) {
  uint64_t start = bench.cycle();
  uint64_t next_report = start + 200000;
  while (bench.outstanding()) {
    bench.tick();
    if (bench.cycle() >= next_report) {
      bench.note(std::to_string(bench.egress_packets) + " of " +
                 std::to_string(bench.ingress_packets()) + " packets out");
      next_report += 200000;
    }
  }
  bench.drain();
}

std::vector<std::string> list_cases(const std::string& suffix) {
  std::vector<std::string> names;
  if (DIR* dir = opendir(kCasesDir)) {
    while (dirent* item = readdir(dir)) {
      std::string name = item->d_name;
      if (name.size() > suffix.size() && name.compare(name.size() - suffix.size(), suffix.size(), suffix) == 0) {
        names.push_back(name);
      }
    }
    closedir(dir);
  }
  std::sort(names.begin(), names.end());
  return names;
}

// Frames that the case list marks with a MAC error, by pcap name
std::map<std::string, std::set<size_t>> mac_error_frames() {
  std::map<std::string, std::set<size_t>> marked;
  std::ifstream readme(std::string(kCasesDir) + "/README.rst");
  std::string line, file;
  bool in_section = false;
  while (std::getline(readme, line)) {
    if (line == "MAC errors") in_section = true;
    if (!in_section) continue;
    size_t quote = line.find("* - ``");
    if (quote != std::string::npos) {
      size_t end = line.find("``", quote + 6);
      file = line.substr(quote + 6, end - quote - 6);
      continue;
    }
    size_t dash = line.find("- ");
    if (file.empty() || dash == std::string::npos) continue;
    std::string list = line.substr(dash + 2);
    for (char& c : list) {
      if (c == ',') c = ' ';
    }
    std::istringstream numbers(list);
    size_t frame;
    while (numbers >> frame) marked[file].insert(frame);
    file.clear();
  }
  return marked;
}

// Frames of a case, with tuser set on every beat of a marked frame
std::vector<Frame> case_frames(Bench& bench, const std::string& pcap) {
  std::vector<std::vector<uint8_t>> raw;
  std::string error;
  if (!read_pcap(std::string(kCasesDir) + "/" + pcap, raw, error)) throw TestFailure(error);
  std::set<size_t> marked = mac_error_frames()[pcap];
  int beat_bytes = bench.build().beat_bytes;
  std::vector<Frame> frames;
  for (size_t i = 0; i < raw.size(); ++i) {
    Frame frame;
    frame.bytes = raw[i];
    frame.summary = pcap + " frame " + std::to_string(i);
    if (marked.count(i)) {
      frame.beat_errors.assign((frame.bytes.size() + beat_bytes - 1) / beat_bytes, 1);
      frame.summary += ", MAC error";
    }
    frames.push_back(frame);
  }
  for (size_t i : marked) {
    if (i >= raw.size()) throw TestFailure(pcap + " has no frame " + std::to_string(i) + " to mark");
  }
  return frames;
}

bool is_parser_case(const std::string& pcap) {
  return pcap.rfind("parse_", 0) == 0;
}

// Tests

void test_registers(Bench& bench) {
  const thr::Build& build = bench.build();
  bench.reset();
  struct Spec {
    uint16_t address;
    const char* name;
    char access;  // R read-only, W read-write, O write-only, C write-one-to-clear
    uint32_t reset;
    uint32_t mask;
  };
  uint32_t config = static_cast<uint32_t>(build.beat_bytes) | static_cast<uint32_t>(build.lanes) << 8 |
                    (build.small ? 1u << 16 : 0);
  std::vector<Spec> specs = {
      {kRegId, "ID", 'R', 0x54485231, 0},
      {kRegVersion, "VERSION", 'R', 0x00010000, 0},
      {kRegConfig, "CONFIG", 'R', config, 0},
      {kRegCtrl, "CTRL", 'W', 0, 0x3},
      {kRegCtxBaseLo, "CTX_BASE_LO", 'W', 0, 0xffffff80},
      {kRegCtxBaseHi, "CTX_BASE_HI", 'W', 0, 0xffffffff},
      {kRegGenCtrl, "GEN_CTRL", 'O', 0, 0},
      {kRegGenStatus, "GEN_STATUS", 'R', 0, 0},
      {kRegGenNumber, "GEN_NUMBER", 'R', 0, 0},
      {kRegErrStatus, "ERR_STATUS", 'C', 0, 0x1f},
      {kRegTableSel, "TABLE_SEL", 'W', 0, 0xff},
      {kRegTableIndex, "TABLE_INDEX", 'W', 0, 0xffff},
      {kRegTableCmd, "TABLE_CMD", 'O', 0, 0},
      {kRegTableStatus, "TABLE_STATUS", 'R', 0, 0},
  };
  for (int w = 0; w < thr::kTableWords; ++w) {
    specs.push_back({static_cast<uint16_t>(kRegTableData + 4 * w), "TABLE_DATA", 'W', 0, 0xffffffff});
  }
  auto name = [](const Spec& spec) { return std::string(spec.name) + " at " + hex(spec.address); };

  // Counters read zero after reset and refuse writes, reported once for the block
  bench.note("counters");
  std::string refused, nonzero, written;
  for (int i = 0; i < 2 * kCounters; ++i) {
    uint16_t address = static_cast<uint16_t>(kRegCounters + 4 * i);
    uint32_t value = 0;
    if (bench.read_register(address, value) != kOkay) refused += " " + hex(address);
    else if (value != 0) nonzero += " " + hex(address);
    if (bench.write_register(address, 0) != kSlverr) written += " " + hex(address);
  }
  bench.check(refused.empty(), "counter reads refused at" + refused);
  bench.check(nonzero.empty(), "counters not zero after reset at" + nonzero);
  bench.check(written.empty(), "counter writes not refused at" + written);

  // Reset values
  bench.note("reset values");
  for (const Spec& spec : specs) {
    if (spec.access == 'O') continue;
    uint32_t value = bench.reg_read(spec.address);
    bench.check(value == spec.reset, name(spec) + " reads " + hex(value) + " after reset, expected " +
                                         hex(spec.reset));
  }

  // Write-only registers refuse reads
  bench.note("write-only and unlisted addresses");
  for (const Spec& spec : specs) {
    if (spec.access == 'O') bench.reg_read(spec.address, kSlverr);
  }
  const uint16_t unlisted[] = {0x00c, 0x014, 0x02c, 0x034, 0x038, 0x03c, 0x050, 0x07c, 0x0c8,
                               0x0fc, 0x1b8, 0x1fc, 0x200, 0x400, 0x1000, 0xfffc, 0x002, 0x012};
  for (uint16_t address : unlisted) {
    bench.reg_read(address, kSlverr);
    bench.reg_write(address, static_cast<uint32_t>(bench.draw()), kSlverr);
  }

  // Read-only registers refuse writes and keep their value
  bench.note("read-only registers");
  for (const Spec& spec : specs) {
    if (spec.access != 'R') continue;
    bench.reg_write(spec.address, ~spec.reset, kSlverr);
    uint32_t value = bench.reg_read(spec.address);
    bench.check(value == spec.reset, name(spec) + " reads " + hex(value) + " after a refused write");
  }

  // Read-write registers keep the named bits
  bench.note("read-write registers");
  std::map<uint16_t, uint32_t> held;
  for (const Spec& spec : specs) {
    if (spec.access != 'W') continue;
    for (uint32_t pattern : {0xffffffffu, 0x00000000u, static_cast<uint32_t>(bench.draw())}) {
      bench.reg_write(spec.address, pattern);
      uint32_t value = bench.reg_read(spec.address);
      bench.check(value == (pattern & spec.mask), name(spec) + " reads " + hex(value) + " after writing " +
                                                      hex(pattern) + ", expected " + hex(pattern & spec.mask));
      held[spec.address] = pattern & spec.mask;
    }
  }
  bench.reg_write(kRegCtrl, 0);
  held[kRegCtrl] = 0;

  // Nothing moved behind the refused accesses
  bench.note("values after every access");
  for (const Spec& spec : specs) {
    if (spec.access == 'O') continue;
    uint32_t want = spec.access == 'W' ? held[spec.address] : spec.reset;
    uint32_t value = bench.reg_read(spec.address);
    bench.check(value == want, name(spec) + " reads " + hex(value) + ", expected " + hex(want));
  }

  // GEN_CTRL without SWAP does nothing
  bench.reg_write(kRegGenCtrl, 0xfffffffe);
  bench.check(bench.reg_read(kRegGenNumber) == 0, "GEN_NUMBER moved on GEN_CTRL write of 0xfffffffe");
  bench.check(bench.reg_read(kRegGenStatus) == 0, "GEN_STATUS moved on GEN_CTRL write of 0xfffffffe");

  // ERR_STATUS clears only the bits written as one
  bench.note("ERR_STATUS write-one-to-clear");
  bench.reg_write(kRegTableSel, thr::kTableAddress);
  bench.reg_write(kRegTableIndex, 0);
  bench.reg_write(kRegTableCmd, 3, kSlverr);
  bench.check(bench.reg_read(kRegTableStatus) == 1, "TABLE_STATUS.ERROR clear after command value 3");
  bench.check(bench.reg_read(kRegErrStatus) == kErrTableCmd, "ERR_STATUS not TABLE_CMD after command value 3");
  bench.reg_write(kRegErrStatus, 0);
  bench.reg_write(kRegErrStatus, ~static_cast<uint32_t>(kErrTableCmd));
  bench.check(bench.reg_read(kRegErrStatus) == kErrTableCmd, "ERR_STATUS.TABLE_CMD cleared by writing zero to it");
  bench.reg_write(kRegTableCmd, 2);
  bench.check(bench.reg_read(kRegTableStatus) == 0, "TABLE_STATUS.ERROR still set after a completed command");
  bench.check(bench.reg_read(kRegErrStatus) == kErrTableCmd, "ERR_STATUS.TABLE_CMD cleared by a completed command");
  bench.reg_write(kRegErrStatus, kErrTableCmd);
  bench.check(bench.reg_read(kRegErrStatus) == 0, "ERR_STATUS.TABLE_CMD not cleared by writing one");

  // A read and a write in the same cycle, the write first
  bench.note("read and write in one cycle");
  uint32_t value = static_cast<uint32_t>(bench.draw());
  bench.start_write(kRegCtxBaseHi, value);
  bench.start_read(kRegCtxBaseHi);
  while (bench.register_busy()) bench.tick();
  bench.check(bench.last_write_resp() == kOkay && bench.last_read_resp() == kOkay, "same-cycle access refused");
  bench.check(bench.last_read_data() == value, "read in the cycle of a write to CTX_BASE_HI returned " +
                                                   hex(bench.last_read_data()) + ", expected " + hex(value));

  // Access timing
  uint64_t start = bench.cycle();
  bench.reg_write(kRegTableIndex, 5);
  uint64_t write_cycles = bench.cycle() - start;
  start = bench.cycle();
  bench.reg_read(kRegTableIndex);
  uint64_t read_cycles = bench.cycle() - start;
  start = bench.cycle();
  bench.reg_write(kRegTableCmd, 1);
  bench.note("register write " + std::to_string(write_cycles) + " cycles, read " + std::to_string(read_cycles) +
             ", table command " + std::to_string(bench.cycle() - start));

  // Counter holding register
  uint32_t low = bench.reg_read(kRegCounters);
  uint32_t high = bench.reg_read(kRegCounters + 4);
  bench.check(low == 0 && high == 0, "packet counter not zero without traffic");
}

void test_table_access(Bench& bench) {
  const thr::Build& build = bench.build();
  thr::Model& model = bench.model();
  bench.reset();
  std::vector<TableSpec> specs = table_specs(build);

  // Entry counts agree between the model and the specification
  for (const TableSpec& spec : specs) {
    bench.check(model.table_index_valid(spec.selector, spec.entries - 1) &&
                    !model.table_index_valid(spec.selector, spec.entries),
                "model entry count of table " + hex(spec.selector) + " differs from " +
                    std::to_string(spec.entries));
  }

  // Write first, last and random entries of every table
  bench.note("writing " + std::to_string(specs.size()) + " tables");
  std::vector<std::pair<uint8_t, uint32_t>> written;
  for (const TableSpec& spec : specs) {
    std::set<uint32_t> indexes = {0, static_cast<uint32_t>(spec.entries - 1)};
    while (indexes.size() < 4 && spec.entries > 4) indexes.insert(static_cast<uint32_t>(bench.draw() % spec.entries));
    for (uint32_t index : indexes) {
      thr::TableWords words = random_entry(build, spec.selector, bench.rng());
      int resp = bench.table_command(spec.selector, index, 1, &words);
      bench.check(resp == kOkay, "write of table " + hex(spec.selector) + "[" + std::to_string(index) + "] refused");
      if (resp == kOkay) model.table_write(spec.selector, index, words);
      written.push_back({spec.selector, index});
    }
  }

  auto compare_all = [&](const char* when) {
    for (auto [selector, index] : written) {
      thr::TableWords seen = bench.read_entry(selector, index);
      thr::TableWords want = model.table_read(selector, index);
      bench.check(seen == want, std::string(when) + ": table " + hex(selector) + "[" + std::to_string(index) +
                                    "] reads " + words_text(seen) + ", expected " + words_text(want));
    }
  };
  bench.note("reading back");
  compare_all("read back");

  // Refused commands
  bench.note("refused commands");
  auto expect_refused = [&](uint8_t selector, uint32_t index, uint32_t command, const std::string& what) {
    thr::TableWords before{};
    for (int w = 0; w < thr::kTableWords; ++w) before[w] = bench.reg_read(kRegTableData + 4 * w);
    thr::TableWords words = random_entry(build, thr::kTableAddress, bench.rng());
    if (command == 1) {
      for (int w = 0; w < thr::kTableWords; ++w) before[w] = words[w];
    }
    int resp = bench.table_command(selector, index, command, command == 1 ? &words : nullptr);
    bench.check(resp == kSlverr, what + " answered " + std::to_string(resp) + ", expected SLVERR");
    bench.check(bench.reg_read(kRegTableStatus) == 1, what + " left TABLE_STATUS.ERROR clear");
    bench.check((bench.reg_read(kRegErrStatus) & kErrTableCmd) != 0, what + " left ERR_STATUS.TABLE_CMD clear");
    bench.reg_write(kRegErrStatus, kErrTableCmd);
    if (command == 2) {
      for (int w = 0; w < thr::kTableWords; ++w) {
        uint32_t value = bench.reg_read(kRegTableData + 4 * w);
        bench.check(value == before[w], what + " changed TABLE_DATA" + std::to_string(w));
      }
    }
  };
  for (const TableSpec& spec : specs) {
    std::string table = "table " + hex(spec.selector);
    expect_refused(spec.selector, spec.entries, 1, "write of " + table + " at index " + std::to_string(spec.entries));
    expect_refused(spec.selector, spec.entries, 2, "read of " + table + " at index " + std::to_string(spec.entries));
  }
  const uint8_t unknown[] = {0x00, 0x04, 0x0f, 0x12, 0x2c, 0x2f, 0x33, 0x37, 0x3b, 0x3f, 0x43, 0x80, 0xff};
  for (uint8_t selector : unknown) {
    expect_refused(selector, 0, 1, "write of unknown table " + hex(selector));
    expect_refused(selector, 0, 2, "read of unknown table " + hex(selector));
  }
  for (uint32_t command : {0u, 3u, 0xffffffffu}) {
    expect_refused(thr::kTableAddress, 0, command, "command value " + hex(command));
  }

  // A completed command clears TABLE_STATUS.ERROR
  bench.read_entry(thr::kTableAddress, 0);
  bench.check(bench.reg_read(kRegTableStatus) == 0, "TABLE_STATUS.ERROR still set after a completed command");

  // Refused writes left every entry alone
  bench.note("reading back after refused commands");
  compare_all("after refused commands");
}

void test_generation(Bench& bench) {
  thr::Model& model = bench.model();
  bench.reset();
  bench.reg_write(kRegCtxBaseLo, static_cast<uint32_t>(kContextBase));
  bench.reg_write(kRegCtxBaseHi, static_cast<uint32_t>(kContextBase >> 32));
  bench.memory().set_region(kContextBase);
  bench.set_ctrl(true, false);
  FrameOptions options;
  options.max_length = 600;

  // No generation yet
  bench.note("traffic before the first swap");
  bench.check(bench.reg_read(kRegGenStatus) == 0, "GEN_STATUS not zero after reset");
  for (int i = 0; i < 12; ++i) bench.send(random_frame(bench.rng(), options));
  bench.drain();
  bench.check(bench.totals().flags[50 - 49] == 12, "model did not mark every packet before the first swap NOT_INSPECTED");

  // First swap with no traffic
  bench.note("first swap, no traffic");
  thr::TableImage image = build_image(bench, quiet_rule_set(bench.rng()));
  thr::TableWords first{}, second{}, refused{};
  first[0] = 0x11111111;
  first[4] = 0x80000020;
  second[0] = 0x22222222;
  second[4] = 0x80000018;
  refused[0] = 0x33333333;
  refused[4] = 0x80000010;
  bench.load_tables(image);
  bench.check(bench.table_command(thr::kTableAddress, 0, 1, &first) == kOkay, "table write refused");
  model.table_write(thr::kTableAddress, 0, first);
  bench.reg_write(kRegGenCtrl, 1);
  uint32_t status = bench.reg_read(kRegGenStatus);
  bench.check((status & kGenValid) != 0, "GEN_STATUS.VALID clear after the first swap");
  bench.check(bench.reg_read(kRegGenNumber) == 1, "GEN_NUMBER not 1 after the first swap");
  bench.wait_not_pending();
  for (int i = 0; i < 12; ++i) bench.send(random_frame(bench.rng(), options));
  bench.drain();

  // Second bank, then a swap held pending by a packet at egress
  bench.note("swap held pending");
  bench.load_tables(image);
  bench.check(bench.table_command(thr::kTableAddress, 0, 1, &second) == kOkay, "table write refused");
  model.table_write(thr::kTableAddress, 0, second);
  bench.egress_ready.hold = true;
  for (int i = 0; i < 3; ++i) bench.send(random_frame(bench.rng(), options));
  while (!bench.ingress_idle()) bench.tick();
  bench.run(20);
  bench.reg_write(kRegGenCtrl, 1);
  status = bench.reg_read(kRegGenStatus);
  bench.check(status == (kGenPending | kGenValid), "GEN_STATUS " + hex(status) + " with old packets held at egress");
  bench.check(bench.reg_read(kRegGenNumber) == 2, "GEN_NUMBER not 2 after the second swap");

  // Refusals while pending
  int resp = bench.table_command(thr::kTableAddress, 0, 1, &refused);
  bench.check(resp == kSlverr, "table write while PENDING answered " + std::to_string(resp));
  resp = bench.table_command(thr::kTableAddress, 0, 2, nullptr);
  bench.check(resp == kSlverr, "table read while PENDING answered " + std::to_string(resp));
  bench.check(bench.reg_read(kRegTableStatus) == 1, "TABLE_STATUS.ERROR clear after a refused command");
  resp = bench.write_register(kRegGenCtrl, 1);
  bench.check(resp == kSlverr, "swap while PENDING answered " + std::to_string(resp));
  bench.check(bench.reg_read(kRegGenNumber) == 2, "refused swap changed GEN_NUMBER");
  uint32_t errors = bench.reg_read(kRegErrStatus);
  bench.check(errors == (kErrTableCmd | kErrSwap), "ERR_STATUS " + hex(errors) + " after refusals, expected 0xc");
  bench.reg_write(kRegErrStatus, kErrTableCmd | kErrSwap);
  status = bench.reg_read(kRegGenStatus);
  bench.check(status == (kGenPending | kGenValid), "PENDING cleared while old packets are held at egress");

  // New-generation packets queue behind the held ones
  for (int i = 0; i < 3; ++i) bench.send(random_frame(bench.rng(), options));
  while (!bench.ingress_idle()) bench.tick();
  bench.egress_ready.hold = false;
  bench.drain();
  bench.wait_not_pending();
  bench.check(bench.reg_read(kRegErrStatus) == 0, "ERR_STATUS set by a swap that completed");

  // Refused write wrote nothing into the shadow bank
  thr::TableWords seen = bench.read_entry(thr::kTableAddress, 0);
  thr::TableWords want = model.table_read(thr::kTableAddress, 0);
  bench.check(seen == want, "shadow address entry 0 reads " + words_text(seen) + " after a refused write, expected " +
                                words_text(want));

  // Swap under traffic
  bench.note("swap under traffic");
  bench.ingress_gap_percent = 30;
  bench.egress_ready.percent = 70;
  uint64_t before = bench.ingress_packets();
  for (int i = 0; i < 40; ++i) bench.send(random_frame(bench.rng(), options));
  while (bench.ingress_packets() < before + 20) bench.tick();
  bench.reg_write(kRegGenCtrl, 1);
  bench.drain();
  bench.wait_not_pending();
  bench.check(bench.reg_read(kRegGenNumber) == 3, "GEN_NUMBER not 3 after the third swap");
}

void run_case_traffic(Bench& bench, const std::vector<Frame>& frames, bool flow) {
  bench.set_ctrl(true, flow);
  for (const Frame& frame : frames) bench.send(frame);
  drain_with_progress(bench);
}

void test_parser_cases(Bench& bench) {
  std::vector<std::string> cases;
  for (const std::string& pcap : list_cases(".pcap")) {
    if (is_parser_case(pcap)) cases.push_back(pcap);
  }
  if (cases.empty()) throw TestFailure(std::string("no parser cases in ") + kCasesDir);
  bring_up(bench, build_image(bench, quiet_rule_set(bench.rng())), true, false);
  bench.egress_ready.percent = 80;
  bench.match_ready.percent = 80;
  for (bool flow : {false, true}) {
    size_t packets = 0;
    for (const std::string& pcap : cases) {
      std::vector<Frame> frames = case_frames(bench, pcap);
      packets += frames.size();
      run_case_traffic(bench, frames, flow);
    }
    bench.note(std::to_string(cases.size()) + " cases, " + std::to_string(packets) + " packets, flow tracking " +
               (flow ? "on" : "off"));
  }
}

void random_traffic(Bench& bench, const thr::TableImage& image, int frames, bool flow, bool counters = false) {
  bring_up(bench, image, true, flow);
  bench.ingress_gap_percent = 15;
  bench.egress_ready = Readiness{75, 1, 400};
  bench.match_ready = Readiness{60, 1, 3000};
  bench.memory().config().read_latency = 30;
  bench.memory().config().latency_jitter = 60;
  bench.memory().config().interleave = true;
  bench.memory().config().ar_ready_percent = 70;
  bench.memory().config().w_ready_percent = 80;
  FrameOptions options;
  options.mac_error_percent = 5;
  uint64_t bytes = 0;
  for (int i = 0; i < frames; ++i) {
    Frame frame = random_frame(bench.rng(), options);
    set_beat_errors(frame, bench.build().beat_bytes, bench.rng(), options.mac_error_percent);
    bytes += frame.bytes.size();
    bench.send(frame);
  }
  bench.note(std::to_string(frames) + " frames, " + std::to_string(bytes) + " bytes queued");
  drain_with_progress(bench);
  if (counters) bench.check_counters();
  bench.note(std::to_string(bench.totals().rules) + " rules fired in " + std::to_string(bench.totals().packets) +
             " packets");
}

void test_random_traffic(Bench& bench) {
  thr::RuleSet set = thr::full_rule_set(bench.build(), bench.rng());
  random_traffic(bench, build_image(bench, set), 400, true);
}

void test_random_flags(Bench& bench) {
  random_traffic(bench, build_image(bench, quiet_rule_set(bench.rng())), 400, false);
}

void test_counters(Bench& bench) {
  random_traffic(bench, build_image(bench, quiet_rule_set(bench.rng())), 150, false, true);
}

void test_reset_mid_traffic(Bench& bench) {
  thr::TableImage image = build_image(bench, quiet_rule_set(bench.rng()));
  bench.check_reset_outputs = true;
  bring_up(bench, image, true, true);
  FrameOptions options;
  options.max_length = 3000;

  // Frames in flight with egress held, then reset inside a frame
  bench.note("traffic before reset");
  bench.egress_ready.hold = true;
  uint64_t sent = bench.ingress_packets();
  uint64_t left = bench.egress_packets;
  for (int i = 0; i < 30; ++i) bench.send(random_frame(bench.rng(), options));
  while (bench.ingress_packets() < sent + 12) bench.tick();
  bench.egress_ready.hold = false;
  bench.egress_ready.percent = 50;
  bench.run(40);
  bench.check(!bench.ingress_idle(), "traffic ran out before the reset");
  bench.note("reset with " + std::to_string(bench.ingress_packets() - sent) + " packets in and " +
             std::to_string(bench.egress_packets - left) + " out");
  bench.assert_reset();
  bench.run(10);

  // First cycle after reset: every handshake offered at once
  Frame first = random_frame(bench.rng(), options);
  bench.send(first);
  bench.release_reset();
  bench.egress_ready = Readiness{};
  bench.match_ready = Readiness{};
  bench.start_write(kRegCtrl, 1);
  bench.start_read(kRegCtrl);
  bench.tick();
  ReadySnapshot ready = bench.ready_snapshot();
  const std::pair<const char*, bool> outputs[] = {
      {"o_s_axis_tready", ready.ingress}, {"o_s_axil_awready", ready.aw}, {"o_s_axil_wready", ready.w},
      {"o_s_axil_arready", ready.ar},     {"o_m_axi_bready", ready.b},   {"o_m_axi_rready", ready.r},
  };
  for (const auto& output : outputs) {
    bench.check(output.second, std::string(output.first) + " low in the first cycle after reset");
  }
  while (bench.register_busy()) bench.tick();
  bench.check(bench.last_write_resp() == kOkay, "CTRL write in the first cycle after reset refused");
  bench.check(bench.last_read_resp() == kOkay && bench.last_read_data() == 1,
              "CTRL read in the first cycle after reset returned " + hex(bench.last_read_data()) +
                  ", expected 0x1 since the write goes first");
  bench.check(bench.reg_read(kRegGenStatus) == 0, "generation valid after reset");
  bench.drain();

  // Reload, swap and run again
  bench.note("traffic after reset");
  bench.reg_write(kRegCtxBaseLo, static_cast<uint32_t>(kContextBase));
  bench.reg_write(kRegCtxBaseHi, static_cast<uint32_t>(kContextBase >> 32));
  bench.load_tables(image);
  bench.swap();
  bench.set_ctrl(true, false);
  bench.egress_ready.percent = 70;
  bench.ingress_gap_percent = 10;
  for (int i = 0; i < 40; ++i) bench.send(random_frame(bench.rng(), options));
  drain_with_progress(bench);
  bench.check(bench.reset_output_errors == 0, "outputs were high in reset");
}

// Back-to-back frames of one length with every sink ready
Frame fixed_frame(Bench& bench, int length, uint32_t seq) {
  std::vector<uint8_t> payload(length - 54);
  for (auto& byte : payload) byte = static_cast<uint8_t>(bench.draw());
  uint16_t port = static_cast<uint16_t>(1024 + bench.draw() % 512);
  return tcp_frame({10, 0, 0, 1}, {10, 0, 0, 2}, port, 80, seq, 0x18, payload);
}

void full_rate_setup(Bench& bench, bool flow) {
  bring_up(bench, build_image(bench, quiet_rule_set(bench.rng())), true, flow);
  bench.egress_ready = Readiness{};
  bench.match_ready = Readiness{};
  bench.ingress_gap_percent = 0;
}

void measure_stalls(Bench& bench, uint64_t warmup, const char* what) {
  uint64_t stalls_after = 0;
  uint64_t start = 0;
  uint64_t beats_at_warmup = 0;
  bool started = false;
  uint64_t first_stall = 0;
  while (!bench.ingress_idle()) {
    uint64_t stalls = bench.ingress_stalls;
    uint64_t beats = bench.ingress_beats;
    bench.tick();
    if (!started && bench.ingress_beats > beats) {
      started = true;
      start = bench.cycle();
    }
    if (started && bench.cycle() - start == warmup) beats_at_warmup = bench.ingress_beats;
    if (started && bench.cycle() - start > warmup && bench.ingress_stalls > stalls) {
      if (stalls_after == 0) first_stall = bench.cycle();
      ++stalls_after;
    }
  }
  uint64_t cycles = bench.cycle() - start - warmup;
  uint64_t beats = bench.ingress_beats - beats_at_warmup;
  char text[200];
  std::snprintf(text, sizeof text, "%s: %llu beats in %llu cycles after warm-up, %.3f beats per cycle, %llu stall cycles",
                what, static_cast<unsigned long long>(beats), static_cast<unsigned long long>(cycles),
                cycles ? static_cast<double>(beats) / cycles : 0.0, static_cast<unsigned long long>(stalls_after));
  bench.note(text);
  bench.check(stalls_after == 0, std::string(what) + ": ingress stalled " + std::to_string(stalls_after) +
                                     " cycles after warm-up, first at cycle " + std::to_string(first_stall));
  drain_with_progress(bench);
}

void test_throughput_64(Bench& bench) {
  full_rate_setup(bench, false);
  for (int i = 0; i < 600; ++i) bench.send(fixed_frame(bench, 64, 1000 + 10 * i));
  measure_stalls(bench, 100, "64-byte frames");
}

void test_jumbo_then_small(Bench& bench) {
  full_rate_setup(bench, false);
  bench.send(fixed_frame(bench, 9000, 5));
  for (int i = 0; i < 200; ++i) bench.send(fixed_frame(bench, 64, 100000 + 10 * i));
  measure_stalls(bench, 64, "9,000 bytes then 64-byte frames");
}

void test_latency_64(Bench& bench) {
  full_rate_setup(bench, true);

  // Warm the flow so that the measured frame hits the cache
  std::vector<uint8_t> payload(10);
  for (auto& byte : payload) byte = static_cast<uint8_t>(bench.draw());
  Frame warm = tcp_frame({10, 1, 2, 3}, {10, 4, 5, 6}, 4000, 80, 7000, 0x18, payload, 64);
  bench.send(warm);
  bench.drain();
  bench.run(200);
  Frame measured = tcp_frame({10, 1, 2, 3}, {10, 4, 5, 6}, 4000, 80, 7010, 0x18, payload, 64);
  bench.send(measured);
  bench.drain();
  uint64_t latency = bench.last_egress_cycle - bench.last_egress_first_cycle;
  bench.note("64-byte frame, first ingress beat to last egress beat: " + std::to_string(latency) + " cycles");
  bench.check(latency <= 48, "latency " + std::to_string(latency) + " cycles, target 48");
}

void test_rules_basic(Bench& bench) {
  std::vector<std::string> rule_files = list_cases(".rules");
  if (rule_files.empty()) throw TestFailure(std::string("no rule cases in ") + kCasesDir);
  uint64_t fired = 0;
  for (const std::string& rules : rule_files) {
    std::string stem = rules.substr(0, rules.size() - 6);
    thr::RuleSet set;
    std::string error;
    if (!thr::load_rule_set(std::string(kCasesDir) + "/" + rules, set, error)) {
      throw TestFailure(rules + ": " + error);
    }
    bench.note("case " + stem);
    bring_up(bench, build_image(bench, set), true, true);
    bench.egress_ready.percent = 80;
    bench.match_ready.percent = 70;
    for (const Frame& frame : case_frames(bench, stem + ".pcap")) bench.send(frame);
    drain_with_progress(bench);
    bench.note(std::to_string(bench.totals().rules) + " rules fired in " + std::to_string(bench.totals().packets) +
               " packets");
    fired += bench.totals().rules;
  }
  bench.check(fired > 0, "the rule cases fire no rule in the model");
}

struct Test {
  const char* name;
  std::function<void(Bench&)> run;
  uint64_t budget;
};

const std::vector<Test>& tests() {
  static const std::vector<Test> list = {
      {"registers", test_registers, 200000},
      {"table_access", test_table_access, 400000},
      {"generation", test_generation, 3000000},
      {"parser_cases", test_parser_cases, 3000000},
      {"random_flags", test_random_flags, 6000000},
      {"random_traffic", test_random_traffic, 8000000},
      {"counters", test_counters, 3000000},
      {"reset_mid_traffic", test_reset_mid_traffic, 4000000},
      {"throughput_64", test_throughput_64, 2000000},
      {"jumbo_then_small", test_jumbo_then_small, 2000000},
      {"latency_64", test_latency_64, 2000000},
      {"rules_basic", test_rules_basic, 8000000},
  };
  return list;
}

}  // namespace

}  // namespace thr_tb

int main(int argc, char** argv) {
  using namespace thr_tb;
  set_plusargs(argc, argv);
  uint64_t seed = 1;
  std::vector<std::string> names;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg[0] == '+') continue;
    if (arg == "--seed" && i + 1 < argc) {
      seed = std::stoull(argv[++i]);
    } else if (arg == "--list") {
      for (const Test& test : tests()) std::printf("%s\n", test.name);
      return 0;
    } else {
      names.push_back(arg);
    }
  }
#ifdef THR_SMALL
  const bool small = true;
  const char* build = "small";
#else
  const bool small = false;
  const char* build = "large";
#endif

  // One bench serves every test so that table RAM carries over between them
  std::unique_ptr<Bench> bench;
  int passed = 0;
  int failed = 0;
  for (const std::string& name : names) {
    auto found = std::find_if(tests().begin(), tests().end(), [&](const Test& test) { return name == test.name; });
    if (found == tests().end()) {
      std::printf("FAIL %s %s: no such test\n", build, name.c_str());
      ++failed;
      continue;
    }
    std::printf("%s %s: seed %llu\n", build, name.c_str(), static_cast<unsigned long long>(seed));
    std::fflush(stdout);
    bool ok = false;
    if (!bench) bench = std::make_unique<Bench>(seed, small);
    bench->begin_test(name, found->budget);
    try {
      found->run(*bench);
      ok = bench->errors() == 0;
      if (!ok) std::printf("  %d errors\n", bench->errors());
    } catch (const TestFailure& failure) {
      std::printf("  stopped: %s\n", failure.what());
    }
    uint64_t cycles = bench->test_cycles();
    std::printf("%s %s %s (%llu cycles)\n", ok ? "PASS" : "FAIL", build, name.c_str(),
                static_cast<unsigned long long>(cycles));
    std::fflush(stdout);
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
