// Packet buffer and egress testbench

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../common/thr_bench.h"
#include "../common/thr_build.h"
#include "Vthr_egress.h"
#include "verilated.h"

namespace {

using thr::get_bits;
using thr::put_bits;

const thr::Build kBuild = thr::Build::selected();

// Limits and geometry from the specification
const int kBeatBytes = kBuild.beat_bytes;
const int kBufferBeats = 1024;
const int kBufferPackets = 512;
const int kCredits = 64;
const int kMaxFrame = 9216;
const int kGenBit = 60;

// Frame beat layout: mac_error, last, keep, data from bit 0 upward
const int kFrameLastBit = 1;
const int kFrameKeepLsb = 2;
const int kFrameDataLsb = kFrameKeepLsb + kBeatBytes;

const uint64_t kWatchdogCycles = 20000000;
const uint64_t kStallCycles = 50000;

struct Frame {
  std::vector<uint8_t> bytes;
  std::vector<bool> mac_error;
  uint64_t verdict = 0;
  int beats() const { return int(mac_error.size()); }
  int bytes_in(int beat) const {
    const int rest = int(bytes.size()) - beat * kBeatBytes;
    return rest < kBeatBytes ? rest : kBeatBytes;
  }
};

enum class Lengths { kRandom, kFixed64, kOneBeat, kJumbo };

struct Phase {
  std::string name;
  int frames;
  Lengths lengths;
  int gap_percent;
  int ready_percent;
  bool verdict_after_last;
  int verdict_delay_max;
  bool hold_egress;
  int reset_after;
  int verdict_lead;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vthr_egress>(context_.get());
  }

  void check(bool ok, const std::string& what) {
    if (ok) return;
    ++errors_;
    if (errors_ <= 20) {
      std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    }
  }

  int run(const Phase& phase);
  int errors() const { return errors_; }
  void note(const std::string& text) { notes_.push_back(text); }
  const std::vector<std::string>& notes() const { return notes_; }

 private:
  int random(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(int percent) { return random(0, 99) < percent; }
  Frame make_frame(Lengths lengths);
  void reset_dut();
  void drive_beat(const Frame& frame, int beat);

  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vthr_egress> top_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  std::vector<std::string> notes_;
};

Frame Bench::make_frame(Lengths lengths) {
  int length = 64;
  switch (lengths) {
    case Lengths::kRandom: {
      const int pick = random(0, 99);
      if (pick < 35) {
        length = random(1, 64);
      } else if (pick < 70) {
        length = random(65, 1518);
      } else {
        length = random(1519, kMaxFrame);
      }
      break;
    }
    case Lengths::kFixed64:
      length = 64;
      break;
    case Lengths::kOneBeat:
      length = random(1, kBeatBytes);
      break;
    case Lengths::kJumbo:
      length = random(kMaxFrame - 256, kMaxFrame);
      break;
  }
  Frame frame;
  frame.bytes.resize(length);
  for (auto& byte : frame.bytes) byte = uint8_t(random(0, 255));
  const int beats = (length + kBeatBytes - 1) / kBeatBytes;
  frame.mac_error.resize(beats);
  for (int beat = 0; beat < beats; ++beat) frame.mac_error[beat] = chance(3);
  frame.verdict = (uint64_t(rng_()) << 32) | rng_();
  return frame;
}

void Bench::drive_beat(const Frame& frame, int beat) {
  const int count = frame.bytes_in(beat);
  const bool last = beat == frame.beats() - 1;
  put_bits(top_->i_frame, 0, 1, frame.mac_error[beat]);
  put_bits(top_->i_frame, kFrameLastBit, 1, last);
  for (int lane = 0; lane < kBeatBytes; ++lane) {
    const bool kept = lane < count;
    put_bits(top_->i_frame, kFrameKeepLsb + lane, 1, kept);
    // Lanes past the end carry junk that egress must clear
    const uint8_t byte = kept ? frame.bytes[beat * kBeatBytes + lane] : uint8_t(random(1, 255));
    put_bits(top_->i_frame, kFrameDataLsb + lane * 8, 8, byte);
  }
}

void Bench::reset_dut() {
  top_->i_rst_n = 0;
  top_->i_frame_valid = 0;
  top_->i_verdict_valid = 0;
  top_->i_m_axis_tready = 0;
  for (int step = 0; step < 4; ++step) {
    top_->i_m_axis_tready = step & 1;
    top_->i_clk = 0;
    top_->eval();
    check(!top_->o_frame_ready && !top_->o_verdict_ready && !top_->o_m_axis_tvalid,
          "ready or valid high during reset");
    top_->i_clk = 1;
    top_->eval();
    ++cycle_;
  }
  top_->i_rst_n = 1;
  top_->i_m_axis_tready = 0;
}

int Bench::run(const Phase& phase) {
  const int errors_before = errors_;
  std::printf("phase %s: %d frames\n", phase.name.c_str(), phase.frames);
  reset_dut();

  std::vector<Frame> frames;
  frames.reserve(phase.frames);
  for (int index = 0; index < phase.frames; ++index) frames.push_back(make_frame(phase.lengths));

  // Ingress source
  int src_frame = 0;
  int src_beat = 0;
  bool src_valid = false;
  std::vector<uint64_t> first_cycle(phase.frames, 0);
  std::vector<uint64_t> last_cycle(phase.frames, 0);
  int first_beats = 0;
  int last_beats = 0;
  int pkts_out = 0;
  long beats_in = 0;

  // Verdict source
  int verdict_next = 0;
  bool verdict_valid = false;
  std::vector<int> verdict_delay(phase.frames);
  for (int& delay : verdict_delay) delay = random(0, phase.verdict_delay_max);
  int verdicts_accepted = 0;
  int credits_returned = 0;

  // Packets past their first ingress beat whose copy has not reached egress yet. Each
  // holds a credit, and its verdict can arrive ahead of its copy.
  int upstream_started = 0;
  std::vector<uint64_t> upstream_cycle(phase.frames, 0);
  long refused_cycles = 0;
  int refused_run = 0;
  int most_waiting_refused = 0;

  // Egress sink
  int sink_frame = 0;
  int sink_beat = 0;
  long beats_out = 0;
  bool prev_stall = false;
  uint64_t prev_data[4] = {};
  uint64_t prev_user[2] = {};
  uint64_t prev_keep = 0;
  bool prev_last = false;

  // Limits and throughput
  int max_beats_held = 0;
  int max_pkts_held = 0;
  bool holding = phase.hold_egress;
  int blocked_cycles = 0;
  long window_left = 0;
  long window_beats = 0;
  long window_cycles = 0;
  bool window_started = false;
  uint64_t first_out_cycle = 0;
  uint64_t last_out_cycle = 0;
  uint64_t last_progress = cycle_;
  const uint64_t start_cycle = cycle_;

  while (sink_frame < phase.frames) {
    if (phase.reset_after > 0 && cycle_ - start_cycle >= uint64_t(phase.reset_after)) {
      std::printf("  reset after %llu cycles with %ld beats held\n",
                  (unsigned long long)(cycle_ - start_cycle), beats_in - beats_out);
      break;
    }
    if (cycle_ - start_cycle > kWatchdogCycles || cycle_ - last_progress > kStallCycles) {
      check(false, "watchdog: no progress");
      break;
    }

    // Start a packet upstream while a credit is free
    if (phase.verdict_lead > 0 && upstream_started < phase.frames &&
        upstream_started - credits_returned < kCredits &&
        upstream_started - first_beats < phase.verdict_lead) {
      upstream_cycle[upstream_started] = cycle_;
      ++upstream_started;
    }

    // Offer the next ingress beat
    if (!src_valid && src_frame < phase.frames) {
      const bool starting = src_beat == 0;
      const bool credit = phase.verdict_lead > 0 ? src_frame < upstream_started
                                                 : first_beats - credits_returned < kCredits;
      if ((!starting || credit) && !chance(phase.gap_percent)) {
        src_valid = true;
        drive_beat(frames[src_frame], src_beat);
      }
    }
    top_->i_frame_valid = src_valid;

    // Offer the next verdict a random time after its packet was seen
    if (!verdict_valid && verdict_next < phase.frames) {
      bool seen = phase.verdict_after_last ? verdict_next < last_beats
                                           : verdict_next < first_beats;
      uint64_t seen_cycle =
          phase.verdict_after_last ? last_cycle[verdict_next] : first_cycle[verdict_next];
      if (phase.verdict_lead > 0) {
        seen = verdict_next < upstream_started;
        seen_cycle = upstream_cycle[verdict_next];
      }
      if (seen && cycle_ >= seen_cycle + verdict_delay[verdict_next]) {
        verdict_valid = true;
        top_->i_verdict = frames[verdict_next].verdict;
      }
    }
    top_->i_verdict_valid = verdict_valid;

    // Egress backpressure
    const bool ready = !holding && chance(phase.ready_percent);
    top_->i_m_axis_tready = ready;

    top_->i_clk = 0;
    top_->eval();

    // Frame admission follows both limits exactly
    const int beats_held = int(beats_in - beats_out);
    const int pkts_held = first_beats - pkts_out;
    const bool at_first = src_beat == 0;
    const bool expect_ready =
        beats_held < kBufferBeats && !(at_first && pkts_held >= kBufferPackets);
    check(bool(top_->o_frame_ready) == expect_ready,
          "o_frame_ready " + std::to_string(top_->o_frame_ready) + " with " +
              std::to_string(beats_held) + " beats and " + std::to_string(pkts_held) +
              " packets held");
    if (beats_held > max_beats_held) max_beats_held = beats_held;
    if (pkts_held > max_pkts_held) max_pkts_held = pkts_held;

    // The verdict queue has room while fewer than 512 verdicts wait, and each verdict
    // returns a credit. The queue can fill only when verdicts lead their copies.
    const bool verdict_take = verdict_valid && top_->o_verdict_ready;
    const int verdicts_waiting = verdicts_accepted - pkts_out;
    if (verdict_valid && !top_->o_verdict_ready) {
      check(phase.verdict_lead > 0, "verdict refused");
      check(verdicts_waiting >= kBufferPackets,
            "verdict refused with " + std::to_string(verdicts_waiting) + " verdicts waiting");
      ++refused_cycles;
      ++refused_run;
      if (verdicts_waiting > most_waiting_refused) most_waiting_refused = verdicts_waiting;
    } else {
      refused_run = 0;
    }
    check(bool(top_->o_credit_return) == verdict_take, "credit pulse differs from verdict");

    // Sample the credit ahead of the edge, because the queue's ready can change with it
    const bool credit_pulse = top_->o_credit_return;

    // Egress stability after a stall
    const bool out_valid = top_->o_m_axis_tvalid;
    if (prev_stall) {
      bool same = out_valid && bool(top_->o_m_axis_tlast) == prev_last &&
                  uint64_t(top_->o_m_axis_tkeep) == prev_keep;
      for (int word = 0; word < kBeatBytes / 8; ++word) {
        same = same && get_bits(top_->o_m_axis_tdata, word * 64, 64) == prev_data[word];
      }
      same = same && get_bits(top_->o_m_axis_tuser, 0, 64) == prev_user[0] &&
             get_bits(top_->o_m_axis_tuser, 64, 1) == prev_user[1];
      check(same, "egress beat changed while stalled");
    }
    prev_stall = out_valid && !ready;
    if (out_valid) {
      for (int word = 0; word < kBeatBytes / 8; ++word) {
        prev_data[word] = get_bits(top_->o_m_axis_tdata, word * 64, 64);
      }
      prev_user[0] = get_bits(top_->o_m_axis_tuser, 0, 64);
      prev_user[1] = get_bits(top_->o_m_axis_tuser, 64, 1);
      prev_keep = top_->o_m_axis_tkeep;
      prev_last = top_->o_m_axis_tlast;
    }

    // Compare an egress beat with what was sent
    const bool out_take = out_valid && ready;
    const bool leave_expected = out_take && top_->o_m_axis_tlast;
    check(bool(top_->o_pkt_leave_valid) == leave_expected, "o_pkt_leave_valid mismatch");
    if (!out_take) check(top_->o_leave_bytes == 0, "o_leave_bytes set with no egress beat");
    if (out_take) {
      if (sink_frame >= src_frame + (src_beat > 0 ? 1 : 0)) {
        check(false, "egress beat that was never sent");
      } else {
        const Frame& frame = frames[sink_frame];
        const int count = frame.bytes_in(sink_beat);
        const bool last = sink_beat == frame.beats() - 1;
        check(verdicts_accepted > sink_frame, "packet leaves ahead of its verdict");
        check(beats_out < beats_in, "egress beat ahead of ingress");
        uint64_t keep = 0;
        for (int lane = 0; lane < count; ++lane) keep |= uint64_t(1) << lane;
        check(uint64_t(top_->o_m_axis_tkeep) == keep, "tkeep of frame " + std::to_string(sink_frame));
        check(bool(top_->o_m_axis_tlast) == last, "tlast of frame " + std::to_string(sink_frame));
        bool data_ok = true;
        for (int lane = 0; lane < kBeatBytes; ++lane) {
          const uint64_t want = lane < count ? frame.bytes[sink_beat * kBeatBytes + lane] : 0;
          data_ok = data_ok && get_bits(top_->o_m_axis_tdata, lane * 8, 8) == want;
        }
        check(data_ok, "tdata of frame " + std::to_string(sink_frame) + " beat " +
                           std::to_string(sink_beat));
        check(get_bits(top_->o_m_axis_tuser, 0, 1) == frame.mac_error[sink_beat],
              "tuser[0] of frame " + std::to_string(sink_frame));
        const uint64_t want_verdict = last ? frame.verdict : 0;
        check(get_bits(top_->o_m_axis_tuser, 1, 64) == want_verdict,
              "tuser verdict of frame " + std::to_string(sink_frame));
        check(int(top_->o_leave_bytes) == count, "o_leave_bytes of frame " + std::to_string(sink_frame));
        if (last) {
          check(bool(top_->o_pkt_leave_bank) == bool((frame.verdict >> kGenBit) & 1),
                "o_pkt_leave_bank");
          check(uint64_t(top_->o_leave_verdict) == frame.verdict,
                "o_leave_verdict of frame " + std::to_string(sink_frame));
        }
      }
    }

    // Account for no bubbles after the egress is released
    if (window_left > 0) {
      if (!window_started && out_valid) window_started = true;
      if (window_started) {
        ++window_cycles;
        if (out_take) ++window_beats;
        check(out_valid, "bubble on egress while beats and verdicts wait");
        --window_left;
      }
    }

    // Advance the bench state
    const bool in_take = src_valid && top_->o_frame_ready;
    top_->i_clk = 1;
    top_->eval();
    ++cycle_;

    if (in_take) {
      last_progress = cycle_;
      ++beats_in;
      if (src_beat == 0) {
        first_cycle[src_frame] = cycle_;
        ++first_beats;
      }
      src_valid = false;
      if (++src_beat == frames[src_frame].beats()) {
        last_cycle[src_frame] = cycle_;
        ++last_beats;
        src_beat = 0;
        ++src_frame;
      }
      blocked_cycles = 0;
    } else if (src_valid) {
      ++blocked_cycles;
    }
    if (verdict_take) {
      verdict_valid = false;
      ++verdicts_accepted;
      ++verdict_next;
    }
    if (credit_pulse) ++credits_returned;
    if (out_take) {
      last_progress = cycle_;
      if (beats_out == 0) first_out_cycle = cycle_;
      last_out_cycle = cycle_;
      ++beats_out;
      if (++sink_beat == frames[sink_frame].beats()) {
        sink_beat = 0;
        ++sink_frame;
        ++pkts_out;
      }
    }

    // Release a held egress once ingress has stopped at a limit, and once the verdict
    // queue has stayed full when verdicts can lead their copies
    const bool verdicts_settled = phase.verdict_lead > 0
                                      ? refused_run >= 32
                                      : verdict_next == first_beats && !verdict_valid;
    if (holding && blocked_cycles >= 32 && verdicts_settled) {
      holding = false;
      window_left = beats_in - beats_out - 8;
      std::printf("  egress released with %ld beats and %d packets held\n", beats_in - beats_out,
                  first_beats - pkts_out);
    }
  }

  // Totals and limits reached
  if (phase.reset_after == 0) {
    check(beats_out == beats_in, "beats lost or added");
    check(credits_returned == phase.frames, "credit count");
  }
  if (phase.hold_egress) {
    const bool beat_limit = phase.lengths == Lengths::kJumbo;
    check(beat_limit ? max_beats_held == kBufferBeats : max_pkts_held == kBufferPackets,
          "limit not reached: " + std::to_string(max_beats_held) + " beats, " +
              std::to_string(max_pkts_held) + " packets");
    check(window_cycles > 0, "no throughput window");
    char text[160];
    std::snprintf(text, sizeof text, "%s: %ld beats in %ld cycles after release", phase.name.c_str(),
                  window_beats, window_cycles);
    note(text);
  }
  if (phase.verdict_lead > 0) {
    check(refused_cycles > 0, "the verdict queue never filled");
    std::printf("  verdicts refused in %ld cycles, with at most %d verdicts waiting\n",
                refused_cycles, most_waiting_refused);
  }
  if (phase.lengths == Lengths::kFixed64 && phase.ready_percent == 100 && beats_out > 0) {
    const double span = double(last_out_cycle - first_out_cycle + 1);
    const double rate = double(beats_out) / span;
    char text[160];
    std::snprintf(text, sizeof text, "%s: %ld beats in %.0f cycles, %.4f beats per cycle",
                  phase.name.c_str(), beats_out, span, rate);
    note(text);
    check(rate >= 0.99, "stream rate below one beat per cycle");
  }
  std::printf("  %ld beats in, %ld beats out, at most %d beats and %d packets held, %llu cycles\n",
              beats_in, beats_out, max_beats_held, max_pkts_held,
              (unsigned long long)(cycle_ - start_cycle));
  return errors_ - errors_before;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const uint32_t seed = thr::seed_plusarg(argc, argv);
  std::printf("thr_egress testbench, %s build, %d-byte beats, seed %u\n",
              kBuild.small ? "small" : "large", kBeatBytes, seed);

  // Name, frames, lengths, gap %, ready %, verdict after last, delay, hold, reset after,
  // verdict lead
  const std::vector<Phase> phases = {
      {"reset_in_traffic", 400, Lengths::kRandom, 10, 60, true, 40, false, 4000, 0},
      {"random", 1200, Lengths::kRandom, 20, 70, true, 200, false, 0, 0},
      {"random_early_verdict", 800, Lengths::kRandom, 5, 50, false, 60, false, 0, 0},
      {"stream64_backpressure", 3000, Lengths::kFixed64, 0, 60, true, 30, false, 0, 0},
      {"stream64_full_rate", 4000, Lengths::kFixed64, 0, 100, true, 10, false, 0, 0},
      {"stream64_verdict_first", 4000, Lengths::kFixed64, 0, 100, false, 0, false, 0, 0},
      {"beat_limit", 40, Lengths::kJumbo, 0, 100, false, 0, true, 0, 0},
      {"packet_limit", 2000, Lengths::kOneBeat, 0, 100, false, 0, true, 0, 0},
      {"packet_limit_random", 3000, Lengths::kOneBeat, 30, 40, false, 20, false, 0, 0},
      {"verdict_queue_full", 1500, Lengths::kOneBeat, 0, 100, false, 0, true, 0, kCredits},
      {"verdict_queue_full_random", 3000, Lengths::kOneBeat, 10, 30, false, 20, true, 0, kCredits},
  };

  Bench bench(seed);
  int passed = 0;
  int failed = 0;
  for (const Phase& phase : phases) {
    const int errors = bench.run(phase);
    std::printf("  %s: %s\n", phase.name.c_str(), errors == 0 ? "passed" : "FAILED");
    if (errors == 0) {
      ++passed;
    } else {
      ++failed;
    }
  }
  for (const std::string& text : bench.notes()) std::printf("throughput %s\n", text.c_str());
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
