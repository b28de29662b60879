// Parser unit testbench
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <filesystem>
#include <fstream>
#include <memory>
#include <map>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "Vthr_parser.h"
#include "thr_model.h"
#include "verilated.h"

namespace {

#ifdef THR_TB_SMALL
constexpr int BEAT_BYTES = 16;
#else
constexpr int BEAT_BYTES = 32;
#endif
constexpr int COUNT_W = BEAT_BYTES == 32 ? 6 : 5;
constexpr int DATA_W = BEAT_BYTES * 8;
constexpr int PKTS_IN_FLIGHT = 64;
constexpr int MAX_FRAME = 9216;
constexpr uint64_t WATCHDOG_CYCLES = 10000;

int passed = 0;
int failed = 0;

void report(bool ok, const std::string& what) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", what.c_str());
  }
}

// Bit access on Verilator signals of any width
uint64_t bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

// Field positions of header_rec_t, counted from bit 0
struct HeaderLayout {
  static constexpr int PAYLOAD_LEN = 0;
  static constexpr int SEQ = 16;
  static constexpr int TCP_FLAGS = 48;
  static constexpr int DST_PORT = 56;
  static constexpr int SRC_PORT = 72;
  static constexpr int PROTOCOL = 88;
  static constexpr int DST_ADDR = 96;
  static constexpr int SRC_ADDR = 224;
  static constexpr int TCP = 352;
  static constexpr int L4_VALID = 353;
  static constexpr int IPV6 = 354;
  static constexpr int IP_VALID = 355;
  static constexpr int LENGTH_ERROR = 356;
  static constexpr int FRAGMENT = 357;
  static constexpr int UNSUPPORTED = 358;
  static constexpr int NOT_INSPECTED = 359;
  static constexpr int INSPECT = 360;
  static constexpr int GEN = 361;
  static constexpr int PKT_NUM = 393;
  static constexpr int WIDTH = 409;
};

struct Frame {
  std::vector<uint8_t> bytes;
  std::vector<bool> beat_error;  // tuser of each beat
  std::string origin;
};

struct Expected {
  Frame frame;
  uint16_t pkt_num = 0;
  uint32_t gen = 0;
  bool gen_bank = false;
  thr::ParseResult parse;
};

// Traffic settings of one phase
struct Phase {
  std::string name;
  int in_percent = 100;
  int frame_ready_percent = 100;
  int payload_ready_percent = 100;
  int class_ready_percent = 100;
  int flow_ready_percent = 100;
  int end_ready_percent = 100;
  int credit_percent = 100;
  int control_change_percent = 0;
};

// Random frame builder
class FrameMaker {
 public:
  explicit FrameMaker(uint32_t seed) : rng_(seed) {}

  int range(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(int percent) { return range(0, 99) < percent; }
  uint8_t byte() { return uint8_t(range(0, 255)); }

  void put16(std::vector<uint8_t>& out, uint32_t value) {
    out.push_back(uint8_t(value >> 8));
    out.push_back(uint8_t(value));
  }

  Frame make() {
    Frame frame;
    std::vector<uint8_t>& out = frame.bytes;
    if (chance(3)) {
      int length = range(1, 200);
      for (int i = 0; i < length; ++i) out.push_back(byte());
      frame.origin = "random bytes";
      finish(frame);
      return frame;
    }
    for (int i = 0; i < 12; ++i) out.push_back(byte());
    int tags = chance(60) ? 0 : range(1, chance(20) ? 3 : 2);
    for (int i = 0; i < tags; ++i) {
      put16(out, chance(50) ? 0x8100 : 0x88A8);
      put16(out, uint32_t(range(0, 0xFFFF)));
    }
    int kind = range(0, 99);
    std::vector<uint8_t> l4;
    uint8_t protocol = chance(45) ? 6 : chance(85) ? 17 : (chance(50) ? 1 : byte());
    if (kind < 5) {
      put16(out, chance(50) ? 0x0806 : uint32_t(range(0, 0xFFFF)));
      add_payload(out, range(0, 100));
      frame.origin = "other ethertype";
    } else if (kind < 55) {
      put16(out, 0x0800);
      build_l4(l4, protocol);
      int ihl = chance(90) ? (chance(60) ? 5 : range(5, 15)) : range(0, 15);
      int header_bytes = std::max(ihl, 5) * 4;
      int total = header_bytes + int(l4.size());
      if (chance(10)) total = std::max(0, total + range(-40, 40));
      if (chance(3)) total = range(0, 0xFFFF);
      size_t ip = out.size();
      out.push_back(uint8_t(((chance(96) ? 4 : range(0, 15)) << 4) | ihl));
      out.push_back(byte());
      put16(out, uint32_t(std::min(total, 0xFFFF)));
      put16(out, uint32_t(range(0, 0xFFFF)));
      uint32_t fragment = 0;
      if (chance(10)) fragment = chance(50) ? 0x2000 : uint32_t(range(1, 0x1FFF)) | (chance(50) ? 0x2000 : 0);
      if (chance(20)) fragment |= 0x4000;
      put16(out, fragment);
      out.push_back(byte());
      out.push_back(protocol);
      put16(out, 0);
      while (out.size() < ip + size_t(header_bytes)) out.push_back(byte());
      out.insert(out.end(), l4.begin(), l4.end());
      frame.origin = "ipv4";
    } else {
      put16(out, 0x86DD);
      uint8_t next = chance(90) ? protocol : (chance(50) ? 0 : 58);
      build_l4(l4, next);
      int length = int(l4.size());
      if (chance(10)) length = std::max(0, length + range(-40, 40));
      out.push_back(uint8_t((chance(96) ? 6 : range(0, 15)) << 4));
      out.push_back(byte());
      out.push_back(byte());
      out.push_back(byte());
      put16(out, uint32_t(length));
      out.push_back(next);
      out.push_back(byte());
      for (int i = 0; i < 32; ++i) out.push_back(byte());
      out.insert(out.end(), l4.begin(), l4.end());
      frame.origin = "ipv6";
    }
    if (out.size() < 60 && chance(50)) out.resize(60, 0);
    if (chance(10)) add_payload(out, range(1, 40));
    if (chance(12)) out.resize(size_t(range(1, int(out.size()))));
    finish(frame);
    return frame;
  }

  // A frame of an exact length made from a UDP header and payload
  Frame sized(int length) {
    Frame frame;
    std::vector<uint8_t>& out = frame.bytes;
    for (int i = 0; i < 12; ++i) out.push_back(byte());
    put16(out, 0x0800);
    int total = std::max(length - 14, 28);
    out.push_back(0x45);
    out.push_back(0);
    put16(out, uint32_t(total));
    put16(out, 0);
    put16(out, 0);
    out.push_back(64);
    out.push_back(17);
    put16(out, 0);
    for (int i = 0; i < 8; ++i) out.push_back(byte());
    put16(out, uint32_t(range(0, 0xFFFF)));
    put16(out, uint32_t(range(0, 0xFFFF)));
    put16(out, uint32_t(total - 20));
    put16(out, 0);
    out.resize(size_t(length));
    for (size_t i = 42; i < out.size(); ++i) out[i] = byte();
    frame.origin = "sized " + std::to_string(length);
    frame.beat_error.assign((out.size() + BEAT_BYTES - 1) / BEAT_BYTES, false);
    return frame;
  }

 private:
  void add_payload(std::vector<uint8_t>& out, int length) {
    for (int i = 0; i < length; ++i) out.push_back(byte());
  }

  void build_l4(std::vector<uint8_t>& l4, uint8_t protocol) {
    int payload = chance(70) ? range(0, 300) : (chance(90) ? range(0, 1600) : range(0, 8900));
    if (protocol == 6) {
      int offset = chance(90) ? (chance(60) ? 5 : range(5, 15)) : range(0, 15);
      for (int i = 0; i < 12; ++i) l4.push_back(byte());
      l4.push_back(uint8_t(offset << 4));
      l4.push_back(byte());
      for (int i = 0; i < 6; ++i) l4.push_back(byte());
      while (l4.size() < size_t(std::max(offset, 5) * 4)) l4.push_back(byte());
    } else if (protocol == 17) {
      for (int i = 0; i < 4; ++i) l4.push_back(byte());
      put16(l4, uint32_t(8 + payload));
      put16(l4, 0);
    }
    add_payload(l4, payload);
    if (l4.size() > 9000) l4.resize(9000);
  }

  void finish(Frame& frame) {
    if (frame.bytes.size() > size_t(MAX_FRAME)) frame.bytes.resize(MAX_FRAME);
    size_t beats = (frame.bytes.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    frame.beat_error.assign(beats, false);
    if (chance(5)) frame.beat_error[size_t(range(0, int(beats) - 1))] = true;
  }

  std::mt19937 rng_;
};

// Frames listed with MAC errors in the cases README, by pcap file name. False when the
// README or its MAC errors section is missing, because no frame could be marked then.
bool read_mac_errors(const std::string& directory, std::map<std::string, std::set<int>>& errors) {
  std::ifstream in(directory + "/README.rst");
  std::string line;
  std::string file;
  bool in_section = false;
  while (std::getline(in, line)) {
    if (line == "MAC errors") in_section = true;
    if (!in_section) continue;
    size_t tick = line.find("* - ``");
    if (tick != std::string::npos) {
      size_t end = line.find("``", tick + 6);
      file = end == std::string::npos ? "" : line.substr(tick + 6, end - tick - 6);
      continue;
    }
    size_t dash = line.find("  - ");
    if (!file.empty() && dash != std::string::npos) {
      std::string list = line.substr(dash + 4);
      for (char& c : list) c = c == ',' ? ' ' : c;
      std::istringstream numbers(list);
      int index;
      while (numbers >> index) errors[file].insert(index);
      file.clear();
    }
  }
  return in_section;
}

// Classic pcap files, either byte order, micro- or nanosecond stamps
bool read_pcap(const std::string& path, std::vector<Frame>& frames, const std::set<int>& mac_errors,
               int& records, std::vector<int>& empty) {
  records = 0;
  empty.clear();
  std::ifstream in(path, std::ios::binary);
  uint8_t header[24];
  if (!in.read(reinterpret_cast<char*>(header), 24)) return false;
  uint32_t magic = uint32_t(header[0]) | uint32_t(header[1]) << 8 | uint32_t(header[2]) << 16 |
                   uint32_t(header[3]) << 24;
  bool swap;
  if (magic == 0xA1B2C3D4u || magic == 0xA1B23C4Du) {
    swap = false;
  } else if (magic == 0xD4C3B2A1u || magic == 0x4D3CB2A1u) {
    swap = true;
  } else {
    return false;
  }
  auto word = [&](const uint8_t* p) {
    uint32_t little = uint32_t(p[0]) | uint32_t(p[1]) << 8 | uint32_t(p[2]) << 16 | uint32_t(p[3]) << 24;
    uint32_t big = uint32_t(p[3]) | uint32_t(p[2]) << 8 | uint32_t(p[1]) << 16 | uint32_t(p[0]) << 24;
    return swap ? big : little;
  };
  uint8_t record[16];
  while (in.read(reinterpret_cast<char*>(record), 16)) {
    const int index = records++;
    uint32_t length = word(record + 8);
    if (length > 262144) return false;
    Frame frame;
    frame.bytes.resize(length);
    if (length && !in.read(reinterpret_cast<char*>(frame.bytes.data()), length)) return false;

    // Skip an empty record but keep its number, so the marks of later frames stay on them
    if (frame.bytes.empty()) {
      empty.push_back(index);
      continue;
    }
    if (frame.bytes.size() > size_t(MAX_FRAME)) frame.bytes.resize(MAX_FRAME);
    frame.beat_error.assign((frame.bytes.size() + BEAT_BYTES - 1) / BEAT_BYTES, mac_errors.count(index) > 0);
    frame.origin = std::filesystem::path(path).filename().string() + " #" + std::to_string(index);
    frames.push_back(frame);
  }

  // Refuse a record header cut short at the end of the file
  return in.gcount() == 0;
}

class Bench {
 public:
  Bench(uint32_t seed) : context_(new VerilatedContext), dut_(new Vthr_parser(context_.get())), rng_(seed) {}

  ~Bench() { dut_->final(); }

  bool chance(int percent) { return std::uniform_int_distribution<int>(0, 99)(rng_) < percent; }

  // Reset for a few cycles, checking outputs on the way
  void reset() {
    dut_->i_rst_n = 0;
    dut_->i_s_axis_tvalid = 0;
    dut_->i_credit_return = 0;
    bool quiet = true;
    for (int i = 0; i < 5; ++i) {
      dut_->i_clk = 0;
      dut_->eval();
      quiet = quiet && !dut_->o_s_axis_tready && !dut_->o_frame_valid && !dut_->o_payload_valid &&
              !dut_->o_class_header_valid && !dut_->o_flow_header_valid && !dut_->o_end_valid &&
              !dut_->o_pkt_start_valid;
      tick();
    }
    dut_->i_rst_n = 1;
    dut_->eval();
    report(quiet, "outputs low during reset");
    report(dut_->o_s_axis_tready, "tready high in the first cycle after reset");
    pkt_num_ = 0;
    outstanding_ = 0;
    expected_.clear();
    frame_index_ = payload_index_ = class_index_ = flow_index_ = end_index_ = 0;
    end_pending_peak_ = 0;
    beats_.clear();
    payload_bytes_.clear();
    payload_beats_ = 0;
  }

  // Run frames through under one phase; returns cycles spent
  uint64_t run(const Phase& phase, const std::vector<Frame>& frames, uint64_t* first_accept = nullptr,
               uint64_t* last_accept = nullptr, int* adjacent_starts = nullptr) {
    std::printf("phase %s: %zu frames\n", phase.name.c_str(), frames.size());
    size_t next_frame = 0;
    size_t total = frames.size();
    uint64_t cycles = 0;
    uint64_t idle = 0;
    bool start_last_cycle = false;
    int starts_adjacent = 0;
    bool inspect_en = true;
    bool gen_valid = true;
    uint32_t gen_number = 7;
    size_t checked_before = end_index_;
    int phase_failed_before = failed;
    bool any_accept = false;

    while (end_index_ - checked_before < total || class_index_ < expected_.size() ||
           flow_index_ < expected_.size() || payload_index_ < expected_.size() ||
           frame_index_ < frame_beats_total_) {
      // Queue beats of the next frame
      if (beats_.empty() && next_frame < total) {
        load(frames[next_frame++]);
      }

      // Drive inputs
      if (phase.control_change_percent && chance(phase.control_change_percent)) {
        inspect_en = chance(85);
        gen_valid = chance(90);
        gen_number += chance(50) ? 1 : 0;
      }
      dut_->i_inspect_en = inspect_en;
      dut_->i_gen = (uint64_t(gen_valid) << 32) | gen_number;
      if (!tvalid_ && !beats_.empty() && chance(phase.in_percent)) {
        tvalid_ = true;
      }
      if (tvalid_) drive_beat(beats_.front());
      dut_->i_s_axis_tvalid = tvalid_;
      dut_->i_credit_return = outstanding_ > 0 && chance(phase.credit_percent);
      dut_->i_frame_ready = chance(phase.frame_ready_percent);
      dut_->i_payload_ready = chance(phase.payload_ready_percent);
      dut_->i_class_header_ready = chance(phase.class_ready_percent);
      dut_->i_flow_header_ready = chance(phase.flow_ready_percent);
      dut_->i_end_ready = chance(phase.end_ready_percent);
      dut_->i_clk = 0;
      dut_->eval();

      // Sample handshakes
      bool progress = false;
      if (dut_->i_credit_return) --outstanding_;
      bool accept = dut_->i_s_axis_tvalid && dut_->o_s_axis_tready;
      bool start = false;
      if (accept) {
        progress = true;
        any_accept = true;
        Beat beat = beats_.front();
        beats_.pop_front();
        tvalid_ = false;
        if (beat.first) {
          start = true;
          if (outstanding_ >= PKTS_IN_FLIGHT) report(false, "first beat accepted without a credit");
          ++outstanding_;
          Expected expected;
          expected.frame = *beat.frame;
          expected.pkt_num = pkt_num_++;
          expected.gen = gen_number;
          expected.gen_bank = gen_number & 1;
          expected.parse = thr::parse_frame(beat.frame->bytes, std::count(beat.frame->beat_error.begin(),
                                                                          beat.frame->beat_error.end(), true) > 0,
                                            inspect_en && gen_valid);
          expected_.push_back(expected);
          frame_beats_total_ += beat.frame->beat_error.size();
          pending_starts_.push_back(expected.gen_bank);
        }
        if (first_accept && *first_accept == 0) *first_accept = cycles + 1;
        if (last_accept) *last_accept = cycles + 1;
      }
      if (start && start_last_cycle) ++starts_adjacent;
      start_last_cycle = start;
      progress |= check_outputs();
      end_pending_peak_ = std::max(end_pending_peak_, expected_.size() - end_index_);

      tick();
      ++cycles;
      idle = progress ? 0 : idle + 1;
      if (idle >= WATCHDOG_CYCLES) {
        report(false, "watchdog: no progress for 10000 cycles in phase " + phase.name);
        return cycles;
      }
      if (context_->gotError()) {
        report(false, "assertion failed in phase " + phase.name);
        return cycles;
      }
    }
    if (adjacent_starts) *adjacent_starts = starts_adjacent;
    (void)any_accept;
    std::printf("phase %s: %zu packets checked in %llu cycles, %d failures\n", phase.name.c_str(), total,
                static_cast<unsigned long long>(cycles), failed - phase_failed_before);
    return cycles;
  }

 private:
  struct Beat {
    std::shared_ptr<Frame> frame;
    int index;
    bool first;
    bool last;
  };

  void tick() {
    dut_->i_clk = 1;
    dut_->eval();
    dut_->i_clk = 0;
    dut_->eval();
    context_->timeInc(1);
  }

  void load(const Frame& frame) {
    auto shared = std::make_shared<Frame>(frame);
    int beats = int(shared->beat_error.size());
    for (int i = 0; i < beats; ++i) beats_.push_back(Beat{shared, i, i == 0, i == beats - 1});
  }

  void drive_beat(const Beat& beat) {
    uint32_t* data = dut_->i_s_axis_tdata.data();
    uint32_t keep = 0;
    for (int lane = 0; lane < BEAT_BYTES; ++lane) {
      size_t at = size_t(beat.index) * BEAT_BYTES + size_t(lane);
      bool present = at < beat.frame->bytes.size();
      // Put noise in lanes past tkeep so the zeroing is checked
      uint8_t value = present ? beat.frame->bytes[at] : uint8_t(0xA5 ^ lane);
      set_bits(data, lane * 8, 8, value);
      if (present) keep |= 1u << lane;
    }
    dut_->i_s_axis_tkeep = keep;
    dut_->i_s_axis_tlast = beat.last;
    dut_->i_s_axis_tuser = beat.frame->beat_error[size_t(beat.index)];
  }

  std::string name(size_t index) const {
    const Expected& e = expected_[index];
    return "packet " + std::to_string(e.pkt_num) + " (" + e.frame.origin + ", " +
           std::to_string(e.frame.bytes.size()) + " bytes)";
  }

  // Check every output handshake of this cycle; true when one took place
  bool check_outputs() {
    bool progress = false;

    if (dut_->o_pkt_start_valid) {
      if (pending_starts_.empty()) {
        report(false, "packet start pulse without a first beat");
      } else {
        if (bool(dut_->o_pkt_start_bank) != pending_starts_.front()) report(false, "packet start bank");
        pending_starts_.pop_front();
      }
    }

    if (dut_->o_frame_valid && dut_->i_frame_ready) {
      progress = true;
      check_frame_beat();
    }
    if (dut_->o_payload_valid && dut_->i_payload_ready) {
      progress = true;
      check_payload_beat();
    }
    if (dut_->o_class_header_valid && dut_->i_class_header_ready) {
      progress = true;
      check_header(class_index_++, "class");
    }
    if (dut_->o_flow_header_valid && dut_->i_flow_header_ready) {
      progress = true;
      check_header(flow_index_++, "flow");
    }
    if (dut_->o_end_valid && dut_->i_end_ready) {
      progress = true;
      check_end();
    }
    return progress;
  }

  void check_frame_beat() {
    const uint32_t* words = dut_->o_frame.data();
    if (frame_packet_ >= expected_.size()) {
      report(false, "frame beat without a packet");
      return;
    }
    const Frame& frame = expected_[frame_packet_].frame;
    bool ok = true;
    uint32_t keep = 0;
    for (int lane = 0; lane < BEAT_BYTES; ++lane) {
      size_t at = size_t(frame_beat_) * BEAT_BYTES + size_t(lane);
      bool present = at < frame.bytes.size();
      if (present) keep |= 1u << lane;
      uint8_t want = present ? frame.bytes[at] : 0;
      if (bits(words, BEAT_BYTES + 2 + lane * 8, 8) != want) ok = false;
    }
    bool last = size_t(frame_beat_) + 1 == frame.beat_error.size();
    ok = ok && bits(words, 2, BEAT_BYTES) == keep && bits(words, 1, 1) == last &&
         bits(words, 0, 1) == frame.beat_error[size_t(frame_beat_)];
    if (!ok) report(false, name(frame_packet_) + ": frame beat " + std::to_string(frame_beat_));
    ++frame_index_;
    if (last) {
      ++frame_packet_;
      frame_beat_ = 0;
    } else {
      ++frame_beat_;
    }
  }

  void check_payload_beat() {
    const uint32_t* words = dut_->o_payload.data();
    int count = int(bits(words, 3, COUNT_W));
    bool last = bits(words, 2, 1);
    bool mac_error = bits(words, 1, 1);
    bool truncated = bits(words, 0, 1);
    if (payload_index_ >= expected_.size()) {
      report(false, "payload beat without a packet");
      return;
    }
    if (count > BEAT_BYTES || (!last && count != BEAT_BYTES)) {
      report(false, name(payload_index_) + ": payload beat count " + std::to_string(count));
    }
    for (int lane = 0; lane < std::min(count, BEAT_BYTES); ++lane) {
      payload_bytes_.push_back(uint8_t(bits(words, 3 + COUNT_W + lane * 8, 8)));
    }
    ++payload_beats_;
    if (!last) {
      if (mac_error || truncated) report(false, name(payload_index_) + ": flags on a payload beat before last");
      return;
    }
    const thr::ParseResult& parse = expected_[payload_index_].parse;
    bool ok = payload_bytes_ == parse.payload && mac_error == parse.mac_error && truncated == parse.truncated;
    if (parse.not_inspected && payload_beats_ != 1) ok = false;
    if (!ok) {
      std::printf("  payload %zu bytes (want %zu), mac %d (want %d), truncated %d (want %d), beats %d\n",
                  payload_bytes_.size(), parse.payload.size(), mac_error, parse.mac_error, truncated,
                  parse.truncated, payload_beats_);
    }
    report(ok, name(payload_index_) + ": payload");
    payload_bytes_.clear();
    payload_beats_ = 0;
    ++payload_index_;
  }

  void check_header(size_t index, const char* channel) {
    const uint32_t* words = dut_->o_header.data();
    if (index >= expected_.size()) {
      report(false, std::string(channel) + " header without a packet");
      return;
    }
    const Expected& e = expected_[index];
    const thr::ParseResult& p = e.parse;
    const thr::HeaderFields& h = p.header;
    using L = HeaderLayout;
    std::string bad;
    auto want = [&](const char* field, uint64_t got, uint64_t expect) {
      if (got != expect) {
        bad += std::string(" ") + field + "=" + std::to_string(got) + "/" + std::to_string(expect);
      }
    };
    want("pkt_num", bits(words, L::PKT_NUM, 16), e.pkt_num);
    want("gen", bits(words, L::GEN, 32), e.gen);
    want("inspect", bits(words, L::INSPECT, 1), !p.not_inspected);
    want("not_inspected", bits(words, L::NOT_INSPECTED, 1), p.not_inspected);
    want("unsupported", bits(words, L::UNSUPPORTED, 1), p.unsupported);
    want("fragment", bits(words, L::FRAGMENT, 1), p.fragment);
    want("length_error", bits(words, L::LENGTH_ERROR, 1), p.length_error);
    want("ip_valid", bits(words, L::IP_VALID, 1), h.ip_valid);
    want("l4_valid", bits(words, L::L4_VALID, 1), h.l4_valid);
    if (h.ip_valid) {
      want("ipv6", bits(words, L::IPV6, 1), h.ipv6);
      want("protocol", bits(words, L::PROTOCOL, 8), h.protocol);
      for (int i = 0; i < 16; ++i) {
        want("src_addr", bits(words, L::SRC_ADDR + 120 - 8 * i, 8), h.src_addr[size_t(i)]);
        want("dst_addr", bits(words, L::DST_ADDR + 120 - 8 * i, 8), h.dst_addr[size_t(i)]);
      }
    }
    if (h.l4_valid) {
      want("tcp", bits(words, L::TCP, 1), h.tcp);
      want("src_port", bits(words, L::SRC_PORT, 16), h.src_port);
      want("dst_port", bits(words, L::DST_PORT, 16), h.dst_port);
      want("payload_len", bits(words, L::PAYLOAD_LEN, 16), h.payload_len & 0xFFFF);
      if (h.tcp) {
        want("tcp_flags", bits(words, L::TCP_FLAGS, 8), h.tcp_flags);
        want("seq", bits(words, L::SEQ, 32), h.seq);
      }
    }
    if (!bad.empty()) {
      std::printf("  %s header got/want:%s\n  frame", channel, bad.c_str());
      for (size_t i = 0; i < e.frame.bytes.size() && i < 96; ++i) std::printf(" %02x", e.frame.bytes[i]);
      std::printf("\n");
    }
    report(bad.empty(), name(index) + ": " + channel + " header");
  }

  void check_end() {
    uint32_t value = dut_->o_end;
    if (end_index_ >= expected_.size()) {
      report(false, "end record without a packet");
      return;
    }
    const Expected& e = expected_[end_index_];
    bool ok = (value >> 2) == e.pkt_num && bool((value >> 1) & 1) == e.parse.mac_error &&
              bool(value & 1) == e.parse.truncated;
    report(ok, name(end_index_) + ": end record");
    ++end_index_;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vthr_parser> dut_;
  std::mt19937 rng_;
  std::deque<Beat> beats_;
  std::deque<Expected> expected_;
  std::deque<bool> pending_starts_;
  bool tvalid_ = false;
  uint16_t pkt_num_ = 0;
  int outstanding_ = 0;
  size_t frame_index_ = 0;
  size_t frame_beats_total_ = 0;
  size_t frame_packet_ = 0;
  int frame_beat_ = 0;
  size_t payload_index_ = 0;
  size_t class_index_ = 0;
  size_t flow_index_ = 0;
  size_t end_index_ = 0;
  size_t end_pending_peak_ = 0;
  std::vector<uint8_t> payload_bytes_;
  int payload_beats_ = 0;

 public:
  size_t end_pending_peak() const { return end_pending_peak_; }

  void clear_counters() {
    frame_beats_total_ = 0;
    frame_packet_ = 0;
    frame_beat_ = 0;
    pending_starts_.clear();
  }
};

}  // namespace

int main(int argc, char** argv) {
  std::string cases = "dv/tests/cases";
  uint32_t seed = 1;
  int random_frames = 3000;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+cases=", 0) == 0) cases = arg.substr(7);
    if (arg.rfind("+seed=", 0) == 0) seed = uint32_t(std::stoul(arg.substr(6)));
    if (arg.rfind("+frames=", 0) == 0) random_frames = std::stoi(arg.substr(8));
  }
  std::printf("parser testbench: %d-byte beats, seed %u\n", BEAT_BYTES, seed);

  Bench bench(seed);
  FrameMaker maker(seed * 7919u + 1);

  // Captured traffic
  std::vector<Frame> captured;
  int files = 0;
  int read_whole = 0;
  if (std::filesystem::is_directory(cases)) {
    std::vector<std::string> paths;
    for (const auto& entry : std::filesystem::directory_iterator(cases)) {
      if (entry.path().extension() == ".pcap") paths.push_back(entry.path().string());
    }
    std::sort(paths.begin(), paths.end());
    std::map<std::string, std::set<int>> mac_errors;
    report(read_mac_errors(cases, mac_errors), "MAC errors section in " + cases + "/README.rst");
    std::set<std::string> names;
    for (const auto& path : paths) {
      ++files;
      std::string file = std::filesystem::path(path).filename().string();
      names.insert(file);
      int records = 0;
      std::vector<int> empty;
      bool ok = read_pcap(path, captured, mac_errors[file], records, empty);
      report(ok, "read " + path);
      for (int index : empty) report(false, file + " frame " + std::to_string(index) + " is empty");

      // Every mark must land on a frame that is sent
      for (int index : mac_errors[file]) {
        bool sent = index < records && std::find(empty.begin(), empty.end(), index) == empty.end();
        report(sent, file + " has no frame " + std::to_string(index) + " to mark with a MAC error");
      }
      if (ok && empty.empty()) ++read_whole;
    }
    for (const auto& [file, marks] : mac_errors) {
      if (!marks.empty() && !names.count(file)) report(false, "MAC errors listed for " + file + ", which is missing");
    }
  }
  std::printf("pcap: %d of %d cases read whole, %zu frames from %s\n", read_whole, files, captured.size(),
              cases.c_str());
  report(files > 0 && read_whole == files, "every pcap case read whole");
  report(!captured.empty(), "pcap cases present");

  auto restart = [&]() {
    bench.reset();
    bench.clear_counters();
  };

  if (!captured.empty()) {
    restart();
    Phase phase;
    phase.name = "pcap";
    bench.run(phase, captured);
    restart();
    Phase stressed;
    stressed.name = "pcap-stressed";
    stressed.in_percent = 70;
    stressed.payload_ready_percent = 60;
    stressed.class_ready_percent = 50;
    stressed.flow_ready_percent = 70;
    stressed.end_ready_percent = 60;
    stressed.frame_ready_percent = 80;
    stressed.credit_percent = 10;
    bench.run(stressed, captured);
  }

  // Random traffic under several kinds of pressure
  std::vector<Phase> phases(4);
  phases[0].name = "random-open";
  phases[1].name = "random-gaps";
  phases[1].in_percent = 50;
  phases[1].control_change_percent = 2;
  phases[2].name = "random-backpressure";
  phases[2].in_percent = 90;
  phases[2].frame_ready_percent = 70;
  phases[2].payload_ready_percent = 40;
  phases[2].class_ready_percent = 30;
  phases[2].flow_ready_percent = 60;
  phases[2].end_ready_percent = 40;
  phases[2].credit_percent = 20;
  phases[2].control_change_percent = 5;
  phases[3].name = "random-credit-starved";
  phases[3].credit_percent = 1;
  phases[3].end_ready_percent = 80;
  for (const Phase& phase : phases) {
    std::vector<Frame> frames;
    for (int i = 0; i < random_frames; ++i) frames.push_back(maker.make());
    restart();
    bench.run(phase, frames);
  }

  // Back-to-back 64-byte frames
  {
    std::vector<Frame> frames;
    for (int i = 0; i < 2000; ++i) frames.push_back(maker.sized(64));
    restart();
    Phase phase;
    phase.name = "rate-64";
    uint64_t first = 0;
    uint64_t last = 0;
    bench.run(phase, frames, &first, &last);
    uint64_t beats = uint64_t(frames.size()) * ((64 + BEAT_BYTES - 1) / BEAT_BYTES);
    double rate = double(beats) / double(last - first + 1);
    std::printf("rate-64: %llu beats accepted in %llu cycles, %.4f beats per cycle\n",
                static_cast<unsigned long long>(beats), static_cast<unsigned long long>(last - first + 1), rate);
    report(last - first + 1 == beats, "64-byte frames accepted at one beat per cycle");
  }

  // Hold end records back until every packet in flight waits for one
  {
    std::vector<Frame> frames;
    for (int i = 0; i < 600; ++i) frames.push_back(i % 4 ? maker.sized(64) : maker.make());
    restart();
    Phase phase;
    phase.name = "end-stalled";
    phase.end_ready_percent = 2;
    bench.run(phase, frames);
    std::printf("end-stalled: at most %zu end records waiting\n", bench.end_pending_peak());
    report(bench.end_pending_peak() == size_t(PKTS_IN_FLIGHT), "every end slot in use while end records wait");
  }

  // One-beat frames keep two cycles apart
  {
    std::vector<Frame> frames;
    for (int i = 0; i < 500; ++i) {
      Frame frame = maker.sized(42);
      frame.bytes.resize(size_t(maker.range(1, BEAT_BYTES)));
      frame.beat_error.assign(1, false);
      frames.push_back(frame);
    }
    restart();
    Phase phase;
    phase.name = "spacing";
    uint64_t first = 0;
    uint64_t last = 0;
    int adjacent = -1;
    bench.run(phase, frames, &first, &last, &adjacent);
    uint64_t span = last - first + 1;
    std::printf("spacing: %zu one-beat frames in %llu cycles, %d adjacent starts\n", frames.size(),
                static_cast<unsigned long long>(span), adjacent);
    report(adjacent == 0, "no two packet starts in adjacent cycles");
    report(span == 2 * frames.size() - 1, "one-beat frames accepted every second cycle");
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
