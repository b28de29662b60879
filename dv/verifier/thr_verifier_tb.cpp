// Verifier unit testbench

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "Vthr_verifier.h"
#include "thr_build.h"
#include "thr_model.h"
#include "thr_table_builder.h"
#include "thr_tables.h"
#include "verilated.h"

namespace {

const thr::Build kBuild = thr::Build::selected();
#ifdef THR_SMALL
constexpr int kStringIdW = 10;
constexpr int kRuleListW = 11;
constexpr int kLanes = 2;
#else
constexpr int kStringIdW = 12;
constexpr int kRuleListW = 13;
constexpr int kLanes = 4;
#endif
constexpr int kWindow[3] = {4, 8, 16};
constexpr int kMaxString = 64;
constexpr int kPosW = 14;
constexpr int kEvents = 5 * kLanes;
constexpr int kBucketEntries = 5;
constexpr int kLongestGroup = 8 * kBucketEntries;
constexpr uint64_t kWatchdog = 20000;

// Packed layouts, least significant field first
constexpr int kCandW = 512 + 7 + 15 + 2 + 32 + 16;
constexpr int kCandValidBytes = 512;
constexpr int kCandStart = 519;
constexpr int kCandClass = 534;
constexpr int kCandGen = 536;
constexpr int kCandPkt = 568;
constexpr int kBeatValid = kLanes * kCandW;
constexpr int kBeatPkt = kBeatValid + kLanes;
constexpr int kBeatEnd = kBeatPkt + 16;
constexpr int kCountW = 13;
constexpr int kEventLo = 0;
constexpr int kEventHi = kPosW;
constexpr int kEventPointer = 2 * kPosW;
constexpr int kEventCount = kEventPointer + kRuleListW;
constexpr int kEventEnd = kEventCount + kCountW;
constexpr int kEventId = kEventEnd + kPosW;
constexpr int kEventW = kEventId + kStringIdW;
constexpr int kOutValid = kEvents * kEventW;
constexpr int kOutPkt = kOutValid + kEvents;
constexpr int kOutBank = kOutPkt + 16;
constexpr int kOutEnd = kOutBank + 1;
constexpr int kReqIndex = 32 * thr::kTableWords;
constexpr int kReqTable = kReqIndex + 16;
constexpr int kReqBank = kReqTable + 8;
constexpr int kReqWrite = kReqBank + 1;

template <typename W>
void put(W& wide, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    uint32_t& word = wide[(lsb + bit) / 32];
    uint32_t mask = 1u << ((lsb + bit) % 32);
    word = (value >> bit & 1) ? (word | mask) : (word & ~mask);
  }
}

template <typename W>
uint64_t get(const W& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++)
    if (wide[(lsb + bit) / 32] >> ((lsb + bit) % 32) & 1) value |= uint64_t(1) << bit;
  return value;
}

struct Candidate {
  int bank = 0;
  int cls = 0;
  int start = 0;
  int valid_bytes = kMaxString;
  std::vector<uint8_t> bytes = std::vector<uint8_t>(kMaxString, 0);
};

struct Beat {
  bool is_end = false;
  uint32_t pkt_num = 0;
  std::vector<bool> valid = std::vector<bool>(kLanes, false);
  std::vector<Candidate> cands = std::vector<Candidate>(kLanes);
};

// Confirmed event with the rule list and bounds it carries
struct Event {
  uint32_t id = 0;
  uint32_t end = 0;
  uint32_t pointer = 0;
  uint32_t count = 0;
  uint32_t lo = 0;
  uint32_t hi = 0;
  auto key() const { return std::make_tuple(id, end, pointer, count, lo, hi); }
  bool operator<(const Event& other) const { return key() < other.key(); }
  bool operator==(const Event& other) const { return key() == other.key(); }
  std::string text() const {
    char buffer[96];
    snprintf(buffer, sizeof buffer, "%u@%u (list %u+%u, bounds %u..%u)", id, end, pointer, count, lo, hi);
    return buffer;
  }
};

// Member of a prefix group with the fields its events carry
struct Member {
  uint32_t id;
  std::vector<uint8_t> bytes;
  Event fields;
};

// Strings of one bank keyed by class and window, for the independent check. The
// bounds come from the rule set and the rule list from the builder's W17, whose
// word count is checked against the rules.
struct Reference {
  std::map<std::vector<uint8_t>, std::vector<Member>> groups[3];
  std::vector<std::vector<uint8_t>> strings[3];

  bool load(const thr::RuleSet& set, const thr::BuiltTables& built, std::string& error,
            const std::set<uint32_t>& removed = {}) {
    for (auto& group : groups) group.clear();
    for (auto& list : strings) list.clear();

    // Rule-list word of each string ID, from its signature entry
    std::map<uint32_t, uint32_t> list_word;
    for (const thr::TableEntry& entry : built.image)
      if (entry.table >= thr::kTableSigBase && entry.table < thr::kTableSigBase + 3 && (entry.words[0] & 1))
        list_word[entry.words[0] >> 16 & ((1u << kStringIdW) - 1)] = entry.words[thr::kSigListWord];

    // Words each string's list needs, one a row of its busiest column
    std::vector<std::array<uint32_t, 4>> columns(set.strings.size(), {0, 0, 0, 0});
    for (size_t r = 0; r < set.rules.size(); r++)
      for (const thr::SlotSpec& slot : set.rules[r].slots) columns[slot.string_index][built.rule_entries[r] % 4]++;

    for (size_t i = 0; i < set.strings.size(); i++) {
      uint32_t id = built.string_ids[i];
      if (removed.count(id)) continue;
      const auto& bytes = set.strings[i].bytes;
      int cls = bytes.size() >= 16 ? 2 : bytes.size() >= 8 ? 1 : bytes.size() >= 4 ? 0 : -1;
      if (cls < 0) continue;
      auto word = list_word.find(id);
      if (word == list_word.end()) {
        error = "no signature entry holds string " + std::to_string(id);
        return false;
      }
      Event fields;
      fields.pointer = word->second & ((1u << kRuleListW) - 1);
      fields.count = word->second >> 16 & 0x1fff;
      fields.lo = set.strings[i].lo & 0x3fff;
      fields.hi = set.strings[i].hi & 0x3fff;
      uint32_t count = *std::max_element(columns[i].begin(), columns[i].end());
      if (fields.count != count) {
        error = "builder gives string " + std::to_string(id) + " a list of " + std::to_string(fields.count) +
                " words, its rules need " + std::to_string(count);
        return false;
      }
      std::vector<uint8_t> window(bytes.begin(), bytes.begin() + kWindow[cls]);
      groups[cls][window].push_back({id, bytes, fields});
      strings[cls].push_back(bytes);
    }
    return true;
  }

  std::vector<Event> expect(const Candidate& cand) const {
    std::vector<Event> events;
    std::vector<uint8_t> window(cand.bytes.begin(), cand.bytes.begin() + kWindow[cand.cls]);
    auto found = groups[cand.cls].find(window);
    if (found == groups[cand.cls].end()) return events;
    for (const Member& member : found->second) {
      int length = member.bytes.size();
      int end = cand.start + length - 1;
      if (end < 0 || length > cand.valid_bytes) continue;
      if (!std::equal(member.bytes.begin(), member.bytes.end(), cand.bytes.begin())) continue;
      Event event = member.fields;
      event.id = member.id;
      event.end = end;
      events.push_back(event);
    }
    return events;
  }
};

class Bench {
 public:
  Bench(int argc, char** argv, uint64_t seed, bool one_cycle_reset = false)
      : rng_(seed), shadow_{thr::TableBank(kBuild), thr::TableBank(kBuild)} {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);

    // Draw the power-up state from this bench's own seed, apart from the first bench's
    if (one_cycle_reset) {
      context_->randReset(2);
      context_->randSeed(int(seed & 0x7fffffff));
    }
    top_ = std::make_unique<Vthr_verifier>(context_.get());
    if (one_cycle_reset) {
      thr::TableEntry target = random_entry();
      reset_once(uniform(0, 1), target.table, target.index);
      return;
    }
    top_->i_rst_n = 0;
    top_->i_cand_valid = 0;
    top_->i_verified_ready = 0;
    top_->i_table_req_valid = 0;
    for (int cycle = 0; cycle < 8; cycle++) tick();
    top_->i_rst_n = 1;
    tick();
  }

  ~Bench() { top_->final(); }

  std::mt19937_64& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t chain_errors() const { return chain_errors_; }
  bool cut() const { return cut_; }
  uint64_t bank_checks() const { return bank_checks_; }
  void clear_chain_errors() { chain_errors_ = 0; }

  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::bernoulli_distribution(p)(rng_); }

  // Hold reset for exactly one cycle with random values on every input. The table command
  // driven in reset goes to the given entry and may write it, so the caller writes it back.
  void reset_once(int bank, uint8_t table, uint32_t index) {
    top_->i_rst_n = 0;
    top_->i_cand_valid = chance(0.5);
    for (int lsb = 0; lsb < kBeatEnd + 1; lsb += 32) put(top_->i_cand, lsb, std::min(32, kBeatEnd + 1 - lsb), rng_());
    top_->i_verified_ready = chance(0.5);
    thr::TableWords words;
    for (uint32_t& word : words) word = rng_();
    drive_request(chance(0.5), bank, table, index, words);
    top_->i_table_req_valid = chance(0.5);
    top_->i_clk = 0;
    top_->eval();
    top_->i_clk = 1;
    top_->eval();
    cycle_++;
    top_->i_rst_n = 1;
    top_->i_cand_valid = 0;
    top_->i_table_req_valid = 0;
    confirmed_counted_ = 0;
    events_delivered_ = 0;
  }

  // Verifier table entry at random
  thr::TableEntry random_entry() {
    thr::TableEntry entry{};
    int cls = uniform(0, 2);
    switch (uniform(0, 3)) {
      case 0:
        entry.table = thr::kTableH3Seed;
        entry.index = uniform(0, 895);
        break;
      case 1:
        entry.table = thr::kTableDispBase + cls;
        entry.index = uniform(0, kBuild.buckets - 1);
        break;
      case 2:
        entry.table = thr::kTableSigBase + cls;
        entry.index = uniform(0, kBuild.buckets * kBucketEntries - 1);
        break;
      default:
        entry.table = thr::kTableLinkBase + cls;
        entry.index = uniform(0, kBuild.buckets - 1);
    }
    return entry;
  }

  // Let the registered count settle, then compare the strings it counted with the events
  // delivered since the last reset
  bool check_confirmed(std::string& error) {
    tick();
    tick();
    if (confirmed_counted_ == events_delivered_) return true;
    error = "confirmed count " + std::to_string(confirmed_counted_) + ", events delivered " +
            std::to_string(events_delivered_);
    return false;
  }

  // Load one bank over the table bus and read a sample back
  bool load_bank(int bank, const thr::TableImage& image, std::string& error) {
    std::vector<const thr::TableEntry*> mine;
    for (const thr::TableEntry& entry : image) {
      if (entry.table == thr::kTableH3Seed || (entry.table >= thr::kTableDispBase && entry.table < 0x3b)) {
        if (!write(bank, entry, error)) return false;
        if (entry.table != thr::kTableH3Seed) mine.push_back(&entry);
      }
    }
    for (size_t i = 0; i < mine.size(); i += 1 + uniform(0, 12))
      if (!read_back(bank, mine[i]->table, mine[i]->index, error)) return false;
    return true;
  }

  // Write one entry and keep the model's copy of the bank
  bool write(int bank, const thr::TableEntry& entry, std::string& error) {
    return command(true, bank, entry.table, entry.index, entry.words, nullptr, error);
  }

  // Read one entry back and compare it with the model's bank, which keeps only the defined bits
  bool read_back(int bank, uint8_t table, uint32_t index, std::string& error) {
    thr::TableWords read{};
    if (!command(false, bank, table, index, read, &read, error)) return false;
    thr::TableWords want = shadow_[bank].read(table, index);
    for (int word = 0; word < thr::kTableWords; word++) {
      if (read[word] == want[word]) continue;
      char text[160];
      snprintf(text, sizeof text, "readback of table 0x%02x index %u bank %d differs in W%d (%08x, want %08x)",
               table, index, bank, word, read[word], want[word]);
      error = text;
      return false;
    }
    return true;
  }

  // Drive beats while checking results, optionally with table writes in between
  struct RunStats {
    uint64_t first = 0, last = 0, candidates = 0, events = 0, packets = 0;
  };

  bool run(const std::vector<Beat>& beats, const Reference* refs, double in_rate, double out_rate,
           std::string& error, RunStats* stats = nullptr,
           std::deque<std::pair<int, thr::TableEntry>>* writes = nullptr, uint64_t stop_after = 0) {
    // Expected events and bank per packet from the reference
    std::deque<std::pair<uint32_t, std::vector<Event>>> expected;
    std::deque<int> expected_bank;
    std::vector<Event> current;
    int current_bank = -1;
    for (const Beat& beat : beats) {
      if (beat.is_end) {
        expected.push_back({beat.pkt_num, current});
        expected_bank.push_back(current_bank);
        current.clear();
        current_bank = -1;
        continue;
      }
      for (int lane = 0; lane < kLanes; lane++) {
        if (!beat.valid[lane]) continue;
        if (current_bank < 0) current_bank = beat.cands[lane].bank;
        auto events = refs[beat.cands[lane].bank].expect(beat.cands[lane]);
        current.insert(current.end(), events.begin(), events.end());
      }
    }

    size_t next = 0;
    std::vector<Event> seen;
    std::map<uint32_t, uint32_t> last_end;
    uint64_t idle = 0, last_out = cycle_;
    bool started = false;
    int write_wait = -1;
    bool holding = false;
    RunStats local;
    uint64_t start = cycle_;
    cut_ = false;
    while (next < beats.size() || !expected.empty() || (writes && !writes->empty())) {
      // Leave the rest in flight for a reset, with unacknowledged writes still queued
      if (stop_after && cycle_ - start >= stop_after) {
        top_->i_cand_valid = 0;
        top_->i_table_req_valid = 0;
        cut_ = true;
        if (stats) *stats = local;
        return true;
      }
      if (++idle > kWatchdog) {
        error = "watchdog: no progress for " + std::to_string(kWatchdog) + " cycles";
        return false;
      }

      // Table writes share the cycle loop with traffic
      bool requested = write_wait > 0;
      top_->i_table_req_valid = 0;
      if (writes && !writes->empty()) {
        if (write_wait < 0) {
          drive_request(true, writes->front().first, writes->front().second.table,
                        writes->front().second.index, writes->front().second.words);
          top_->i_table_req_valid = 1;
          write_wait = 0;
        }
      }

      bool drive = next < beats.size() && (holding || chance(in_rate));
      holding = drive;
      top_->i_cand_valid = drive;
      if (drive) pack(beats[next]);
      top_->i_verified_ready = chance(out_rate);
      top_->i_clk = 0;
      top_->eval();
      bool accepted = drive && top_->o_cand_ready;
      bool delivered = top_->o_verified_valid && top_->i_verified_ready;
      bool acked = top_->o_table_ack;
      confirmed_counted_ += top_->o_confirmed_count;
      if (acked && !requested) {
        error = "table acknowledge without a request in an earlier cycle";
        return false;
      }

      if (accepted) {
        if (!started) local.first = cycle_;
        started = true;
        for (int lane = 0; lane < kLanes; lane++) local.candidates += beats[next].valid[lane];
        next++;
        idle = 0;
        holding = false;
      }
      if (delivered) {
        idle = 0;
        last_out = cycle_;
        const auto& out = top_->o_verified;
        bool is_end = get(out, kOutEnd, 1);
        uint32_t pkt = get(out, kOutPkt, 16);
        if (expected.empty()) {
          error = "output after the last end marker";
          return false;
        }
        if (pkt != expected.front().first) {
          error = "beat of packet " + std::to_string(pkt) + " while packet " +
                  std::to_string(expected.front().first) + " is open";
          return false;
        }
        if (is_end) {
          if (get(out, kOutValid, kEvents) != 0) {
            error = "end marker with events";
            return false;
          }
          auto want = expected.front().second;
          std::sort(want.begin(), want.end());
          std::sort(seen.begin(), seen.end());
          if (want != seen) {
            error = "packet " + std::to_string(pkt) + ": " + std::to_string(seen.size()) +
                    " events, expected " + std::to_string(want.size());
            for (const Event& event : want)
              if (!std::binary_search(seen.begin(), seen.end(), event)) error += ", missed " + event.text();
            for (const Event& event : seen)
              if (!std::binary_search(want.begin(), want.end(), event)) error += ", false " + event.text();
            return false;
          }
          local.events += seen.size();
          local.packets++;
          seen.clear();
          last_end.clear();
          expected.pop_front();
          expected_bank.pop_front();
        } else {
          uint64_t valid = get(out, kOutValid, kEvents);
          if (valid == 0) {
            error = "beat without events or end marker";
            return false;
          }
          int bank = int(get(out, kOutBank, 1));
          if (bank != expected_bank.front()) {
            error = "event beat of packet " + std::to_string(pkt) + " in bank " + std::to_string(bank) +
                    ", expected " + std::to_string(expected_bank.front());
            return false;
          }
          bank_checks_++;
          for (int slot = 0; slot < kEvents; slot++) {
            if (!(valid >> slot & 1)) continue;
            int base = slot * kEventW;
            Event event;
            event.id = get(out, base + kEventId, kStringIdW);
            event.end = get(out, base + kEventEnd, kPosW);
            event.pointer = get(out, base + kEventPointer, kRuleListW);
            event.count = get(out, base + kEventCount, kCountW);
            event.lo = get(out, base + kEventLo, kPosW);
            event.hi = get(out, base + kEventHi, kPosW);
            auto found = last_end.find(event.id);
            if (found != last_end.end() && found->second >= event.end) {
              error = "string " + std::to_string(event.id) + " ends at " + std::to_string(event.end) +
                      " after " + std::to_string(found->second);
              return false;
            }
            last_end[event.id] = event.end;
            seen.push_back(event);
            events_delivered_++;
          }
        }
      }
      if (write_wait >= 0) {
        bool owned = writes->front().second.table != thr::kTableH3Seed;
        if (acked && !owned) {
          error = "seed write acknowledged by the verifier";
          return false;
        }
        if ((owned && acked) || (!owned && write_wait == 3)) {
          const auto& [bank, entry] = writes->front();
          shadow_[bank].write(entry.table, entry.index, entry.words);
          writes->pop_front();
          write_wait = -1;
          idle = 0;
        } else if (++write_wait > 16) {
          error = "table write not acknowledged";
          return false;
        }
      }
      top_->i_clk = 1;
      top_->eval();
      cycle_++;
      if (top_->o_table_chain_error) chain_errors_++;
      if (cycle_ % 100000 == 0) printf("  cycle %llu, %zu of %zu beats sent\n", (unsigned long long)cycle_, next, beats.size());
    }
    top_->i_cand_valid = 0;
    local.last = last_out;
    if (stats) *stats = local;
    return true;
  }

 private:
  void tick() {
    top_->i_clk = 0;
    top_->eval();
    if (top_->i_rst_n) confirmed_counted_ += top_->o_confirmed_count;
    top_->i_clk = 1;
    top_->eval();
    cycle_++;
    if (top_->o_table_chain_error) chain_errors_++;
  }

  void drive_request(bool write, int bank, uint8_t table, uint32_t index, const thr::TableWords& words) {
    auto& req = top_->i_table_req;
    for (int word = 0; word < thr::kTableWords; word++) put(req, word * 32, 32, write ? words[word] : 0);
    put(req, kReqIndex, 16, index);
    put(req, kReqTable, 8, table);
    put(req, kReqBank, 1, bank);
    put(req, kReqWrite, 1, write);
  }

  bool command(bool write, int bank, uint8_t table, uint32_t index, const thr::TableWords& words,
               thr::TableWords* read, std::string& error) {
    bool owned = table != thr::kTableH3Seed;
    drive_request(write, bank, table, index, words);
    top_->i_table_req_valid = 1;
    top_->i_clk = 0;
    top_->eval();
    if (top_->o_table_ack) {
      error = "table acknowledge in the cycle of its request";
      return false;
    }
    tick();
    top_->i_table_req_valid = 0;
    for (int wait = 0; wait < 16; wait++) {
      top_->i_clk = 0;
      top_->eval();
      bool acked = top_->o_table_ack;
      if (acked && read)
        for (int word = 0; word < thr::kTableWords; word++) (*read)[word] = top_->o_table_rdata[word];
      if (!acked) {
        for (int word = 0; word < thr::kTableWords; word++)
          if (top_->o_table_rdata[word] != 0) {
            error = "table read data outside an acknowledge";
            return false;
          }
      }
      tick();
      if (acked && !owned) {
        error = "seed write acknowledged by the verifier";
        return false;
      }
      if (acked || (!owned && wait == 3)) {
        if (write) shadow_[bank].write(table, index, words);
        return true;
      }
    }
    error = "table command not acknowledged";
    return false;
  }

  void pack(const Beat& beat) {
    auto& wide = top_->i_cand;
    put(wide, kBeatEnd, 1, beat.is_end);
    put(wide, kBeatPkt, 16, beat.pkt_num);
    for (int lane = 0; lane < kLanes; lane++) {
      const Candidate& cand = beat.cands[lane];
      int base = lane * kCandW;
      put(wide, kBeatValid + lane, 1, beat.valid[lane]);
      for (int byte = 0; byte < kMaxString; byte++) put(wide, base + 8 * byte, 8, cand.bytes[byte]);
      put(wide, base + kCandValidBytes, 7, cand.valid_bytes);
      put(wide, base + kCandStart, 15, (uint32_t)cand.start & 0x7fff);
      put(wide, base + kCandClass, 2, cand.cls);
      put(wide, base + kCandGen, 32, cand.bank + 2 * (beat.pkt_num % 7));
      put(wide, base + kCandPkt, 16, beat.pkt_num);
    }
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vthr_verifier> top_;
  uint64_t cycle_ = 0;
  uint64_t chain_errors_ = 0;
  uint64_t bank_checks_ = 0;
  uint64_t confirmed_counted_ = 0;
  uint64_t events_delivered_ = 0;
  bool cut_ = false;
  thr::TableBank shadow_[2];
};

// Test tables and traffic

std::vector<uint8_t> random_bytes(Bench& bench, int length) {
  std::vector<uint8_t> bytes(length);
  for (uint8_t& byte : bytes) byte = bench.uniform(0, 255);
  return bytes;
}

// Random bounds for every string and random rules over them, so that every
// signature entry carries its own rule list and bounds
void draw_rules(Bench& bench, thr::RuleSet& set) {
  for (thr::StringSpec& spec : set.strings) {
    spec.lo = bench.uniform(0, 16383);
    spec.hi = bench.chance(0.3) ? 16383 : bench.uniform(0, 16383);
  }
  std::vector<uint32_t> ids(kBuild.rules);
  for (int rule = 0; rule < kBuild.rules; rule++) ids[rule] = rule;
  std::shuffle(ids.begin(), ids.end(), bench.rng());
  set.rules.clear();
  for (int rule = 0; rule < kBuild.rules / 2; rule++) {
    thr::RuleSpec spec{ids[rule], 0, {}};
    int slots = bench.uniform(1, 4);
    for (int slot = 0; slot < slots; slot++)
      spec.slots.push_back({(uint32_t)bench.uniform(0, set.strings.size() - 1), 0, 16383});
    set.rules.push_back(spec);
  }
}

// Prefix groups of one to five and longer, and prefixes shared across classes
thr::RuleSet group_rule_set(Bench& bench, bool long_groups) {
  thr::RuleSet set;
  std::set<std::vector<uint8_t>> seen;
  int count[3] = {0, 0, 0};
  int limit = kBuild.class_strings / 2;
  auto add = [&](int cls, const std::vector<uint8_t>& bytes) {
    if (!seen.insert(bytes).second) return false;
    set.strings.push_back({bytes, 0, 16383});
    count[cls]++;
    return true;
  };
  auto add_group = [&](int cls, int size) {
    std::vector<uint8_t> window = random_bytes(bench, kWindow[cls]);
    int max_len = cls == 0 ? 7 : cls == 1 ? 15 : 64;
    for (int member = 0, tries = 0; member < size && count[cls] < limit && tries < 1000; tries++) {
      std::vector<uint8_t> bytes = window;
      int length = bench.uniform(kWindow[cls], max_len);
      while ((int)bytes.size() < length) bytes.push_back(bench.uniform(0, 255));
      if (add(cls, bytes)) member++;
    }
  };
  for (int cls = 0; cls < 3; cls++) {
    for (int size = 1; size <= 5; size++)
      for (int repeat = 0; repeat < 3; repeat++) add_group(cls, size);
    if (long_groups) {
      add_group(cls, 9);
      add_group(cls, 17);
    }
    if (cls == 1 && long_groups) add_group(cls, 32);
    if (cls == 2 && long_groups) add_group(cls, kLongestGroup);
  }

  // Strings that share their first bytes across classes
  for (int shared = 0; shared < 6; shared++) {
    std::vector<uint8_t> stem = random_bytes(bench, 64);
    for (int length : {4, 6, 8, 12, 16, 40, 64}) {
      int cls = length >= 16 ? 2 : length >= 8 ? 1 : 0;
      if (count[cls] >= limit) continue;
      add(cls, std::vector<uint8_t>(stem.begin(), stem.begin() + length));
    }
  }

  // Nested strings, each a prefix of the next
  for (int cls = 0; cls < 3; cls++) {
    std::vector<uint8_t> stem = random_bytes(bench, 64);
    int max_len = cls == 0 ? 7 : cls == 1 ? 15 : 64;
    for (int length = kWindow[cls]; length <= max_len && count[cls] < limit; length += cls == 2 ? 7 : 1)
      add(cls, std::vector<uint8_t>(stem.begin(), stem.begin() + length));
  }

  // Random fill
  for (int cls = 0; cls < 3; cls++) {
    int min_len = kWindow[cls], max_len = cls == 0 ? 7 : cls == 1 ? 15 : 64;
    while (count[cls] < limit) add(cls, random_bytes(bench, bench.uniform(min_len, max_len)));
  }
  draw_rules(bench, set);
  return set;
}

// One candidate of a chosen kind
Candidate make_candidate(Bench& bench, const Reference& ref, int bank) {
  Candidate cand;
  cand.bank = bank;
  cand.cls = bench.uniform(0, 2);
  cand.bytes = random_bytes(bench, kMaxString);
  int kind = bench.uniform(0, 9);
  const auto& groups = ref.groups[cand.cls];
  if (kind < 6 && !ref.strings[cand.cls].empty()) {
    // Planted string, sometimes followed by another group member
    const auto& list = ref.strings[cand.cls];
    const auto& bytes = list[bench.uniform(0, list.size() - 1)];
    std::copy(bytes.begin(), bytes.end(), cand.bytes.begin());
    if (kind == 5) {
      std::vector<uint8_t> window(bytes.begin(), bytes.begin() + kWindow[cand.cls]);
      const auto& members = groups.at(window);
      const auto& other = members[bench.uniform(0, members.size() - 1)].bytes;
      std::copy(other.begin(), other.end(), cand.bytes.begin());
    }
  } else if (kind < 8 && !groups.empty()) {
    // Window of a group with a wrong tail
    auto it = groups.begin();
    std::advance(it, bench.uniform(0, groups.size() - 1));
    std::copy(it->first.begin(), it->first.end(), cand.bytes.begin());
  }

  // Valid bytes, sometimes ending inside the string
  cand.valid_bytes = kMaxString;
  if (bench.chance(0.25)) cand.valid_bytes = bench.uniform(kWindow[cand.cls], kMaxString);
  for (int byte = cand.valid_bytes; byte < kMaxString; byte++) cand.bytes[byte] = 0;
  return cand;
}

// Close a packet with its end record and step to the next packet number
void end_packet(std::vector<Beat>& beats, uint32_t& pkt_num) {
  Beat end;
  end.is_end = true;
  end.pkt_num = pkt_num;
  beats.push_back(end);
  pkt_num = (pkt_num + 1) & 0xffff;
}

// Packets of random candidates with increasing starts, both banks mixed
std::vector<Beat> random_traffic(Bench& bench, const Reference* refs, int packets, uint32_t& pkt_num,
                                 bool both_banks, int only_bank = 0) {
  std::vector<Beat> beats;
  for (int packet = 0; packet < packets; packet++) {
    int bank = both_banks ? bench.uniform(0, 1) : only_bank;
    int count = bench.uniform(0, 40);
    std::set<int> starts;
    while ((int)starts.size() < count) starts.insert(bench.uniform(-63, 3000));
    std::vector<Candidate> cands;
    for (int start : starts) {
      Candidate cand = make_candidate(bench, refs[bank], bank);
      cand.start = start;
      cands.push_back(cand);
    }
    size_t next = 0;
    while (next < cands.size()) {
      Beat beat;
      beat.pkt_num = pkt_num;
      for (int lane = 0; lane < kLanes && next < cands.size(); lane++) {
        if (bench.chance(0.2)) continue;
        beat.valid[lane] = true;
        beat.cands[lane] = cands[next++];
      }
      if (std::find(beat.valid.begin(), beat.valid.end(), true) != beat.valid.end()) beats.push_back(beat);
    }
    end_packet(beats, pkt_num);
  }
  return beats;
}

// Every offset of a payload in every class, lanes filled in order
std::vector<Beat> every_offset(Bench& bench, int bank, int packets, int length, bool all_a, uint32_t& pkt_num) {
  std::vector<Beat> beats;
  for (int packet = 0; packet < packets; packet++) {
    std::vector<uint8_t> payload = all_a ? std::vector<uint8_t>(length, 'A') : random_bytes(bench, length);
    Beat beat;
    int lane = 0;
    auto flush = [&]() {
      if (lane > 0) beats.push_back(beat);
      beat = Beat();
      lane = 0;
    };
    for (int start = 0; start < length; start++) {
      for (int cls = 0; cls < 3; cls++) {
        if (start + kWindow[cls] > length) continue;
        Candidate cand;
        cand.bank = bank;
        cand.cls = cls;
        cand.start = start;
        cand.valid_bytes = std::min(kMaxString, length - start);
        for (int byte = 0; byte < cand.valid_bytes; byte++) cand.bytes[byte] = payload[start + byte];
        beat.pkt_num = pkt_num;
        beat.valid[lane] = true;
        beat.cands[lane] = cand;
        if (++lane == kLanes) flush();
      }
    }
    flush();
    end_packet(beats, pkt_num);
  }
  return beats;
}

// Class-2 candidates at start 100 * lane + packet in every lane, filled over random bytes
std::vector<Beat> class2_packets(Bench& bench, int bank, int packets, uint32_t& pkt_num,
                                 const std::function<void(Candidate&, int)>& fill) {
  std::vector<Beat> beats;
  for (int packet = 0; packet < packets; packet++) {
    Beat beat;
    beat.pkt_num = pkt_num;
    for (int lane = 0; lane < kLanes; lane++) {
      Candidate cand;
      cand.bank = bank;
      cand.cls = 2;
      cand.start = 100 * lane + packet;
      cand.bytes = random_bytes(bench, kMaxString);
      fill(cand, lane);
      beat.valid[lane] = true;
      beat.cands[lane] = cand;
    }
    beats.push_back(beat);
    end_packet(beats, pkt_num);
  }
  return beats;
}

thr::RuleSet all_a_rule_set(int group) {
  thr::RuleSet set;
  for (int base : {4, 8, 16})
    for (int member = 0; member < group; member++)
      set.strings.push_back({std::vector<uint8_t>(base + member, 'A'), 0, 16383});
  return set;
}

// Groups of five in classes 1 and 2 (four in class 0) of which only the
// all-'A' member confirms, or, nested, every member
thr::RuleSet all_a_five_set(bool nested) {
  thr::RuleSet set;
  for (int base : {4, 8, 16}) {
    int members = base == 4 ? 4 : 5;
    for (int member = 0; member < members; member++) {
      std::vector<uint8_t> bytes(base + member, 'A');
      if (!nested) std::fill(bytes.begin() + base, bytes.end(), 'B');
      set.strings.push_back({bytes, 0, 16383});
    }
  }
  return set;
}

// One class-2 group of the given size whose window is all 'A' and of which
// only the first member confirms, beside single all-'A' strings in classes 0
// and 1
thr::RuleSet all_a_long_set(int members) {
  thr::RuleSet set;
  set.strings.push_back({std::vector<uint8_t>(4, 'A'), 0, 16383});
  set.strings.push_back({std::vector<uint8_t>(8, 'A'), 0, 16383});
  for (int member = 0; member < members; member++) {
    std::vector<uint8_t> bytes(16 + member, 'B');
    std::fill(bytes.begin(), bytes.begin() + 16, 'A');
    set.strings.push_back({bytes, 0, 16383});
  }
  return set;
}

bool build(Bench& bench, const thr::RuleSet& set, thr::BuiltTables& built, std::string& error) {
  built = thr::build_tables(kBuild, set, bench.rng());
  if (!built.ok) {
    error = "table build failed: " + built.error;
    return false;
  }
  return true;
}

// Window of a class-2 group that fills a whole chain
std::vector<uint8_t> longest_group(const thr::RuleSet& set, const thr::BuiltTables& tables, std::string& error) {
  Reference probe;
  std::vector<uint8_t> window;
  if (!probe.load(set, tables, error)) return window;
  for (const auto& [key, members] : probe.groups[2])
    if (members.size() == kLongestGroup) window = key;
  if (window.empty()) error = "no group of " + std::to_string(kLongestGroup) + " strings";
  return window;
}

// Bucket chains of one class in an image, from its link and signature tables
struct Chains {
  std::vector<int> link;     // next bucket, or -1 at the end of a chain
  std::vector<bool> target;  // some bucket links to this one
  std::vector<bool> used;    // holds a valid entry
  std::map<int, thr::TableEntry*> links;
  std::map<int, thr::TableEntry*> sig;

  // Buckets of the chain that starts at first
  std::vector<int> walk(int first) const {
    std::vector<int> chain{first};
    while (link[chain.back()] >= 0) chain.push_back(link[chain.back()]);
    return chain;
  }

  // Whether the chain from first has eight buckets and its head entry starts with window
  bool longest_for(int first, const std::vector<uint8_t>& window) {
    if (walk(first).size() != 8) return false;
    const thr::TableEntry* head = sig[first * kBucketEntries];
    for (int byte = 0; byte < 16; byte++)
      if ((head->words[1 + byte / 4] >> 8 * (byte % 4) & 0xff) != window[byte]) return false;
    return true;
  }
};

Chains find_chains(thr::TableImage& image, int cls) {
  const int buckets = kBuild.buckets;
  Chains chains;
  chains.link.assign(buckets, -1);
  chains.target.assign(buckets, false);
  chains.used.assign(buckets, false);
  for (thr::TableEntry& entry : image) {
    if (entry.table == thr::kTableLinkBase + cls) {
      chains.links[entry.index] = &entry;
      if (entry.words[0] >> 31) {
        chains.link[entry.index] = entry.words[0] & (buckets - 1);
        chains.target[chains.link[entry.index]] = true;
      }
    }
    if (entry.table == thr::kTableSigBase + cls) {
      chains.sig[entry.index] = &entry;
      if (entry.words[0] & 1) chains.used[entry.index / kBucketEntries] = true;
    }
  }
  return chains;
}

// Chain of nine buckets: the builder's eight, then one more linked by hand
bool extend_chain(thr::TableImage& image, const std::vector<uint8_t>& window, uint32_t extra_id,
                  std::string& error) {
  const int buckets = kBuild.buckets;
  Chains chains = find_chains(image, 2);
  for (int first = 0; first < buckets; first++) {
    if (chains.link[first] < 0 || chains.target[first]) continue;
    if (!chains.longest_for(first, window)) continue;
    const int last = chains.walk(first).back();
    for (int spare = 0; spare < buckets; spare++) {
      if (chains.used[spare] || chains.link[spare] >= 0 || chains.target[spare]) continue;
      chains.links[last]->words[0] = (uint32_t)spare | 1u << 31;
      thr::TableEntry* entry = chains.sig[spare * kBucketEntries];
      entry->words.fill(0);
      entry->words[0] = 1 | 20u << 1 | extra_id << 16;
      for (int byte = 0; byte < 20; byte++)
        entry->words[1 + byte / 4] |= uint32_t(byte < 16 ? window[byte] : 0x5a) << 8 * (byte % 4);
      return true;
    }
  }
  error = "no eight-bucket chain to extend";
  return false;
}

// Empty one bucket in the middle of an eight-bucket chain, so the walk stops there
bool break_chain(thr::TableImage& image, const std::vector<uint8_t>& window, int step,
                 std::set<uint32_t>& removed, std::string& error) {
  const int buckets = kBuild.buckets;
  Chains chains = find_chains(image, 2);
  std::map<int, thr::TableEntry*>& sig = chains.sig;
  for (int first = 0; first < buckets; first++) {
    if (chains.link[first] < 0 || chains.target[first]) continue;
    if (!chains.longest_for(first, window)) continue;
    const std::vector<int> chain = chains.walk(first);
    for (size_t index = step; index < chain.size(); index++)
      for (int slot = 0; slot < kBucketEntries; slot++)
        if (sig[chain[index] * kBucketEntries + slot]->words[0] & 1)
          removed.insert(sig[chain[index] * kBucketEntries + slot]->words[0] >> 16 & 0xfff);
    for (int slot = 0; slot < kBucketEntries; slot++) sig[chain[step] * kBucketEntries + slot]->words.fill(0);
    return true;
  }
  error = "no eight-bucket chain to break";
  return false;
}

// Entry that loads nothing, with candidate bytes that it would confirm if it loaded
struct Hidden {
  int cls;
  std::vector<uint8_t> bytes;
};

// Move every valid entry of the first bucket of up to three chains a class out of
// its class's ID or length range, keeping its bytes, so that the walk can pass the
// bucket only through the entries that load nothing. Class-2 chains whose window
// ends in four zero bytes go first, because only they can hold a length below 16
// with the window intact.
bool hide_chain_heads(thr::TableImage& image, std::set<uint32_t>& removed, std::vector<Hidden>& hidden,
                      std::set<std::vector<uint8_t>> windows[3], std::array<int, 5>& reasons,
                      std::string& error) {
  const int buckets = kBuild.buckets;
  const uint32_t id_mask = (1u << kStringIdW) - 1;
  const int spare_ids = (1 << kStringIdW) - kBuild.strings();
  int serial = 0;
  for (int cls = 0; cls < 3; cls++) {
    const int kept = cls == 0 ? 7 : cls == 1 ? 15 : 64;
    Chains chains = find_chains(image, cls);
    std::map<int, thr::TableEntry*>& sig = chains.sig;
    auto byte_of = [](const thr::TableWords& words, int byte) {
      return uint8_t(words[1 + byte / 4] >> 8 * (byte % 4));
    };
    auto zero_tail = [&](int bucket) {
      const thr::TableWords& words = sig[bucket * kBucketEntries]->words;
      return cls == 2 && (words[0] & 1) && byte_of(words, 12) == 0 && byte_of(words, 13) == 0 &&
             byte_of(words, 14) == 0 && byte_of(words, 15) == 0;
    };
    std::vector<int> firsts;
    for (int bucket = 0; bucket < buckets; bucket++)
      if (chains.link[bucket] >= 0 && !chains.target[bucket]) firsts.push_back(bucket);
    std::stable_partition(firsts.begin(), firsts.end(), zero_tail);
    if (firsts.size() > 3) firsts.resize(3);
    if (firsts.empty()) {
      error = "no chain in class " + std::to_string(cls);
      return false;
    }

    for (int first : firsts) {
      bool short_ok = zero_tail(first);
      for (int slot = 0; slot < kBucketEntries; slot++) {
        thr::TableWords& words = sig[first * kBucketEntries + slot]->words;
        if (!(words[0] & 1)) continue;
        uint32_t id = words[0] >> 16 & id_mask;
        uint32_t length = words[0] >> 1 & 0x7f;
        removed.insert(id);
        std::vector<uint8_t> window;
        for (int byte = 0; byte < kWindow[cls]; byte++) window.push_back(byte_of(words, byte));
        windows[cls].insert(window);

        // Pick the range to leave, in turn: an ID of another class, a short ID, an ID
        // past the last string, then the length
        serial++;
        int reason = serial % 4;
        if (reason == 0) {
          id = ((cls + 1) % 3) * kBuild.class_strings + kBuild.class_strings - 1 - serial;
        } else if (reason == 1) {
          id = kBuild.short_id_base() + serial % kBuild.short_entries;
        } else if (reason == 2) {
          id = kBuild.strings() + serial % spare_ids;
        } else if (cls < 2) {
          length = cls == 0 ? 8 + serial % 5 : 16 + serial % 5;
        } else if (short_ok) {
          reason = 4;
          length = 12 + serial % 4;
          for (int byte = length; byte < kMaxString; byte++) words[1 + byte / 4] &= ~(0xffu << 8 * (byte % 4));
        } else {
          length = 65 + serial % 63;
        }
        reasons[reason]++;
        words[0] = 1 | length << 1 | id << 16;
        Hidden item{cls, std::vector<uint8_t>(kMaxString, 0)};
        for (int byte = 0; byte < kept; byte++) item.bytes[byte] = byte_of(words, byte);
        hidden.push_back(item);
      }
    }
  }
  return true;
}

using Report = std::function<void(const std::string&, bool, const std::string&)>;

// Entry of a loaded image
const thr::TableEntry& image_entry(const thr::TableImage& image, uint8_t table, uint32_t index) {
  for (const thr::TableEntry& entry : image)
    if (entry.table == table && entry.index == index) return entry;
  printf("no entry %#x/%u in the image\n", table, index);
  std::exit(2);
}

// Resets of exactly one cycle from random state: at power-up, then at random points in
// traffic, each followed by traffic from its first cycle on
void run_resets(int argc, char** argv, uint64_t seed, int rounds, const Report& report) {
  printf("one-cycle resets: seed %llu\n", (unsigned long long)seed);
  Bench bench(argc, argv, seed, true);
  Reference refs[2];
  thr::BuiltTables built[2];
  uint32_t pkt_num = 0;
  std::string error;
  bool ok = true;

  // Load both banks, then run traffic on both
  for (int bank = 0; bank < 2 && ok; bank++) {
    thr::RuleSet set = group_rule_set(bench, false);
    ok = build(bench, set, built[bank], error) && bench.load_bank(bank, built[bank].image, error) &&
         refs[bank].load(set, built[bank], error);
  }
  Bench::RunStats stats;
  if (ok) {
    auto beats = random_traffic(bench, refs, 200, pkt_num, true);
    ok = bench.run(beats, refs, 0.8, 0.6, error, &stats) && bench.check_confirmed(error);
    printf("  %llu candidates, %llu events in %llu packets\n", (unsigned long long)stats.candidates,
           (unsigned long long)stats.events, (unsigned long long)stats.packets);
    if (ok && stats.events == 0) ok = false, error = "no event confirmed";
  }
  report("one-cycle power-up reset", ok, error);

  // Each round rewrites entries of the spare bank with their own words under traffic on
  // the other bank, resets at a random cycle, sends new traffic on the same bank from the
  // first cycle after reset while the spare bank's writes finish, and then swaps banks
  int active = 0, in_traffic = 0, first_taken = 0;
  uint64_t events = 0;
  for (int round = 0; round < rounds && ok; round++) {
    int spare = 1 - active;
    std::deque<std::pair<int, thr::TableEntry>> writes;
    std::vector<thr::TableEntry> written;
    for (int count = bench.uniform(2, 12); count > 0; count--) {
      thr::TableEntry pick = bench.random_entry();
      written.push_back(image_entry(built[spare].image, pick.table, pick.index));
      writes.push_back({spare, written.back()});
    }
    int packets = bench.uniform(2, 16);
    auto beats = random_traffic(bench, refs, packets, pkt_num, false, active);
    ok = bench.run(beats, refs, 0.9, 0.8, error, nullptr, &writes, bench.uniform(1, 12 * packets));
    in_traffic += bench.cut();

    // Write back the entry that the command in reset may have written
    thr::TableEntry target = bench.random_entry();
    bench.reset_once(spare, target.table, target.index);
    written.push_back(image_entry(built[spare].image, target.table, target.index));
    writes.push_back({spare, written.back()});

    uint64_t start = bench.cycle();
    beats = random_traffic(bench, refs, bench.uniform(1, 6), pkt_num, false, active);
    ok = ok && bench.run(beats, refs, 1.0, 0.8, error, &stats, &writes);
    first_taken += stats.first == start;
    events += stats.events;

    // Read the spare bank's entries back, then swap banks
    for (const thr::TableEntry& entry : written)
      if (ok && entry.table != thr::kTableH3Seed) ok = bench.read_back(spare, entry.table, entry.index, error);
    active = spare;
    beats = random_traffic(bench, refs, bench.uniform(4, 16), pkt_num, false, active);
    ok = ok && bench.run(beats, refs, 0.9, 0.8, error, &stats) && bench.check_confirmed(error);
    events += stats.events;
    if (ok && round % 25 == 24) printf("  %d resets\n", round + 1);
  }
  printf("  %d resets, %d with traffic or table writes in flight, a beat taken in the first cycle after %d, "
         "%llu events\n",
         rounds, in_traffic, first_taken, (unsigned long long)events);
  if (ok && in_traffic < rounds / 2) ok = false, error = "fewer than half the resets hit traffic";
  report("one-cycle resets in traffic", ok, error);
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++)
    if (std::string(argv[i]).rfind("+seed=", 0) == 0) seed = std::stoull(argv[i] + 6);

  auto first = std::make_unique<Bench>(argc, argv, seed);
  Bench& bench = *first;
  int passed = 0, failed = 0;
  auto report = [&](const std::string& name, bool ok, const std::string& error) {
    printf("%s: %s%s%s\n", name.c_str(), ok ? "pass" : "FAIL", ok ? "" : ": ", ok ? "" : error.c_str());
    ok ? passed++ : failed++;

    // The design is left mid-stream by a failed run, so the tests after it stop
    if (!ok) {
      printf("stopping after the first failure\n%d passed, %d failed\n", passed, failed);
      fflush(stdout);
      std::exit(1);
    }
    fflush(stdout);
  };
  printf("verifier testbench, %s build, %d lanes, seed %llu\n", kBuild.small ? "small" : "large", kLanes,
         (unsigned long long)seed);

  Reference refs[2];
  thr::RuleSet sets[2];
  thr::BuiltTables built[2];
  uint32_t pkt_num = 0;
  std::string error;
  bool ok;

  // Group tables in both banks
  for (int bank = 0; bank < 2; bank++) {
    sets[bank] = group_rule_set(bench, true);
    ok = build(bench, sets[bank], built[bank], error) && bench.load_bank(bank, built[bank].image, error);
    ok = ok && refs[bank].load(sets[bank], built[bank], error);
    report("load bank " + std::to_string(bank) + " with prefix groups", ok, error);
  }

  // Random candidates, both banks, backpressure on both sides
  {
    auto beats = random_traffic(bench, refs, 400, pkt_num, true);
    Bench::RunStats stats;
    ok = bench.run(beats, refs, 0.8, 0.6, error, &stats);
    printf("  %llu candidates, %llu events in %llu packets\n", (unsigned long long)stats.candidates,
           (unsigned long long)stats.events, (unsigned long long)stats.packets);
    if (ok && stats.events == 0) ok = false, error = "no event confirmed";
    report("random candidates in both banks", ok, error);
  }

  // Full speed, no backpressure
  {
    auto beats = random_traffic(bench, refs, 200, pkt_num, true);
    ok = bench.run(beats, refs, 1.0, 1.0, error);
    report("random candidates at full rate", ok, error);
  }

  // Heavy output backpressure
  {
    auto beats = random_traffic(bench, refs, 100, pkt_num, true);
    ok = bench.run(beats, refs, 1.0, 0.1, error);
    report("random candidates, output mostly held", ok, error);
  }
  ok = bench.chain_errors() == 0;
  report("no chain error with the builder's tables", ok, std::to_string(bench.chain_errors()) + " pulses");

  // Rewrite bank 1 while bank 0 carries traffic
  {
    thr::RuleSet set = group_rule_set(bench, false);
    thr::BuiltTables fresh;
    ok = build(bench, set, fresh, error);
    if (ok) {
      std::deque<std::pair<int, thr::TableEntry>> writes;
      for (const thr::TableEntry& entry : fresh.image)
        if (entry.table == thr::kTableH3Seed || (entry.table >= thr::kTableDispBase && entry.table < 0x3b))
          writes.push_back({1, entry});
      auto beats = random_traffic(bench, refs, 600, pkt_num, false, 0);
      ok = bench.run(beats, refs, 0.9, 0.8, error, nullptr, &writes);
      if (ok) {
        sets[1] = set;
        built[1] = fresh;
        ok = refs[1].load(sets[1], built[1], error);
        beats = random_traffic(bench, refs, 200, pkt_num, true);
        ok = ok && bench.run(beats, refs, 0.9, 0.8, error);
      }
    }
    report("bank 1 rewritten under bank 0 traffic", ok, error);
  }

  // Random words in signature entries of every class and bank, read back against
  // the model's bank and then put back
  {
    ok = true;
    int checked = 0;
    std::map<std::pair<uint8_t, uint32_t>, thr::TableEntry> loaded[2];
    for (int bank = 0; bank < 2; bank++)
      for (const thr::TableEntry& entry : built[bank].image) loaded[bank][{entry.table, entry.index}] = entry;
    for (int bank = 0; bank < 2 && ok; bank++) {
      for (int cls = 0; cls < 3 && ok; cls++) {
        for (int pick = 0; pick < 8 && ok; pick++) {
          thr::TableEntry entry{uint8_t(thr::kTableSigBase + cls),
                                (uint32_t)bench.uniform(0, kBuild.buckets * kBucketEntries - 1), {}};
          for (uint32_t& word : entry.words) word = bench.rng()();
          ok = bench.write(bank, entry, error) && bench.read_back(bank, entry.table, entry.index, error) &&
               bench.read_back(1 - bank, entry.table, entry.index, error) &&
               bench.write(bank, loaded[bank].at({entry.table, entry.index}), error) &&
               bench.read_back(bank, entry.table, entry.index, error);
          checked++;
        }
      }
    }
    printf("  %d entries written with random words and read back\n", checked);
    report("signature entry words read back, every class and bank", ok, error);
  }

  // Both banks hold the same strings with their own rule lists and bounds. Bank 0
  // is then rebuilt under bank 1 traffic, as software does before a swap.
  {
    thr::RuleSet variant[3];
    thr::BuiltTables tables[3];
    variant[0] = group_rule_set(bench, false);
    for (int i = 1; i < 3; i++) {
      variant[i] = variant[0];
      draw_rules(bench, variant[i]);
    }
    ok = true;
    for (int i = 0; i < 3 && ok; i++) ok = build(bench, variant[i], tables[i], error);
    int read = 0;
    for (int bank = 0; bank < 2 && ok; bank++) {
      ok = bench.load_bank(bank, tables[bank].image, error) &&
           refs[bank].load(variant[bank], tables[bank], error);
      for (const thr::TableEntry& entry : tables[bank].image) {
        if (!ok || entry.table < thr::kTableSigBase || entry.table >= thr::kTableSigBase + 3) continue;
        if (!(entry.words[0] & 1)) continue;
        ok = bench.read_back(bank, entry.table, entry.index, error);
        read++;
      }
    }

    // Count strings whose events differ between the banks
    int differ = 0, strings = 0;
    if (ok) {
      std::map<uint32_t, Event> fields[2];
      for (int bank = 0; bank < 2; bank++)
        for (const auto& group : refs[bank].groups)
          for (const auto& [window, members] : group)
            for (const Member& member : members) fields[bank][member.id] = member.fields;
      for (const auto& [id, event] : fields[0]) {
        strings++;
        differ += !(fields[1].at(id) == event);
      }
      printf("  %d valid entries read back, %d of %d strings carry other fields in the other bank\n", read,
             differ, strings);
      if (differ == 0) ok = false, error = "both banks carry the same fields";
    }
    Bench::RunStats stats;
    if (ok) {
      auto beats = random_traffic(bench, refs, 300, pkt_num, true);
      ok = bench.run(beats, refs, 0.9, 0.8, error, &stats);
      printf("  %llu events checked with their lists and bounds\n", (unsigned long long)stats.events);
      if (ok && stats.events == 0) ok = false, error = "no event confirmed";
    }
    if (ok) {
      std::deque<std::pair<int, thr::TableEntry>> writes;
      for (const thr::TableEntry& entry : tables[2].image)
        if (entry.table == thr::kTableH3Seed || (entry.table >= thr::kTableDispBase && entry.table < 0x3b))
          writes.push_back({0, entry});
      auto beats = random_traffic(bench, refs, 600, pkt_num, false, 1);
      ok = bench.run(beats, refs, 0.9, 0.8, error, nullptr, &writes) &&
           refs[0].load(variant[2], tables[2], error);
    }
    if (ok) {
      auto beats = random_traffic(bench, refs, 300, pkt_num, true);
      ok = bench.run(beats, refs, 0.9, 0.8, error);
    }
    if (ok) {
      for (int bank = 0; bank < 2; bank++) {
        sets[bank] = variant[bank == 0 ? 2 : 1];
        built[bank] = tables[bank == 0 ? 2 : 1];
      }
    }
    report("rule lists and bounds of each bank, across a swap", ok, error);
  }

  // Entries outside their class's ID or length range load nothing, and the walk
  // still follows the link of a bucket that holds only such entries
  {
    thr::RuleSet set = group_rule_set(bench, true);
    std::vector<uint8_t> stem = random_bytes(bench, 12);
    stem.resize(16, 0);
    for (int member = 0; member < 7; member++) {
      std::vector<uint8_t> bytes = stem;
      int length = bench.uniform(17, kMaxString);
      while ((int)bytes.size() < length) bytes.push_back(bench.uniform(0, 255));
      set.strings.push_back({bytes, (uint32_t)bench.uniform(0, 100), 16383});
    }
    thr::BuiltTables tables;
    std::set<uint32_t> removed;
    std::vector<Hidden> hidden;
    std::set<std::vector<uint8_t>> windows[3];
    std::array<int, 5> reasons{};
    ok = build(bench, set, tables, error) &&
         hide_chain_heads(tables.image, removed, hidden, windows, reasons, error) &&
         bench.load_bank(0, tables.image, error) && refs[0].load(set, tables, error, removed);
    uint64_t wanted = 0;
    if (ok) {
      // Mix candidates that would hit a hidden entry with members of the same groups
      std::vector<Beat> beats;
      for (int packet = 0; packet < 60; packet++) {
        std::vector<Candidate> cands;
        int start = bench.uniform(-20, 100);
        for (int count = 0; count < 24; count++) {
          Candidate cand;
          cand.bank = 0;
          cand.start = start;
          start += bench.uniform(1, 40);
          if (bench.chance(0.5)) {
            const Hidden& item = hidden[bench.uniform(0, hidden.size() - 1)];
            cand.cls = item.cls;
            cand.bytes = item.bytes;
          } else {
            cand.cls = bench.uniform(0, 2);
            auto window = windows[cand.cls].begin();
            std::advance(window, bench.uniform(0, windows[cand.cls].size() - 1));
            cand.bytes = random_bytes(bench, kMaxString);
            std::copy(window->begin(), window->end(), cand.bytes.begin());
            auto group = refs[0].groups[cand.cls].find(*window);
            if (group != refs[0].groups[cand.cls].end()) {
              const auto& bytes = group->second[bench.uniform(0, group->second.size() - 1)].bytes;
              std::copy(bytes.begin(), bytes.end(), cand.bytes.begin());
            }
            wanted += refs[0].expect(cand).size();
          }
          cands.push_back(cand);
        }
        for (size_t next = 0; next < cands.size();) {
          Beat beat;
          beat.pkt_num = pkt_num;
          for (int lane = 0; lane < kLanes && next < cands.size(); lane++) {
            beat.valid[lane] = true;
            beat.cands[lane] = cands[next++];
          }
          beats.push_back(beat);
        }
        end_packet(beats, pkt_num);
      }
      Bench::RunStats stats;
      ok = bench.run(beats, refs, 1.0, 0.8, error, &stats);
      printf("  %zu entries moved out of range: %d with an ID of another class, %d a short ID, %d an ID past the\n"
             "  last string, %d a length above the class range, %d a class-2 length below 16\n",
             hidden.size(), reasons[0], reasons[1], reasons[2], reasons[3], reasons[4]);
      printf("  %llu events, %llu of them from the groups behind them\n", (unsigned long long)stats.events,
             (unsigned long long)wanted);
      if (ok && wanted == 0) ok = false, error = "no string past a bucket of hidden entries";
      if (ok && reasons[4] == 0) ok = false, error = "no class-2 entry below 16 bytes";
    }
    report("entries outside their class's ranges", ok, error);
  }

  // Nine-bucket chain: the ninth bucket is not read and the chain error pulses
  {
    thr::RuleSet set = group_rule_set(bench, true);
    thr::BuiltTables chain;
    ok = build(bench, set, chain, error);
    std::vector<uint8_t> window;
    if (ok) {
      window = longest_group(set, chain, error);
      uint32_t extra_id = 2 * kBuild.class_strings + kBuild.class_strings - 1;
      ok = !window.empty() && extend_chain(chain.image, window, extra_id, error) &&
           bench.load_bank(0, chain.image, error);
    }
    if (ok) ok = refs[0].load(set, chain, error);
    if (ok) {
      bench.clear_chain_errors();
      auto beats = class2_packets(bench, 0, 20, pkt_num, [&](Candidate& cand, int lane) {
        std::copy(window.begin(), window.end(), cand.bytes.begin());
        if (lane == 1) {
          for (int byte = 16; byte < 20; byte++) cand.bytes[byte] = 0x5a;
        } else {
          const auto& members = refs[0].groups[2].at(window);
          const auto& bytes = members[bench.uniform(0, members.size() - 1)].bytes;
          std::copy(bytes.begin(), bytes.end(), cand.bytes.begin());
        }
      });
      ok = bench.run(beats, refs, 1.0, 0.7, error);
      printf("  %llu chain error pulses\n", (unsigned long long)bench.chain_errors());
      if (ok && bench.chain_errors() == 0) ok = false, error = "chain error never pulsed";
    }
    report("chain longer than eight buckets", ok, error);
  }

  // Chain broken in its fourth bucket: the strings after it are not found
  {
    thr::RuleSet set = group_rule_set(bench, true);
    thr::BuiltTables chain;
    ok = build(bench, set, chain, error);
    std::vector<uint8_t> window;
    std::set<uint32_t> removed;
    Reference full;
    if (ok) {
      window = longest_group(set, chain, error);
      ok = !window.empty() && full.load(set, chain, error) && break_chain(chain.image, window, 3, removed, error) &&
           bench.load_bank(1, chain.image, error) && refs[1].load(set, chain, error, removed);
    }
    if (ok) {
      const auto& members = full.groups[2].at(window);
      auto beats = class2_packets(bench, 1, 40, pkt_num, [&](Candidate& cand, int) {
        const auto& bytes = members[bench.uniform(0, members.size() - 1)].bytes;
        std::copy(bytes.begin(), bytes.end(), cand.bytes.begin());
      });
      Bench::RunStats stats;
      ok = bench.run(beats, refs, 1.0, 0.7, error, &stats);
      printf("  %zu strings past the gap, %llu events\n", removed.size(), (unsigned long long)stats.events);
    }
    report("chain walk stops at a bucket without the window", ok, error);
  }

  // Throughput with every offset hitting in every class
  const double budget = 27.0;
  const int beat_cands = 3 * kBuild.beat_bytes;
  for (int group : {1, 2, 4}) {
    thr::RuleSet set = all_a_rule_set(group);
    thr::BuiltTables tables;
    ok = build(bench, set, tables, error) && bench.load_bank(0, tables.image, error);
    Bench::RunStats stats;
    if (ok) ok = refs[0].load(set, tables, error);
    if (ok) {
      auto beats = every_offset(bench, 0, 4, 1500, true, pkt_num);
      ok = bench.run(beats, refs, 1.0, 1.0, error, &stats);
    }
    double per_beat = 0;
    if (ok) {
      per_beat = double(stats.last - stats.first + 1) / (double(stats.candidates) / beat_cands);
      printf("  all 'A', groups of %d: %llu candidates, %llu events, %.2f cycles per %d-byte beat (budget %.0f)\n",
             group, (unsigned long long)stats.candidates, (unsigned long long)stats.events, per_beat,
             kBuild.beat_bytes, budget);
      if (per_beat > budget) ok = false, error = "throughput below 4% of line rate";
    }
    report("every offset hits, groups of " + std::to_string(group), ok, error);
  }

  // Groups of five in one bucket: one read a candidate, whether one member or
  // all five confirm. A class-2 group of 32 walks seven buckets a candidate,
  // and since a queue beat leaves only when every lane has taken its
  // candidate, each dispatch beat costs its slowest lane. That case misses
  // the budget and is checked against its expected cost.
  struct Case {
    const char* name;
    thr::RuleSet set;
    int class2_reads;
    bool in_budget;
  };
  std::vector<Case> cases = {
      {"groups of five, one member confirming", all_a_five_set(false), 1, true},
      {"nested groups of five", all_a_five_set(true), 1, true},
      {"class-2 group of 32", all_a_long_set(32), 7, false},
  };
  for (Case& item : cases) {
    thr::BuiltTables tables;
    ok = build(bench, item.set, tables, error) && bench.load_bank(0, tables.image, error);
    Bench::RunStats stats;
    double expected = 0;
    if (ok) ok = refs[0].load(item.set, tables, error);
    if (ok) {
      auto beats = every_offset(bench, 0, 4, 1500, true, pkt_num);

      // Cost each dispatch beat at its slowest lane
      double cycles = 0, candidates = 0;
      for (const Beat& beat : beats) {
        if (beat.is_end) continue;
        int cost = 1;
        for (int lane = 0; lane < kLanes; lane++) {
          if (!beat.valid[lane]) continue;
          candidates++;
          if (beat.cands[lane].cls == 2) cost = std::max(cost, item.class2_reads);
        }
        cycles += cost;
      }
      expected = cycles / (candidates / beat_cands);
      ok = bench.run(beats, refs, 1.0, 1.0, error, &stats);
    }
    if (ok) {
      double per_beat = double(stats.last - stats.first + 1) / (double(stats.candidates) / beat_cands);
      printf("  all 'A', %s: %llu candidates, %llu events, %.2f cycles per %d-byte beat (expected %.2f, budget %.0f%s)\n",
             item.name, (unsigned long long)stats.candidates, (unsigned long long)stats.events, per_beat,
             kBuild.beat_bytes, expected, budget, item.in_budget ? "" : ", known miss");
      if (per_beat > 1.02 * expected + 0.5) ok = false, error = "slower than the expected cost";
      if (item.in_budget && per_beat > budget) ok = false, error = "throughput below 4% of line rate";
    }
    report(std::string("every offset hits, ") + item.name, ok, error);
  }

  // Every Bloom bit set: every offset is a false candidate against full tables
  {
    thr::RuleSet set = thr::full_rule_set(kBuild, bench.rng());
    thr::BuiltTables tables;
    ok = build(bench, set, tables, error) && bench.load_bank(1, tables.image, error);
    Bench::RunStats stats;
    if (ok) ok = refs[1].load(set, tables, error);
    if (ok) {
      auto beats = every_offset(bench, 1, 4, 1500, false, pkt_num);
      ok = bench.run(beats, refs, 1.0, 1.0, error, &stats);
    }
    if (ok) {
      double per_beat = double(stats.last - stats.first + 1) / (double(stats.candidates) / beat_cands);
      printf("  every Bloom bit set, random payload: %llu candidates, %.2f cycles per %d-byte beat (budget %.0f)\n",
             (unsigned long long)stats.candidates, per_beat, kBuild.beat_bytes, budget);
      if (per_beat > budget) ok = false, error = "throughput below 4% of line rate";
    }
    report("every offset a false candidate, full tables", ok, error);
  }

  report("bank checked on event transfers", bench.bank_checks() > 0,
         std::to_string(bench.bank_checks()) + " transfers");

  // Close the first bench ahead of the resets' own, because Verilator keeps one current
  // context a thread
  first.reset();
  run_resets(argc, argv, seed * 100 + 1, 100, report);
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
