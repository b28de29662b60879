// Register slave, table access and generation testbench

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <iterator>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "../common/thr_bench.h"
#include "../common/thr_build.h"
#include "Vthr_control.h"
#include "verilated.h"

namespace {

using thr::get_bits;

const thr::Build kBuild = thr::Build::selected();

// Event slots of one verifier lane in a confirmed-event beat
constexpr int kLaneEvents = 5;

// Short events of one transfer from the matcher
const int kShortEvents = kBuild.small ? 4 : 8;

// Width of each of the three candidate counts
const int kCandidateBits = kBuild.lanes == 4 ? 3 : 2;

// Register map
const uint16_t kId = 0x000;
const uint16_t kVersion = 0x004;
const uint16_t kConfig = 0x008;
const uint16_t kCtrl = 0x010;
const uint16_t kCtxBaseLo = 0x018;
const uint16_t kCtxBaseHi = 0x01C;
const uint16_t kGenCtrl = 0x020;
const uint16_t kGenStatus = 0x024;
const uint16_t kGenNumber = 0x028;
const uint16_t kErrStatus = 0x030;
const uint16_t kTableSel = 0x040;
const uint16_t kTableIndex = 0x044;
const uint16_t kTableCmd = 0x048;
const uint16_t kTableStatus = 0x04C;
const uint16_t kTableData = 0x080;
const uint16_t kCounterFirst = 0x100;
const uint16_t kCounterLast = 0x1B4;
const int kTableWords = 19;

// Field values
const uint32_t kIdValue = 0x54485231;
const uint32_t kVersionValue = 0x00010000;
const uint32_t kPending = 1u << 0;
const uint32_t kGenValid = 1u << 1;
const uint32_t kErrAxiRead = 1u << 0;
const uint32_t kErrAxiWrite = 1u << 1;
const uint32_t kErrTableCmd = 1u << 2;
const uint32_t kErrSwap = 1u << 3;
const int kOkay = 0;
const int kSlverr = 2;
const int kTableTimeout = 1024;

// Table request layout: data, index, table, bank, write from bit 0 upward
const int kReqIndexLsb = kTableWords * 32;
const int kReqTableLsb = kReqIndexLsb + 16;
const int kReqBankBit = kReqTableLsb + 8;
const int kReqWriteBit = kReqBankBit + 1;

// The six carries of the counter test alone take 3.2 million cycles
const uint64_t kWatchdogCycles = 4000000;

uint32_t config_value() {
  return uint32_t(kBuild.beat_bytes) | uint32_t(kBuild.lanes) << 8 | uint32_t(kBuild.small) << 16;
}

// Entry counts of the table list
int spec_depth(int table) {
  if (table == 0x01) return kBuild.addr_entries;
  if (table == 0x02) return kBuild.port_ranges;
  if (table == 0x03) return kBuild.header_classes;
  if (table == 0x10) return 896;
  if (table == 0x11) return kBuild.short_entries;
  if (table >= 0x20 && table <= 0x2B) return kBuild.bloom_words();
  if (table >= 0x30 && table <= 0x32) return kBuild.buckets;
  if (table >= 0x34 && table <= 0x36) return kBuild.buckets * 5;
  if (table >= 0x38 && table <= 0x3A) return kBuild.buckets;
  if (table == 0x41) return kBuild.rule_list_words;
  if (table == 0x42) return kBuild.rules;
  return 0;
}

struct Response {
  int resp = -1;
  uint32_t data = 0;
  uint64_t cycle = 0;
};

struct TableRequest {
  bool write;
  int bank;
  int table;
  int index;
  std::vector<uint32_t> data;
  uint64_t cycle;
};

class Bench {
 public:
  // The model starts from random state drawn from state_seed. Verilator takes a seed of
  // zero to mean one from the clock, so zero is replaced to keep runs repeatable.
  Bench(uint32_t seed, uint32_t state_seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(state_seed == 0 ? 1 : int(state_seed));
    top_ = std::make_unique<Vthr_control>(context_.get());
    top_->i_leave_verdict = 0;
    top_->i_leave_bytes = 0;
    top_->i_cand_count = 0;
    top_->i_short_count = 0;
    top_->i_confirmed_count = 0;
    top_->i_cache_hit = 0;
    top_->i_cache_miss = 0;
    top_->i_table_chain_error = 0;
  }

  // Make this model's context the one that Verilator reports into
  void select() { Verilated::threadContextp(context_.get()); }

  // Take on the checks of a bench that ran its own model
  void absorb(const Bench& other) {
    checks_ += other.checks_;
    errors_ += other.errors_;
  }

  void check(bool ok, const std::string& what) {
    ++checks_;
    if (ok) return;
    ++errors_;
    if (errors_ <= 30) {
      std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    }
  }
  void expect(uint32_t got, uint32_t want, const std::string& what) {
    char text[200];
    std::snprintf(text, sizeof text, "%s: read 0x%08x, expected 0x%08x", what.c_str(), got, want);
    check(got == want, text);
  }
  int errors() const { return errors_; }
  int checks() const { return checks_; }

  // Bench controls
  int random(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  uint32_t random_word() { return uint32_t(rng_()); }
  int ready_percent = 70;
  int ack_delay_min = 1;
  int ack_delay_max = 20;
  bool ack_never = false;

  void reset(int cycles, bool random_inputs = false);
  void step();
  void idle(int cycles) {
    for (int count = 0; count < cycles; ++count) step();
  }

  // Register accesses
  int issue_write(uint16_t addr, uint32_t data);
  int issue_read(uint16_t addr);
  void wait_done();
  Response write(uint16_t addr, uint32_t data) {
    const int id = issue_write(addr, data);
    wait_done();
    return writes_[id];
  }
  Response read(uint16_t addr) {
    const int id = issue_read(addr);
    wait_done();
    return reads_[id];
  }
  const Response& write_response(int id) const { return writes_[id]; }
  const Response& read_response(int id) const { return reads_[id]; }

  // Packets entering and leaving
  void start_packet() { start_now_ = true; }
  void leave_packet(int bank) {
    leave_now_ = true;
    leave_bank_ = bank;
  }
  void axi_errors(bool read_error, bool write_error) {
    read_error_now_ = read_error;
    write_error_now_ = write_error;
  }
  int in_flight(int bank) const { return flight_[bank]; }
  bool master_idle() const { return write_queue_.empty() && read_queue_.empty(); }
  bool ack_pending() const { return ack_pending_; }

  // Expected generation state
  uint32_t gen_number = 0;
  bool gen_valid = false;
  bool pending() const { return swapped_ && flight_[old_bank_] > 0; }

  // Expected CTRL presented to the units, and packets that started with a CTRL response
  uint32_t shown_ctrl = 0;
  int starts_in_ctrl_response = 0;

  std::vector<TableRequest> requests;
  std::map<std::tuple<int, int, int>, std::vector<uint32_t>> table_store;
  uint64_t last_ack_cycle = 0;
  uint64_t cycle() const { return cycle_; }
  Vthr_control* top() { return top_.get(); }

  std::vector<uint32_t> stored_entry(int bank, int table, int index);

 private:
  void drive_random_inputs();
  void clear_event_inputs();

  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vthr_control> top_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int checks_ = 0;

  // Master state
  struct Pending {
    bool write;
    int id;
    uint16_t addr;
    uint32_t data;
  };
  std::deque<Pending> write_queue_;
  std::deque<Pending> read_queue_;
  std::vector<Response> writes_;
  std::vector<Response> reads_;
  bool aw_done_ = false;
  bool w_done_ = false;
  bool ar_done_ = false;
  bool in_reset_ = false;
  bool random_inputs_ = false;
  bool first_cycle_ = false;
  bool swap_in_flight_ = false;
  bool gen_change_next_ = false;
  bool ctrl_in_flight_ = false;
  bool ctrl_change_next_ = false;
  uint32_t ctrl_next_ = 0;

  // Responder state
  bool ack_pending_ = false;
  uint64_t ack_cycle_ = 0;
  bool ack_read_ = false;
  std::vector<uint32_t> ack_data_;

  // Packet state
  bool start_now_ = false;
  bool leave_now_ = false;
  int leave_bank_ = 0;
  bool read_error_now_ = false;
  bool write_error_now_ = false;
  int flight_[2] = {0, 0};
  bool swapped_ = false;
  int old_bank_ = 0;
};

std::vector<uint32_t> Bench::stored_entry(int bank, int table, int index) {
  const auto key = std::make_tuple(bank, table, index);
  auto found = table_store.find(key);
  if (found != table_store.end()) return found->second;
  // Unwritten entries answer a pattern derived from their key
  std::vector<uint32_t> words(kTableWords);
  for (int word = 0; word < kTableWords; ++word) {
    words[word] = uint32_t(bank * 0x01000193u ^ table * 0x9E3779B9u ^ index * 0x85EBCA6Bu ^
                           word * 0xC2B2AE35u);
  }
  return words;
}

void Bench::reset(int cycles, bool random_inputs) {
  in_reset_ = true;
  random_inputs_ = random_inputs;
  top_->i_rst_n = 0;
  write_queue_.clear();
  read_queue_.clear();
  aw_done_ = w_done_ = ar_done_ = false;
  ack_pending_ = false;
  swap_in_flight_ = false;
  gen_change_next_ = false;
  ctrl_in_flight_ = false;
  ctrl_change_next_ = false;
  shown_ctrl = 0;
  flight_[0] = flight_[1] = 0;
  swapped_ = false;
  gen_number = 0;
  gen_valid = false;
  for (int count = 0; count < cycles; ++count) step();
  top_->i_rst_n = 1;
  in_reset_ = false;
  first_cycle_ = true;
  if (random_inputs) clear_event_inputs();
  random_inputs_ = false;
}

// Random values on every input, for cycles in reset
void Bench::drive_random_inputs() {
  top_->i_s_axil_awvalid = random(0, 1);
  top_->i_s_axil_awaddr = uint32_t(random(0, 0xFFFF));
  top_->i_s_axil_wvalid = random(0, 1);
  top_->i_s_axil_wdata = random_word();
  top_->i_s_axil_arvalid = random(0, 1);
  top_->i_s_axil_araddr = uint32_t(random(0, 0xFFFF));
  top_->i_s_axil_bready = random(0, 1);
  top_->i_s_axil_rready = random(0, 1);
  top_->i_table_ack = random(0, 1);
  for (int word = 0; word < kTableWords; ++word) top_->i_table_rdata[word] = random_word();
  top_->i_pkt_start_valid = random(0, 1);
  top_->i_pkt_start_bank = random(0, 1);
  top_->i_pkt_leave_valid = random(0, 1);
  top_->i_pkt_leave_bank = random(0, 1);
  top_->i_leave_verdict = uint64_t(random_word()) << 32 | random_word();
  top_->i_leave_bytes = uint32_t(random(0, kBuild.beat_bytes));
  top_->i_cand_count = uint32_t(random(0, (1 << (3 * kCandidateBits)) - 1));
  top_->i_short_count = uint32_t(random(0, kShortEvents));
  top_->i_confirmed_count = uint32_t(random(0, kLaneEvents * kBuild.lanes));
  top_->i_cache_hit = random(0, 1);
  top_->i_cache_miss = random(0, 1);
  top_->i_axi_read_error = random(0, 1);
  top_->i_axi_write_error = random(0, 1);
  top_->i_table_chain_error = random(0, 1);
}

void Bench::clear_event_inputs() {
  top_->i_leave_verdict = 0;
  top_->i_leave_bytes = 0;
  top_->i_cand_count = 0;
  top_->i_short_count = 0;
  top_->i_confirmed_count = 0;
  top_->i_cache_hit = 0;
  top_->i_cache_miss = 0;
  top_->i_table_chain_error = 0;
}

int Bench::issue_write(uint16_t addr, uint32_t data) {
  writes_.push_back(Response{});
  write_queue_.push_back(Pending{true, int(writes_.size()) - 1, addr, data});
  return int(writes_.size()) - 1;
}

int Bench::issue_read(uint16_t addr) {
  reads_.push_back(Response{});
  read_queue_.push_back(Pending{false, int(reads_.size()) - 1, addr, 0});
  return int(reads_.size()) - 1;
}

void Bench::wait_done() {
  const uint64_t start = cycle_;
  while (!write_queue_.empty() || !read_queue_.empty()) {
    if (cycle_ - start > 4 * kTableTimeout) {
      check(false, "watchdog: register access never answered");
      write_queue_.clear();
      read_queue_.clear();
      return;
    }
    step();
  }
}

void Bench::step() {
  if (cycle_ > kWatchdogCycles) {
    check(false, "watchdog: cycle limit");
    std::printf("%d passed, %d failed\n", 0, 1);
    std::exit(1);
  }

  // Drive the master channels
  const bool writing = !write_queue_.empty();
  const bool reading = !read_queue_.empty();
  top_->i_s_axil_awvalid = writing && !aw_done_;
  top_->i_s_axil_awaddr = writing ? write_queue_.front().addr : 0;
  top_->i_s_axil_wvalid = writing && !w_done_;
  top_->i_s_axil_wdata = writing ? write_queue_.front().data : 0;
  top_->i_s_axil_wstrb = uint32_t(random(0, 15));
  top_->i_s_axil_arvalid = reading && !ar_done_;
  top_->i_s_axil_araddr = reading ? read_queue_.front().addr : 0;
  top_->i_s_axil_bready = random(0, 99) < ready_percent;
  top_->i_s_axil_rready = random(0, 99) < ready_percent;

  // Answer a table request after its delay
  const bool ack = ack_pending_ && cycle_ >= ack_cycle_;
  top_->i_table_ack = ack;
  for (int word = 0; word < kTableWords; ++word) {
    top_->i_table_rdata[word] = ack ? ack_data_[word] : 0;
  }

  // Packets enter with the generation shown to them
  top_->i_clk = 0;
  top_->eval();
  const uint64_t gen = top_->o_gen;
  const int shown_bank = int(gen & 1);
  top_->i_pkt_start_valid = start_now_;
  top_->i_pkt_start_bank = shown_bank;
  top_->i_pkt_leave_valid = leave_now_;
  top_->i_pkt_leave_bank = leave_bank_;
  top_->i_axi_read_error = read_error_now_;
  top_->i_axi_write_error = write_error_now_;
  if (in_reset_ && random_inputs_) drive_random_inputs();
  top_->eval();

  // The three register-slave readies are high in the first cycle after reset
  if (first_cycle_) {
    first_cycle_ = false;
    check(top_->o_s_axil_awready && top_->o_s_axil_wready && top_->o_s_axil_arready,
          "register slave not ready in the first cycle after reset");
  }

  if (in_reset_) {
    check(!top_->o_s_axil_awready && !top_->o_s_axil_wready && !top_->o_s_axil_arready &&
              !top_->o_s_axil_bvalid && !top_->o_s_axil_rvalid && !top_->o_table_req_valid,
          "ready or valid high during reset");
  } else {
    // Generation presented against the expected one
    if (gen_change_next_) {
      gen_change_next_ = false;
      ++gen_number;
      gen_valid = true;
      swapped_ = true;
      old_bank_ = int(!(gen_number & 1));
    }
    const uint64_t want_gen = uint64_t(gen_number) | uint64_t(gen_valid) << 32;
    if (gen != want_gen) {
      char text[120];
      std::snprintf(text, sizeof text, "o_gen 0x%09llx, expected 0x%09llx",
                    (unsigned long long)gen, (unsigned long long)want_gen);
      check(false, text);
    }

    // CTRL presented against the expected one
    if (ctrl_change_next_) {
      ctrl_change_next_ = false;
      shown_ctrl = ctrl_next_;
    }
    const uint32_t ctrl_seen = uint32_t(top_->o_inspect_en) | uint32_t(top_->o_flow_en) << 1;
    if (ctrl_seen != shown_ctrl) {
      char text[120];
      std::snprintf(text, sizeof text, "CTRL presented as %u, expected %u%s", ctrl_seen, shown_ctrl,
                    start_now_ ? " by a starting packet" : "");
      check(false, text);
    }
  }

  // Record a table request
  if (top_->o_table_req_valid) {
    TableRequest request;
    request.write = get_bits(top_->o_table_req, kReqWriteBit, 1);
    request.bank = int(get_bits(top_->o_table_req, kReqBankBit, 1));
    request.table = int(get_bits(top_->o_table_req, kReqTableLsb, 8));
    request.index = int(get_bits(top_->o_table_req, kReqIndexLsb, 16));
    for (int word = 0; word < kTableWords; ++word) {
      request.data.push_back(uint32_t(get_bits(top_->o_table_req, word * 32, 32)));
    }
    request.cycle = cycle_;
    check(!ack_pending_, "table request while one is outstanding");
    requests.push_back(request);
    if (!ack_never) {
      ack_pending_ = true;
      ack_cycle_ = cycle_ + random(ack_delay_min, ack_delay_max);
      ack_read_ = !request.write;
      if (request.write) {
        table_store[std::make_tuple(request.bank, request.table, request.index)] = request.data;
        ack_data_.assign(kTableWords, 0);
      } else {
        ack_data_ = stored_entry(request.bank, request.table, request.index);
      }
    }
  }
  if (ack) {
    ack_pending_ = false;
    last_ack_cycle = cycle_;
  }

  // Observe the master handshakes
  if (!in_reset_) {
    if (top_->i_s_axil_awvalid && top_->o_s_axil_awready) aw_done_ = true;
    if (top_->i_s_axil_wvalid && top_->o_s_axil_wready) w_done_ = true;
    if (top_->i_s_axil_arvalid && top_->o_s_axil_arready) ar_done_ = true;
    if (top_->o_s_axil_bvalid) {
      check(writing && aw_done_ && w_done_, "write response with no write outstanding");
      if (writing) {
        const Pending& access = write_queue_.front();
        // A swap takes effect in the cycle after its response is first issued
        if (access.addr == kGenCtrl && (access.data & 1) && !swap_in_flight_ &&
            top_->o_s_axil_bresp == kOkay) {
          swap_in_flight_ = true;
          gen_change_next_ = true;
        }
        // So does a CTRL write, and a packet starting with the response keeps the old value
        if (access.addr == kCtrl && !ctrl_in_flight_ && top_->o_s_axil_bresp == kOkay) {
          ctrl_in_flight_ = true;
          ctrl_change_next_ = true;
          ctrl_next_ = access.data & 3;
          if (start_now_) ++starts_in_ctrl_response;
        }
        if (top_->i_s_axil_bready) {
          writes_[access.id].resp = top_->o_s_axil_bresp;
          writes_[access.id].cycle = cycle_;
          write_queue_.pop_front();
          aw_done_ = w_done_ = false;
          swap_in_flight_ = false;
          ctrl_in_flight_ = false;
        }
      }
    }
    if (top_->o_s_axil_rvalid) {
      check(reading && ar_done_, "read response with no read outstanding");
      if (reading && top_->i_s_axil_rready) {
        const Pending& access = read_queue_.front();
        reads_[access.id].resp = top_->o_s_axil_rresp;
        reads_[access.id].data = top_->o_s_axil_rdata;
        reads_[access.id].cycle = cycle_;
        read_queue_.pop_front();
        ar_done_ = false;
      }
    }
  }

  // Count packets per bank
  if (!in_reset_) {
    if (start_now_) ++flight_[shown_bank];
    if (leave_now_) --flight_[leave_bank_];
  }
  start_now_ = leave_now_ = false;
  read_error_now_ = write_error_now_ = false;

  top_->i_clk = 1;
  top_->eval();
  ++cycle_;
}

// Register image the bench expects
struct Image {
  uint32_t ctrl = 0;
  uint32_t ctx_base_lo = 0;
  uint32_t ctx_base_hi = 0;
  uint32_t table_sel = 0;
  uint32_t table_index = 0;
  uint32_t data[kTableWords] = {};
};

void compare_image(Bench& bench, const Image& image, const std::string& where) {
  const struct {
    uint16_t addr;
    uint32_t value;
  } fixed[] = {
      {kId, kIdValue},
      {kVersion, kVersionValue},
      {kConfig, config_value()},
      {kCtrl, image.ctrl},
      {kCtxBaseLo, image.ctx_base_lo},
      {kCtxBaseHi, image.ctx_base_hi},
      {kTableSel, image.table_sel},
      {kTableIndex, image.table_index},
  };
  for (const auto& entry : fixed) {
    const Response response = bench.read(entry.addr);
    char name[80];
    std::snprintf(name, sizeof name, "%s, register 0x%03x", where.c_str(), entry.addr);
    bench.check(response.resp == kOkay, std::string(name) + " answered an error");
    bench.expect(response.data, entry.value, name);
  }
  for (int word = 0; word < kTableWords; ++word) {
    const Response response = bench.read(uint16_t(kTableData + 4 * word));
    bench.check(response.resp == kOkay, where + ", TABLE_DATA answered an error");
    bench.expect(response.data, image.data[word], where + ", TABLE_DATA" + std::to_string(word));
  }
  Vthr_control* top = bench.top();
  bench.check(top->o_inspect_en == (image.ctrl & 1), where + ", o_inspect_en");
  bench.check(top->o_flow_en == ((image.ctrl >> 1) & 1), where + ", o_flow_en");
  const uint64_t base = uint64_t(image.ctx_base_hi) << 32 | image.ctx_base_lo;
  bench.check(top->o_ctx_base == base, where + ", o_ctx_base");
}

// Tests

void test_reset_values(Bench& bench) {
  Image image;
  compare_image(bench, image, "reset");
  const uint16_t zero_registers[] = {kGenStatus, kGenNumber, kErrStatus, kTableStatus};
  for (uint16_t addr : zero_registers) {
    const Response response = bench.read(addr);
    bench.check(response.resp == kOkay, "reset read answered an error");
    bench.expect(response.data, 0, "reset value of 0x" + std::to_string(addr));
  }
}

void test_read_write(Bench& bench, Image& image) {
  for (int round = 0; round < 20; ++round) {
    const uint32_t ctrl = bench.random_word();
    const uint32_t lo = bench.random_word();
    const uint32_t hi = bench.random_word();
    const uint32_t sel = bench.random_word();
    const uint32_t index = bench.random_word();
    bench.check(bench.write(kCtrl, ctrl).resp == kOkay, "CTRL write");
    bench.check(bench.write(kCtxBaseLo, lo).resp == kOkay, "CTX_BASE_LO write");
    bench.check(bench.write(kCtxBaseHi, hi).resp == kOkay, "CTX_BASE_HI write");
    bench.check(bench.write(kTableSel, sel).resp == kOkay, "TABLE_SEL write");
    bench.check(bench.write(kTableIndex, index).resp == kOkay, "TABLE_INDEX write");
    image.ctrl = ctrl & 0x3;
    image.ctx_base_lo = lo & ~0x7Fu;
    image.ctx_base_hi = hi;
    image.table_sel = sel & 0xFF;
    image.table_index = index & 0xFFFF;
    for (int word = 0; word < kTableWords; ++word) {
      image.data[word] = bench.random_word();
      bench.check(bench.write(uint16_t(kTableData + 4 * word), image.data[word]).resp == kOkay,
                  "TABLE_DATA write");
    }
    compare_image(bench, image, "round " + std::to_string(round));
  }
}

void test_access_types(Bench& bench, Image& image) {
  const uint16_t read_only[] = {kId, kVersion, kConfig, kGenStatus, kGenNumber, kTableStatus};
  for (uint16_t addr : read_only) {
    bench.check(bench.write(addr, bench.random_word()).resp == kSlverr,
                "write to read-only 0x" + std::to_string(addr));
  }
  const uint16_t write_only[] = {kGenCtrl, kTableCmd};
  for (uint16_t addr : write_only) {
    const Response response = bench.read(addr);
    bench.check(response.resp == kSlverr, "read of write-only 0x" + std::to_string(addr));
  }
  const uint16_t unmapped[] = {0x00C, 0x014, 0x02C, 0x034, 0x03C, 0x050, 0x07C, 0x0CC, 0x0FC,
                               0x1B8, 0x200, 0x8000, 0xFFFC, 0x011, 0x082, 0x0C7, 0x0CB};
  for (uint16_t addr : unmapped) {
    bench.check(bench.write(addr, bench.random_word()).resp == kSlverr,
                "write to unmapped 0x" + std::to_string(addr));
    bench.check(bench.read(addr).resp == kSlverr, "read of unmapped 0x" + std::to_string(addr));
  }
  // Counters are read-only
  for (uint16_t addr = kCounterFirst; addr <= kCounterLast; addr += 4) {
    bench.check(bench.write(addr, bench.random_word()).resp == kSlverr, "write to counter");
    bench.check(bench.read(addr).resp == kOkay, "read of counter");
  }
  compare_image(bench, image, "after refused accesses");
  bench.expect(bench.read(kErrStatus).data, 0, "ERR_STATUS after register errors");
  bench.expect(bench.read(kGenNumber).data, 0, "GEN_NUMBER after refused writes");
}

void load_data(Bench& bench, Image& image) {
  for (int word = 0; word < kTableWords; ++word) {
    image.data[word] = bench.random_word();
    bench.write(uint16_t(kTableData + 4 * word), image.data[word]);
  }
}

// One command, checked against the request the responder saw
void table_command(Bench& bench, Image& image, int table, int index, bool write_entry) {
  bench.write(kTableSel, uint32_t(table));
  bench.write(kTableIndex, uint32_t(index));
  image.table_sel = uint32_t(table);
  image.table_index = uint32_t(index);
  if (write_entry) load_data(bench, image);
  const size_t before = bench.requests.size();
  const Response response = bench.write(kTableCmd, write_entry ? 1 : 2);
  char where[80];
  std::snprintf(where, sizeof where, "table 0x%02x index %d %s", table, index,
                write_entry ? "write" : "read");
  bench.check(response.resp == kOkay, std::string(where) + " answered an error");
  bench.check(bench.requests.size() == before + 1, std::string(where) + " request count");
  if (bench.requests.size() != before + 1) return;
  const TableRequest& request = bench.requests.back();
  const int shadow = int(!(bench.gen_number & 1));
  bench.check(request.write == write_entry && request.table == table && request.index == index &&
                  request.bank == shadow,
              std::string(where) + " request fields");
  bench.check(response.cycle > bench.last_ack_cycle && bench.last_ack_cycle >= request.cycle,
              std::string(where) + " answered before the table");
  if (write_entry) {
    bool same = true;
    for (int word = 0; word < kTableWords; ++word) same = same && request.data[word] == image.data[word];
    bench.check(same, std::string(where) + " request data");
  } else {
    const std::vector<uint32_t> entry = bench.stored_entry(shadow, table, index);
    for (int word = 0; word < kTableWords; ++word) {
      const Response data = bench.read(uint16_t(kTableData + 4 * word));
      bench.expect(data.data, entry[word], std::string(where) + " data word");
      image.data[word] = data.data;
    }
  }
  bench.expect(bench.read(kTableStatus).data, 0, std::string(where) + " TABLE_STATUS");
}

void refused_command(Bench& bench, int table, int index, uint32_t command, const std::string& why) {
  bench.write(kErrStatus, 0xFFFFFFFF);
  bench.write(kTableSel, uint32_t(table));
  bench.write(kTableIndex, uint32_t(index));
  const size_t before = bench.requests.size();
  const Response response = bench.write(kTableCmd, command);
  bench.check(response.resp == kSlverr, why + " not refused");
  bench.idle(30);
  bench.check(bench.requests.size() == before, why + " issued a request");
  bench.expect(bench.read(kTableStatus).data, 1, why + " TABLE_STATUS");
  bench.check(bench.read(kErrStatus).data & kErrTableCmd, why + " ERR_STATUS.TABLE_CMD");
}

void test_table_commands(Bench& bench, Image& image) {
  const int tables[] = {0x01, 0x02, 0x03, 0x10, 0x11, 0x20, 0x25, 0x2B, 0x30, 0x32, 0x34,
                        0x35, 0x36, 0x38, 0x3A, 0x41, 0x42};
  for (int table : tables) {
    const int depth = spec_depth(table);
    const int last = depth - 1;
    const int middle = bench.random(0, last);
    table_command(bench, image, table, last, true);
    table_command(bench, image, table, last, false);
    table_command(bench, image, table, middle, false);
    refused_command(bench, table, depth, 1, "index at depth of table " + std::to_string(table));
    refused_command(bench, table, 0xFFFF, 2, "index 0xFFFF of table " + std::to_string(table));
    table_command(bench, image, table, 0, true);
  }
  const int unknown[] = {0x00, 0x04, 0x0F, 0x12, 0x1F, 0x2C, 0x2F, 0x33, 0x37, 0x3B, 0x3F, 0x40, 0x43, 0xFF};
  for (int table : unknown) {
    refused_command(bench, table, 0, 1, "unknown table " + std::to_string(table));
  }

  // Selector 0x40 names no table, so it is refused at any index and for reads too
  for (int index : {1, 783, 3135}) {
    refused_command(bench, 0x40, index, 1, "write of table 0x40 index " + std::to_string(index));
    refused_command(bench, 0x40, index, 2, "read of table 0x40 index " + std::to_string(index));
  }

  // Only word 18 set, written and read back, so a data path one word short shows
  for (int table : {0x34, 0x35, 0x36}) {
    const int index = bench.random(0, spec_depth(table) - 1);
    bench.write(kTableSel, uint32_t(table));
    bench.write(kTableIndex, uint32_t(index));
    image.table_sel = uint32_t(table);
    image.table_index = uint32_t(index);
    for (int word = 0; word < kTableWords; ++word) {
      image.data[word] = word == kTableWords - 1 ? bench.random_word() | 1u : 0;
      bench.write(uint16_t(kTableData + 4 * word), image.data[word]);
    }
    const size_t before = bench.requests.size();
    bench.check(bench.write(kTableCmd, 1).resp == kOkay, "write with only TABLE_DATA18 set answered an error");
    bench.check(bench.requests.size() == before + 1, "write with only TABLE_DATA18 set issued no request");
    if (bench.requests.size() == before + 1) {
      const TableRequest& request = bench.requests.back();
      for (int word = 0; word < kTableWords; ++word) {
        bench.expect(request.data[word], image.data[word],
                     "table " + std::to_string(table) + " request word " + std::to_string(word) + " with only W18 set");
      }
      bench.check(request.index == index && request.table == table, "request fields with only W18 set");
    }
    table_command(bench, image, table, index, false);
  }
  const uint32_t commands[] = {0, 3, 4, 0x101, 0xFFFFFFFF};
  for (uint32_t command : commands) {
    refused_command(bench, 0x01, 0, command, "command value " + std::to_string(command));
  }
  table_command(bench, image, 0x42, 5, false);
  bench.write(kErrStatus, 0xFFFFFFFF);
}

void test_table_timeout(Bench& bench, Image& image) {
  bench.ack_never = true;
  bench.write(kTableSel, 0x35);
  bench.write(kTableIndex, 3);
  image.table_sel = 0x35;
  image.table_index = 3;
  const size_t before = bench.requests.size();
  const Response response = bench.write(kTableCmd, 1);
  bench.ack_never = false;
  bench.check(response.resp == kSlverr, "time-out answered OKAY");
  bench.check(bench.requests.size() == before + 1, "time-out command issued no request");
  if (bench.requests.size() == before + 1) {
    const uint64_t wait = response.cycle - bench.requests.back().cycle;
    bench.check(wait >= kTableTimeout && wait <= kTableTimeout + 40,
                "time-out after " + std::to_string(wait) + " cycles");
  }
  bench.check(bench.read(kErrStatus).data & kErrTableCmd, "time-out ERR_STATUS.TABLE_CMD");
  bench.write(kErrStatus, 0xFFFFFFFF);
  table_command(bench, image, 0x35, 3, false);
}

void test_ordering(Bench& bench, Image& image) {
  // A write and a read waiting together
  for (int round = 0; round < 10; ++round) {
    const uint32_t value = bench.random_word() & 3;
    const int write_id = bench.issue_write(kCtrl, value);
    const int read_id = bench.issue_read(kCtrl);
    bench.wait_done();
    const Response& written = bench.write_response(write_id);
    const Response& read = bench.read_response(read_id);
    bench.check(written.cycle < read.cycle, "read answered before the waiting write");
    bench.expect(read.data, value, "read after a waiting write");
    image.ctrl = value;
  }

  // An access while a table command waits for its answer
  bench.ack_delay_min = 150;
  bench.ack_delay_max = 200;
  bench.write(kTableSel, 0x03);
  bench.write(kTableIndex, 1);
  image.table_sel = 0x03;
  image.table_index = 1;
  const int command_id = bench.issue_write(kTableCmd, 1);
  bench.idle(5);
  const int read_id = bench.issue_read(kTableSel);
  bench.wait_done();
  bench.ack_delay_min = 1;
  bench.ack_delay_max = 20;
  bench.check(bench.write_response(command_id).resp == kOkay, "slow command answered an error");
  bench.check(bench.read_response(read_id).cycle > bench.write_response(command_id).cycle,
              "read answered while a table command was in progress");
  bench.check(bench.write_response(command_id).cycle > bench.last_ack_cycle,
              "slow command answered before the table");
}

void test_generations(Bench& bench, Image& image) {
  // Packets of the current generation keep the first swap pending
  for (int packet = 0; packet < 5; ++packet) {
    bench.start_packet();
    bench.step();
  }
  bench.check(bench.write(kGenCtrl, 1).resp == kOkay, "first swap refused");
  bench.idle(4);
  bench.expect(bench.read(kGenNumber).data, 1, "GEN_NUMBER after a swap");
  bench.expect(bench.read(kGenStatus).data, kPending | kGenValid, "GEN_STATUS while pending");

  // Refusals while pending
  refused_command(bench, 0x01, 0, 1, "table command while pending");
  bench.write(kErrStatus, 0xFFFFFFFF);
  bench.check(bench.write(kGenCtrl, 1).resp == kSlverr, "second swap while pending");
  bench.check(bench.read(kErrStatus).data & kErrSwap, "ERR_STATUS.SWAP");
  bench.expect(bench.read(kGenNumber).data, 1, "GEN_NUMBER after a refused swap");
  bench.check(bench.write(kGenCtrl, 0).resp == kOkay, "GEN_CTRL write of zero");
  bench.expect(bench.read(kGenNumber).data, 1, "GEN_NUMBER after writing zero");

  // New packets do not hold the old bank
  for (int packet = 0; packet < 3; ++packet) {
    bench.start_packet();
    bench.step();
  }
  for (int packet = 0; packet < 2; ++packet) {
    bench.leave_packet(1);
    bench.step();
  }
  for (int packet = 0; packet < 4; ++packet) {
    bench.leave_packet(0);
    bench.step();
  }
  bench.idle(4);
  bench.expect(bench.read(kGenStatus).data, kPending | kGenValid, "GEN_STATUS with one old packet");
  bench.leave_packet(0);
  bench.step();
  bench.idle(4);
  bench.expect(bench.read(kGenStatus).data, kGenValid, "GEN_STATUS after the old bank drained");
  bench.write(kErrStatus, 0xFFFFFFFF);

  // The shadow bank is now bank 0
  table_command(bench, image, 0x11, 2, true);
  table_command(bench, image, 0x11, 2, false);

  // Packets that start while the swap is answered stay in the old bank
  for (int round = 0; round < 6; ++round) {
    const uint32_t number = bench.gen_number;
    const int id = bench.issue_write(kGenCtrl, 1);
    while (bench.write_response(id).resp < 0) {
      bench.start_packet();
      bench.step();
      if (bench.cycle() > 1900000) break;
    }
    bench.idle(3);
    bench.expect(bench.read(kGenNumber).data, number + 1, "GEN_NUMBER after swap round");
    const int old_bank = int(number & 1);
    const int new_bank = 1 - old_bank;
    bench.check(bench.in_flight(old_bank) > 0, "no old packet around the swap");
    bench.expect(bench.read(kGenStatus).data, kPending | kGenValid, "GEN_STATUS after swap round");
    while (bench.in_flight(new_bank) > 0) {
      bench.leave_packet(new_bank);
      bench.step();
    }
    while (bench.in_flight(old_bank) > 1) {
      bench.leave_packet(old_bank);
      bench.step();
    }
    bench.idle(3);
    bench.expect(bench.read(kGenStatus).data, kPending | kGenValid, "GEN_STATUS before the last old packet");
    bench.leave_packet(old_bank);
    bench.step();
    bench.idle(3);
    bench.expect(bench.read(kGenStatus).data, kGenValid, "GEN_STATUS after the last old packet");
  }
}

void test_errors(Bench& bench) {
  bench.write(kErrStatus, 0xFFFFFFFF);
  bench.axi_errors(true, false);
  bench.step();
  bench.idle(2);
  bench.expect(bench.read(kErrStatus).data, kErrAxiRead, "ERR_STATUS after a read error");
  bench.axi_errors(false, true);
  bench.step();
  bench.write(kTableSel, 0x00);
  bench.check(bench.write(kTableCmd, 1).resp == kSlverr, "unknown table command");
  bench.expect(bench.read(kErrStatus).data, kErrAxiRead | kErrAxiWrite | kErrTableCmd,
               "ERR_STATUS with three errors");
  bench.check(bench.write(kErrStatus, kErrAxiRead | kErrTableCmd).resp == kOkay, "ERR_STATUS write");
  bench.expect(bench.read(kErrStatus).data, kErrAxiWrite, "ERR_STATUS after clearing two bits");
  bench.write(kErrStatus, 0);
  bench.expect(bench.read(kErrStatus).data, kErrAxiWrite, "ERR_STATUS after writing zero");
  bench.write(kErrStatus, 0xFFFFFFFF);
  bench.expect(bench.read(kErrStatus).data, 0, "ERR_STATUS after clearing all");
}

// Counter inputs of one cycle, and the counts the specification gives them
struct CounterEvents {
  bool leave = false;
  uint64_t verdict = 0;
  uint32_t bytes = 0;
  uint32_t candidates[3] = {};
  uint32_t short_events = 0;
  uint32_t confirmed = 0;
  bool hit = false;
  bool miss = false;
  bool read_error = false;
  bool write_error = false;
  int bank = 0;
};

const int kCounterCount = 23;

void drive_counters(Bench& bench, const CounterEvents& events) {
  Vthr_control* top = bench.top();
  top->i_leave_verdict = events.verdict;
  top->i_leave_bytes = events.bytes;
  top->i_cand_count = events.candidates[0] | events.candidates[1] << kCandidateBits |
                      events.candidates[2] << (2 * kCandidateBits);
  top->i_short_count = events.short_events;
  top->i_confirmed_count = events.confirmed;
  top->i_cache_hit = events.hit;
  top->i_cache_miss = events.miss;
  bench.axi_errors(events.read_error, events.write_error);
  if (events.leave) bench.leave_packet(events.bank);
}

// Events of every kind, with a leave only from bank 0
CounterEvents random_events(Bench& bench) {
  CounterEvents events;
  events.leave = bench.in_flight(0) > 0 && bench.random(0, 1) == 0;
  events.verdict = uint64_t(bench.random_word()) << 32 | bench.random_word();
  events.bytes = events.leave || bench.random(0, 1) ? uint32_t(bench.random(1, kBuild.beat_bytes)) : 0;
  for (auto& count : events.candidates) count = uint32_t(bench.random(0, kBuild.lanes));
  events.short_events = uint32_t(bench.random(0, kShortEvents));
  events.confirmed = uint32_t(bench.random(0, kLaneEvents * kBuild.lanes));
  events.hit = bench.random(0, 1);
  events.miss = !events.hit && bench.random(0, 1);
  events.read_error = bench.random(0, 9) == 0;
  events.write_error = bench.random(0, 9) == 0;
  return events;
}

void count_events(const CounterEvents& events, uint64_t* want) {
  const uint64_t rules = events.verdict & 0x1FFF;
  want[1] += events.bytes;
  if (events.leave) {
    want[0] += 1;
    want[2] += rules != 0;
    want[3] += rules;
    const int flag_counters[][2] = {{11, 56}, {12, 57}, {13, 58}, {14, 59}, {15, 51},
                                    {16, 52}, {17, 53}, {18, 54}, {19, 55}, {22, 50}};
    for (const auto& pair : flag_counters) want[pair[0]] += (events.verdict >> pair[1]) & 1;
  }
  for (int cls = 0; cls < 3; ++cls) want[4 + cls] += events.candidates[cls];
  want[7] += events.confirmed;
  want[8] += events.short_events;
  want[9] += events.hit;
  want[10] += events.miss;
  want[20] += events.read_error;
  want[21] += events.write_error;
}

uint64_t read_counter(Bench& bench, int index) {
  const uint32_t low = bench.read(uint16_t(kCounterFirst + 8 * index)).data;
  const uint32_t high = bench.read(uint16_t(kCounterFirst + 8 * index + 4)).data;
  return uint64_t(high) << 32 | low;
}

// Drive random events with packets starting beside them, then let the counters settle
void count_random_events(Bench& bench, int cycles, int most_in_flight, uint64_t* want) {
  for (int cycle = 0; cycle < cycles; ++cycle) {
    const CounterEvents events = random_events(bench);
    if (bench.in_flight(0) < most_in_flight && bench.random(0, 1)) bench.start_packet();
    drive_counters(bench, events);
    count_events(events, want);
    bench.step();
  }
  drive_counters(bench, CounterEvents{});
  bench.idle(5);
}

// Compare every counter with its expected count
void check_counters(Bench& bench, const uint64_t* want, const std::string& where) {
  for (int index = 0; index < kCounterCount; ++index) {
    const uint64_t value = read_counter(bench, index);
    char text[200];
    std::snprintf(text, sizeof text, "%s, counter %d reads %llu, expected %llu", where.c_str(), index,
                  (unsigned long long)value, (unsigned long long)want[index]);
    bench.check(value == want[index], text);
  }
}

void test_counters(Bench& bench) {
  bench.reset(5);
  const uint64_t zero[kCounterCount] = {};
  check_counters(bench, zero, "after reset");

  // Random events of every kind
  uint64_t want[kCounterCount] = {};
  bench.start_packet();
  bench.step();
  count_random_events(bench, 5000, 100, want);
  check_counters(bench, want, "random events");

  // Carry into the high word, read while the counter moves. Every increment
  // is 8,191 rules, so a read that tore across the carry is not a multiple.
  // Near each carry the snapshots run back to back, one every six cycles, and
  // each of the six carries starts them one cycle later than the one before.
  // Together the low reads then land on every cycle near a carry, which the
  // check at the end confirms in case the register slave's pace changes.
  bench.reset(5);
  bench.ready_percent = 100;
  const uint64_t step = 8191;
  const int kCarries = 6;
  const int kLead = 30;
  const int kSweep = 16;
  const uint64_t last_carry = uint64_t(kCarries) << 32;
  struct Snapshot {
    int low_id;
    int high_id;
    uint64_t issued_at;
    bool near_carry;
  };
  std::deque<Snapshot> open;
  std::set<int64_t> offsets;
  uint64_t counted = 0;
  int carry = 1;
  bool train = false;
  uint64_t carry_cycle = 0;
  int train_snapshots = 0;
  int64_t first_offset = 0;
  int64_t last_offset = 0;
  int snapshots = 0;
  CounterEvents events;
  events.leave = true;
  events.verdict = step;
  events.bytes = 1;
  bench.start_packet();
  bench.step();
  for (int cycle = 0; counted < last_carry + 40 * step || train || !open.empty(); ++cycle) {
    // Start the train a set number of cycles before the event that carries
    const uint64_t boundary = uint64_t(carry) << 32;
    const uint64_t remaining = carry <= kCarries ? (boundary - counted + step - 1) / step : 0;
    if (!train && carry <= kCarries && remaining == uint64_t(kLead - (carry - 1))) {
      train = true;
      carry_cycle = bench.cycle() + remaining - 1;
      train_snapshots = 0;
    }

    bench.start_packet();
    drive_counters(bench, events);
    bench.step();
    counted += step;
    if (carry <= kCarries && counted >= boundary) ++carry;

    // Issue a snapshot now and then, and back to back during a train
    const bool quiet = carry > kCarries || remaining > uint64_t(kLead + 100);
    const bool low_answered = !open.empty() && bench.read_response(open.back().low_id).resp >= 0;
    const bool train_issue = train && bench.cycle() <= carry_cycle + kLead &&
                             (open.empty() || (open.size() == 1 && low_answered));
    if (train_issue || (!train && quiet && open.empty() && cycle % 20000 == 7)) {
      const int low_id = bench.issue_read(uint16_t(kCounterFirst + 8 * 3));
      const int high_id = bench.issue_read(uint16_t(kCounterFirst + 8 * 3 + 4));
      open.push_back(Snapshot{low_id, high_id, counted, train});
    }

    // Check every answered snapshot against the count
    while (!open.empty() && bench.read_response(open.front().high_id).resp >= 0) {
      const Snapshot& snapshot = open.front();
      const Response& low = bench.read_response(snapshot.low_id);
      const Response& high = bench.read_response(snapshot.high_id);
      const uint64_t value = uint64_t(high.data) << 32 | low.data;
      char text[200];
      std::snprintf(text, sizeof text,
                    "counter 3 snapshot %llu between %llu and %llu and a multiple of %llu",
                    (unsigned long long)value, (unsigned long long)(snapshot.issued_at - 4 * step),
                    (unsigned long long)counted, (unsigned long long)step);
      bench.check(low.resp == kOkay && high.resp == kOkay, "counter 3 snapshot answered an error");
      bench.check(value % step == 0 && value + 4 * step >= snapshot.issued_at && value <= counted, text);
      if (snapshot.near_carry) {
        const int64_t offset = int64_t(low.cycle) - int64_t(carry_cycle);
        offsets.insert(offset);
        if (train_snapshots == 0) first_offset = offset;
        last_offset = offset;
        ++train_snapshots;
      }
      open.pop_front();
      ++snapshots;
    }

    // Report the train once its last snapshot is in
    if (train && open.empty() && bench.cycle() > carry_cycle + kLead) {
      train = false;
      std::printf("  carry %d of counter 3: %d snapshots, low words answered %lld to %lld cycles from it\n",
                  carry - 1, train_snapshots, (long long)first_offset, (long long)last_offset);
    }
  }
  bench.ready_percent = 70;
  drive_counters(bench, CounterEvents{});
  bench.leave_packet(0);
  bench.step();
  bench.idle(5);
  const uint64_t value = read_counter(bench, 3);
  char text[120];
  std::snprintf(text, sizeof text, "counter 3 reads %llu after the carries, expected %llu", (unsigned long long)value,
                (unsigned long long)counted);
  bench.check(value == counted, text);
  bench.check(snapshots > 20, "too few snapshots taken while counting");

  // Every cycle near a carry must have had a low read answered in it
  int missed = 0;
  for (int offset = -kSweep; offset <= kSweep; ++offset) missed += offsets.count(offset) == 0;
  char sweep[120];
  std::snprintf(sweep, sizeof sweep, "%d of the %d cycles within %d of a carry had no low read answered",
                missed, 2 * kSweep + 1, kSweep);
  bench.check(missed == 0, sweep);
  std::printf("  %d snapshots of counter 3 across %d carries into the high word\n", snapshots, kCarries);
}

// CTRL writes while packets start in every cycle around the response
void test_ctrl_timing(Bench& bench, Image& image) {
  const int starts_before = bench.starts_in_ctrl_response;
  for (int round = 0; round < 200; ++round) {
    const uint32_t value = bench.random_word();
    const int id = bench.issue_write(kCtrl, value);
    while (bench.write_response(id).resp < 0) {
      if (bench.random(0, 3) != 0) bench.start_packet();
      const int bank = bench.random(0, 1);
      if (bench.in_flight(bank) > 8) bench.leave_packet(bank);
      bench.step();
    }
    bench.check(bench.write_response(id).resp == kOkay, "CTRL write under packet starts");
    image.ctrl = value & 3;
    bench.idle(bench.random(0, 3));
  }

  // Let every packet leave
  for (int bank = 0; bank < 2; ++bank) {
    while (bench.in_flight(bank) > 0) {
      bench.leave_packet(bank);
      bench.step();
    }
  }
  bench.idle(5);
  const int starts = bench.starts_in_ctrl_response - starts_before;
  std::printf("  %d packets started in the cycle of a CTRL write response\n", starts);
  bench.check(starts >= 50, "too few packets started with a CTRL write response");
  bench.check((bench.read(kGenStatus).data & kPending) == 0, "generation pending after the packets left");
  bench.expect(bench.read(kCtrl).data, image.ctrl, "CTRL after writes under packet starts");
}

void test_reset_in_access(Bench& bench, Image& image) {
  bench.write(kCtrl, 3);
  bench.write(kCtxBaseHi, 0x1234);
  bench.write(kTableSel, 0x41);
  bench.write(kTableIndex, 7);
  bench.ack_delay_min = 400;
  bench.ack_delay_max = 500;
  bench.issue_write(kTableCmd, 1);
  bench.idle(50);
  bench.check(bench.requests.back().cycle + 60 > bench.cycle(), "slow command was not issued");
  bench.ack_delay_min = 1;
  bench.ack_delay_max = 20;
  bench.reset(3);

  // Ready in the first cycle after reset, with an access already waiting
  const int read_id = bench.issue_read(kCtrl);
  const int write_id = bench.issue_write(kCtxBaseLo, 0xFFFFFF80);
  Vthr_control* top = bench.top();
  top->i_clk = 0;
  top->eval();
  bench.check(top->o_s_axil_awready && top->o_s_axil_wready && top->o_s_axil_arready,
              "register slave not ready after reset");
  bench.wait_done();
  bench.check(bench.read_response(read_id).resp == kOkay, "first read after reset");
  bench.expect(bench.read_response(read_id).data, 0, "CTRL after reset");
  bench.check(bench.write_response(write_id).resp == kOkay, "first write after reset");
  image = Image();
  image.ctx_base_lo = 0xFFFFFF80;
  compare_image(bench, image, "after reset");
  bench.expect(bench.read(kGenNumber).data, 0, "GEN_NUMBER after reset");
  bench.expect(bench.read(kGenStatus).data, 0, "GEN_STATUS after reset");
  bench.expect(bench.read(kTableStatus).data, 0, "TABLE_STATUS after reset");
  table_command(bench, image, 0x41, 7, false);
}

// Tables that take commands
const int kListedTables[] = {0x01, 0x02, 0x03, 0x10, 0x11, 0x20, 0x25, 0x2B, 0x30,
                             0x32, 0x34, 0x35, 0x36, 0x38, 0x3A, 0x41, 0x42};

// Reset state, an access in the first cycle, then checked traffic
void check_after_reset(Bench& bench, Image& image, const std::string& where) {
  // Read a register at its reset value while CTX_BASE_LO is written, both in the first cycle
  const uint16_t reset_zero[] = {kCtrl,
                                 kCtxBaseHi,
                                 kTableSel,
                                 kTableIndex,
                                 kGenStatus,
                                 kGenNumber,
                                 kErrStatus,
                                 kTableStatus,
                                 uint16_t(kTableData + 4 * bench.random(0, kTableWords - 1)),
                                 uint16_t(kCounterFirst + 4 * bench.random(0, 2 * kCounterCount - 1))};
  const uint16_t first_read = reset_zero[bench.random(0, int(std::size(reset_zero)) - 1)];
  const uint32_t base_lo = bench.random_word();
  if (bench.random(0, 1)) bench.start_packet();
  const int read_id = bench.issue_read(first_read);
  const int write_id = bench.issue_write(kCtxBaseLo, base_lo);
  bench.wait_done();
  char name[80];
  std::snprintf(name, sizeof name, "%s, first read of 0x%03x", where.c_str(), first_read);
  bench.check(bench.read_response(read_id).resp == kOkay, std::string(name) + " answered an error");
  bench.expect(bench.read_response(read_id).data, 0, name);
  bench.check(bench.write_response(write_id).resp == kOkay, where + ", first write answered an error");

  // Reload the configuration
  image = Image();
  image.ctx_base_lo = base_lo & ~0x7Fu;
  image.ctrl = bench.random_word() & 3;
  image.ctx_base_hi = bench.random_word();
  bench.check(bench.write(kCtrl, image.ctrl).resp == kOkay, where + ", CTRL write");
  bench.check(bench.write(kCtxBaseHi, image.ctx_base_hi).resp == kOkay, where + ", CTX_BASE_HI write");
  compare_image(bench, image, where);
  for (uint16_t addr : {kGenNumber, kGenStatus, kErrStatus, kTableStatus}) {
    std::snprintf(name, sizeof name, "%s, register 0x%03x", where.c_str(), addr);
    bench.expect(bench.read(addr).data, 0, name);
  }
  const uint64_t zero[kCounterCount] = {};
  check_counters(bench, zero, where);

  // Count events of this generation's packets
  uint64_t want[kCounterCount] = {};
  count_random_events(bench, 40, 8, want);
  check_counters(bench, want, where + ", events");
  bench.write(kErrStatus, 0xFFFFFFFF);

  // Write and read back an entry of the shadow bank
  const int table = kListedTables[bench.random(0, int(std::size(kListedTables)) - 1)];
  const int index = bench.random(0, spec_depth(table) - 1);
  table_command(bench, image, table, index, true);
  table_command(bench, image, table, index, false);

  // Swap, held only by packets started since the reset
  const int extra = bench.random(0, 2);
  for (int packet = 0; packet < extra; ++packet) {
    bench.start_packet();
    bench.step();
  }
  bench.check(bench.write(kGenCtrl, 1).resp == kOkay, where + ", swap refused");
  bench.idle(4);
  bench.expect(bench.read(kGenNumber).data, 1, where + ", GEN_NUMBER after a swap");
  bench.expect(bench.read(kGenStatus).data, kGenValid | (bench.pending() ? kPending : 0),
               where + ", GEN_STATUS after a swap with " + std::to_string(bench.in_flight(0)) + " packets");
  for (int bank = 0; bank < 2; ++bank) {
    while (bench.in_flight(bank) > 0) {
      bench.leave_packet(bank);
      bench.step();
    }
  }
  bench.idle(4);
  bench.expect(bench.read(kGenStatus).data, kGenValid, where + ", GEN_STATUS after the packets left");
}

// Fresh models, each reset for one cycle from its own random state
void test_power_up(Bench& bench, uint32_t seed) {
  const int kRuns = 10;
  int random_outputs = 0;
  for (int run = 0; run < kRuns; ++run) {
    Bench fresh(seed * 2654435761u + uint32_t(run), seed * 40503u + uint32_t(run) + 1);
    Vthr_control* top = fresh.top();
    top->i_clk = 0;
    top->i_rst_n = 0;
    top->eval();
    random_outputs += top->o_ctx_base != 0 || top->o_gen != 0;
    fresh.reset(1, true);
    Image image;
    check_after_reset(fresh, image, "power-up " + std::to_string(run));
    bench.absorb(fresh);
  }
  bench.select();

  // A model that started from zeros would show nothing here
  std::printf("  %d of %d models held configuration outputs other than zero before reset\n", random_outputs,
              kRuns);
  bench.check(random_outputs > 0, "no model started from random state");
}

// Accesses the register master may have under way when a reset comes
void issue_random_access(Bench& bench) {
  switch (bench.random(0, 5)) {
    case 0: {
      const int table = kListedTables[bench.random(0, int(std::size(kListedTables)) - 1)];
      bench.issue_write(kTableSel, uint32_t(table));
      bench.issue_write(kTableIndex, uint32_t(bench.random(0, spec_depth(table) - 1)));
      bench.issue_write(kTableCmd, uint32_t(bench.random(1, 2)));
      break;
    }
    case 1:
      bench.issue_write(kGenCtrl, 1);
      break;
    case 2: {
      const uint16_t writable[] = {kCtrl, kCtxBaseLo, kCtxBaseHi, kTableSel, kTableIndex, kErrStatus,
                                   uint16_t(kTableData + 4 * bench.random(0, kTableWords - 1))};
      bench.issue_write(writable[bench.random(0, int(std::size(writable)) - 1)], bench.random_word());
      break;
    }
    case 3:
      bench.issue_write(kCtrl, bench.random_word());
      bench.issue_read(kCtrl);
      break;
    default:
      bench.issue_read(uint16_t(4 * bench.random(0, kCounterLast / 4)));
      break;
  }
}

// One-cycle resets at random points of random traffic
void test_reset_mid_traffic(Bench& bench, Image& image) {
  const int kRounds = 50;
  int cut_accesses = 0;
  int cut_commands = 0;
  int cut_packets = 0;
  for (int round = 0; round < kRounds; ++round) {
    bench.ack_delay_min = 1;
    bench.ack_delay_max = bench.random(1, 300);
    bench.ready_percent = bench.random(20, 100);
    const int length = bench.random(1, 400);
    for (int cycle = 0; cycle < length; ++cycle) {
      if (bench.master_idle()) issue_random_access(bench);
      CounterEvents events = random_events(bench);
      events.bank = bench.random(0, 1);
      events.leave = bench.in_flight(events.bank) > 0 && bench.random(0, 1) == 0;
      if (bench.in_flight(0) + bench.in_flight(1) < 16 && bench.random(0, 1)) bench.start_packet();
      drive_counters(bench, events);
      bench.step();
    }
    cut_accesses += !bench.master_idle();
    cut_commands += bench.ack_pending();
    cut_packets += bench.in_flight(0) + bench.in_flight(1) > 0;

    bench.reset(1, true);
    bench.ack_delay_max = 20;
    bench.ready_percent = 70;
    check_after_reset(bench, image, "reset " + std::to_string(round));
  }
  std::printf("  %d resets: %d with a register access open, %d with a table request open, "
              "%d with packets in flight\n",
              kRounds, cut_accesses, cut_commands, cut_packets);
  bench.check(cut_accesses > 0 && cut_commands > 0 && cut_packets > 0, "resets missed the traffic");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const uint32_t seed = thr::seed_plusarg(argc, argv);
  std::printf("thr_control testbench, %s build, seed %u\n", kBuild.small ? "small" : "large", seed);

  Bench bench(seed, seed);
  Image image;
  bench.reset(5);

  const std::vector<std::pair<std::string, std::function<void()>>> tests = {
      {"reset_values", [&] { test_reset_values(bench); }},
      {"read_write", [&] { test_read_write(bench, image); }},
      {"access_types", [&] { test_access_types(bench, image); }},
      {"table_commands", [&] { test_table_commands(bench, image); }},
      {"table_timeout", [&] { test_table_timeout(bench, image); }},
      {"ordering", [&] { test_ordering(bench, image); }},
      {"generations", [&] { test_generations(bench, image); }},
      {"error_status", [&] { test_errors(bench); }},
      {"ctrl_timing", [&] { test_ctrl_timing(bench, image); }},
      {"reset_in_access", [&] { test_reset_in_access(bench, image); }},
      {"power_up", [&] { test_power_up(bench, seed); }},
      {"reset_mid_traffic", [&] { test_reset_mid_traffic(bench, image); }},
      {"counters", [&] { test_counters(bench); }},
  };

  int passed = 0;
  int failed = 0;
  for (const auto& test : tests) {
    const int errors_before = bench.errors();
    const int checks_before = bench.checks();
    test.second();
    const int errors = bench.errors() - errors_before;
    const int checks = bench.checks() - checks_before;
    std::printf("test %s: %d checks, %s\n", test.first.c_str(), checks,
                errors == 0 && checks > 0 ? "passed" : "FAILED");
    if (errors == 0 && checks > 0) {
      ++passed;
    } else {
      ++failed;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
