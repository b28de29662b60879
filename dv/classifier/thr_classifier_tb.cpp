// Classifier unit testbench

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vthr_classifier_harness.h"
#include "thr_model.h"
#include "verilated.h"

namespace {

const thr::Build kBuild = thr::Build::selected();

constexpr uint64_t kWatchdogCycles = 10000;
constexpr uint64_t kMaxAckLatency = 8;
constexpr int kResetCycles = 8;
constexpr int kReportedFailures = 10;
constexpr uint8_t kOwnedTables[3] = {thr::kTableAddress, thr::kTablePortRange, thr::kTableClass};
constexpr uint8_t kForeignTables[4] = {thr::kTableH3Seed, thr::kTableShort, thr::kTableRuleList,
                                       thr::kTableRule};

// Entries of an owned table
uint32_t table_entries(uint8_t table) {
  if (table == thr::kTableAddress) return kBuild.addr_entries;
  if (table == thr::kTablePortRange) return kBuild.port_ranges;
  return kBuild.header_classes;
}

// Bit access for narrow and wide Verilator signals
template <typename T>
bool signal_bit(const T& value, int bit) {
  if constexpr (std::is_integral_v<T>) {
    return (uint64_t(value) >> bit) & 1;
  } else {
    return (value[bit / 32] >> (bit % 32)) & 1;
  }
}

struct Address {
  std::array<uint8_t, 16> bytes{};
};

struct Record {
  uint32_t number = 0;
  uint32_t gen = 0;
  uint16_t pkt_num = 0;
  bool inspect = false;
  uint8_t flags = 0;
  uint32_t seq = 0;
  uint16_t payload_len = 0;
  thr::HeaderFields fields;
};

struct Expected {
  uint32_t number;
  uint64_t accept_cycle;
  std::vector<bool> classes;
  thr::HeaderFields fields;
  bool bank;
};

struct TableRequest {
  bool write;
  bool bank;
  uint8_t table;
  uint32_t index;
  thr::TableWords words{};
};

struct Outstanding {
  TableRequest request;
  uint64_t issue_cycle;
  bool owned;
  thr::TableWords expected{};
};

// Stimulus view of the entries, kept to aim traffic at them
struct AddressEntry {
  Address value;
  uint32_t prefix_len = 0;
  bool ipv6 = false;
  bool valid = false;
};

struct RangeEntry {
  uint16_t low = 0;
  uint16_t high = 0;
};

struct ClassEntry {
  uint32_t family = 0;
  bool proto_any = true;
  uint8_t proto = 0;
  uint32_t src_addr = 0;
  uint32_t dst_addr = 0;
  uint32_t src_range = 0;
  uint32_t dst_range = 0;
};

class Bench {
 public:
  Bench(Vthr_classifier_harness& dut, uint64_t seed)
      : dut_(dut), rng_(seed), banks_{thr::TableBank(kBuild), thr::TableBank(kBuild)} {
    for (int bank = 0; bank < 2; ++bank) {
      addresses_[bank].resize(kBuild.addr_entries);
      ranges_[bank].resize(kBuild.port_ranges);
      classes_[bank].resize(kBuild.header_classes);
    }
  }

  int run();

 private:
  // Checks and reporting
  void check(bool ok, const std::string& what) {
    if (ok) {
      ++passed_;
      return;
    }
    ++failed_;
    if (failed_ <= kReportedFailures) {
      std::printf("FAIL cycle %" PRIu64 ": %s\n", cycle_, what.c_str());
    }
  }

  uint32_t random(uint32_t bound) { return uint32_t(rng_() % bound); }
  bool chance(int percent) { return int(random(100)) < percent; }

  // Clock and traffic
  void reset(int cycles, bool random_inputs = false);
  void tick();
  void drive_header();
  void drive_table();
  void sample_outputs();
  void run_until_idle(const char* phase);
  void traffic(const char* phase, int records, int offer_percent, int ready_percent,
               int bank_mode);
  void reset_round();

  // Tables
  void load_bank(bool bank);
  void read_back(bool bank);
  void queue_write(bool bank, uint8_t table, uint32_t index, const thr::TableWords& words);
  void queue_read(bool bank, uint8_t table, uint32_t index);
  void queue_foreign();
  void queue_rewrite(bool bank);
  thr::TableWords random_address(bool bank, uint32_t index);
  thr::TableWords random_range(bool bank, uint32_t index);
  thr::TableWords random_class(bool bank, uint32_t index);
  void add_junk(thr::TableWords& words);

  // Header records
  Record make_record(bool bank);
  Address draw_address(bool bank, bool ipv6, int entry_hint);
  uint16_t draw_port(bool bank, int range_hint);

  Vthr_classifier_harness& dut_;
  std::mt19937_64 rng_;
  std::array<thr::TableBank, 2> banks_;
  std::array<std::vector<AddressEntry>, 2> addresses_;
  std::array<std::vector<RangeEntry>, 2> ranges_;
  std::array<std::vector<ClassEntry>, 2> classes_;

  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  bool watchdog_fired_ = false;
  int passed_ = 0;
  int failed_ = 0;

  // Header side
  bool in_reset_ = false;
  bool random_inputs_ = false;
  bool offering_ = false;
  Record offered_;
  int records_left_ = 0;
  int offer_percent_ = 100;
  int ready_percent_ = 100;
  int bank_mode_ = 2;  // 0 or 1 pins the bank, 2 draws it
  uint32_t next_number_ = 0;
  std::deque<Expected> scoreboard_;
  uint64_t stalls_ = 0;
  uint64_t last_accept_ = 0;
  uint64_t min_gap_ = UINT64_MAX;
  uint64_t max_gap_ = 0;
  uint64_t accepted_ = 0;
  uint64_t popped_ = 0;
  uint64_t min_latency_ = UINT64_MAX;
  uint64_t max_latency_ = 0;
  uint64_t classes_set_ = 0;
  uint64_t vectors_nonzero_ = 0;
  std::vector<bool> seen_set_ = std::vector<bool>(kBuild.header_classes, false);
  std::vector<bool> seen_clear_ = std::vector<bool>(kBuild.header_classes, false);

  // Table side
  std::deque<TableRequest> table_queue_;
  bool outstanding_valid_ = false;
  Outstanding outstanding_;
  int table_gap_ = 0;
  uint64_t min_ack_latency_ = UINT64_MAX;
  uint64_t max_ack_latency_ = 0;
  uint64_t acks_ = 0;

  // One-cycle resets in traffic
  int resets_ = 0;
  int cut_records_ = 0;
  int cut_requests_ = 0;
  int repeated_writes_ = 0;
  int first_cycle_accepts_ = 0;
  std::vector<TableRequest> rewrites_;
};

// Apply one clock cycle, sampling handshakes before the edge
void Bench::tick() {
  drive_header();
  drive_table();
  dut_.i_clk = 0;
  dut_.eval();
  sample_outputs();
  dut_.i_clk = 1;
  dut_.eval();
  ++cycle_;
  if (cycle_ - last_progress_ > kWatchdogCycles && !watchdog_fired_) {
    watchdog_fired_ = true;
    check(false, "watchdog, no progress for " + std::to_string(kWatchdogCycles) + " cycles");
  }
}

void Bench::drive_header() {
  if (!offering_ && records_left_ > 0 && chance(offer_percent_)) {
    bool bank = bank_mode_ == 2 ? bool(random(2)) : bool(bank_mode_);
    offered_ = make_record(bank);
    offering_ = true;
    --records_left_;
  }

  // Drive garbage while idle so that unused fields cannot matter
  Record shown = offered_;
  if (!offering_) {
    uint32_t number = next_number_;
    shown = make_record(bool(random(2)));
    next_number_ = number;
  }
  dut_.i_header_valid = offering_ || (in_reset_ && chance(50));
  dut_.i_pkt_num = shown.pkt_num;
  dut_.i_gen = shown.gen;
  dut_.i_inspect = shown.inspect;
  dut_.i_flags = shown.flags;
  dut_.i_ip_valid = shown.fields.ip_valid;
  dut_.i_ipv6 = shown.fields.ipv6;
  dut_.i_l4_valid = shown.fields.l4_valid;
  dut_.i_tcp = shown.fields.tcp;
  for (int word = 0; word < 4; ++word) {
    uint32_t src = 0;
    uint32_t dst = 0;
    for (int byte = 0; byte < 4; ++byte) {
      int wire_byte = 15 - (word * 4 + byte);
      src |= uint32_t(shown.fields.src_addr[wire_byte]) << (8 * byte);
      dst |= uint32_t(shown.fields.dst_addr[wire_byte]) << (8 * byte);
    }
    dut_.i_src_addr[word] = src;
    dut_.i_dst_addr[word] = dst;
  }
  dut_.i_protocol = shown.fields.protocol;
  dut_.i_src_port = shown.fields.src_port;
  dut_.i_dst_port = shown.fields.dst_port;
  dut_.i_tcp_flags = shown.fields.tcp_flags;
  dut_.i_seq = shown.seq;
  dut_.i_payload_len = shown.payload_len;
  dut_.i_class_ready = chance(ready_percent_);
}

void Bench::drive_table() {
  bool issue = !in_reset_ && !outstanding_valid_ && !table_queue_.empty() && table_gap_ == 0;
  if (!outstanding_valid_ && table_gap_ > 0) --table_gap_;
  TableRequest shown;
  if (issue) {
    shown = table_queue_.front();
    table_queue_.pop_front();
    bool owned = std::find(std::begin(kOwnedTables), std::end(kOwnedTables), shown.table) !=
                 std::end(kOwnedTables);
    outstanding_valid_ = true;
    outstanding_.request = shown;
    outstanding_.issue_cycle = cycle_;
    outstanding_.owned = owned;
    if (owned && shown.write) {
      banks_[shown.bank].write(shown.table, shown.index, shown.words);
    }
    if (owned && !shown.write) {
      outstanding_.expected = banks_[shown.bank].read(shown.table, shown.index);
    }
    table_gap_ = int(random(4));
  } else {
    shown.write = random(2);
    shown.bank = random(2);
    shown.table = uint8_t(random(256));
    shown.index = random(65536);
    for (auto& word : shown.words) word = uint32_t(rng_());
  }

  // Requests in reset must be dropped. One to an owned table names an entry, and a write
  // carries the stored words, because whether RAM takes a write in reset is left open.
  bool reset_request = in_reset_ && random_inputs_ && chance(50);
  if (reset_request && chance(50)) {
    shown.table = kOwnedTables[random(3)];
    shown.index = random(table_entries(shown.table));
    if (shown.write) shown.words = banks_[shown.bank].read(shown.table, shown.index);
  } else if (reset_request) {
    shown.table = kForeignTables[random(4)];
  }
  dut_.i_table_req_valid = issue || reset_request;
  dut_.i_table_write = shown.write;
  dut_.i_table_bank = shown.bank;
  dut_.i_table_id = shown.table;
  dut_.i_table_index = shown.index;
  for (int word = 0; word < thr::kTableWords; ++word) dut_.i_table_data[word] = shown.words[word];
}

void Bench::sample_outputs() {
  bool ack = dut_.o_table_ack;
  bool rdata_zero = true;
  for (int word = 0; word < thr::kTableWords; ++word) rdata_zero &= dut_.o_table_rdata[word] == 0;

  if (in_reset_) {
    check(!dut_.o_header_ready && !dut_.o_class_valid && !ack && rdata_zero,
          "ready, valid or ack high in reset");
    return;
  }

  // Header handshake
  if (dut_.i_header_valid && !dut_.o_header_ready) ++stalls_;
  if (dut_.i_header_valid && dut_.o_header_ready) {
    Expected expected;
    expected.number = offered_.number;
    expected.accept_cycle = cycle_;
    expected.bank = offered_.gen & 1;
    expected.fields = offered_.fields;
    expected.classes = thr::class_vector(kBuild, banks_[expected.bank], offered_.fields);
    scoreboard_.push_back(expected);
    offering_ = false;
    if (last_accept_ > 0) {
      min_gap_ = std::min(min_gap_, cycle_ - last_accept_);
      max_gap_ = std::max(max_gap_, cycle_ - last_accept_);
    }
    last_accept_ = cycle_;
    ++accepted_;
    last_progress_ = cycle_;
  }

  // Class vector handshake
  if (dut_.o_class_valid && dut_.i_class_ready) {
    last_progress_ = cycle_;
    if (scoreboard_.empty()) {
      check(false, "class vector without a header record");
    } else {
      Expected expected = scoreboard_.front();
      scoreboard_.pop_front();
      uint64_t latency = cycle_ - expected.accept_cycle;
      min_latency_ = std::min(min_latency_, latency);
      max_latency_ = std::max(max_latency_, latency);
      int wrong = -1;
      int set = 0;
      for (int bit = 0; bit < kBuild.header_classes; ++bit) {
        bool actual = signal_bit(dut_.o_class_vec, bit);
        set += actual;
        (actual ? seen_set_ : seen_clear_)[bit] = true;
        if (actual != expected.classes[bit] && wrong < 0) wrong = bit;
      }
      classes_set_ += set;
      vectors_nonzero_ += set > 0;
      ++popped_;
      char text[256];
      std::snprintf(text, sizeof(text),
                    "record %u bank %d: class %d is %d, model %d (ip %d v6 %d l4 %d tcp %d)",
                    expected.number, int(expected.bank), wrong,
                    wrong < 0 ? 0 : int(signal_bit(dut_.o_class_vec, wrong)),
                    wrong < 0 ? 0 : int(expected.classes[wrong]), expected.fields.ip_valid,
                    expected.fields.ipv6, expected.fields.l4_valid, expected.fields.tcp);
      check(wrong < 0, text);
    }
  }

  // Table answers
  if (!ack) check(rdata_zero, "read data not zero without an ack");
  if (ack) {
    last_progress_ = cycle_;
    ++acks_;
    if (!outstanding_valid_ || !outstanding_.owned) {
      check(false, outstanding_valid_ ? "ack for a foreign table" : "ack without a request");
    } else {
      uint64_t latency = cycle_ - outstanding_.issue_cycle;
      min_ack_latency_ = std::min(min_ack_latency_, latency);
      max_ack_latency_ = std::max(max_ack_latency_, latency);
      check(latency <= kMaxAckLatency, "ack latency " + std::to_string(latency));
      const TableRequest& request = outstanding_.request;
      if (request.write) {
        check(rdata_zero, "read data not zero on a write ack");
      } else {
        int wrong = -1;
        for (int word = 0; word < thr::kTableWords; ++word) {
          if (dut_.o_table_rdata[word] != outstanding_.expected[word] && wrong < 0) wrong = word;
        }
        char text[160];
        std::snprintf(text, sizeof(text),
                      "read table 0x%02x bank %d index %u: word %d is %08x, expected %08x",
                      request.table, int(request.bank), request.index, wrong,
                      wrong < 0 ? 0 : dut_.o_table_rdata[wrong],
                      wrong < 0 ? 0 : outstanding_.expected[wrong]);
        check(wrong < 0, text);
      }
      outstanding_valid_ = false;
    }
  } else if (outstanding_valid_ && cycle_ - outstanding_.issue_cycle > kMaxAckLatency) {
    // A foreign request must have gone unanswered by now
    check(!outstanding_.owned, "no ack within " + std::to_string(kMaxAckLatency) + " cycles");
    outstanding_valid_ = false;
    last_progress_ = cycle_;
  }
}

void Bench::reset(int cycles, bool random_inputs) {
  in_reset_ = true;
  random_inputs_ = random_inputs;
  dut_.i_rst_n = 0;
  for (int i = 0; i < cycles; ++i) tick();
  in_reset_ = false;
  random_inputs_ = false;
  dut_.i_rst_n = 1;

  // Reset discards every record and answer in flight
  scoreboard_.clear();
  offering_ = false;
  outstanding_valid_ = false;
  last_progress_ = cycle_;
}

// Traffic on one bank while the other is rewritten, cut by a one-cycle reset
void Bench::reset_round() {
  bool bank = random(2);
  offer_percent_ = 50 + int(random(51));
  ready_percent_ = 30 + int(random(71));
  bank_mode_ = bank;
  records_left_ = 1000;
  rewrites_.clear();
  int requests = 2 + int(random(12));
  for (int count = 0; count < requests; ++count) {
    queue_rewrite(!bank);
    uint8_t table = kOwnedTables[random(3)];
    if (chance(30)) queue_read(bank, table, random(table_entries(table)));
    if (chance(20)) queue_foreign();
  }
  int length = 1 + int(random(chance(70) ? 4 * requests : 150));
  for (int cycle = 0; cycle < length; ++cycle) tick();
  cut_records_ += offering_ || !scoreboard_.empty();
  cut_requests_ += outstanding_valid_;

  // A write cut by the reset may or may not be in RAM, so it is repeated first
  bool unsure = outstanding_valid_ && outstanding_.owned && outstanding_.request.write;
  TableRequest repeat = outstanding_.request;
  reset(1, true);
  ++resets_;
  if (unsure) {
    table_queue_.push_front(repeat);
    ++repeated_writes_;
  } else {
    uint8_t table = kOwnedTables[random(3)];
    queue_read(bank, table, random(table_entries(table)));
    std::rotate(table_queue_.rbegin(), table_queue_.rbegin() + 1, table_queue_.rend());
  }
  table_gap_ = 0;

  // Offer a record and a table request in the first cycle
  records_left_ = 40 + int(random(60));
  offered_ = make_record(bank);
  offering_ = true;
  tick();
  first_cycle_accepts_ += !offering_;
  run_until_idle("reset round");

  // Read back the rewritten entries, then traffic on both banks
  for (const TableRequest& request : rewrites_) queue_read(request.bank, request.table, request.index);
  bank_mode_ = 2;
  records_left_ = 100;
  run_until_idle("reset round");
}

void Bench::run_until_idle(const char* phase) {
  while ((records_left_ > 0 || offering_ || !scoreboard_.empty() || !table_queue_.empty() ||
          outstanding_valid_) &&
         !watchdog_fired_) {
    tick();
  }
  if (watchdog_fired_) std::printf("%s: stopped by the watchdog\n", phase);
}

void Bench::traffic(const char* phase, int records, int offer_percent, int ready_percent,
                    int bank_mode) {
  offer_percent_ = offer_percent;
  ready_percent_ = ready_percent;
  bank_mode_ = bank_mode;
  records_left_ = records;
  uint64_t start_cycle = cycle_;
  uint64_t start_popped = popped_;
  int start_failed = failed_;
  stalls_ = 0;
  last_accept_ = 0;
  min_gap_ = UINT64_MAX;
  max_gap_ = 0;
  min_latency_ = UINT64_MAX;
  max_latency_ = 0;
  run_until_idle(phase);
  std::printf(
      "%s: %" PRIu64 " records in %" PRIu64 " cycles, offer %d%%, ready %d%%, latency %" PRIu64
      " to %" PRIu64 ", %" PRIu64 " stalls, %d failures\n",
      phase, popped_ - start_popped, cycle_ - start_cycle, offer_percent, ready_percent,
      min_latency_, max_latency_, stalls_, failed_ - start_failed);
}

// Random words in bits that no format defines
void Bench::add_junk(thr::TableWords& words) {
  if (!chance(30)) return;
  for (auto& word : words) word ^= uint32_t(rng_()) & uint32_t(rng_());
}

thr::TableWords Bench::random_address(bool bank, uint32_t index) {
  AddressEntry entry;
  entry.valid = chance(90);
  entry.ipv6 = chance(50);
  if (entry.ipv6) {
    for (auto& byte : entry.value.bytes) byte = uint8_t(rng_());
    // Share a few leading bytes so that entries overlap
    if (chance(40)) {
      entry.value.bytes[0] = 0x20;
      entry.value.bytes[1] = 0x01;
      entry.value.bytes[2] = uint8_t(random(2));
    }
    entry.prefix_len = chance(85) ? random(129) : 129 + random(127);
  } else {
    entry.value.bytes[10] = 0xFF;
    entry.value.bytes[11] = 0xFF;
    for (int byte = 12; byte < 16; ++byte) entry.value.bytes[byte] = uint8_t(rng_());
    if (chance(40)) entry.value.bytes[12] = 10;
    if (chance(10)) {
      for (int byte = 0; byte < 12; ++byte) entry.value.bytes[byte] = uint8_t(rng_());
    }
    entry.prefix_len = chance(80) ? random(33) : 33 + random(223);
  }
  addresses_[bank][index] = entry;

  thr::TableWords words{};
  add_junk(words);
  for (int byte = 0; byte < 16; ++byte) {
    int bit = 127 - 8 * byte - 7;
    words[bit / 32] &= ~(0xFFu << (bit % 32));
    words[bit / 32] |= uint32_t(entry.value.bytes[byte]) << (bit % 32);
  }
  words[4] &= ~(0xFFu | (1u << 8) | (1u << 31));
  words[4] |= entry.prefix_len | (uint32_t(entry.ipv6) << 8) | (uint32_t(entry.valid) << 31);
  return words;
}

thr::TableWords Bench::random_range(bool bank, uint32_t index) {
  RangeEntry entry;
  uint32_t pick = random(100);
  if (pick < 5) {
    entry.low = 0;
    entry.high = 65535;
  } else if (pick < 15) {
    entry.low = uint16_t(random(65536));
    entry.high = uint16_t(random(entry.low + 1));
  } else if (pick < 25) {
    entry.low = uint16_t(random(1024));
    entry.high = entry.low;
  } else {
    entry.low = uint16_t(chance(50) ? random(1024) : random(65536));
    entry.high = uint16_t(std::min<uint32_t>(65535, entry.low + random(chance(50) ? 64 : 8192)));
  }
  ranges_[bank][index] = entry;

  thr::TableWords words{};
  add_junk(words);
  words[0] = entry.low | (uint32_t(entry.high) << 16);
  return words;
}

thr::TableWords Bench::random_class(bool bank, uint32_t index) {
  static const uint8_t kProtocols[4] = {6, 17, 1, 47};
  ClassEntry entry;
  bool valid = chance(85);
  entry.family = random(4);
  entry.proto_any = chance(50);
  entry.proto = chance(80) ? kProtocols[random(4)] : uint8_t(rng_());

  // Index fields are eight bits wide, wider than the tables they name
  auto reference = [&](uint32_t& index_field) {
    index_field = random(256);
    uint32_t field = index_field;
    if (chance(35)) field |= 1u << 8;
    if (chance(25)) field |= 1u << 9;
    return field;
  };
  uint32_t src_addr = reference(entry.src_addr);
  uint32_t dst_addr = reference(entry.dst_addr);
  uint32_t src_range = reference(entry.src_range);
  uint32_t dst_range = reference(entry.dst_range);
  uint32_t flags_mask = chance(50) ? 0 : uint32_t(rng_()) & 0xFF;
  uint32_t flags_value = chance(80) ? uint32_t(rng_()) & flags_mask : uint32_t(rng_()) & 0xFF;
  classes_[bank][index] = entry;

  thr::TableWords words{};
  add_junk(words);
  words[0] &= ~0xFF0Fu;
  words[0] |= uint32_t(valid) | (entry.family << 1) | (uint32_t(entry.proto_any) << 3) |
              (uint32_t(entry.proto) << 8);
  words[1] &= ~0x03FF03FFu;
  words[1] |= src_addr | (dst_addr << 16);
  words[2] &= ~0x03FF03FFu;
  words[2] |= src_range | (dst_range << 16);
  words[3] &= ~0xFFFFu;
  words[3] |= flags_value | (flags_mask << 8);
  return words;
}

void Bench::queue_write(bool bank, uint8_t table, uint32_t index, const thr::TableWords& words) {
  TableRequest request;
  request.write = true;
  request.bank = bank;
  request.table = table;
  request.index = index;
  request.words = words;
  table_queue_.push_back(request);
}

void Bench::queue_read(bool bank, uint8_t table, uint32_t index) {
  TableRequest request;
  request.write = false;
  request.bank = bank;
  request.table = table;
  request.index = index;
  for (auto& word : request.words) word = uint32_t(rng_());
  table_queue_.push_back(request);
}

// Requests for other units' tables, which must go unanswered
void Bench::queue_foreign() {
  TableRequest request;
  request.write = random(2);
  request.bank = random(2);
  request.table = kForeignTables[random(4)];
  request.index = random(kBuild.addr_entries);
  for (auto& word : request.words) word = uint32_t(rng_());
  table_queue_.push_back(request);
}

// New words for a random entry of one bank, remembered for a read-back
void Bench::queue_rewrite(bool bank) {
  thr::TableWords words;
  uint8_t table;
  uint32_t index;
  switch (random(3)) {
    case 0:
      table = thr::kTableAddress;
      index = random(kBuild.addr_entries);
      words = random_address(bank, index);
      break;
    case 1:
      table = thr::kTablePortRange;
      index = random(kBuild.port_ranges);
      words = random_range(bank, index);
      break;
    default:
      table = thr::kTableClass;
      index = random(kBuild.header_classes);
      words = random_class(bank, index);
      break;
  }
  queue_write(bank, table, index, words);
  rewrites_.push_back(table_queue_.back());
}

void Bench::load_bank(bool bank) {
  for (uint32_t index = 0; index < uint32_t(kBuild.addr_entries); ++index) {
    queue_write(bank, thr::kTableAddress, index, random_address(bank, index));
    if (chance(5)) queue_foreign();
  }
  for (uint32_t index = 0; index < uint32_t(kBuild.port_ranges); ++index) {
    queue_write(bank, thr::kTablePortRange, index, random_range(bank, index));
    if (chance(5)) queue_foreign();
  }
  for (uint32_t index = 0; index < uint32_t(kBuild.header_classes); ++index) {
    queue_write(bank, thr::kTableClass, index, random_class(bank, index));
    if (chance(5)) queue_foreign();
  }
}

void Bench::read_back(bool bank) {
  for (uint32_t index = 0; index < uint32_t(kBuild.addr_entries); ++index) {
    queue_read(bank, thr::kTableAddress, index);
  }
  for (uint32_t index = 0; index < uint32_t(kBuild.port_ranges); ++index) {
    queue_read(bank, thr::kTablePortRange, index);
  }
  for (uint32_t index = 0; index < uint32_t(kBuild.header_classes); ++index) {
    queue_read(bank, thr::kTableClass, index);
  }
}

// Address near an entry's prefix boundary, or anywhere
Address Bench::draw_address(bool bank, bool ipv6, int entry_hint) {
  Address address;
  for (auto& byte : address.bytes) byte = uint8_t(rng_());
  const auto& entries = addresses_[bank];
  if (chance(85)) {
    int index = entry_hint >= 0 ? entry_hint : int(random(entries.size()));
    const AddressEntry& entry = entries[index];
    address = entry.value;
    uint32_t prefix = entry.ipv6 ? std::min(entry.prefix_len, 128u)
                                 : std::min(entry.prefix_len, 32u) + 96;
    if (chance(60)) {
      // Flip one bit just inside, at or past the boundary
      int bit = int(prefix) + int(random(3)) - 2 + (chance(50) ? 0 : 1);
      if (chance(30)) bit = int(random(128));
      bit = std::clamp(bit, 0, 127);
      address.bytes[bit / 8] ^= uint8_t(0x80 >> (bit % 8));
    }
  }
  if (!ipv6 && chance(95)) {
    for (int byte = 0; byte < 10; ++byte) address.bytes[byte] = 0;
    address.bytes[10] = 0xFF;
    address.bytes[11] = 0xFF;
  }
  return address;
}

// Port at a range's edges, inside it, or anywhere
uint16_t Bench::draw_port(bool bank, int range_hint) {
  if (chance(20)) return uint16_t(random(65536));
  const auto& entries = ranges_[bank];
  const RangeEntry& entry = entries[range_hint >= 0 ? range_hint : int(random(entries.size()))];
  switch (random(5)) {
    case 0:
      return uint16_t(entry.low - 1);
    case 1:
      return entry.low;
    case 2:
      return entry.high;
    case 3:
      return uint16_t(entry.high + 1);
    default:
      return entry.high >= entry.low ? uint16_t(entry.low + random(entry.high - entry.low + 1))
                                     : entry.low;
  }
}

Record Bench::make_record(bool bank) {
  Record record;
  record.number = next_number_++;
  record.gen = (uint32_t(rng_()) & ~1u) | uint32_t(bank);
  record.pkt_num = uint16_t(rng_());
  record.inspect = random(2);
  record.flags = uint8_t(random(16));
  record.seq = uint32_t(rng_());
  record.payload_len = uint16_t(rng_());

  thr::HeaderFields& fields = record.fields;
  uint32_t kind = random(100);
  fields.ip_valid = kind >= 10;
  fields.l4_valid = kind >= 25;
  fields.ipv6 = random(2);
  fields.tcp = fields.l4_valid ? chance(60) : random(2);

  if (fields.l4_valid) {
    fields.protocol = fields.tcp ? 6 : 17;
  } else {
    fields.protocol = chance(50) ? uint8_t(rng_()) : (chance(50) ? 1 : 6);
  }

  // Aim half the records at one class so that its conditions can all hold
  int src_entry = -1;
  int dst_entry = -1;
  int src_range = -1;
  int dst_range = -1;
  if (chance(50)) {
    const ClassEntry& target = classes_[bank][random(kBuild.header_classes)];
    src_entry = int(target.src_addr % kBuild.addr_entries);
    dst_entry = int(target.dst_addr % kBuild.addr_entries);
    src_range = int(target.src_range % kBuild.port_ranges);
    dst_range = int(target.dst_range % kBuild.port_ranges);
    if (!target.proto_any && chance(80)) {
      fields.protocol = target.proto;
      if (fields.l4_valid) fields.tcp = target.proto == 6;
    }
    if (chance(80)) fields.ipv6 = addresses_[bank][src_entry].ipv6;
  }

  fields.src_addr = draw_address(bank, fields.ipv6, src_entry).bytes;
  fields.dst_addr = draw_address(bank, fields.ipv6, dst_entry).bytes;
  fields.src_port = draw_port(bank, src_range);
  fields.dst_port = draw_port(bank, dst_range);
  fields.tcp_flags = uint8_t(rng_());
  return record;
}

int Bench::run() {
  std::printf("test-classifier: %s build, %d classes, %d address entries, %d port ranges\n",
              kBuild.small ? "small" : "large", kBuild.header_classes, kBuild.addr_entries,
              kBuild.port_ranges);

  // Reset for one cycle from random state, with random records and table requests
  reset(1, true);
  std::printf("reset: one cycle, done at cycle %" PRIu64 "\n", cycle_);

  // Load both banks and read every entry back
  for (int bank = 0; bank < 2; ++bank) {
    load_bank(bank);
    run_until_idle("load");
    std::printf("load: bank %d written, %" PRIu64 " acks\n", bank, acks_);
  }
  for (int bank = 0; bank < 2; ++bank) {
    read_back(bank);
    run_until_idle("read-back");
    std::printf("read-back: bank %d checked, ack latency %" PRIu64 " to %" PRIu64 "\n", bank,
                min_ack_latency_, max_ack_latency_);
  }
  check(min_ack_latency_ == max_ack_latency_, "ack latency not fixed");

  // One record every second cycle with no backpressure
  uint64_t full_start = cycle_;
  uint64_t full_accepted = accepted_;
  traffic("full rate", 4000, 100, 100, 2);
  check(accepted_ - full_accepted == 4000, "full rate records missing");
  check(min_gap_ == 2 && max_gap_ == 2, "records not taken every second cycle at full rate");
  check(min_latency_ == max_latency_, "latency not fixed without backpressure");
  std::printf("full rate: %.3f header records per cycle, latency from header record to class "
              "vector %" PRIu64 " cycles\n",
              double(accepted_ - full_accepted) / double(cycle_ - full_start), min_latency_);

  // Gaps and backpressure
  traffic("gaps", 3000, 60, 100, 2);
  traffic("light backpressure", 3000, 100, 80, 2);
  traffic("gaps and backpressure", 3000, 70, 60, 2);
  traffic("heavy backpressure", 2000, 100, 10, 2);
  traffic("slow sink", 2000, 30, 35, 2);

  // Rewrite bank 1 under traffic on bank 0
  load_bank(1);
  traffic("rewrite under traffic", 3000, 90, 70, 0);
  read_back(1);
  run_until_idle("read-back");
  traffic("both banks", 3000, 90, 70, 2);

  // Reset with the FIFO full, tables must survive
  offer_percent_ = 100;
  ready_percent_ = 0;
  records_left_ = 100;
  for (int i = 0; i < 200; ++i) tick();
  check(!dut_.o_header_ready, "header ready high with the FIFO full");
  reset(kResetCycles);
  records_left_ = 0;
  for (int i = 0; i < 4; ++i) {
    tick();
    check(!dut_.o_class_valid, "class vector left after reset");
  }
  read_back(0);
  read_back(1);
  run_until_idle("read-back after reset");
  traffic("after reset", 2000, 80, 80, 2);

  // One-cycle resets at random points
  uint64_t rounds_start = cycle_;
  int rounds_failed = failed_;
  for (int round = 0; round < 40; ++round) reset_round();
  std::printf("reset rounds: %d one-cycle resets in %" PRIu64 " cycles, %d with records in flight, "
              "%d with a table request open, %d writes repeated, %d first-cycle records taken at "
              "once, %d failures\n",
              resets_, cycle_ - rounds_start, cut_records_, cut_requests_, repeated_writes_,
              first_cycle_accepts_, failed_ - rounds_failed);
  check(cut_records_ > 0 && cut_requests_ > 0, "no reset cut records and table requests");
  check(min_ack_latency_ == max_ack_latency_, "ack latency not fixed across resets");
  read_back(0);
  read_back(1);
  run_until_idle("read-back after reset rounds");

  int toggled = 0;
  for (int bit = 0; bit < kBuild.header_classes; ++bit) {
    toggled += seen_set_[bit] && seen_clear_[bit];
  }
  std::printf("coverage: %" PRIu64 " vectors, %" PRIu64 " not zero, %" PRIu64
              " class bits set, %d classes seen set and clear\n",
              popped_, vectors_nonzero_, classes_set_, toggled);
  check(toggled >= kBuild.header_classes / 2, "fewer than half the classes seen set and clear");
  check(acks_ > 0 && popped_ > 0, "no traffic");

  std::printf("%d passed, %d failed\n", passed_, failed_);
  return failed_ == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  if (seed_arg && *seed_arg) seed = std::strtoull(seed_arg + 6, nullptr, 10);
  std::printf("test-classifier: seed %" PRIu64 "\n", seed);

  auto dut = std::make_unique<Vthr_classifier_harness>(context.get());
  Bench bench(*dut, seed);
  int status = bench.run();
  dut->final();
  return status;
}
