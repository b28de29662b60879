// Top-level testbench
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <utility>
#include <vector>

#include "thr_build.h"
#include "thr_model.h"
#include "thr_regs.h"
#include "thr_table_builder.h"
#include "thr_tables.h"

class Vthr_top;
class VerilatedContext;

namespace thr_tb {

constexpr int kOkay = 0;
constexpr int kSlverr = 2;

static_assert(THR_TABLE_WORDS == thr::kTableWords, "table word count differs between the header and the model");

// Raised to end a test early
struct TestFailure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// One ingress frame and its per-beat MAC error flags
struct Frame {
  std::vector<uint8_t> bytes;
  std::vector<uint8_t> beat_errors;  // empty means no error on any beat
  std::string summary;

  bool mac_error() const;
  bool beat_error(size_t beat) const { return beat < beat_errors.size() && beat_errors[beat]; }
};

// Ready pattern of a sink
struct Readiness {
  int percent = 100;         // chance of ready in a cycle
  int stretch_percent = 0;   // chance per cycle of starting a not-ready stretch
  int stretch_max = 0;       // longest stretch in cycles
  bool hold = false;         // forced low

  bool draw(std::mt19937_64& rng);
  int stretch_left = 0;
};

// AXI4 slave standing in for the context memory
class ContextMemory {
 public:
  struct Config {
    int read_latency = 20;
    int latency_jitter = 0;
    bool interleave = false;
    int ar_ready_percent = 100;
    int aw_ready_percent = 100;
    int w_ready_percent = 100;
    int write_latency = 4;
    int read_error_percent = 0;
    int write_error_percent = 0;
  };

  void init(const thr::Build& build, std::mt19937_64* rng);
  void set_region(uint64_t base) { base_ = base; }
  void clear_region() { memory_.clear(); }
  Config& config() { return config_; }
  void reset();
  void clear_contexts() { memory_.clear(); }
  void drive(Vthr_top& top, uint64_t cycle);
  void sample(Vthr_top& top, uint64_t cycle, std::vector<std::string>& errors);
  std::array<uint8_t, 128> context(uint64_t index) const;
  void fail_next_read(uint64_t index) { failing_reads_.insert(index); }
  void fail_next_write(uint64_t index) { failing_writes_.insert(index); }
  bool withdraw_read_failure(uint64_t index) { return failing_reads_.erase(index) > 0; }
  void withdraw_write_failures() { failing_writes_.clear(); }
  bool idle() const;

  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t read_errors = 0;
  uint64_t write_errors = 0;

  // Write bursts completed in the last sample
  struct WriteBack {
    uint64_t index;
    bool error;
  };
  std::vector<WriteBack> completed_writes;

 private:
  struct Read {
    uint32_t id;
    uint64_t index;
    uint64_t ready_cycle;
    int beat = 0;
    int error_beat = -1;
    std::array<uint8_t, 128> data;
  };
  struct Write {
    uint64_t index;
    uint64_t ready_cycle;
    bool error;
  };

  bool check_address(uint64_t address, const char* channel, std::vector<std::string>& errors);
  int pick_read(uint64_t cycle);

  thr::Build build_ = thr::Build::large();
  std::mt19937_64* rng_ = nullptr;
  Config config_;
  uint64_t base_ = 0;
  std::map<uint64_t, std::array<uint8_t, 128>> memory_;
  std::set<uint64_t> failing_reads_;
  std::set<uint64_t> failing_writes_;
  std::vector<Read> reads_;
  int current_read_ = -1;
  bool r_valid_ = false;
  std::deque<uint64_t> write_addresses_;
  std::array<uint8_t, 128> write_data_{};
  int write_beat_ = 0;
  std::deque<Write> responses_;
  bool b_valid_ = false;
  bool ar_ready_ = false;
  bool aw_ready_ = false;
  bool w_ready_ = false;
};

// Expected outcome of one ingress frame
struct Expected {
  uint64_t sequence;
  Frame frame;
  thr::PacketResult result;
  uint64_t first_cycle;
};

// Match records of one packet. An ID held by two fired rule entries is recorded twice.
struct RecordSet {
  uint64_t sequence;
  uint16_t pkt_num;
  std::multiset<uint32_t> expected;
  std::multiset<uint32_t> seen;
};

// Totals of the model's results for the packets seen at egress, for the counter checks
struct EgressTotals {
  uint64_t packets = 0;
  uint64_t bytes = 0;
  uint64_t with_rules = 0;
  uint64_t rules = 0;
  std::array<uint64_t, 64> flags{};  // packets with each verdict bit set
  uint64_t context_packets = 0;
  uint64_t short_events = 0;
  uint64_t bloom_events = 0;
  std::array<uint64_t, 3> bloom_packets{};  // packets with an event of each Bloom class
};

// Performance targets a test can miss, as named in dv/tests/known_failures.txt
enum class Target { kStalls, kThroughput, kLatency, kCandidates };
const char* target_name(Target target);

// Valid and payload of one output channel, for the check that a stalled transfer holds
struct HeldOutput {
  bool stalled = false;  // valid high and ready low before the last edge
  std::vector<std::pair<const char*, std::string>> fields;
};

// Ready outputs seen before the last edge
struct ReadySnapshot {
  bool ingress = false;
  bool aw = false;
  bool w = false;
  bool ar = false;
  bool b = false;
  bool r = false;
};

class Bench {
 public:
  // A nonzero state_seed draws the power-up state of every register from that seed, whatever
  // the plusargs say
  Bench(uint64_t seed, bool small, uint32_t state_seed = 0);
  ~Bench();

  const thr::Build& build() const { return build_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t draw() { return rng_(); }
  uint64_t table_seed = 0;
  thr::Model& model() { return *model_; }
  ContextMemory& memory() { return memory_; }
  Vthr_top& top() { return *top_; }
  uint64_t cycle() const { return cycle_; }
  const std::string& test() const { return test_; }

  // Each test starts here, tables stay in RAM from the previous one
  void begin_test(const std::string& test, uint64_t budget);

  // Clock and reset
  void tick();
  void run(uint64_t cycles);
  uint64_t test_cycles() const { return cycle_ - test_start_; }
  void reset(int cycles = 8);
  void assert_reset();
  void release_reset() { in_reset_ = false; }
  bool check_reset_outputs = false;
  const ReadySnapshot& ready_snapshot() const { return ready_; }
  int reset_output_errors = 0;

  // Ingress
  void send(const Frame& frame);
  bool ingress_idle() const { return pending_.empty() && !in_valid_; }
  bool ingress_valid() const { return in_valid_; }
  int ingress_gap_percent = 0;
  bool ingress_hold = false;  // raise no new beat, a beat already presented stays until taken
  uint64_t ingress_beats = 0;
  uint64_t ingress_stalls = 0;
  uint64_t ingress_packets() const { return next_sequence_; }

  // Indexes whose context read fails, each held until a packet commits to it
  std::set<uint32_t> context_read_errors;

  // Called with the model's result of every packet as its first beat is taken
  std::function<void(const Frame& frame, const thr::PacketResult& result)> ingress_hook;

  // Called for every completed write-back, quiet when no packet of its index is queued or inside
  std::function<void(uint32_t index, bool error, bool quiet)> write_back_hook;
  bool context_busy(uint32_t index) const;

  // Sinks
  Readiness egress_ready;
  Readiness match_ready;
  uint64_t egress_beats = 0;
  uint64_t last_egress_cycle = 0;
  uint64_t egress_packets = 0;
  uint64_t match_records = 0;

  // Register master
  void start_write(uint16_t address, uint32_t data);
  void start_read(uint16_t address);
  bool register_busy() const;
  int write_register(uint16_t address, uint32_t data);
  int read_register(uint16_t address, uint32_t& data);
  void reg_write(uint16_t address, uint32_t data, int expect = kOkay);
  uint32_t reg_read(uint16_t address, int expect = kOkay);
  uint32_t last_read_data() const { return read_data_; }
  int last_read_resp() const { return read_resp_; }
  int last_write_resp() const { return write_resp_; }

  // Tables, generations and control
  int table_command(uint8_t table, uint32_t index, uint32_t command, const thr::TableWords* words);
  void load_tables(const thr::TableImage& image, bool full = false);
  thr::TableWords read_entry(uint8_t table, uint32_t index);
  void swap();
  void wait_not_pending();
  void set_ctrl(bool inspect, bool flow);

  // Scoreboard
  void drain(uint64_t limit = 2000000);
  bool outstanding() const;
  void check_counters();
  uint64_t read_counter(uint32_t index);
  const EgressTotals& totals() const { return totals_; }
  uint64_t last_egress_first_cycle = 0;

  // Failures
  void error(const std::string& text);
  void check(bool condition, const std::string& text) {
    if (!condition) error(text);
  }
  int errors() const { return error_count_; }

  // A missed performance target, reported apart from functional errors
  void miss(Target target, const std::string& text);
  void expect(bool condition, Target target, const std::string& text) {
    if (!condition) miss(target, text);
  }
  int misses() const { return miss_count_; }
  int failures() const { return error_count_ + miss_count_; }
  void note(const std::string& text);

 private:
  void drive();
  void sample();
  void sample_ingress();
  void sample_egress();
  void sample_match();
  void sample_registers();
  void check_outputs_in_reset();
  void check_held_outputs();
  void egress_frame_done();
  void watchdog();
  void drop_traffic();

  std::string test_;
  thr::Build build_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vthr_top> top_;
  std::unique_ptr<thr::Model> model_;
  ContextMemory memory_;
  int words_ = 0;

  uint64_t cycle_ = 0;
  uint64_t test_start_ = 0;
  uint64_t budget_ = 5000000;
  int rtl_errors_ = 0;
  std::array<std::map<uint32_t, thr::TableWords>, 2> banks_;  // what each bank is known to hold
  uint64_t last_activity_ = 0;
  bool in_reset_ = false;
  bool quiet_ = false;
  ReadySnapshot ready_;
  std::array<HeldOutput, 5> held_;

  // Ingress state
  std::deque<Frame> pending_;
  bool in_valid_ = false;
  size_t in_beat_ = 0;
  uint64_t next_sequence_ = 0;

  // Egress state
  struct Beat {
    std::vector<uint8_t> data;
    uint64_t keep;
    bool user0;
    uint64_t verdict;
    bool nonzero_high = false;
  };
  std::vector<Beat> out_beats_;
  std::deque<Expected> expected_;
  std::deque<RecordSet> records_;
  size_t record_position_ = 0;
  uint64_t records_missing_ = 0;
  bool egress_ready_now_ = false;
  bool match_ready_now_ = false;
  EgressTotals totals_;

  // Register master state
  bool aw_valid_ = false, w_valid_ = false, ar_valid_ = false;
  bool write_busy_ = false, read_busy_ = false;
  uint16_t write_address_ = 0, read_address_ = 0;
  uint32_t write_data_ = 0, read_data_ = 0;
  int write_resp_ = 0, read_resp_ = 0;
  int64_t table_sel_cache_ = -1;
  int64_t table_index_cache_ = -1;
  std::array<int64_t, thr::kTableWords> data_cache_{};

  int error_count_ = 0;
  int miss_count_ = 0;
};

// Plusargs for every Verilated context
void set_plusargs(int argc, char** argv);

// Value of a numeric plusarg +name=value, or fallback when it is absent
uint64_t plusarg_number(const std::string& name, uint64_t fallback);

// Draw from low to high, both included
uint32_t pick(std::mt19937_64& rng, uint32_t low, uint32_t high);

// Frame builders
struct FrameOptions {
  int min_length = 1;
  int max_length = 9216;
  int mac_error_percent = 0;
  bool tcp_only = false;
};
Frame random_frame(std::mt19937_64& rng, const FrameOptions& options);

// VLAN tags and option words of a TCP frame
struct HeaderShape {
  int tags = 0;              // up to two
  int ip_option_words = 0;   // up to 10
  int tcp_option_words = 0;  // up to 10

  int bytes() const { return 14 + 4 * tags + 20 + 4 * ip_option_words + 20 + 4 * tcp_option_words; }
};
Frame tcp_frame(const std::array<uint8_t, 4>& src, const std::array<uint8_t, 4>& dst,
                uint16_t src_port, uint16_t dst_port, uint32_t seq, uint8_t flags,
                const std::vector<uint8_t>& payload, int pad_to = 0, const HeaderShape& shape = HeaderShape{});
void set_beat_errors(Frame& frame, int beat_bytes, std::mt19937_64& rng, int percent);
bool read_pcap(const std::string& path, std::vector<std::vector<uint8_t>>& frames,
               std::string& error);
std::string describe_verdict(uint64_t verdict);
std::string hex(uint64_t value);

}  // namespace thr_tb
