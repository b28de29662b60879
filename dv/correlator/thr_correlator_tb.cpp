// Rule correlator unit testbench

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <limits>
#include <map>
#include <memory>
#include <numeric>
#include <random>
#include <set>
#include <string>
#include <type_traits>
#include <vector>

#include "Vthr_correlator.h"
#include "thr_model.h"
#include "thr_table_builder.h"
#include "verilated.h"

namespace {

#ifdef THR_SMALL
const thr::Build kBuild = thr::Build::small_build();
const char* const kBuildName = "small";
constexpr int kStringIdW = 10;
constexpr int kListPointerW = 11;
constexpr int kShortEvents = 4;
constexpr uint32_t kScoreboardBanks = 32;
constexpr int kBankShortPairs = 26;
#else
const thr::Build kBuild = thr::Build::large();
const char* const kBuildName = "large";
constexpr int kStringIdW = 12;
constexpr int kListPointerW = 13;
constexpr int kShortEvents = 8;
constexpr uint32_t kScoreboardBanks = 64;
constexpr int kBankShortPairs = 13;
#endif

// Event layout of thr_pkg: list pointer and count, end position and string ID from bit 0,
// and a confirmed event's bounds (LO, then HI) below its event
constexpr int kPosW = 14;
constexpr int kListCountW = 13;
constexpr int kEventW = kListPointerW + kListCountW + kPosW + kStringIdW;
constexpr int kBoundsW = 2 * kPosW;
constexpr int kConfirmedW = kEventW + kBoundsW;
const int kVerifiedEvents = 5 * kBuild.lanes;
const uint32_t kBloomStrings = uint32_t(kBuild.short_id_base());
constexpr uint8_t kTableStringRemoved = 0x40;
constexpr int kPktEndW = 58;
constexpr uint64_t kWatchdogCycles = 200000;
constexpr int kMaxAckLatency = 8;
constexpr int kReportedFailures = 10;
// Confirmed events' end marker at cycle 27, verdict at cycle 41, from the latency table in
// the Performance section of the interface specification
constexpr uint64_t kVerdictLatency = 41 - 27;
constexpr uint64_t kPacketsInFlight = 64;

// Bit access for narrow and wide Verilator signals
template <typename T>
void put_bits(T& target, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    bool one = (value >> bit) & 1;
    int at = lsb + bit;
    if constexpr (std::is_integral_v<T>) {
      if (one) target |= T(1) << at; else target &= ~(T(1) << at);
    } else {
      if (one) target[at / 32] |= 1u << (at % 32); else target[at / 32] &= ~(1u << (at % 32));
    }
  }
}

template <typename T>
uint64_t get_bits(const T& source, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int at = lsb + bit;
    uint64_t one;
    if constexpr (std::is_integral_v<T>) one = (uint64_t(source) >> at) & 1;
    else one = (source[at / 32] >> (at % 32)) & 1;
    value |= one << bit;
  }
  return value;
}

template <typename T>
void clear_all(T& target, int width) {
  for (int bit = 0; bit < width; bit += 32) put_bits(target, bit, std::min(32, width - bit), 0);
}

// An event with the rule list and bounds of its string's entry
struct Event {
  uint32_t id;
  uint32_t end;
  uint32_t pointer = 0;
  uint32_t count = 0;
  uint32_t lo = 0;
  uint32_t hi = 0;
};

// Pack one event at bit lsb of a Verilator signal
template <typename T>
void put_event(T& target, int lsb, const Event& event) {
  put_bits(target, lsb, kListPointerW, event.pointer);
  put_bits(target, lsb + kListPointerW, kListCountW, event.count);
  put_bits(target, lsb + kListPointerW + kListCountW, kPosW, event.end);
  put_bits(target, lsb + kListPointerW + kListCountW + kPosW, kStringIdW, event.id);
}

// Each beat carries the sequence number of its packet and the number of end markers of
// the other stream that must have been delivered before it is driven
struct ShortBeat {
  bool is_end = false;
  int bank = 0;
  std::vector<Event> events;
  uint64_t pkt_end = 0;
  uint64_t seq = 0;
  uint64_t after_verified_ends = 0;
};

struct VerifiedBeat {
  bool is_end = false;
  int bank = 0;
  uint16_t pkt_num = 0;
  std::vector<std::pair<int, Event>> events;  // (port, event)
  uint64_t seq = 0;
  uint64_t after_short_ends = 0;
};

struct Expected {
  uint16_t pkt_num;
  uint64_t verdict;
  std::vector<uint32_t> rules;
};

// A string as loaded, with the bounds and rule list of its short or signature entry
struct Loaded {
  uint32_t id;
  std::vector<uint8_t> bytes;
  uint32_t lo;
  uint32_t hi;
  uint32_t pointer;
  uint32_t count;
};

// Work of the rule-list walk on a set of packets
struct Walk {
  uint64_t words = 0;
  uint64_t updates = 0;
};

class Bench {
 public:
  // The context takes the run's plusargs before the model is built, because the initial
  // random state comes from its +verilator+rand+reset and +verilator+seed. A failed assertion
  // is counted at the next drain instead of stopping the run.
  Bench(uint64_t seed, int argc, char** argv)
      : rng_(seed), handshake_rng_(seed * 5 + 2), model_(kBuild) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->errorLimit(std::numeric_limits<int>::max());
    top_ = std::make_unique<Vthr_correlator>(context_.get());
    model_.set_ctrl(true, true);
  }

  void reset(int cycles = 8);
  void tick();
  bool load(const thr::RuleSet& set, int bank, int wrap_string = -1);
  bool readback(int bank, int samples);
  bool readback_entry(int bank, uint8_t table, uint32_t index, thr::TableWords* got = nullptr);
  void refuse_string_table(int bank);
  void send(const std::vector<uint8_t>& payload, bool tcp, uint32_t seq, uint16_t port,
            uint8_t tcp_flags = 0x10);
  void send_frame(const std::vector<uint8_t>& frame, bool mac_error = false,
                  bool read_error = false);
  std::vector<uint8_t> make_frame(const std::vector<uint8_t>& payload, bool tcp, uint32_t seq,
                                  uint16_t port, uint8_t tcp_flags = 0x10);
  bool drain(const char* name, bool stop_on_hang = true);
  void check(bool ok, const std::string& what);
  void swap_to(int bank);

  int passed = 0;
  int failed = 0;
  int match_ready_percent = 100;
  int verdict_ready_percent = 90;
  int input_valid_percent = 100;
  bool dense_short = false;
  // Fill every dense transfer, across payload beats, to measure the correlator alone
  bool full_transfers = false;
  int end_events_percent = 0;
  uint64_t end_markers_with_events = 0;
  uint64_t end_flags_sent = 0;
  uint64_t hold_match_until = 0;
  // Release rules for the next packets sent, counted in packets from the one being sent
  int short_end_lag = 0;
  int short_lag = 0;
  int verified_lag = 0;
  uint64_t short_ends_delivered = 0;
  uint64_t verified_ends_delivered = 0;
  uint64_t most_short_ahead = 0;
  uint64_t most_verified_ahead = 0;
  uint64_t last_end_cycle = 0;
  uint64_t last_short_event_cycle = 0;
  uint64_t cycles() const { return cycle_; }
  std::vector<uint64_t> verdict_cycles;
  size_t verdicts_seen = 0;
  uint64_t short_events = 0;
  uint64_t short_transfers = 0;
  uint64_t fired_rules = 0;
  std::mt19937_64 rng_;
  // Handshakes draw from their own generator, so the traffic does not depend on timing
  std::mt19937_64 handshake_rng_;
  thr::Model model_;
  std::vector<Loaded> loaded_[2];
  uint32_t frames_sent = 0;
  // Events with string IDs at or above BLOOM_STRINGS added to the verified stream
  int foreign_per_packet = 0;
  uint64_t foreign_sent = 0;
  uint64_t wrapped_lists = 0;
  std::vector<Walk> walks;
  // Rule-table entry of each rule of the set loaded last
  std::vector<uint32_t> entries;
  void assertions(bool on) {
    assertions_wanted_ = on;
    context_->assertOn(on);
  }
  int output_ones();
  // Assertion failures that the last drain counted
  int drained_assertions = 0;

 private:
  void drive();
  void sample();
  void forget_records();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vthr_correlator> top_;
  uint64_t cycle_ = 0;
  bool short_taken_ = false;
  bool verified_taken_ = false;
  bool class_taken_ = false;
  std::deque<ShortBeat> short_q_;
  std::deque<VerifiedBeat> verified_q_;
  std::deque<std::vector<bool>> class_q_;
  std::deque<Expected> expected_;
  uint64_t packets_queued_ = 0;
  std::map<uint16_t, std::vector<uint32_t>> records_;
  std::map<uint16_t, std::vector<uint32_t>> want_records_;
  size_t records_seen_ = 0;
  size_t records_wanted_ = 0;
  std::set<uint16_t> closed_records_;
  int last_record_pkt_ = -1;
  std::map<uint16_t, uint64_t> end_order_;
  uint64_t last_record_order_ = 0;
  int reported_ = 0;
  int assertions_seen_ = 0;
  bool assertions_wanted_ = true;
};

void Bench::check(bool ok, const std::string& what) {
  if (ok) {
    passed++;
  } else {
    failed++;
    if (reported_++ < kReportedFailures) std::printf("FAIL %s\n", what.c_str());
  }
}

void Bench::tick() {
  top_->i_clk = 0;
  top_->eval();
  sample();
  top_->i_clk = 1;
  top_->eval();
  cycle_++;
  context_->time(cycle_);
  drive();
  top_->eval();

  // Silence an assertion that keeps failing, until the drain counts it
  if (context_->errorCount() - assertions_seen_ >= kReportedFailures && context_->assertOn()) {
    context_->assertOn(false);
    std::printf("  assertions off after %d failures\n", kReportedFailures);
  }
}

// Hold i_rst_n low for the given cycles. Every packet queued or in flight is dropped, and
// the model restarts with no generation valid, as the block does.
void Bench::reset(int cycles) {
  short_q_.clear();
  verified_q_.clear();
  class_q_.clear();
  expected_.clear();
  forget_records();
  short_taken_ = verified_taken_ = class_taken_ = false;
  verdicts_seen = packets_queued_;
  short_ends_delivered = verified_ends_delivered = packets_queued_;
  model_.reset();
  model_.set_ctrl(true, true);
  model_.clear_contexts();

  // Take nothing from the outputs while the state is undefined or being cleared
  for (int n = 0; n < cycles; ++n) {
    top_->i_rst_n = 0;
    top_->i_short_valid = 0;
    top_->i_verified_valid = 0;
    top_->i_class_valid = 0;
    top_->i_table_req_valid = 0;
    top_->i_verdict_ready = 0;
    top_->i_match_axis_tready = 0;
    tick();
  }
  top_->i_rst_n = 1;
}

// One bits on the data outputs before the first clock edge, which only a random initial
// state sets
int Bench::output_ones() {
  top_->eval();
  int ones = 0;
  for (int bit = 0; bit < 32 * thr::kTableWords; ++bit)
    ones += int(get_bits(top_->o_table_rdata, bit, 1));
  for (int bit = 0; bit < 64; ++bit) ones += int(get_bits(top_->o_verdict, bit, 1));
  for (int bit = 0; bit < 32; ++bit) ones += int(get_bits(top_->o_match_axis_tdata, bit, 1));
  return ones;
}

// Put the head of every queue on the ports
void Bench::drive() {
  std::uniform_int_distribution<int> percent(0, 99);
  if (short_taken_) top_->i_short_valid = 0;
  if (verified_taken_) top_->i_verified_valid = 0;
  if (class_taken_) top_->i_class_valid = 0;
  short_taken_ = verified_taken_ = class_taken_ = false;
  top_->i_match_axis_tready =
      cycle_ >= hold_match_until && percent(handshake_rng_) < match_ready_percent;
  top_->i_verdict_ready = percent(handshake_rng_) < verdict_ready_percent;

  // Keep at most the packets in flight ahead of the verdicts, as ingress credit does
  auto may_drive_short = [&](const ShortBeat& beat) {
    return beat.seq < verdicts_seen + kPacketsInFlight &&
           verified_ends_delivered >= beat.after_verified_ends;
  };
  if (!top_->i_short_valid && !short_q_.empty() && may_drive_short(short_q_.front()) &&
      percent(handshake_rng_) < input_valid_percent) {
    const ShortBeat& beat = short_q_.front();
    clear_all(top_->i_short, 2 + kPktEndW + kShortEvents * (1 + kEventW));
    for (size_t i = 0; i < beat.events.size(); ++i) {
      put_event(top_->i_short, int(i) * kEventW, beat.events[i]);
      put_bits(top_->i_short, kShortEvents * kEventW + int(i), 1, 1);
    }
    put_bits(top_->i_short, kShortEvents * (kEventW + 1), kPktEndW, beat.pkt_end);
    put_bits(top_->i_short, kShortEvents * (kEventW + 1) + kPktEndW, 1, beat.bank);
    put_bits(top_->i_short, kShortEvents * (kEventW + 1) + kPktEndW + 1, 1, beat.is_end);
    top_->i_short_valid = 1;
  }
  if (!top_->i_verified_valid && !verified_q_.empty() &&
      short_ends_delivered >= verified_q_.front().after_short_ends &&
      percent(handshake_rng_) < input_valid_percent) {
    const VerifiedBeat& beat = verified_q_.front();
    clear_all(top_->i_verified, 18 + kVerifiedEvents * (1 + kConfirmedW));
    for (const auto& [port, event] : beat.events) {
      put_bits(top_->i_verified, port * kConfirmedW, kPosW, event.lo);
      put_bits(top_->i_verified, port * kConfirmedW + kPosW, kPosW, event.hi);
      put_event(top_->i_verified, port * kConfirmedW + kBoundsW, event);
      put_bits(top_->i_verified, kVerifiedEvents * kConfirmedW + port, 1, 1);
    }
    put_bits(top_->i_verified, kVerifiedEvents * (kConfirmedW + 1), 16, beat.pkt_num);
    put_bits(top_->i_verified, kVerifiedEvents * (kConfirmedW + 1) + 16, 1, beat.bank);
    put_bits(top_->i_verified, kVerifiedEvents * (kConfirmedW + 1) + 17, 1, beat.is_end);
    top_->i_verified_valid = 1;
  }
  if (!top_->i_class_valid && !class_q_.empty()) {
    const auto& vec = class_q_.front();
    clear_all(top_->i_class_vec, kBuild.header_classes);
    for (int c = 0; c < kBuild.header_classes; ++c) put_bits(top_->i_class_vec, c, 1, vec[c]);
    top_->i_class_valid = 1;
  }
}

// Observe the transfers of the cycle that is ending
void Bench::sample() {
  short_taken_ = top_->i_short_valid && top_->o_short_ready;
  verified_taken_ = top_->i_verified_valid && top_->o_verified_ready;
  class_taken_ = top_->i_class_valid && top_->o_class_ready;
  check(!top_->i_short_valid || top_->o_short_ready, "short stream held by the correlator");
  if (short_taken_) {
    if (short_q_.front().is_end) last_end_cycle = cycle_;
    if (!short_q_.front().events.empty()) last_short_event_cycle = cycle_;
    short_ends_delivered += short_q_.front().is_end;
    short_q_.pop_front();
  }
  if (verified_taken_) {
    if (verified_q_.front().is_end) last_end_cycle = cycle_;
    verified_ends_delivered += verified_q_.front().is_end;
    verified_q_.pop_front();
  }
  if (short_ends_delivered > verified_ends_delivered)
    most_short_ahead = std::max(most_short_ahead, short_ends_delivered - verified_ends_delivered);
  else
    most_verified_ahead =
        std::max(most_verified_ahead, verified_ends_delivered - short_ends_delivered);
  if (class_taken_) class_q_.pop_front();
  if (top_->o_match_axis_tvalid && top_->i_match_axis_tready) {
    uint32_t data = top_->o_match_axis_tdata;
    uint16_t pkt = data & 0xFFFF;
    uint32_t rule = (data >> 16) & 0xFFF;
    check((data >> 28) == 0 && top_->o_match_axis_tlast, "match record reserved bits or tlast");
    check(closed_records_.count(pkt) == 0,
          "record of packet " + std::to_string(pkt) + " after a record of a later packet");
    if (last_record_pkt_ >= 0 && last_record_pkt_ != pkt) closed_records_.insert(uint16_t(last_record_pkt_));

    // Check the packet against the order its end markers were sent in
    auto sent = end_order_.find(pkt);
    if (sent == end_order_.end()) {
      check(false, "record of packet " + std::to_string(pkt) + ", which has no end marker queued");
    } else {
      check(last_record_pkt_ < 0 || sent->second >= last_record_order_,
            "record of packet " + std::to_string(pkt) + " after a record of packet " +
                std::to_string(last_record_pkt_) + ", whose end marker was sent later");
      last_record_order_ = sent->second;
    }
    last_record_pkt_ = pkt;
    records_[pkt].push_back(rule);
    records_seen_++;
  }
  if (top_->o_verdict_valid && top_->i_verdict_ready) {
    uint64_t verdict = top_->o_verdict;
    if (expected_.empty()) {
      check(false, "verdict with no packet outstanding");
    } else {
      const Expected& want = expected_.front();
      if (verdict != want.verdict) {
        thr::Verdict got = thr::Verdict::unpack(verdict), exp = thr::Verdict::unpack(want.verdict);
        check(false, "packet " + std::to_string(want.pkt_num) + " verdict " +
                         std::to_string(got.rule_count) + " rules (" +
                         std::to_string(got.rule_ids[0]) + "," + std::to_string(got.rule_ids[1]) +
                         "," + std::to_string(got.rule_ids[2]) + ") flags " +
                         std::to_string(verdict >> 49) + ", expected " +
                         std::to_string(exp.rule_count) + " (" + std::to_string(exp.rule_ids[0]) +
                         "," + std::to_string(exp.rule_ids[1]) + "," +
                         std::to_string(exp.rule_ids[2]) + ") flags " +
                         std::to_string(want.verdict >> 49));
      } else {
        check(true, "");
      }
      expected_.pop_front();
    }
    verdicts_seen++;
    verdict_cycles.push_back(cycle_);
  }
}

// Write one bank of the correlator tables and the model's copy of every table. The rule
// list is rotated so that the list of wrap_string, or else a random place, starts at the
// last word, which makes lists run past the end of the table.
bool Bench::load(const thr::RuleSet& set, int bank, int wrap_string) {
  std::mt19937_64 table_rng(rng_());
  thr::BuiltTables built = thr::build_tables(kBuild, set, table_rng);
  if (!built.ok) {
    check(false, "table build: " + built.error);
    return false;
  }
  entries = built.rule_entries;
  const uint32_t words = uint32_t(kBuild.rule_list_words);
  const uint32_t pointer_mask = words - 1;
  auto is_signature = [](const thr::TableEntry& entry) {
    return entry.table >= thr::kTableSigBase && entry.table < thr::kTableSigBase + 3 &&
           (entry.words[0] & 1);
  };
  auto is_short = [](const thr::TableEntry& entry) {
    return entry.table == thr::kTableShort && ((entry.words[0] >> 24) & 3) != 0;
  };
  auto string_id = [&](const thr::TableEntry& entry) {
    return is_short(entry) ? uint32_t(kBuild.short_id_base()) + entry.index
                           : (entry.words[0] >> 16) & ((1u << kStringIdW) - 1);
  };
  auto list_word = [](thr::TableEntry& entry) -> uint32_t& {
    return entry.words[entry.table == thr::kTableShort ? thr::kShortListWord : thr::kSigListWord];
  };
  auto bounds_word = [](const thr::TableEntry& entry) {
    return entry.words[entry.table == thr::kTableShort ? thr::kShortBoundsWord
                                                       : thr::kSigBoundsWord];
  };

  // Pick the rotation
  uint32_t offset = std::uniform_int_distribution<uint32_t>(0, words - 1)(rng_);
  if (wrap_string >= 0) {
    for (thr::TableEntry& entry : built.image)
      if ((is_signature(entry) || is_short(entry)) &&
          string_id(entry) == built.string_ids[size_t(wrap_string)])
        offset = (2 * words - 1 - (list_word(entry) & pointer_mask)) % words;
  }

  // Move every list word and every pointer by the offset
  for (thr::TableEntry& entry : built.image) {
    if (entry.table == thr::kTableRuleList) {
      entry.index = (entry.index + offset) % words;
    } else if (is_signature(entry) || is_short(entry)) {
      uint32_t& word = list_word(entry);
      word = (word & ~pointer_mask) | ((word & pointer_mask) + offset) % words;
    }
  }

  swap_to(bank ^ 1);
  for (const thr::TableEntry& entry : built.image) {
    model_.table_write(entry.table, entry.index, entry.words);
    if (entry.table != thr::kTableRuleList && entry.table != thr::kTableRule) continue;
    clear_all(top_->i_table_req, 2 + 8 + 16 + 32 * thr::kTableWords);
    for (int word = 0; word < thr::kTableWords; ++word)
      put_bits(top_->i_table_req, 32 * word, 32, entry.words[word]);
    put_bits(top_->i_table_req, 32 * thr::kTableWords, 16, entry.index);
    put_bits(top_->i_table_req, 32 * thr::kTableWords + 16, 8, entry.table);
    put_bits(top_->i_table_req, 32 * thr::kTableWords + 24, 1, bank);
    put_bits(top_->i_table_req, 32 * thr::kTableWords + 25, 1, 1);
    top_->i_table_req_valid = 1;
    tick();
    top_->i_table_req_valid = 0;
    int wait = 0;
    while (!top_->o_table_ack && wait < kMaxAckLatency) {
      tick();
      wait++;
    }
    if (!top_->o_table_ack) {
      check(false, "no acknowledgement of a table write");
      return false;
    }
    tick();
  }

  // Take each string's list and bounds from the entry that loads it
  std::map<uint32_t, Loaded> by_id;
  for (thr::TableEntry& entry : built.image) {
    if (!is_signature(entry) && !is_short(entry)) continue;
    const uint32_t list = list_word(entry), bounds = bounds_word(entry);
    by_id[string_id(entry)] = {string_id(entry), {}, bounds & 0x3FFF, (bounds >> 16) & 0x3FFF,
                               list & pointer_mask, (list >> 16) & 0x1FFF};
  }
  loaded_[bank].clear();
  for (size_t i = 0; i < set.strings.size(); ++i) {
    auto found = by_id.find(built.string_ids[i]);
    if (found == by_id.end()) {
      check(false, "table build: no entry holds string " + std::to_string(i));
      continue;
    }
    Loaded string = found->second;
    string.bytes = set.strings[i].bytes;
    check(string.lo == set.strings[i].lo && string.hi == set.strings[i].hi,
          "table build: bounds of string " + std::to_string(i) + " in its entry");
    wrapped_lists += string.pointer + string.count > words;
    loaded_[bank].push_back(string);
  }
  return true;
}

// Offer string-table commands, which no longer exist, and expect no acknowledgement
void Bench::refuse_string_table(int bank) {
  for (int write = 0; write < 2; ++write) {
    clear_all(top_->i_table_req, 2 + 8 + 16 + 32 * thr::kTableWords);
    put_bits(top_->i_table_req, 0, 32, 0x00050003u);
    put_bits(top_->i_table_req, 32, 32, 0x00200010u);
    put_bits(top_->i_table_req, 32 * thr::kTableWords, 16, 5);
    put_bits(top_->i_table_req, 32 * thr::kTableWords + 16, 8, kTableStringRemoved);
    put_bits(top_->i_table_req, 32 * thr::kTableWords + 24, 1, bank);
    put_bits(top_->i_table_req, 32 * thr::kTableWords + 25, 1, write);
    top_->i_table_req_valid = 1;
    tick();
    top_->i_table_req_valid = 0;
    bool acked = false;
    for (int wait = 0; wait < 4 * kMaxAckLatency; ++wait) {
      acked = acked || top_->o_table_ack;
      tick();
    }
    check(!acked, std::string("table 0x40 ") + (write ? "write" : "read") + " acknowledged");
  }
}

// Make the model stamp packets with a generation of this bank
void Bench::swap_to(int bank) {
  if (!model_.gen_valid() || int(model_.gen_number() & 1) != bank) model_.swap();
  if (int(model_.gen_number() & 1) != bank) model_.swap();
}

// Read random entries back and compare them with what was written
bool Bench::readback(int bank, int samples) {
  const uint8_t tables[2] = {thr::kTableRuleList, thr::kTableRule};
  const uint32_t sizes[2] = {uint32_t(kBuild.rule_list_words), uint32_t(kBuild.rules)};
  bool ok = true;
  for (int n = 0; n < samples; ++n) {
    int which = n % 2;
    uint32_t index = std::uniform_int_distribution<uint32_t>(0, sizes[which] - 1)(rng_);
    ok = readback_entry(bank, tables[which], index) && ok;
  }
  return ok;
}

bool Bench::readback_entry(int bank, uint8_t table, uint32_t index, thr::TableWords* got) {
  clear_all(top_->i_table_req, 2 + 8 + 16 + 32 * thr::kTableWords);
  put_bits(top_->i_table_req, 32 * thr::kTableWords, 16, index);
  put_bits(top_->i_table_req, 32 * thr::kTableWords + 16, 8, table);
  put_bits(top_->i_table_req, 32 * thr::kTableWords + 24, 1, bank);
  top_->i_table_req_valid = 1;
  tick();
  top_->i_table_req_valid = 0;
  int wait = 0;
  while (!top_->o_table_ack && wait < kMaxAckLatency) {
    tick();
    wait++;
  }
  thr::TableWords want = model_.bank(bank).read(table, index);
  bool same = top_->o_table_ack;
  for (int word = 0; word < thr::kTableWords; ++word) {
    const uint32_t value = uint32_t(get_bits(top_->o_table_rdata, 32 * word, 32));
    same = same && value == want[word];
    if (got) (*got)[word] = value;
  }
  check(same, "read back table " + std::to_string(table) + " entry " + std::to_string(index));
  tick();
  return same;
}

std::vector<uint8_t> Bench::make_frame(const std::vector<uint8_t>& payload, bool tcp,
                                       uint32_t seq, uint16_t port, uint8_t tcp_flags) {
  std::vector<uint8_t> frame = {0x02, 0, 0, 0, 0, 2, 0x02, 0, 0, 0, 0, 1, 0x08, 0x00};
  size_t l4 = tcp ? 20 : 8;
  size_t ip_len = 20 + l4 + payload.size();
  uint8_t ip[20] = {0x45, 0, uint8_t(ip_len >> 8), uint8_t(ip_len), 0, 0, 0x40, 0,
                    64,   uint8_t(tcp ? 6 : 17), 0, 0, 10, 0, 0, 1, 10, 0, 0, 2};
  frame.insert(frame.end(), ip, ip + 20);
  uint8_t src[2] = {uint8_t(port >> 8), uint8_t(port)};
  frame.insert(frame.end(), src, src + 2);
  frame.push_back(0);
  frame.push_back(80);
  if (tcp) {
    uint8_t rest[16] = {uint8_t(seq >> 24), uint8_t(seq >> 16), uint8_t(seq >> 8), uint8_t(seq),
                        0, 0, 0, 0, 0x50, tcp_flags, 0xFF, 0xFF, 0, 0, 0, 0};
    frame.insert(frame.end(), rest, rest + 16);
  } else {
    size_t udp_len = 8 + payload.size();
    uint8_t rest[4] = {uint8_t(udp_len >> 8), uint8_t(udp_len), 0, 0};
    frame.insert(frame.end(), rest, rest + 4);
  }
  frame.insert(frame.end(), payload.begin(), payload.end());
  return frame;
}

// Run one packet through the model, then queue its events as the matcher and verifiers would
void Bench::send(const std::vector<uint8_t>& payload, bool tcp, uint32_t seq, uint16_t port,
                 uint8_t tcp_flags) {
  send_frame(make_frame(payload, tcp, seq, port, tcp_flags));
}

void Bench::send_frame(const std::vector<uint8_t>& frame, bool mac_error, bool read_error) {
  thr::ParseResult parse = thr::parse_frame(frame, mac_error, true);
  uint32_t index = thr::flow_crc32(parse.header) & ((1u << kBuild.flow_index_w) - 1);
  auto context = model_.context_bytes(index);
  thr::PacketResult result = model_.process(frame, mac_error, read_error);
  const int bank = int(result.gen & 1);
  frames_sent++;

  // Tail in front of the payload when the packet carries one
  std::vector<uint8_t> stream;
  if (result.carried) {
    uint32_t tail_len = context[56];
    for (uint32_t i = 0; i < tail_len; ++i) stream.push_back(context[127 - tail_len + i]);
  }
  const long tail_len = long(stream.size());
  stream.insert(stream.end(), result.parse.payload.begin(), result.parse.payload.end());

  // Every occurrence of every loaded string by exact search
  std::vector<std::vector<Event>> bloom;
  std::vector<Event> shorts;
  std::vector<std::pair<uint32_t, uint32_t>> first_events;
  if (!result.parse.not_inspected) {
    for (const Loaded& string : loaded_[bank]) {
      std::vector<Event> hits;
      const long length = long(string.bytes.size());
      for (long start = 0; start + length <= long(stream.size()); ++start) {
        long end = start - tail_len + length - 1;
        if (end < 0) continue;
        if (std::equal(string.bytes.begin(), string.bytes.end(), stream.begin() + start))
          hits.push_back({string.id, uint32_t(end), string.pointer, string.count, string.lo,
                          string.hi});
      }
      for (const Event& hit : hits) {
        if (hit.end < string.lo) continue;
        if (hit.end <= string.hi) first_events.push_back({string.id, hit.end});
        break;
      }
      if (string.id >= uint32_t(kBuild.short_id_base())) {
        for (const Event& hit : hits) {
          if (hit.end < string.lo) continue;
          if (hit.end <= string.hi) shorts.push_back(hit);
          break;
        }
      } else if (!hits.empty()) {
        bloom.push_back(hits);
      }
    }
  }
  std::sort(first_events.begin(), first_events.end());
  check(first_events == result.events,
        "own search and model disagree on the events of packet " + std::to_string(result.pkt_num));
  check(!result.duplicate_ids, "tables with a string ID in two signature entries");

  // Rule-list words and scoreboard updates that the model's events need
  Walk walk;
  for (const auto& [id, end] : result.events) {
    for (const Loaded& string : loaded_[bank]) {
      if (string.id != id) continue;
      for (uint32_t word = 0; word < string.count; ++word) {
        thr::TableWords list = model_.bank(bank).read(
            thr::kTableRuleList, (string.pointer + word) % uint32_t(kBuild.rule_list_words));
        for (int column = 0; column < 4; ++column)
          walk.updates += (list[column / 2] >> (16 * (column % 2))) & 1;
      }
      walk.words += string.count;
    }
  }
  walks.push_back(walk);

  // End record
  const thr::Verdict& v = result.verdict;
  uint64_t pkt_end = 0;
  pkt_end |= uint64_t(v.mac_error) << 1 | uint64_t(v.truncated);
  pkt_end |= uint64_t(v.context_error) << 2 | uint64_t(v.retransmission) << 3 |
             uint64_t(v.gap) << 4 | uint64_t(v.new_flow) << 5;
  pkt_end |= uint64_t(v.length_error) << 6 | uint64_t(v.fragment) << 7 |
             uint64_t(v.unsupported) << 8 | uint64_t(v.not_inspected) << 9;
  end_flags_sent |= pkt_end;
  pkt_end |= uint64_t(result.gen) << 10 | uint64_t(result.pkt_num) << 42;

  // Short events in position order, one to four a beat
  std::sort(shorts.begin(), shorts.end(), [](const Event& a, const Event& b) { return a.end < b.end; });
  short_events += shorts.size();
  const uint64_t order = packets_queued_++;
  const uint64_t short_release = short_lag > 0 ? order + short_lag : 0;
  const uint64_t end_release = std::max<uint64_t>(short_release, short_end_lag > 0 ? order + short_end_lag : 0);
  const uint64_t verified_release = verified_lag > 0 ? order + verified_lag : 0;
  for (size_t i = 0; i < shorts.size();) {
    ShortBeat beat;
    beat.bank = bank;
    beat.seq = order;
    beat.after_verified_ends = short_release;
    size_t take = dense_short ? kShortEvents
                              : std::uniform_int_distribution<size_t>(1, kShortEvents)(rng_);
    const uint32_t payload_beat = shorts[i].end / uint32_t(kBuild.beat_bytes);
    for (; take > 0 && i < shorts.size(); --take) {
      if (dense_short && !full_transfers &&
          shorts[i].end / uint32_t(kBuild.beat_bytes) != payload_beat)
        break;
      beat.events.push_back(shorts[i++]);
    }
    short_q_.push_back(beat);
    short_transfers++;
  }
  // The bank bit of an end marker is free, so drive it at random
  ShortBeat end;
  end.is_end = true;
  end.bank = int(rng_() & 1);
  end.pkt_end = pkt_end;
  end.seq = order;
  end.after_verified_ends = end_release;

  // Move the last events onto the end marker, as the matcher may send them
  if (!dense_short && !shorts.empty() && end_events_percent > 0 &&
      std::uniform_int_distribution<int>(0, 99)(rng_) < end_events_percent) {
    end.events = short_q_.back().events;
    short_q_.pop_back();
    short_transfers--;
    end_markers_with_events++;
  }
  short_q_.push_back(end);
  short_transfers++;

  // Bloom-class occurrences, each string in order, strings interleaved
  const size_t first_beat = verified_q_.size();
  std::vector<size_t> next(bloom.size(), 0);
  size_t left = 0;
  for (const auto& hits : bloom) left += hits.size();
  while (left > 0) {
    VerifiedBeat beat;
    beat.pkt_num = result.pkt_num;
    beat.bank = bank;
    beat.seq = order;
    beat.after_short_ends = verified_release;
    int want = std::uniform_int_distribution<int>(1, kVerifiedEvents)(rng_);
    std::vector<int> ports(kVerifiedEvents);
    for (int p = 0; p < kVerifiedEvents; ++p) ports[p] = p;
    std::shuffle(ports.begin(), ports.end(), rng_);
    for (int n = 0; n < want && left > 0; ++n) {
      size_t s = std::uniform_int_distribution<size_t>(0, bloom.size() - 1)(rng_);
      while (next[s] == bloom[s].size()) s = (s + 1) % bloom.size();
      beat.events.push_back({ports[n], bloom[s][next[s]++]});
      left--;
    }
    verified_q_.push_back(beat);
  }

  // Events of strings outside the Bloom classes, which the filter must drop. Each names
  // a list of rules, so an event let through would fire them.
  std::vector<Loaded> listed;
  for (const Loaded& string : loaded_[bank])
    if (string.count > 0 && string.lo == 0 && string.hi == 16383) listed.push_back(string);
  for (int n = 0; n < foreign_per_packet && !listed.empty(); ++n) {
    const Loaded& string = listed[rng_() % listed.size()];
    Event event{std::uniform_int_distribution<uint32_t>(kBloomStrings, (1u << kStringIdW) - 1)(rng_),
                uint32_t(rng_() % std::max<size_t>(1, stream.size())), string.pointer,
                string.count, 0, 16383};
    const int port = int(rng_() % kVerifiedEvents);
    auto free_port = [&](const VerifiedBeat& beat) {
      for (const auto& placed : beat.events)
        if (placed.first == port) return false;
      return true;
    };
    size_t at = first_beat + (verified_q_.size() > first_beat
                                  ? rng_() % (verified_q_.size() - first_beat) : 0);
    if (at < verified_q_.size() && free_port(verified_q_[at])) {
      verified_q_[at].events.push_back({port, event});
    } else {
      VerifiedBeat beat;
      beat.pkt_num = result.pkt_num;
      beat.bank = bank;
      beat.seq = order;
      beat.after_short_ends = verified_release;
      beat.events.push_back({port, event});
      verified_q_.push_back(beat);
    }
    foreign_sent++;
  }

  VerifiedBeat vend;
  vend.is_end = true;
  vend.bank = int(rng_() & 1);
  vend.pkt_num = result.pkt_num;
  vend.seq = order;
  vend.after_short_ends = verified_release;
  verified_q_.push_back(vend);

  class_q_.push_back(result.parse.not_inspected
                         ? std::vector<bool>(kBuild.header_classes, false)
                         : thr::class_vector(kBuild, model_.bank(bank), result.parse.header));
  expected_.push_back({result.pkt_num, result.verdict.pack(), result.rules});
  end_order_[result.pkt_num] = order;
  want_records_[result.pkt_num] = result.rules;
  records_wanted_ += result.rules.size();
  fired_rules += result.rules.size();
}

void Bench::forget_records() {
  records_.clear();
  want_records_.clear();
  closed_records_.clear();
  last_record_pkt_ = -1;
  end_order_.clear();
  last_record_order_ = 0;
  records_seen_ = records_wanted_ = 0;
}

// Run until every packet has its verdict, then compare the records
bool Bench::drain(const char* name, bool stop_on_hang) {
  // Packets behind the last one sent would never come, so no beat waits beyond it
  for (ShortBeat& beat : short_q_)
    beat.after_verified_ends = std::min(beat.after_verified_ends, packets_queued_);
  for (VerifiedBeat& beat : verified_q_)
    beat.after_short_ends = std::min(beat.after_short_ends, packets_queued_);
  uint64_t start = cycle_;
  while ((!expected_.empty() || !short_q_.empty() || !verified_q_.empty() ||
          records_seen_ < records_wanted_) &&
         cycle_ - start < kWatchdogCycles)
    tick();
  for (int i = 0; i < 64; ++i) tick();
  const int assertions = context_->errorCount();
  drained_assertions = assertions - assertions_seen_;
  check(assertions == assertions_seen_,
        std::string(name) + ": " + std::to_string(assertions - assertions_seen_) +
            " assertion failures");
  assertions_seen_ = assertions;
  context_->assertOn(assertions_wanted_);
  if (!expected_.empty() || records_seen_ < records_wanted_) {
    check(false, std::string(name) + ": watchdog expired with " +
                     std::to_string(expected_.size()) + " verdicts and " +
                     std::to_string(records_wanted_ - records_seen_) + " records outstanding");

    // Stop at the first hang, because every later drain would wait out the watchdog too.
    // A caller that resets the block next may go on instead.
    if (stop_on_hang) {
      std::printf("%d passed, %d failed\n", passed, failed);
      std::exit(1);
    }
    forget_records();
    return false;
  }

  // Every fired rule exactly once, nothing else
  for (auto& [pkt, want] : want_records_) {
    std::vector<uint32_t> got = records_[pkt];
    std::sort(got.begin(), got.end());
    check(got == want, std::string(name) + ": records of packet " + std::to_string(pkt) + ", " +
                           std::to_string(got.size()) + " against " +
                           std::to_string(want.size()) + " expected");
  }
  check(records_seen_ == records_wanted_, std::string(name) + ": record total");
  forget_records();
  return true;
}

}  // namespace

namespace {

std::vector<uint8_t> text(const std::string& value) { return {value.begin(), value.end()}; }

std::vector<uint8_t> random_bytes(std::mt19937_64& rng, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (uint8_t& byte : bytes) byte = uint8_t(rng());
  return bytes;
}

// Filler that none of the directed strings can match
std::vector<uint8_t> filler(size_t count) { return std::vector<uint8_t>(count, '.'); }

std::vector<uint8_t> join(std::initializer_list<std::vector<uint8_t>> parts) {
  std::vector<uint8_t> out;
  for (const auto& part : parts) out.insert(out.end(), part.begin(), part.end());
  return out;
}

thr::RuleSet base_set() {
  thr::RuleSet set;
  thr::ClassSpec never;
  never.valid = false;
  set.classes = {thr::ClassSpec{}, never};
  return set;
}

// Strings and rules for the directed cases
thr::RuleSet directed_set() {
  thr::RuleSet set = base_set();
  const uint32_t kAny = 16383;
  set.strings = {
      {text("Q"), 0, kAny},                    // 0
      {text("zy"), 0, kAny},                   // 1
      {text("hello"), 0, kAny},                // 2
      {text("worldwide"), 0, kAny},            // 3
      {text("0123456789abcdefXYZ"), 0, kAny},  // 4
      {text("abcd"), 10, 20},                  // 5
      {text("abcd"), 0, 5},                    // 6
      {text("tailspan1"), 0, kAny},            // 7
      {text("tailspan1"), 20, 40},             // 8
      {text("ab"), 3, 8},                      // 9
      {text("unruled"), 0, kAny},              // 10
      {text("~"), 0, kAny},                    // 11
      {text("edgecase"), kAny, kAny},          // 12
      {text("~~"), 0, kAny},                   // 13
  };
  auto rule = [&](uint32_t id, uint32_t cls, std::vector<uint32_t> strings) {
    thr::RuleSpec spec{id, cls, {}};
    for (uint32_t s : strings)
      spec.slots.push_back({s, set.strings[s].lo, set.strings[s].hi});
    set.rules.push_back(spec);
  };
  rule(0, 0, {2});
  rule(1, 0, {2, 3});
  rule(2, 0, {2, 3, 4});
  rule(3, 0, {2, 3, 4, 0});
  rule(4, 0, {5});
  rule(5, 0, {6});
  rule(6, 0, {7});
  rule(7, 0, {8});
  for (uint32_t id = 8; id < 16; ++id) rule(id, 0, {0});
  rule(16, 1, {2});
  rule(17, 0, {9});
  rule(18, 0, {0, 1});
  rule(19, 0, {12});
  rule(20, 0, {13, 2});
  rule(uint32_t(kBuild.rules - 1), 0, {3, 1});
  return set;
}

// The same strings with other bounds in each bank, and slot windows equal to the bounds
thr::RuleSet bounds_set(int variant) {
  thr::RuleSet set = base_set();
  const uint32_t kAny = 16383;
  if (variant == 0)
    set.strings = {{text("hello"), 0, 20}, {text("zz"), 0, 10}, {text("worldwide"), 0, kAny},
                   {text("#"), 5, 30}};
  else
    set.strings = {{text("hello"), 30, 60}, {text("zz"), 20, 40}, {text("worldwide"), kAny, kAny},
                   {text("#"), 0, kAny}};
  auto rule = [&](uint32_t id, std::vector<uint32_t> strings) {
    thr::RuleSpec spec{id, 0, {}};
    for (uint32_t s : strings) spec.slots.push_back({s, set.strings[s].lo, set.strings[s].hi});
    set.rules.push_back(spec);
  };
  rule(0, {0});
  rule(1, {1});
  rule(2, {2});
  rule(3, {0, 1});
  rule(4, {3, 0});
  rule(7, {3});
  return set;
}

// Strings of one repeated byte, so a run of it hits at every offset in every class
thr::RuleSet every_offset_set() {
  thr::RuleSet set = base_set();
  const uint32_t kAny = 16383;
  auto run = [](size_t length) { return std::vector<uint8_t>(length, 'a'); };
  set.strings = {
      {run(1), 0, kAny},    // 0
      {run(2), 0, kAny},    // 1
      {run(4), 0, kAny},    // 2
      {run(7), 0, kAny},    // 3
      {run(8), 0, kAny},    // 4
      {run(15), 0, kAny},   // 5
      {run(16), 0, kAny},   // 6
      {run(64), 0, kAny},   // 7
      {run(4), 100, 200},   // 8
      {run(16), 5000, kAny} // 9
  };
  auto rule = [&](uint32_t id, std::vector<uint32_t> strings) {
    thr::RuleSpec spec{id, 0, {}};
    for (uint32_t s : strings) spec.slots.push_back({s, set.strings[s].lo, set.strings[s].hi});
    set.rules.push_back(spec);
  };
  rule(0, {2});
  rule(1, {0, 4});
  rule(2, {6, 1});
  rule(3, {7, 8});
  rule(4, {5, 3, 0, 7});
  rule(5, {9});
  rule(6, {9, 8});
  return set;
}

// Rules in entries the test chooses: IDs that descend while their entries ascend, the last
// ID in entry 0, one ID in entries of two banks and twice in one bank, and two entries that
// hold each other's numbers as IDs
thr::RuleSet placement_set() {
  thr::RuleSet set = base_set();
  const uint32_t kAny = 16383;
  const uint32_t last = uint32_t(kBuild.rules - 1);
  set.strings = {{text("alpha"), 0, kAny}, {text("twice"), 0, kAny}, {text("swap"), 0, kAny}};
  auto rule = [&](uint32_t id, uint32_t string, uint32_t entry) {
    thr::RuleSpec spec{id, 0, {{string, 0, kAny}}};
    spec.entry = int32_t(entry);
    set.rules.push_back(spec);
  };
  for (uint32_t k = 0; k < 8; ++k) rule(last - k, 0, k);
  rule(9, 1, 20);
  rule(9, 1, 21);
  rule(9, 1, 20 + kScoreboardBanks);
  rule(3, 1, 22);
  rule(20, 2, 9);
  rule(9, 2, 20 + 2 * kScoreboardBanks);
  return set;
}

// Every rule names one or two of sixteen one-byte strings
thr::RuleSet all_fire_set() {
  thr::RuleSet set = base_set();
  for (int s = 0; s < 16; ++s) set.strings.push_back({{uint8_t('A' + s)}, 0, 16383});
  for (int id = 0; id < kBuild.rules; ++id) {
    thr::RuleSpec spec{uint32_t(id), 0, {}};
    spec.slots.push_back({uint32_t(id % 16), 0, 16383});
    if (id % 3 == 0) spec.slots.push_back({uint32_t((id / 16 + 1 + id) % 16), 0, 16383});
    if (spec.slots.size() == 2 && spec.slots[0].string_index == spec.slots[1].string_index)
      spec.slots.pop_back();
    set.rules.push_back(spec);
  }
  return set;
}

// Full tables with every short string one byte long
thr::RuleSet one_byte_set(std::mt19937_64& rng) {
  thr::RuleSet set = thr::full_rule_set(kBuild, rng);
  std::vector<uint8_t> bytes(256);
  for (int b = 0; b < 256; ++b) bytes[b] = uint8_t(b);
  std::shuffle(bytes.begin(), bytes.end(), rng);
  int next = 0;
  for (auto& string : set.strings)
    if (string.bytes.size() <= 3) string.bytes = {bytes[next++]};
  return set;
}

// Two strings a rule, and each string's rules all in one column, so each pair fills a word.
// Every rule keeps the entry of its own number.
thr::RuleSet worst_spread_set(std::mt19937_64& rng) {
  thr::RuleSet set = thr::full_rule_set(kBuild, rng);
  const uint32_t strings = uint32_t(set.strings.size());
  for (auto& rule : set.rules) {
    uint32_t column = rule.rule_id % 4;
    rule.entry = int32_t(rule.rule_id);
    rule.slots.clear();
    std::set<uint32_t> chosen;
    while (chosen.size() < 2) {
      uint32_t s = std::uniform_int_distribution<uint32_t>(0, strings / 4 - 1)(rng) * 4 + column;
      chosen.insert(s);
    }
    for (uint32_t s : chosen) rule.slots.push_back({s, 0, 16383});
  }
  return set;
}

// Bloom-class strings and one-byte short strings, as many in each class as the short table
// holds, and enough rules of one to four strings on random IDs that a string is named by as
// many (rule, slot) pairs as in full tables. With a modulus, exactly kCrowdedPairs of the
// pairs that name one-byte strings are on rule IDs of one residue.
constexpr double kPairsPerString = 3.27;
constexpr double kSlotsPerRule = 2.5;
constexpr int kCrowdedPairs = 19;

thr::RuleSet line_rate_set(std::mt19937_64& rng, uint32_t modulus) {
  const int strings = 4 * kBuild.short_entries;
  const int rules = int(std::lround(kPairsPerString * strings / kSlotsPerRule));
  thr::RuleSet set =
      thr::random_rule_set(kBuild, {kBuild.short_entries, kBuild.short_entries, 1, rules}, rng);
  std::vector<int> short_pairs;
  for (const auto& rule : set.rules) {
    int pairs = 0;
    for (const auto& slot : rule.slots) pairs += set.strings[slot.string_index].bytes.size() == 1;
    short_pairs.push_back(pairs);
  }

  // Spread the rule IDs over the whole range
  std::vector<uint32_t> ids(size_t(kBuild.rules));
  std::iota(ids.begin(), ids.end(), 0);
  std::shuffle(ids.begin(), ids.end(), rng);
  if (modulus == 0) {
    for (int n = 0; n < rules; ++n) set.rules[size_t(n)].rule_id = ids[size_t(n)];
    return set;
  }

  // Crowd one residue, taking the rules with the most one-byte pairs first, so that the
  // few IDs of a residue in the small build still reach the count
  const uint32_t residue = std::uniform_int_distribution<uint32_t>(0, modulus - 1)(rng);
  std::vector<uint32_t> on, off;
  for (uint32_t id : ids) (id % modulus == residue ? on : off).push_back(id);
  std::vector<int> order(static_cast<size_t>(rules), 0);
  std::iota(order.begin(), order.end(), 0);
  std::shuffle(order.begin(), order.end(), rng);
  std::stable_sort(order.begin(), order.end(),
                   [&](int a, int b) { return short_pairs[size_t(a)] > short_pairs[size_t(b)]; });
  int crowded = 0;
  size_t next_on = 0, next_off = 0;
  for (int n : order) {
    const int pairs = short_pairs[size_t(n)];
    if (pairs > 0 && crowded + pairs <= kCrowdedPairs && next_on < on.size()) {
      set.rules[size_t(n)].rule_id = on[next_on++];
      crowded += pairs;
    } else {
      set.rules[size_t(n)].rule_id = off[next_off++];
    }
  }
  return set;
}

// Most (rule, slot) pairs naming one-byte strings on the rule IDs of one residue
int crowded_pairs(const thr::RuleSet& set, uint32_t modulus) {
  std::vector<int> pairs(modulus, 0);
  for (const auto& rule : set.rules)
    for (const auto& slot : rule.slots)
      pairs[rule.rule_id % modulus] += set.strings[slot.string_index].bytes.size() == 1;
  return *std::max_element(pairs.begin(), pairs.end());
}

// Most (rule, slot) pairs naming one-byte strings in one scoreboard bank, as placed
int bank_pairs(const thr::RuleSet& set, const std::vector<uint32_t>& entries) {
  std::vector<int> pairs(kScoreboardBanks, 0);
  for (size_t r = 0; r < set.rules.size() && r < entries.size(); ++r)
    for (const auto& slot : set.rules[r].slots)
      pairs[entries[r] % kScoreboardBanks] += set.strings[slot.string_index].bytes.size() == 1;
  return *std::max_element(pairs.begin(), pairs.end());
}

// A line-rate table on random rule IDs whose first rules naming one-byte strings are forced
// into one scoreboard bank until it holds exactly kBankShortPairs such pairs. The builder
// places the other rules.
thr::RuleSet bank_limit_set(std::mt19937_64& rng) {
  thr::RuleSet set = line_rate_set(rng, 0);
  const uint32_t bank = std::uniform_int_distribution<uint32_t>(0, kScoreboardBanks - 1)(rng);
  int loaded = 0;
  uint32_t row = 0;
  for (auto& rule : set.rules) {
    int pairs = 0;
    for (const auto& slot : rule.slots) pairs += set.strings[slot.string_index].bytes.size() == 1;
    if (pairs == 0 || loaded + pairs > kBankShortPairs) continue;
    rule.entry = int32_t(bank + kScoreboardBanks * row++);
    loaded += pairs;
    if (loaded == kBankShortPairs) break;
  }
  return set;
}

// One-byte short strings, each first in two rules on random IDs, most of which name one or
// two more strings. Half of the rules have the class that never matches, so their walks
// add no match records.
thr::RuleSet reset_set(std::mt19937_64& rng) {
  thr::RuleSet set = base_set();
  std::vector<uint8_t> bytes(256);
  std::iota(bytes.begin(), bytes.end(), 0);
  std::shuffle(bytes.begin(), bytes.end(), rng);
  const uint32_t strings = uint32_t(kBuild.short_entries);
  for (uint32_t n = 0; n < strings; ++n) set.strings.push_back({{bytes[n]}, 0, 16383});

  std::vector<uint32_t> ids(size_t(kBuild.rules));
  std::iota(ids.begin(), ids.end(), 0);
  std::shuffle(ids.begin(), ids.end(), rng);
  size_t next = 0;
  for (uint32_t first = 0; first < strings; ++first) {
    for (int n = 0; n < 2; ++n) {
      thr::RuleSpec rule{ids[next++], uint32_t(rng() % 2), {{first, 0, 16383}}};
      const size_t slots = 1 + rng() % 3;
      std::set<uint32_t> chosen = {first};
      while (chosen.size() < slots) {
        const uint32_t other = uint32_t(rng() % strings);
        if (chosen.insert(other).second) rule.slots.push_back({other, 0, 16383});
      }
      set.rules.push_back(rule);
    }
  }
  return set;
}

// Payload bytes of a frame of this length
size_t payload_of(size_t frame_len) { return frame_len - 14 - 20 - 8; }

struct Figure {
  std::string name;
  size_t frame_len;
  double cycles_per_packet;
  double beats_per_packet;
  double transfers_per_packet;
  double records_per_packet;
  double words_per_cycle;
  double updates_per_cycle;
};

// Cycles between verdicts over the packets after the first tenth, and the short-stream
// transfers a packet needed, which bound the figure from below
Figure measure(Bench& bench, const std::string& name, size_t frame_len, int packets) {
  bench.drain(name.c_str());
  bench.dense_short = true;
  bench.verdict_cycles.clear();
  const uint64_t transfers = bench.short_transfers;
  const uint64_t fired = bench.fired_rules;
  const size_t first_walk = bench.walks.size();
  for (int n = 0; n < packets; ++n)
    bench.send(random_bytes(bench.rng_, payload_of(frame_len)), false, 0, 1000);
  bench.drain(name.c_str());
  const auto& at = bench.verdict_cycles;
  const size_t skip = at.size() / 10;
  Figure figure;
  figure.name = name + ", " + std::to_string(frame_len) + "-byte frames";
  figure.frame_len = frame_len;
  figure.cycles_per_packet = double(at.back() - at[skip]) / double(at.size() - 1 - skip);
  figure.beats_per_packet = std::ceil(double(frame_len) / kBuild.beat_bytes);
  figure.transfers_per_packet = double(bench.short_transfers - transfers) / packets;
  figure.records_per_packet = double(bench.fired_rules - fired) / packets;

  // Walk of the packets whose verdicts fall in the measured span
  Walk walked;
  for (size_t n = first_walk + skip + 1; n < bench.walks.size(); ++n) {
    walked.words += bench.walks[n].words;
    walked.updates += bench.walks[n].updates;
  }
  figure.words_per_cycle = double(walked.words) / double(at.back() - at[skip]);
  figure.updates_per_cycle = double(walked.updates) / double(at.back() - at[skip]);
  bench.dense_short = false;
  std::printf("%s: %.2f cycles per packet, %.0f beats, %.2f short transfers, %.2f match "
              "records, %.2f rule-list words and %.2f scoreboard updates per cycle\n",
              figure.name.c_str(), figure.cycles_per_packet, figure.beats_per_packet,
              figure.transfers_per_packet, figure.records_per_packet, figure.words_per_cycle,
              figure.updates_per_cycle);
  return figure;
}

// Rate of a figure against one beat a cycle. Where the short stream itself needs more
// transfers than the frame has beats, the miss is the stream's and stays listed as a known
// issue of the block, and the correlator must then keep up with the stream.
enum class Rate { kMet, kStreamBound, kMissed };

Rate rate_of(const Figure& figure) {
  const bool stream_bound = figure.transfers_per_packet > figure.beats_per_packet;
  const bool kept_up = figure.cycles_per_packet <= 1.02 * figure.transfers_per_packet;
  if (figure.cycles_per_packet <= figure.beats_per_packet) return Rate::kMet;
  return stream_bound && kept_up ? Rate::kStreamBound : Rate::kMissed;
}

const char* rate_name(Rate rate) {
  return rate == Rate::kMet ? "met" : rate == Rate::kStreamBound ? "MISSED, short stream bound"
                                                                 : "MISSED";
}

// Frame sizes of the throughput target and the packets measured at each
const std::vector<std::pair<size_t, int>> kFrames = {
    {64, 150}, {128, 150}, {192, 150}, {256, 150}, {512, 150}, {1514, 60}, {9000, 10}};

// Random one-byte short tables with the list lengths of full tables, then the two worst
// cases of rule IDs that share a residue, which the builder places like any other. The
// Performance section of the interface specification sets the line-rate target only while
// no scoreboard bank (entry mod kScoreboardBanks) holds more than kBankShortPairs pairs that
// name one-byte strings, so the figures of a table beyond that are reported and not checked.

// Line-rate misses listed as known issues, one a line: build, table, frame bytes and the
// reason, separated by tabs. A listed figure that is met fails, like an unlisted miss.
struct KnownMiss {
  std::string table;
  size_t frame;
  bool seen;
};

std::vector<KnownMiss> read_known_misses(Bench& bench, const std::string& path) {
  std::vector<KnownMiss> misses;
  FILE* file = path.empty() ? nullptr : std::fopen(path.c_str(), "r");
  bench.check(file != nullptr, "line rate: known-miss list '" + path + "' not readable");
  if (!file) return misses;
  char text[512];
  while (std::fgets(text, sizeof text, file)) {
    const std::string line(text);
    if (line.empty() || line[0] == '#' || line[0] == '\n') continue;
    const size_t first = line.find('\t');
    const size_t second = first == std::string::npos ? first : line.find('\t', first + 1);
    const size_t third = second == std::string::npos ? second : line.find('\t', second + 1);
    bench.check(third != std::string::npos, "line rate: known-miss line unparsed: " + line);
    if (third == std::string::npos) continue;
    if (line.substr(0, first) != kBuildName) continue;
    misses.push_back({line.substr(first + 1, second - first - 1),
                      size_t(std::stoul(line.substr(second + 1, third - second - 1))), false});
  }
  std::fclose(file);
  return misses;
}

void line_rate_sweep(Bench& bench, uint64_t seed, int tables, const std::string& known_path) {
  std::vector<KnownMiss> known = read_known_misses(bench, known_path);
  int known_missed = 0;
  struct Row {
    std::string name;
    int bank_pairs;
    std::vector<Figure> figures;
  };
  std::vector<Row> rows;
  std::mt19937_64 rng(seed * 23 + 9);
  for (int table = 0; table < tables + 2; ++table) {
    const uint32_t modulus = table < tables ? 0 : table == tables ? 32 : 64;
    const thr::RuleSet set = line_rate_set(rng, modulus);
    Row row;
    row.name = modulus == 0 ? "random " + std::to_string(table + 1)
                            : "crowded mod " + std::to_string(modulus);
    if (!bench.load(set, 0)) continue;
    row.bank_pairs = bank_pairs(set, bench.entries);
    size_t pairs = 0, short_pairs = 0;
    for (const auto& rule : set.rules) {
      pairs += rule.slots.size();
      for (const auto& slot : rule.slots)
        short_pairs += set.strings[slot.string_index].bytes.size() == 1;
    }
    std::printf("line-rate table %s: %zu rules, %zu pairs, %zu on one-byte strings, of which "
                "at most %d on one ID residue mod 32, %d mod 64 and %d in one scoreboard bank "
                "as placed\n",
                row.name.c_str(), set.rules.size(), pairs, short_pairs,
                crowded_pairs(set, 32), crowded_pairs(set, 64), row.bank_pairs);
    if (modulus != 0)
      bench.check(crowded_pairs(set, modulus) == kCrowdedPairs,
                  row.name + ": one-byte pairs on the crowded residue");
    bench.swap_to(0);
    for (const auto& [frame, packets] : kFrames) {
      Figure figure = measure(bench, "line-rate table " + row.name, frame, packets);
      if (row.bank_pairs <= kBankShortPairs) {
        const bool missed = rate_of(figure) == Rate::kMissed;
        auto listed = std::find_if(known.begin(), known.end(), [&](const KnownMiss& miss) {
          return miss.table == row.name && miss.frame == frame;
        });
        if (listed == known.end()) {
          bench.check(!missed, figure.name + ": below one beat a cycle and behind the short stream");
        } else {
          listed->seen = true;
          bench.check(missed, figure.name + ": listed as a known miss in " + known_path + " but met");
          if (missed) ++known_missed;
        }
      }
      row.figures.push_back(figure);
    }
    rows.push_back(row);
  }

  // Print cycles per packet for each table and frame, then the worst of each frame
  std::printf("line rate, cycles per packet (+ short stream bound, * missed, in brackets the "
              "most one-byte pairs in one scoreboard bank, ! beyond %d and not checked):\n",
              kBankShortPairs);
  std::printf("  %-26s", "frame bytes");
  for (const auto& frame : kFrames) std::printf(" %9zu", frame.first);
  std::printf("\n  %-26s", "beats");
  for (const auto& frame : kFrames)
    std::printf(" %9.0f", std::ceil(double(frame.first) / kBuild.beat_bytes));
  std::printf("\n");
  auto load = [](const Figure* figure) {
    return figure->cycles_per_packet / figure->beats_per_packet;
  };
  std::vector<const Figure*> worst(kFrames.size(), nullptr);
  std::vector<const Row*> worst_row(kFrames.size(), nullptr);
  const Figure* worst_checked = nullptr;
  for (const Row& row : rows) {
    const bool checked = row.bank_pairs <= kBankShortPairs;
    const std::string label =
        row.name + " (" + std::to_string(row.bank_pairs) + (checked ? ")" : "!)");
    std::printf("  %-26s", label.c_str());
    for (size_t n = 0; n < row.figures.size(); ++n) {
      const Figure& figure = row.figures[n];
      const Rate rate = rate_of(figure);
      std::printf(" %8.2f%c", figure.cycles_per_packet,
                  rate == Rate::kMet ? ' ' : rate == Rate::kStreamBound ? '+' : '*');
      if (!worst[n] || load(&figure) > load(worst[n])) {
        worst[n] = &figure;
        worst_row[n] = &row;
      }
      if (checked && (!worst_checked || load(&figure) > load(worst_checked)))
        worst_checked = &figure;
    }
    std::printf("\n");
  }
  const Figure* overall = nullptr;
  for (size_t n = 0; n < kFrames.size(); ++n) {
    if (!worst[n]) continue;
    const Figure& figure = *worst[n];
    std::printf("  worst at %5zu bytes: %8.2f cycles per packet against %.0f beats, %.3f beats "
                "per cycle, %.2f short transfers, table %s, %s%s\n",
                figure.frame_len, figure.cycles_per_packet, figure.beats_per_packet,
                figure.beats_per_packet / figure.cycles_per_packet, figure.transfers_per_packet,
                worst_row[n]->name.c_str(), rate_name(rate_of(figure)),
                worst_row[n]->bank_pairs <= kBankShortPairs ? "" : ", not checked");
    if (!overall || load(&figure) > load(overall)) overall = &figure;
  }
  if (overall)
    std::printf("  worst over %zu tables: %.3f beats per cycle, %s\n", rows.size(),
                overall->beats_per_packet / overall->cycles_per_packet, overall->name.c_str());
  if (worst_checked)
    std::printf("  worst over the tables within the bank limit: %.3f beats per cycle, %s\n",
                worst_checked->beats_per_packet / worst_checked->cycles_per_packet,
                worst_checked->name.c_str());
  bench.check(rows.size() == size_t(tables + 2), "line rate: a table failed to load");
  for (const KnownMiss& miss : known)
    bench.check(miss.seen, "line rate: known miss " + miss.table + " at " +
                               std::to_string(miss.frame) + " bytes was not measured");
  std::printf("  known misses within the bank limit: %d of %zu listed for this build\n",
              known_missed, known.size());
}

// One bank at the limit, at the frame lengths where a one-byte pair costs a bank the most.
// The same frames with every transfer full give the correlator's own capacity, reported only.
void bank_limit_run(Bench& bench, uint64_t seed) {
  const std::vector<size_t> frames = {160, 176, 192, 208};
  std::mt19937_64 rng(seed * 41 + 17);
  const thr::RuleSet set = bank_limit_set(rng);
  if (!bench.load(set, 0)) return;
  const int pairs = bank_pairs(set, bench.entries);
  std::printf("  %d one-byte pairs in the busiest scoreboard bank\n", pairs);
  bench.check(pairs == kBankShortPairs, "bank limit: one-byte pairs in the loaded bank");
  bench.swap_to(0);
  std::vector<Figure> figures;
  for (size_t frame : frames) {
    figures.push_back(measure(bench, "bank limit", frame, 150));
    bench.check(rate_of(figures.back()) != Rate::kMissed,
                figures.back().name + ": below one beat a cycle and behind the short stream");
  }
  bench.full_transfers = true;
  for (size_t frame : frames) figures.push_back(measure(bench, "bank limit, full transfers", frame, 150));
  bench.full_transfers = false;
  for (const Figure& figure : figures)
    std::printf("  %-45s %.3f beats per cycle, %.2f cycles per short transfer, %s\n",
                figure.name.c_str(), figure.beats_per_packet / figure.cycles_per_packet,
                figure.cycles_per_packet / figure.transfers_per_packet, rate_name(rate_of(figure)));
}

// Drain after a reset and report the outcome, which the FAIL lines may no longer show
bool report_drain(Bench& bench, const std::string& name) {
  const int failed = bench.failed;
  const bool finished = bench.drain(name.c_str(), false);
  if (bench.failed == failed) {
    std::printf("  %s: exact\n", name.c_str());
  } else {
    std::printf("  %s: FAILED, %d failed checks, %d assertion failures%s\n", name.c_str(),
                bench.failed - failed, bench.drained_assertions,
                finished ? "" : ", watchdog expired");
  }
  return finished;
}

// Hold i_rst_n low for one cycle while the walker is busy, then load the tables again and
// expect exact verdicts and records for new packets. The rounds stop at the first hang.
void reset_in_flight(Bench& bench, uint64_t seed, int rounds) {
  std::mt19937_64 rng(seed * 29 + 11);
  auto uniform = [&](uint64_t low, uint64_t high) {
    return std::uniform_int_distribution<uint64_t>(low, high)(rng);
  };
  auto send_random = [&](int packets) {
    for (int n = 0; n < packets; ++n)
      bench.send(random_bytes(rng, payload_of(uniform(64, 1514))), false, 0, 1000);
  };
  auto busy = [&]() {
    return bench.cycles() - bench.last_short_event_cycle <= 2 &&
           bench.short_ends_delivered > bench.verdicts_seen;
  };
  const thr::RuleSet set = reset_set(rng);
  int bank = 0;
  if (!bench.load(set, bank)) return;
  for (int round = 1; round <= rounds; ++round) {
    // Stream packets at full rate with the events of one payload beat a transfer
    bench.swap_to(bank);
    bench.dense_short = true;
    send_random(60);
    bench.dense_short = false;

    // Wait a random time, then until events are arriving and a packet awaits its verdict.
    // Later in the stream the match records back up and the walker waits for them.
    const uint64_t start = bench.cycles();
    const uint64_t delay = uniform(16, 100);
    while (bench.cycles() - start < delay) bench.tick();
    for (int n = 0; n < 200 && !busy(); ++n) bench.tick();
    const std::string name = "reset round " + std::to_string(round);
    std::printf("  %s at cycle %" PRIu64 " of the stream, packets awaiting verdicts %" PRIu64 "\n",
                name.c_str(), bench.cycles() - start,
                uint64_t(bench.short_ends_delivered - bench.verdicts_seen));
    bench.check(busy(), name + ": no events in flight at the reset");
    bench.reset(1);

    // Packets that arrive before the tables are loaded again go uninspected
    send_random(int(uniform(0, 3)));
    bank ^= 1;
    if (!bench.load(set, bank)) return;
    bench.swap_to(bank);
    send_random(40);
    if (!report_drain(bench, name)) return;
  }
}

// The first reset of a new model, from its random initial state, lasts one cycle
void first_reset(uint64_t seed, int argc, char** argv, int& passed, int& failed) {
  Bench bench(seed * 31 + 13, argc, argv);
  std::mt19937_64 rng(seed * 37 + 15);
  const int ones = bench.output_ones();
  std::printf("  %d output bits set before the first clock edge\n", ones);
  bench.check(ones > 0, "initial state not random, +verilator+rand+reset+2 missing");
  bench.reset(1);
  for (int n = 0; n < 3; ++n) bench.send(random_bytes(rng, 100), false, 0, 1000);
  if (bench.load(reset_set(rng), 0)) {
    bench.swap_to(0);
    bench.dense_short = true;
    for (int n = 0; n < 40; ++n) {
      const size_t frame = std::uniform_int_distribution<size_t>(64, 1514)(rng);
      bench.send(random_bytes(rng, payload_of(frame)), false, 0, 1000);
    }
    report_drain(bench, "first reset");
  }
  passed += bench.passed;
  failed += bench.failed;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int rate_tables = 20;
  std::string known_misses;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+rate_tables=", 0) == 0) rate_tables = std::stoi(arg.substr(13));
    if (arg.rfind("+known_misses=", 0) == 0) known_misses = arg.substr(14);
  }
  std::printf("correlator %s build, seed %" PRIu64 "\n", kBuildName, seed);
  Bench bench(seed, argc, argv);
  bench.reset();
  std::vector<Figure> figures;

  // Directed cases in bank 0, full tables in bank 1
  std::printf("loading directed tables into bank 0, the list of Q wrapping\n");
  if (!bench.load(directed_set(), 0, 0)) return 1;
  bench.readback(0, 30);
  std::printf("string table commands refused\n");
  bench.refuse_string_table(0);
  bench.refuse_string_table(1);
  bench.readback(0, 10);
  std::printf("loading full tables into bank 1\n");
  std::mt19937_64 table_rng(seed * 7 + 1);
  thr::RuleSet full = thr::full_rule_set(kBuild, table_rng);
  if (!bench.load(full, 1)) return 1;
  bench.readback(1, 60);

  std::printf("directed cases\n");
  bench.swap_to(0);
  bench.send(text("hello"), false, 0, 1);
  bench.send(join({text("hello "), text("worldwide")}), false, 0, 1);
  bench.send(join({text("hello worldwide 0123456789abcdefXYZ "), text("Q")}), false, 0, 1);
  bench.send(join({filler(10), text("abcd")}), false, 0, 1);
  bench.send(join({text("abcd"), filler(20)}), false, 0, 1);
  bench.send(join({text("abcd"), filler(8), text("abcd"), filler(4)}), false, 0, 1);
  bench.send(join({filler(3), text("ab"), filler(10), text("ab")}), false, 0, 1);
  bench.send(join({text("ab"), filler(10), text("ab")}), false, 0, 1);
  bench.send(join({text("zyQ"), text("worldwide")}), false, 0, 1);
  bench.send(text("hellohellohellohellohellohellohellohellohellohellohellohello"), false, 0, 1);
  std::vector<uint8_t> many;
  for (int n = 0; n < 40; ++n) {
    auto part = (n % 3 == 0) ? text("hello") : (n % 3 == 1) ? text("worldwide") : text("0123456789abcdefXYZ");
    many.insert(many.end(), part.begin(), part.end());
  }
  bench.send(join({many, text("Q")}), false, 0, 1);

  // Empty lists, a lower bound of 16,383 and strings without rules
  bench.send(join({text("unruled ~ edgecase ~~ hello"), filler(30), text("edgecase")}), false, 0, 1);
  bench.send(join({text("~~Q~"), filler(100), text("unruled")}), false, 0, 1);

  // A match that began in the carried tail
  bench.send(filler(4), true, 1000, 2, 0x02);
  bench.send(join({filler(20), text("tailsp")}), true, 1005, 2);
  bench.send(join({text("an1"), filler(18), text("tailspan1"), filler(5)}), true, 1031, 2);
  bench.send(join({text("an1"), filler(5)}), true, 1066, 3);
  bench.drain("directed");

  // Every parse and flow flag of the end record, on packets that would fire rule 0
  std::printf("parse and flow flags\n");
  bench.end_flags_sent = 0;
  {
    auto udp = [&]() { return bench.make_frame(text("hello"), false, 0, 1); };
    auto send_udp_with = [&](size_t at, uint8_t value) {
      std::vector<uint8_t> frame = udp();
      frame[at] = value;
      bench.send_frame(frame);
    };

    // Flag a MAC error
    bench.send_frame(udp(), true);

    // Claim eight bytes past the frame end
    std::vector<uint8_t> frame = udp();
    frame[17] += 8;
    bench.send_frame(frame);

    // Shorten the IP header, then the TCP header, below 20 bytes
    send_udp_with(14, 0x44);
    frame = bench.make_frame(text("hello"), true, 500, 5);
    frame[46] = 0x40;
    bench.send_frame(frame);

    // Send a first fragment and a later one
    send_udp_with(20, 0x20);
    send_udp_with(21, 0x10);

    // Change the EtherType to ARP, then the protocol to ICMP
    send_udp_with(13, 0x06);
    send_udp_with(23, 1);

    // Turn inspection off for one packet
    bench.model_.set_ctrl(false, true);
    bench.send_frame(udp());
    bench.model_.set_ctrl(true, true);

    // Open a flow, skip ahead, repeat a segment and fail a context read
    bench.send(filler(4), true, 7000, 7, 0x02);
    bench.send(text("hello"), true, 7005, 7);
    bench.send(text("hello"), true, 9000, 7);
    bench.send(text("hello"), true, 9000, 7);
    bench.send_frame(bench.make_frame(text("hello"), true, 9005, 7), false, true);
    bench.send(text("hello"), true, 9010, 7);
  }
  bench.drain("flags");
  bench.check((bench.end_flags_sent & 0x3FF) == 0x3FF, "a parse or flow flag never sent");

  // A packet without events, its verdict taken at once
  std::printf("verdict latency\n");
  bench.verdict_ready_percent = 100;
  bench.send(filler(20), false, 0, 1);
  bench.drain("latency");
  const uint64_t latency = bench.verdict_cycles.back() - bench.last_end_cycle;
  std::printf("  %" PRIu64 " cycles from the last end marker to the verdict\n", latency);
  bench.check(latency <= kVerdictLatency, "verdict later than the latency budget");
  bench.verdict_ready_percent = 90;

  // A rule fired or half satisfied in one packet, then updated by the first entry of the
  // next packet right behind the marker
  std::printf("back-to-back packets on the same rules\n");
  for (int n = 0; n < 30; ++n) bench.send(text("Q"), false, 0, 1);
  for (int n = 0; n < 30; ++n) bench.send(n % 2 ? text("Q") : text("zy"), false, 0, 1);
  bench.drain("back to back");

  // Long stretches without match-stream ready
  std::printf("match stream held\n");
  bench.hold_match_until = bench.cycles() + 3000;
  for (int n = 0; n < 40; ++n)
    bench.send(join({text("Q hello worldwide 0123456789abcdefXYZ"), filler(n)}), false, 0, 1);
  bench.drain("held");
  bench.match_ready_percent = 30;
  bench.input_valid_percent = 60;
  for (int n = 0; n < 40; ++n)
    bench.send(join({filler(n % 7), text("QzyQ hello"), filler(n)}), false, 0, 1);
  bench.drain("throttled");
  bench.match_ready_percent = 100;
  bench.input_valid_percent = 100;

  // Packets of both banks in flight
  std::printf("both banks in flight\n");
  for (int n = 0; n < 200; ++n) {
    bench.swap_to(n % 3 == 0 ? 0 : 1);
    size_t length = std::uniform_int_distribution<size_t>(22, 600)(bench.rng_);
    auto payload = random_bytes(bench.rng_, length);
    if (n % 4 == 0) payload = join({payload, text("hello worldwide Q")});
    bench.send(payload, false, 0, 1);
  }
  bench.drain("both banks");

  // Packets of both banks with short and Bloom-class events
  auto mixed = [&](int n) {
    bench.swap_to(n % 2);
    if (n % 2 == 0)
      bench.send(join({filler(n % 9), text("Q hello zy worldwide"), filler(n % 40)}), false, 0, 1);
    else
      bench.send(random_bytes(bench.rng_, 40 + (n * 37) % 400), false, 0, 1);
  };

  // Each stream far ahead of the other
  std::printf("short stream far ahead of the verified stream\n");
  bench.most_short_ahead = bench.most_verified_ahead = 0;
  bench.verified_lag = 48;
  for (int n = 0; n < 160; ++n) mixed(n);
  bench.drain("short ahead");
  bench.verified_lag = 0;
  std::printf("  short stream ahead by up to %" PRIu64 " packets\n", bench.most_short_ahead);
  bench.check(bench.most_short_ahead >= 40, "short stream never ran far ahead");

  std::printf("verified stream ahead, short end markers withheld\n");
  bench.most_short_ahead = bench.most_verified_ahead = 0;
  bench.short_end_lag = 4;
  for (int n = 0; n < 120; ++n) mixed(n);
  bench.drain("short end withheld");
  bench.short_end_lag = 0;
  std::printf("  verified stream ahead by up to %" PRIu64 " packets\n", bench.most_verified_ahead);
  bench.check(bench.most_verified_ahead >= 3, "verified stream never ran ahead of short end markers");

  std::printf("verified stream ahead, whole short stream held\n");
  bench.most_verified_ahead = 0;
  bench.short_lag = 3;
  bench.input_valid_percent = 70;
  for (int n = 0; n < 120; ++n) mixed(n);
  bench.drain("short held");
  bench.short_lag = 0;
  bench.input_valid_percent = 100;
  bench.check(bench.most_verified_ahead >= 2, "verified stream never ran ahead of the short stream");

  // The last short events of a packet on its end marker
  std::printf("short events on the end marker\n");
  bench.end_events_percent = 60;
  for (int n = 0; n < 80; ++n) mixed(n);
  bench.drain("events on end");
  bench.end_events_percent = 0;
  std::printf("  %" PRIu64 " end markers carried events\n", bench.end_markers_with_events);
  bench.check(bench.end_markers_with_events >= 10, "too few end markers carried events");

  // Long packets that hit at every offset while their short events are held
  std::printf("every offset hits, short stream held\n");
  if (!bench.load(every_offset_set(), 0)) return 1;
  bench.short_lag = 1;
  for (size_t length : {9000u, 300u, 9000u, 4000u, 9000u}) {
    bench.swap_to(0);
    bench.send(std::vector<uint8_t>(payload_of(length), 'a'), false, 0, 1);
    bench.swap_to(1);
    bench.send(random_bytes(bench.rng_, 100), false, 0, 1);
  }
  bench.drain("every offset");
  bench.short_lag = 0;
  if (!bench.load(directed_set(), 0, 0)) return 1;

  // Events of IDs at or above BLOOM_STRINGS on the verified stream, on payload that holds
  // no string. Each names the list of a string without bounds, whose rules would fire.
  // The filter's input assertion a_bloom_ids states that the verifier never sends such
  // IDs, so assertions are off while these packets pass.
  std::printf("IDs at or above BLOOM_STRINGS dropped\n");
  bench.swap_to(0);
  bench.assertions(false);
  bench.foreign_per_packet = 3;
  for (int n = 0; n < 60; ++n) bench.send(filler(20 + n * 7), false, 0, 1);
  bench.drain("foreign IDs");
  bench.foreign_per_packet = 0;
  bench.assertions(true);
  std::printf("  %" PRIu64 " events of foreign IDs sent\n", bench.foreign_sent);
  bench.check(bench.foreign_sent >= 60, "too few events of foreign IDs");

  // Bounds that differ between the banks, packets of both in flight across each swap
  std::printf("bounds differing between the banks\n");
  if (!bench.load(bounds_set(0), 0, 1) || !bench.load(bounds_set(1), 1, 0)) return 1;
  for (int n = 0; n < 160; ++n) {
    bench.swap_to(n % 2 == 0 || n % 7 == 0 ? 0 : 1);
    std::vector<uint8_t> payload;
    for (int part = 0; part < 6; ++part) {
      size_t gap = std::uniform_int_distribution<size_t>(0, 14)(bench.rng_);
      const char* pieces[4] = {"hello", "zz", "worldwide", "#"};
      payload = join({payload, filler(gap), text(pieces[bench.rng_() % 4])});
    }
    bench.send(payload, false, 0, 1);
  }
  bench.drain("bounds per bank");

  if (!bench.load(full, 1)) return 1;

  // Full tables on random payload
  std::printf("full tables, random payload\n");
  bench.swap_to(1);
  for (const auto& [frame, packets] : kFrames)
    figures.push_back(measure(bench, "full tables", frame, packets));
  bench.drain("full tables");

  // Every rule of a packet fires
  std::printf("every rule fires\n");
  if (!bench.load(all_fire_set(), 0)) return 1;
  bench.swap_to(0);
  bench.send(text("ABCDEFGHIJKLMNOP"), false, 0, 1);
  bench.send(text("PONMLKJIHGFEDCBA"), false, 0, 1);
  bench.send(text("A"), false, 0, 1);
  bench.drain("every rule");

  // Rules the test places, each entry reading back its ID
  std::printf("rules in chosen entries\n");
  {
    const thr::RuleSet set = placement_set();
    if (!bench.load(set, 0)) return 1;
    for (const auto& rule : set.rules) {
      thr::TableWords got{};
      bench.readback_entry(0, thr::kTableRule, uint32_t(rule.entry), &got);
      bench.check((got[0] >> 16 & 0xFFF) == rule.rule_id,
                  "rule ID read back from entry " + std::to_string(rule.entry));
    }
    bench.swap_to(0);
    bench.send(text("alpha"), false, 0, 1);
    bench.send(text("twice"), false, 0, 1);
    bench.send(text("swap"), false, 0, 1);
    bench.send(join({text("swap"), filler(5), text("twice")}), false, 0, 1);
    bench.send(join({text("twice alpha"), filler(9), text("swap")}), false, 0, 1);
    for (int n = 0; n < 20; ++n) {
      const char* pieces[3] = {"alpha", "twice", "swap"};
      bench.send(join({filler(n), text(pieces[n % 3]), filler(n % 5), text(pieces[(n / 3) % 3])}),
                 false, 0, 1);
    }
    bench.drain("chosen entries");
  }

  // Short table of one-byte strings
  std::printf("one-byte short table\n");
  std::mt19937_64 one_rng(seed * 11 + 3);
  if (!bench.load(one_byte_set(one_rng), 0)) return 1;
  bench.swap_to(0);
  for (const auto& [frame, packets] : kFrames)
    figures.push_back(measure(bench, "one-byte short table", frame, packets));
  // The same table with every transfer full, which leaves the correlator as the only bound
  std::printf("one-byte short table, full transfers\n");
  std::vector<Figure> capacity;
  bench.full_transfers = true;
  for (const auto& [frame, packets] : kFrames)
    if (frame <= 512) capacity.push_back(measure(bench, "one-byte, full transfers", frame, packets));
  bench.full_transfers = false;

  // Worst spread of rules over columns
  std::printf("worst column spread\n");
  std::mt19937_64 spread_rng(seed * 13 + 5);
  if (bench.load(worst_spread_set(spread_rng), 1)) {
    bench.readback(1, 30);
    bench.swap_to(1);
    for (int n = 0; n < 40; ++n) bench.send(random_bytes(bench.rng_, 300), false, 0, 1);
    bench.drain("worst spread");
  }

  // One-byte short tables with rule IDs anywhere, placed by the builder
  std::printf("line rate, one-byte short tables on random rule IDs, placed\n");
  line_rate_sweep(bench, seed, rate_tables, known_misses);
  std::printf("line rate, one scoreboard bank at %d one-byte pairs\n", kBankShortPairs);
  bank_limit_run(bench, seed);

  // One-cycle resets with the walker busy
  std::printf("one-cycle reset in flight\n");
  reset_in_flight(bench, seed, 10);

  // Walk rates of the Performance section's frame sizes
  std::printf("rule-list walk:\n");
  for (const auto* list : {&figures, &capacity})
    for (const Figure& figure : *list)
      if (figure.frame_len >= 128 && figure.frame_len <= 512)
        std::printf("  %-45s %6.2f rule-list words, %6.2f scoreboard updates per cycle\n",
                    figure.name.c_str(), figure.words_per_cycle, figure.updates_per_cycle);

  // Capacity against the frame's beats, reported but not checked, because the matcher
  // never fills every transfer
  std::printf("capacity:\n");
  for (const Figure& figure : capacity)
    std::printf("  %-45s %8.2f cycles per packet (%.0f beats) %s\n", figure.name.c_str(),
                figure.cycles_per_packet, figure.beats_per_packet,
                figure.cycles_per_packet <= figure.beats_per_packet ? "within the beats"
                                                                    : "above the beats");
  std::printf("  %" PRIu64 " loaded lists ran past the last rule-list word\n", bench.wrapped_lists);
  bench.check(bench.wrapped_lists > 0, "no list ran past the last rule-list word");

  // Every figure against one beat a cycle
  std::printf("figures:\n");
  for (const Figure& figure : figures) {
    const Rate rate = rate_of(figure);
    std::printf("  %-45s %8.2f cycles per packet (%.0f beats, %.2f short transfers) %s\n",
                figure.name.c_str(), figure.cycles_per_packet, figure.beats_per_packet,
                figure.transfers_per_packet, rate_name(rate));
    bench.check(rate != Rate::kMissed,
                figure.name + ": below one beat a cycle and behind the short stream");
  }

  // A new model whose first reset is a single cycle
  std::printf("one-cycle first reset\n");
  int passed = bench.passed, failed = bench.failed;
  first_reset(seed, argc, argv, passed, failed);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
