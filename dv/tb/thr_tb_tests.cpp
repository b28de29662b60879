// Top-level tests

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <dirent.h>
#include <fstream>
#include <functional>
#include <numeric>
#include <sstream>

#include "Vthr_top.h"
#include "thr_tb.h"
#include "thr_tb_traffic.h"

namespace thr_tb {

// Performance tests
void test_perf_full_tables(Bench& bench);
void test_perf_short_bytes(Bench& bench);
void test_perf_short_bytes_tables(Bench& bench);
void test_perf_context_miss(Bench& bench);
void test_perf_all_hits(Bench& bench);
void test_perf_all_hits_chain(Bench& bench);
void test_perf_all_hits_nested(Bench& bench);
void test_perf_bloom_rate(Bench& bench);

// Flow, swap and random tests
void test_swap_all_flows(Bench& bench);
void test_swap_tail_positions(Bench& bench);
void test_context_errors(Bench& bench);
void test_random_long(Bench& bench);
void test_random_soak(Bench& bench);
void check_context_image(Bench& bench);

// Review tests
void test_review_same_cycle_duplicates(Bench& bench);
void test_review_all_hits_distinct(Bench& bench);
void test_review_pure_acks_after_swap(Bench& bench);
void test_review_fin_after_swap(Bench& bench);
void test_review_context_error_writes(Bench& bench);
void test_review_carried_bounds(Bench& bench);

namespace {

const char* const kCasesDir = "dv/tests/cases";
constexpr uint64_t kContextBase = 0x0000004a12340000ull;

// Spec tables

struct TableSpec {
  uint8_t selector;
  int entries;
};

// Selectors and entry counts from the register header
std::vector<TableSpec> table_specs() {
  auto entries = [](uint32_t count) { return static_cast<int>(count); };
  std::vector<TableSpec> specs = {
      {THR_TABLE_ADDRESS, entries(THR_ADDRESS_ENTRIES)},
      {THR_TABLE_PORT_RANGE, entries(THR_PORT_RANGE_ENTRIES)},
      {THR_TABLE_CLASS, entries(THR_CLASS_ENTRIES)},
      {THR_TABLE_H3_SEED, entries(THR_H3_SEED_ENTRIES)},
      {THR_TABLE_SHORT, entries(THR_SHORT_TABLE_ENTRIES)},
  };
  for (uint32_t cls = 0; cls < THR_BLOOM_CLASSES; ++cls) {
    for (uint32_t hash = 0; hash < THR_BLOOM_HASHES; ++hash) {
      specs.push_back({static_cast<uint8_t>(THR_TABLE_BLOOM(cls, hash)), entries(THR_BLOOM_ENTRIES)});
    }
  }
  for (uint32_t cls = 0; cls < THR_BLOOM_CLASSES; ++cls) {
    specs.push_back({static_cast<uint8_t>(THR_TABLE_DISP(cls)), entries(THR_DISP_ENTRIES)});
    specs.push_back({static_cast<uint8_t>(THR_TABLE_SIG(cls)), entries(THR_SIG_ENTRIES)});
    specs.push_back({static_cast<uint8_t>(THR_TABLE_LINK(cls)), entries(THR_LINK_ENTRIES)});
  }
  specs.push_back({THR_TABLE_RULE_LIST, entries(THR_RULE_LIST_ENTRIES)});
  specs.push_back({THR_TABLE_RULE, entries(THR_RULE_ENTRIES)});
  return specs;
}

// Random entry with only the named fields set
thr::TableWords random_entry(uint8_t selector, std::mt19937_64& rng) {
  thr::TableWords words{};
  auto draw = [&](uint32_t mask) { return static_cast<uint32_t>(rng()) & mask; };

  // Bounds and rule-list words with every field nonzero, so that a field lost on its way shows
  auto fields = [&](uint32_t low_mask, uint32_t high_mask) {
    uint32_t word = 0;
    while ((word & low_mask) == 0 || (word & high_mask) == 0) word = draw(low_mask | high_mask);
    return word;
  };
  if (selector == THR_TABLE_ADDRESS) {
    for (int w = 0; w < 4; ++w) words[w] = draw(~0u);
    words[4] = draw(THR_ADDRESS_W4_PREFIX_LEN_MASK | THR_ADDRESS_W4_IPV6_MASK | THR_ADDRESS_W4_VALID_MASK);
  } else if (selector == THR_TABLE_PORT_RANGE) {
    words[0] = draw(THR_PORT_RANGE_W0_LOW_MASK | THR_PORT_RANGE_W0_HIGH_MASK);
  } else if (selector == THR_TABLE_CLASS) {
    words[0] = draw(THR_CLASS_W0_VALID_MASK | THR_CLASS_W0_FAMILY_MASK | THR_CLASS_W0_PROTO_ANY_MASK |
                    THR_CLASS_W0_PROTO_MASK);
    words[1] = draw(THR_CLASS_W1_SRC_ADDR_MASK | THR_CLASS_W1_SRC_ADDR_ANY_MASK | THR_CLASS_W1_SRC_ADDR_INV_MASK |
                    THR_CLASS_W1_DST_ADDR_MASK | THR_CLASS_W1_DST_ADDR_ANY_MASK | THR_CLASS_W1_DST_ADDR_INV_MASK);
    words[2] = draw(THR_CLASS_W2_SRC_RANGE_MASK | THR_CLASS_W2_SRC_RANGE_ANY_MASK |
                    THR_CLASS_W2_SRC_RANGE_INV_MASK | THR_CLASS_W2_DST_RANGE_MASK |
                    THR_CLASS_W2_DST_RANGE_ANY_MASK | THR_CLASS_W2_DST_RANGE_INV_MASK);
    words[3] = draw(THR_CLASS_W3_FLAGS_VALUE_MASK | THR_CLASS_W3_FLAGS_MASK_MASK);
  } else if (selector == THR_TABLE_H3_SEED) {
    words[0] = draw(THR_H3_W0_SEED_MASK);
  } else if (selector == THR_TABLE_SHORT) {
    words[0] = draw(THR_SHORT_W0_BYTE0_MASK | THR_SHORT_W0_BYTE1_MASK | THR_SHORT_W0_BYTE2_MASK |
                    THR_SHORT_W0_LEN_MASK);
    words[1] = draw(THR_SHORT_W1_LO_MASK | THR_SHORT_W1_HI_MASK);
    words[2] = fields(THR_SHORT_W2_LIST_PTR_MASK, THR_SHORT_W2_LIST_COUNT_MASK);
  } else if (selector >= THR_TABLE_BLOOM(0, 0) && selector <= THR_TABLE_BLOOM(2, 3)) {
    words[0] = draw(~0u);
  } else if (selector >= THR_TABLE_DISP(0) && selector <= THR_TABLE_DISP(2)) {
    words[0] = draw(THR_DISP_W0_DISP_MASK);
  } else if (selector >= THR_TABLE_SIG(0) && selector <= THR_TABLE_SIG(2)) {
    int cls = selector - THR_TABLE_SIG(0);
    int low[] = {4, 8, 16}, high[] = {7, 15, 64}, kept[] = {7, 15, 64};
    int length = low[cls] + static_cast<int>(rng() % (high[cls] - low[cls] + 1));
    words[0] = draw(THR_SIG_W0_VALID_MASK) | THR_PUT(THR_SIG_W0_LEN, length) | draw(THR_SIG_W0_STRING_ID_MASK);
    for (int b = 0; b < std::min(length, kept[cls]); ++b) {
      words[THR_SIG_BYTE_WORD(b)] |= draw(0xff) << THR_SIG_BYTE_SHIFT(b);
    }
    words[17] = fields(THR_SIG_W17_LIST_PTR_MASK, THR_SIG_W17_LIST_COUNT_MASK);
    words[18] = fields(THR_SIG_W18_LO_MASK, THR_SIG_W18_HI_MASK);
  } else if (selector >= THR_TABLE_LINK(0) && selector <= THR_TABLE_LINK(2)) {
    words[0] = draw(THR_LINK_W0_NEXT_MASK | THR_LINK_W0_VALID_MASK);
  } else if (selector == THR_TABLE_RULE_LIST) {
    const uint32_t column = THR_COLUMN_VALID_MASK | THR_COLUMN_SLOT_MASK | THR_COLUMN_ENTRY_MASK;
    for (uint32_t i = 0; i < 4; ++i) {
      words[THR_RULE_LIST_COLUMN_WORD(i)] |= draw(column) << THR_RULE_LIST_COLUMN_SHIFT(i);
    }
  } else if (selector == THR_TABLE_RULE) {
    words[0] = fields(THR_RULE_W0_VALID_MASK | THR_RULE_W0_SLOT_MASK_MASK | THR_RULE_W0_CLASS_MASK,
                      THR_RULE_W0_RULE_ID_MASK);
    for (uint32_t slot = 0; slot < 4; ++slot) {
      words[THR_RULE_WINDOW_WORD(slot)] = draw(THR_RULE_WINDOW_LO_MASK | THR_RULE_WINDOW_HI_MASK);
    }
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

// Bring-up in this file's context region. The call is qualified, because this function hides
// the shared bring_up inside the unnamed namespace.
void bring_up(Bench& bench, const thr::TableImage& image, bool inspect, bool flow) {
  thr_tb::bring_up(bench, image, kContextBase, inspect, flow);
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
  const std::string path = std::string(kCasesDir) + "/README.rst";
  std::ifstream readme(path);
  if (!readme) throw TestFailure("cannot open " + path + " for the MAC-error marks");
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
  if (!in_section) throw TestFailure(path + " has no MAC errors section");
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
  uint32_t config = THR_PUT(THR_CONFIG_BEAT_BYTES, build.beat_bytes) | THR_PUT(THR_CONFIG_LANES, build.lanes) |
                    THR_PUT(THR_CONFIG_SMALL, build.small);
  std::vector<Spec> specs = {
      {THR_REG_ID, "ID", 'R', THR_ID_VALUE, 0},
      {THR_REG_VERSION, "VERSION", 'R', THR_VERSION_VALUE, 0},
      {THR_REG_CONFIG, "CONFIG", 'R', config, 0},
      {THR_REG_CTRL, "CTRL", 'W', 0, THR_CTRL_INSPECT_EN_MASK | THR_CTRL_FLOW_EN_MASK},
      {THR_REG_CTX_BASE_LO, "CTX_BASE_LO", 'W', 0, THR_CTX_BASE_LO_ADDR_MASK},
      {THR_REG_CTX_BASE_HI, "CTX_BASE_HI", 'W', 0, 0xffffffff},
      {THR_REG_GEN_CTRL, "GEN_CTRL", 'O', 0, 0},
      {THR_REG_GEN_STATUS, "GEN_STATUS", 'R', 0, 0},
      {THR_REG_GEN_NUMBER, "GEN_NUMBER", 'R', 0, 0},
      {THR_REG_ERR_STATUS, "ERR_STATUS", 'C', 0, 0},
      {THR_REG_TABLE_SEL, "TABLE_SEL", 'W', 0, THR_TABLE_SEL_TABLE_MASK},
      {THR_REG_TABLE_INDEX, "TABLE_INDEX", 'W', 0, THR_TABLE_INDEX_ENTRY_MASK},
      {THR_REG_TABLE_CMD, "TABLE_CMD", 'O', 0, 0},
      {THR_REG_TABLE_STATUS, "TABLE_STATUS", 'R', 0, 0},
  };
  for (uint32_t w = 0; w < THR_TABLE_WORDS; ++w) {
    specs.push_back({static_cast<uint16_t>(THR_REG_TABLE_DATA(w)), "TABLE_DATA", 'W', 0, 0xffffffff});
  }
  auto name = [](const Spec& spec) { return std::string(spec.name) + " at " + hex(spec.address); };

  // Counters read zero after reset and refuse writes, reported once for the block
  bench.note("counters");
  std::string refused, nonzero, written;
  for (uint32_t i = 0; i < 2 * THR_COUNTERS; ++i) {
    uint16_t address = static_cast<uint16_t>(i % 2 ? THR_REG_COUNTER_HI(i / 2) : THR_REG_COUNTER_LO(i / 2));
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
  const uint16_t unlisted[] = {0x00c, 0x014, 0x02c, 0x034, 0x038, 0x03c, 0x050, 0x07c, 0x0cc,
                               0x0fc, 0x1b8, 0x1fc, 0x200, 0x400, 0x1000, 0xfffc, 0x002, 0x012, 0x0ca};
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
  bench.reg_write(THR_REG_CTRL, 0);
  held[THR_REG_CTRL] = 0;

  // Nothing moved behind the refused accesses
  bench.note("values after every access");
  for (const Spec& spec : specs) {
    if (spec.access == 'O') continue;
    uint32_t want = spec.access == 'W' ? held[spec.address] : spec.reset;
    uint32_t value = bench.reg_read(spec.address);
    bench.check(value == want, name(spec) + " reads " + hex(value) + ", expected " + hex(want));
  }

  // GEN_CTRL without SWAP does nothing
  bench.reg_write(THR_REG_GEN_CTRL, 0xfffffffe);
  bench.check(bench.reg_read(THR_REG_GEN_NUMBER) == 0, "GEN_NUMBER moved on GEN_CTRL write of 0xfffffffe");
  bench.check(bench.reg_read(THR_REG_GEN_STATUS) == 0, "GEN_STATUS moved on GEN_CTRL write of 0xfffffffe");

  // ERR_STATUS clears only the bits written as one
  bench.note("ERR_STATUS write-one-to-clear");
  bench.reg_write(THR_REG_TABLE_SEL, THR_TABLE_ADDRESS);
  bench.reg_write(THR_REG_TABLE_INDEX, 0);
  bench.reg_write(THR_REG_TABLE_CMD, 3, kSlverr);
  bench.check(bench.reg_read(THR_REG_TABLE_STATUS) == 1, "TABLE_STATUS.ERROR clear after command value 3");
  bench.check(bench.reg_read(THR_REG_ERR_STATUS) == THR_ERR_STATUS_TABLE_CMD_MASK, "ERR_STATUS not TABLE_CMD after command value 3");
  bench.reg_write(THR_REG_ERR_STATUS, 0);
  bench.reg_write(THR_REG_ERR_STATUS, ~static_cast<uint32_t>(THR_ERR_STATUS_TABLE_CMD_MASK));
  bench.check(bench.reg_read(THR_REG_ERR_STATUS) == THR_ERR_STATUS_TABLE_CMD_MASK, "ERR_STATUS.TABLE_CMD cleared by writing zero to it");
  bench.reg_write(THR_REG_TABLE_CMD, 2);
  bench.check(bench.reg_read(THR_REG_TABLE_STATUS) == 0, "TABLE_STATUS.ERROR still set after a completed command");
  bench.check(bench.reg_read(THR_REG_ERR_STATUS) == THR_ERR_STATUS_TABLE_CMD_MASK, "ERR_STATUS.TABLE_CMD cleared by a completed command");
  bench.reg_write(THR_REG_ERR_STATUS, THR_ERR_STATUS_TABLE_CMD_MASK);
  bench.check(bench.reg_read(THR_REG_ERR_STATUS) == 0, "ERR_STATUS.TABLE_CMD not cleared by writing one");

  // A read and a write in the same cycle, the write first
  bench.note("read and write in one cycle");
  uint32_t value = static_cast<uint32_t>(bench.draw());
  bench.start_write(THR_REG_CTX_BASE_HI, value);
  bench.start_read(THR_REG_CTX_BASE_HI);
  while (bench.register_busy()) bench.tick();
  bench.check(bench.last_write_resp() == kOkay && bench.last_read_resp() == kOkay, "same-cycle access refused");
  bench.check(bench.last_read_data() == value, "read in the cycle of a write to CTX_BASE_HI returned " +
                                                   hex(bench.last_read_data()) + ", expected " + hex(value));

  // Access timing
  uint64_t start = bench.cycle();
  bench.reg_write(THR_REG_TABLE_INDEX, 5);
  uint64_t write_cycles = bench.cycle() - start;
  start = bench.cycle();
  bench.reg_read(THR_REG_TABLE_INDEX);
  uint64_t read_cycles = bench.cycle() - start;
  start = bench.cycle();
  bench.reg_write(THR_REG_TABLE_CMD, 1);
  bench.note("register write " + std::to_string(write_cycles) + " cycles, read " + std::to_string(read_cycles) +
             ", table command " + std::to_string(bench.cycle() - start));

  // Counter holding register
  uint32_t low = bench.reg_read(THR_REG_COUNTER_LO(THR_CNT_PACKETS));
  uint32_t high = bench.reg_read(THR_REG_COUNTER_HI(THR_CNT_PACKETS));
  bench.check(low == 0 && high == 0, "packet counter not zero without traffic");
}

// Entry of an image, zero when the image does not hold it
thr::TableWords image_entry(const thr::TableImage& image, uint32_t table, uint32_t index) {
  for (const thr::TableEntry& entry : image) {
    if (entry.table == table && entry.index == index) return entry.words;
  }
  return thr::TableWords{};
}

// Write an entry, read it back and compare every word
void write_and_read(Bench& bench, uint32_t table, uint32_t index, const thr::TableWords& words, const char* what) {
  int resp = bench.table_command(static_cast<uint8_t>(table), index, THR_TABLE_CMD_WRITE, &words);
  bench.check(resp == kOkay, std::string(what) + " write answered " + std::to_string(resp));
  bench.model().table_write(static_cast<uint8_t>(table), index, words);
  thr::TableWords seen = bench.read_entry(static_cast<uint8_t>(table), index);
  bench.check(seen == words, std::string(what) + " reads back " + words_text(seen) + ", written " + words_text(words));
}

// Two banks over the same strings

constexpr size_t kTwoBankPayload = 480;

// Strings of every Bloom class and two short ones, each given other bounds and rule lists by each
// bank. A packet holds every string twice, so the bounds decide which copy, if any, is the event.
// A decoy string that no packet holds names a rule of its own.
struct TwoBanks {
  std::vector<std::vector<uint8_t>> strings;
  std::vector<uint8_t> decoy;
  std::vector<uint32_t> first_end;
  std::vector<uint32_t> second_end;
  std::vector<uint8_t> filler;  // bytes that no string holds
  std::array<thr::RuleSet, 2> sets;
  std::array<thr::BuiltTables, 2> built;
};

// Give the class-1 string a second entry in its bucket under an ID of the short entries, with the
// decoy's rule list. Such an entry loads nothing, so the decoy's rule must never fire.
void add_short_id_entry(thr::BuiltTables& built) {
  const uint32_t class_string = built.string_ids[1];
  const uint32_t decoy = built.string_ids.back();
  uint32_t rogue_id = THR_STRINGS - 1;
  while (std::count(built.string_ids.begin(), built.string_ids.end(), rogue_id)) --rogue_id;
  ImageIndex image(built.image);
  uint8_t table = 0;
  uint32_t index = 0;
  uint8_t decoy_table = 0;
  uint32_t decoy_index = 0;
  if (!image.signature_of(class_string, table, index) || !image.signature_of(decoy, decoy_table, decoy_index)) {
    throw TestFailure("the table builder placed no signature entry for the class-1 or the decoy string");
  }
  thr::TableWords words = image.at(table, index);
  words[0] = (words[0] & ~THR_SIG_W0_STRING_ID_MASK) | THR_PUT(THR_SIG_W0_STRING_ID, rogue_id);
  words[17] = image.at(decoy_table, decoy_index)[17];
  words[18] = THR_PUT(THR_SIG_W18_LO, 0) | THR_PUT(THR_SIG_W18_HI, kNoLimit);
  const uint32_t bucket = index / THR_BUCKET_ENTRIES;
  for (thr::TableEntry& entry : built.image) {
    if (entry.table == table && entry.index / THR_BUCKET_ENTRIES == bucket && !THR_GET(entry.words[0], THR_SIG_W0_VALID)) {
      entry.words = words;
      return;
    }
  }
  throw TestFailure("no free signature entry in bucket " + std::to_string(bucket) + " of the class-1 string");
}

TwoBanks two_banks(Bench& bench) {
  TwoBanks banks;
  const size_t lengths[] = {5, 11, 24, 2, 3};
  std::set<uint8_t> used;
  auto unused_bytes = [&](size_t count) {
    std::vector<uint8_t> bytes(count);
    for (auto& byte : bytes) {
      do {
        byte = static_cast<uint8_t>(bench.draw());
      } while (used.count(byte));
      used.insert(byte);
    }
    return bytes;
  };
  for (size_t i = 0; i < std::size(lengths); ++i) {
    banks.strings.push_back(unused_bytes(lengths[i]));
    banks.first_end.push_back(static_cast<uint32_t>(30 + 40 * i));
    banks.second_end.push_back(static_cast<uint32_t>(260 + 40 * i));
  }
  banks.decoy = unused_bytes(9);
  for (uint32_t byte = 0; byte < 256; ++byte) {
    if (!used.count(static_cast<uint8_t>(byte))) banks.filler.push_back(static_cast<uint8_t>(byte));
  }

  // Event at the first copy, at the second copy or none
  const int modes[2][5] = {{0, 1, 0, 2, 1}, {1, 0, 1, 1, 2}};
  for (int bank = 0; bank < 2; ++bank) {
    thr::RuleSet& set = banks.sets[bank];
    const uint32_t base = bank ? 140 : 40;
    for (uint32_t i = 0; i < banks.strings.size(); ++i) {
      const uint32_t first = banks.first_end[i];
      const uint32_t second = banks.second_end[i];
      thr::StringSpec spec;
      spec.bytes = banks.strings[i];
      if (modes[bank][i] == 0) {
        spec.lo = pick(bench.rng(), 0, first);
        spec.hi = pick(bench.rng(), first, second - 1);
      } else if (modes[bank][i] == 1) {
        spec.lo = pick(bench.rng(), first + 1, second);
        spec.hi = pick(bench.rng(), 0, 1) ? kNoLimit : pick(bench.rng(), second, 9000);
      } else {
        spec.lo = pick(bench.rng(), first + 1, second - 1);
        spec.hi = pick(bench.rng(), spec.lo, second - 1);
      }
      set.strings.push_back(spec);

      // Any event, an event at the first copy, an event at the second copy
      set.rules.push_back(thr::RuleSpec{base + i, 0, {{i, 0, kNoLimit}}});
      set.rules.push_back(thr::RuleSpec{base + 10 + i, 0, {{i, first, first}}});
      set.rules.push_back(thr::RuleSpec{base + 20 + i, 0, {{i, second, second}}});
    }
    set.rules.push_back(thr::RuleSpec{base + 30, 0, {{0, 0, kNoLimit}, {1, 0, kNoLimit}, {2, 0, kNoLimit}, {3, 0, kNoLimit}}});
    set.strings.push_back({banks.decoy, 0, kNoLimit});
    set.rules.push_back(thr::RuleSpec{base + 40, 0, {{static_cast<uint32_t>(banks.strings.size()), 0, kNoLimit}}});
    set.classes.push_back(thr::ClassSpec{});
    banks.built[bank] = build_with_seed(bench, set, bench.table_seed);
  }
  add_short_id_entry(banks.built[1]);
  return banks;
}

// Payload of filler bytes with both copies of every string
std::vector<uint8_t> two_bank_payload(Bench& bench, const TwoBanks& banks) {
  std::vector<uint8_t> payload(kTwoBankPayload);
  for (auto& byte : payload) byte = banks.filler[bench.draw() % banks.filler.size()];
  for (size_t i = 0; i < banks.strings.size(); ++i) {
    const std::vector<uint8_t>& bytes = banks.strings[i];
    for (uint32_t end : {banks.first_end[i], banks.second_end[i]}) {
      std::copy(bytes.begin(), bytes.end(), payload.begin() + static_cast<std::ptrdiff_t>(end + 1 - bytes.size()));
    }
  }
  return payload;
}

Frame two_bank_frame(Bench& bench, const TwoBanks& banks) {
  uint16_t port = static_cast<uint16_t>(1024 + bench.draw() % 4096);
  Frame frame = tcp_frame({10, 3, 0, 1}, {10, 3, 0, 2}, port, 80, static_cast<uint32_t>(bench.draw()), 0x18,
                          two_bank_payload(bench, banks));
  frame.summary = "both copies of every string, " + frame.summary;
  return frame;
}

// Bounds and rule lists of each string, decoded from the built image through the header
void check_built_fields(Bench& bench, const TwoBanks& banks) {
  for (int bank = 0; bank < 2; ++bank) {
    ImageIndex image(banks.built[bank].image);
    std::vector<std::set<std::pair<uint32_t, uint32_t>>> pairs = set_pairs(banks.sets[bank]);
    for (size_t i = 0; i < banks.strings.size(); ++i) {
      const thr::StringSpec& spec = banks.sets[bank].strings[i];
      const uint32_t id = banks.built[bank].string_ids[i];
      StringFields fields = string_fields(image, id);
      std::string what = "bank image " + std::to_string(bank) + ", string " + std::to_string(id);
      bench.check(fields.found, what + ": no entry holds it");
      bench.check(fields.lo == spec.lo && fields.hi == spec.hi,
                  what + ": bounds read [" + std::to_string(fields.lo) + ", " + std::to_string(fields.hi) +
                      "], built with [" + std::to_string(spec.lo) + ", " + std::to_string(spec.hi) + "]");
      bench.check(list_pairs(image, fields.pointer, fields.count) == pairs[i],
                  what + ": rule list of " + std::to_string(fields.count) + " words at " +
                      std::to_string(fields.pointer) + " does not name the rules of the set");
    }
  }
}

// Read back the entries of every string and their rule-list words from the shadow bank
void read_back_fields(Bench& bench, const TwoBanks& banks, int bank, const std::string& when) {
  ImageIndex image(banks.built[bank].image);
  int entries = 0;
  for (size_t i = 0; i < banks.strings.size(); ++i) {
    StringFields fields = string_fields(image, banks.built[bank].string_ids[i]);
    std::vector<std::pair<uint8_t, uint32_t>> reads = {{fields.table, fields.index}};
    for (uint32_t word = 0; word < fields.count; ++word) {
      reads.push_back({THR_TABLE_RULE_LIST, (fields.pointer + word) % THR_RULE_LIST_ENTRIES});
    }
    for (const auto& [table, index] : reads) {
      thr::TableWords seen = bench.read_entry(table, index);
      thr::TableWords want = image.at(table, index);
      bench.check(seen == want, when + ": table " + hex(table) + "[" + std::to_string(index) + "] reads " +
                                    words_text(seen) + ", expected " + words_text(want));
      ++entries;
    }
  }
  bench.note(when + ": " + std::to_string(entries) + " entries read back from bank image " + std::to_string(bank));
}

// Every inspected packet's rules in the model, against what its generation's fields give
class FieldWatch {
 public:
  FieldWatch(Bench& bench, const TwoBanks& banks) : bench_(bench), banks_(banks) {
    for (int bank = 0; bank < 2; ++bank) {
      images_[bank] = std::make_unique<ImageIndex>(banks.built[bank].image);
      fields_[bank] = set_fields(*images_[bank], banks.built[bank].string_ids);
    }
    bench.ingress_hook = [this](const Frame& frame, const thr::PacketResult& result) { look(frame, result); };
  }
  ~FieldWatch() { bench_.ingress_hook = nullptr; }

  // Image that the next generation holds
  void next_generation(int bank) { bank_of_[bench_.model().gen_number() + 1] = bank; }

  void report(const std::string& what) {
    for (int bank = 0; bank < 2; ++bank) {
      bench_.note(what + ": " + std::to_string(packets_[bank]) + " packets under bank image " + std::to_string(bank) +
                  ", rules " + rules_text(fired_[bank]));
      bench_.check(packets_[bank] > 0, what + ": no packet under bank image " + std::to_string(bank));
      bench_.check(!fired_[bank].empty(), what + ": no rule fired under bank image " + std::to_string(bank));
      bench_.check(told_apart_[bank] == packets_[bank],
                   what + ": " + std::to_string(packets_[bank] - told_apart_[bank]) + " packets under bank image " +
                       std::to_string(bank) + " fire the same rules with the other bank's bounds");
    }
  }

 private:
  void look(const Frame& frame, const thr::PacketResult& result) {
    if (result.parse.not_inspected) return;
    auto found = bank_of_.find(result.gen);
    if (found == bank_of_.end()) return;
    const int bank = found->second;
    const std::vector<uint8_t>& payload = result.parse.payload;
    std::multiset<uint32_t> model(result.rules.begin(), result.rules.end());
    std::multiset<uint32_t> want = rules_from_fields(*images_[bank], fields_[bank], banks_.strings, {}, payload);
    std::multiset<uint32_t> mixed = rules_with_bounds(*images_[bank], fields_[bank], fields_[1 - bank], banks_.strings, {}, payload);
    bench_.check(model == want, frame.summary + " in generation " + std::to_string(result.gen) + ": the model fires " +
                                    rules_text(model) + ", the fields of bank image " + std::to_string(bank) +
                                    " give " + rules_text(want));
    ++packets_[bank];
    if (mixed != want) ++told_apart_[bank];
    fired_[bank].insert(want.begin(), want.end());
  }

  Bench& bench_;
  const TwoBanks& banks_;
  std::array<std::unique_ptr<ImageIndex>, 2> images_;
  std::array<std::vector<StringFields>, 2> fields_;
  std::map<uint32_t, int> bank_of_;
  std::array<uint64_t, 2> packets_{};
  std::array<uint64_t, 2> told_apart_{};
  std::array<std::set<uint32_t>, 2> fired_;
};

void test_register_header(Bench& bench) {
  const thr::Build& build = bench.build();
  bench.reset();

  // Every register by its header name, at its reset value
  bench.note("registers at their reset values");
  const uint32_t config = THR_PUT(THR_CONFIG_BEAT_BYTES, build.beat_bytes) | THR_PUT(THR_CONFIG_LANES, build.lanes) |
                          THR_PUT(THR_CONFIG_SMALL, build.small);
  const struct {
    const char* name;
    uint32_t address;
    bool readable;
    uint32_t reset;
  } registers[] = {
      {"ID", THR_REG_ID, true, THR_ID_VALUE},
      {"VERSION", THR_REG_VERSION, true, THR_VERSION_VALUE},
      {"CONFIG", THR_REG_CONFIG, true, config},
      {"CTRL", THR_REG_CTRL, true, 0},
      {"CTX_BASE_LO", THR_REG_CTX_BASE_LO, true, 0},
      {"CTX_BASE_HI", THR_REG_CTX_BASE_HI, true, 0},
      {"GEN_CTRL", THR_REG_GEN_CTRL, false, 0},
      {"GEN_STATUS", THR_REG_GEN_STATUS, true, 0},
      {"GEN_NUMBER", THR_REG_GEN_NUMBER, true, 0},
      {"ERR_STATUS", THR_REG_ERR_STATUS, true, 0},
      {"TABLE_SEL", THR_REG_TABLE_SEL, true, 0},
      {"TABLE_INDEX", THR_REG_TABLE_INDEX, true, 0},
      {"TABLE_CMD", THR_REG_TABLE_CMD, false, 0},
      {"TABLE_STATUS", THR_REG_TABLE_STATUS, true, 0},
  };
  for (const auto& reg : registers) {
    uint16_t address = static_cast<uint16_t>(reg.address);
    uint32_t value = bench.reg_read(address, reg.readable ? kOkay : kSlverr);
    if (reg.readable) {
      bench.check(value == reg.reset, std::string(reg.name) + " reads " + hex(value) + ", expected " + hex(reg.reset));
    }
  }
  for (uint32_t w = 0; w < THR_TABLE_WORDS; ++w) {
    uint32_t value = bench.reg_read(static_cast<uint16_t>(THR_REG_TABLE_DATA(w)));
    bench.check(value == 0, "TABLE_DATA" + std::to_string(w) + " reads " + hex(value) + " after reset");
  }
  for (uint32_t i = 0; i < THR_COUNTERS; ++i) {
    uint32_t low = bench.reg_read(static_cast<uint16_t>(THR_REG_COUNTER_LO(i)));
    uint32_t high = bench.reg_read(static_cast<uint16_t>(THR_REG_COUNTER_HI(i)));
    bench.check(low == 0 && high == 0, "counter " + std::to_string(i) + " not zero after reset");
  }
  bench.reg_read(static_cast<uint16_t>(THR_REG_COUNTER_LO(THR_COUNTERS)), kSlverr);

  // Fields of the read-only registers
  uint32_t version = bench.reg_read(THR_REG_VERSION);
  bench.check(THR_GET(version, THR_VERSION_MAJOR) == 1 && THR_GET(version, THR_VERSION_MINOR) == 0,
              "VERSION fields read " + hex(version));
  uint32_t read_config = bench.reg_read(THR_REG_CONFIG);
  bench.check(THR_GET(read_config, THR_CONFIG_BEAT_BYTES) == THR_BEAT_BYTES &&
                  THR_GET(read_config, THR_CONFIG_LANES) == THR_LANES &&
                  THR_GET(read_config, THR_CONFIG_SMALL) == (build.small ? 1u : 0u),
              "CONFIG fields differ from the header's build constants: " + hex(read_config));

  // Fields of the read-write registers
  bench.note("register fields");
  bench.reg_write(THR_REG_CTRL, THR_PUT(THR_CTRL_FLOW_EN, 1));
  uint32_t ctrl = bench.reg_read(THR_REG_CTRL);
  bench.check(THR_GET(ctrl, THR_CTRL_FLOW_EN) == 1 && THR_GET(ctrl, THR_CTRL_INSPECT_EN) == 0,
              "CTRL reads " + hex(ctrl) + " after setting FLOW_EN");
  bench.reg_write(THR_REG_CTRL, THR_PUT(THR_CTRL_INSPECT_EN, 1));
  ctrl = bench.reg_read(THR_REG_CTRL);
  bench.check(THR_GET(ctrl, THR_CTRL_FLOW_EN) == 0 && THR_GET(ctrl, THR_CTRL_INSPECT_EN) == 1,
              "CTRL reads " + hex(ctrl) + " after setting INSPECT_EN");
  bench.reg_write(THR_REG_CTRL, 0);
  bench.reg_write(THR_REG_CTX_BASE_LO, ~0u);
  uint32_t base = bench.reg_read(THR_REG_CTX_BASE_LO);
  bench.check(base == THR_CTX_BASE_LO_ADDR_MASK, "CTX_BASE_LO keeps " + hex(base) + " of all ones");
  bench.reg_write(THR_REG_TABLE_SEL, ~0u);
  bench.reg_write(THR_REG_TABLE_INDEX, ~0u);
  bench.check(bench.reg_read(THR_REG_TABLE_SEL) == THR_TABLE_SEL_TABLE_MASK, "TABLE_SEL keeps other bits than TABLE");
  bench.check(bench.reg_read(THR_REG_TABLE_INDEX) == THR_TABLE_INDEX_ENTRY_MASK,
              "TABLE_INDEX keeps other bits than ENTRY");
  for (uint32_t w = 0; w < THR_TABLE_WORDS; ++w) {
    bench.reg_write(static_cast<uint16_t>(THR_REG_TABLE_DATA(w)), 0x1000u * w + 0x5a);
  }
  for (uint32_t w = 0; w < THR_TABLE_WORDS; ++w) {
    uint32_t value = bench.reg_read(static_cast<uint16_t>(THR_REG_TABLE_DATA(w)));
    bench.check(value == 0x1000u * w + 0x5a, "TABLE_DATA" + std::to_string(w) + " reads " + hex(value));
  }

  // Error fields from a refused command
  bench.reg_write(THR_REG_TABLE_SEL, 0);
  bench.reg_write(THR_REG_TABLE_INDEX, 0);
  bench.reg_write(THR_REG_TABLE_CMD, THR_TABLE_CMD_READ, kSlverr);
  uint32_t errors = bench.reg_read(THR_REG_ERR_STATUS);
  bench.check(THR_GET(errors, THR_ERR_STATUS_TABLE_CMD) == 1 && THR_GET(errors, THR_ERR_STATUS_SWAP) == 0,
              "ERR_STATUS reads " + hex(errors) + " after a refused command");
  bench.check(THR_GET(bench.reg_read(THR_REG_TABLE_STATUS), THR_TABLE_STATUS_ERROR) == 1,
              "TABLE_STATUS.ERROR clear after a refused command");
  bench.reg_write(THR_REG_ERR_STATUS, THR_PUT(THR_ERR_STATUS_TABLE_CMD, 1));
  bench.check(bench.reg_read(THR_REG_ERR_STATUS) == 0, "ERR_STATUS.TABLE_CMD not cleared through its field");

  // A rule set encoded by the table builder, decoded through the header. Every
  // field of the compared entries is nonzero, so a wrong shift or mask shows.
  bench.note("table words of every unit");
  thr::RuleSet set;
  thr::StringSpec short_string{{0x41, 0x7e, 0x09}, 3, 900};
  thr::StringSpec long_string{{'h', 'e', 'a', 'd', 'e', 'r', '-', 'x', '9', '!'}, 12, 4000};
  set.strings = {short_string, long_string};
  thr::ClassSpec cls;
  cls.family = THR_FAMILY_IPV4;
  cls.proto_any = false;
  cls.proto = 6;
  cls.src_addr_any = false;
  cls.src_addr_inv = true;
  cls.src_addr = 3;
  cls.dst_addr_inv = true;
  cls.dst_addr = 6;
  cls.src_range_inv = true;
  cls.src_range = 2;
  cls.dst_range_any = false;
  cls.dst_range_inv = true;
  cls.dst_range = 5;
  cls.flags_value = 0x02;
  cls.flags_mask = 0x12;
  set.classes = {thr::ClassSpec{}, cls};
  const uint32_t rule_id = 11;
  const uint32_t rule_entry = 1001;
  set.rules.push_back(thr::RuleSpec{rule_id, 1, {{0, 3, 700}, {1, 12, 5000}}, static_cast<int32_t>(rule_entry)});
  thr::BuiltTables built = thr::build_tables(build, set, bench.rng());
  if (!built.ok) throw TestFailure("table builder refused the header rule set: " + built.error);
  bench.check(built.rule_entries == std::vector<uint32_t>{rule_entry},
              "the table builder did not keep rule " + std::to_string(rule_id) + " in entry " + std::to_string(rule_entry));
  const uint32_t short_id = built.string_ids[0];
  const uint32_t long_id = built.string_ids[1];
  bench.check(short_id >= THR_STRING_ID_SHORT && long_id >= THR_STRING_ID_CLASS(1) && long_id < THR_STRING_ID_CLASS(2),
              "string IDs " + std::to_string(short_id) + " and " + std::to_string(long_id) +
                  " outside the header's ranges");

  // Classifier, class entry
  thr::TableWords class_words = image_entry(built.image, THR_TABLE_CLASS, 1);
  thr::TableWords class_put{};
  class_put[0] = THR_PUT(THR_CLASS_W0_VALID, 1) | THR_PUT(THR_CLASS_W0_FAMILY, cls.family) |
                 THR_PUT(THR_CLASS_W0_PROTO_ANY, cls.proto_any) | THR_PUT(THR_CLASS_W0_PROTO, cls.proto);
  class_put[1] = THR_PUT(THR_CLASS_W1_SRC_ADDR, cls.src_addr) | THR_PUT(THR_CLASS_W1_SRC_ADDR_ANY, cls.src_addr_any) |
                 THR_PUT(THR_CLASS_W1_SRC_ADDR_INV, cls.src_addr_inv) | THR_PUT(THR_CLASS_W1_DST_ADDR, cls.dst_addr) |
                 THR_PUT(THR_CLASS_W1_DST_ADDR_ANY, cls.dst_addr_any) | THR_PUT(THR_CLASS_W1_DST_ADDR_INV, cls.dst_addr_inv);
  class_put[2] = THR_PUT(THR_CLASS_W2_SRC_RANGE, cls.src_range) |
                 THR_PUT(THR_CLASS_W2_SRC_RANGE_ANY, cls.src_range_any) |
                 THR_PUT(THR_CLASS_W2_SRC_RANGE_INV, cls.src_range_inv) | THR_PUT(THR_CLASS_W2_DST_RANGE, cls.dst_range) |
                 THR_PUT(THR_CLASS_W2_DST_RANGE_ANY, cls.dst_range_any) |
                 THR_PUT(THR_CLASS_W2_DST_RANGE_INV, cls.dst_range_inv);
  class_put[3] = THR_PUT(THR_CLASS_W3_FLAGS_VALUE, cls.flags_value) | THR_PUT(THR_CLASS_W3_FLAGS_MASK, cls.flags_mask);
  bench.check(class_put == class_words, "class entry from the header " + words_text(class_put) +
                                            ", from the table builder " + words_text(class_words));
  write_and_read(bench, THR_TABLE_CLASS, 1, class_put, "class entry 1");
  thr::TableWords class_seen = bench.read_entry(THR_TABLE_CLASS, 1);
  bench.check(THR_GET(class_seen[0], THR_CLASS_W0_PROTO) == 6 && THR_GET(class_seen[0], THR_CLASS_W0_FAMILY) == 1 &&
                  THR_GET(class_seen[1], THR_CLASS_W1_SRC_ADDR) == 3 &&
                  THR_GET(class_seen[2], THR_CLASS_W2_DST_RANGE) == 5 &&
                  THR_GET(class_seen[3], THR_CLASS_W3_FLAGS_MASK) == 0x12,
              "class entry fields read back wrong: " + words_text(class_seen));

  // Matcher, short-string entry
  const uint32_t short_index = short_id - THR_STRING_ID_SHORT;
  thr::TableWords short_words = image_entry(built.image, THR_TABLE_SHORT, short_index);
  thr::TableWords short_put{};
  short_put[0] = THR_PUT(THR_SHORT_W0_BYTE0, 0x41) | THR_PUT(THR_SHORT_W0_BYTE1, 0x7e) |
                 THR_PUT(THR_SHORT_W0_BYTE2, 0x09) | THR_PUT(THR_SHORT_W0_LEN, 3);
  short_put[1] = THR_PUT(THR_SHORT_W1_LO, 3) | THR_PUT(THR_SHORT_W1_HI, 900);
  const uint32_t short_pointer = THR_GET(short_words[2], THR_SHORT_W2_LIST_PTR);
  short_put[2] = THR_PUT(THR_SHORT_W2_LIST_PTR, short_pointer) | THR_PUT(THR_SHORT_W2_LIST_COUNT, 1);
  bench.check(short_put == short_words, "short entry from the header " + words_text(short_put) +
                                            ", from the table builder " + words_text(short_words));
  write_and_read(bench, THR_TABLE_SHORT, short_index, short_put, "short entry");

  // Verifier, signature entry of the class-1 string with its bounds and rule list
  bool found = false;
  uint32_t long_pointer = 0;
  for (const thr::TableEntry& entry : built.image) {
    if (entry.table != THR_TABLE_SIG(1) || !THR_GET(entry.words[0], THR_SIG_W0_VALID) ||
        THR_GET(entry.words[0], THR_SIG_W0_STRING_ID) != long_id) {
      continue;
    }
    found = true;
    bench.check(THR_GET(entry.words[0], THR_SIG_W0_LEN) == long_string.bytes.size(),
                "signature entry length field reads " + hex(entry.words[0]));
    for (uint32_t b = 0; b < long_string.bytes.size(); ++b) {
      uint32_t byte = (entry.words[THR_SIG_BYTE_WORD(b)] >> THR_SIG_BYTE_SHIFT(b)) & 0xff;
      bench.check(byte == long_string.bytes[b], "signature byte " + std::to_string(b) + " reads " + hex(byte));
    }
    bench.check(THR_GET(entry.words[18], THR_SIG_W18_LO) == 12 && THR_GET(entry.words[18], THR_SIG_W18_HI) == 4000 &&
                    THR_GET(entry.words[17], THR_SIG_W17_LIST_COUNT) == 1,
                "signature entry bounds and list fields " + words_text(entry.words));
    long_pointer = THR_GET(entry.words[17], THR_SIG_W17_LIST_PTR);
    thr::TableWords sig_put = entry.words;
    sig_put[17] = THR_PUT(THR_SIG_W17_LIST_PTR, long_pointer) | THR_PUT(THR_SIG_W17_LIST_COUNT, 1);
    sig_put[18] = THR_PUT(THR_SIG_W18_LO, 12) | THR_PUT(THR_SIG_W18_HI, 4000);
    bench.check(sig_put == entry.words, "signature entry from the header " + words_text(sig_put) +
                                            ", from the table builder " + words_text(entry.words));
    write_and_read(bench, entry.table, entry.index, sig_put, "signature entry");
    break;
  }
  bench.check(found, "no signature entry holds string " + std::to_string(long_id));

  // Correlator, rule entry and the rule-list columns of both strings, which name the entry
  thr::TableWords rule_words = image_entry(built.image, THR_TABLE_RULE, rule_entry);
  thr::TableWords rule_put{};
  rule_put[0] = THR_PUT(THR_RULE_W0_VALID, 1) | THR_PUT(THR_RULE_W0_SLOT_MASK, 3) | THR_PUT(THR_RULE_W0_CLASS, 1) |
                THR_PUT(THR_RULE_W0_RULE_ID, rule_id);
  rule_put[THR_RULE_WINDOW_WORD(0)] = THR_PUT(THR_RULE_WINDOW_LO, 3) | THR_PUT(THR_RULE_WINDOW_HI, 700);
  rule_put[THR_RULE_WINDOW_WORD(1)] = THR_PUT(THR_RULE_WINDOW_LO, 12) | THR_PUT(THR_RULE_WINDOW_HI, 5000);
  bench.check(rule_put == rule_words, "rule entry from the header " + words_text(rule_put) +
                                          ", from the table builder " + words_text(rule_words));
  write_and_read(bench, THR_TABLE_RULE, rule_entry, rule_put, "rule entry");
  bench.check(short_pointer != long_pointer, "both strings share rule-list word " + std::to_string(long_pointer));
  const uint32_t position = rule_entry % 4;
  for (const auto& [pointer, slot] : {std::pair<uint32_t, uint32_t>{long_pointer, 1}, {short_pointer, 0}}) {
    thr::TableWords list_words = image_entry(built.image, THR_TABLE_RULE_LIST, pointer);
    uint32_t column = (list_words[THR_RULE_LIST_COLUMN_WORD(position)] >> THR_RULE_LIST_COLUMN_SHIFT(position)) &
                      THR_RULE_LIST_COLUMN_MASK;
    bench.check(column == thr_column(rule_entry, slot) && thr_column_entry(column, position) == rule_entry &&
                    THR_GET(column, THR_COLUMN_SLOT) == slot,
                "rule-list column " + hex(column) + " does not name entry " + std::to_string(rule_entry) + " slot " +
                    std::to_string(slot));
    write_and_read(bench, THR_TABLE_RULE_LIST, pointer, list_words, "rule-list word");
  }

  // Generation fields and one counter, through a few frames
  bench.note("generation fields and a counter");
  bench.reg_write(THR_REG_GEN_CTRL, THR_PUT(THR_GEN_CTRL_SWAP, 1));
  uint32_t status = bench.reg_read(THR_REG_GEN_STATUS);
  bench.check(THR_GET(status, THR_GEN_STATUS_VALID) == 1, "GEN_STATUS.VALID clear after a swap: " + hex(status));
  bench.wait_not_pending();
  bench.check(bench.reg_read(THR_REG_GEN_NUMBER) == 1, "GEN_NUMBER not 1 after a swap");
  bench.reg_write(THR_REG_CTRL, THR_PUT(THR_CTRL_INSPECT_EN, 1));
  bench.egress_ready.hold = true;
  FrameOptions options;
  options.max_length = 300;
  uint64_t bytes = 0;
  for (int i = 0; i < 5; ++i) {
    Frame frame = random_frame(bench.rng(), options);
    bytes += frame.bytes.size();
    bench.send(frame);
  }
  while (!bench.ingress_idle()) bench.tick();
  bench.reg_write(THR_REG_GEN_CTRL, THR_PUT(THR_GEN_CTRL_SWAP, 1));
  status = bench.reg_read(THR_REG_GEN_STATUS);
  bench.check(THR_GET(status, THR_GEN_STATUS_PENDING) == 1, "GEN_STATUS.PENDING clear with old packets held");
  bench.reg_write(THR_REG_GEN_CTRL, THR_PUT(THR_GEN_CTRL_SWAP, 1), kSlverr);
  errors = bench.reg_read(THR_REG_ERR_STATUS);
  bench.check(THR_GET(errors, THR_ERR_STATUS_SWAP) == 1, "ERR_STATUS.SWAP clear after a refused swap: " + hex(errors));
  bench.reg_write(THR_REG_ERR_STATUS, THR_PUT(THR_ERR_STATUS_SWAP, 1));
  bench.egress_ready.hold = false;
  bench.drain();
  bench.wait_not_pending();
  uint64_t packets = bench.read_counter(THR_CNT_PACKETS);
  uint64_t counted = bench.read_counter(THR_CNT_BYTES);
  bench.check(packets == 5 && counted == bytes, "counters read " + std::to_string(packets) + " packets and " +
                                                    std::to_string(counted) + " bytes, sent 5 and " +
                                                    std::to_string(bytes));

  // Bounds and rule lists of both banks across a swap, one packet under each
  bench.note("bounds and rule lists of both banks");
  TwoBanks banks = two_banks(bench);
  check_built_fields(bench, banks);
  FieldWatch watch(bench, banks);
  bench.load_tables(banks.built[0].image);
  read_back_fields(bench, banks, 0, "first bank before its swap");
  watch.next_generation(0);
  bench.swap();
  bench.load_tables(banks.built[1].image);
  read_back_fields(bench, banks, 1, "second bank before its swap");
  bench.send(two_bank_frame(bench, banks));
  bench.drain();
  watch.next_generation(1);
  bench.swap();
  read_back_fields(bench, banks, 0, "first bank after both swaps");
  bench.send(two_bank_frame(bench, banks));
  bench.drain();
  watch.report("one packet under each bank");
}

void test_table_access(Bench& bench) {
  thr::Model& model = bench.model();
  bench.reset();
  std::vector<TableSpec> specs = table_specs();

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
      thr::TableWords words = random_entry(spec.selector, bench.rng());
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

  // The rule ID of every rule entry is among the bits the model keeps, so a design that drops it fails
  for (auto [selector, index] : written) {
    if (selector != THR_TABLE_RULE) continue;
    uint32_t stored = THR_GET(model.table_read(selector, index)[0], THR_RULE_W0_RULE_ID);
    uint32_t seen = THR_GET(bench.read_entry(selector, index)[0], THR_RULE_W0_RULE_ID);
    bench.check(stored != 0 && seen == stored, "rule entry " + std::to_string(index) + " reads rule ID " +
                                                   std::to_string(seen) + ", the model holds " + std::to_string(stored));
  }

  // A rule entry with every bit of W0 set reads back the model's readable bits, the highest rule ID among them
  const uint32_t last_rule = static_cast<uint32_t>(THR_RULE_ENTRIES - 1);
  thr::TableWords all_ones = random_entry(THR_TABLE_RULE, bench.rng());
  all_ones[0] = ~0u;
  bench.check(bench.table_command(THR_TABLE_RULE, last_rule, THR_TABLE_CMD_WRITE, &all_ones) == kOkay,
              "write of the last rule entry refused");
  model.table_write(THR_TABLE_RULE, last_rule, all_ones);
  thr::TableWords want = model.table_read(THR_TABLE_RULE, last_rule);
  thr::TableWords seen = bench.read_entry(THR_TABLE_RULE, last_rule);
  bench.check(THR_GET(want[0], THR_RULE_W0_RULE_ID) == last_rule,
              "the model keeps rule ID " + std::to_string(THR_GET(want[0], THR_RULE_W0_RULE_ID)) + " of W0 " +
                  hex(all_ones[0]) + ", expected " + std::to_string(last_rule));
  bench.check(seen == want, "rule entry " + std::to_string(last_rule) + " with W0 " + hex(all_ones[0]) + " reads " +
                                words_text(seen) + ", expected " + words_text(want));

  // Refused commands
  bench.note("refused commands");
  auto expect_refused = [&](uint8_t selector, uint32_t index, uint32_t command, const std::string& what) {
    thr::TableWords before{};
    for (int w = 0; w < thr::kTableWords; ++w) before[w] = bench.reg_read(THR_REG_TABLE_DATA(w));
    thr::TableWords words = random_entry(THR_TABLE_ADDRESS, bench.rng());
    if (command == 1) {
      for (int w = 0; w < thr::kTableWords; ++w) before[w] = words[w];
    }
    int resp = bench.table_command(selector, index, command, command == 1 ? &words : nullptr);
    bench.check(resp == kSlverr, what + " answered " + std::to_string(resp) + ", expected SLVERR");
    bench.check(bench.reg_read(THR_REG_TABLE_STATUS) == 1, what + " left TABLE_STATUS.ERROR clear");
    bench.check((bench.reg_read(THR_REG_ERR_STATUS) & THR_ERR_STATUS_TABLE_CMD_MASK) != 0, what + " left ERR_STATUS.TABLE_CMD clear");
    bench.reg_write(THR_REG_ERR_STATUS, THR_ERR_STATUS_TABLE_CMD_MASK);
    if (command == 2) {
      for (int w = 0; w < thr::kTableWords; ++w) {
        uint32_t value = bench.reg_read(THR_REG_TABLE_DATA(w));
        bench.check(value == before[w], what + " changed TABLE_DATA" + std::to_string(w));
      }
    }
  };
  for (const TableSpec& spec : specs) {
    std::string table = "table " + hex(spec.selector);
    expect_refused(spec.selector, spec.entries, 1, "write of " + table + " at index " + std::to_string(spec.entries));
    expect_refused(spec.selector, spec.entries, 2, "read of " + table + " at index " + std::to_string(spec.entries));
  }
  const uint8_t unknown[] = {0x00, 0x04, 0x0f, 0x12, 0x2c, 0x2f, 0x33, 0x37, 0x3b, 0x3f, 0x40, 0x43, 0x80, 0xff};
  for (uint8_t selector : unknown) {
    expect_refused(selector, 0, 1, "write of unknown table " + hex(selector));
    expect_refused(selector, 0, 2, "read of unknown table " + hex(selector));
  }

  // Selector 0x40 names no table at any index
  for (uint32_t index : {1u, THR_STRINGS - 1, 0xffffu}) {
    expect_refused(0x40, index, 1, "write of table 0x40 at index " + std::to_string(index));
    expect_refused(0x40, index, 2, "read of table 0x40 at index " + std::to_string(index));
  }
  for (uint32_t command : {0u, 3u, 0xffffffffu}) {
    expect_refused(THR_TABLE_ADDRESS, 0, command, "command value " + hex(command));
  }

  // A completed command clears TABLE_STATUS.ERROR
  bench.read_entry(THR_TABLE_ADDRESS, 0);
  bench.check(bench.reg_read(THR_REG_TABLE_STATUS) == 0, "TABLE_STATUS.ERROR still set after a completed command");

  // Refused writes left every entry alone
  bench.note("reading back after refused commands");
  compare_all("after refused commands");

  // The other bank takes new entries at the same indexes across a swap, and the first bank keeps its own
  bench.note("both banks across a swap");
  bench.swap();
  for (auto [selector, index] : written) {
    thr::TableWords words = random_entry(selector, bench.rng());
    int resp = bench.table_command(selector, index, 1, &words);
    bench.check(resp == kOkay, "write of table " + hex(selector) + "[" + std::to_string(index) + "] in the other bank refused");
    if (resp == kOkay) model.table_write(selector, index, words);
  }
  compare_all("other bank");
  bench.swap();
  compare_all("first bank after two swaps");
  bench.swap();
  compare_all("other bank after three swaps");
}

void test_generation(Bench& bench) {
  thr::Model& model = bench.model();
  bench.reset();
  bench.reg_write(THR_REG_CTX_BASE_LO, static_cast<uint32_t>(kContextBase));
  bench.reg_write(THR_REG_CTX_BASE_HI, static_cast<uint32_t>(kContextBase >> 32));
  bench.memory().set_region(kContextBase);
  bench.set_ctrl(true, false);
  FrameOptions options;
  options.max_length = 600;

  // No generation yet
  bench.note("traffic before the first swap");
  bench.check(bench.reg_read(THR_REG_GEN_STATUS) == 0, "GEN_STATUS not zero after reset");
  for (int i = 0; i < 12; ++i) bench.send(random_frame(bench.rng(), options));
  bench.drain();
  bench.check(bench.totals().flags[THR_VERDICT_NOT_INSPECTED_SHIFT] == 12, "model did not mark every packet before the first swap NOT_INSPECTED");

  // First swap with no traffic
  bench.note("first swap, no traffic");
  thr::TableImage image = build_image(bench, quiet_rule_set(bench.rng()));
  thr::TableWords first{}, second{}, refused{};
  first[0] = 0x11111111;
  first[4] = THR_PUT(THR_ADDRESS_W4_VALID, 1) | THR_PUT(THR_ADDRESS_W4_PREFIX_LEN, 32);
  second[0] = 0x22222222;
  second[4] = THR_PUT(THR_ADDRESS_W4_VALID, 1) | THR_PUT(THR_ADDRESS_W4_PREFIX_LEN, 24);
  refused[0] = 0x33333333;
  refused[4] = THR_PUT(THR_ADDRESS_W4_VALID, 1) | THR_PUT(THR_ADDRESS_W4_PREFIX_LEN, 16);
  bench.load_tables(image);
  bench.check(bench.table_command(THR_TABLE_ADDRESS, 0, 1, &first) == kOkay, "table write refused");
  model.table_write(THR_TABLE_ADDRESS, 0, first);
  bench.reg_write(THR_REG_GEN_CTRL, 1);
  uint32_t status = bench.reg_read(THR_REG_GEN_STATUS);
  bench.check((status & THR_GEN_STATUS_VALID_MASK) != 0, "GEN_STATUS.VALID clear after the first swap");
  bench.check(bench.reg_read(THR_REG_GEN_NUMBER) == 1, "GEN_NUMBER not 1 after the first swap");
  bench.wait_not_pending();
  for (int i = 0; i < 12; ++i) bench.send(random_frame(bench.rng(), options));
  bench.drain();

  // Second bank, then a swap held pending by a packet at egress
  bench.note("swap held pending");
  bench.load_tables(image);
  bench.check(bench.table_command(THR_TABLE_ADDRESS, 0, 1, &second) == kOkay, "table write refused");
  model.table_write(THR_TABLE_ADDRESS, 0, second);
  bench.egress_ready.hold = true;
  for (int i = 0; i < 3; ++i) bench.send(random_frame(bench.rng(), options));
  while (!bench.ingress_idle()) bench.tick();
  bench.run(20);
  bench.reg_write(THR_REG_GEN_CTRL, 1);
  status = bench.reg_read(THR_REG_GEN_STATUS);
  bench.check(status == (THR_GEN_STATUS_PENDING_MASK | THR_GEN_STATUS_VALID_MASK), "GEN_STATUS " + hex(status) + " with old packets held at egress");
  bench.check(bench.reg_read(THR_REG_GEN_NUMBER) == 2, "GEN_NUMBER not 2 after the second swap");

  // Refusals while pending
  int resp = bench.table_command(THR_TABLE_ADDRESS, 0, 1, &refused);
  bench.check(resp == kSlverr, "table write while PENDING answered " + std::to_string(resp));
  resp = bench.table_command(THR_TABLE_ADDRESS, 0, 2, nullptr);
  bench.check(resp == kSlverr, "table read while PENDING answered " + std::to_string(resp));
  bench.check(bench.reg_read(THR_REG_TABLE_STATUS) == 1, "TABLE_STATUS.ERROR clear after a refused command");
  resp = bench.write_register(THR_REG_GEN_CTRL, 1);
  bench.check(resp == kSlverr, "swap while PENDING answered " + std::to_string(resp));
  bench.check(bench.reg_read(THR_REG_GEN_NUMBER) == 2, "refused swap changed GEN_NUMBER");
  uint32_t errors = bench.reg_read(THR_REG_ERR_STATUS);
  bench.check(errors == (THR_ERR_STATUS_TABLE_CMD_MASK | THR_ERR_STATUS_SWAP_MASK), "ERR_STATUS " + hex(errors) + " after refusals, expected 0xc");
  bench.reg_write(THR_REG_ERR_STATUS, THR_ERR_STATUS_TABLE_CMD_MASK | THR_ERR_STATUS_SWAP_MASK);
  status = bench.reg_read(THR_REG_GEN_STATUS);
  bench.check(status == (THR_GEN_STATUS_PENDING_MASK | THR_GEN_STATUS_VALID_MASK), "PENDING cleared while old packets are held at egress");

  // New-generation packets queue behind the held ones
  for (int i = 0; i < 3; ++i) bench.send(random_frame(bench.rng(), options));
  while (!bench.ingress_idle()) bench.tick();
  bench.egress_ready.hold = false;
  bench.drain();
  bench.wait_not_pending();
  bench.check(bench.reg_read(THR_REG_ERR_STATUS) == 0, "ERR_STATUS set by a swap that completed");

  // Refused write wrote nothing into the shadow bank
  thr::TableWords seen = bench.read_entry(THR_TABLE_ADDRESS, 0);
  thr::TableWords want = model.table_read(THR_TABLE_ADDRESS, 0);
  bench.check(seen == want, "shadow address entry 0 reads " + words_text(seen) + " after a refused write, expected " +
                                words_text(want));

  // Swap under traffic
  bench.note("swap under traffic");
  bench.ingress_gap_percent = 30;
  bench.egress_ready.percent = 70;
  uint64_t before = bench.ingress_packets();
  for (int i = 0; i < 40; ++i) bench.send(random_frame(bench.rng(), options));
  while (bench.ingress_packets() < before + 20) bench.tick();
  bench.reg_write(THR_REG_GEN_CTRL, 1);
  bench.drain();
  bench.wait_not_pending();
  bench.check(bench.reg_read(THR_REG_GEN_NUMBER) == 3, "GEN_NUMBER not 3 after the third swap");

  // Bounds and rule lists of both banks, swapped while packets of the first bank are inside
  bench.note("bounds and rule lists of both banks under traffic");
  TwoBanks banks = two_banks(bench);
  check_built_fields(bench, banks);
  FieldWatch watch(bench, banks);
  bench.load_tables(banks.built[0].image);
  read_back_fields(bench, banks, 0, "first bank before its swap");
  watch.next_generation(0);
  bench.swap();
  bench.load_tables(banks.built[1].image);
  read_back_fields(bench, banks, 1, "second bank before its swap");
  before = bench.ingress_packets();
  for (int i = 0; i < 24; ++i) bench.send(two_bank_frame(bench, banks));
  while (bench.ingress_packets() < before + 10) bench.tick();
  watch.next_generation(1);
  bench.reg_write(THR_REG_GEN_CTRL, 1);
  bench.drain();
  bench.wait_not_pending();
  read_back_fields(bench, banks, 0, "first bank after the swap under traffic");
  watch.report("swap under traffic");
}

// Strings of every class length range, drawn at random
std::vector<std::vector<uint8_t>> draw_strings(Bench& bench) {
  std::vector<std::vector<uint8_t>> strings;
  for (size_t length : {2, 5, 11, 24, 64}) strings.push_back(random_bytes(bench, length));
  return strings;
}

// Segments of a few flows whose payloads carry strings of both sets
class FlowTraffic {
 public:
  FlowTraffic(Bench& bench, int flows) : bench_(bench), seq_(flows) {
    for (auto& seq : seq_) seq = static_cast<uint32_t>(bench.draw());
  }

  Frame next(const std::vector<std::vector<uint8_t>>& strings) { return next(strings, 0, seq_.size()); }

  Frame next(const std::vector<std::vector<uint8_t>>& strings, size_t first_flow, size_t flows) {
    size_t flow = first_flow + bench_.draw() % flows;
    std::vector<uint8_t> payload = random_bytes(bench_, 40 + bench_.draw() % 400);
    int inserted = static_cast<int>(bench_.draw() % 3);
    for (int i = 0; i < inserted; ++i) {
      const std::vector<uint8_t>& string = strings[bench_.draw() % strings.size()];
      if (string.size() > payload.size()) continue;
      size_t at = bench_.draw() % (payload.size() - string.size() + 1);
      std::copy(string.begin(), string.end(), payload.begin() + static_cast<std::ptrdiff_t>(at));
    }
    return segment(flow, payload);
  }

  Frame segment(size_t flow, const std::vector<uint8_t>& payload) {
    uint8_t host = static_cast<uint8_t>(flow + 1);
    Frame frame = tcp_frame({10, 9, 0, host}, {10, 9, 1, host}, static_cast<uint16_t>(2000 + flow), 443, seq_[flow],
                            0x18, payload, 64);
    seq_[flow] += static_cast<uint32_t>(payload.size());
    frame.summary = "flow " + std::to_string(flow) + " segment of " + std::to_string(payload.size()) + " bytes";
    return frame;
  }

 private:
  Bench& bench_;
  std::vector<uint32_t> seq_;
};

// Refused table write and swap while PENDING, with the shadow entry left as it was
void check_refusals_while_pending(Bench& bench) {
  uint32_t status = bench.reg_read(THR_REG_GEN_STATUS);
  bench.check(THR_GET(status, THR_GEN_STATUS_PENDING) == 1, "GEN_STATUS.PENDING clear with old packets inside");
  uint32_t number = bench.reg_read(THR_REG_GEN_NUMBER);
  thr::TableWords words = random_entry(THR_TABLE_RULE, bench.rng());
  int resp = bench.table_command(THR_TABLE_RULE, 7, THR_TABLE_CMD_WRITE, &words);
  bench.check(resp == kSlverr, "table write while PENDING answered " + std::to_string(resp));
  resp = bench.write_register(THR_REG_GEN_CTRL, THR_PUT(THR_GEN_CTRL_SWAP, 1));
  bench.check(resp == kSlverr, "second swap while PENDING answered " + std::to_string(resp));
  bench.check(bench.reg_read(THR_REG_GEN_NUMBER) == number, "refused swap changed GEN_NUMBER");
  uint32_t errors = bench.reg_read(THR_REG_ERR_STATUS);
  bench.check(THR_GET(errors, THR_ERR_STATUS_TABLE_CMD) == 1 && THR_GET(errors, THR_ERR_STATUS_SWAP) == 1,
              "ERR_STATUS " + hex(errors) + " after a refused command and swap");
  bench.check(THR_GET(bench.reg_read(THR_REG_TABLE_STATUS), THR_TABLE_STATUS_ERROR) == 1,
              "TABLE_STATUS.ERROR clear after a refused command");
  bench.reg_write(THR_REG_ERR_STATUS, THR_ERR_STATUS_TABLE_CMD_MASK | THR_ERR_STATUS_SWAP_MASK);
}

void check_shadow_entry(Bench& bench, uint8_t table, uint32_t index) {
  thr::TableWords seen = bench.read_entry(table, index);
  thr::TableWords want = bench.model().table_read(table, index);
  bench.check(seen == want, "shadow entry " + hex(table) + "[" + std::to_string(index) + "] reads " + words_text(seen) +
                                " after a refused write, expected " + words_text(want));
}

void test_swap_traffic(Bench& bench) {
  std::vector<std::vector<uint8_t>> old_strings = draw_strings(bench);
  std::vector<std::vector<uint8_t>> new_strings = draw_strings(bench);
  std::vector<std::vector<uint8_t>> both = old_strings;
  both.insert(both.end(), new_strings.begin(), new_strings.end());
  thr::TableImage old_image = build_image(bench, string_rule_set(old_strings, 100));
  thr::TableImage new_image = build_image(bench, string_rule_set(new_strings, 200));
  bring_up(bench, old_image, true, true);
  bench.load_tables(new_image);
  FlowTraffic traffic(bench, 6);
  bench.memory().config().read_latency = 60;
  bench.memory().config().latency_jitter = 40;
  bench.memory().config().interleave = true;
  bench.match_ready = Readiness{70, 1, 200};

  for (int round = 0; round < 3; ++round) {
    // Old packets held at egress while new ones fill every unit behind them
    bench.note("swap under traffic, round " + std::to_string(round));
    uint64_t start = bench.ingress_packets();
    bench.egress_ready = Readiness{};
    bench.egress_ready.hold = true;
    bench.ingress_gap_percent = 5;
    for (int i = 0; i < 60; ++i) bench.send(traffic.next(both));
    while (bench.ingress_packets() < start + 20) bench.tick();
    bench.reg_write(THR_REG_GEN_CTRL, THR_PUT(THR_GEN_CTRL_SWAP, 1));
    uint64_t at_swap = bench.ingress_packets();
    while (bench.ingress_packets() < at_swap + 15 && !bench.ingress_idle()) bench.tick();
    check_refusals_while_pending(bench);
    bench.egress_ready = Readiness{70, 1, 50};
    drain_reporting(bench);
    bench.wait_not_pending();
    bench.note(std::to_string(at_swap - start) + " packets before the swap, " +
               std::to_string(bench.ingress_packets() - at_swap) + " after, " + std::to_string(bench.totals().rules) +
               " rules fired so far");
    check_shadow_entry(bench, THR_TABLE_RULE, 7);

    // Next shadow bank holds the other set again
    bench.load_tables(round % 2 ? new_image : old_image);
  }

  // Swap with no traffic, then traffic under the new generation
  bench.note("swap with no traffic");
  bench.reg_write(THR_REG_GEN_CTRL, THR_PUT(THR_GEN_CTRL_SWAP, 1));
  bench.wait_not_pending();
  for (int i = 0; i < 20; ++i) bench.send(traffic.next(both));
  drain_reporting(bench);
  bench.check(bench.totals().rules > 0, "no rule fired in the model, so the generations were not told apart");

  // Same rules in three placements: the table builder's, the builder's mirrored so that every rule
  // moves to another scoreboard bank, and each rule in the entry of its own ID
  bench.note("same rules placed differently");
  std::vector<std::vector<uint8_t>> strings = draw_strings(bench);
  thr::RuleSet set = string_rule_set(strings, 500);
  set.rules.push_back(thr::RuleSpec{510, 0, {{0}, {2}}});
  set.rules.push_back(thr::RuleSpec{511, 0, {{1}, {3}}});
  set.rules.push_back(thr::RuleSpec{512, 0, {{2}, {4}}});
  const uint32_t rules = static_cast<uint32_t>(bench.build().rules);
  const uint32_t banks = static_cast<uint32_t>(thr::scoreboard_banks(bench.build()));
  std::array<thr::BuiltTables, 3> placements;
  placements[0] = build_with_seed(bench, set, bench.table_seed);
  thr::RuleSet mirrored = set;
  thr::RuleSet own = set;
  for (size_t i = 0; i < set.rules.size(); ++i) {
    mirrored.rules[i].entry = static_cast<int32_t>(rules - 1 - placements[0].rule_entries[i]);
    own.rules[i].entry = static_cast<int32_t>(set.rules[i].rule_id);
  }
  placements[1] = build_with_seed(bench, mirrored, bench.table_seed);
  placements[2] = build_with_seed(bench, own, bench.table_seed);
  std::string entries;
  for (size_t i = 0; i < set.rules.size(); ++i) {
    uint32_t first = placements[0].rule_entries[i];
    uint32_t second = placements[1].rule_entries[i];
    bench.check(first % banks != second % banks, "rule " + std::to_string(set.rules[i].rule_id) + " sits in entries " +
                                                     std::to_string(first) + " and " + std::to_string(second) +
                                                     " of one bank");
    entries += (i ? ", " : "") + std::to_string(set.rules[i].rule_id) + " in " + std::to_string(first) + " and " +
               std::to_string(second);
  }
  bench.note("rule IDs and entries of the first two placements: " + entries);

  // Count each placement's packets and rules in the model
  std::map<uint32_t, size_t> placement_of;
  std::array<uint64_t, 3> packets{};
  std::array<uint64_t, 3> fired{};
  struct HookGuard {
    Bench& bench;
    ~HookGuard() { bench.ingress_hook = nullptr; }
  } guard{bench};
  bench.ingress_hook = [&](const Frame&, const thr::PacketResult& result) {
    auto found = placement_of.find(result.gen);
    if (result.parse.not_inspected || found == placement_of.end()) return;
    ++packets[found->second];
    fired[found->second] += result.rules.size();
  };
  bench.load_tables(placements[0].image);
  placement_of[bench.model().gen_number() + 1] = 0;
  bench.swap();

  // Swap to the next placement while packets of the current one are inside
  bench.egress_ready = Readiness{70, 1, 50};
  bench.ingress_gap_percent = 5;
  for (size_t round = 0; round < 6; ++round) {
    size_t next = (round + 1) % placements.size();
    bench.load_tables(placements[next].image);
    uint64_t start = bench.ingress_packets();
    for (int i = 0; i < 40; ++i) bench.send(traffic.next(strings));
    while (bench.ingress_packets() < start + 15) bench.tick();
    placement_of[bench.model().gen_number() + 1] = next;
    bench.reg_write(THR_REG_GEN_CTRL, THR_PUT(THR_GEN_CTRL_SWAP, 1));
    uint64_t at_swap = bench.ingress_packets();
    drain_reporting(bench);
    bench.wait_not_pending();
    bench.note("swap to placement " + std::to_string(next) + ": " + std::to_string(at_swap - start) +
               " packets before it, " + std::to_string(bench.ingress_packets() - at_swap) + " after");
  }
  for (size_t placement = 0; placement < placements.size(); ++placement) {
    bench.note("placement " + std::to_string(placement) + ": " + std::to_string(packets[placement]) + " packets, " +
               std::to_string(fired[placement]) + " rules in the model");
    bench.check(fired[placement] > 0, "placement " + std::to_string(placement) +
                                          " fired no rule in the model, so its swaps went untested");
  }
}

// A string of the new generation starts in P0, spans all of a short P1 and ends in P2
void test_swap_straddle(Bench& bench) {
  std::vector<uint8_t> first_string = random_bytes(bench, 64);
  std::vector<uint8_t> second_string = random_bytes(bench, 40);
  std::vector<uint8_t> filler = random_bytes(bench, 30);
  thr::TableImage first_image = build_image(bench, string_rule_set({filler, second_string}, 300));
  thr::TableImage second_image = build_image(bench, string_rule_set({filler, first_string}, 400));
  bring_up(bench, first_image, true, true);
  FlowTraffic traffic(bench, 2);
  uint64_t fired = 0;

  struct Round {
    const std::vector<uint8_t>* string;
    size_t in_first;  // string bytes that end P0
    size_t middle;    // bytes of P1
    bool drained;     // P0 has left before the swap
  };
  const Round rounds[] = {
      {&first_string, 40, 5, true},
      {&second_string, 30, 5, false},
      {&first_string, 58, 5, false},
      {&second_string, 20, 1, true},
  };
  int index = 0;
  for (const Round& round : rounds) {
    const std::vector<uint8_t>& string = *round.string;
    bench.load_tables(index % 2 ? first_image : second_image);
    bench.note("straddle round " + std::to_string(index) + ": " + std::to_string(string.size()) + "-byte string, " +
               std::to_string(round.in_first) + " bytes in P0, " + std::to_string(round.middle) + " in P1" +
               (round.drained ? ", P0 drained" : ", P0 in flight"));
    size_t flow = static_cast<size_t>(index % 2);

    // Warm the flow, then P0 ending with the string's first bytes
    bench.send(traffic.segment(flow, random_bytes(bench, 100)));
    std::vector<uint8_t> p0 = random_bytes(bench, 150);
    std::copy(string.begin(), string.begin() + static_cast<std::ptrdiff_t>(round.in_first),
              p0.end() - static_cast<std::ptrdiff_t>(round.in_first));
    bench.send(traffic.segment(flow, p0));
    if (round.drained) {
      bench.drain();
    } else {
      while (!bench.ingress_idle()) bench.tick();
    }

    // Swap, then P1 and P2
    bench.reg_write(THR_REG_GEN_CTRL, THR_PUT(THR_GEN_CTRL_SWAP, 1));
    size_t middle_end = round.in_first + round.middle;
    std::vector<uint8_t> p1(string.begin() + static_cast<std::ptrdiff_t>(round.in_first),
                            string.begin() + static_cast<std::ptrdiff_t>(middle_end));
    std::vector<uint8_t> p2(string.begin() + static_cast<std::ptrdiff_t>(middle_end), string.end());
    std::vector<uint8_t> rest = random_bytes(bench, 50);
    p2.insert(p2.end(), rest.begin(), rest.end());
    bench.send(traffic.segment(flow, p1));
    bench.send(traffic.segment(flow, p2));
    drain_reporting(bench);
    bench.wait_not_pending();
    fired = bench.totals().rules;
    ++index;
  }
  bench.note(std::to_string(fired) + " rules fired in the model");
  bench.check(fired > 0, "the straddling strings fire no rule in the model");
}

void run_case_traffic(Bench& bench, const std::vector<Frame>& frames, bool flow) {
  bench.set_ctrl(true, flow);
  for (const Frame& frame : frames) bench.send(frame);
  drain_reporting(bench);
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

void random_traffic(Bench& bench, const thr::TableImage& image, int frames, bool flow) {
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
  drain_reporting(bench);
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
  random_traffic(bench, build_image(bench, quiet_rule_set(bench.rng())), 150, false);
}

// Release reset with a frame, a CTRL write and a CTRL read all offered in the first cycle after
// it. Every ready output must be high in that cycle, the read must see the write, which goes
// first, and no generation may be valid.
void first_cycle_after_reset(Bench& bench, const Frame& frame, uint32_t ctrl) {
  bench.send(frame);
  bench.release_reset();
  bench.start_write(THR_REG_CTRL, ctrl);
  bench.start_read(THR_REG_CTRL);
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
  bench.check(bench.last_read_resp() == kOkay && bench.last_read_data() == ctrl,
              "CTRL read in the first cycle after reset returned " + hex(bench.last_read_data()) + ", expected " +
                  hex(ctrl) + " since the write goes first");
  bench.check(bench.reg_read(THR_REG_GEN_STATUS) == 0, "generation valid after reset");
  bench.check(bench.reg_read(THR_REG_GEN_NUMBER) == 0, "GEN_NUMBER not zero after reset");
}

void test_reset_mid_traffic(Bench& bench) {
  std::vector<std::vector<uint8_t>> strings = draw_strings(bench);
  strings.push_back(std::vector<uint8_t>(5, 'A'));
  thr::TableImage image = build_image(bench, string_rule_set(strings, 500));
  bench.check_reset_outputs = true;
  bring_up(bench, image, true, true);
  FlowTraffic traffic(bench, 16);

  // Warm half of the flows so that their segments hit
  for (size_t flow = 0; flow < 8; ++flow) bench.send(traffic.segment(flow, random_bytes(bench, 80)));
  drain_reporting(bench);

  // Candidates queued behind a held match stream, then context reads outstanding
  bench.note("traffic before reset");
  bench.memory().config().read_latency = 400;
  bench.egress_ready.hold = true;
  bench.match_ready.hold = true;
  for (size_t flow = 0; flow < 4; ++flow) {
    bench.send(traffic.segment(flow, std::vector<uint8_t>(600, 'A')));
  }
  for (int wait = 0; wait < 5000 && !bench.top().o_match_axis_tvalid; ++wait) bench.tick();
  uint64_t reads = bench.memory().reads;
  for (int i = 0; i < 30; ++i) bench.send(traffic.next(strings, 8, 8));
  while (bench.memory().reads < reads + 2 && !bench.ingress_idle()) bench.tick();
  bench.run(50);
  uint64_t candidates = bench.read_counter(THR_CNT_CANDIDATES(0));
  uint64_t confirmed = bench.read_counter(THR_CNT_CONFIRMED);
  bench.check(candidates > confirmed, "no candidate waits for a verifier lane at the reset (" +
                                          std::to_string(candidates) + " candidates, " +
                                          std::to_string(confirmed) + " confirmed)");
  bench.check(bench.top().o_match_axis_tvalid, "no match record held at the reset");
  bench.check(bench.memory().reads >= reads + 2, "no context read outstanding at the reset");
  bench.check(!bench.ingress_idle(), "traffic ran out before the reset");
  bench.note("reset with " + std::to_string(bench.memory().reads - reads) + " context reads outstanding and " +
             std::to_string(candidates - confirmed) + " candidates not yet confirmed");
  bench.assert_reset();
  bench.run(10);

  // First cycle after reset
  FrameOptions options;
  options.max_length = 3000;
  Frame first = random_frame(bench.rng(), options);
  bench.egress_ready = Readiness{};
  bench.match_ready = Readiness{};
  bench.memory().config() = ContextMemory::Config{};
  first_cycle_after_reset(bench, first, THR_PUT(THR_CTRL_INSPECT_EN, 1));
  bench.drain();
  bench.check(bench.totals().flags[THR_VERDICT_NOT_INSPECTED_SHIFT] == 1,
              "model did not mark the first frame after reset NOT_INSPECTED");

  // Clear contexts, reload, swap and run again with flow tracking
  bench.note("traffic after reset");
  bench.memory().clear_region();
  bench.model().clear_contexts();
  bench.reg_write(THR_REG_CTX_BASE_LO, static_cast<uint32_t>(kContextBase));
  bench.reg_write(THR_REG_CTX_BASE_HI, static_cast<uint32_t>(kContextBase >> 32));
  bench.load_tables(image);
  bench.swap();
  bench.set_ctrl(true, true);
  bench.egress_ready.percent = 70;
  bench.match_ready.percent = 70;
  bench.ingress_gap_percent = 10;
  for (int i = 0; i < 60; ++i) bench.send(traffic.next(strings));
  drain_reporting(bench);
  bench.check(bench.reset_output_errors == 0, "outputs were high in reset");
  bench.check(bench.totals().rules > 0, "no rule fired after the reset in the model");
}

// One-cycle resets

constexpr uint8_t kResetNet = 24;

// Distinct one-byte short strings, each named in slot 0 of four rules of the class that matches
// every frame, with the rule IDs drawn from the whole range
thr::RuleSet short_byte_rules(Bench& bench) {
  const thr::Build& build = bench.build();
  std::vector<uint8_t> bytes(256);
  std::iota(bytes.begin(), bytes.end(), 0);
  std::shuffle(bytes.begin(), bytes.end(), bench.rng());
  std::vector<uint32_t> ids(static_cast<size_t>(build.rules));
  std::iota(ids.begin(), ids.end(), 0);
  std::shuffle(ids.begin(), ids.end(), bench.rng());
  thr::RuleSet set;
  for (uint32_t index = 0; index < static_cast<uint32_t>(build.short_entries); ++index) {
    set.strings.push_back({{bytes[index]}, 0, kNoLimit});
    for (uint32_t rule = 0; rule < 4; ++rule) {
      set.rules.push_back(thr::RuleSpec{ids[4 * index + rule], 0, {{index}}});
    }
  }
  set.classes.push_back(thr::ClassSpec{});
  return set;
}

// TCP frame of 200 to 1,400 bytes of random payload on one of the flows
Frame random_segment(Bench& bench, std::vector<Flow>& flows) {
  Flow& flow = flows[bench.draw() % flows.size()];
  size_t length = 200 + bench.draw() % 1201;
  return flow.segment(random_bytes(bench, length - flow.header_bytes()));
}

// A CTRL write followed by a one-cycle reset, then repeated one-cycle resets while one-byte
// strings fire hundreds of rules a frame
void test_reset_one_cycle(Bench& bench) {
  constexpr int kRounds = 10;
  constexpr int kFramesBefore = 24;
  constexpr int kFramesAfter = 20;
  const uint32_t inspect = THR_PUT(THR_CTRL_INSPECT_EN, 1);
  bench.check_reset_outputs = true;

  // CTRL must read its reset value five cycles after a one-cycle reset
  bench.reset();
  bench.reg_write(THR_REG_CTRL, inspect);
  bench.run(5);
  bench.assert_reset();
  bench.tick();
  bench.release_reset();
  bench.run(5);
  uint32_t ctrl = bench.reg_read(THR_REG_CTRL);
  bench.check(ctrl == 0, "CTRL reads " + hex(ctrl) + " five cycles after a one-cycle reset, expected 0");
  bench.note("CTRL written to " + hex(inspect) + ", reads " + hex(ctrl) + " after a one-cycle reset");

  // Tables of one-byte strings, inspection on and flow tracking off
  bring_up(bench, build_image(bench, short_byte_rules(bench)), true, false);
  std::vector<Flow> flows = make_flows(bench, 8, kResetNet);
  uint64_t rules = 0;
  for (int round = 0; round < kRounds; ++round) {
    // Back-to-back frames, then CTRL cleared and a one-cycle reset while they flow
    uint64_t dropped = bench.ingress_packets() - bench.egress_packets;
    for (int i = 0; i < kFramesBefore; ++i) bench.send(random_segment(bench, flows));
    uint64_t start = bench.cycle();
    bench.run(100 + bench.draw() % 301);
    bench.reg_write(THR_REG_CTRL, 0);
    uint64_t wait = 10 + bench.draw() % 26;
    bench.run(wait);
    bench.check(!bench.ingress_idle(), "round " + std::to_string(round) + ": traffic ran out before the reset");
    bench.note("round " + std::to_string(round) + ": one-cycle reset " + std::to_string(bench.cycle() - start) +
               " cycles into the traffic and " + std::to_string(wait) + " after the CTRL write response, " +
               std::to_string(bench.ingress_packets() - bench.egress_packets - dropped) + " packets inside");
    bench.assert_reset();
    bench.tick();
    first_cycle_after_reset(bench, random_segment(bench, flows), inspect);

    // New tables, then frames that must all leave
    bench.load_tables(build_image(bench, short_byte_rules(bench)));
    bench.swap();
    bench.set_ctrl(true, false);
    for (int i = 0; i < kFramesAfter; ++i) bench.send(random_segment(bench, flows));
    drain_reporting(bench);
    bench.check_counters();
    bench.check(bench.totals().rules > 0, "round " + std::to_string(round) + ": no rule fired in the model");
    rules += bench.totals().rules;
  }
  bench.check(bench.reset_output_errors == 0, "outputs were high in reset");
  figure(bench, std::to_string(kRounds) + " one-cycle resets under traffic, " + std::to_string(rules) +
                    " rules fired in the model after them");
}

// One-cycle reset straight from the random power-up state of a model of its own, then full tables
// and traffic. The shard's model is only reset, so that the checks after the test find it idle.
void test_reset_power_up(Bench& bench) {
  constexpr uint64_t kBudget = 3000000;
  const int power_ups = bench.build().small ? 2 : 1;
  bench.reset();
  for (int trial = 0; trial < power_ups; ++trial) {
    TestClock timer;
    uint32_t state_seed = 1 + static_cast<uint32_t>(bench.draw() % 0x7ffffffe);
    Bench fresh(bench.draw(), bench.build().small, state_seed);
    fresh.begin_test(bench.test(), kBudget);
    fresh.check_reset_outputs = true;
    fresh.note("power-up " + std::to_string(trial) + ", register state drawn from seed " +
               std::to_string(state_seed));
    fresh.assert_reset();
    fresh.tick();
    std::vector<Flow> flows = make_flows(fresh, 8, kResetNet);
    first_cycle_after_reset(fresh, random_segment(fresh, flows), 0);

    // Every table entry is written, since table RAM powers up with random contents
    fresh.reg_write(THR_REG_CTX_BASE_LO, static_cast<uint32_t>(kContextBase));
    fresh.reg_write(THR_REG_CTX_BASE_HI, static_cast<uint32_t>(kContextBase >> 32));
    fresh.memory().set_region(kContextBase);
    fresh.load_tables(build_image(fresh, full_set(fresh, true)));
    fresh.swap();
    fresh.set_ctrl(true, true);

    // Segments of a few flows among frames of every kind
    FrameOptions options;
    options.max_length = 3000;
    for (int i = 0; i < 60; ++i) {
      fresh.send(i % 2 ? random_segment(fresh, flows) : random_frame(fresh.rng(), options));
    }
    drain_reporting(fresh);
    fresh.check_counters();
    fresh.check(fresh.reset_output_errors == 0, "outputs were high in reset");
    figure(fresh, "power-up " + std::to_string(trial) + ": " + std::to_string(fresh.totals().packets) +
                      " packets out, " + std::to_string(fresh.totals().rules) + " rules fired in the model, " +
                      std::to_string(fresh.errors()) + " errors, " + timer.text());
    if (fresh.failures() > 0) {
      bench.error("power-up " + std::to_string(trial) + " from seed " + std::to_string(state_seed) + ": " +
                  std::to_string(fresh.errors()) + " errors");
    }
  }
}

// Back-to-back frames of one length with every sink ready
Frame fixed_frame(Bench& bench, int length, uint32_t seq) {
  std::vector<uint8_t> payload = random_bytes(bench, length - kHeaderBytes);
  uint16_t port = static_cast<uint16_t>(1024 + bench.draw() % 512);
  return tcp_frame({10, 0, 0, 1}, {10, 0, 0, 2}, port, 80, seq, 0x18, payload);
}

void full_rate_setup(Bench& bench, bool flow) {
  full_rate_bring_up(bench, build_image(bench, quiet_rule_set(bench.rng())), kContextBase, flow);
}

void measure_stalls(Bench& bench, uint64_t warmup, const char* what) {
  RunFigures figures = run_ingress(bench, warmup);
  uint64_t cycles = figures.cycles;
  uint64_t beats = cycles ? figures.beats : 0;
  char text[200];
  std::snprintf(text, sizeof text, "%s: %llu beats in %llu cycles after warm-up, %.3f beats per cycle, %llu stall cycles",
                what, static_cast<unsigned long long>(beats), static_cast<unsigned long long>(cycles),
                cycles ? static_cast<double>(beats) / cycles : 0.0, static_cast<unsigned long long>(figures.stalls));
  bench.note(text);
  bench.expect(figures.stalls == 0, Target::kStalls,
               std::string(what) + ": ingress stalled " + std::to_string(figures.stalls) +
                   " cycles after warm-up, first at cycle " + std::to_string(figures.first_stall));
  bench.check(cycles > 0 && beats > 0, std::string(what) + ": no beats measured after warm-up");
  drain_reporting(bench);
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
  std::vector<uint8_t> payload = random_bytes(bench, 10);
  Frame warm = tcp_frame({10, 1, 2, 3}, {10, 4, 5, 6}, 4000, 80, 7000, 0x18, payload, 64);
  bench.send(warm);
  bench.drain();
  bench.run(200);
  uint64_t hits = bench.read_counter(THR_CNT_CACHE_HITS);
  uint64_t candidates_before = candidate_total(bench);
  Frame measured = tcp_frame({10, 1, 2, 3}, {10, 4, 5, 6}, 4000, 80, 7010, 0x18, payload, 64);
  bench.send(measured);
  bench.drain();
  uint64_t latency = bench.last_egress_cycle - bench.last_egress_first_cycle;
  bench.check(bench.read_counter(THR_CNT_CACHE_HITS) == hits + 1, "measured frame did not hit the cache");
  bench.check(candidate_total(bench) == candidates_before, "measured frame raised a Bloom candidate");
  bench.note("64-byte frame, first ingress beat to last egress beat: " + std::to_string(latency) + " cycles");
  bench.expect(latency <= 48, Target::kLatency, "latency " + std::to_string(latency) + " cycles, target 48");
}

// Frame of one beat, mostly an Ethernet header cut short so that the parser flags it
Frame one_beat_frame(Bench& bench) {
  int beat_bytes = bench.build().beat_bytes;
  Frame frame;
  frame.bytes.resize(1 + bench.draw() % beat_bytes);
  for (auto& byte : frame.bytes) byte = static_cast<uint8_t>(bench.draw());
  const uint16_t types[] = {0x0800, 0x86DD, 0x8100, 0x88A8};
  if (frame.bytes.size() >= 14 && bench.draw() % 5 != 0) {
    uint16_t type = types[bench.draw() % 4];
    frame.bytes[12] = static_cast<uint8_t>(type >> 8);
    frame.bytes[13] = static_cast<uint8_t>(type);
  }
  frame.summary = "one-beat frame";
  set_beat_errors(frame, beat_bytes, bench.rng(), 5);
  return frame;
}

// Run until ingress has taken no beat for the given number of cycles
void run_until_ingress_held(Bench& bench, uint64_t quiet) {
  uint64_t beats = bench.ingress_beats;
  uint64_t since = bench.cycle();
  while (bench.cycle() - since < quiet) {
    bench.tick();
    if (bench.ingress_beats != beats) {
      beats = bench.ingress_beats;
      since = bench.cycle();
    }
  }
}

void test_verdict_fifo_full(Bench& bench) {
  constexpr uint64_t kVerdicts = 512;
  constexpr uint64_t kInFlight = 64;
  constexpr uint64_t kTrickled = 200;
  full_rate_setup(bench, false);
  const uint64_t sent_before = bench.ingress_packets();
  const uint64_t out_before = bench.egress_packets;

  // Fill the packet buffer with one-beat frames behind a held egress
  bench.egress_ready.hold = true;
  const uint64_t frames = kVerdicts + kInFlight + kTrickled + 100;
  for (uint64_t i = 0; i < frames; ++i) bench.send(one_beat_frame(bench));
  run_until_ingress_held(bench, 2000);
  uint64_t accepted = bench.ingress_packets() - sent_before;
  bench.note(std::to_string(accepted) + " one-beat frames accepted with egress held");
  bench.check(bench.egress_packets == out_before, "a frame left while egress was held");
  bench.check(accepted >= kVerdicts, "ingress held at " + std::to_string(accepted) + " packets, below the " +
                                         std::to_string(kVerdicts) + " that the verdict FIFO holds");
  bench.check(accepted <= kVerdicts + kInFlight,
              "ingress took " + std::to_string(accepted) + " packets, above " + std::to_string(kVerdicts) +
                  " waiting and " + std::to_string(kInFlight) + " in flight");

  // Let frames out one at a time, so that each freed verdict slot fills again
  bench.egress_ready = Readiness{3, 0, 0};
  uint64_t trickle_start = bench.cycle();
  while (bench.egress_packets - out_before < kTrickled) bench.tick();
  bench.note(std::to_string(kTrickled) + " frames let out one at a time in " +
             std::to_string(bench.cycle() - trickle_start) + " cycles");

  // Release egress and compare everything
  bench.egress_ready = Readiness{};
  drain_reporting(bench);
  bench.check(bench.totals().packets == frames, "only " + std::to_string(bench.totals().packets) + " of " +
                                                    std::to_string(frames) + " frames left egress");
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
    drain_reporting(bench);
    check_context_image(bench);
    bench.note(std::to_string(bench.totals().rules) + " rules fired in " + std::to_string(bench.totals().packets) +
               " packets");
    fired += bench.totals().rules;
  }
  bench.check(fired > 0, "the rule cases fire no rule in the model");
}

// Rules placed in entries by hand

// Strings of distinct bytes, two of each string class, and the filler bytes that none holds, so
// that a packet holds exactly the strings put into it
struct PlacedStrings {
  std::vector<std::vector<uint8_t>> strings;
  std::vector<uint8_t> filler;
};

PlacedStrings placed_strings(Bench& bench) {
  PlacedStrings placed;
  std::vector<uint8_t> bytes(256);
  std::iota(bytes.begin(), bytes.end(), 0);
  std::shuffle(bytes.begin(), bytes.end(), bench.rng());
  size_t next = 0;
  for (size_t length : {2, 3, 5, 6, 9, 12, 20, 33}) {
    placed.strings.emplace_back(bytes.begin() + static_cast<std::ptrdiff_t>(next),
                                bytes.begin() + static_cast<std::ptrdiff_t>(next + length));
    next += length;
  }
  placed.filler.assign(bytes.begin() + static_cast<std::ptrdiff_t>(next), bytes.end());
  return placed;
}

// Frame of filler bytes holding each chosen string once, in random order
Frame placed_frame(Bench& bench, const PlacedStrings& placed, std::vector<size_t> chosen) {
  std::shuffle(chosen.begin(), chosen.end(), bench.rng());
  std::vector<uint8_t> payload;
  auto fill = [&](size_t count) {
    for (size_t i = 0; i < count; ++i) payload.push_back(placed.filler[bench.draw() % placed.filler.size()]);
  };
  std::string names;
  for (size_t string : chosen) {
    fill(bench.draw() % 40);
    payload.insert(payload.end(), placed.strings[string].begin(), placed.strings[string].end());
    names += (names.empty() ? "" : " ") + std::to_string(string);
  }
  fill(1 + bench.draw() % 40);
  uint16_t port = static_cast<uint16_t>(1024 + bench.draw() % 4096);
  Frame frame = tcp_frame({10, 5, 0, 1}, {10, 5, 0, 2}, port, 80, static_cast<uint32_t>(bench.draw()), 0x18, payload);
  frame.summary = "strings " + (names.empty() ? std::string("none") : names) + ", " + frame.summary;
  return frame;
}

// Each string of the set with probability one half, and the given ones in every other frame
Frame placed_frame(Bench& bench, const PlacedStrings& placed, const std::vector<size_t>& together, bool with) {
  std::vector<size_t> chosen;
  for (size_t string = 0; string < placed.strings.size(); ++string) {
    bool forced = with && std::count(together.begin(), together.end(), string);
    if (forced || bench.draw() % 2) chosen.push_back(string);
  }
  return placed_frame(bench, placed, chosen);
}

thr::RuleSet placed_rule_set(const PlacedStrings& placed) {
  thr::RuleSet set;
  for (const std::vector<uint8_t>& bytes : placed.strings) set.strings.push_back({bytes, 0, kNoLimit});
  set.classes.push_back(thr::ClassSpec{});
  return set;
}

// Draw count distinct values from low to high, in ascending order
std::vector<uint32_t> distinct_values(Bench& bench, size_t count, uint32_t low, uint32_t high) {
  std::set<uint32_t> values;
  while (values.size() < count) values.insert(pick(bench.rng(), low, high));
  return std::vector<uint32_t>(values.begin(), values.end());
}

// Every packet's rules in the model against the image of its generation. The test counts the
// packets whose three lowest IDs differ from the IDs of their three lowest fired entries and
// those that report an ID twice.
class PlacedWatch {
 public:
  struct Counts {
    uint64_t packets = 0;
    uint64_t fired = 0;
    uint64_t told_apart = 0;
    std::map<uint32_t, uint64_t> doubled;  // by rule ID, packets that report it twice
    uint64_t doubled_in_verdict = 0;
  };

  PlacedWatch(Bench& bench, const PlacedStrings& placed) : bench_(bench), placed_(placed) {
    bench.ingress_hook = [this](const Frame& frame, const thr::PacketResult& result) { look(frame, result); };
  }
  ~PlacedWatch() { bench_.ingress_hook = nullptr; }

  // Tables of one generation, in place of those watched before
  void follow(uint32_t number, const thr::RuleSet& set, const thr::BuiltTables& built) {
    images_.clear();
    Image& image = images_[number];
    image.index = std::make_unique<ImageIndex>(built.image);
    image.fields = set_fields(*image.index, built.string_ids);
    std::map<uint32_t, int> holders;
    for (size_t i = 0; i < set.rules.size(); ++i) {
      image.entry_of[set.rules[i].rule_id] = built.rule_entries[i];
      ++holders[set.rules[i].rule_id];
    }
    for (const auto& [id, count] : holders) {
      if (count > 1) image.entry_of.erase(id);
    }
  }

  Counts counts() const { return images_.empty() ? Counts{} : images_.begin()->second.counts; }

 private:
  void look(const Frame& frame, const thr::PacketResult& result) {
    auto found = images_.find(result.gen);
    if (result.parse.not_inspected || found == images_.end()) return;
    Image& image = found->second;
    std::multiset<uint32_t> model(result.rules.begin(), result.rules.end());
    std::multiset<uint32_t> want = rules_from_fields(*image.index, image.fields, placed_.strings, {}, result.parse.payload);
    std::string what = frame.summary + " in generation " + std::to_string(result.gen);
    bench_.check(model == want, what + ": the model reports " + rules_text(model) + ", the image gives " +
                                    rules_text(want));

    // Verdict fields from the stored IDs
    std::vector<uint32_t> ids(want.begin(), want.end());
    const thr::Verdict& verdict = result.verdict;
    bool lowest = verdict.rule_count == ids.size() && verdict.overflow == (ids.size() > 3);
    for (size_t i = 0; i < 3; ++i) lowest = lowest && verdict.rule_ids[i] == (i < ids.size() ? ids[i] : 0);
    bench_.check(lowest, what + ": the model's verdict holds " + std::to_string(verdict.rule_count) + " rules, IDs " +
                             std::to_string(verdict.rule_ids[0]) + " " + std::to_string(verdict.rule_ids[1]) + " " +
                             std::to_string(verdict.rule_ids[2]) + ", the image gives " + rules_text(want));

    // Three lowest IDs against the IDs of the three lowest fired entries
    std::vector<std::pair<uint32_t, uint32_t>> by_entry;
    for (uint32_t id : ids) {
      auto entry = image.entry_of.find(id);
      if (entry != image.entry_of.end()) by_entry.push_back({entry->second, id});
    }
    std::sort(by_entry.begin(), by_entry.end());
    if (by_entry.size() == ids.size() && ids.size() > 3) {
      std::set<uint32_t> from_entries;
      for (size_t i = 0; i < 3; ++i) from_entries.insert(by_entry[i].second);
      if (from_entries != std::set<uint32_t>(ids.begin(), ids.begin() + 3)) ++image.counts.told_apart;
    }
    for (uint32_t id : std::set<uint32_t>(ids.begin(), ids.end())) {
      if (want.count(id) < 2) continue;
      ++image.counts.doubled[id];
      if (std::count(verdict.rule_ids.begin(), verdict.rule_ids.end(), id) >= 2) ++image.counts.doubled_in_verdict;
    }
    ++image.counts.packets;
    image.counts.fired += ids.size();
  }

  struct Image {
    std::unique_ptr<ImageIndex> index;
    std::vector<StringFields> fields;
    std::map<uint32_t, uint32_t> entry_of;  // by rule ID, for IDs held by one entry
    Counts counts;
  };

  Bench& bench_;
  const PlacedStrings& placed_;
  std::map<uint32_t, Image> images_;
};

// Send frames of the placed strings, with the match stream and egress often held
void send_placed(Bench& bench, const PlacedStrings& placed, const std::vector<size_t>& together, int frames) {
  bench.egress_ready = Readiness{80, 2, 20};
  bench.match_ready = Readiness{60, 3, 40};
  for (int i = 0; i < frames; ++i) bench.send(placed_frame(bench, placed, together, i % 2 == 0));
  drain_reporting(bench);
}

void test_rules_placed(Bench& bench) {
  const uint32_t rules = static_cast<uint32_t>(bench.build().rules);
  const uint32_t banks = static_cast<uint32_t>(thr::scoreboard_banks(bench.build()));
  PlacedStrings placed = placed_strings(bench);
  PlacedWatch watch(bench, placed);

  // Slots of twelve rules placed by hand, and two rules that the builder places
  std::vector<std::vector<uint32_t>> slots = {{0}, {1}, {2}, {3}, {4}, {5}, {6}, {7}, {0, 4}, {2, 6}, {5, 7}, {1, 3, 7}};
  std::shuffle(slots.begin(), slots.end(), bench.rng());
  std::vector<uint32_t> ids = distinct_values(bench, slots.size() + 2, 0, rules - 1);
  std::vector<uint32_t> entries = distinct_values(bench, slots.size() - 2, 1, rules - 2);
  entries.push_back(0);
  entries.push_back(rules - 1);
  std::sort(entries.rbegin(), entries.rend());
  std::shuffle(ids.begin() + static_cast<std::ptrdiff_t>(slots.size()), ids.end(), bench.rng());

  // Ascending IDs in descending entries
  thr::RuleSet opposite = placed_rule_set(placed);
  for (size_t rule = 0; rule < slots.size(); ++rule) {
    thr::RuleSpec spec{ids[rule], 0, {}, static_cast<int32_t>(entries[rule])};
    for (uint32_t string : slots[rule]) spec.slots.push_back({string});
    opposite.rules.push_back(spec);
  }
  opposite.rules.push_back(thr::RuleSpec{ids[slots.size()], 0, {{1}}});
  opposite.rules.push_back(thr::RuleSpec{ids[slots.size() + 1], 0, {{6}}});
  thr::BuiltTables opposite_built = build_with_seed(bench, opposite, bench.table_seed);
  for (size_t rule = 0; rule < slots.size(); ++rule) {
    bench.check(opposite_built.rule_entries[rule] == entries[rule],
                "the table builder put rule " + std::to_string(ids[rule]) + " in entry " +
                    std::to_string(opposite_built.rule_entries[rule]) + ", not in " + std::to_string(entries[rule]));
  }
  std::string placement;
  for (size_t rule = 0; rule < opposite.rules.size(); ++rule) {
    placement += (rule ? ", " : "") + std::to_string(opposite.rules[rule].rule_id) + " in " +
                 std::to_string(opposite_built.rule_entries[rule]);
  }
  bench.note("rule IDs and entries: " + placement);

  // One ID in two entries of different banks, with a lower ID and a higher one beside it, and the
  // highest ID in two entries of one bank
  std::vector<uint32_t> around = distinct_values(bench, 4, 0, rules - 1);
  const uint32_t lower = around[0];
  const uint32_t shared = around[1];
  const uint32_t higher = around[2];
  const uint32_t same_bank = around[3];
  const uint32_t first_entry = pick(bench.rng(), 0, rules / 2 - 1);
  const uint32_t second_entry = (first_entry + rules / 2 + 1 + bench.draw() % (banks - 2)) % rules;
  const uint32_t row_entry = first_entry + 1;
  const std::vector<uint32_t> forced = {first_entry, second_entry, row_entry, row_entry + banks};
  thr::RuleSet doubled = placed_rule_set(placed);
  doubled.rules.push_back(thr::RuleSpec{shared, 0, {{0}}, static_cast<int32_t>(forced[0])});
  doubled.rules.push_back(thr::RuleSpec{shared, 0, {{1}}, static_cast<int32_t>(forced[1])});
  doubled.rules.push_back(thr::RuleSpec{same_bank, 0, {{5}}, static_cast<int32_t>(forced[2])});
  doubled.rules.push_back(thr::RuleSpec{same_bank, 0, {{6}}, static_cast<int32_t>(forced[3])});
  doubled.rules.push_back(thr::RuleSpec{lower, 0, {{2}, {3}}});
  doubled.rules.push_back(thr::RuleSpec{higher, 0, {{4}}});
  thr::BuiltTables doubled_built = build_with_seed(bench, doubled, bench.table_seed);
  for (size_t rule = 0; rule < forced.size(); ++rule) {
    bench.check(doubled_built.rule_entries[rule] == forced[rule],
                "the table builder put rule " + std::to_string(doubled.rules[rule].rule_id) + " in entry " +
                    std::to_string(doubled_built.rule_entries[rule]) + ", not in " + std::to_string(forced[rule]));
  }
  bench.check(first_entry % banks != second_entry % banks, "entries " + std::to_string(first_entry) + " and " +
                                                               std::to_string(second_entry) + " share a bank");
  bench.note("rule " + std::to_string(shared) + " in entries " + std::to_string(first_entry) + " and " +
             std::to_string(second_entry) + ", rules " + std::to_string(lower) + " and " + std::to_string(higher) +
             " beside them, rule " + std::to_string(same_bank) + " in entries " + std::to_string(forced[2]) + " and " +
             std::to_string(forced[3]) + " of bank " + std::to_string(row_entry % banks));

  // Opposite orders, with every ID held once
  bench.note("entries and IDs in opposite orders");
  bring_up(bench, opposite_built.image, true, false);
  watch.follow(bench.model().gen_number(), opposite, opposite_built);
  send_placed(bench, placed, {}, 80);
  const PlacedWatch::Counts first = watch.counts();

  // One ID in two entries. A reset lets the tables go to the bank that the bench knows, which
  // saves rewriting every entry of the other bank.
  bench.note("one rule ID in two entries");
  bring_up(bench, doubled_built.image, true, false);
  watch.follow(bench.model().gen_number(), doubled, doubled_built);
  send_placed(bench, placed, {0, 1}, 80);
  const PlacedWatch::Counts second = watch.counts();

  bench.note(std::to_string(first.packets) + " packets in opposite orders fired " + std::to_string(first.fired) +
             " rules, " + std::to_string(first.told_apart) +
             " with three lowest IDs other than those of the three lowest entries");
  auto twice = [&](uint32_t id) {
    auto found = second.doubled.find(id);
    return found == second.doubled.end() ? uint64_t{0} : found->second;
  };
  bench.note(std::to_string(second.packets) + " packets with IDs in two entries fired " + std::to_string(second.fired) +
             " rules. Rule " + std::to_string(shared) + " was reported twice in " + std::to_string(twice(shared)) +
             " packets, rule " + std::to_string(same_bank) + " in " + std::to_string(twice(same_bank)) + ", and " +
             std::to_string(second.doubled_in_verdict) + " verdicts held an ID twice among their three lowest");
  bench.check(first.packets == 80 && second.packets == 80, "not every packet was inspected under its generation");
  bench.check(first.told_apart >= 10, "only " + std::to_string(first.told_apart) +
                                          " packets tell the three lowest IDs from the three lowest entries");
  bench.check(twice(shared) >= 20 && twice(same_bank) >= 5 && second.doubled_in_verdict > 0,
              "rules " + std::to_string(shared) + " and " + std::to_string(same_bank) + " reported twice in " +
                  std::to_string(twice(shared)) + " and " + std::to_string(twice(same_bank)) +
                  " packets, an ID twice in the verdict in " + std::to_string(second.doubled_in_verdict));
}

// Control writes under traffic

// Where a register write response fell in the ingress stream
enum WritePoint { kFirstBeat, kMiddleBeat, kLastBeat, kOneBeatFrame, kBetweenFrames, kInsideFrame, kWritePoints };
const char* const kWritePointNames[kWritePoints] = {"first beat",     "middle beat",    "last beat",
                                                    "one-beat frame", "between frames", "stalled inside a frame"};

Frame udp_frame(const std::array<uint8_t, 4>& src, const std::array<uint8_t, 4>& dst, uint16_t src_port,
                uint16_t dst_port, const std::vector<uint8_t>& payload) {
  std::vector<uint8_t> bytes(12, 0x02);
  auto u16 = [&](uint32_t value) {
    bytes.push_back(static_cast<uint8_t>(value >> 8));
    bytes.push_back(static_cast<uint8_t>(value));
  };
  u16(0x0800);
  bytes.push_back(0x45);
  bytes.push_back(0);
  u16(static_cast<uint32_t>(28 + payload.size()));
  u16(1);
  u16(0x4000);
  bytes.push_back(64);
  bytes.push_back(17);
  u16(0);
  bytes.insert(bytes.end(), src.begin(), src.end());
  bytes.insert(bytes.end(), dst.begin(), dst.end());
  u16(src_port);
  u16(dst_port);
  u16(static_cast<uint32_t>(8 + payload.size()));
  u16(0);
  bytes.insert(bytes.end(), payload.begin(), payload.end());
  while (bytes.size() < 64) bytes.push_back(0);
  Frame frame;
  frame.bytes = std::move(bytes);
  frame.summary = "ipv4/udp payload " + std::to_string(payload.size());
  return frame;
}

// Back-to-back mixed traffic whose beats are tracked, so that each register write can be aimed at a
// point of a frame and the point where its response fell can be told afterwards
class ControlTraffic {
 public:
  ControlTraffic(Bench& bench, const std::vector<std::vector<uint8_t>>& strings, int flows)
      : bench_(bench), strings_(strings), seq_(flows), carry_(flows) {}

  void restart() {
    for (auto& seq : seq_) seq = static_cast<uint32_t>(bench_.draw());
    for (auto& carry : carry_) carry.clear();
    ends_.clear();
    base_beats_ = bench_.ingress_beats;
    base_packets_ = bench_.ingress_packets();
    egress_offset_ = bench_.ingress_packets() - bench_.egress_packets;
  }

  // Keep at least this many beats queued beyond the ones taken
  void top_up(uint64_t beats_ahead) {
    while (queued_beats() < taken() + beats_ahead) send(next_frame());
  }

  void tick(bool feed = true) {
    if (feed) top_up(kBeatsAhead);
    bench_.tick();
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) tick();
  }

  // Write a register with its response aimed at a point, and return the point where it fell
  WritePoint write(uint16_t address, uint32_t data, WritePoint aim, int expect = kOkay) {
    if (latency_ == 0) throw TestFailure("register write latency not measured");
    bool feed = true;
    if (aim == kBetweenFrames) {
      // Stop feeding so that ingress runs dry just before the response
      feed = false;
      for (int wait = 0; queued_beats() - taken() > latency_ - 1 && wait < 10000; ++wait) tick(false);
    } else if (aim == kInsideFrame) {
      // Hold the source after a beat taken inside a frame until the response is seen. The hold starts only
      // once the last beat presented was taken, because a presented beat cannot be withdrawn.
      for (int wait = 0; wait < 200; ++wait) {
        top_up(kBeatsAhead);
        if (!bench_.ingress_valid() && !frame_starts_at(taken())) break;
        tick();
      }
      bench_.ingress_hold = true;
    } else {
      for (int wait = 0; wait < 200; ++wait) {
        top_up(latency_ + kBeatsAhead);
        if (point_of(taken() + latency_ - 1) == aim) break;
        tick();
      }
    }
    bench_.start_write(address, data);
    WritePoint point = kInsideFrame;
    for (int wait = 0; bench_.register_busy(); ++wait) {
      if (wait > 1000) throw TestFailure("register write to " + hex(address) + " not answered under traffic");
      uint64_t before = taken();
      tick(feed);
      if (bench_.register_busy()) continue;
      landing_packet_ = base_packets_ + frame_of(before);
      if (taken() > before) {
        point = point_of(before);
      } else {
        point = frame_starts_at(before) ? kBetweenFrames : kInsideFrame;
      }
    }
    bench_.check(bench_.last_write_resp() == expect, "write of " + hex(data) + " to " + hex(address) + " at the " +
                                                         kWritePointNames[point] + " answered " +
                                                         std::to_string(bench_.last_write_resp()));
    bench_.ingress_hold = false;
    return point;
  }

  // Measure the write latency on an idle bus with a harmless write
  void measure_latency(uint16_t address, uint32_t data) {
    bench_.start_write(address, data);
    latency_ = 0;
    while (bench_.register_busy()) {
      bench_.tick();
      ++latency_;
    }
    if (bench_.last_write_resp() != kOkay) throw TestFailure("latency probe write refused");
  }
  uint64_t latency() const { return latency_; }

  // Packet whose beat was taken, or is next, in the cycle of the last write response
  uint64_t landing_packet() const { return landing_packet_; }

  // Run traffic until every packet accepted so far has left egress
  void settle() {
    uint64_t accepted = bench_.ingress_packets();
    uint64_t start = bench_.cycle();
    while (bench_.egress_packets + egress_offset_ < accepted) {
      tick();
      if (bench_.cycle() - start > 200000) throw TestFailure("packets accepted before a write did not leave");
    }
  }

  // Stop feeding and let every queued frame out
  void finish() {
    while (!bench_.ingress_idle()) tick(false);
    bench_.drain();
  }

  uint64_t frames_sent() const { return ends_.size(); }

 private:
  static constexpr uint64_t kBeatsAhead = 24;

  uint64_t taken() const { return bench_.ingress_beats - base_beats_; }
  uint64_t queued_beats() const { return ends_.empty() ? 0 : ends_.back(); }

  void send(const Frame& frame) {
    uint64_t beats = (frame.bytes.size() + bench_.build().beat_bytes - 1) / bench_.build().beat_bytes;
    ends_.push_back(queued_beats() + beats);
    bench_.send(frame);
  }

  bool frame_starts_at(uint64_t beat) const {
    return beat == 0 || std::binary_search(ends_.begin(), ends_.end(), beat);
  }

  uint64_t frame_of(uint64_t beat) const {
    return static_cast<uint64_t>(std::upper_bound(ends_.begin(), ends_.end(), beat) - ends_.begin());
  }

  WritePoint point_of(uint64_t beat) const {
    auto end = std::upper_bound(ends_.begin(), ends_.end(), beat);
    if (end == ends_.end()) return kBetweenFrames;
    uint64_t start = end == ends_.begin() ? 0 : *(end - 1);
    if (*end - start == 1) return kOneBeatFrame;
    if (beat == start) return kFirstBeat;
    if (beat + 1 == *end) return kLastBeat;
    return kMiddleBeat;
  }

  std::vector<uint8_t> payload_with_strings(size_t length) {
    std::vector<uint8_t> payload = random_bytes(bench_, length);
    int inserted = static_cast<int>(bench_.draw() % 3);
    for (int i = 0; i < inserted; ++i) {
      const std::vector<uint8_t>& string = strings_[bench_.draw() % strings_.size()];
      if (string.size() > payload.size()) continue;
      size_t at = bench_.draw() % (payload.size() - string.size() + 1);
      std::copy(string.begin(), string.end(), payload.begin() + static_cast<std::ptrdiff_t>(at));
    }
    return payload;
  }

  // Segment of a flow, sometimes ending with the head of a string whose rest opens the flow's next segment
  Frame segment() {
    size_t flow = bench_.draw() % seq_.size();
    std::vector<uint8_t> payload = carry_[flow];
    carry_[flow].clear();
    std::vector<uint8_t> body = payload_with_strings(bench_.draw() % 8 == 0 ? 0 : 1 + bench_.draw() % 200);
    payload.insert(payload.end(), body.begin(), body.end());
    if (bench_.draw() % 4 == 0) {
      const std::vector<uint8_t>& string = strings_[bench_.draw() % strings_.size()];
      size_t cut = 1 + bench_.draw() % (string.size() - 1);
      payload.insert(payload.end(), string.begin(), string.begin() + static_cast<std::ptrdiff_t>(cut));
      carry_[flow].assign(string.begin() + static_cast<std::ptrdiff_t>(cut), string.end());
    }
    uint8_t host = static_cast<uint8_t>(flow + 1);
    Frame frame = tcp_frame({10, 7, 0, host}, {10, 7, 1, host}, static_cast<uint16_t>(3000 + flow), 443, seq_[flow],
                            0x18, payload, 64);
    seq_[flow] += static_cast<uint32_t>(payload.size());
    frame.summary = "flow " + std::to_string(flow) + " segment of " + std::to_string(payload.size()) + " bytes";
    return frame;
  }

  Frame next_frame() {
    uint64_t kind = bench_.draw() % 20;
    if (kind < 11) return segment();
    if (kind < 15) {
      uint8_t host = static_cast<uint8_t>(bench_.draw() % 4);
      return udp_frame({10, 8, 0, host}, {10, 8, 1, host}, 5000, 53, payload_with_strings(1 + bench_.draw() % 200));
    }
    if (kind < 17) return one_beat_frame(bench_);
    FrameOptions options;
    options.max_length = 300;
    Frame frame = random_frame(bench_.rng(), options);
    set_beat_errors(frame, bench_.build().beat_bytes, bench_.rng(), 5);
    return frame;
  }

  Bench& bench_;
  std::vector<std::vector<uint8_t>> strings_;
  std::vector<uint32_t> seq_;
  std::vector<std::vector<uint8_t>> carry_;
  std::vector<uint64_t> ends_;  // beat count at the end of each frame sent since the restart
  uint64_t base_beats_ = 0;
  uint64_t base_packets_ = 0;
  uint64_t landing_packet_ = 0;
  uint64_t egress_offset_ = 0;
  uint64_t latency_ = 0;
};

// CTRL writes at every point of a frame while traffic flows. INSPECT_EN is exact from the first beat
// after the response. A packet in progress may see either FLOW_EN, so FLOW_EN changes only after every
// packet still inside was accepted with INSPECT_EN clear, since a packet that is not inspected uses no
// context either way.
void test_control_under_traffic(Bench& bench) {
  constexpr int kRounds = 4;
  constexpr int kMinLandings = 3;
  std::vector<std::vector<uint8_t>> strings = draw_strings(bench);
  for (const auto& string : draw_strings(bench)) strings.push_back(string);
  thr::TableImage image = build_image(bench, string_rule_set(strings, 500));
  ControlTraffic traffic(bench, strings, 8);
  std::array<std::array<int, kWritePoints>, 2> landed{};  // CTRL writes that keep and change FLOW_EN
  int other_writes = 0;
  uint32_t ctrl = 0;
  uint64_t aimed = 0;
  size_t flow_changes = 0;
  const WritePoint frame_points[] = {kFirstBeat, kMiddleBeat, kLastBeat, kOneBeatFrame, kInsideFrame};
  const WritePoint flow_points[] = {kFirstBeat,   kLastBeat,     kBetweenFrames, kMiddleBeat,
                                    kInsideFrame, kOneBeatFrame, kBetweenFrames};

  // Cycle through the points of a frame and put about one write in five between frames
  auto aim = [&] {
    if (bench.draw() % 5 == 0) return kBetweenFrames;
    return frame_points[aimed++ % std::size(frame_points)];
  };
  auto write_ctrl = [&](uint32_t value) {
    bool flow_change = ((value ^ ctrl) & THR_CTRL_FLOW_EN_MASK) != 0;
    WritePoint target = flow_change ? flow_points[flow_changes++ % std::size(flow_points)] : aim();
    WritePoint point = traffic.write(THR_REG_CTRL, value, target);
    bench.note("CTRL " + hex(ctrl) + " to " + hex(value) + ", response on the " + kWritePointNames[point] +
               " of packet " + std::to_string(traffic.landing_packet()));
    ++landed[flow_change][point];
    ctrl = value;
  };
  auto toggle_inspect = [&](int writes) {
    for (int i = 0; i < writes; ++i) {
      traffic.run(10 + bench.draw() % 120);
      bool same = bench.draw() % 6 == 0;
      write_ctrl(same ? ctrl : ctrl ^ THR_CTRL_INSPECT_EN_MASK);
    }
  };

  // Writes that must leave traffic alone
  auto other_registers = [&](const thr::TableEntry& entry) {
    traffic.run(20 + bench.draw() % 60);
    traffic.write(THR_REG_ERR_STATUS, 0x1f, aim());
    traffic.write(THR_REG_GEN_NUMBER, 0, aim(), kSlverr);
    traffic.write(THR_REG_TABLE_SEL, entry.table, aim());
    traffic.write(THR_REG_TABLE_INDEX, entry.index, aim());
    for (int w = 0; w < thr::kTableWords; ++w) traffic.write(THR_REG_TABLE_DATA(w), entry.words[w], aim());
    other_writes += 4 + thr::kTableWords;

    // Write the active entry into the shadow bank and read it back
    traffic.top_up(4000 / bench.build().beat_bytes);
    bench.check(bench.table_command(entry.table, entry.index, THR_TABLE_CMD_WRITE, &entry.words) == kOkay,
                "shadow write under traffic refused");
    bench.model().table_write(entry.table, entry.index, entry.words);
    thr::TableWords seen = bench.read_entry(entry.table, entry.index);
    bench.check(seen == entry.words, "shadow entry " + hex(entry.table) + "[" + std::to_string(entry.index) +
                                         "] reads " + words_text(seen) + " after a write under traffic, expected " +
                                         words_text(entry.words));
    ++other_writes;
  };

  for (int round = 0; round < kRounds; ++round) {
    bool last = round + 1 == kRounds;
    bring_up(bench, image, false, false);
    bench.egress_ready = Readiness{90, 1, 20};
    bench.match_ready = Readiness{};
    bench.ingress_gap_percent = 0;
    ctrl = 0;
    if (traffic.latency() == 0) traffic.measure_latency(THR_REG_CTRL, 0);
    traffic.restart();
    bench.note("round " + std::to_string(round) + ": inspection toggled with flow tracking off");
    toggle_inspect(6);

    // Turn flow tracking on once no inspected packet is inside
    if (ctrl & THR_CTRL_INSPECT_EN_MASK) write_ctrl(0);
    traffic.settle();
    traffic.run(bench.draw() % 40);
    write_ctrl(round % 2 ? THR_CTRL_FLOW_EN_MASK : THR_CTRL_FLOW_EN_MASK | THR_CTRL_INSPECT_EN_MASK);
    bench.note("round " + std::to_string(round) + ": inspection toggled with flow tracking on");
    toggle_inspect(8);
    other_registers(image[bench.draw() % image.size()]);
    toggle_inspect(4);
    if (last) break;

    // Turn flow tracking off the same way
    if (ctrl & THR_CTRL_INSPECT_EN_MASK) write_ctrl(THR_CTRL_FLOW_EN_MASK);
    traffic.settle();
    traffic.run(bench.draw() % 40);
    write_ctrl(round % 2 ? THR_CTRL_INSPECT_EN_MASK : 0);
    bench.note("round " + std::to_string(round) + ": inspection toggled with flow tracking off again");
    toggle_inspect(4);

    // Counters clear only at reset, so compare them before the next round
    traffic.finish();
    bench.check_counters();
    uint32_t errors = bench.reg_read(THR_REG_ERR_STATUS);
    bench.check(errors == 0, "ERR_STATUS " + hex(errors) + " after traffic without errors");
  }
  traffic.finish();
  uint32_t errors = bench.reg_read(THR_REG_ERR_STATUS);
  bench.check(errors == 0, "ERR_STATUS " + hex(errors) + " after traffic without errors");

  // Every point of a frame must have taken a CTRL write
  std::string points;
  for (int point = 0; point < kWritePoints; ++point) {
    int total = landed[0][point] + landed[1][point];
    points += std::string(point ? ", " : "") + kWritePointNames[point] + " " + std::to_string(total) + " (" +
              std::to_string(landed[1][point]) + " changing FLOW_EN)";
    if (point != kOneBeatFrame) {
      bench.check(total >= kMinLandings, "only " + std::to_string(total) + " CTRL write responses at the point " +
                                             kWritePointNames[point] + ", " + std::to_string(kMinLandings) +
                                             " required");
    }
  }
  bench.note("register write latency " + std::to_string(traffic.latency()) + " cycles, " +
             std::to_string(traffic.frames_sent()) + " frames in the last round, " + std::to_string(other_writes) +
             " other writes");
  bench.note("CTRL write responses: " + points);
  const EgressTotals& totals = bench.totals();
  bench.note("last round: " + std::to_string(totals.rules) + " rules fired, " +
             std::to_string(totals.flags[THR_VERDICT_NOT_INSPECTED_SHIFT]) + " packets not inspected, " +
             std::to_string(totals.context_packets) + " packets used a context");
  bench.check(totals.rules > 0 && totals.context_packets > 0 && totals.flags[THR_VERDICT_NOT_INSPECTED_SHIFT] > 0,
              "the model saw no rule, no context use or no packet left uninspected, so the writes went untested");
}

struct Test {
  const char* name;
  std::function<void(Bench&)> run;
  uint64_t budget;
};

const std::vector<Test>& tests() {
  static const std::vector<Test> list = {
      {"registers", test_registers, 200000},
      {"register_header", test_register_header, 2000000},
      {"table_access", test_table_access, 400000},
      {"generation", test_generation, 3000000},
      {"swap_traffic", test_swap_traffic, 4000000},
      {"swap_straddle", test_swap_straddle, 2000000},
      {"parser_cases", test_parser_cases, 3000000},
      {"random_flags", test_random_flags, 6000000},
      {"random_traffic", test_random_traffic, 8000000},
      {"counters", test_counters, 3000000},
      {"reset_mid_traffic", test_reset_mid_traffic, 4000000},
      {"reset_one_cycle", test_reset_one_cycle, 4000000},
      {"reset_power_up", test_reset_power_up, 200000},
      {"throughput_64", test_throughput_64, 2000000},
      {"jumbo_then_small", test_jumbo_then_small, 2000000},
      {"latency_64", test_latency_64, 2000000},
      {"rules_basic", test_rules_basic, 8000000},
      {"rules_placed", test_rules_placed, 2000000},
      {"perf_full_tables", test_perf_full_tables, 12000000},
      {"perf_short_bytes", test_perf_short_bytes, 12000000},
      {"perf_short_bytes_tables", test_perf_short_bytes_tables, 30000000},
      {"perf_context_miss", test_perf_context_miss, 12000000},
      {"perf_all_hits", test_perf_all_hits, 6000000},
      {"perf_all_hits_chain", test_perf_all_hits_chain, 6000000},
      {"perf_all_hits_nested", test_perf_all_hits_nested, 6000000},
      {"perf_bloom_rate", test_perf_bloom_rate, 8000000},
      {"swap_all_flows", test_swap_all_flows, 2000000},
      {"swap_tail_positions", test_swap_tail_positions, 4000000},
      {"context_errors", test_context_errors, 2000000},
      {"random_long", test_random_long, 8000000},
      {"verdict_fifo_full", test_verdict_fifo_full, 2000000},
      {"control_under_traffic", test_control_under_traffic, 3000000},
      {"random_soak", test_random_soak, 400000000},
      {"review_same_cycle_duplicates", test_review_same_cycle_duplicates, 6000000},
      {"review_all_hits_distinct", test_review_all_hits_distinct, 8000000},
      {"review_pure_acks_after_swap", test_review_pure_acks_after_swap, 4000000},
      {"review_fin_after_swap", test_review_fin_after_swap, 2000000},
      {"review_context_error_writes", test_review_context_error_writes, 2000000},
      {"review_carried_bounds", test_review_carried_bounds, 4000000},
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

      // Compare context memory with the model once the cache is flushed
      check_context_image(*bench);
      bench->check_counters();
      ok = bench->failures() == 0;
      if (!ok) std::printf("  %d errors, %d missed targets\n", bench->errors(), bench->misses());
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
