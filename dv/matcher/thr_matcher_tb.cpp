// Window matcher unit testbench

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

#include "Vthr_matcher.h"
#include "thr_bench.h"
#include "thr_build.h"
#include "thr_table_builder.h"
#include "thr_tables.h"
#include "verilated.h"

namespace {

using thr::get_bits;
using thr::put_bits;

const thr::Build kBuild = thr::Build::selected();

// Build constants in the widths the RTL packs
const int B = kBuild.beat_bytes;
const int kLanes = kBuild.lanes;
const int kEntryW = kBuild.small ? 7 : 9;
const int kCountW = kBuild.small ? 5 : 6;
const int kStringIdW = kBuild.small ? 10 : 12;
const int kShortSlots = kBuild.small ? 4 : 8;
const int kCandCountW = kBuild.small ? 2 : 3;
const int kListW = kBuild.small ? 11 : 13;
const int kCacheEntries = kBuild.cache_entries;
const int kHashW = kBuild.bloom_hash_w;
const int kWindow[3] = {4, 8, 16};
const int kSeedBase[3] = {0, 32, 96};
const int kVecBase[3] = {0, 3, 10};
const int kVecBits[3] = {3, 7, 48};
const int kVecFirst[3] = {-6, -14, -63};
const int kTailBytes = 63;
const int kHitVecW = 58;
const int kCandW = 584;
const int kDescW = 60 + kEntryW;
const int kPayloadW = 3 + kCountW + 8 * B;
const int kTailRecW = 600;
const int kTableReqW = 32 * thr::kTableWords + 26;
const uint64_t kWatchdog = 200000;

// Byte fields of wide signals
void put_bytes(uint32_t* words, int lsb, const std::vector<uint8_t>& bytes) {
  for (size_t i = 0; i < bytes.size(); i++) put_bits(words, lsb + 8 * (int)i, 8, bytes[i]);
}

std::vector<uint8_t> get_bytes(const uint32_t* words, int lsb, int count) {
  std::vector<uint8_t> bytes(count);
  for (int i = 0; i < count; i++) bytes[i] = (uint8_t)get_bits(words, lsb + 8 * i, 8);
  return bytes;
}

// Tail record as the cache holds it
struct TailRec {
  uint32_t vec_gen = 0;
  uint64_t hit_vec = 0;
  int len = 0;
  std::vector<uint8_t> tail = std::vector<uint8_t>(kTailBytes, 0);  // byte i is position i - 63

  bool operator==(const TailRec& other) const {
    return vec_gen == other.vec_gen && hit_vec == other.hit_vec && len == other.len && tail == other.tail;
  }
};

void pack_tail(uint32_t* words, int lsb, const TailRec& rec) {
  put_bytes(words, lsb, rec.tail);
  put_bits(words, lsb + 504, 6, rec.len);
  put_bits(words, lsb + 510, kHitVecW, rec.hit_vec);
  put_bits(words, lsb + 568, 32, rec.vec_gen);
}

TailRec unpack_tail(const uint32_t* words, int lsb) {
  TailRec rec;
  rec.tail = get_bytes(words, lsb, kTailBytes);
  rec.len = (int)get_bits(words, lsb + 504, 6);
  rec.hit_vec = get_bits(words, lsb + 510, kHitVecW);
  rec.vec_gen = (uint32_t)get_bits(words, lsb + 568, 32);
  return rec;
}

std::string describe_tail(const TailRec& rec) {
  char text[128];
  snprintf(text, sizeof text, "len %d gen %u vec %014llx", rec.len, rec.vec_gen,
           (unsigned long long)rec.hit_vec);
  return text;
}

// Matcher tables of one bank, kept by the testbench
struct Bank {
  std::vector<uint32_t> seeds = std::vector<uint32_t>(896, 0);
  std::vector<uint32_t> bloom[3][4];
  uint32_t short_w0[64] = {};
  uint32_t short_w1[64] = {};
  uint32_t short_w2[64] = {};

  Bank() {
    for (auto& cls : bloom)
      for (auto& table : cls) table.assign(kBuild.bloom_words(), 0);
  }

  uint32_t hash(int cls, int h, const uint8_t* window) const {
    uint32_t value = 0;
    for (int j = 0; j < kWindow[cls]; j++)
      for (int b = 0; b < 8; b++)
        if ((window[j] >> b) & 1) value ^= seeds[h * 224 + kSeedBase[cls] + 8 * j + b];
    return value;
  }

  bool hit(int cls, const uint8_t* window) const {
    for (int h = 0; h < 4; h++) {
      uint32_t value = hash(cls, h, window);
      if (!((bloom[cls][h][value / 32] >> (value % 32)) & 1)) return false;
    }
    return true;
  }
};

// Short event: string ID, end position, rule-list pointer and word count
using ShortEvent = std::tuple<int, int, int, int>;

// Rule list of a short entry as the matcher keeps it, the pointer cut to the rule-list width
std::pair<int, int> short_list(uint32_t w2) {
  return {(int)(w2 & (kBuild.rule_list_words - 1)), (int)((w2 >> 16) & 0x1fff)};
}

// One packet and what the matcher must produce for it
struct Candidate {
  int cls;
  int start;
  int valid;
  std::vector<uint8_t> bytes;
  uint32_t gen;
  bool operator<(const Candidate& other) const {
    return std::tie(cls, start, valid, bytes, gen) < std::tie(other.cls, other.start, other.valid, other.bytes, other.gen);
  }
  bool operator==(const Candidate& other) const { return !(*this < other) && !(other < *this); }
};

struct Packet {
  uint16_t pkt_num = 0;
  uint32_t gen = 0;
  int entry = 0;
  bool has_context = false;
  bool carry = false;
  bool advance = false;
  bool mac_error = false;
  bool truncated = false;
  bool inspect = true;
  uint8_t parse_flags = 0;
  uint8_t flow_flags = 0;
  bool split_last = false;
  std::vector<uint8_t> payload;

  std::set<ShortEvent> short_expected;
  std::vector<Candidate> cand_expected;
  bool writes = false;
  TailRec write_expected;

  std::set<ShortEvent> short_got;
  std::vector<Candidate> cand_got;
  bool short_end = false;
  bool cand_end = false;
  bool order_seen[3] = {false, false, false};
  int order_last[3] = {0, 0, 0};
  bool started = false;
  uint64_t sent_cycle = 0;
};

// What the traffic of a test exercised
struct Coverage {
  uint64_t carried = 0;
  uint64_t rebuilt = 0;
  uint64_t vector_cands = 0;
  uint64_t straddling = 0;
  uint64_t short_events = 0;
  uint64_t short_transfers = 0;
  uint64_t shared_ends = 0;
  uint64_t writes = 0;
  uint64_t releases = 0;
  uint64_t raced_reads = 0;
  uint64_t ack_wait[3] = {0, 0, 0};
};
Coverage coverage;

uint64_t vec_start_ok(int bit, int tail_len) {
  int cls = bit < 3 ? 0 : bit < 10 ? 1 : 2;
  int start = kVecFirst[cls] + bit - kVecBase[cls];
  return start >= -tail_len;
}

// Reference behaviour of one packet over the testbench's own tail state
void expect_packet(Packet& pkt, const Bank& bank, std::vector<TailRec>& tails) {
  TailRec old = pkt.carry ? tails[pkt.entry] : TailRec();
  if (!pkt.carry) old.vec_gen = pkt.gen;
  int t = pkt.carry ? old.len : 0;
  int n = (int)pkt.payload.size();

  // Stream from -t to n - 1
  std::vector<uint8_t> stream(old.tail.end() - t, old.tail.end());
  stream.insert(stream.end(), pkt.payload.begin(), pkt.payload.end());
  auto at = [&](int pos) { return stream[pos + t]; };

  // Short strings: first hit at or after LO, reported when at or below HI
  for (int e = 0; e < kBuild.short_entries; e++) {
    uint32_t w0 = bank.short_w0[e], w1 = bank.short_w1[e];
    auto [pointer, count] = short_list(bank.short_w2[e]);
    int len = (w0 >> 24) & 3;
    int lo = w1 & 0x3fff, hi = (w1 >> 16) & 0x3fff;
    if (len == 0) continue;
    for (int end = std::max(0, lo); end < n; end++) {
      if (end - len + 1 < -t) continue;
      bool match = true;
      for (int j = 0; j < len; j++) match &= at(end - len + 1 + j) == ((w0 >> (8 * j)) & 0xff);
      if (match) {
        if (end <= hi) pkt.short_expected.insert({kBuild.short_id_base() + e, end, pointer, count});
        break;
      }
    }
  }

  // Candidate bytes and count up to the payload end
  auto make = [&](int cls, int start) {
    Candidate cand{cls, start, std::min(64, n - start), std::vector<uint8_t>(64, 0), pkt.gen};
    for (int j = 0; j < cand.valid; j++) cand.bytes[j] = at(start + j);
    return cand;
  };

  // Carried vector, looked up again when its generation is stale
  uint64_t vec = 0;
  if (pkt.carry) {
    coverage.carried++;
    coverage.rebuilt += old.vec_gen != pkt.gen;
    if (old.vec_gen == pkt.gen) {
      vec = old.hit_vec;
    } else {
      for (int cls = 0; cls < 3; cls++)
        for (int i = 0; i < kVecBits[cls]; i++) {
          int start = kVecFirst[cls] + i;
          if (start >= -t && bank.hit(cls, &stream[start + t])) vec |= 1ull << (kVecBase[cls] + i);
        }
    }
    for (int bit = 0; bit < kHitVecW; bit++)
      if (!vec_start_ok(bit, t)) vec &= ~(1ull << bit);
  }
  // A packet without payload bytes raises no vector window, since every string wholly in
  // the tail was found in the segment that carried it
  for (int bit = 0; bit < kHitVecW && n > 0; bit++) {
    if (!((vec >> bit) & 1)) continue;
    int cls = bit < 3 ? 0 : bit < 10 ? 1 : 2;
    pkt.cand_expected.push_back(make(cls, kVecFirst[cls] + bit - kVecBase[cls]));
    coverage.vector_cands++;
  }

  // Windows ending in the payload
  uint64_t own = 0;
  for (int cls = 0; cls < 3; cls++) {
    int w = kWindow[cls];
    for (int end = 0; end < n; end++) {
      int start = end - w + 1;
      if (start < -t || !bank.hit(cls, &stream[start + t])) continue;
      pkt.cand_expected.push_back(make(cls, start));
      coverage.straddling += start < 0;
      int rel = start - n;
      if (rel >= kVecFirst[cls] && rel < kVecFirst[cls] + kVecBits[cls])
        own |= 1ull << (kVecBase[cls] + rel - kVecFirst[cls]);
    }
  }
  std::sort(pkt.cand_expected.begin(), pkt.cand_expected.end());
  coverage.short_events += pkt.short_expected.size();

  // New tail: last min(63, t + n) bytes, shifted vector with the packet's own hits
  pkt.writes = pkt.has_context && pkt.advance && !pkt.mac_error && !pkt.truncated;
  coverage.releases += pkt.has_context;
  if (pkt.writes) {
    TailRec rec;
    rec.len = std::min(kTailBytes, t + n);
    for (int i = 0; i < rec.len; i++) rec.tail[kTailBytes - rec.len + i] = stream[stream.size() - rec.len + i];
    uint64_t shifted = 0;
    for (int bit = 0; bit < kHitVecW; bit++) {
      if (!((vec >> bit) & 1)) continue;
      int cls = bit < 3 ? 0 : bit < 10 ? 1 : 2;
      int rel = kVecFirst[cls] + bit - kVecBase[cls] - n;
      if (rel >= kVecFirst[cls]) shifted |= 1ull << (kVecBase[cls] + rel - kVecFirst[cls]);
    }
    rec.hit_vec = shifted | own;
    rec.vec_gen = pkt.gen;
    pkt.write_expected = rec;
    coverage.writes++;
    tails[pkt.entry] = rec;
  }
}

// Readiness of a port, in percent
struct Pace {
  int percent = 100;
  bool draw(std::mt19937_64& rng) const { return (int)(rng() % 100) < percent; }
};

struct TableWrite {
  bool write;
  int bank;
  thr::TableEntry entry;
};

class Bench {
 public:
  explicit Bench(uint64_t seed, int reset_seed = 0) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    if (reset_seed != 0) context_->randSeed(reset_seed);
    dut_ = std::make_unique<Vthr_matcher>(context_.get());
    tails_dut_.resize(kCacheEntries);
    tails_ref_.resize(kCacheEntries);
  }

  std::mt19937_64& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }

  // Fill the tail array, a quarter of the records in the current generation unless told
  void scramble_tails(uint32_t gen, int current_percent = 25, bool vectors = true) {
    for (int e = 0; e < kCacheEntries; e++) {
      TailRec rec;
      rec.len = rng_() % 64;
      for (int i = kTailBytes - rec.len; i < kTailBytes; i++) rec.tail[i] = rng_();
      rec.hit_vec = vectors ? rng_() & ((1ull << kHitVecW) - 1) : 0;
      rec.vec_gen = ((int)(rng_() % 100) < current_percent) ? gen : (uint32_t)rng_();
      // Bytes beyond the length are left random in the array, never in the reference
      TailRec stored = rec;
      for (int i = 0; i < kTailBytes - rec.len; i++) stored.tail[i] = rng_();
      tails_dut_[e] = stored;
      tails_ref_[e] = rec;
    }
  }

  void reset() {
    dut_->i_rst_n = 0;
    for (int i = 0; i < 4; i++) tick();
    dut_->i_rst_n = 1;
  }

  // Hold reset for exactly one cycle with random values on every input. The table command
  // driven in reset may write an entry of the spare bank, so that entry is written back
  // from the testbench's bank and read again.
  void reset_once(int spare_bank) {
    resets++;
    resets_in_traffic += !idle();
    drop_traffic();

    Vthr_matcher& d = *dut_;
    d.i_rst_n = 0;
    d.i_desc_valid = rng_() & 1;
    random_bits(&d.i_desc[0], kDescW);
    d.i_payload_valid = rng_() & 1;
    random_bits(&d.i_payload[0], kPayloadW);
    d.i_tail_read_ready = rng_() & 1;
    d.i_tail_rsp_valid = rng_() & 1;
    random_bits(&d.i_tail_rsp[0], kTailRecW);
    d.i_tail_write_ready = rng_() & 1;
    d.i_short_ready = rng_() & 1;
    d.i_cand_ready = rng_() & 1;

    thr::TableEntry target = random_entry();
    uint32_t* w = &d.i_table_req[0];
    random_bits(w, kTableReqW);
    put_bits(w, 32 * thr::kTableWords, 16, target.index);
    put_bits(w, 32 * thr::kTableWords + 16, 8, target.table);
    put_bits(w, 32 * thr::kTableWords + 24, 1, spare_bank);
    d.i_table_req_valid = rng_() & 1;

    d.i_clk = 0;
    d.eval();
    d.i_clk = 1;
    d.eval();
    context_->timeInc(1);
    cycle_++;
    d.i_rst_n = 1;
    d.i_desc_valid = 0;
    d.i_payload_valid = 0;
    d.i_tail_rsp_valid = 0;
    d.i_table_req_valid = 0;

    table_queue_.push_back({true, spare_bank, model_entry(spare_bank, target.table, target.index)});
    table_queue_.push_back({false, spare_bank, read_entry(spare_bank, target.table, target.index)});
    force_valid_ = true;
  }

  // Write entries of a bank again with the words the testbench holds for them, and read
  // each back afterwards
  void queue_rewrites(int bank, int count) {
    std::vector<thr::TableEntry> entries;
    for (int i = 0; i < count; i++) {
      thr::TableEntry entry = random_entry();
      entries.push_back(entry);
      table_queue_.push_back({true, bank, model_entry(bank, entry.table, entry.index)});
    }
    for (const thr::TableEntry& entry : entries)
      table_queue_.push_back({false, bank, read_entry(bank, entry.table, entry.index)});
  }

  // Start the counts of checks and failures again for the next phase of a test
  void begin_phase() {
    failures_ = 0;
    checks_ = 0;
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && !idle(); i++) tick();
  }

  // Queue a bank's matcher tables
  void queue_tables(int bank, const thr::TableImage& image) {
    for (const thr::TableEntry& entry : image) {
      uint8_t id = entry.table;
      if (id == thr::kTableH3Seed) banks_[bank].seeds[entry.index] = entry.words[0];
      else if (id == thr::kTableShort) {
        banks_[bank].short_w0[entry.index] = entry.words[0];
        banks_[bank].short_w1[entry.index] = entry.words[1];
        banks_[bank].short_w2[entry.index] = entry.words[2];
      } else if (id >= 0x20 && id < 0x2c) {
        banks_[bank].bloom[(id - 0x20) / 4][(id - 0x20) % 4][entry.index] = entry.words[0];
      } else continue;
      table_queue_.push_back({true, bank, entry});
    }
  }

  // Read some entries back after they are written
  void queue_readback(int bank, int count) {
    for (int i = 0; i < count; i++) {
      thr::TableEntry entry{};
      int pick = rng_() % 3;
      if (pick == 0) {
        entry.table = thr::kTableH3Seed;
        entry.index = rng_() % 896;
        entry.words[0] = banks_[bank].seeds[entry.index];
      } else if (pick == 1) {
        entry = short_entry(bank, rng_() % kBuild.short_entries);
      } else {
        int table = rng_() % 12;
        entry.table = 0x20 + table;
        entry.index = rng_() % kBuild.bloom_words();
        entry.words[0] = banks_[bank].bloom[table / 4][table % 4][entry.index];
      }
      table_queue_.push_back({false, bank, entry});
    }
  }

  // Read every short entry of a bank back
  void queue_short_readback(int bank) {
    for (int index = 0; index < kBuild.short_entries; index++) table_queue_.push_back({false, bank, short_entry(bank, index)});
  }

  // Short entry as a read returns it, the pointer cut to the rule-list width
  thr::TableEntry short_entry(int bank, int index) const {
    thr::TableEntry entry{};
    entry.table = thr::kTableShort;
    entry.index = index;
    entry.words[0] = banks_[bank].short_w0[index];
    entry.words[1] = banks_[bank].short_w1[index];
    auto [pointer, count] = short_list(banks_[bank].short_w2[index]);
    entry.words[2] = (uint32_t)pointer | (uint32_t)count << 16;
    return entry;
  }

  // Entry as written to a bank, or as a read returns it
  thr::TableEntry model_entry(int bank, uint8_t table, uint32_t index) const {
    thr::TableEntry entry{};
    entry.table = table;
    entry.index = index;
    const Bank& held = banks_[bank];
    if (table == thr::kTableH3Seed) {
      entry.words[0] = held.seeds[index];
    } else if (table == thr::kTableShort) {
      entry.words[0] = held.short_w0[index];
      entry.words[1] = held.short_w1[index];
      entry.words[2] = held.short_w2[index];
    } else {
      entry.words[0] = held.bloom[(table - 0x20) / 4][(table - 0x20) % 4][index];
    }
    return entry;
  }

  thr::TableEntry read_entry(int bank, uint8_t table, uint32_t index) const {
    return table == thr::kTableShort ? short_entry(bank, index) : model_entry(bank, table, index);
  }

  // Seed, short or Bloom entry at random, with random words
  thr::TableEntry random_entry() {
    thr::TableEntry entry{};
    int pick = rng_() % 3;
    if (pick == 0) {
      entry.table = thr::kTableH3Seed;
      entry.index = rng_() % 896;
    } else if (pick == 1) {
      entry.table = thr::kTableShort;
      entry.index = rng_() % kBuild.short_entries;
    } else {
      entry.table = 0x20 + rng_() % 12;
      entry.index = rng_() % kBuild.bloom_words();
    }
    for (uint32_t& word : entry.words) word = rng_();
    return entry;
  }

  const Bank& bank(int index) const { return banks_[index]; }

  // Add a packet and its expected results
  void send(Packet pkt) {
    pkt.pkt_num = next_pkt_num_++;
    expect_packet(pkt, banks_[pkt.gen & 1], tails_ref_);
    packets_.push_back(pkt);
    Packet& stored = packets_.back();
    desc_queue_.push_back(packets_.size() - 1);
    size_t beats = std::max<size_t>(1, (stored.payload.size() + B - 1) / B);
    if (stored.split_last && !stored.payload.empty() && stored.payload.size() % B == 0) beats++;
    for (size_t k = 0; k < beats; k++) beat_queue_.push_back({packets_.size() - 1, k, k + 1 == beats});
    if (stored.has_context) releases_expected_.push_back(packets_.size() - 1);
    if (stored.carry) reads_expected_.push_back(packets_.size() - 1);
  }

  bool bank_busy(int bank) const {
    for (size_t i = first_open_; i < packets_.size(); i++)
      if ((packets_[i].gen & 1) == (uint32_t)bank && !(packets_[i].short_end && packets_[i].cand_end)) return true;
    return false;
  }

  bool idle() const {
    return table_queue_.empty() && !table_busy_ && first_open_ == packets_.size() &&
           release_checked_ == releases_expected_.size();
  }

  // Run until everything queued is done
  void drain(uint64_t limit = kWatchdog) {
    if (hung_) return;
    uint64_t last_progress = cycle_;
    size_t progress = 0;
    while (!idle()) {
      size_t now = first_open_ + release_checked_ + table_done_;
      if (now != progress) {
        progress = now;
        last_progress = cycle_;
      }
      if (cycle_ - last_progress > limit) {
        fail("watchdog: no progress for " + std::to_string(limit) + " cycles");
        hung_ = true;
        return;
      }
      tick();
    }

    // Let the registered event counts settle, then compare them with the events taken
    tick();
    tick();
    checks_++;
    if (short_counted_ != short_taken_)
      fail("short-event count " + std::to_string(short_counted_) + ", events sent " + std::to_string(short_taken_));
    for (int cls = 0; cls < 3; cls++) {
      checks_++;
      if (cand_counted_[cls] != cand_class[cls])
        fail("class " + std::to_string(cls) + " candidate count " + std::to_string(cand_counted_[cls]) +
             ", candidates sent " + std::to_string(cand_class[cls]));
    }
  }

  void fail(const std::string& text) {
    if (failures_ < 20) printf("  FAIL: %s\n", text.c_str());
    failures_++;
  }

  int failures() const { return failures_; }
  int checks() const { return checks_; }
  bool hung() const { return hung_; }

  Pace desc_pace, payload_pace, short_pace, cand_pace, read_pace, write_pace;
  int rsp_latency_max = 6;
  int rsp_latency_fixed = 0;

  // Counters for the measurements
  uint64_t payload_beats = 0;
  uint64_t first_beat_cycle = 0;
  uint64_t last_beat_cycle = 0;
  uint64_t cand_class[3] = {0, 0, 0};
  uint64_t offsets_class[3] = {0, 0, 0};
  uint64_t short_events_bank[2] = {0, 0};
  uint64_t short_lists_nonzero = 0;
  uint64_t table_reads = 0;
  int resets = 0;
  int resets_in_traffic = 0;
  int first_descs = 0;
  int first_beats = 0;

 private:
  uint64_t short_counted_ = 0;
  uint64_t short_taken_ = 0;
  uint64_t cand_counted_[3] = {0, 0, 0};

 public:

  double beat_span() const { return (double)(last_beat_cycle - first_beat_cycle + 1); }

 private:
  struct BeatRef {
    size_t packet;
    size_t index;
    bool last;
  };

  void tick() {
    drive();
    dut_->i_clk = 0;
    dut_->eval();
    if (force_valid_) {
      first_descs += dut_->i_desc_valid && dut_->o_desc_ready;
      first_beats += dut_->i_payload_valid && dut_->o_payload_ready;
      force_valid_ = false;
    }
    sample();
    dut_->i_clk = 1;
    dut_->eval();
    context_->timeInc(1);
    cycle_++;
  }

  // Present this cycle's inputs
  void drive() {
    Vthr_matcher& d = *dut_;

    // Descriptor
    d.i_desc_valid = 0;
    if (!desc_queue_.empty() && (desc_held_ || force_valid_ || desc_pace.draw(rng_))) {
      const Packet& pkt = packets_[desc_queue_.front()];
      uint32_t* w = &d.i_desc[0];
      int e = kEntryW;
      put_bits(w, 0, 1, pkt.advance);
      put_bits(w, 1, 1, pkt.carry);
      put_bits(w, 2, e, pkt.entry);
      put_bits(w, 2 + e, 1, pkt.has_context);
      put_bits(w, 3 + e, 4, pkt.flow_flags);
      put_bits(w, 7 + e, 4, pkt.parse_flags);
      put_bits(w, 11 + e, 1, pkt.inspect);
      put_bits(w, 12 + e, 32, pkt.gen);
      put_bits(w, 44 + e, 16, pkt.pkt_num);
      d.i_desc_valid = 1;
    }

    // Payload beat
    d.i_payload_valid = 0;
    if (!beat_queue_.empty() && (payload_held_ || force_valid_ || payload_pace.draw(rng_))) {
      const BeatRef& ref = beat_queue_.front();
      const Packet& pkt = packets_[ref.packet];
      uint32_t* w = &d.i_payload[0];
      size_t from = ref.index * B;
      size_t count = from < pkt.payload.size() ? std::min<size_t>(B, pkt.payload.size() - from) : 0;
      for (int i = 0; i < B; i++) put_bits(w, 3 + kCountW + 8 * i, 8, i < (int)count ? pkt.payload[from + i] : (pkt.pkt_num * 31 + i * 7) & 0xff);
      put_bits(w, 3, kCountW, count);
      put_bits(w, 2, 1, ref.last);
      put_bits(w, 1, 1, ref.last && pkt.mac_error);
      put_bits(w, 0, 1, ref.last && pkt.truncated);
      d.i_payload_valid = 1;
    }

    // Tail array ports
    d.i_tail_read_ready = read_pace.draw(rng_);
    d.i_tail_write_ready = write_pace.draw(rng_);
    d.i_tail_rsp_valid = 0;
    if (!responses_.empty() && responses_.front().first == cycle_) {
      pack_tail(&d.i_tail_rsp[0], 0, responses_.front().second);
      d.i_tail_rsp_valid = 1;
    }

    // Sinks
    d.i_short_ready = short_pace.draw(rng_);
    d.i_cand_ready = cand_pace.draw(rng_);

    // Table bus, one command at a time
    d.i_table_req_valid = 0;
    if (!table_busy_ && !table_queue_.empty() && !bank_busy(table_queue_.front().bank)) {
      const TableWrite& cmd = table_queue_.front();
      uint32_t* w = &d.i_table_req[0];
      const int data_w = 32 * thr::kTableWords;
      for (int i = 0; i <= thr::kTableWords; i++) w[i] = 0;
      for (int i = 0; i < thr::kTableWords; i++) put_bits(w, 32 * i, 32, cmd.write ? cmd.entry.words[i] : 0);
      put_bits(w, data_w, 16, cmd.entry.index);
      put_bits(w, data_w + 16, 8, cmd.entry.table);
      put_bits(w, data_w + 24, 1, cmd.bank);
      put_bits(w, data_w + 25, 1, cmd.write);
      d.i_table_req_valid = 1;
      table_busy_ = true;
      table_wait_ = 0;
      table_cmd_ = cmd;
      table_queue_.pop_front();
    }
  }

  // Take the handshakes of this cycle
  void sample() {
    Vthr_matcher& d = *dut_;
    if (!d.i_rst_n) return;

    // Add up the event counts that the counters receive
    short_counted_ += d.o_short_count;
    for (int cls = 0; cls < 3; cls++) cand_counted_[cls] += (d.o_cand_count >> (cls * kCandCountW)) & ((1u << kCandCountW) - 1);

    if (d.i_desc_valid && d.o_desc_ready) {
      desc_queue_.pop_front();
      desc_held_ = false;
    } else {
      desc_held_ = d.i_desc_valid;
    }

    if (d.i_payload_valid && d.o_payload_ready) {
      if (payload_beats == 0) first_beat_cycle = cycle_;
      payload_beats++;
      last_beat_cycle = cycle_;
      packets_[beat_queue_.front().packet].started = true;
      while (!reads_open_.empty() && packets_[reads_open_.front()].started) reads_open_.pop_front();
      beat_queue_.pop_front();
      payload_held_ = false;
    } else {
      payload_held_ = d.i_payload_valid;
    }

    // Reads see writes taken in earlier cycles
    if (d.o_tail_read_valid && d.i_tail_read_ready) {
      int entry = (int)d.o_tail_read_entry;
      uint64_t latency = rsp_latency_fixed ? rsp_latency_fixed : 1 + rng_() % rsp_latency_max;
      uint64_t when = std::max(last_response_ + 1, cycle_ + latency);
      last_response_ = when;
      responses_.push_back({when, tails_dut_[entry]});
      if (read_checked_ >= reads_expected_.size()) {
        fail("tail read of entry " + std::to_string(entry) + " not expected");
      } else {
        size_t index = reads_expected_[read_checked_++];
        checks_++;
        if (packets_[index].entry != entry)
          fail("packet " + std::to_string(packets_[index].pkt_num) + " tail read: entry " + std::to_string(entry) +
               ", expected " + std::to_string(packets_[index].entry));
        reads_open_.push_back(index);
      }
    }
    if (!responses_.empty() && responses_.front().first == cycle_) responses_.pop_front();

    // Check that every context packet releases once, in order, and writes only when it commits
    if (d.o_tail_write_valid && d.i_tail_write_ready) {
      const uint32_t* w = &d.o_tail_write[0];
      int entry = (int)get_bits(w, 600, kEntryW);
      bool write = get_bits(w, 600 + kEntryW, 1);
      TailRec rec = unpack_tail(w, 0);
      if (release_checked_ >= releases_expected_.size()) {
        fail("release of entry " + std::to_string(entry) + " not expected");
      } else {
        const Packet& pkt = packets_[releases_expected_[release_checked_++]];
        std::string name = "packet " + std::to_string(pkt.pkt_num);
        checks_++;
        if (entry != pkt.entry)
          fail(name + " release: entry " + std::to_string(entry) + ", expected " + std::to_string(pkt.entry));
        else if (write != pkt.writes)
          fail(name + " release: write " + std::to_string(write) + ", expected " + std::to_string(pkt.writes));
        else if (write && !(rec == pkt.write_expected))
          fail(name + " tail write: " + describe_tail(rec) + ", expected " + describe_tail(pkt.write_expected));
      }
      if (write) {
        tails_dut_[entry] = rec;
        for (size_t index : reads_open_) coverage.raced_reads += packets_[index].entry == entry;
      }
    }

    if (d.o_short_valid && d.i_short_ready) take_short(&d.o_short[0]);
    if (d.o_cand_valid && d.i_cand_ready) take_cand(&d.o_cand[0]);

    if (table_busy_ && table_wait_ > 0) {
      if (d.o_table_ack) {
        table_busy_ = false;
        table_done_++;
        int kind = table_cmd_.entry.table == thr::kTableH3Seed ? 0 : table_cmd_.entry.table == thr::kTableShort ? 1 : 2;
        coverage.ack_wait[kind] = std::max<uint64_t>(coverage.ack_wait[kind], table_wait_);
        // Compare every word, which is zero beyond those the table uses
        if (!table_cmd_.write) {
          checks_++;
          table_reads++;
          for (int i = 0; i < thr::kTableWords; i++) {
            uint32_t word = (uint32_t)get_bits(&d.o_table_rdata[0], 32 * i, 32);
            if (word == table_cmd_.entry.words[i]) continue;
            char text[160];
            snprintf(text, sizeof text, "table read %#x/%u bank %d: W%d %08x, expected %08x", table_cmd_.entry.table,
                     table_cmd_.entry.index, table_cmd_.bank, i, word, table_cmd_.entry.words[i]);
            fail(text);
            break;
          }
        }
      } else if (table_wait_ > 8) {
        fail("no table acknowledge");
        table_busy_ = false;
      }
    } else if (d.o_table_ack) {
      fail(table_busy_ ? "table acknowledge in the cycle of its command" : "table acknowledge without a command");
    }
    if (table_busy_) table_wait_++;
  }

  // Forget the traffic in flight, whose results a reset discards, and queue again the
  // table command that was not acknowledged
  void drop_traffic() {
    first_open_ = packets_.size();
    desc_queue_.clear();
    beat_queue_.clear();
    desc_held_ = false;
    payload_held_ = false;
    responses_.clear();
    release_checked_ = releases_expected_.size();
    read_checked_ = reads_expected_.size();
    reads_open_.clear();
    if (table_busy_) table_queue_.push_front(table_cmd_);
    table_busy_ = false;
    short_counted_ = short_taken_;
    for (int cls = 0; cls < 3; cls++) cand_counted_[cls] = cand_class[cls];
  }

  void random_bits(uint32_t* words, int width) {
    for (int lsb = 0; lsb < width; lsb += 32) put_bits(words, lsb, std::min(32, width - lsb), rng_());
  }

  Packet* open_packet(uint16_t pkt_num, bool short_stream) {
    for (size_t i = first_open_; i < packets_.size(); i++) {
      Packet& pkt = packets_[i];
      if (short_stream ? pkt.short_end : pkt.cand_end) continue;
      if (pkt.pkt_num != pkt_num) {
        fail(std::string(short_stream ? "short" : "candidate") + " stream: packet " + std::to_string(pkt_num) +
             " before " + std::to_string(pkt.pkt_num) + " ended");
        return nullptr;
      }
      return &pkt;
    }
    fail("stream output for unknown packet " + std::to_string(pkt_num));
    return nullptr;
  }

  // The last events of a packet can share a transfer with its end marker, and then take
  // their bank from the end marker's generation
  void take_short(const uint32_t* w) {
    int event_w = kStringIdW + 14 + 13 + kListW;
    int base = kShortSlots * event_w + kShortSlots;
    bool is_end = get_bits(w, base + 59, 1);
    int bank = is_end ? get_bits(w, base + 10, 1) : get_bits(w, base + 58, 1);
    uint16_t pkt_num = get_bits(w, base + 42, 16);
    Packet* pkt = open_packet(is_end ? pkt_num : short_open_num(), true);
    if (!pkt) return;
    checks_++;
    int events = 0;
    for (int k = 0; k < kShortSlots; k++) {
      if (!get_bits(w, kShortSlots * event_w + k, 1)) continue;
      int at = k * event_w;
      int pointer = get_bits(w, at, kListW);
      int count = get_bits(w, at + kListW, 13);
      int pos = get_bits(w, at + kListW + 13, 14);
      int id = get_bits(w, at + kListW + 27, kStringIdW);
      if (!pkt->short_got.insert({id, pos, pointer, count}).second)
        fail("packet " + std::to_string(pkt->pkt_num) + " short event repeated");
      short_events_bank[pkt->gen & 1]++;
      short_taken_++;
      short_lists_nonzero += count != 0;
      events++;
    }
    if (!is_end && events == 0) fail("packet " + std::to_string(pkt->pkt_num) + " empty short transfer");
    if (events > 0 && bank != (int)(pkt->gen & 1))
      fail("packet " + std::to_string(pkt->pkt_num) + " short events in the wrong bank");
    coverage.short_transfers++;
    if (!is_end) return;
    if ((uint32_t)get_bits(w, base + 10, 32) != pkt->gen || get_bits(w, base + 6, 4) != pkt->parse_flags ||
        get_bits(w, base + 2, 4) != pkt->flow_flags || get_bits(w, base + 1, 1) != pkt->mac_error ||
        get_bits(w, base, 1) != pkt->truncated)
      fail("packet " + std::to_string(pkt_num) + " end marker fields");
    coverage.shared_ends += events > 0;
    pkt->short_end = true;
    finish_packets();
  }

  uint16_t short_open_num() {
    for (size_t i = first_open_; i < packets_.size(); i++)
      if (!packets_[i].short_end) return packets_[i].pkt_num;
    return 0;
  }

  void take_cand(const uint32_t* w) {
    int base = kLanes * kCandW;
    bool is_end = get_bits(w, base + kLanes + 16, 1);
    uint16_t pkt_num = get_bits(w, base + kLanes, 16);
    Packet* pkt = open_packet(pkt_num, false);
    if (!pkt) return;
    if (is_end) {
      if (get_bits(w, base, kLanes) != 0) fail("end marker with candidates");
      pkt->cand_end = true;
      finish_packets();
      return;
    }
    bool seen[3];
    int last[3];
    std::copy(pkt->order_seen, pkt->order_seen + 3, seen);
    std::copy(pkt->order_last, pkt->order_last + 3, last);
    for (int lane = 0; lane < kLanes; lane++) {
      if (!get_bits(w, base + lane, 1)) continue;
      int at = lane * kCandW;
      Candidate cand;
      cand.bytes = get_bytes(w, at, 64);
      cand.valid = get_bits(w, at + 512, 7);
      int start = get_bits(w, at + 519, 15);
      cand.start = start >= (1 << 14) ? start - (1 << 15) : start;
      cand.cls = get_bits(w, at + 534, 2);
      cand.gen = get_bits(w, at + 536, 32);
      if (get_bits(w, at + 568, 16) != pkt_num) fail("candidate packet number differs from its beat");
      if (cand.cls < 3) cand_class[cand.cls]++;
      pkt->cand_got.push_back(cand);

      // Check that a class's starts rise from one transfer to the next, because the
      // correlator keeps the first qualifying event of a string that reaches it
      if (cand.cls < 3 && pkt->order_seen[cand.cls] && cand.start <= pkt->order_last[cand.cls]) {
        fail("packet " + std::to_string(pkt_num) + ": class " + std::to_string(cand.cls) + " candidate at " +
             std::to_string(cand.start) + " after one at " + std::to_string(pkt->order_last[cand.cls]) +
             " in an earlier transfer");
      }
      if (cand.cls < 3 && (!seen[cand.cls] || cand.start > last[cand.cls])) {
        seen[cand.cls] = true;
        last[cand.cls] = cand.start;
      }
    }
    std::copy(seen, seen + 3, pkt->order_seen);
    std::copy(last, last + 3, pkt->order_last);
  }

  // Compare every packet whose two end markers have arrived
  void finish_packets() {
    while (first_open_ < packets_.size() && packets_[first_open_].short_end && packets_[first_open_].cand_end) {
      Packet& pkt = packets_[first_open_++];
      checks_++;
      if (pkt.short_got != pkt.short_expected) {
        std::string text = "packet " + std::to_string(pkt.pkt_num) + " short events: got " +
                           std::to_string(pkt.short_got.size()) + ", expected " +
                           std::to_string(pkt.short_expected.size());
        auto describe = [](const ShortEvent& event) {
          auto [id, pos, pointer, count] = event;
          return " " + std::to_string(id) + "@" + std::to_string(pos) + " list " + std::to_string(pointer) + "+" +
                 std::to_string(count);
        };
        for (const ShortEvent& event : pkt.short_expected)
          if (!pkt.short_got.count(event)) text += " missing" + describe(event);
        for (const ShortEvent& event : pkt.short_got)
          if (!pkt.short_expected.count(event)) text += " extra" + describe(event);
        fail(text);
      }
      std::sort(pkt.cand_got.begin(), pkt.cand_got.end());
      if (pkt.cand_got != pkt.cand_expected) {
        std::string text = "packet " + std::to_string(pkt.pkt_num) + " (" + std::to_string(pkt.payload.size()) +
                           " bytes, carry " + std::to_string(pkt.carry) + ") candidates: got " +
                           std::to_string(pkt.cand_got.size()) + ", expected " +
                           std::to_string(pkt.cand_expected.size());
        std::set<std::pair<int, int>> got, want;
        for (auto& c : pkt.cand_got) got.insert({c.cls, c.start});
        for (auto& c : pkt.cand_expected) want.insert({c.cls, c.start});
        for (auto& c : want)
          if (!got.count(c)) text += " missing " + std::to_string(c.first) + "@" + std::to_string(c.second);
        for (auto& c : got)
          if (!want.count(c)) text += " extra " + std::to_string(c.first) + "@" + std::to_string(c.second);
        if (got == want) text += " (same starts, bytes or counts differ)";
        fail(text);
      }
      for (int cls = 0; cls < 3; cls++)
        offsets_class[cls] += std::max<int>(0, (int)pkt.payload.size() - kWindow[cls] + 1);
      pkt.payload.clear();
      pkt.payload.shrink_to_fit();
    }
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vthr_matcher> dut_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
  int checks_ = 0;
  bool hung_ = false;

  Bank banks_[2];
  std::vector<TailRec> tails_dut_;
  std::vector<TailRec> tails_ref_;
  std::deque<Packet> packets_;
  size_t first_open_ = 0;
  uint16_t next_pkt_num_ = 0;
  std::deque<size_t> desc_queue_;
  std::deque<BeatRef> beat_queue_;
  bool desc_held_ = false;
  bool payload_held_ = false;
  bool force_valid_ = false;
  std::deque<std::pair<uint64_t, TailRec>> responses_;
  uint64_t last_response_ = 0;
  std::vector<size_t> releases_expected_;
  size_t release_checked_ = 0;
  std::vector<size_t> reads_expected_;
  size_t read_checked_ = 0;
  std::deque<size_t> reads_open_;

  std::deque<TableWrite> table_queue_;
  bool table_busy_ = false;
  int table_wait_ = 0;
  size_t table_done_ = 0;
  TableWrite table_cmd_{};
};

// Random tables with a few strings of every class
thr::RuleSet planted_rule_set(std::mt19937_64& rng, std::vector<std::vector<uint8_t>>& strings) {
  thr::RuleSet set;
  auto add = [&](int len, uint32_t lo, uint32_t hi) {
    std::vector<uint8_t> bytes(len);
    for (auto& b : bytes) b = 'a' + rng() % 4;
    set.strings.push_back({bytes, lo, hi});
    strings.push_back(bytes);
  };
  for (int i = 0; i < 6; i++) add(1 + rng() % 3, rng() % 3 == 0 ? rng() % 40 : 0, rng() % 3 == 0 ? 20 + rng() % 100 : 16383);
  for (int i = 0; i < 8; i++) add(4 + rng() % 4, 0, 16383);
  for (int i = 0; i < 8; i++) add(8 + rng() % 8, 0, 16383);
  for (int i = 0; i < 8; i++) add(16 + rng() % 49, 0, 16383);

  // Name each string in one to nine rules, so rule lists differ in pointer and count
  uint32_t rule_id = 0;
  for (size_t i = 0; i < set.strings.size(); i++)
    for (int n = 1 + rng() % 9; n > 0; n--) set.rules.push_back({rule_id++, 0, {{(uint32_t)i, 0, 16383}}});
  set.classes.push_back(thr::ClassSpec{});
  return set;
}

// Short entries written straight to a bank, with any pointer and count
thr::TableImage random_short_image(std::mt19937_64& rng) {
  thr::TableImage image;
  for (int index = 0; index < kBuild.short_entries; index++) {
    thr::TableEntry entry{};
    entry.table = thr::kTableShort;
    entry.index = index;
    int len = rng() % 4;
    for (int j = 0; j < len; j++) entry.words[0] |= (uint32_t)('a' + rng() % 4) << 8 * j;
    entry.words[0] |= (uint32_t)len << 24;
    uint32_t lo = rng() % 3 == 0 ? rng() % 60 : 0;
    uint32_t hi = rng() % 3 == 0 ? lo + rng() % 200 : 16383;
    entry.words[thr::kShortBoundsWord] = lo | hi << 16;
    entry.words[thr::kShortListWord] = (uint32_t)(rng() & 0x1fff) | (uint32_t)(rng() & 0x1fff) << 16;
    image.push_back(entry);
  }
  return image;
}

thr::TableImage make_image(const thr::RuleSet& set, std::mt19937_64& rng) {
  thr::BuiltTables built = thr::build_tables(kBuild, set, rng);
  if (!built.ok) {
    printf("table build failed: %s\n", built.error.c_str());
    exit(2);
  }
  return built.image;
}

// Build planted tables with every Bloom word set
thr::TableImage full_bloom_image(std::mt19937_64& rng) {
  std::vector<std::vector<uint8_t>> strings;
  thr::TableImage image = make_image(planted_rule_set(rng, strings), rng);
  for (auto& entry : image)
    if (entry.table >= 0x20 && entry.table < 0x2c) entry.words[0] = 0xffffffffu;
  return image;
}

// Payload of random bytes from a small alphabet with strings planted in it
std::vector<uint8_t> planted_payload(std::mt19937_64& rng, int n, const std::vector<std::vector<uint8_t>>& strings) {
  std::vector<uint8_t> payload(n);
  for (auto& b : payload) b = 'a' + rng() % 5;
  if (n > 0 && !strings.empty()) {
    int plants = rng() % 4;
    for (int p = 0; p < plants; p++) {
      const auto& s = strings[rng() % strings.size()];
      int at = (int)(rng() % (n + s.size())) - (int)s.size() + 1;
      for (size_t j = 0; j < s.size(); j++)
        if (at + (int)j >= 0 && at + (int)j < n) payload[at + j] = s[j];
    }
  }
  return payload;
}

std::vector<uint8_t> random_bytes(std::mt19937_64& rng, int count) {
  std::vector<uint8_t> bytes(count);
  for (auto& b : bytes) b = rng();
  return bytes;
}

int pick_length(std::mt19937_64& rng) {
  switch (rng() % 6) {
    case 0: return rng() % 6;
    case 1: return rng() % (2 * B + 1);
    case 2: return B * (1 + rng() % 4);
    case 3: return 100 + rng() % 100;
    default: return rng() % 400;
  }
}

struct Result {
  int passed = 0;
  int failed = 0;
  bool hung = false;
};

void report(Result& result, const char* name, Bench& bench) {
  printf("  carried %llu, rebuilt %llu, vector candidates %llu, straddling candidates %llu, short events %llu, "
         "tail writes %llu of %llu releases, writes racing a read %llu\n",
         (unsigned long long)coverage.carried, (unsigned long long)coverage.rebuilt,
         (unsigned long long)coverage.vector_cands, (unsigned long long)coverage.straddling,
         (unsigned long long)coverage.short_events, (unsigned long long)coverage.writes,
         (unsigned long long)coverage.releases, (unsigned long long)coverage.raced_reads);
  if (coverage.short_events > 0)
    printf("  short transfers %llu, end markers sharing a transfer with events %llu\n",
           (unsigned long long)coverage.short_transfers, (unsigned long long)coverage.shared_ends);
  if (coverage.ack_wait[0] + coverage.ack_wait[1] + coverage.ack_wait[2] > 0)
    printf("  table acknowledge at most %llu, %llu and %llu cycles after the command (seeds, short strings, Bloom)\n",
           (unsigned long long)coverage.ack_wait[0], (unsigned long long)coverage.ack_wait[1],
           (unsigned long long)coverage.ack_wait[2]);
  coverage = Coverage();
  bool ok = bench.failures() == 0 && bench.checks() > 0;
  printf("%s: %s (%d checks, %d failures, %llu cycles)\n", name, ok ? "pass" : "FAIL", bench.checks(),
         bench.failures(), (unsigned long long)bench.cycle());
  fflush(stdout);
  (ok ? result.passed : result.failed)++;
  result.hung |= bench.hung();
}

void announce(const char* name, uint64_t seed) {
  printf("%s: seed %llu\n", name, (unsigned long long)seed);
  fflush(stdout);
}

void random_paces(Bench& bench) {
  auto& rng = bench.rng();
  bench.desc_pace.percent = 50 + rng() % 51;
  bench.payload_pace.percent = 50 + rng() % 51;
  bench.short_pace.percent = 30 + rng() % 71;
  bench.cand_pace.percent = 30 + rng() % 71;
  bench.read_pace.percent = 40 + rng() % 61;
  bench.write_pace.percent = 40 + rng() % 61;
}

// Load full Bloom tables into bank 0, then fill the tail array
void load_full_bloom(Bench& bench) {
  bench.queue_tables(0, full_bloom_image(bench.rng()));
  bench.drain();
  bench.scramble_tails(0);
}

// Packet of random traffic on one flow of a few, with or without a tail
Packet traffic_packet(std::mt19937_64& rng, uint32_t gen, int entries, bool tails,
                      const std::vector<std::vector<uint8_t>>& strings, int& last_entry) {
  Packet pkt;
  pkt.gen = gen;
  int pattern = rng() % 4;
  pkt.entry = (pattern == 0) ? last_entry : (int)(rng() % entries);
  last_entry = (pattern == 1) ? last_entry : pkt.entry;
  if (tails) {
    pkt.has_context = rng() % 8 != 0;
    pkt.carry = pkt.has_context && rng() % 4 != 0;
    pkt.advance = pkt.has_context && rng() % 5 != 0;
    pkt.mac_error = rng() % 20 == 0;
    pkt.truncated = rng() % 20 == 0;
  }
  pkt.parse_flags = rng() % 16;
  pkt.flow_flags = rng() % 16;
  pkt.split_last = rng() % 2;
  int n = pick_length(rng);
  if (tails && rng() % 3 == 0) n = rng() % 12;
  pkt.payload = planted_payload(rng, n, strings);
  return pkt;
}

// Traffic with or without tails on the random planted tables
void run_traffic(Result& result, const char* name, uint64_t seed, int packets, int entries, bool tails, bool swaps) {
  announce(name, seed);
  Bench bench(seed);
  auto& rng = bench.rng();
  random_paces(bench);
  bench.reset();
  std::vector<std::vector<uint8_t>> strings[2];
  bench.queue_tables(0, make_image(planted_rule_set(rng, strings[0]), rng));
  bench.queue_readback(0, 20);
  if (swaps) {
    bench.queue_tables(1, make_image(planted_rule_set(rng, strings[1]), rng));
    bench.queue_readback(1, 20);
  }
  bench.drain();
  uint32_t gen = swaps ? 2 * (rng() % 1000) : 0;
  bench.scramble_tails(gen);

  int last_entry = 0;
  for (int i = 0; i < packets && bench.failures() == 0; i++) {
    if (swaps && i > 0 && rng() % 40 == 0) gen++;
    bench.send(traffic_packet(rng, gen, entries, tails, strings[gen & 1], last_entry));
    if (i % 500 == 499) {
      printf("  %d packets sent, cycle %llu\n", i + 1, (unsigned long long)bench.cycle());
      fflush(stdout);
    }
    if (rng() % 8 == 0) bench.drain();
  }
  bench.drain();
  report(result, name, bench);
}

// Short carrying segments over many flows with a fixed tail read latency
void run_flows(Result& result, uint64_t seed, int flows, int packets, int latency) {
  printf("carrying flows: seed %llu, %d flows, %d-cycle tail reads\n", (unsigned long long)seed, flows, latency);
  fflush(stdout);
  Bench bench(seed);
  auto& rng = bench.rng();
  bench.rsp_latency_fixed = latency;
  bench.reset();
  std::vector<std::vector<uint8_t>> strings;
  bench.queue_tables(0, make_image(planted_rule_set(rng, strings), rng));
  bench.drain();
  // Start from settled flows, with vectors as sparse as random payload leaves them
  bench.scramble_tails(0, 100, false);
  for (int i = 0; i < packets; i++) {
    Packet pkt;
    pkt.entry = rng() % flows;
    pkt.has_context = true;
    pkt.carry = true;
    pkt.advance = true;
    pkt.payload = random_bytes(rng, 64);
    bench.send(pkt);
  }
  bench.drain();
  double cycles = bench.beat_span();
  double rate = bench.payload_beats / cycles;
  printf("  beats per cycle: %.3f (%llu beats over %.0f cycles)\n", rate, (unsigned long long)bench.payload_beats,
         cycles);
  if (rate < 0.99) bench.fail("carrying flows below one beat per cycle");
  report(result, "carrying flows", bench);
}

// Short entries of both banks written, read back and used across swaps, with rule lists
// that differ per bank
void run_short_swap(Result& result, uint64_t seed) {
  announce("short lists across swaps", seed);
  Bench bench(seed);
  auto& rng = bench.rng();
  random_paces(bench);
  bench.reset();
  auto traffic = [&](uint32_t gen, int packets) {
    for (int i = 0; i < packets; i++) {
      Packet pkt;
      pkt.gen = gen;
      pkt.parse_flags = rng() % 16;
      pkt.split_last = rng() % 2;
      pkt.payload = planted_payload(rng, pick_length(rng), {});
      bench.send(pkt);
    }
  };

  // Load planted tables into both banks, write random short entries over them and read them back
  for (int bank = 0; bank < 2; bank++) {
    std::vector<std::vector<uint8_t>> strings;
    bench.queue_tables(bank, make_image(planted_rule_set(rng, strings), rng));
    bench.queue_tables(bank, random_short_image(rng));
  }
  for (int bank = 0; bank < 2; bank++) bench.queue_short_readback(bank);
  bench.drain();

  // Run both generations at once, then rewrite bank 0 while bank 1 is in use
  traffic(0, 150);
  traffic(1, 150);
  bench.queue_tables(0, random_short_image(rng));
  bench.queue_short_readback(0);
  traffic(1, 150);
  bench.drain();

  // Check that bank 1 kept its entries, then use the new bank 0
  bench.queue_short_readback(1);
  traffic(2, 150);
  bench.queue_short_readback(0);
  bench.drain();
  printf("  short events with the lists of bank 0 %llu, bank 1 %llu, with a nonzero count %llu, table reads %llu\n",
         (unsigned long long)bench.short_events_bank[0], (unsigned long long)bench.short_events_bank[1],
         (unsigned long long)bench.short_lists_nonzero, (unsigned long long)bench.table_reads);
  if (bench.short_events_bank[0] == 0 || bench.short_events_bank[1] == 0)
    bench.fail("no short events in one of the banks");
  if (bench.table_reads != 5u * kBuild.short_entries) bench.fail("short read-backs missing");
  report(result, "short lists across swaps", bench);
}

// A short table of distinct one-byte strings on random payload behind 54 bytes of headers,
// which must leave the matcher at one beat per cycle
void run_one_byte(Result& result, uint64_t seed, int packets) {
  announce("one-byte short table", seed);
  Bench bench(seed);
  auto& rng = bench.rng();
  bench.reset();
  thr::RuleSet set;
  std::set<uint8_t> used;
  while ((int)set.strings.size() < kBuild.short_entries) {
    uint8_t byte = rng();
    if (used.insert(byte).second) set.strings.push_back({{byte}, 0, 16383});
  }
  uint32_t rule_id = 0;
  for (size_t i = 0; i < set.strings.size(); i++)
    for (int n = 1 + rng() % 6; n > 0; n--) set.rules.push_back({rule_id++, 0, {{(uint32_t)i, 0, 16383}}});
  set.classes.push_back(thr::ClassSpec{});
  bench.queue_tables(0, make_image(set, rng));
  bench.drain(2000000);

  const int headers = 54;
  for (int frame : {128, 192, 256, 512}) {
    bench.payload_beats = 0;
    uint64_t events_before = coverage.short_events;
    uint64_t transfers_before = coverage.short_transfers;
    for (int i = 0; i < packets; i++) {
      Packet pkt;
      pkt.payload = random_bytes(rng, frame - headers);
      bench.send(pkt);
    }
    bench.drain();
    double cycles = bench.beat_span();
    double rate = bench.payload_beats / cycles;
    double events = (double)(coverage.short_events - events_before);
    double transfers = (double)(coverage.short_transfers - transfers_before);
    printf("  %d-byte frames: %.3f beats per cycle (%llu beats over %.0f cycles), short events %.2f per packet, "
           "%.2f per cycle, %.2f per frame cycle at %d bytes a cycle, %.2f per transfer\n",
           frame, rate, (unsigned long long)bench.payload_beats, cycles, events / packets, events / cycles,
           events / ((double)packets * frame / B), B, events / transfers);
    fflush(stdout);
    if (rate < 0.9995) bench.fail("short stream holds the matcher at " + std::to_string(frame) + "-byte frames");
  }
  report(result, "one-byte short table", bench);
}

// Full tables on random payload: rate of beats and of candidates
void run_full(Result& result, uint64_t seed, uint64_t offsets) {
  announce("full tables", seed);
  Bench bench(seed);
  auto& rng = bench.rng();
  bench.reset();
  thr::RuleSet set = thr::full_rule_set(kBuild, rng);
  bench.queue_tables(0, make_image(set, rng));
  bench.drain(2000000);
  bench.scramble_tails(0);
  std::uniform_int_distribution<int> length(64, 1500);
  uint64_t queued = 0;
  while (queued < offsets + 20000) {
    Packet pkt;
    pkt.payload = random_bytes(rng, length(rng));
    queued += pkt.payload.size() - 15;
    bench.send(pkt);
  }
  bench.drain();
  double cycles = bench.beat_span();
  printf("  beats per cycle: %.3f (%llu beats)\n", bench.payload_beats / cycles,
         (unsigned long long)bench.payload_beats);
  const double bound = 1.5 * std::pow(1.0 / 8, 4);
  bool rate_ok = bench.payload_beats / cycles > 0.99;
  for (int cls = 0; cls < 3; cls++) {
    double rate = (double)bench.cand_class[cls] / bench.offsets_class[cls];
    printf("  class %d: %llu candidates over %llu offsets, %.3g per offset (bound %.3g)\n", cls,
           (unsigned long long)bench.cand_class[cls], (unsigned long long)bench.offsets_class[cls], rate, bound);
    if (rate > bound || bench.offsets_class[cls] < offsets) rate_ok = false;
  }
  if (!rate_ok) bench.fail("full-table rates out of bounds");
  report(result, "full tables", bench);
}

// Every Bloom bit set, so every offset of every class hits
void run_all_hits(Result& result, uint64_t seed) {
  announce("all hits", seed);
  Bench bench(seed);
  auto& rng = bench.rng();
  bench.reset();
  load_full_bloom(bench);
  for (int i = 0; i < 20; i++) {
    Packet pkt;
    pkt.payload = random_bytes(rng, 1024);
    bench.send(pkt);
  }
  bench.drain(500000);
  double cycles = bench.beat_span();
  printf("  cycles per beat: %.2f (%llu beats)\n", cycles / bench.payload_beats,
         (unsigned long long)bench.payload_beats);
  report(result, "all hits", bench);
}

// Carried tails under full Bloom tables, so every vector window of a tail and every
// window of the next segment's first beat hits
void run_tail_order(Result& result, uint64_t seed) {
  announce("tail order", seed);
  Bench bench(seed);
  auto& rng = bench.rng();
  bench.reset();
  load_full_bloom(bench);

  // Open four flows with full tails, then continue them with runs of one byte
  for (int i = 0; i < 40; i++) {
    Packet pkt;
    pkt.entry = i % 4;
    pkt.has_context = true;
    pkt.carry = i >= 4;
    pkt.advance = true;
    pkt.payload.assign(i < 4 ? 100 : 1 + rng() % 300, 0xb3);
    bench.send(pkt);
  }
  bench.drain(500000);
  report(result, "tail order", bench);
}

// Segments without payload on flows whose vectors carry an older stamp, under full Bloom
// tables, so that a carried vector or a rebuild would raise every window of the tail
void run_empty_after_swap(Result& result, uint64_t seed) {
  announce("empty segments after a swap", seed);
  Bench bench(seed);
  auto& rng = bench.rng();
  bench.reset();
  for (int bank = 0; bank < 2; bank++) bench.queue_tables(bank, full_bloom_image(rng));
  bench.drain();
  const uint32_t gen = 3;
  const int flows = std::min(16, kCacheEntries);
  bench.scramble_tails(gen, 0);
  auto candidates = [&] { return bench.cand_class[0] + bench.cand_class[1] + bench.cand_class[2]; };
  auto segment = [&](int entry, bool carry) {
    Packet pkt;
    pkt.gen = gen;
    pkt.entry = entry;
    pkt.has_context = true;
    pkt.carry = carry;
    pkt.advance = carry;
    return pkt;
  };

  // Send pure ACKs and FINs as the flow manager describes them, without carry or tail write
  const int empties = 16 * flows;
  for (int i = 0; i < empties; i++) bench.send(segment(i % flows, false));
  bench.drain();
  double cycles = bench.beat_span();
  printf("  %d segments without carry in %.0f cycles, %.2f cycles each\n", empties, cycles, cycles / empties);
  if (cycles / empties > 2.0) bench.fail("segments without payload slower than one every two cycles");
  if (candidates() != 0) bench.fail(std::to_string(candidates()) + " candidates from segments without carry");

  // Carry a tail into a truncated segment without payload bytes, which reads and rebuilds
  for (int e = 0; e < flows; e++) {
    Packet pkt = segment(e, true);
    pkt.truncated = true;
    bench.send(pkt);
  }
  bench.drain();
  if (candidates() != 0) bench.fail(std::to_string(candidates()) + " candidates from carried tails without payload");

  // Continue every flow with payload, which reads the old stamp and rebuilds under the new one
  for (int round = 0; round < 2; round++) {
    for (int e = 0; e < flows; e++) {
      Packet pkt = segment(e, true);
      pkt.payload = random_bytes(rng, 1 + rng() % 40);
      bench.send(pkt);
      bench.send(segment(e, false));
    }
  }
  bench.drain();
  printf("  candidates after the segments with payload: %llu\n", (unsigned long long)candidates());
  if (candidates() == 0) bench.fail("no candidates from the carried tails under full tables");
  report(result, "empty segments after a swap", bench);
}

// Resets of exactly one cycle from random state: at power-up, then at random points in
// traffic, each followed by traffic from its first cycle on
void run_resets(Result& result, uint64_t seed, int resets) {
  announce("one-cycle power-up reset", seed);

  // Draw the power-up state from this run's seed
  Bench bench(seed, (int)(seed & 0x7fffffff));
  auto& rng = bench.rng();
  random_paces(bench);
  bench.reset_once(rng() % 2);

  // Load both banks, then run traffic across swaps
  std::vector<std::vector<uint8_t>> strings[2];
  for (int bank = 0; bank < 2; bank++) {
    bench.queue_tables(bank, make_image(planted_rule_set(rng, strings[bank]), rng));
    bench.queue_readback(bank, 20);
  }
  bench.drain();
  uint32_t gen = 2 * (rng() % 1000);
  bench.scramble_tails(gen);
  int last_entry = 0;
  for (int i = 0; i < 200; i++) {
    if (i > 0 && rng() % 40 == 0) gen++;
    bench.send(traffic_packet(rng, gen, 8, true, strings[gen & 1], last_entry));
    if (rng() % 8 == 0) bench.drain();
  }
  bench.drain();
  report(result, "one-cycle power-up reset", bench);
  if (bench.hung()) return;

  // Each round rewrites entries of the spare bank under traffic on the other, resets at a
  // random cycle, sends new traffic on the same bank from the first cycle after reset
  // while the spare bank's commands finish, and then swaps banks
  const char* name = "one-cycle resets in traffic";
  printf("%s: %d resets\n", name, resets);
  fflush(stdout);
  bench.begin_phase();
  for (int round = 0; round < resets && bench.failures() == 0 && !bench.hung(); round++) {
    int active = gen & 1;
    int spare = 1 - active;
    bench.queue_rewrites(spare, 4 + rng() % 12);
    int packets = 2 + rng() % 16;
    for (int i = 0; i < packets; i++) bench.send(traffic_packet(rng, gen, 8, true, strings[active], last_entry));
    bench.run(1 + rng() % (8 * packets));
    bench.reset_once(spare);

    // Refill the tail array, as software clears the context region after a reset
    bench.scramble_tails(gen);
    for (int i = 0, count = 1 + rng() % 6; i < count; i++)
      bench.send(traffic_packet(rng, gen, 8, true, strings[active], last_entry));
    bench.drain();

    gen++;
    for (int i = 0, count = 4 + rng() % 12; i < count; i++)
      bench.send(traffic_packet(rng, gen, 8, true, strings[gen & 1], last_entry));
    bench.drain();
  }
  printf("  %d resets, %d with traffic or table commands in flight, descriptors taken in the first cycle after %d, "
         "payload beats after %d\n",
         bench.resets - 1, bench.resets_in_traffic, bench.first_descs, bench.first_beats);
  if (bench.resets_in_traffic < (bench.resets - 1) / 2) bench.fail("fewer than half the resets hit traffic");
  report(result, name, bench);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  bool quick = false;
  bool flows_only = false;
  bool resets_only = false;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("--seed=", 0) == 0) seed = std::stoull(arg.substr(7));
    if (arg == "--quick") quick = true;
    if (arg == "--flows") flows_only = true;
    if (arg == "--resets") resets_only = true;
  }
  printf("matcher testbench, %s build, seed %llu\n", kBuild.small ? "small" : "large", (unsigned long long)seed);
  Result result;
  if (flows_only || resets_only) {
    if (flows_only) run_flows(result, seed * 100 + 7, kCacheEntries, quick ? 1000 : 4000, 4);
    if (resets_only) run_resets(result, seed * 100 + 12, quick ? 20 : 100);
    printf("%d passed, %d failed\n", result.passed, result.failed);
    return result.failed == 0 ? 0 : 1;
  }
  const std::vector<std::function<void()>> runs = {
      [&] { run_traffic(result, "no tails", seed * 100 + 1, 400, 16, false, false); },
      [&] { run_traffic(result, "tails", seed * 100 + 2, 1500, 4, true, false); },
      [&] { run_traffic(result, "tails, many entries", seed * 100 + 3, 800, 64, true, false); },
      [&] { run_traffic(result, "swaps", seed * 100 + 4, 1500, 4, true, true); },
      [&] { run_short_swap(result, seed * 100 + 10); },
      [&] { run_one_byte(result, seed * 100 + 11, quick ? 500 : 2000); },
      [&] { run_flows(result, seed * 100 + 7, kCacheEntries, quick ? 1000 : 4000, 4); },
      [&] { run_all_hits(result, seed * 100 + 5); },
      [&] { run_tail_order(result, seed * 100 + 8); },
      [&] { run_empty_after_swap(result, seed * 100 + 9); },
      [&] { run_full(result, seed * 100 + 6, quick ? 100000 : 1000000); },
      [&] { run_resets(result, seed * 100 + 12, quick ? 20 : 100); },
  };

  // Stop at the first hang, because every later run would wait out its own watchdog
  for (size_t i = 0; i < runs.size(); i++) {
    runs[i]();
    if (result.hung) {
      printf("stopping after a hang, %zu runs not started\n", runs.size() - i - 1);
      result.failed += (int)(runs.size() - i - 1);
      break;
    }
  }
  printf("%d passed, %d failed\n", result.passed, result.failed);
  return result.failed == 0 ? 0 : 1;
}
