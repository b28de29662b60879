// Flow context manager unit testbench
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "Vthr_flow.h"
#include "thr_bench.h"
#include "thr_model.h"
#include "verilated.h"

namespace {

const thr::Build kBuild = thr::Build::selected();

constexpr int CTX_BYTES = 128;
constexpr int TAIL_BYTES = 63;
constexpr int HIT_VEC_W = 58;
constexpr int PKTS_IN_FLIGHT = 64;
constexpr uint64_t WATCHDOG_CYCLES = 20000;
constexpr int READ_ERROR_DELAY = 67;
constexpr uint64_t CTX_BASE = 0x0000004000000000ull;

int log2_ceil(int value) {
  int width = 0;
  while ((1 << width) < value) ++width;
  return width;
}

const int CACHE_ID_W = log2_ceil(kBuild.cache_entries);
const uint32_t INDEX_MASK = (1u << kBuild.flow_index_w) - 1;

int passed = 0;
int failed = 0;
int failures_shown = 0;

void report(bool ok, const std::string& what) {
  if (ok) {
    ++passed;
    return;
  }
  ++failed;
  if (failures_shown++ < 40) std::printf("FAIL %s\n", what.c_str());
}

// Bit access on wide and narrow Verilator signals
using thr::get_bits;
using thr::put_bits;

template <typename T>
uint64_t get_bits(const T& narrow, int lsb, int width) {
  uint64_t value = uint64_t(narrow) >> lsb;
  return width >= 64 ? value : value & ((uint64_t(1) << width) - 1);
}

template <typename T>
void put_bits(T& narrow, int lsb, int width, uint64_t value) {
  uint64_t mask = (width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1)) << lsb;
  narrow = T((uint64_t(narrow) & ~mask) | ((value << lsb) & mask));
}

// Field offsets of a packed struct, listed most significant first
class Layout {
 public:
  Layout(std::initializer_list<std::pair<const char*, int>> fields) {
    int total = 0;
    for (const auto& field : fields) total += field.second;
    int position = total;
    for (const auto& field : fields) {
      position -= field.second;
      fields_[field.first] = {position, field.second};
    }
    width_ = total;
  }
  int lsb(const std::string& name) const { return fields_.at(name).first; }
  int width(const std::string& name) const { return fields_.at(name).second; }
  int total() const { return width_; }

 private:
  std::map<std::string, std::pair<int, int>> fields_;
  int width_ = 0;
};

const Layout kHeader = {{"pkt_num", 16}, {"gen", 32},      {"inspect", 1},  {"not_inspected", 1},
                        {"unsupported", 1}, {"fragment", 1}, {"length_error", 1}, {"ip_valid", 1},
                        {"ipv6", 1},     {"l4_valid", 1},    {"tcp", 1},      {"src_addr", 128},
                        {"dst_addr", 128}, {"protocol", 8},  {"src_port", 16}, {"dst_port", 16},
                        {"tcp_flags", 8}, {"seq", 32},       {"payload_len", 16}};
const Layout kEnd = {{"pkt_num", 16}, {"mac_error", 1}, {"truncated", 1}};
const Layout kDesc = {{"pkt_num", 16},      {"gen", 32},         {"inspect", 1},
                      {"not_inspected", 1}, {"unsupported", 1},  {"fragment", 1},
                      {"length_error", 1},  {"new_flow", 1},     {"gap", 1},
                      {"retransmission", 1}, {"context_error", 1}, {"has_context", 1},
                      {"entry", CACHE_ID_W}, {"carry", 1},        {"advance", 1}};
const Layout kTail = {{"vec_gen", 32}, {"hit_vec", HIT_VEC_W}, {"tail_len", 6}, {"tail", 8 * TAIL_BYTES}};
const int kTailWriteEntry = kTail.total();
const int kTailWriteFlag = kTail.total() + CACHE_ID_W;

using Image = std::array<uint8_t, CTX_BYTES>;

// Flow endpoints and the sender's sequence state
struct Flow {
  bool ipv6 = false;
  std::array<uint8_t, 16> src{};
  std::array<uint8_t, 16> dst{};
  uint16_t src_port = 0;
  uint16_t dst_port = 0;
  uint32_t next = 0;
};

void put16(std::vector<uint8_t>& out, uint32_t value) {
  out.push_back(uint8_t(value >> 8));
  out.push_back(uint8_t(value));
}

void put32(std::vector<uint8_t>& out, uint32_t value) {
  put16(out, value >> 16);
  put16(out, value & 0xffff);
}

enum class L4 { kTcp, kUdp };

// Build an Ethernet frame with one IPv4 or IPv6 TCP or UDP segment
std::vector<uint8_t> make_frame(const Flow& flow, uint32_t seq, uint8_t flags,
                                const std::vector<uint8_t>& payload, L4 l4 = L4::kTcp,
                                bool first_fragment = false, uint16_t ether_type = 0) {
  std::vector<uint8_t> out;
  for (int i = 0; i < 6; ++i) out.push_back(0x02);
  for (int i = 0; i < 6; ++i) out.push_back(0x04);
  const int l4_len = (l4 == L4::kTcp ? 20 : 8) + int(payload.size());
  put16(out, ether_type ? ether_type : (flow.ipv6 ? 0x86DD : 0x0800));
  if (flow.ipv6) {
    put32(out, 0x60000000u);
    put16(out, uint32_t(l4_len));
    out.push_back(l4 == L4::kTcp ? 6 : 17);
    out.push_back(64);
    out.insert(out.end(), flow.src.begin(), flow.src.end());
    out.insert(out.end(), flow.dst.begin(), flow.dst.end());
  } else {
    out.push_back(0x45);
    out.push_back(0);
    put16(out, uint32_t(20 + l4_len));
    put16(out, 1);
    put16(out, first_fragment ? 0x2000 : 0x4000);
    out.push_back(64);
    out.push_back(l4 == L4::kTcp ? 6 : 17);
    put16(out, 0);
    out.insert(out.end(), flow.src.begin() + 12, flow.src.end());
    out.insert(out.end(), flow.dst.begin() + 12, flow.dst.end());
  }
  put16(out, flow.src_port);
  put16(out, flow.dst_port);
  if (l4 == L4::kTcp) {
    put32(out, seq);
    put32(out, 0);
    out.push_back(5 << 4);
    out.push_back(flags);
    put16(out, 0xffff);
    put16(out, 0);
    put16(out, 0);
  } else {
    put16(out, uint32_t(l4_len));
    put16(out, 0);
  }
  out.insert(out.end(), payload.begin(), payload.end());
  return out;
}

// One packet with what the reference model expects of it
struct Packet {
  std::vector<uint8_t> frame;
  bool mac_error = false;
  bool flow_en = true;
  bool read_error = false;
  thr::ParseResult parse;
  uint16_t pkt_num = 0;
  uint32_t gen = 0;
  uint32_t index = 0;
  bool has_context = false;
  bool carry = false;
  bool advance = false;
  bool writes = false;
  bool new_flow = false;
  bool gap = false;
  bool retransmission = false;
  bool context_error = false;
  std::vector<uint8_t> carry_tail;
  uint64_t carry_vec = 0;
  uint32_t carry_vec_gen = 0;
  std::vector<uint8_t> new_tail;
  uint64_t hit_vec = 0;
  std::string label;
};

// Context memory behind an AXI4 slave
class Memory {
 public:
  struct Config {
    int read_latency = 20;
    int write_latency = 20;
    int jitter = 10;
    int ar_stall = 10;
    int r_stall = 10;
    int aw_stall = 10;
    int w_stall = 10;
    int b_stall = 10;
    bool interleave = true;
    bool reverse = false;
    int reverse_batch = 0;
    int b_batch = 0;
  };

  Config config;
  std::map<uint32_t, Image> contents;
  std::map<uint32_t, unsigned> read_fail;  // index to the beats that answer with an error
  std::set<uint32_t> write_fail;
  uint64_t reads = 0;
  std::map<uint32_t, int> reads_of;
  uint64_t writes = 0;
  uint64_t read_errors = 0;
  uint64_t write_errors = 0;
  uint64_t out_of_order = 0;
  uint64_t interleaved = 0;
  int max_reads = 0;
  int max_writes = 0;

  // Handshakes of this cycle that closed a failed burst or carried an error response
  bool failed_rlast = false;
  uint32_t failed_rlast_id = 0;
  uint32_t failed_rlast_index = 0;
  bool failed_bresp = false;
  uint32_t failed_bresp_index = 0;

  void reset() {
    reads_of.clear();
    pending_reads_.clear();
    active_.clear();
    writes_.clear();
    w_queue_.clear();
    b_queue_.clear();
    r_current_ = -1;
    b_current_ = false;
    b_open_ = false;
    last_r_id_ = -1;
    order_ = 0;
  }

  bool idle() const { return pending_reads_.empty() && active_.empty() && writes_.empty() && b_queue_.empty(); }
  int reads_outstanding() const { return int(pending_reads_.size() + active_.size()); }
  int writes_outstanding() const { return int(writes_.size() + b_queue_.size()); }

  Image image(uint32_t index) const {
    auto found = contents.find(index);
    return found == contents.end() ? Image{} : found->second;
  }

  // Drive the slave outputs for this cycle
  void drive(Vthr_flow* top, std::mt19937_64& rng, uint64_t now) {
    top->i_m_axi_arready = stall(rng, config.ar_stall) ? 0 : 1;
    top->i_m_axi_awready = stall(rng, config.aw_stall) ? 0 : 1;
    top->i_m_axi_wready = stall(rng, config.w_stall) ? 0 : 1;

    // Promote reads whose latency has passed, all at once in reverse mode
    bool hold_batch = config.reverse && int(pending_reads_.size()) < config.reverse_batch &&
                      now < batch_deadline_;
    if (!hold_batch) {
      std::vector<ReadJob> keep;
      for (const auto& job : pending_reads_) {
        if (job.ready_at <= now || config.reverse) {
          active_.push_back(job);
        } else {
          keep.push_back(job);
        }
      }
      pending_reads_ = keep;
    }

    // Pick the burst for the next R beat
    if (r_current_ < 0 && !active_.empty() && !stall(rng, config.r_stall)) {
      size_t pick = 0;
      if (config.reverse) {
        size_t span = std::min<size_t>(2, active_.size());
        pick = active_.size() - 1 - (order_++ % span);
      } else if (config.interleave) {
        pick = rng() % active_.size();
      } else {
        for (size_t i = 0; i < active_.size(); ++i) {
          if (active_[i].beat > 0) pick = i;
        }
      }
      if (active_[pick].sequence != lowest_sequence()) ++out_of_order;
      r_current_ = int(pick);
    }
    top->i_m_axi_rvalid = 0;
    if (r_current_ >= 0) {
      const ReadJob& job = active_[size_t(r_current_)];
      top->i_m_axi_rvalid = 1;
      top->i_m_axi_rid = job.id;
      for (int word = 0; word < 8; ++word) {
        uint32_t value = 0;
        for (int b = 0; b < 4; ++b) value |= uint32_t(job.data[32 * job.beat + 4 * word + b]) << (8 * b);
        top->i_m_axi_rdata[word] = value;
      }
      top->i_m_axi_rresp = (job.error_beats >> job.beat) & 1 ? job.error_code : 0;
      top->i_m_axi_rlast = job.beat == 3;
    }

    // Write responses in order, in batch mode none until enough are queued
    if (config.b_batch && (int(b_queue_.size()) >= config.b_batch || now >= b_deadline_)) b_open_ = true;
    if (b_queue_.empty()) b_open_ = false;
    bool hold_b = config.b_batch && !b_open_;
    if (!b_current_ && !hold_b && !b_queue_.empty() && b_queue_.front().done_at <= now &&
        !stall(rng, config.b_stall)) {
      b_current_ = true;
    }
    top->i_m_axi_bvalid = b_current_;
    top->i_m_axi_bid = 0;
    top->i_m_axi_bresp = (b_current_ && b_queue_.front().fail) ? b_queue_.front().error_code : 0;
  }

  // Take the handshakes of this cycle
  void sample(Vthr_flow* top, uint64_t now, std::mt19937_64& rng) {
    failed_rlast = failed_bresp = false;
    if (top->o_m_axi_arvalid && top->i_m_axi_arready) accept_read(top, now, rng);
    if (top->o_m_axi_awvalid && top->i_m_axi_awready) accept_write_address(top, now);
    if (top->o_m_axi_wvalid && top->i_m_axi_wready) accept_write_beat(top, now, rng);
    if (r_current_ >= 0 && top->o_m_axi_rready) {
      ReadJob& job = active_[size_t(r_current_)];
      if (last_r_id_ >= 0 && last_r_id_ != int(job.id) && beat_open_) ++interleaved;
      job.beat++;
      beat_open_ = job.beat < 4;
      last_r_id_ = int(job.id);
      if (job.beat == 4) {
        if (job.error_beats) {
          failed_rlast = true;
          failed_rlast_id = job.id;
          failed_rlast_index = job.index;
        }
        ids_.erase(job.id);
        active_.erase(active_.begin() + r_current_);
        last_r_id_ = -1;
        beat_open_ = false;
      }
      r_current_ = -1;
    }
    if (b_current_ && top->o_m_axi_bready) {
      WriteJob job = b_queue_.front();
      b_queue_.pop_front();
      b_current_ = false;
      if (!job.fail) contents[job.index] = job.data;
      failed_bresp = job.fail;
      failed_bresp_index = job.index;
    }
    max_reads = std::max(max_reads, reads_outstanding());
    max_writes = std::max(max_writes, writes_outstanding());
  }

  std::vector<std::string> errors;

 private:
  struct ReadJob {
    uint32_t id = 0;
    uint32_t index = 0;
    Image data{};
    int beat = 0;
    uint64_t ready_at = 0;
    unsigned error_beats = 0;
    int error_code = 0;
    uint64_t sequence = 0;
  };
  struct WriteJob {
    uint32_t index = 0;
    Image data{};
    uint64_t done_at = 0;
    bool fail = false;
    int error_code = 0;
  };

  static bool stall(std::mt19937_64& rng, int percent) { return int(rng() % 100) < percent; }

  uint64_t lowest_sequence() const {
    uint64_t lowest = ~uint64_t(0);
    for (const auto& job : active_) lowest = std::min(lowest, job.sequence);
    return lowest;
  }

  bool index_of(uint64_t address, uint32_t& index) {
    if (address < CTX_BASE || (address - CTX_BASE) % CTX_BYTES != 0 ||
        (address - CTX_BASE) / CTX_BYTES > INDEX_MASK) {
      errors.push_back("address outside the context region");
      return false;
    }
    index = uint32_t((address - CTX_BASE) / CTX_BYTES);
    return true;
  }

  void accept_read(Vthr_flow* top, uint64_t now, std::mt19937_64& rng) {
    ReadJob job;
    job.id = top->o_m_axi_arid;
    if (top->o_m_axi_arlen != 3 || top->o_m_axi_arsize != 5 || top->o_m_axi_arburst != 1) {
      errors.push_back("AR burst shape");
    }
    if (int(job.id) >= kBuild.read_slots) errors.push_back("ARID out of range");
    if (ids_.count(job.id)) errors.push_back("ARID " + std::to_string(job.id) + " reused before RLAST");
    ids_.insert(job.id);
    if (ids_before_reset.erase(job.id)) ++reused_after_reset;
    if (!index_of(top->o_m_axi_araddr, job.index)) return;
    for (const auto& write : writes_) {
      if (write.second.index == job.index) errors.push_back("read of an index with a write-back outstanding");
    }
    for (const auto& write : b_queue_) {
      if (write.index == job.index) errors.push_back("read of an index with a write-back outstanding");
    }
    ++reads_of[job.index];
    job.data = image(job.index);
    auto fail = read_fail.find(job.index);
    if (fail != read_fail.end()) {
      // Alternate SLVERR and DECERR, both of which are read errors
      job.error_beats = fail->second;
      job.error_code = read_errors % 2 ? 3 : 2;
      read_fail.erase(fail);
      ++read_errors;
    }
    job.ready_at = now + uint64_t(config.read_latency) + (config.jitter ? rng() % uint64_t(config.jitter + 1) : 0);
    job.sequence = reads++;
    if (config.reverse && pending_reads_.empty()) batch_deadline_ = now + 2000;
    pending_reads_.push_back(job);
  }

  void accept_write_address(Vthr_flow* top, uint64_t now) {
    (void)now;
    if (top->o_m_axi_awid != 0 || top->o_m_axi_awlen != 3 || top->o_m_axi_awsize != 5 ||
        top->o_m_axi_awburst != 1) {
      errors.push_back("AW burst shape or ID");
    }
    uint32_t index = 0;
    if (!index_of(top->o_m_axi_awaddr, index)) return;
    WriteJob job;
    job.index = index;
    writes_.push_back({0, job});
  }

  void accept_write_beat(Vthr_flow* top, uint64_t now, std::mt19937_64& rng) {
    if (top->o_m_axi_wstrb != 0xffffffffu) errors.push_back("partial write strobe");
    if (w_beats_ >= 4) errors.push_back("W beat beyond the burst");
    for (int word = 0; word < 8; ++word) {
      uint32_t value = top->o_m_axi_wdata[word];
      for (int b = 0; b < 4; ++b) w_data_[32 * w_beats_ + 4 * word + b] = uint8_t(value >> (8 * b));
    }
    ++w_beats_;
    if (bool(top->o_m_axi_wlast) != (w_beats_ == 4)) errors.push_back("WLAST on the wrong beat");
    if (w_beats_ == 4) {
      if (writes_.empty()) {
        errors.push_back("W burst ahead of its AW");
      } else {
        WriteJob job = writes_.front().second;
        writes_.pop_front();
        job.data = w_data_;
        job.done_at = now + uint64_t(config.write_latency) +
                      (config.jitter ? rng() % uint64_t(config.jitter + 1) : 0);
        if (write_fail.count(job.index)) {
          write_fail.erase(job.index);
          job.fail = true;
          job.error_code = write_errors % 2 ? 3 : 2;
          ++write_errors;
        }
        ++writes;
        if (b_queue_.empty()) b_deadline_ = now + 2000;
        b_queue_.push_back(job);
      }
      w_beats_ = 0;
    }
  }

  std::vector<ReadJob> pending_reads_;
  std::vector<ReadJob> active_;
  std::deque<std::pair<int, WriteJob>> writes_;
  std::deque<WriteJob> w_queue_;
  std::deque<WriteJob> b_queue_;
  std::set<uint32_t> ids_;
  Image w_data_{};
  int w_beats_ = 0;
  int r_current_ = -1;
  bool b_current_ = false;
  int last_r_id_ = -1;
  bool beat_open_ = false;
  uint64_t order_ = 0;
  uint64_t batch_deadline_ = 0;
  uint64_t b_deadline_ = 0;
  bool b_open_ = false;

 public:
  void clear_ids() {
    ids_before_reset = ids_;
    ids_.clear();
    w_beats_ = 0;
  }
  std::set<uint32_t> ids_before_reset;
  uint64_t reused_after_reset = 0;
};

// Pacing and delays of one phase of traffic
struct Pacing {
  int header_spacing = 2;
  int end_delay = 1;
  int desc_stall = 0;
  int matcher_cycles = 4;
  int matcher_jitter = 0;
  int matcher_slots = 16;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vthr_flow>(context_.get());
  }

  Memory memory;
  Pacing pacing;
  uint64_t cycle = 0;

  // Reset the block, the memory port and the models
  void reset(bool clear_memory = true) {
    hold_reset(4, clear_memory);
    header_ready_cycle_ = 0;
  }

  // Hold reset for a few cycles in the middle of traffic
  void reset_mid_traffic() { hold_reset(3, true); }

  // Model for an index, a fresh one after a lost write
  thr::Model& model_for(uint32_t index) {
    auto found = route_.find(index);
    return found == route_.end() ? *main_ : *found->second;
  }

  void forget_index(uint32_t index) { route_[index] = new_model(); }

  // Swap the tables of every model, so later packets carry the next generation
  void swap_generation() {
    for (auto& model : models_) model->swap();
  }

  // Vector and stamp of the last tail write of an index
  std::pair<uint64_t, uint32_t> last_vector(uint32_t index) const {
    auto found = last_vec_.find(index);
    return found == last_vec_.end() ? std::pair<uint64_t, uint32_t>{0, 0} : found->second;
  }

  void fail_read(uint32_t index, int beat) { memory.read_fail[index] = 1u << beat; }
  void fail_read_beats(uint32_t index, unsigned beats) { memory.read_fail[index] = beats; }

  // Queue a packet and compute what it must see
  Packet& send(const std::vector<uint8_t>& frame, bool mac_error = false, const std::string& label = "",
               bool flow_en = true) {
    Packet packet;
    packet.frame = frame;
    packet.mac_error = mac_error;
    packet.flow_en = flow_en;
    packet.label = label;
    packet.parse = thr::parse_frame(frame, mac_error, true);
    const thr::HeaderFields& header = packet.parse.header;
    packet.index = thr::flow_crc32(header) & INDEX_MASK;
    thr::Model& model = model_for(packet.index);
    bool context_candidate = !packet.parse.not_inspected && header.l4_valid && header.tcp &&
                             !packet.parse.first_fragment && flow_en;
    if (context_candidate && memory.read_fail.count(packet.index) && !cached_guess_.count(packet.index)) {
      marked_.insert(packet.index);
    }
    packet.read_error = context_candidate && marked_.count(packet.index);
    Image before = model.context_bytes(packet.index);
    model.set_ctrl(true, flow_en);
    thr::PacketResult result = model.process(frame, mac_error, packet.read_error);
    model.set_ctrl(true, true);
    Image after = model.context_bytes(packet.index);
    packet.pkt_num = uint16_t(sequence_number_++);
    packet.gen = result.gen;
    packet.has_context = result.uses_context;
    packet.carry = result.carried;
    packet.new_flow = result.verdict.new_flow;
    packet.gap = result.verdict.gap;
    packet.retransmission = result.verdict.retransmission;
    packet.context_error = result.verdict.context_error;
    if (packet.has_context) {
      touched_.insert(packet.index);
      cached_guess_.insert(packet.index);
      uint32_t next = uint32_t(before[40]) | uint32_t(before[41]) << 8 | uint32_t(before[42]) << 16 |
                      uint32_t(before[43]) << 24;
      bool rst = header.tcp_flags & 0x04;
      bool fin = header.tcp_flags & 0x01;
      bool in_order = !packet.context_error && !packet.new_flow && !rst && header.seq == next;
      if (packet.context_error || packet.new_flow || packet.gap) {
        packet.advance = true;
      } else if (in_order) {
        // Only a segment with payload carries and rewrites the tail, a FIN alone moves next
        packet.advance = header.payload_len > 0;
        report(packet.carry == (header.payload_len > 0),
               "model carries the tail of an in-order segment only when it has payload");
      } else if (packet.retransmission) {
        uint32_t end_diff = header.seq + header.payload_len - next;
        packet.advance = !(end_diff == 0 || end_diff >= 0x80000000u);
      } else {
        packet.advance = false;
      }
      if (rst && !packet.context_error && !packet.new_flow) packet.advance = false;
      packet.writes = packet.advance && !packet.parse.mac_error && !packet.parse.truncated;
      bool commits = !packet.parse.mac_error && !packet.parse.truncated &&
                     (packet.advance || (in_order && fin) || (rst && !packet.context_error && !packet.new_flow));
      if (packet.carry) {
        int length = before[56];
        packet.carry_tail.assign(before.begin() + 64 + TAIL_BYTES - length, before.begin() + 64 + TAIL_BYTES);
        report(int(result.tail_len) == length, "model tail length agrees with its context");
        auto vec = last_vec_.find(packet.index);
        if (vec != last_vec_.end()) {
          packet.carry_vec = vec->second.first;
          packet.carry_vec_gen = vec->second.second;
        }
      }
      if (packet.writes) {
        // Build the new tail from the old tail and the payload, and check it against the model
        std::vector<uint8_t> stream = packet.carry ? packet.carry_tail : std::vector<uint8_t>{};
        stream.insert(stream.end(), packet.parse.payload.begin(), packet.parse.payload.end());
        size_t keep = std::min<size_t>(TAIL_BYTES, stream.size());
        packet.new_tail.assign(stream.end() - long(keep), stream.end());
        int length = after[56];
        std::vector<uint8_t> model_tail(after.begin() + 64 + TAIL_BYTES - length, after.begin() + 64 + TAIL_BYTES);
        report(model_tail == packet.new_tail, "new tail by the formula agrees with the model");
        packet.hit_vec = (uint64_t(packet.pkt_num) * 0x9E3779B97F4A7C15ull) & ((uint64_t(1) << HIT_VEC_W) - 1);
        last_vec_[packet.index] = {packet.hit_vec, packet.gen};
      }
      if (commits && packet.read_error) marked_.erase(packet.index);
    }
    packets_.push_back(packet);
    return packets_.back();
  }

  // Run until every queued packet has left the matcher and memory is quiet
  bool run_until_idle(const std::string& what, uint64_t limit = 400000) {
    uint64_t start = cycle;
    uint64_t last_progress = cycle;
    size_t last_completed = completed_;
    while (completed_ < packets_.size() || !memory.idle()) {
      tick();
      if (completed_ != last_completed) {
        last_completed = completed_;
        last_progress = cycle;
      }
      if (cycle - last_progress > WATCHDOG_CYCLES || cycle - start > limit) {
        report(false, what + ": watchdog, " + std::to_string(completed_) + " of " +
                          std::to_string(packets_.size()) + " packets done");
        return false;
      }
    }
    return true;
  }

  void run_cycles(int count) {
    for (int i = 0; i < count; ++i) tick();
  }

  size_t completed() const { return completed_; }
  size_t queued() const { return packets_.size(); }
  uint64_t header_accepts() const { return header_accepts_; }
  const std::set<uint32_t>& touched() const { return touched_; }
  std::mt19937_64& rng() { return rng_; }
  Vthr_flow* top() { return top_.get(); }
  uint64_t axi_read_errors = 0;
  uint64_t axi_write_errors = 0;
  bool check_first_cycle = false;
  uint64_t read_after_write = 0;
  bool hold_ends = false;
  bool hold_tail_writes = false;
  uint64_t write_errors_in_a_row = 0;

  // Largest read error delay since the last call
  int take_read_delay() {
    int delay = round_read_delay_;
    round_read_delay_ = -1;
    return delay;
  }

  int run_read_delay() const { return run_read_delay_; }

  // Wait out the read error bound, then count pulses against failed bursts and responses
  void close_errors() {
    while (!failed_reads_.empty() && cycle - failed_reads_.back().rlast_cycle <= uint64_t(READ_ERROR_DELAY)) {
      tick();
    }
    failed_reads_.clear();
    const ErrorTally& t = tally_;
    if (t.failed_bursts || t.read_pulses) {
      std::printf("flow: %llu failed read bursts, %llu read error pulses, %llu dropped by reset, "
                  "largest delay from RLAST %d cycles (bound %d)\n",
                  static_cast<unsigned long long>(t.failed_bursts), static_cast<unsigned long long>(t.read_pulses),
                  static_cast<unsigned long long>(t.dropped), t.max_read_delay, READ_ERROR_DELAY);
      report(t.read_pulses + t.dropped == t.failed_bursts,
             "one read error pulse for every failed burst (" + std::to_string(t.failed_bursts) + " bursts, " +
                 std::to_string(t.read_pulses) + " pulses, " + std::to_string(t.dropped) + " dropped by reset)");
    }
    if (t.write_errors || t.write_pulses) {
      std::printf("flow: %llu write error responses, %llu write error pulses\n",
                  static_cast<unsigned long long>(t.write_errors), static_cast<unsigned long long>(t.write_pulses));
      report(t.write_pulses == t.write_errors, "one write error pulse for every error response (" +
                                                   std::to_string(t.write_errors) + " responses, " +
                                                   std::to_string(t.write_pulses) + " pulses)");
    }
    tally_ = ErrorTally{};
  }

  // Evict every entry with fresh flows, which also write back every dirty one
  std::vector<Flow> evict_all(const std::string& what) {
    run_until_idle(what + ": drain before flush");
    std::vector<Flow> flows;
    std::set<uint32_t> used = touched_;
    while (int(flows.size()) < kBuild.cache_entries) {
      Flow flow = random_flow();
      uint32_t index = index_of(flow);
      if (used.count(index)) continue;
      used.insert(index);
      send(make_frame(flow, flow.next, 0x02, {}), false, "flush");
      flow.next += 1;
      flows.push_back(flow);
    }
    Pacing saved = pacing;
    pacing = Pacing{};
    run_until_idle(what + ": flush");
    pacing = saved;
    cached_guess_.clear();
    for (const Flow& flow : flows) cached_guess_.insert(index_of(flow));
    return flows;
  }

  // Compare memory with the model for every index the phase touched
  void compare(const std::string& what, const std::set<uint32_t>& checked) {
    int mismatches = 0;
    for (uint32_t index : checked) {
      Image want = model_for(index).context_bytes(index);
      Image got = memory.image(index);
      for (int b = 44; b < 56; ++b) want[size_t(b)] = got[size_t(b)] = 0;
      if (want != got && mismatches++ < 3) {
        std::string text;
        for (int b = 0; b < CTX_BYTES && text.size() < 120; ++b) {
          if (want[size_t(b)] != got[size_t(b)]) {
            text += " byte " + std::to_string(b) + " want " + std::to_string(want[size_t(b)]) +
                    " got " + std::to_string(got[size_t(b)]);
          }
        }
        std::printf("  index %u:%s\n", index, text.c_str());
      }
    }
    report(mismatches == 0, what + ": memory images of " + std::to_string(checked.size()) +
                                " contexts match the model (" + std::to_string(mismatches) + " differ)");
  }

  void flush_and_compare(const std::string& what) {
    std::set<uint32_t> checked = touched_;
    evict_all(what);
    compare(what, checked);
  }

  Flow random_flow(bool ipv6 = false) {
    Flow flow;
    flow.ipv6 = ipv6;
    for (auto& b : flow.src) b = uint8_t(rng_());
    for (auto& b : flow.dst) b = uint8_t(rng_());
    if (!ipv6) {
      for (int i = 0; i < 10; ++i) flow.src[i] = flow.dst[i] = 0;
      flow.src[10] = flow.src[11] = flow.dst[10] = flow.dst[11] = 0xff;
    }
    flow.src_port = uint16_t(rng_());
    flow.dst_port = uint16_t(rng_());
    flow.next = uint32_t(rng_());
    return flow;
  }

  static uint32_t index_of(const Flow& flow) {
    thr::HeaderFields header;
    header.src_addr = flow.src;
    header.dst_addr = flow.dst;
    header.protocol = 6;
    header.src_port = flow.src_port;
    header.dst_port = flow.dst_port;
    return thr::flow_crc32(header) & INDEX_MASK;
  }

  std::vector<uint8_t> random_payload(int length) {
    std::vector<uint8_t> payload(size_t(std::max(length, 0)));
    for (auto& b : payload) b = uint8_t(rng_());
    return payload;
  }

  // Forget which indexes may be cached, after a flush or reset
  void forget_cache() { cached_guess_.clear(); }

 private:
  struct FailedRead {
    uint64_t rlast_cycle = 0;
    uint32_t id = 0;
    uint32_t index = 0;
    bool late = false;
  };

  struct ErrorTally {
    uint64_t failed_bursts = 0;
    uint64_t read_pulses = 0;
    uint64_t dropped = 0;
    uint64_t write_errors = 0;
    uint64_t write_pulses = 0;
    int max_read_delay = -1;
  };

  struct InMatcher {
    size_t packet = 0;
    int entry = 0;
    uint64_t end_at = 0;
    bool restored = false;
    bool read_sent = false;
    bool released = false;
    uint64_t write_cycle = 0;
  };

  std::unique_ptr<thr::Model> new_model_ptr() {
    auto model = std::make_unique<thr::Model>(kBuild);
    model->set_ctrl(true, true);
    model->swap();
    return model;
  }

  thr::Model* new_model() {
    models_.push_back(new_model_ptr());
    return models_.back().get();
  }

  // Hold reset, then clear the memory port, the models and the packet queues
  void hold_reset(int cycles, bool clear_memory) {
    top_->i_rst_n = 0;
    clear_inputs();
    for (int i = 0; i < cycles; ++i) tick_reset_check();

    // Drop the failed bursts still waiting, because reset empties the read data queue
    for (const FailedRead& read : failed_reads_) {
      if (!read.late) ++tally_.dropped;
    }
    failed_reads_.clear();
    memory.reset();
    memory.clear_ids();
    if (clear_memory) memory.contents.clear();
    models_.clear();
    main_ = new_model();
    route_.clear();
    marked_.clear();
    last_vec_.clear();
    packets_.clear();
    header_next_ = end_next_ = desc_next_ = 0;
    end_time_.clear();
    end_offered_ = false;
    tail_write_offered_ = false;
    cached_guess_.clear();
    matcher_.clear();
    read_wait_.clear();
    completed_ = 0;
    touched_.clear();
    top_->i_rst_n = 1;
  }

  void clear_inputs() {
    top_->i_flow_en = 1;
    top_->i_ctx_base = CTX_BASE;
    top_->i_header_valid = 0;
    top_->i_end_valid = 0;
    top_->i_desc_ready = 0;
    top_->i_tail_read_valid = 0;
    top_->i_tail_write_valid = 0;
    top_->i_m_axi_arready = 0;
    top_->i_m_axi_awready = 0;
    top_->i_m_axi_wready = 0;
    top_->i_m_axi_rvalid = 0;
    top_->i_m_axi_bvalid = 0;
  }

  // Every ready and valid output is low during reset
  void tick_reset_check() {
    top_->i_clk = 0;
    top_->eval();
    bool quiet = !top_->o_header_ready && !top_->o_end_ready && !top_->o_desc_valid &&
                 !top_->o_tail_read_ready && !top_->o_tail_rsp_valid && !top_->o_tail_write_ready &&
                 !top_->o_m_axi_awvalid && !top_->o_m_axi_wvalid && !top_->o_m_axi_bready &&
                 !top_->o_m_axi_arvalid && !top_->o_m_axi_rready;
    report(quiet, "ready and valid outputs low during reset");
    top_->i_clk = 1;
    top_->eval();
    ++cycle;
  }

  void drive_header() {
    top_->i_header_valid = 0;
    if (header_next_ >= packets_.size() || cycle < header_ready_cycle_) return;
    if (header_next_ - completed_ >= PKTS_IN_FLIGHT) return;
    const Packet& packet = packets_[header_next_];
    const thr::HeaderFields& header = packet.parse.header;
    top_->i_header_valid = 1;
    top_->i_flow_en = packet.flow_en;
    auto& wide = top_->i_header;
    put_bits(wide, kHeader.lsb("pkt_num"), 16, packet.pkt_num);
    put_bits(wide, kHeader.lsb("gen"), 32, packet.gen);
    put_bits(wide, kHeader.lsb("inspect"), 1, !packet.parse.not_inspected);
    put_bits(wide, kHeader.lsb("not_inspected"), 1, packet.parse.not_inspected);
    put_bits(wide, kHeader.lsb("unsupported"), 1, packet.parse.unsupported);
    put_bits(wide, kHeader.lsb("fragment"), 1, packet.parse.fragment);
    put_bits(wide, kHeader.lsb("length_error"), 1, packet.parse.length_error);
    put_bits(wide, kHeader.lsb("ip_valid"), 1, header.ip_valid);
    put_bits(wide, kHeader.lsb("ipv6"), 1, header.ipv6);
    put_bits(wide, kHeader.lsb("l4_valid"), 1, header.l4_valid);
    put_bits(wide, kHeader.lsb("tcp"), 1, header.tcp);
    for (int j = 0; j < 16; ++j) {
      put_bits(wide, kHeader.lsb("src_addr") + 120 - 8 * j, 8, header.src_addr[size_t(j)]);
      put_bits(wide, kHeader.lsb("dst_addr") + 120 - 8 * j, 8, header.dst_addr[size_t(j)]);
    }
    put_bits(wide, kHeader.lsb("protocol"), 8, header.protocol);
    put_bits(wide, kHeader.lsb("src_port"), 16, header.src_port);
    put_bits(wide, kHeader.lsb("dst_port"), 16, header.dst_port);
    put_bits(wide, kHeader.lsb("tcp_flags"), 8, header.tcp_flags);
    put_bits(wide, kHeader.lsb("seq"), 32, header.seq);
    put_bits(wide, kHeader.lsb("payload_len"), 16, header.payload_len);
  }

  void drive_end() {
    top_->i_end_valid = 0;
    if ((hold_ends && !end_offered_) || end_next_ >= header_next_ || cycle < end_time_[end_next_]) return;
    const Packet& packet = packets_[end_next_];
    top_->i_end_valid = 1;
    uint32_t value = 0;
    put_bits(value, kEnd.lsb("pkt_num"), 16, packet.pkt_num);
    put_bits(value, kEnd.lsb("mac_error"), 1, packet.parse.mac_error);
    put_bits(value, kEnd.lsb("truncated"), 1, packet.parse.truncated);
    top_->i_end = value;
  }

  void drive_matcher() {
    top_->i_desc_ready = int(matcher_.size()) < pacing.matcher_slots &&
                         !(pacing.desc_stall && int(rng_() % 100) < pacing.desc_stall);
    top_->i_tail_read_valid = 0;
    top_->i_tail_write_valid = 0;

    // Restore the oldest packet that has not restored
    for (size_t i = 0; i < matcher_.size(); ++i) {
      InMatcher& slot = matcher_[i];
      if (slot.restored) continue;
      const Packet& packet = packets_[slot.packet];
      if (slot.read_sent) break;
      if (!packet.carry) {
        slot.restored = true;
        continue;
      }
      bool blocked = false;
      for (size_t j = 0; j < i; ++j) {
        const InMatcher& older = matcher_[j];
        if (older.entry == slot.entry && packets_[older.packet].writes &&
            (!older.released || older.write_cycle >= cycle)) {
          blocked = true;
        }
      }
      if (blocked) break;
      top_->i_tail_read_valid = 1;
      top_->i_tail_read_entry = uint32_t(slot.entry);
      read_candidate_ = i;
      break;
    }

    // Release the oldest context packet at its end
    for (size_t i = 0; i < matcher_.size(); ++i) {
      InMatcher& slot = matcher_[i];
      const Packet& packet = packets_[slot.packet];
      if (!packet.has_context || slot.released) continue;
      if (!slot.restored || cycle < slot.end_at || end_next_ <= slot.packet) break;
      if (hold_tail_writes && !tail_write_offered_) break;
      top_->i_tail_write_valid = 1;
      auto& wide = top_->i_tail_write;
      for (size_t word = 0; word < sizeof(wide) / sizeof(wide[0]); ++word) wide[word] = 0;
      put_bits(wide, kTailWriteFlag, 1, packet.writes);
      put_bits(wide, kTailWriteEntry, CACHE_ID_W, uint64_t(slot.entry));
      if (packet.writes) {
        put_bits(wide, kTail.lsb("vec_gen"), 32, packet.gen);
        put_bits(wide, kTail.lsb("hit_vec"), HIT_VEC_W, packet.hit_vec);
        put_bits(wide, kTail.lsb("tail_len"), 6, packet.new_tail.size());
        int first = TAIL_BYTES - int(packet.new_tail.size());
        for (size_t b = 0; b < packet.new_tail.size(); ++b) {
          put_bits(wide, kTail.lsb("tail") + 8 * (first + int(b)), 8, packet.new_tail[b]);
        }
      }
      write_candidate_ = i;
      break;
    }
  }

  void check_descriptor() {
    if (desc_next_ >= packets_.size()) {
      report(false, "descriptor with no packet queued");
      return;
    }
    const Packet& packet = packets_[desc_next_];
    const auto& desc = top_->o_desc;
    std::string name = "packet " + std::to_string(packet.pkt_num) +
                       (packet.label.empty() ? "" : " (" + packet.label + ")");
    bool same = get_bits(desc, kDesc.lsb("pkt_num"), 16) == packet.pkt_num &&
                get_bits(desc, kDesc.lsb("gen"), 32) == packet.gen &&
                get_bits(desc, kDesc.lsb("inspect"), 1) == !packet.parse.not_inspected &&
                get_bits(desc, kDesc.lsb("not_inspected"), 1) == packet.parse.not_inspected &&
                get_bits(desc, kDesc.lsb("unsupported"), 1) == packet.parse.unsupported &&
                get_bits(desc, kDesc.lsb("fragment"), 1) == packet.parse.fragment &&
                get_bits(desc, kDesc.lsb("length_error"), 1) == packet.parse.length_error;
    report(same, name + ": descriptor copies the header record");
    bool flags = get_bits(desc, kDesc.lsb("has_context"), 1) == packet.has_context &&
                 get_bits(desc, kDesc.lsb("new_flow"), 1) == packet.new_flow &&
                 get_bits(desc, kDesc.lsb("gap"), 1) == packet.gap &&
                 get_bits(desc, kDesc.lsb("retransmission"), 1) == packet.retransmission &&
                 get_bits(desc, kDesc.lsb("context_error"), 1) == packet.context_error &&
                 get_bits(desc, kDesc.lsb("carry"), 1) == packet.carry &&
                 get_bits(desc, kDesc.lsb("advance"), 1) == packet.advance;
    if (!flags && failures_shown < 40) {
      std::printf("  %s want ctx %d new %d gap %d retx %d err %d carry %d adv %d, got %d %d %d %d %d %d %d\n",
                  name.c_str(), packet.has_context, packet.new_flow, packet.gap, packet.retransmission,
                  packet.context_error, packet.carry, packet.advance,
                  int(get_bits(desc, kDesc.lsb("has_context"), 1)), int(get_bits(desc, kDesc.lsb("new_flow"), 1)),
                  int(get_bits(desc, kDesc.lsb("gap"), 1)), int(get_bits(desc, kDesc.lsb("retransmission"), 1)),
                  int(get_bits(desc, kDesc.lsb("context_error"), 1)), int(get_bits(desc, kDesc.lsb("carry"), 1)),
                  int(get_bits(desc, kDesc.lsb("advance"), 1)));
    }
    report(flags, name + ": flow flags, carry and advance match the model");
    InMatcher slot;
    slot.packet = desc_next_;
    slot.entry = int(get_bits(desc, kDesc.lsb("entry"), CACHE_ID_W));
    int jitter = pacing.matcher_jitter ? int(rng_() % uint64_t(pacing.matcher_jitter + 1)) : 0;
    slot.end_at = cycle + uint64_t(pacing.matcher_cycles + jitter);
    if (packet.has_context) {
      for (const InMatcher& other : matcher_) {
        const Packet& held = packets_[other.packet];
        if (!held.has_context || other.released) continue;
        if ((held.index == packet.index) != (other.entry == slot.entry)) {
          report(false, name + ": one entry per index among pinned packets");
        }
      }
    }
    matcher_.push_back(slot);
    ++desc_next_;
  }

  void check_tail_response(size_t position) {
    InMatcher& slot = matcher_[position];
    const Packet& packet = packets_[slot.packet];
    const auto& rsp = top_->o_tail_rsp;
    size_t length = size_t(get_bits(rsp, kTail.lsb("tail_len"), 6));
    bool same = length == packet.carry_tail.size();
    int first = TAIL_BYTES - int(length);
    for (size_t b = 0; same && b < length; ++b) {
      same = get_bits(rsp, kTail.lsb("tail") + 8 * (first + int(b)), 8) == packet.carry_tail[b];
    }
    std::string name = "packet " + std::to_string(packet.pkt_num) +
                       (packet.label.empty() ? "" : " (" + packet.label + ")");
    report(same, name + ": carried tail matches the model (" + std::to_string(packet.carry_tail.size()) +
                     " bytes, got " + std::to_string(length) + ")");
    bool vector = get_bits(rsp, kTail.lsb("hit_vec"), HIT_VEC_W) == packet.carry_vec &&
                  get_bits(rsp, kTail.lsb("vec_gen"), 32) == packet.carry_vec_gen;
    report(vector, name + ": hit vector and generation come back as written");
    slot.restored = true;
  }

  // One clock cycle with every handshake sampled before the edge
  void tick() {
    read_candidate_ = write_candidate_ = size_t(-1);
    memory.drive(top_.get(), rng_, cycle);
    drive_header();
    drive_end();
    drive_matcher();
    top_->i_clk = 0;
    top_->eval();

    bool header_fire = top_->i_header_valid && top_->o_header_ready;
    bool end_fire = top_->i_end_valid && top_->o_end_ready;
    bool desc_fire = top_->o_desc_valid && top_->i_desc_ready;
    bool read_fire = top_->i_tail_read_valid && top_->o_tail_read_ready;
    bool write_fire = top_->i_tail_write_valid && top_->o_tail_write_ready;
    if (check_first_cycle) {
      report(top_->o_m_axi_rready && top_->o_m_axi_bready && top_->o_header_ready && header_fire,
             "first cycle after reset: rready, bready and header ready high, header taken");
      check_first_cycle = false;
    }
    if (top_->o_axi_read_error) ++axi_read_errors;
    if (top_->o_axi_write_error) ++axi_write_errors;

    if (top_->o_tail_rsp_valid) {
      if (read_wait_.empty()) {
        report(false, "tail response with no read outstanding");
      } else {
        check_tail_response(read_wait_.front());
        read_wait_.pop_front();
      }
    }
    if (desc_fire) check_descriptor();
    memory.sample(top_.get(), cycle, rng_);
    for (const auto& error : memory.errors) report(false, "memory port: " + error);
    memory.errors.clear();
    check_error_pulses();

    top_->i_clk = 1;
    top_->eval();

    if (header_fire) {
      end_time_.resize(packets_.size());
      end_time_[header_next_] = cycle + uint64_t(pacing.end_delay);
      ++header_next_;
      ++header_accepts_;
      header_ready_cycle_ = cycle + uint64_t(pacing.header_spacing);
    }
    if (end_fire) ++end_next_;
    end_offered_ = top_->i_end_valid && !end_fire;
    tail_write_offered_ = top_->i_tail_write_valid && !write_fire;
    if (read_fire) {
      auto last = last_write_.find(matcher_[read_candidate_].entry);
      if (last != last_write_.end() && last->second + 1 == cycle) ++read_after_write;
      matcher_[read_candidate_].read_sent = true;
      read_wait_.push_back(read_candidate_);
    }
    if (write_fire) {
      matcher_[write_candidate_].released = true;
      matcher_[write_candidate_].write_cycle = cycle;
      if (packets_[matcher_[write_candidate_].packet].writes) last_write_[matcher_[write_candidate_].entry] = cycle;
    }
    ++cycle;

    // Retire packets that have left the matcher
    while (!matcher_.empty()) {
      InMatcher& head = matcher_.front();
      const Packet& packet = packets_[head.packet];
      bool done = head.restored && (packet.has_context ? head.released : cycle >= head.end_at);
      if (!done) break;
      matcher_.pop_front();
      for (auto& waiting : read_wait_) --waiting;
      ++completed_;
    }
  }

  // Match each read error pulse to the oldest failed burst and each write error pulse to its response
  void check_error_pulses() {
    const std::string now = " in cycle " + std::to_string(cycle);
    if (memory.failed_rlast) {
      FailedRead read;
      read.rlast_cycle = cycle;
      read.id = memory.failed_rlast_id;
      read.index = memory.failed_rlast_index;
      failed_reads_.push_back(read);
      ++tally_.failed_bursts;
    }
    if (top_->o_axi_read_error) {
      ++tally_.read_pulses;
      if (failed_reads_.empty()) {
        report(false, "read error pulse" + now + " with no failed burst waiting");
      } else {
        FailedRead read = failed_reads_.front();
        failed_reads_.pop_front();
        int delay = int(cycle - read.rlast_cycle);
        tally_.max_read_delay = std::max(tally_.max_read_delay, delay);
        round_read_delay_ = std::max(round_read_delay_, delay);
        run_read_delay_ = std::max(run_read_delay_, delay);
        std::string burst = "ARID " + std::to_string(read.id) + " (index " + std::to_string(read.index) +
                            ", RLAST in cycle " + std::to_string(read.rlast_cycle) + ")";
        if (read.late) {
          std::printf("  read error of %s pulsed %d cycles after RLAST\n", burst.c_str(), delay);
        } else {
          report(delay <= READ_ERROR_DELAY, "read error of " + burst + " pulsed " + std::to_string(delay) +
                                                " cycles after RLAST (bound " + std::to_string(READ_ERROR_DELAY) +
                                                ")");
        }
      }
    }
    for (FailedRead& read : failed_reads_) {
      if (read.late || cycle - read.rlast_cycle < uint64_t(READ_ERROR_DELAY)) continue;
      read.late = true;
      report(false, "no read error pulse within " + std::to_string(READ_ERROR_DELAY) + " cycles of the RLAST of ARID " +
                        std::to_string(read.id) + " (index " + std::to_string(read.index) + ", RLAST in cycle " +
                        std::to_string(read.rlast_cycle) + ")");
    }

    if (memory.failed_bresp) {
      if (tally_.write_errors && cycle == last_write_error_ + 1) ++write_errors_in_a_row;
      last_write_error_ = cycle;
      ++tally_.write_errors;
      report(top_->o_axi_write_error, "write error pulse in the cycle of the error BRESP of index " +
                                          std::to_string(memory.failed_bresp_index) + now);
    }
    if (top_->o_axi_write_error) {
      ++tally_.write_pulses;
      if (!memory.failed_bresp) report(false, "write error pulse" + now + " without an error BRESP handshake");
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vthr_flow> top_;
  std::mt19937_64 rng_;
  std::vector<std::unique_ptr<thr::Model>> models_;
  thr::Model* main_ = nullptr;
  std::map<uint32_t, thr::Model*> route_;
  std::set<uint32_t> marked_;
  std::set<uint32_t> cached_guess_;
  std::map<uint32_t, std::pair<uint64_t, uint32_t>> last_vec_;
  std::deque<Packet> packets_;
  std::vector<uint64_t> end_time_;
  size_t header_next_ = 0;
  size_t end_next_ = 0;
  size_t desc_next_ = 0;
  size_t completed_ = 0;
  uint64_t header_ready_cycle_ = 0;
  uint64_t header_accepts_ = 0;
  uint32_t sequence_number_ = 0;
  std::deque<InMatcher> matcher_;
  std::deque<size_t> read_wait_;
  std::map<int, uint64_t> last_write_;
  size_t read_candidate_ = size_t(-1);
  size_t write_candidate_ = size_t(-1);
  std::set<uint32_t> touched_;
  std::deque<FailedRead> failed_reads_;
  ErrorTally tally_;
  int round_read_delay_ = -1;
  int run_read_delay_ = -1;
  uint64_t last_write_error_ = 0;
  bool end_offered_ = false;
  bool tail_write_offered_ = false;
};

}  // namespace

namespace {

// Sender side of one TCP flow
struct Stream {
  Bench& bench;
  Flow flow;

  Stream(Bench& owner, const Flow& endpoints) : bench(owner), flow(endpoints) {}

  Packet& syn(const std::string& label = "syn") {
    Packet& packet = bench.send(make_frame(flow, flow.next, 0x02, {}), false, label);
    flow.next += 1;
    return packet;
  }

  Packet& data(int length, const std::string& label = "data", bool mac_error = false) {
    Packet& packet = bench.send(make_frame(flow, flow.next, 0x10, bench.random_payload(length)),
                                mac_error, label);
    if (!mac_error) flow.next += uint32_t(length);
    return packet;
  }

  Packet& at(uint32_t seq, int length, uint8_t flags, const std::string& label, bool mac_error = false) {
    return bench.send(make_frame(flow, seq, flags, bench.random_payload(length)), mac_error, label);
  }

  Packet& truncated(int length, int cut, const std::string& label) {
    auto frame = make_frame(flow, flow.next, 0x10, bench.random_payload(length));
    frame.resize(frame.size() - size_t(cut));
    return bench.send(frame, false, label);
  }
};

Flow distinct_flow(Bench& bench, std::set<uint32_t>& used, bool ipv6 = false) {
  for (;;) {
    Flow flow = bench.random_flow(ipv6);
    uint32_t index = Bench::index_of(flow);
    if (used.insert(index).second) return flow;
  }
}

void scenario_start(Bench& bench, const char* name) {
  bench.close_errors();
  std::printf("flow: %s (cycle %llu, %d passed, %d failed so far)\n", name,
              static_cast<unsigned long long>(bench.cycle), passed, failed);
  std::fflush(stdout);
  bench.memory.config = Memory::Config{};
  bench.pacing = Pacing{};
  bench.hold_ends = false;
  bench.hold_tail_writes = false;
  bench.reset();
}

// Mixed traffic of IPv4 and IPv6 flows with packets that use no context
void test_mixed(Bench& bench) {
  scenario_start(bench, "mixed flows, UDP, fragments and unsupported frames");
  bench.pacing.desc_stall = 20;
  bench.pacing.matcher_jitter = 10;
  std::set<uint32_t> used;
  std::vector<Stream> streams;
  for (int i = 0; i < 12; ++i) streams.emplace_back(bench, distinct_flow(bench, used, i % 3 == 0));
  for (auto& stream : streams) stream.syn();
  for (int round = 0; round < 60; ++round) {
    Stream& stream = streams[bench.rng()() % streams.size()];
    int kind = int(bench.rng()() % 10);
    if (kind == 0) {
      bench.send(make_frame(stream.flow, 0, 0, bench.random_payload(30), L4::kUdp), false, "udp");
    } else if (kind == 1) {
      bench.send(make_frame(stream.flow, stream.flow.next, 0x10, bench.random_payload(40), L4::kTcp, true),
                 false, "first fragment");
    } else if (kind == 2) {
      bench.send(make_frame(stream.flow, 0, 0, bench.random_payload(20), L4::kTcp, false, 0x88B5), false,
                 "unsupported");
    } else if (kind == 3) {
      bench.send(make_frame(stream.flow, stream.flow.next, 0x10, bench.random_payload(25)), false,
                 "FLOW_EN clear", false);
    } else {
      stream.data(1 + int(bench.rng()() % 120));
    }
  }
  bench.run_until_idle("mixed");
  bench.flush_and_compare("mixed");
}

// Design review finding 2, back-to-back segments on a hit and behind a fill
void test_review_2(Bench& bench) {
  scenario_start(bench, "review finding 2: back-to-back segments on a hit "
                        "(counterexamples: no bypass of the commit of the same cycle or of the array write in flight)");
  std::set<uint32_t> used;
  Stream stream(bench, distinct_flow(bench, used));
  stream.syn();
  stream.data(40);
  bench.run_until_idle("review 2 setup");
  for (int spacing : {2, 1}) {
    bench.pacing.header_spacing = spacing;
    for (int i = 0; i < 6; ++i) stream.data(10 + i, "back to back on a hit");
    bench.run_until_idle("review 2 hit");
  }
  bench.flush_and_compare("review 2 hit");

  scenario_start(bench, "review finding 2: back-to-back segments behind an outstanding fill");
  Stream second(bench, distinct_flow(bench, used));
  second.syn();
  second.data(50);
  bench.evict_all("review 2 fill");
  bench.memory.config.read_latency = 100;
  bench.memory.config.jitter = 0;
  for (int spacing : {2, 1}) {
    bench.pacing.header_spacing = spacing;
    for (int i = 0; i < 6; ++i) second.data(7 + 3 * i, "back to back behind a fill");
    bench.run_until_idle("review 2 fill");
    bench.evict_all("review 2 fill again");
  }
  bench.flush_and_compare("review 2 fill");
}

// Design review finding 6, a retransmission and a MAC error between segments
void test_review_6(Bench& bench) {
  scenario_start(bench, "review finding 6: P1, P2, retransmitted P1, P4");
  std::set<uint32_t> used;
  Stream stream(bench, distinct_flow(bench, used));
  stream.syn();
  uint32_t p1 = stream.flow.next;
  stream.data(40, "P1");
  stream.data(30, "P2");
  stream.at(p1, 40, 0x10, "P1 again");
  stream.data(30, "P4");
  stream.data(20, "P5");
  bench.run_until_idle("review 6 retransmission");
  bench.flush_and_compare("review 6 retransmission");

  scenario_start(bench, "review finding 6: MAC-error segment and its clean retransmission "
                        "(counterexample: the tail is written despite a MAC error)");
  Stream second(bench, distinct_flow(bench, used));
  second.syn();
  second.data(40, "P1");
  uint32_t p2 = second.flow.next;
  second.at(p2, 30, 0x10, "P2 with MAC error", true);
  second.data(30, "P2 clean");
  second.data(20, "P3");
  bench.run_until_idle("review 6 MAC error");
  bench.flush_and_compare("review 6 MAC error");
}

// Flow F, flow G, flow F with the tail write landing as F restores
void test_fgf(Bench& bench) {
  scenario_start(bench, "flow F, flow G, flow F back to back with 64-byte segments "
                        "(counterexample: forwarding only from the packet directly ahead)");
  bench.pacing.header_spacing = 2;
  bench.memory.config.r_stall = 0;
  std::set<uint32_t> used;
  Stream f(bench, distinct_flow(bench, used));
  Stream g(bench, distinct_flow(bench, used));
  f.syn();
  g.syn();
  bench.run_until_idle("F, G, F setup");
  uint64_t before = bench.read_after_write;
  for (int delay = 1; delay <= 6; ++delay) {
    bench.pacing.matcher_cycles = delay;
    for (int i = 0; i < 6; ++i) {
      f.data(10, "F");
      g.data(10, "G");
    }
    bench.run_until_idle("F, G, F");
  }
  report(bench.read_after_write > before, "a tail read issued in the cycle after a tail write of its entry (" +
                                              std::to_string(bench.read_after_write - before) + " times)");
  bench.flush_and_compare("F, G, F");
}

// Design review finding 8, pure ACKs between data segments
void test_review_8(Bench& bench) {
  scenario_start(bench, "review finding 8: data, pure ACKs, data");
  std::set<uint32_t> used;
  Stream stream(bench, distinct_flow(bench, used));
  stream.syn();
  stream.data(50, "data");
  for (int i = 0; i < 3; ++i) stream.at(stream.flow.next, 0, 0x10, "pure ACK");
  stream.data(25, "data after ACKs");
  bench.run_until_idle("review 8");
  bench.flush_and_compare("review 8");
}

// Keep-alive, repeated FIN, truncation and MAC errors between two halves
void test_between_halves(Bench& bench) {
  scenario_start(bench, "keep-alive and repeated FIN between two halves of a string");
  std::set<uint32_t> used;
  Stream stream(bench, distinct_flow(bench, used));
  stream.syn();
  stream.data(33, "first half");
  stream.at(stream.flow.next - 1, 0, 0x10, "keep-alive");
  stream.at(stream.flow.next - 1, 0, 0x11, "repeated FIN");
  stream.data(20, "second half");
  bench.run_until_idle("keep-alive");

  Stream second(bench, distinct_flow(bench, used));
  second.syn();
  second.data(40, "before MAC error");
  second.at(second.flow.next, 25, 0x10, "MAC error", true);
  second.data(25, "carried after MAC error");
  second.truncated(30, 10, "truncated");
  second.data(30, "carried after truncation");
  bench.run_until_idle("damaged segments");
  bench.flush_and_compare("between halves");
}

// Rows of the sequence table, wrap of the sequence number, two flows on one index
void test_sequence_rows(Bench& bench) {
  scenario_start(bench, "retransmission, gaps, wrap, SYN, RST and FIN");
  bench.pacing.desc_stall = 30;
  std::set<uint32_t> used;
  Stream stream(bench, distinct_flow(bench, used));
  stream.flow.next = 0xFFFFFF00u;
  stream.syn();
  for (int i = 0; i < 6; ++i) stream.data(60, "across the wrap");
  uint32_t mark = stream.flow.next;
  stream.data(40);
  stream.at(mark, 40, 0x10, "retransmission");
  stream.at(mark + 10, 20, 0x10, "retransmission inside");
  stream.at(mark + 20, 40, 0x10, "overlap beyond next");
  stream.flow.next = mark + 60;
  stream.data(10, "after overlap");
  stream.flow.next += 100;
  stream.data(10, "gap");
  stream.data(10, "after gap");
  stream.at(stream.flow.next - 5, 0, 0x10, "empty before next");
  stream.at(stream.flow.next + 7, 0, 0x02, "SYN mid-flow");
  stream.flow.next += 8;
  stream.data(10, "after SYN");
  stream.at(stream.flow.next, 0, 0x04, "RST");
  stream.data(10, "after RST");
  stream.at(stream.flow.next, 12, 0x11, "data with FIN");
  stream.flow.next += 13;
  stream.data(5, "after FIN");
  stream.at(stream.flow.next, 9, 0x12, "SYN with data");
  stream.flow.next += 10;
  stream.data(9, "after SYN with data");
  bench.run_until_idle("sequence rows");

  // Two flows whose keys hash to one index
  std::map<uint32_t, Flow> seen;
  Flow first;
  Flow other;
  for (;;) {
    Flow flow = bench.random_flow();
    uint32_t index = Bench::index_of(flow);
    auto found = seen.find(index);
    if (found != seen.end() && !used.count(index)) {
      first = found->second;
      other = flow;
      break;
    }
    seen[index] = flow;
  }
  Stream a(bench, first);
  Stream b(bench, other);
  a.syn("flow A");
  b.syn("flow B takes the index");
  a.data(20, "flow A again");
  a.data(20, "flow A continues");
  b.data(20, "flow B again");
  bench.run_until_idle("shared index");
  bench.flush_and_compare("sequence rows");
}

// Segments without payload after a swap, which must keep the stamp and bits of the last
// segment with payload in the cache and in memory
void test_empty_after_swap(Bench& bench) {
  scenario_start(bench, "pure ACKs and FINs without payload after a swap keep the tail, its vector and stamp");
  std::set<uint32_t> used;
  std::vector<Stream> streams;
  for (int i = 0; i < 8; ++i) streams.emplace_back(bench, distinct_flow(bench, used, i % 4 == 0));
  for (auto& stream : streams) {
    stream.syn();
    stream.data(40);
    stream.data(1 + int(bench.rng()() % 90));
  }
  bench.run_until_idle("segments with payload");

  // Send two pure ACKs on every flow and a FIN without payload on every other one
  bench.swap_generation();
  std::vector<Packet*> empties;
  for (size_t i = 0; i < streams.size(); ++i) {
    Stream& stream = streams[i];
    empties.push_back(&stream.at(stream.flow.next, 0, 0x10, "pure ACK"));
    empties.push_back(&stream.at(stream.flow.next, 0, 0x10, "pure ACK again"));
    if (i % 2 == 1) {
      empties.push_back(&stream.at(stream.flow.next, 0, 0x11, "FIN without payload"));
      stream.flow.next += 1;
    }
  }
  for (const Packet* packet : empties) {
    report(packet->has_context && !packet->carry && !packet->advance && packet->gen == 2,
           "packet " + std::to_string(packet->pkt_num) + " (" + packet->label +
               "): generation 2, neither carry nor tail write expected");
  }
  bench.run_until_idle("segments without payload");

  // Check the written-back images, the stamp against the model and the bits against the last write
  std::set<uint32_t> indexes;
  for (const Stream& stream : streams) indexes.insert(Bench::index_of(stream.flow));
  bench.flush_and_compare("segments without payload");
  for (uint32_t index : indexes) {
    Image image = bench.memory.image(index);
    Image want = bench.model_for(index).context_bytes(index);
    uint32_t stamp = 0;
    uint64_t bits = 0;
    for (int b = 0; b < 4; ++b) stamp |= uint32_t(image[size_t(44 + b)]) << (8 * b);
    for (int b = 0; b < 8; ++b) bits |= uint64_t(image[size_t(48 + b)]) << (8 * b);
    bits &= (uint64_t(1) << HIT_VEC_W) - 1;
    auto last = bench.last_vector(index);
    bool same_stamp = std::equal(image.begin() + 44, image.begin() + 48, want.begin() + 44);
    report(same_stamp && stamp == 1 && last.second == 1 && bits == last.first,
           "index " + std::to_string(index) + ": stamp " + std::to_string(stamp) +
               " and vector bits of the last segment with payload written back");
  }

  // Continue every flow, which misses, reads the image back and carries the old stamp
  for (auto& stream : streams) stream.data(1 + int(bench.rng()() % 60), "after the empty segments");
  bench.run_until_idle("segments after the empty ones");
  bench.flush_and_compare("after the empty segments");
}

// Eviction of a dirty flow and a re-miss while its write-back is outstanding
void test_evict_remiss(Bench& bench) {
  scenario_start(bench, "eviction and a re-miss with the write-back outstanding "
                        "(counterexamples: a miss reads memory ahead of the write-back, "
                        "the buffer is freed when the write is sent)");
  std::set<uint32_t> used;
  Stream stream(bench, distinct_flow(bench, used));
  stream.syn();
  stream.data(45, "before eviction");
  bench.run_until_idle("evict setup");
  bench.memory.config.write_latency = 400;
  bench.memory.config.read_latency = 30;
  bench.memory.config.jitter = 0;
  for (int i = 0; i < kBuild.cache_entries; ++i) {
    Stream fresh(bench, distinct_flow(bench, used));
    fresh.syn("evicting flow");
  }
  stream.data(30, "re-miss behind the write-back");
  stream.data(30, "next after re-miss");
  bench.run_until_idle("re-miss");
  bench.memory.config = Memory::Config{};
  bench.flush_and_compare("re-miss");
}

// The two lookup cycles: allocation of the entry the next packet hit
void test_lookup_forwarding(Bench& bench) {
  scenario_start(bench, "full cache, a miss evicting the entry that the packet right behind it hit "
                        "(counterexample: no lookup bypass)");
  std::set<uint32_t> used;
  auto flows = bench.evict_all("forwarding setup");
  for (const Flow& flow : flows) used.insert(Bench::index_of(flow));
  bench.memory.config.write_latency = 150;
  bench.memory.config.read_latency = 40;
  bench.pacing.header_spacing = 1;
  bench.pacing.matcher_cycles = 40;

  // Pin the entry behind the hand, then pair each miss with the flow of its victim
  Stream pinned(bench, flows.back());
  pinned.data(9, "hit that pins an entry");
  const int pairs = 8;
  std::map<uint32_t, int> reads_before = bench.memory.reads_of;
  for (int i = 0; i < pairs; ++i) {
    Stream fresh(bench, distinct_flow(bench, used));
    fresh.syn("miss that evicts");
    Stream victim(bench, flows[size_t(2 * i)]);
    victim.data(12, "evicted index one cycle behind");
  }
  bench.run_until_idle("forwarding, different indexes");
  int missed = 0;
  for (int i = 0; i < pairs; ++i) {
    uint32_t index = Bench::index_of(flows[size_t(2 * i)]);
    missed += bench.memory.reads_of[index] - reads_before[index];
  }
  report(missed == pairs, "every packet behind an eviction of its index missed (" + std::to_string(missed) +
                              " of " + std::to_string(pairs) + ")");

  // Two packets of one new index one cycle apart end on one entry
  for (int i = 0; i < pairs; ++i) {
    Flow flow = distinct_flow(bench, used);
    Stream fresh(bench, flow);
    fresh.syn("first miss");
    fresh.data(14, "same index one cycle behind");
    bench.run_until_idle("forwarding, same index");
    report(bench.memory.reads_of[Bench::index_of(flow)] == 1, "two packets of one index one cycle apart read once");
  }
  bench.pacing = Pacing{};
  bench.flush_and_compare("forwarding");
}

// Read slots returning in reverse order with errors on chosen beats
void test_reverse_and_read_errors(Bench& bench) {
  scenario_start(bench, "every read slot returning in reverse order, read errors on chosen beats "
                        "(counterexample: a read slot is freed at its first beat)");
  std::set<uint32_t> used;
  std::vector<Stream> streams;
  for (int i = 0; i < kBuild.read_slots; ++i) streams.emplace_back(bench, distinct_flow(bench, used));
  for (auto& stream : streams) {
    stream.syn();
    stream.data(20);
  }
  bench.evict_all("reverse setup");
  bench.memory.config.reverse = true;
  bench.memory.config.reverse_batch = kBuild.read_slots;
  bench.memory.config.r_stall = 0;
  const int beats[3] = {0, 2, 3};
  for (int k = 0; k < 3; ++k) bench.fail_read(Bench::index_of(streams[size_t(k)].flow), beats[k]);
  bench.pacing.header_spacing = 1;
  uint64_t errors_before = bench.axi_read_errors;
  for (auto& stream : streams) stream.data(15, "returns in reverse");
  for (int k = 0; k < 3; ++k) streams[size_t(k)].data(11, "right behind a read error");
  bench.run_until_idle("reverse");
  report(bench.axi_read_errors - errors_before == 3, "one read error pulse for each failed burst");
  report(bench.memory.out_of_order > 0 && bench.memory.interleaved > 0,
         "reads returned out of order with interleaved beats");
  bench.memory.config = Memory::Config{};
  bench.flush_and_compare("reverse");

  scenario_start(bench, "read error whose packet has a MAC error, then a second packet");
  Stream flow(bench, distinct_flow(bench, used));
  flow.syn();
  flow.data(25);
  bench.evict_all("read error setup");
  bench.fail_read(Bench::index_of(flow.flow), 1);
  flow.at(flow.flow.next, 20, 0x10, "read error with MAC error", true);
  flow.data(20, "second packet, still marked");
  flow.data(20, "third packet after the commit");
  bench.run_until_idle("read error with MAC error");
  bench.flush_and_compare("read error with MAC error");
}

// Failed reads whose RLAST meets the commits of up to 63 earlier packets
enum class Ahead { kHits, kMisses, kMixed };

void test_read_error_bound(Bench& bench, Ahead ahead, const char* title, int rounds) {
  scenario_start(bench, title);
  std::set<uint32_t> used;
  std::vector<Stream> warm;
  for (int i = 0; i < PKTS_IN_FLIGHT - 1; ++i) warm.emplace_back(bench, distinct_flow(bench, used));
  for (auto& stream : warm) stream.syn();
  bench.run_until_idle("read error bound warm-up");
  bench.memory.max_reads = 0;

  for (int round = 0; round < rounds; ++round) {
    auto& rng = bench.rng();

    // Touch every hit flow so that its entry is cached when the round starts
    for (auto& stream : warm) stream.at(stream.flow.next, 0, 0x10, "pure ACK");
    bench.run_until_idle("read error bound refresh");

    // Hold end records in the first pass and tail writes in the second, both with exact data
    // timing, and either of them with random R stalls in the third
    const int passes = 3;
    const int pass = round * passes / rounds;
    const bool held = ahead != Ahead::kMixed;
    const bool aligned = held && pass < 2;
    const bool hold_ends = held && (pass == 0 || (pass == 2 && round % 2 == 0));
    bench.memory.config = Memory::Config{};
    bench.memory.config.read_latency = (ahead == Ahead::kMisses ? 140 : 60) + int(rng() % 61);
    bench.memory.config.jitter = held ? 0 : 40;
    bench.memory.config.r_stall = aligned ? 0 : int(rng() % 60);
    bench.pacing = Pacing{};
    bench.pacing.header_spacing = 1;
    bench.pacing.matcher_cycles = 2 + int(rng() % 6);
    bench.pacing.matcher_slots = PKTS_IN_FLIGHT;
    bench.pacing.end_delay = held ? 1 : 1 + int(rng() % 40);
    bench.hold_ends = hold_ends;
    bench.hold_tail_writes = held && !hold_ends;

    // Queue 63 packets and a failed read behind them, in the third pass with more failed reads among them
    std::vector<uint32_t> failing;
    for (int position = 0; position < PKTS_IN_FLIGHT; ++position) {
      bool fail = position == PKTS_IN_FLIGHT - 1 || (!aligned && rng() % 24 == 0);
      bool hit = !fail && (ahead == Ahead::kHits || (ahead == Ahead::kMixed && rng() % 2));
      if (hit) {
        warm[size_t(position)].data(1 + int(rng() % 40), "hit ahead");
        continue;
      }
      Stream fresh(bench, distinct_flow(bench, used));
      uint32_t index = Bench::index_of(fresh.flow);
      if (fail) {
        bench.fail_read_beats(index, 1 + unsigned(rng() % 15));
        failing.push_back(index);
      }
      fresh.data(1 + int(rng() % 40), fail ? "failed read" : "miss ahead");
    }
    int behind = int(rng() % 8);
    for (int i = 0; i < behind; ++i) warm[size_t(i)].data(1 + int(rng() % 40), "hit behind");

    // Release the held records near the arrival of the last failed read
    int offset = -24 + round % (rounds / passes);
    if (held) {
      uint32_t last = failing.back();
      uint64_t give_up = bench.cycle + 5000;
      while (!bench.memory.reads_of.count(last) && bench.cycle < give_up) bench.run_cycles(1);
      report(bench.memory.reads_of.count(last) > 0,
             "read of the 64th packet issued while 63 packets are held at their end");
      uint64_t release = bench.cycle + uint64_t(std::max(0, bench.memory.config.read_latency + offset));
      while (bench.cycle < release) bench.run_cycles(1);

      // Leave single-cycle gaps in the first released records of the third pass
      for (int i = 0; i < (aligned ? 0 : 12); ++i) {
        bool gap = rng() % 4 == 0;
        bench.hold_ends = hold_ends && gap;
        bench.hold_tail_writes = !hold_ends && gap;
        bench.run_cycles(1);
      }
      bench.hold_ends = bench.hold_tail_writes = false;
    }
    bench.run_until_idle("read error bound");
    std::string how = !held ? "end records and tail writes in flow"
                            : std::string(hold_ends ? "end records" : "tail writes") + " released at " +
                                  std::to_string(offset) + " from the data";
    std::printf("flow: round %d, %zu failed reads, latency %d, R stall %d%%, %s, largest delay %d\n", round,
                failing.size(), bench.memory.config.read_latency, bench.memory.config.r_stall, how.c_str(),
                bench.take_read_delay());
  }
  std::printf("flow: %d reads outstanding at most\n", bench.memory.max_reads);
  if (ahead == Ahead::kMisses) report(bench.memory.max_reads == kBuild.read_slots, "every read slot busy at once");
  bench.memory.config = Memory::Config{};
  bench.pacing = Pacing{};
  bench.flush_and_compare(title);
}

// A write error, then a miss on the same index
void test_write_error(Bench& bench) {
  scenario_start(bench, "write error on a write-back, then a miss on the same index");
  std::set<uint32_t> used;
  Stream stream(bench, distinct_flow(bench, used));
  stream.syn();
  stream.data(35, "lost by the write error");
  uint32_t index = Bench::index_of(stream.flow);
  bench.memory.write_fail.insert(index);
  uint64_t before = bench.axi_write_errors;
  bench.evict_all("write error");
  report(bench.axi_write_errors - before == 1, "one write error pulse for the failed burst");
  bench.forget_index(index);
  stream.data(20, "miss after the write error");
  stream.data(20, "next after the write error");
  bench.run_until_idle("write error");
  bench.flush_and_compare("write error");
}

// First write-backs of many flows, most of them failing, with B responses back to back
void test_write_errors_back_to_back(Bench& bench) {
  scenario_start(bench, "write errors on held write responses released back to back with random B stalls");
  std::set<uint32_t> used;
  std::vector<Stream> streams;
  for (int i = 0; i < 24; ++i) streams.emplace_back(bench, distinct_flow(bench, used));
  for (auto& stream : streams) {
    stream.syn();
    stream.data(1 + int(bench.rng()() % 60));
  }
  bench.run_until_idle("write errors setup");

  // Fail two of every three write-backs and hold the responses until all are queued
  std::vector<uint32_t> lost;
  for (size_t i = 0; i < streams.size(); ++i) {
    if (i % 3 == 2) continue;
    uint32_t index = Bench::index_of(streams[i].flow);
    bench.memory.write_fail.insert(index);
    lost.push_back(index);
  }
  bench.memory.config.b_batch = int(streams.size());
  bench.memory.config.b_stall = int(bench.rng()() % 30);
  std::set<uint32_t> checked = bench.touched();
  uint64_t before = bench.memory.write_errors;
  uint64_t in_a_row = bench.write_errors_in_a_row;
  bench.evict_all("write errors");
  report(bench.memory.write_errors - before == lost.size(),
         "every marked write-back answered with an error (" + std::to_string(bench.memory.write_errors - before) +
             " of " + std::to_string(lost.size()) + ")");
  std::printf("flow: %llu error responses in the cycle after another\n",
              static_cast<unsigned long long>(bench.write_errors_in_a_row - in_a_row));
  report(bench.write_errors_in_a_row > in_a_row, "error responses in consecutive cycles");

  // Start a fresh model for every lost index, whose image never reached memory
  for (uint32_t index : lost) bench.forget_index(index);
  bench.compare("write errors", checked);
  for (auto& stream : streams) stream.data(1 + int(bench.rng()() % 60), "after the write-backs");
  bench.run_until_idle("after the write errors");
  bench.memory.config = Memory::Config{};
  bench.flush_and_compare("write errors back to back");
}

// Pinned entries under eviction pressure
void test_pin_pressure(Bench& bench) {
  scenario_start(bench, "pinned entries under eviction pressure (counterexample: the clock hand ignores pins)");
  std::set<uint32_t> used;
  std::vector<Stream> streams;
  for (int i = 0; i < kBuild.cache_entries; ++i) streams.emplace_back(bench, distinct_flow(bench, used));
  for (auto& stream : streams) stream.syn();
  bench.run_until_idle("pin setup");
  bench.pacing.matcher_cycles = 200;
  bench.pacing.matcher_slots = 64;
  bench.pacing.header_spacing = 1;
  for (int round = 0; round < 4; ++round) {
    for (int i = 0; i < 40; ++i) streams[size_t((round * 40 + i) % streams.size())].data(8, "pinned hit");
    for (int i = 0; i < 40; ++i) {
      Stream fresh(bench, distinct_flow(bench, used));
      fresh.syn("miss under pressure");
    }
  }
  bench.run_until_idle("pin pressure");
  bench.pacing = Pacing{};
  bench.flush_and_compare("pin pressure");
}

// Reset with every read slot busy and a write-back outstanding
void test_reset(Bench& bench) {
  scenario_start(bench, "reset with every read slot busy and a write-back outstanding "
                        "(counterexample: the memory port is not reset with the block)");
  std::set<uint32_t> used;
  std::vector<Stream> dirty;
  for (int i = 0; i < kBuild.cache_entries; ++i) {
    Stream stream(bench, distinct_flow(bench, used));
    if (i < 8) {
      stream.syn("dirty before reset");
      dirty.push_back(stream);
    } else {
      stream.at(stream.flow.next, 0, 0x02, "clean before reset", true);
    }
  }
  bench.run_until_idle("reset setup");
  bench.memory.config.read_latency = 800;
  bench.memory.config.write_latency = 800;
  bench.pacing.header_spacing = 1;
  bench.pacing.desc_stall = 100;
  // Hold descriptors too when the packet limit leaves room beside a full set of reads
  const int held = std::min(4, PKTS_IN_FLIGHT - kBuild.read_slots);
  for (int i = 0; i < held; ++i) dirty[size_t(4 + i)].data(10, "descriptor held at reset");
  for (int i = 0; i < PKTS_IN_FLIGHT - held; ++i) {
    Stream stream(bench, distinct_flow(bench, used));
    stream.syn("miss before reset");
  }
  bench.run_cycles(40);
  if (held > 0) report(bench.top()->o_desc_valid, "descriptor waiting as reset starts");
  int waited = 0;
  while ((bench.memory.reads_outstanding() < kBuild.read_slots || bench.memory.writes_outstanding() == 0) &&
         waited < 3000) {
    bench.run_cycles(1);
    ++waited;
  }
  report(bench.memory.reads_outstanding() == kBuild.read_slots && bench.memory.writes_outstanding() > 0,
         "every read slot busy and a write-back outstanding before reset");
  bench.reset_mid_traffic();
  bench.memory.config = Memory::Config{};
  bench.pacing = Pacing{};
  Stream after(bench, distinct_flow(bench, used));
  after.syn("first cycle after reset");
  bench.check_first_cycle = true;
  after.data(30, "after reset");
  after.data(30, "after reset");
  for (int i = 0; i < 8; ++i) {
    Stream fresh(bench, distinct_flow(bench, used));
    fresh.syn("new read after reset");
  }
  bench.run_until_idle("after reset");
  report(bench.memory.reused_after_reset > 0, "an ARID outstanding at reset is used again after it");
  bench.flush_and_compare("reset");
}

// Random traffic over many flows with stalls and errors
void test_random(Bench& bench, int packets) {
  scenario_start(bench, "random traffic with stalls, evictions and MAC errors");
  bench.pacing.desc_stall = 25;
  bench.pacing.matcher_jitter = 12;
  bench.pacing.header_spacing = 1;
  bench.memory.config.read_latency = 60;
  bench.memory.config.write_latency = 90;
  bench.memory.config.jitter = 60;
  std::set<uint32_t> used;
  std::vector<Stream> streams;
  const int flow_count = kBuild.cache_entries + kBuild.cache_entries / 2;
  for (int i = 0; i < flow_count; ++i) streams.emplace_back(bench, distinct_flow(bench, used, i % 5 == 0));
  for (int i = 0; i < packets; ++i) {
    Stream& stream = streams[bench.rng()() % streams.size()];
    int kind = int(bench.rng()() % 20);
    if (kind == 0) {
      stream.syn();
    } else if (kind == 1) {
      stream.at(stream.flow.next - 20, 20, 0x10, "retransmission");
    } else if (kind == 2) {
      stream.at(stream.flow.next, 30, 0x10, "MAC error", true);
    } else if (kind == 3) {
      stream.at(stream.flow.next, 0, 0x10, "ACK");
    } else {
      stream.data(1 + int(bench.rng()() % 200));
    }
    if (i % 500 == 499) {
      std::printf("flow: random traffic, %d packets queued\n", i + 1);
      std::fflush(stdout);
    }
  }
  bench.run_until_idle("random", 4000000);
  bench.flush_and_compare("random");
}

// Throughput with every flow hitting
void test_throughput_hit(Bench& bench) {
  scenario_start(bench, "throughput, every flow hitting, 64-byte frames");
  bench.memory.config.read_latency = 100;
  bench.memory.config.jitter = 0;
  std::set<uint32_t> used;
  std::vector<Stream> streams;
  for (int i = 0; i < kBuild.cache_entries; ++i) streams.emplace_back(bench, distinct_flow(bench, used));
  for (auto& stream : streams) stream.syn();
  bench.run_until_idle("throughput hit warm-up");
  bench.pacing.header_spacing = 2;
  bench.pacing.matcher_cycles = 2;
  bench.memory.config = Memory::Config{};
  const int rounds = 3;
  for (int round = 0; round < rounds; ++round) {
    for (auto& stream : streams) stream.data(10, "64-byte frame");
  }
  uint64_t start_cycle = bench.cycle;
  uint64_t start_accepts = bench.header_accepts();
  uint64_t target = start_accepts + uint64_t(rounds) * streams.size();
  while (bench.header_accepts() < target && bench.cycle - start_cycle < 100000) bench.run_cycles(1);
  double rate = double(bench.header_accepts() - start_accepts) / double(bench.cycle - start_cycle);
  std::printf("flow: %d flows hitting, %.4f header records per cycle (target 0.5)\n",
              kBuild.cache_entries, rate);
  report(rate >= 0.5 * 0.99, "one header record every two cycles with every flow hitting");
  bench.run_until_idle("throughput hit");
  bench.flush_and_compare("throughput hit");
}

// Throughput with every context missing at 100-cycle latency
void test_throughput_miss(Bench& bench) {
  const int spacing = 256 / (kBuild.small ? 16 : 32);
  scenario_start(bench, "throughput, every context missing at 100 cycles, 256-byte frames");
  bench.memory.config.read_latency = 100;
  bench.memory.config.write_latency = 100;
  bench.memory.config.jitter = 0;
  bench.memory.config.ar_stall = bench.memory.config.r_stall = 0;
  bench.memory.config.aw_stall = bench.memory.config.w_stall = bench.memory.config.b_stall = 0;
  std::set<uint32_t> used;
  std::vector<Stream> streams;
  const int flow_count = 4 * kBuild.cache_entries;
  for (int i = 0; i < flow_count; ++i) streams.emplace_back(bench, distinct_flow(bench, used));
  bench.pacing.header_spacing = spacing;
  bench.pacing.matcher_cycles = spacing;
  for (auto& stream : streams) stream.syn();
  bench.run_until_idle("throughput miss warm-up");
  const uint64_t reads_before = bench.memory.reads;
  for (auto& stream : streams) stream.data(202, "256-byte frame");
  uint64_t start_cycle = bench.cycle;
  uint64_t start_accepts = bench.header_accepts();
  uint64_t target = start_accepts + streams.size();
  while (bench.header_accepts() < target && bench.cycle - start_cycle < 400000) bench.run_cycles(1);
  double rate = double(bench.header_accepts() - start_accepts) / double(bench.cycle - start_cycle);
  bench.run_until_idle("throughput miss");
  std::printf("flow: every context missing, %.4f header records per cycle (target %.4f), %llu reads, "
              "%d reads and %d writes outstanding at most\n",
              rate, 1.0 / spacing, static_cast<unsigned long long>(bench.memory.reads - reads_before),
              bench.memory.max_reads, bench.memory.max_writes);
  report(bench.memory.reads - reads_before == uint64_t(flow_count), "every context of the measured round missed");
  report(rate >= (1.0 / spacing) * 0.99, "one header record every " + std::to_string(spacing) +
                                            " cycles with every context missing");
  bench.flush_and_compare("throughput miss");
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  bool quick = false;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("--seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 7, nullptr, 10);
    if (arg == "--quick") quick = true;
  }
  Verilated::commandArgs(argc, argv);
  std::printf("flow: %s build, seed %llu\n", kBuild.small ? "small" : "large",
              static_cast<unsigned long long>(seed));
  Bench bench(seed);
  test_mixed(bench);
  test_review_2(bench);
  test_review_6(bench);
  test_review_8(bench);
  test_fgf(bench);
  test_between_halves(bench);
  test_sequence_rows(bench);
  test_empty_after_swap(bench);
  test_evict_remiss(bench);
  test_lookup_forwarding(bench);
  test_reverse_and_read_errors(bench);
  test_read_error_bound(bench, Ahead::kHits,
                        "read error behind 63 hits, end records or tail writes held and released as its data "
                        "returns, R stalls in the third pass",
                        90);
  test_read_error_bound(bench, Ahead::kMisses,
                        "read error behind 63 misses with every read slot busy, end records or tail writes held "
                        "and released as its data returns, R stalls in the third pass",
                        90);
  test_read_error_bound(bench, Ahead::kMixed,
                        "read errors among back-to-back hits and misses, random R stalls and read latency", 20);
  test_write_error(bench);
  test_write_errors_back_to_back(bench);
  test_pin_pressure(bench);
  test_reset(bench);
  test_random(bench, quick ? 500 : 3000);
  test_throughput_hit(bench);
  test_throughput_miss(bench);
  bench.close_errors();
  std::printf("flow: largest read error delay of the run %d cycles (bound %d)\n", bench.run_read_delay(),
              READ_ERROR_DELAY);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
