// Top-level testbench environment

#include "thr_tb.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "Vthr_top.h"
#include "verilated.h"

namespace thr_tb {

namespace {

constexpr uint64_t kWatchdogCycles = 20000;
constexpr uint64_t kQuietCycles = 500;
constexpr int kMaxErrors = 20;

std::vector<std::string>& plusargs() {
  static std::vector<std::string> args;
  return args;
}

uint32_t rand_percent(std::mt19937_64& rng) { return static_cast<uint32_t>(rng() % 100); }

uint64_t keep_mask(int count) { return count >= 64 ? ~0ull : ((1ull << count) - 1); }

// Raw bits of a port, whatever its width
template <typename T>
std::string port_bits(const T& value) {
  return std::string(reinterpret_cast<const char*>(&value), sizeof value);
}

// Value of a port, or of its first changed 32-bit word when it is wider than 64 bits
std::string port_text(const std::string& bits, size_t word) {
  size_t begin = bits.size() > 8 ? 4 * word : 0;
  size_t end = bits.size() > 8 ? std::min(begin + 4, bits.size()) : bits.size();
  uint64_t value = 0;
  for (size_t i = end; i > begin; --i) value = value << 8 | static_cast<uint8_t>(bits[i - 1]);
  return hex(value);
}

}  // namespace

void set_plusargs(int argc, char** argv) {
  for (int i = 1; i < argc; ++i) {
    if (argv[i][0] == '+') plusargs().push_back(argv[i]);
  }
}

uint64_t plusarg_number(const std::string& name, uint64_t fallback) {
  const std::string prefix = "+" + name + "=";
  for (const std::string& arg : plusargs()) {
    if (arg.rfind(prefix, 0) == 0) return std::stoull(arg.substr(prefix.size()));
  }
  return fallback;
}

bool Frame::mac_error() const {
  for (uint8_t error : beat_errors) {
    if (error) return true;
  }
  return false;
}

bool Readiness::draw(std::mt19937_64& rng) {
  if (hold) return false;
  if (stretch_left > 0) {
    --stretch_left;
    return false;
  }
  if (stretch_percent > 0 && rand_percent(rng) < static_cast<uint32_t>(stretch_percent)) {
    stretch_left = static_cast<int>(rng() % (stretch_max + 1));
    return false;
  }
  return percent >= 100 || rand_percent(rng) < static_cast<uint32_t>(percent);
}

Bench::Bench(uint64_t seed, bool small, uint32_t state_seed)
    : build_(small ? thr::Build::small_build() : thr::Build::large()), rng_(seed) {
  context_ = std::make_unique<VerilatedContext>();
  std::vector<const char*> args{"thr_tb"};
  bool seeded = false;
  for (const std::string& arg : plusargs()) {
    args.push_back(arg.c_str());
    if (arg.rfind("+verilator+seed+", 0) == 0) seeded = true;
  }
  context_->commandArgs(static_cast<int>(args.size()), args.data());
  if (!seeded) context_->randSeed(static_cast<int>(seed & 0x7fffffff));
  if (state_seed) {
    context_->randReset(2);
    context_->randSeed(static_cast<int>(state_seed & 0x7fffffff));
  }
  context_->fatalOnError(false);
  top_ = std::make_unique<Vthr_top>(context_.get(), "top");
  model_ = std::make_unique<thr::Model>(build_);
  memory_.init(build_, &rng_);
  words_ = build_.beat_bytes / 4;
  table_seed = rng_();

  top_->i_clk = 0;
  top_->i_rst_n = 0;
  top_->eval();
}

Bench::~Bench() { top_->final(); }

void Bench::begin_test(const std::string& test, uint64_t budget) {
  test_ = test;
  test_start_ = cycle_;
  budget_ = cycle_ + budget;
  error_count_ = 0;
  miss_count_ = 0;
  quiet_ = false;
  reset_output_errors = 0;
  check_reset_outputs = false;
  ingress_gap_percent = 0;
  ingress_hold = false;
  egress_ready = Readiness{};
  match_ready = Readiness{};
  memory_.config() = ContextMemory::Config{};
  ingress_beats = ingress_stalls = 0;
  ingress_hook = nullptr;
}

// Clock and reset

void Bench::tick() {
  // Point Verilator at this bench's context, since an assertion counts its failure in the
  // context of the thread and another bench may have run or ended in between
  Verilated::threadContextp(context_.get());
  drive();
  top_->i_clk = 0;
  top_->eval();
  sample();
  context_->timeInc(1);
  top_->i_clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;
  if (context_->errorCount() != rtl_errors_) {
    rtl_errors_ = context_->errorCount();
    error("RTL assertion failed at test cycle " + std::to_string(cycle_ - test_start_) + " with " +
          std::to_string(expected_.size()) + " packets awaited at egress" +
          (expected_.empty() ? std::string() : ", oldest " + expected_.front().frame.summary + " of " +
                                                   std::to_string(expected_.front().frame.bytes.size()) + " bytes"));
  }
  watchdog();
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) tick();
}

void Bench::reset(int cycles) {
  assert_reset();
  run(cycles);
  release_reset();
}

void Bench::assert_reset() {
  in_reset_ = true;
  drop_traffic();
}

void Bench::drop_traffic() {
  pending_.clear();
  in_valid_ = false;
  in_beat_ = 0;
  out_beats_.clear();
  expected_.clear();
  records_.clear();
  record_position_ = 0;
  records_missing_ = 0;
  totals_ = EgressTotals{};
  aw_valid_ = w_valid_ = ar_valid_ = false;
  write_busy_ = read_busy_ = false;
  table_sel_cache_ = -1;
  table_index_cache_ = -1;
  data_cache_.fill(-1);
  memory_.reset();
  model_->reset();
  model_->set_ctrl(false, false);

  // Clear the context region, as software must after a reset before it sets FLOW_EN
  memory_.clear_contexts();
  model_->clear_contexts();
  context_read_errors.clear();
  last_activity_ = cycle_;
}

void Bench::watchdog() {
  if (cycle_ > budget_) {
    throw TestFailure("cycle budget of " + std::to_string(budget_ - test_start_) + " exceeded");
  }
  if (!outstanding()) {
    last_activity_ = cycle_;
    return;
  }
  if (cycle_ - last_activity_ > kWatchdogCycles) {
    std::ostringstream text;
    text << "watchdog: no ingress beat, egress beat, match record or register response for "
         << kWatchdogCycles << " cycles at cycle " << cycle_ << " (" << pending_.size()
         << " frames to send, " << expected_.size() << " frames awaited at egress, "
         << records_missing_ << " match records awaited, " << out_beats_.size()
         << " beats of an egress frame received, register "
         << (register_busy() ? "busy" : "idle") << ")";
    throw TestFailure(text.str());
  }
}

// Drive every input for the coming edge

void Bench::drive() {
  Vthr_top& top = *top_;
  top.i_rst_n = in_reset_ ? 0 : 1;
  int beat_bytes = build_.beat_bytes;

  // Present the next ingress beat
  if (!in_reset_ && !in_valid_ && !ingress_hold && !pending_.empty()) {
    in_valid_ = ingress_gap_percent == 0 ||
                rand_percent(rng_) >= static_cast<uint32_t>(ingress_gap_percent);
  }
  std::vector<uint8_t> lanes(beat_bytes);
  for (auto& lane : lanes) lane = static_cast<uint8_t>(rng_());
  uint64_t keep = rng_();
  bool last = rng_() & 1;
  bool user = rng_() & 1;
  if (in_valid_) {
    const Frame& frame = pending_.front();
    size_t offset = in_beat_ * beat_bytes;
    int count = static_cast<int>(std::min<size_t>(beat_bytes, frame.bytes.size() - offset));
    for (int i = 0; i < count; ++i) lanes[i] = frame.bytes[offset + i];
    keep = keep_mask(count);
    last = offset + count >= frame.bytes.size();
    user = frame.beat_error(in_beat_);
  }
  for (int w = 0; w < words_; ++w) {
    uint32_t word = 0;
    for (int b = 0; b < 4; ++b) word |= static_cast<uint32_t>(lanes[4 * w + b]) << (8 * b);
    top.i_s_axis_tdata[w] = word;
  }
  top.i_s_axis_tkeep = keep & keep_mask(beat_bytes);
  top.i_s_axis_tlast = last;
  top.i_s_axis_tuser = user;

  // Valid inputs are raised in reset so that a ready leaking through shows up
  bool reset_probe = in_reset_ && check_reset_outputs;
  top.i_s_axis_tvalid = in_valid_ || reset_probe;

  // Sinks
  egress_ready_now_ = reset_probe || egress_ready.draw(rng_);
  match_ready_now_ = reset_probe || match_ready.draw(rng_);
  top.i_m_axis_tready = egress_ready_now_;
  top.i_match_axis_tready = match_ready_now_;

  // Register master
  top.i_s_axil_awvalid = aw_valid_ || reset_probe;
  top.i_s_axil_awaddr = write_address_;
  top.i_s_axil_wvalid = w_valid_ || reset_probe;
  top.i_s_axil_wdata = write_data_;
  top.i_s_axil_wstrb = static_cast<uint8_t>(rng_() & 0xf);
  top.i_s_axil_bready = 1;
  top.i_s_axil_arvalid = ar_valid_ || reset_probe;
  top.i_s_axil_araddr = read_address_;
  top.i_s_axil_rready = 1;

  // Context memory
  memory_.drive(top, cycle_);
  if (reset_probe) {
    top.i_m_axi_rvalid = 1;
    top.i_m_axi_bvalid = 1;
  }
}

// Sample every handshake of the coming edge

void Bench::sample() {
  const Vthr_top& top = *top_;
  ready_.ingress = top.o_s_axis_tready;
  ready_.aw = top.o_s_axil_awready;
  ready_.w = top.o_s_axil_wready;
  ready_.ar = top.o_s_axil_arready;
  ready_.b = top.o_m_axi_bready;
  ready_.r = top.o_m_axi_rready;
  if (in_reset_) {
    for (HeldOutput& held : held_) held.stalled = false;
    if (check_reset_outputs) check_outputs_in_reset();
    return;
  }
  check_held_outputs();
  sample_ingress();
  sample_egress();
  sample_match();
  std::vector<std::string> memory_errors;
  memory_.sample(*top_, cycle_, memory_errors);
  for (const std::string& text : memory_errors) error("context memory: " + text);
  for (const ContextMemory::WriteBack& write : memory_.completed_writes) {
    uint32_t index = static_cast<uint32_t>(write.index);
    if (write_back_hook) write_back_hook(index, write.error, !context_busy(index));
  }
  memory_.completed_writes.clear();
  sample_registers();
}

void Bench::check_outputs_in_reset() {
  const Vthr_top& top = *top_;
  struct Output {
    const char* name;
    bool high;
  };
  const Output outputs[] = {
      {"o_s_axis_tready", top.o_s_axis_tready != 0},
      {"o_m_axis_tvalid", top.o_m_axis_tvalid != 0},
      {"o_match_axis_tvalid", top.o_match_axis_tvalid != 0},
      {"o_m_axi_awvalid", top.o_m_axi_awvalid != 0},
      {"o_m_axi_wvalid", top.o_m_axi_wvalid != 0},
      {"o_m_axi_bready", top.o_m_axi_bready != 0},
      {"o_m_axi_arvalid", top.o_m_axi_arvalid != 0},
      {"o_m_axi_rready", top.o_m_axi_rready != 0},
      {"o_s_axil_awready", top.o_s_axil_awready != 0},
      {"o_s_axil_wready", top.o_s_axil_wready != 0},
      {"o_s_axil_bvalid", top.o_s_axil_bvalid != 0},
      {"o_s_axil_arready", top.o_s_axil_arready != 0},
      {"o_s_axil_rvalid", top.o_s_axil_rvalid != 0},
  };
  for (const Output& output : outputs) {
    if (output.high) {
      ++reset_output_errors;
      error(std::string(output.name) + " high in reset at cycle " + std::to_string(cycle_));
    }
  }
}

// A transfer that waits for ready must keep valid high and its payload unchanged
void Bench::check_held_outputs() {
  const Vthr_top& top = *top_;
  struct Channel {
    const char* valid_name;
    bool valid;
    bool ready;
    std::vector<std::pair<const char*, std::string>> fields;
  };
  Channel channels[] = {
      {"o_m_axis_tvalid", top.o_m_axis_tvalid != 0, top.i_m_axis_tready != 0,
       {{"o_m_axis_tdata", port_bits(top.o_m_axis_tdata)},
        {"o_m_axis_tkeep", port_bits(top.o_m_axis_tkeep)},
        {"o_m_axis_tlast", port_bits(top.o_m_axis_tlast)},
        {"o_m_axis_tuser", port_bits(top.o_m_axis_tuser)}}},
      {"o_match_axis_tvalid", top.o_match_axis_tvalid != 0, top.i_match_axis_tready != 0,
       {{"o_match_axis_tdata", port_bits(top.o_match_axis_tdata)},
        {"o_match_axis_tlast", port_bits(top.o_match_axis_tlast)}}},
      {"o_m_axi_arvalid", top.o_m_axi_arvalid != 0, top.i_m_axi_arready != 0,
       {{"o_m_axi_arid", port_bits(top.o_m_axi_arid)},
        {"o_m_axi_araddr", port_bits(top.o_m_axi_araddr)},
        {"o_m_axi_arlen", port_bits(top.o_m_axi_arlen)},
        {"o_m_axi_arsize", port_bits(top.o_m_axi_arsize)},
        {"o_m_axi_arburst", port_bits(top.o_m_axi_arburst)}}},
      {"o_m_axi_awvalid", top.o_m_axi_awvalid != 0, top.i_m_axi_awready != 0,
       {{"o_m_axi_awid", port_bits(top.o_m_axi_awid)},
        {"o_m_axi_awaddr", port_bits(top.o_m_axi_awaddr)},
        {"o_m_axi_awlen", port_bits(top.o_m_axi_awlen)},
        {"o_m_axi_awsize", port_bits(top.o_m_axi_awsize)},
        {"o_m_axi_awburst", port_bits(top.o_m_axi_awburst)}}},
      {"o_m_axi_wvalid", top.o_m_axi_wvalid != 0, top.i_m_axi_wready != 0,
       {{"o_m_axi_wdata", port_bits(top.o_m_axi_wdata)},
        {"o_m_axi_wstrb", port_bits(top.o_m_axi_wstrb)},
        {"o_m_axi_wlast", port_bits(top.o_m_axi_wlast)}}},
  };
  static_assert(sizeof channels / sizeof channels[0] == std::tuple_size<decltype(held_)>::value,
                "one held record per output channel");

  for (size_t i = 0; i < held_.size(); ++i) {
    HeldOutput& held = held_[i];
    Channel& channel = channels[i];
    if (held.stalled && !channel.valid) {
      error(std::string(channel.valid_name) + " fell at cycle " + std::to_string(cycle_) +
            " while the transfer waited for ready");
    } else if (held.stalled) {
      for (size_t f = 0; f < channel.fields.size(); ++f) {
        const std::string& before = held.fields[f].second;
        const std::string& now = channel.fields[f].second;
        if (before == now) continue;
        size_t byte = 0;
        while (before[byte] == now[byte]) ++byte;
        std::string word = before.size() > 8 ? " word " + std::to_string(byte / 4) : std::string();
        error(std::string(channel.fields[f].first) + word + " changed from " + port_text(before, byte / 4) +
              " to " + port_text(now, byte / 4) + " at cycle " + std::to_string(cycle_) + " while " +
              channel.valid_name + " was high and ready low");
      }
    }
    held.stalled = channel.valid && !channel.ready;
    if (held.stalled) held.fields = std::move(channel.fields);
  }
}

void Bench::sample_ingress() {
  Vthr_top& top = *top_;
  if (!top.i_s_axis_tvalid) return;
  if (!top.o_s_axis_tready) {
    ++ingress_stalls;
    return;
  }
  ++ingress_beats;
  last_activity_ = cycle_;
  const Frame& frame = pending_.front();

  // Stamp the packet with the state in force at its first beat
  if (in_beat_ == 0) {
    Expected expected;
    expected.sequence = next_sequence_++;
    expected.frame = frame;
    uint32_t index = 0;
    bool read_error = false;
    if (!context_read_errors.empty()) {
      thr::HeaderFields header = thr::parse_frame(frame.bytes, frame.mac_error(), true).header;
      index = thr::flow_crc32(header) & ((1u << build_.flow_index_w) - 1);
      read_error = context_read_errors.count(index) != 0;
    }
    expected.result = model_->process(frame.bytes, frame.mac_error(), read_error);

    // A read error stays on the context until a packet commits to it
    const thr::PacketResult& result = expected.result;
    if (read_error && result.uses_context && !result.parse.mac_error && !result.parse.truncated) {
      context_read_errors.erase(index);
    }
    if (ingress_hook) ingress_hook(frame, result);
    expected.first_cycle = cycle_;
    RecordSet records;
    records.sequence = expected.sequence;
    records.pkt_num = expected.result.pkt_num;
    records.expected.insert(expected.result.rules.begin(), expected.result.rules.end());
    records_missing_ += records.expected.size();
    records_.push_back(std::move(records));
    expected_.push_back(std::move(expected));
  }

  in_valid_ = false;
  ++in_beat_;
  if (in_beat_ * build_.beat_bytes >= frame.bytes.size()) {
    pending_.pop_front();
    in_beat_ = 0;
  }
}

void Bench::sample_egress() {
  Vthr_top& top = *top_;
  if (!(top.o_m_axis_tvalid && top.i_m_axis_tready)) return;
  ++egress_beats;
  last_egress_cycle = cycle_;
  last_activity_ = cycle_;
  if (quiet_) {
    error("egress beat at cycle " + std::to_string(cycle_) + " after the drain, with nothing awaited" +
          (top.o_m_axis_tlast ? ", tlast high" : ""));
  }

  Beat beat;
  beat.data.resize(build_.beat_bytes);
  for (int w = 0; w < words_; ++w) {
    uint32_t word = top.o_m_axis_tdata[w];
    for (int b = 0; b < 4; ++b) beat.data[4 * w + b] = static_cast<uint8_t>(word >> (8 * b));
  }
  beat.keep = static_cast<uint64_t>(top.o_m_axis_tkeep);
  uint32_t user0 = top.o_m_axis_tuser[0];
  uint32_t user1 = top.o_m_axis_tuser[1];
  uint32_t user2 = top.o_m_axis_tuser[2];
  beat.user0 = user0 & 1;
  beat.verdict = (user0 >> 1) | (static_cast<uint64_t>(user1) << 31) |
                 (static_cast<uint64_t>(user2 & 1) << 63);
  out_beats_.push_back(std::move(beat));
  if (top.o_m_axis_tlast) egress_frame_done();
}

void Bench::egress_frame_done() {
  std::vector<Beat> beats;
  beats.swap(out_beats_);
  ++egress_packets;
  if (expected_.empty()) {
    error("egress frame of " + std::to_string(beats.size()) +
          " beats with no frame outstanding at ingress");
    return;
  }
  Expected expected = std::move(expected_.front());
  expected_.pop_front();
  last_egress_first_cycle = expected.first_cycle;

  const Frame& frame = expected.frame;
  int beat_bytes = build_.beat_bytes;
  size_t want_beats = (frame.bytes.size() + beat_bytes - 1) / beat_bytes;
  uint64_t want_verdict = expected.result.verdict.pack();
  std::ostringstream seen;
  if (beats.size() != want_beats) {
    seen << beats.size() << " beats, expected " << want_beats << "; ";
  }
  for (size_t i = 0; i < std::min(beats.size(), want_beats); ++i) {
    const Beat& beat = beats[i];
    size_t offset = i * beat_bytes;
    int count = static_cast<int>(std::min<size_t>(beat_bytes, frame.bytes.size() - offset));
    uint64_t want_keep = keep_mask(count);
    bool last = i + 1 == want_beats;
    if (beat.keep != want_keep) {
      seen << "beat " << i << " tkeep " << hex(beat.keep) << " expected " << hex(want_keep) << "; ";
    }
    for (int lane = 0; lane < beat_bytes; ++lane) {
      uint8_t want = lane < count ? frame.bytes[offset + lane] : 0;
      if (beat.data[lane] != want) {
        seen << "beat " << i << " lane " << lane << " byte " << hex(beat.data[lane])
             << " expected " << hex(want) << "; ";
        break;
      }
    }
    if (beat.user0 != frame.beat_error(i)) {
      seen << "beat " << i << " tuser[0] " << beat.user0 << " expected " << frame.beat_error(i)
           << "; ";
    }
    if (!last && beat.verdict != 0) {
      seen << "beat " << i << " tuser[64:1] " << hex(beat.verdict) << " before the last beat; ";
    }
  }
  if (beats.size() == want_beats && beats.back().verdict != want_verdict) {
    seen << "verdict " << hex(beats.back().verdict) << " (" << describe_verdict(beats.back().verdict)
         << "), expected " << hex(want_verdict) << " (" << describe_verdict(want_verdict) << "); ";
  }
  if (!seen.str().empty()) {
    std::ostringstream text;
    text << "packet " << expected.sequence << " (number " << expected.result.pkt_num << "), "
         << frame.summary << ", " << frame.bytes.size() << " bytes"
         << (frame.mac_error() ? ", MAC error" : "") << ": " << seen.str();
    error(text.str());
  }

  // Totals from the expected results, for the counters
  const thr::PacketResult& result = expected.result;
  const thr::Verdict& verdict = result.verdict;
  ++totals_.packets;
  totals_.bytes += frame.bytes.size();
  totals_.rules += verdict.rule_count;
  if (verdict.rule_count > 0) ++totals_.with_rules;
  for (int bit = 0; bit < 64; ++bit) {
    if ((want_verdict >> bit) & 1) ++totals_.flags[bit];
  }
  if (result.uses_context) ++totals_.context_packets;
  std::set<uint32_t> classes;
  for (const auto& event : result.events) {
    uint32_t string_id = event.first;
    if (string_id >= THR_STRING_ID_SHORT) {
      ++totals_.short_events;
    } else {
      ++totals_.bloom_events;
      classes.insert(string_id / THR_CLASS_STRINGS);
    }
  }
  for (uint32_t cls : classes) ++totals_.bloom_packets[cls];
}

void Bench::sample_match() {
  Vthr_top& top = *top_;
  if (!(top.o_match_axis_tvalid && top.i_match_axis_tready)) return;
  ++match_records;
  last_activity_ = cycle_;
  uint32_t data = top.o_match_axis_tdata;
  if (quiet_) {
    error("match record " + hex(data) + " at cycle " + std::to_string(cycle_) +
          " after the drain, with nothing awaited");
  }
  uint16_t pkt_num = static_cast<uint16_t>(THR_GET(data, THR_MATCH_PKT_NUM));
  uint32_t rule = THR_GET(data, THR_MATCH_RULE_ID);
  std::ostringstream text;
  text << "match record " << hex(data) << " (packet number " << pkt_num << ", rule " << rule
       << "): ";
  if (!top.o_match_axis_tlast) error(text.str() + "tlast low");
  if (data >> 28) error(text.str() + "bits 31:28 not zero");

  // Find the packet at or after the current one
  size_t position = record_position_;
  while (position < records_.size() && records_[position].pkt_num != pkt_num) ++position;
  if (position == records_.size()) {
    error(text.str() + "no packet with this number at or after packet " +
          std::to_string(record_position_ < records_.size() ? records_[record_position_].sequence
                                                            : next_sequence_));
    return;
  }
  for (size_t i = record_position_; i < position; ++i) {
    RecordSet& earlier = records_[i];
    if (earlier.seen != earlier.expected) {
      std::ostringstream missing;
      missing << "arrived before packet " << earlier.sequence << " had all its records (expected";
      for (uint32_t id : earlier.expected) missing << " " << id;
      missing << ", seen";
      for (uint32_t id : earlier.seen) missing << " " << id;
      missing << ")";
      error(text.str() + missing.str());
      for (uint32_t id : std::set<uint32_t>(earlier.expected.begin(), earlier.expected.end())) {
        size_t want = earlier.expected.count(id);
        size_t got = earlier.seen.count(id);
        if (got < want) records_missing_ -= want - got;
      }
      earlier.seen = earlier.expected;
    }
  }
  record_position_ = position;
  RecordSet& records = records_[position];
  if (!records.expected.count(rule)) {
    std::ostringstream expected;
    expected << "rule not fired by the model for packet " << records.sequence << " (expected";
    for (uint32_t id : records.expected) expected << " " << id;
    expected << ")";
    error(text.str() + expected.str());
  } else if (records.seen.count(rule) >= records.expected.count(rule)) {
    error(text.str() + "duplicate record for packet " + std::to_string(records.sequence) + ", the model expects " +
          std::to_string(records.expected.count(rule)));
  } else {
    --records_missing_;
  }
  records.seen.insert(rule);
}

void Bench::sample_registers() {
  Vthr_top& top = *top_;
  bool write_open = aw_valid_ || w_valid_;
  bool read_open = ar_valid_;
  if (top.i_s_axil_awvalid && top.o_s_axil_awready) aw_valid_ = false;
  if (top.i_s_axil_wvalid && top.o_s_axil_wready) w_valid_ = false;
  if (top.i_s_axil_arvalid && top.o_s_axil_arready) ar_valid_ = false;

  if (top.o_s_axil_bvalid && top.i_s_axil_bready) {
    last_activity_ = cycle_;
    if (!write_busy_ || write_open) {
      error("register write response with no write accepted at cycle " + std::to_string(cycle_));
    } else {
      write_busy_ = false;
      write_resp_ = top.o_s_axil_bresp;

      // Apply the accepted write to the model in the cycle of its response
      if (write_resp_ == kOkay) {
        if (write_address_ == THR_REG_GEN_CTRL && THR_GET(write_data_, THR_GEN_CTRL_SWAP)) model_->swap();
        if (write_address_ == THR_REG_CTRL) {
          model_->set_ctrl(THR_GET(write_data_, THR_CTRL_INSPECT_EN), THR_GET(write_data_, THR_CTRL_FLOW_EN));
        }
        if (write_address_ == THR_REG_TABLE_SEL) table_sel_cache_ = THR_GET(write_data_, THR_TABLE_SEL_TABLE);
        if (write_address_ == THR_REG_TABLE_INDEX) table_index_cache_ = THR_GET(write_data_, THR_TABLE_INDEX_ENTRY);
        if (write_address_ >= THR_REG_TABLE_DATA(0) && write_address_ < THR_REG_TABLE_DATA(THR_TABLE_WORDS) &&
            (write_address_ & 3) == 0) {
          data_cache_[(write_address_ - THR_REG_TABLE_DATA(0)) / 4] = write_data_;
        }
      }
      if (write_address_ == THR_REG_TABLE_CMD && write_data_ == THR_TABLE_CMD_READ) data_cache_.fill(-1);

      // Forget an entry written outside table_command, which records its own writes
      if (write_address_ == THR_REG_TABLE_CMD && write_data_ == THR_TABLE_CMD_WRITE && write_resp_ == kOkay) {
        auto& shadow = banks_[(model_->gen_number() + 1) & 1];
        if (table_sel_cache_ < 0 || table_index_cache_ < 0) {
          shadow.clear();
        } else {
          shadow.erase(static_cast<uint32_t>(table_sel_cache_) << 16 | static_cast<uint32_t>(table_index_cache_));
        }
      }
    }
  }

  if (top.o_s_axil_rvalid && top.i_s_axil_rready) {
    last_activity_ = cycle_;
    if (!read_busy_ || read_open) {
      error("register read response with no read accepted at cycle " + std::to_string(cycle_));
    } else {
      read_busy_ = false;
      read_resp_ = top.o_s_axil_rresp;
      read_data_ = top.o_s_axil_rdata;
    }
  }
}

// Ingress

void Bench::send(const Frame& frame) {
  if (frame.bytes.empty()) throw TestFailure("empty frame queued");
  pending_.push_back(frame);
}

// Register master

void Bench::start_write(uint16_t address, uint32_t data) {
  if (write_busy_) throw TestFailure("register write started while one is open");
  write_address_ = address;
  write_data_ = data;
  aw_valid_ = w_valid_ = write_busy_ = true;
}

void Bench::start_read(uint16_t address) {
  if (read_busy_) throw TestFailure("register read started while one is open");
  read_address_ = address;
  ar_valid_ = read_busy_ = true;
}

bool Bench::register_busy() const { return write_busy_ || read_busy_; }

int Bench::write_register(uint16_t address, uint32_t data) {
  start_write(address, data);
  while (write_busy_) tick();
  return write_resp_;
}

int Bench::read_register(uint16_t address, uint32_t& data) {
  start_read(address);
  while (read_busy_) tick();
  data = read_data_;
  return read_resp_;
}

void Bench::reg_write(uint16_t address, uint32_t data, int expect) {
  int resp = write_register(address, data);
  if (resp != expect) {
    error("write of " + hex(data) + " to " + hex(address) + " answered " + std::to_string(resp) +
          ", expected " + std::to_string(expect));
  }
}

uint32_t Bench::reg_read(uint16_t address, int expect) {
  uint32_t data = 0;
  int resp = read_register(address, data);
  if (resp != expect) {
    error("read of " + hex(address) + " answered " + std::to_string(resp) + ", expected " +
          std::to_string(expect));
  }
  return data;
}

// Tables, generations and control

int Bench::table_command(uint8_t table, uint32_t index, uint32_t command,
                         const thr::TableWords* words) {
  if (table_sel_cache_ != table) write_register(THR_REG_TABLE_SEL, table);
  if (table_index_cache_ != static_cast<int64_t>(index)) write_register(THR_REG_TABLE_INDEX, index);
  if (words) {
    for (int w = 0; w < thr::kTableWords; ++w) {
      if (data_cache_[w] != static_cast<int64_t>((*words)[w])) {
        write_register(THR_REG_TABLE_DATA(w), (*words)[w]);
      }
    }
  }
  int resp = write_register(THR_REG_TABLE_CMD, command);
  if (command == THR_TABLE_CMD_WRITE && resp == kOkay && words) {
    banks_[(model_->gen_number() + 1) & 1][static_cast<uint32_t>(table) << 16 | index] = *words;
  }
  return resp;
}

void Bench::load_tables(const thr::TableImage& image, bool full) {
  // Skip entries the shadow bank already holds, since RAM keeps its contents through reset
  const auto& shadow = banks_[(model_->gen_number() + 1) & 1];
  size_t done = 0;
  size_t skipped = 0;
  uint64_t start = cycle_;
  for (const thr::TableEntry& entry : image) {
    auto known = shadow.find(static_cast<uint32_t>(entry.table) << 16 | entry.index);
    if (!full && known != shadow.end() && known->second == entry.words) {
      model_->table_write(entry.table, entry.index, entry.words);
      ++skipped;
      continue;
    }
    int resp = table_command(entry.table, entry.index, 1, &entry.words);
    if (resp != kOkay) {
      error("table write " + hex(entry.table) + "[" + std::to_string(entry.index) +
            "] answered " + std::to_string(resp));
    } else {
      model_->table_write(entry.table, entry.index, entry.words);
    }
    if (++done % 10000 == 0) {
      std::printf("  %zu table entries written\n", done);
      std::fflush(stdout);
    }
  }
  note("tables: " + std::to_string(done) + " entries written, " + std::to_string(skipped) +
       " already held, " + std::to_string(cycle_ - start) + " cycles");
}

thr::TableWords Bench::read_entry(uint8_t table, uint32_t index) {
  thr::TableWords words{};
  int resp = table_command(table, index, 2, nullptr);
  if (resp != kOkay) {
    error("table read " + hex(table) + "[" + std::to_string(index) + "] answered " +
          std::to_string(resp));
  }
  for (int w = 0; w < thr::kTableWords; ++w) words[w] = reg_read(THR_REG_TABLE_DATA(w));
  return words;
}

void Bench::swap() {
  reg_write(THR_REG_GEN_CTRL, 1);
  wait_not_pending();
  uint32_t number = reg_read(THR_REG_GEN_NUMBER);
  check(number == model_->gen_number(), "GEN_NUMBER " + std::to_string(number) +
                                            " after swap, expected " +
                                            std::to_string(model_->gen_number()));
}

void Bench::wait_not_pending() {
  for (int poll = 0; poll < 100000; ++poll) {
    uint32_t status = reg_read(THR_REG_GEN_STATUS);
    if (!(status & THR_GEN_STATUS_PENDING_MASK)) {
      check((status & THR_GEN_STATUS_VALID_MASK) != 0, "GEN_STATUS.VALID clear after a swap");
      return;
    }
    run(8);
  }
  throw TestFailure("GEN_STATUS.PENDING never cleared");
}

void Bench::set_ctrl(bool inspect, bool flow) {
  reg_write(THR_REG_CTRL, (inspect ? 1u : 0u) | (flow ? 2u : 0u));
}

// Scoreboard

bool Bench::context_busy(uint32_t index) const {
  const uint32_t mask = (1u << build_.flow_index_w) - 1;
  for (const Frame& frame : pending_) {
    thr::HeaderFields header = thr::parse_frame(frame.bytes, false, true).header;
    if (header.l4_valid && header.tcp && (thr::flow_crc32(header) & mask) == index) return true;
  }
  for (const Expected& expected : expected_) {
    if (expected.result.uses_context && expected.result.context_index == index) return true;
  }
  return false;
}

bool Bench::outstanding() const {
  return !ingress_idle() || !expected_.empty() || !out_beats_.empty() || records_missing_ > 0 ||
         register_busy();
}

void Bench::drain(uint64_t limit) {
  uint64_t start = cycle_;
  while (outstanding()) {
    tick();
    if (cycle_ - start > limit) throw TestFailure("traffic did not drain");
  }

  // Records of the last packets are complete only once nothing more is awaited
  for (size_t i = record_position_; i < records_.size(); ++i) {
    if (records_[i].seen != records_[i].expected) {
      error("packet " + std::to_string(records_[i].sequence) + " records incomplete");
    }
  }

  // Hold both sinks ready for a quiet window, in which nothing more may leave
  Readiness egress = egress_ready;
  Readiness match = match_ready;
  egress_ready = Readiness{};
  match_ready = Readiness{};
  quiet_ = true;
  run(kQuietCycles);
  quiet_ = false;
  egress_ready = egress;
  match_ready = match;
}

uint64_t Bench::read_counter(uint32_t index) {
  uint32_t low = reg_read(static_cast<uint16_t>(THR_REG_COUNTER_LO(index)));
  uint32_t high = reg_read(static_cast<uint16_t>(THR_REG_COUNTER_HI(index)));
  return thr_counter_value(low, high);
}

void Bench::check_counters() {
  drain();
  std::array<uint64_t, THR_COUNTERS> value{};
  for (uint32_t i = 0; i < THR_COUNTERS; ++i) value[i] = read_counter(i);
  auto flag = [&](int shift) { return totals_.flags[shift]; };

  // Counters that follow from the verdicts and egress bytes
  const std::pair<uint32_t, uint64_t> exact[] = {
      {THR_CNT_PACKETS, totals_.packets},
      {THR_CNT_BYTES, totals_.bytes},
      {THR_CNT_RULE_PACKETS, totals_.with_rules},
      {THR_CNT_RULES, totals_.rules},
      {THR_CNT_NEW_FLOW, flag(THR_VERDICT_NEW_FLOW_SHIFT)},
      {THR_CNT_GAP, flag(THR_VERDICT_GAP_SHIFT)},
      {THR_CNT_RETRANSMISSION, flag(THR_VERDICT_RETRANSMISSION_SHIFT)},
      {THR_CNT_CONTEXT_ERROR, flag(THR_VERDICT_CONTEXT_ERROR_SHIFT)},
      {THR_CNT_UNSUPPORTED, flag(THR_VERDICT_UNSUPPORTED_SHIFT)},
      {THR_CNT_FRAGMENT, flag(THR_VERDICT_FRAGMENT_SHIFT)},
      {THR_CNT_LENGTH_ERROR, flag(THR_VERDICT_LENGTH_ERROR_SHIFT)},
      {THR_CNT_TRUNCATED, flag(THR_VERDICT_TRUNCATED_SHIFT)},
      {THR_CNT_MAC_ERROR, flag(THR_VERDICT_MAC_ERROR_SHIFT)},
      {THR_CNT_AXI_READ_ERRORS, memory_.read_errors},
      {THR_CNT_AXI_WRITE_ERRORS, memory_.write_errors},
      {THR_CNT_NOT_INSPECTED, flag(THR_VERDICT_NOT_INSPECTED_SHIFT)},
      {THR_CNT_SHORT_EVENTS, totals_.short_events},
  };
  for (const auto& [index, want] : exact) {
    check(value[index] == want, "counter " + std::to_string(index) + " reads " + std::to_string(value[index]) +
                                    ", expected " + std::to_string(want));
  }

  // Internal counters, checked for consistency
  uint64_t lookups = value[THR_CNT_CACHE_HITS] + value[THR_CNT_CACHE_MISSES];
  check(lookups == totals_.context_packets,
        "cache hits " + std::to_string(value[THR_CNT_CACHE_HITS]) + " and misses " +
            std::to_string(value[THR_CNT_CACHE_MISSES]) + " differ from the " +
            std::to_string(totals_.context_packets) + " packets that use a context");
  check(value[THR_CNT_CONFIRMED] >= totals_.bloom_events,
        "confirmed strings " + std::to_string(value[THR_CNT_CONFIRMED]) + " below the model's " +
            std::to_string(totals_.bloom_events) + " Bloom-class events");
  for (uint32_t cls = 0; cls < THR_BLOOM_CLASSES; ++cls) {
    uint64_t candidates = value[THR_CNT_CANDIDATES(cls)];
    check(candidates >= totals_.bloom_packets[cls],
          "class " + std::to_string(cls) + " candidates " + std::to_string(candidates) + " below the " +
              std::to_string(totals_.bloom_packets[cls]) + " packets with an event of the class");
  }
  note("counters: " + std::to_string(value[THR_CNT_PACKETS]) + " packets, " +
       std::to_string(value[THR_CNT_BYTES]) + " bytes, " + std::to_string(value[THR_CNT_RULES]) + " rules, " +
       std::to_string(value[THR_CNT_CONFIRMED]) + " confirmed, " + std::to_string(value[THR_CNT_SHORT_EVENTS]) +
       " short events, " + std::to_string(value[THR_CNT_CACHE_HITS]) + " hits, " +
       std::to_string(value[THR_CNT_CACHE_MISSES]) + " misses");
}

// Failures

void Bench::error(const std::string& text) {
  ++error_count_;
  if (error_count_ <= kMaxErrors) {
    std::printf("  error: %s\n", text.c_str());
    std::fflush(stdout);
  }
  if (error_count_ >= kMaxErrors) throw TestFailure("too many errors");
}

void Bench::miss(Target target, const std::string& text) {
  ++miss_count_;
  if (miss_count_ <= kMaxErrors) {
    std::printf("  miss: %s: %s\n", target_name(target), text.c_str());
    std::fflush(stdout);
  }
}

const char* target_name(Target target) {
  switch (target) {
    case Target::kStalls:
      return "stalls";
    case Target::kThroughput:
      return "throughput";
    case Target::kLatency:
      return "latency";
    case Target::kCandidates:
      return "candidates";
  }
  return "unknown";
}

void Bench::note(const std::string& text) {
  std::printf("  %s (cycle %llu)\n", text.c_str(), static_cast<unsigned long long>(cycle_));
  std::fflush(stdout);
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string describe_verdict(uint64_t verdict) {
  std::ostringstream text;
  text << "rules " << (verdict & 0x1fff);
  for (int i = 0; i < 3; ++i) text << (i ? "," : " [") << ((verdict >> (13 + 12 * i)) & 0xfff);
  text << "]";
  const char* names[] = {"overflow",  "not_inspected",  "unsupported",   "fragment",
                         "length_error", "truncated",   "mac_error",     "new_flow",
                         "gap",       "retransmission", "context_error", "gen",
                         "reserved61", "reserved62",    "reserved63"};
  for (int bit = 49; bit < 64; ++bit) {
    if ((verdict >> bit) & 1) text << " " << names[bit - 49];
  }
  return text.str();
}

}  // namespace thr_tb
