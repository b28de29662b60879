// Context memory slave

#include <algorithm>

#include "Vthr_top.h"
#include "thr_tb.h"

namespace thr_tb {

namespace {

constexpr int kBeats = 4;
constexpr int kBeatBytes = 32;

bool chance(std::mt19937_64& rng, int percent) {
  return percent >= 100 || static_cast<int>(rng() % 100) < percent;
}

}  // namespace

void ContextMemory::init(const thr::Build& build, std::mt19937_64* rng) {
  build_ = build;
  rng_ = rng;
  reset();
}

void ContextMemory::reset() {
  reads_.clear();
  current_read_ = -1;
  r_valid_ = false;
  write_addresses_.clear();
  write_beat_ = 0;
  responses_.clear();
  b_valid_ = false;
  failing_reads_.clear();
  failing_writes_.clear();
  completed_writes.clear();
  reads = writes = read_errors = write_errors = 0;
}

bool ContextMemory::idle() const {
  return reads_.empty() && write_addresses_.empty() && write_beat_ == 0 && responses_.empty();
}

std::array<uint8_t, 128> ContextMemory::context(uint64_t index) const {
  auto found = memory_.find(index);
  if (found == memory_.end()) return std::array<uint8_t, 128>{};
  return found->second;
}

// Pick the next read to answer, oldest first within an ID

int ContextMemory::pick_read(uint64_t cycle) {
  std::vector<int> ready;
  for (size_t i = 0; i < reads_.size(); ++i) {
    bool oldest = true;
    for (size_t j = 0; j < i; ++j) {
      if (reads_[j].id == reads_[i].id) oldest = false;
    }
    if (oldest && reads_[i].ready_cycle <= cycle) ready.push_back(static_cast<int>(i));
  }
  if (ready.empty()) return -1;
  return ready[(*rng_)() % ready.size()];
}

void ContextMemory::drive(Vthr_top& top, uint64_t cycle) {
  ar_ready_ = chance(*rng_, config_.ar_ready_percent);
  aw_ready_ = chance(*rng_, config_.aw_ready_percent);
  w_ready_ = !write_addresses_.empty() && chance(*rng_, config_.w_ready_percent);
  top.i_m_axi_arready = ar_ready_;
  top.i_m_axi_awready = aw_ready_;
  top.i_m_axi_wready = w_ready_;

  // Read data, one burst at a time unless interleaving
  if (!r_valid_) {
    bool keep_burst = current_read_ >= 0 && !config_.interleave;
    if (!keep_burst) current_read_ = pick_read(cycle);
    r_valid_ = current_read_ >= 0;
  }
  top.i_m_axi_rvalid = r_valid_;
  if (r_valid_) {
    const Read& read = reads_[current_read_];
    top.i_m_axi_rid = read.id;
    for (int w = 0; w < kBeatBytes / 4; ++w) {
      uint32_t word = 0;
      for (int b = 0; b < 4; ++b) {
        word |= static_cast<uint32_t>(read.data[kBeatBytes * read.beat + 4 * w + b]) << (8 * b);
      }
      top.i_m_axi_rdata[w] = word;
    }
    top.i_m_axi_rresp = read.beat == read.error_beat ? kSlverr : kOkay;
    top.i_m_axi_rlast = read.beat == kBeats - 1;
  } else {
    top.i_m_axi_rid = static_cast<uint32_t>((*rng_)() % build_.read_slots);
    for (int w = 0; w < kBeatBytes / 4; ++w) top.i_m_axi_rdata[w] = static_cast<uint32_t>((*rng_)());
    top.i_m_axi_rresp = (*rng_)() & 3;
    top.i_m_axi_rlast = (*rng_)() & 1;
  }

  // Write responses in order
  if (!b_valid_ && !responses_.empty() && responses_.front().ready_cycle <= cycle) b_valid_ = true;
  top.i_m_axi_bvalid = b_valid_;
  top.i_m_axi_bid = b_valid_ ? 0 : static_cast<uint32_t>((*rng_)() % build_.read_slots);
  top.i_m_axi_bresp = b_valid_ ? (responses_.front().error ? kSlverr : kOkay) : ((*rng_)() & 3);
}

bool ContextMemory::check_address(uint64_t address, const char* channel,
                                  std::vector<std::string>& errors) {
  uint64_t size = static_cast<uint64_t>(128) << build_.flow_index_w;
  if (address < base_ || address - base_ >= size || (address - base_) % 128 != 0) {
    errors.push_back(std::string(channel) + " address " + hex(address) +
                     " is not a context of the region at " + hex(base_));
    return false;
  }
  return true;
}

void ContextMemory::sample(Vthr_top& top, uint64_t cycle, std::vector<std::string>& errors) {
  // Read address
  if (top.o_m_axi_arvalid && ar_ready_) {
    uint64_t address = top.o_m_axi_araddr;
    std::string burst = "read burst at " + hex(address) + ": ";
    if (top.o_m_axi_arlen != 3) errors.push_back(burst + "arlen " + std::to_string(top.o_m_axi_arlen));
    if (top.o_m_axi_arsize != 5) errors.push_back(burst + "arsize " + std::to_string(top.o_m_axi_arsize));
    if (top.o_m_axi_arburst != 1) errors.push_back(burst + "arburst " + std::to_string(top.o_m_axi_arburst));
    if (top.o_m_axi_arid >= static_cast<uint32_t>(build_.read_slots)) {
      errors.push_back(burst + "arid " + std::to_string(top.o_m_axi_arid));
    }
    check_address(address, "read", errors);
    Read read;
    read.id = top.o_m_axi_arid;
    read.index = (address - base_) / 128;
    int jitter = config_.latency_jitter > 0 ? static_cast<int>((*rng_)() % (config_.latency_jitter + 1)) : 0;
    read.ready_cycle = cycle + config_.read_latency + jitter;
    read.data = context(read.index);
    if (failing_reads_.erase(read.index) ||
        (chance(*rng_, config_.read_error_percent) && config_.read_error_percent > 0)) {
      read.error_beat = static_cast<int>((*rng_)() % kBeats);
      ++read_errors;
    }
    reads_.push_back(read);
    ++reads;
  }

  // Read data
  if (r_valid_ && top.o_m_axi_rready) {
    Read& read = reads_[current_read_];
    ++read.beat;
    r_valid_ = false;
    if (read.beat == kBeats) {
      reads_.erase(reads_.begin() + current_read_);
      current_read_ = -1;
    } else if (config_.interleave) {
      current_read_ = -1;
    }
  }

  // Write address
  if (top.o_m_axi_awvalid && aw_ready_) {
    uint64_t address = top.o_m_axi_awaddr;
    std::string burst = "write burst at " + hex(address) + ": ";
    if (top.o_m_axi_awlen != 3) errors.push_back(burst + "awlen " + std::to_string(top.o_m_axi_awlen));
    if (top.o_m_axi_awsize != 5) errors.push_back(burst + "awsize " + std::to_string(top.o_m_axi_awsize));
    if (top.o_m_axi_awburst != 1) errors.push_back(burst + "awburst " + std::to_string(top.o_m_axi_awburst));
    if (top.o_m_axi_awid != 0) errors.push_back(burst + "awid " + std::to_string(top.o_m_axi_awid));
    check_address(address, "write", errors);
    write_addresses_.push_back((address - base_) / 128);
  }

  // Write data, applied once the burst is whole
  if (top.o_m_axi_wvalid && w_ready_) {
    if (top.o_m_axi_wstrb != 0xffffffffu) {
      errors.push_back("write beat with wstrb " + hex(top.o_m_axi_wstrb));
    }
    bool last = write_beat_ == kBeats - 1;
    if (static_cast<bool>(top.o_m_axi_wlast) != last) {
      errors.push_back("wlast " + std::to_string(top.o_m_axi_wlast) + " on write beat " +
                       std::to_string(write_beat_));
    }
    for (int w = 0; w < kBeatBytes / 4; ++w) {
      uint32_t word = top.o_m_axi_wdata[w];
      for (int b = 0; b < 4; ++b) {
        write_data_[kBeatBytes * write_beat_ + 4 * w + b] = static_cast<uint8_t>(word >> (8 * b));
      }
    }
    if (++write_beat_ == kBeats) {
      Write write;
      write.index = write_addresses_.front();
      write_addresses_.pop_front();
      write.ready_cycle = cycle + config_.write_latency;
      write.error = failing_writes_.erase(write.index) > 0 ||
                    (config_.write_error_percent > 0 && chance(*rng_, config_.write_error_percent));
      if (write.error) ++write_errors;
      completed_writes.push_back(WriteBack{write.index, write.error});

      // Keep the data even on an injected error so the memory stays in step with the model
      memory_[write.index] = write_data_;
      responses_.push_back(write);
      write_beat_ = 0;
      ++writes;
    }
  }

  // Write response
  if (b_valid_ && top.o_m_axi_bready) {
    responses_.pop_front();
    b_valid_ = false;
  }
}

}  // namespace thr_tb
