// Top-level flow, swap and random tests

#include <algorithm>
#include <chrono>
#include <cstdio>

#include "Vthr_top.h"
#include "thr_tb.h"
#include "thr_tb_traffic.h"

namespace thr_tb {

namespace {

constexpr uint64_t kContextBase = 0x0000005e00000000ull;
constexpr int kTailBytes = 63;
constexpr int kRebuildBytes = 48;

// Context layout
constexpr int kFlagsByte = 37;
constexpr int kNextByte = 40;
constexpr int kVectorGenByte = 44;
constexpr int kVectorByte = 48;
constexpr int kTailLengthByte = 56;
constexpr int kTailFirst = 64;
constexpr int kTailEnd = 127;

using ContextImage = std::array<uint8_t, 128>;

bool chance(std::mt19937_64& rng, int percent) { return static_cast<int>(rng() % 100) < percent; }

// TCP flows

struct FlowKey {
  bool ipv6 = false;
  std::array<uint8_t, 16> src{};  // IPv4 uses bytes 0 to 3
  std::array<uint8_t, 16> dst{};
  uint16_t src_port = 0;
  uint16_t dst_port = 0;
  int tags = 0;
};

struct SegmentOptions {
  int pad_to = 64;
  bool first_fragment = false;
  int ip_overrun = 0;  // IP length beyond the frame, which truncates it
};

Frame segment_frame(const FlowKey& key, uint32_t seq, uint8_t flags, const std::vector<uint8_t>& payload,
                    const SegmentOptions& options = SegmentOptions{}) {
  std::vector<uint8_t> out;
  auto u8 = [&](uint32_t value) { out.push_back(static_cast<uint8_t>(value)); };
  auto u16 = [&](uint32_t value) {
    u8(value >> 8);
    u8(value);
  };
  auto u32 = [&](uint32_t value) {
    u16(value >> 16);
    u16(value);
  };

  // Ethernet and tags
  for (int i = 0; i < 6; ++i) u8(0x02);
  for (int i = 0; i < 6; ++i) u8(0x06);
  for (int t = 0; t < key.tags; ++t) {
    u16(t ? 0x8100 : 0x88A8);
    u16(0x0100 + static_cast<uint32_t>(t));
  }
  u16(key.ipv6 ? 0x86DD : 0x0800);

  // IP header
  uint32_t l4_bytes = 20 + static_cast<uint32_t>(payload.size()) + static_cast<uint32_t>(options.ip_overrun);
  if (key.ipv6) {
    u32(0x60000000u);
    u16(l4_bytes);
    u8(6);
    u8(64);
    for (uint8_t byte : key.src) u8(byte);
    for (uint8_t byte : key.dst) u8(byte);
  } else {
    u8(0x45);
    u8(0);
    u16(20 + l4_bytes);
    u16(0x1234);
    u16(options.first_fragment ? 0x2000 : 0x4000);
    u8(64);
    u8(6);
    u16(0);
    for (int i = 0; i < 4; ++i) u8(key.src[i]);
    for (int i = 0; i < 4; ++i) u8(key.dst[i]);
  }

  // TCP header and payload
  u16(key.src_port);
  u16(key.dst_port);
  u32(seq);
  u32(0);
  u8(5 << 4);
  u8(flags);
  u16(0xffff);
  u16(0);
  u16(0);
  out.insert(out.end(), payload.begin(), payload.end());
  while (static_cast<int>(out.size()) < options.pad_to) u8(0);

  Frame frame;
  frame.bytes = std::move(out);
  frame.summary = std::string(key.ipv6 ? "ipv6" : "ipv4") + "/tcp port " + std::to_string(key.src_port) + " seq " +
                  std::to_string(seq) + ", payload " + std::to_string(payload.size());
  return frame;
}

bool uses_l4(const Frame& frame) {
  thr::HeaderFields header = thr::parse_frame(frame.bytes, false, true).header;
  return header.l4_valid && header.tcp;
}

FlowKey ipv4_key(uint8_t net, uint32_t host, uint16_t src_port, uint16_t dst_port) {
  FlowKey key;
  key.src = {10, net, static_cast<uint8_t>(host >> 8), static_cast<uint8_t>(host)};
  key.dst = {10, static_cast<uint8_t>(net + 1), static_cast<uint8_t>(host >> 8), static_cast<uint8_t>(host)};
  key.src_port = src_port;
  key.dst_port = dst_port;
  return key;
}

// Flows of distinct context indexes, none of them in taken
std::vector<FlowKey> distinct_flows(Bench& bench, int count, uint8_t net, std::set<uint32_t>& taken) {
  std::vector<FlowKey> keys;
  for (uint32_t host = 1; static_cast<int>(keys.size()) < count; ++host) {
    FlowKey key = ipv4_key(net, host, static_cast<uint16_t>(1024 + host % 50000), 443);
    uint32_t index = context_index(bench, segment_frame(key, 0, 0x18, {}));
    if (!taken.insert(index).second) continue;
    keys.push_back(key);
  }
  return keys;
}

// One TCP flow and its next sequence number
struct KeyedFlow {
  FlowKey key;
  uint32_t next = 0;

  Frame send(Bench& bench, const std::vector<uint8_t>& payload, uint8_t flags = 0x18,
             const SegmentOptions& options = SegmentOptions{}) {
    Frame frame = segment_frame(key, next, flags, payload, options);
    next += static_cast<uint32_t>(payload.size());
    bench.send(frame);
    return frame;
  }
};

// Bring-up and swap

void flow_bring_up(Bench& bench, const thr::TableImage& image) { bring_up(bench, image, kContextBase, true, true); }

void swap_now(Bench& bench) {
  bench.reg_write(THR_REG_GEN_CTRL, THR_PUT(THR_GEN_CTRL_SWAP, 1));
}

// ERR_STATUS AXI bits against the errors the memory gave, then cleared
void check_axi_errors(Bench& bench, const std::string& when) {
  uint32_t status = bench.reg_read(THR_REG_ERR_STATUS);
  bool read = bench.memory().read_errors > 0;
  bool write = bench.memory().write_errors > 0;
  bench.check(THR_GET(status, THR_ERR_STATUS_AXI_READ) == read,
              when + ": ERR_STATUS " + hex(status) + " with " + std::to_string(bench.memory().read_errors) +
                  " read errors given");
  bench.check(THR_GET(status, THR_ERR_STATUS_AXI_WRITE) == write,
              when + ": ERR_STATUS " + hex(status) + " with " + std::to_string(bench.memory().write_errors) +
                  " write errors given");
  bench.reg_write(THR_REG_ERR_STATUS, THR_ERR_STATUS_AXI_READ_MASK | THR_ERR_STATUS_AXI_WRITE_MASK);
  status = bench.reg_read(THR_REG_ERR_STATUS);
  bench.check((status & (THR_ERR_STATUS_AXI_READ_MASK | THR_ERR_STATUS_AXI_WRITE_MASK)) == 0,
              when + ": ERR_STATUS " + hex(status) + " after writing one to the AXI bits");
}

// Context image

bool all_zero(const ContextImage& image) {
  return std::all_of(image.begin(), image.end(), [](uint8_t byte) { return byte == 0; });
}

std::string bytes_text(const ContextImage& image, int first, int count) {
  std::string text;
  char part[4];
  for (int i = 0; i < count; ++i) {
    std::snprintf(part, sizeof part, "%02x", image[first + i]);
    text += part;
  }
  return text;
}

// Vector bits by class and window start
std::string vector_bits_text(uint64_t bits) {
  const int first_bit[3] = {0, 3, 10};
  const int start_offset[3] = {6, 17, 73};
  std::string text;
  for (int bit = 0; bit < 64; ++bit) {
    if (!((bits >> bit) & 1)) continue;
    if (!text.empty()) text += ", ";
    if (bit >= 58) {
      text += "bit " + std::to_string(bit);
      continue;
    }
    int cls = bit < first_bit[1] ? 0 : bit < first_bit[2] ? 1 : 2;
    text += "bit " + std::to_string(bit) + " (class " + std::to_string(cls) + ", start " +
            std::to_string(bit - start_offset[cls]) + ")";
  }
  return text;
}

// Fields of one context, as the specification lays it out
int compare_context(Bench& bench, uint32_t index, const ContextImage& want, const ContextImage& seen) {
  struct Field {
    const char* name;
    int first;
    int count;
  };
  int tail_length = std::min<int>(want[kTailLengthByte], kTailBytes);
  const Field fields[] = {
      {"source address", 0, 16},
      {"destination address", 16, 16},
      {"source port", 32, 2},
      {"destination port", 34, 2},
      {"protocol", 36, 1},
      {"valid and IPv6 bits", kFlagsByte, 1},
      {"bytes 38 and 39", 38, 2},
      {"next sequence number", kNextByte, 4},
      {"tail hit vector generation", kVectorGenByte, 4},
      {"tail length", kTailLengthByte, 1},
      {"bytes 57 to 63", 57, 7},
      {"tail bytes beyond the valid length", kTailFirst, kTailBytes - tail_length},
      {"valid tail bytes", kTailEnd - tail_length, tail_length},
      {"byte 127", kTailEnd, 1},
  };
  int mismatches = 0;
  for (const Field& field : fields) {
    if (std::equal(want.begin() + field.first, want.begin() + field.first + field.count,
                   seen.begin() + field.first)) {
      continue;
    }
    ++mismatches;
    bench.error("context " + std::to_string(index) + ": " + field.name + " reads " +
                bytes_text(seen, field.first, field.count) + ", expected " +
                bytes_text(want, field.first, field.count));
  }

  // Judge the vector by the generation the block stamped on it, so that bits which do not follow
  // their own stamp are reported even where the stamp itself is wrong
  uint32_t stamp = 0;
  uint64_t vector = 0;
  for (int i = 0; i < 4; ++i) stamp |= static_cast<uint32_t>(seen[kVectorGenByte + i]) << (8 * i);
  for (int i = 0; i < 8; ++i) vector |= static_cast<uint64_t>(seen[kVectorByte + i]) << (8 * i);
  uint64_t expected = 0;
  if (!bench.model().tail_vector(want, stamp, expected)) {
    ++mismatches;
    bench.error("context " + std::to_string(index) + ": tail hit vector stamped with generation " +
                std::to_string(stamp) + ", whose tables no context of the model carries (generation now " +
                std::to_string(bench.model().gen_number()) + ")");
  } else if (vector != expected) {
    ++mismatches;
    bench.error("context " + std::to_string(index) + ": tail hit vector " + hex(vector) + ", expected " +
                hex(expected) + " under its stamp, generation " + std::to_string(stamp) + ", tail length " +
                std::to_string(tail_length) + ", differing " + vector_bits_text(vector ^ expected));
  }
  return mismatches;
}

// Evict every context with fresh flows, then compare memory with the model
uint64_t image_checked_at = ~0ull;

void flush_and_compare(Bench& bench) {
  const thr::Build& build = bench.build();
  const uint32_t indexes = 1u << build.flow_index_w;
  std::vector<uint32_t> touched;
  std::set<uint32_t> taken;
  for (uint32_t index = 0; index < indexes; ++index) {
    if (!all_zero(bench.model().context_bytes(index)) || !all_zero(bench.memory().context(index))) {
      touched.push_back(index);
      taken.insert(index);
    }
  }
  if (touched.empty()) return;
  bench.drain();
  uint32_t status = bench.reg_read(THR_REG_GEN_STATUS);
  if (!THR_GET(status, THR_GEN_STATUS_VALID)) {
    bench.error("context image: no valid generation, so the cache cannot be flushed with traffic");
    return;
  }

  // Fresh flows at twice the cache size push every context out under clock replacement
  ContextMemory::Config saved = bench.memory().config();
  ContextMemory::Config plain;
  plain.write_error_percent = saved.write_error_percent;
  bench.memory().config() = plain;
  Readiness egress = bench.egress_ready;
  Readiness match = bench.match_ready;
  int gap = bench.ingress_gap_percent;
  bench.egress_ready = Readiness{};
  bench.match_ready = Readiness{};
  bench.ingress_gap_percent = 0;
  bench.set_ctrl(true, true);
  int count = 2 * build.cache_entries + 64;
  std::vector<FlowKey> flushers = distinct_flows(bench, count, 250, taken);
  for (const FlowKey& key : flushers) {
    bench.send(segment_frame(key, static_cast<uint32_t>(bench.draw()), 0x18, random_bytes(bench.rng(), 10)));
  }
  bench.drain();
  for (int wait = 0; wait < 20000 && !bench.memory().idle(); ++wait) bench.tick();
  bench.run(200);
  bench.check(bench.memory().idle(), "context image: memory still busy after the flush");

  // Marked entries were evicted unwritten, so their next fill reads memory cleanly
  bench.context_read_errors.clear();
  bench.memory().config() = saved;
  bench.egress_ready = egress;
  bench.match_ready = match;
  bench.ingress_gap_percent = gap;

  int mismatches = 0;
  size_t valid = 0;
  int vector_bits = 0;
  for (uint32_t index : touched) {
    ContextImage want = bench.model().context_bytes(index);
    if (want[kFlagsByte] & 1) ++valid;
    for (int i = 0; i < 8; ++i) vector_bits += __builtin_popcount(want[kVectorByte + i]);
    mismatches += compare_context(bench, index, want, bench.memory().context(index));
  }
  bench.note("context image: " + std::to_string(touched.size()) + " contexts compared (" + std::to_string(valid) +
             " valid, " + std::to_string(vector_bits) + " tail hit vector bits set) after " + std::to_string(count) +
             " flushing flows, " + std::to_string(mismatches) + " fields differ");
}

// Swap under traffic of one 64-byte frame per flow, cache full of carrying flows

void swap_all_flows(Bench& bench) {
  const thr::Build& build = bench.build();
  const int flows = build.cache_entries;
  const int extra_per_flow = (kRebuildBytes + build.beat_bytes - 1) / build.beat_bytes;
  std::vector<std::vector<uint8_t>> first_strings, second_strings;
  for (size_t length : {3, 6, 12, 30}) {
    first_strings.push_back(random_bytes(bench.rng(), length));
    second_strings.push_back(random_bytes(bench.rng(), length));
  }
  flow_bring_up(bench, build_image(bench, string_rule_set(first_strings, 700)));
  bench.load_tables(build_image(bench, string_rule_set(second_strings, 800)));
  std::set<uint32_t> taken;
  std::vector<KeyedFlow> all;
  for (const FlowKey& key : distinct_flows(bench, flows, 20, taken)) all.push_back(KeyedFlow{key, static_cast<uint32_t>(bench.draw())});

  // Warm every flow so that it carries a full tail
  for (KeyedFlow& flow : all) flow.send(bench, random_bytes(bench.rng(), 100));
  drain_reporting(bench);
  bench.note(std::to_string(flows) + " flows warm");

  // One 64-byte frame per flow with every sink ready, for the stall count without a swap
  auto round = [&](int rounds) {
    for (int r = 0; r < rounds; ++r) {
      for (KeyedFlow& flow : all) flow.send(bench, random_bytes(bench.rng(), 10));
    }
  };
  uint64_t stalls = bench.ingress_stalls;
  round(1);
  while (!bench.ingress_idle()) bench.tick();
  uint64_t baseline = bench.ingress_stalls - stalls;
  drain_reporting(bench);

  // The same with a swap after the first 64 frames
  uint64_t start = bench.ingress_packets();
  round(2);
  while (bench.ingress_packets() < start + 64) bench.tick();
  stalls = bench.ingress_stalls;
  uint64_t swap_cycle = bench.cycle();
  bench.start_write(THR_REG_GEN_CTRL, THR_PUT(THR_GEN_CTRL_SWAP, 1));
  while (!bench.ingress_idle() || bench.register_busy()) bench.tick();
  uint64_t held = bench.ingress_stalls - stalls;
  bench.check(bench.last_write_resp() == kOkay, "swap under traffic answered " + std::to_string(bench.last_write_resp()));
  uint64_t after = bench.ingress_packets() - start - 64;
  drain_reporting(bench);
  bench.wait_not_pending();

  uint64_t budget = static_cast<uint64_t>(flows) * extra_per_flow;
  figure(bench, std::to_string(flows) + " flows of 64-byte frames, " + std::to_string(baseline) +
                    " ingress cycles held in a round without a swap, " + std::to_string(held) + " held in the " +
                    std::to_string(bench.cycle() - swap_cycle) + " cycles from the swap (" + std::to_string(after) +
                    " frames after it), budget " + std::to_string(budget) + " (" + std::to_string(extra_per_flow) +
                    " per flow)");
  bench.check(held <= budget, "swap under " + std::to_string(flows) + "-flow traffic held ingress " +
                                  std::to_string(held) + " cycles, budget " + std::to_string(budget));
}

// A string of each Bloom class starting at every tail position of the segment after a swap

void swap_tail_positions(Bench& bench) {
  const size_t lengths[] = {7, 15, 64};
  std::vector<std::vector<uint8_t>> strings, fillers;
  for (size_t length : lengths) {
    strings.push_back(random_bytes(bench.rng(), length));
    fillers.push_back(random_bytes(bench.rng(), length));
  }

  // Generation A holds fillers only, B the strings too, so each swap goes one way or the other
  thr::TableImage without = build_image(bench, string_rule_set(fillers, 900));
  std::vector<std::vector<uint8_t>> both = fillers;
  both.insert(both.end(), strings.begin(), strings.end());
  thr::TableImage with = build_image(bench, string_rule_set(both, 900));
  flow_bring_up(bench, without);
  bench.load_tables(with);
  std::set<uint32_t> taken;
  std::vector<KeyedFlow> flows;
  for (const FlowKey& key : distinct_flows(bench, 3, 30, taken)) flows.push_back(KeyedFlow{key, static_cast<uint32_t>(bench.draw())});
  bench.egress_ready = Readiness{85, 1, 20};
  bench.match_ready = Readiness{85, 1, 20};

  // Leave each string's first window in the tail, at starts -6, -14 and -40 (vector bits 0, 3 and 33)
  auto windows_in_tail = [&]() {
    const size_t in_tail[] = {6, 14, 40};
    for (size_t c = 0; c < flows.size(); ++c) {
      std::vector<uint8_t> payload = random_bytes(bench.rng(), 100);
      std::copy(strings[c].begin(), strings[c].begin() + static_cast<std::ptrdiff_t>(in_tail[c]),
                payload.end() - static_cast<std::ptrdiff_t>(in_tail[c]));
      flows[c].send(bench, payload);
    }
    bench.drain();
  };

  // Pass 0 and 1 swap with P0 in flight, in both directions, pass 2 after P0 has left, and pass 3
  // puts a pure ACK between the swap and P1
  uint64_t fired_before = 0;
  int found[2] = {0, 0};
  int swaps = 0;
  for (int pass = 0; pass < 4; ++pass) {
    for (int start = 1; start <= kTailBytes; ++start) {
      for (size_t c = 0; c < flows.size(); ++c) {
        const std::vector<uint8_t>& string = strings[c];
        std::vector<uint8_t> p0 = random_bytes(bench.rng(), 100);
        size_t in_p0 = std::min<size_t>(start, string.size());
        std::copy(string.begin(), string.begin() + static_cast<std::ptrdiff_t>(in_p0),
                  p0.end() - static_cast<std::ptrdiff_t>(start));
        flows[c].send(bench, p0);
      }
      if (pass < 2) {
        while (!bench.ingress_idle()) bench.tick();
      } else {
        bench.drain();
      }
      bool to_strings = bench.model().gen_number() % 2 == 1;
      swap_now(bench);
      ++swaps;
      if (pass == 3) {
        for (KeyedFlow& flow : flows) flow.send(bench, {}, 0x10);
      }
      for (size_t c = 0; c < flows.size(); ++c) {
        const std::vector<uint8_t>& string = strings[c];
        std::vector<uint8_t> p1;
        if (static_cast<size_t>(start) < string.size()) p1.assign(string.begin() + start, string.end());
        std::vector<uint8_t> rest = random_bytes(bench.rng(), 40);
        p1.insert(p1.end(), rest.begin(), rest.end());
        flows[c].send(bench, p1);
      }
      bench.drain();
      bench.wait_not_pending();
      if (to_strings) found[pass % 2] += static_cast<int>(bench.totals().rules - fired_before);
      fired_before = bench.totals().rules;
    }
    bench.note("pass " + std::to_string(pass) + " done, " + std::to_string(bench.totals().rules) +
               " rules fired in the model so far");

    // Compare the images, so that the next pass reads its contexts back from memory
    windows_in_tail();
    flush_and_compare(bench);
  }

  // End on a swap and a pure ACK a flow, which must leave each image as it was. The tails are
  // stamped with a generation without the strings, so the new generation's tables would set bits.
  if (bench.model().gen_number() % 2 == 0) {
    swap_now(bench);
    ++swaps;
    bench.drain();
    bench.wait_not_pending();
  }
  windows_in_tail();
  swap_now(bench);
  ++swaps;
  for (KeyedFlow& flow : flows) flow.send(bench, {}, 0x10);
  bench.drain();
  bench.wait_not_pending();
  figure(bench, std::to_string(swaps) + " swaps, tail starts -63 to -1 for strings of 7, 15 and 64 bytes, " +
                    std::to_string(bench.totals().rules) + " rules fired");
  bench.check(found[0] + found[1] > 0, "no straddling string fired in the model after a swap to its generation");
}

// Context read and write errors

void context_errors(Bench& bench) {
  std::vector<uint8_t> first = random_bytes(bench.rng(), 12);
  std::vector<uint8_t> second = random_bytes(bench.rng(), 40);
  flow_bring_up(bench, build_image(bench, string_rule_set({first, second}, 1000)));
  bench.memory().config().read_latency = 150;
  bench.memory().config().latency_jitter = 30;
  bench.memory().config().interleave = true;
  std::set<uint32_t> taken;
  std::vector<KeyedFlow> flows;
  for (const FlowKey& key : distinct_flows(bench, 6, 40, taken)) flows.push_back(KeyedFlow{key, static_cast<uint32_t>(bench.draw())});
  auto arm = [&](KeyedFlow& flow) {
    uint32_t index = context_index(bench, segment_frame(flow.key, 0, 0x18, {}));
    bench.memory().fail_next_read(index);
    bench.context_read_errors.insert(index);
  };
  auto ending_with = [&](const std::vector<uint8_t>& string, size_t count) {
    std::vector<uint8_t> payload = random_bytes(bench.rng(), 90);
    std::copy(string.begin(), string.begin() + static_cast<std::ptrdiff_t>(count),
              payload.end() - static_cast<std::ptrdiff_t>(count));
    return payload;
  };
  auto starting_with = [&](const std::vector<uint8_t>& string, size_t from) {
    std::vector<uint8_t> payload(string.begin() + static_cast<std::ptrdiff_t>(from), string.end());
    std::vector<uint8_t> rest = random_bytes(bench.rng(), 50);
    payload.insert(payload.end(), rest.begin(), rest.end());
    return payload;
  };
  for (int f = 0; f < 4; ++f) arm(flows[f]);

  // Flow 0: the failed read starts the flow afresh, and its tail carries into the next segment
  bench.note("read error on a clean segment");
  flows[0].send(bench, ending_with(second, 25));
  bench.drain();
  flows[0].send(bench, starting_with(second, 25));

  // Flow 1: a MAC error keeps the mark, so the next segment takes the read-error row too
  bench.note("read error on a segment with a MAC error");
  Frame damaged = segment_frame(flows[1].key, flows[1].next, 0x18, ending_with(first, 6));
  damaged.beat_errors.assign((damaged.bytes.size() + bench.build().beat_bytes - 1) / bench.build().beat_bytes, 0);
  damaged.beat_errors[1] = 1;
  damaged.summary += ", MAC error";
  bench.send(damaged);
  flows[1].send(bench, ending_with(first, 6));
  flows[1].send(bench, starting_with(first, 6));

  // Flow 2: two segments back to back behind the failing read
  bench.note("two segments behind the failing read");
  flows[2].send(bench, ending_with(second, 39));
  flows[2].send(bench, starting_with(second, 39));

  // Flow 3: a truncated segment keeps the mark as well
  bench.note("read error on a truncated segment");
  SegmentOptions truncated;
  truncated.ip_overrun = 30;
  Frame cut = segment_frame(flows[3].key, flows[3].next, 0x18, random_bytes(bench.rng(), 60), truncated);
  bench.send(cut);
  flows[3].send(bench, ending_with(first, 3));
  flows[3].send(bench, starting_with(first, 3));

  // Flows 4 and 5 see no error
  for (int f = 4; f < 6; ++f) {
    flows[f].send(bench, ending_with(second, 10));
    flows[f].send(bench, starting_with(second, 10));
  }
  drain_reporting(bench);
  uint64_t flagged = bench.totals().flags[THR_VERDICT_CONTEXT_ERROR_SHIFT];
  bench.check(bench.memory().read_errors == 4, std::to_string(bench.memory().read_errors) +
                                                  " failing reads given, expected 4");
  bench.check(flagged == 6, "model flagged " + std::to_string(flagged) + " packets CONTEXT_ERROR, expected 6");
  bench.check(bench.context_read_errors.empty(), "a read-error mark was left after the clean segments");
  check_axi_errors(bench, "after four failing reads");

  // Flow 4 evicted to memory with every write-back failing, then its next read fails too
  bench.note("write-back errors, then a read error on a context held in memory");
  bench.memory().config().write_error_percent = 100;
  flush_and_compare(bench);
  bench.memory().config().write_error_percent = 0;
  bench.check(bench.memory().write_errors > 0, "no write-back took place in the flush");
  arm(flows[4]);
  flows[4].send(bench, ending_with(first, 8));
  flows[4].send(bench, starting_with(first, 8));
  flows[5].send(bench, random_bytes(bench.rng(), 30));
  drain_reporting(bench);
  bench.check(bench.totals().flags[THR_VERDICT_CONTEXT_ERROR_SHIFT] == flagged + 1,
              "model did not flag the read error of the evicted flow");
  check_axi_errors(bench, "after failing write-backs and a fifth failing read");
}

// Random traffic with flows, swaps and errors

// Random strings of every class, rules over them and a few header classes
thr::RuleSet random_rule_set(const thr::Build& build, std::mt19937_64& rng) {
  thr::RuleSet set;
  std::set<std::vector<uint8_t>> seen;
  auto add = [&](std::vector<uint8_t> bytes) {
    if (!seen.insert(bytes).second) return;
    thr::StringSpec string;
    string.bytes = std::move(bytes);
    if (chance(rng, 15)) {
      string.lo = pick(rng, 0, 300);
      string.hi = chance(rng, 50) ? 16383 : string.lo + pick(rng, 0, 3000);
    }
    set.strings.push_back(string);
  };
  const uint32_t low[] = {4, 8, 16}, high[] = {7, 15, 64}, window[] = {4, 8, 16};
  for (int cls = 0; cls < 3; ++cls) {
    size_t first = set.strings.size();
    for (int n = 0; n < 24; ++n) {
      std::vector<uint8_t> bytes = random_bytes(rng, pick(rng, low[cls], high[cls]));

      // Some strings share a prefix window with an earlier one of the class, so that chains form
      size_t added = set.strings.size() - first;
      if (added > 0 && chance(rng, 25)) {
        std::vector<uint8_t> other = set.strings[first + rng() % added].bytes;
        std::copy(other.begin(), other.begin() + window[cls], bytes.begin());
      }
      add(bytes);
    }
  }
  for (int n = 0; n < 6; ++n) add(random_bytes(rng, pick(rng, 2, 3)));

  // Header classes: any, TCP only, IPv6 only, a port range and a flag mask
  set.classes.push_back(thr::ClassSpec{});
  thr::ClassSpec tcp;
  tcp.proto_any = false;
  tcp.proto = 6;
  set.classes.push_back(tcp);
  thr::ClassSpec ipv6;
  ipv6.family = 2;
  set.classes.push_back(ipv6);
  thr::ClassSpec ports;
  ports.dst_range_any = false;
  ports.dst_range = 0;
  set.ranges.push_back({400, 500});
  set.classes.push_back(ports);
  thr::ClassSpec push;
  push.flags_mask = 0x08;
  push.flags_value = 0x08;
  set.classes.push_back(push);

  // Rules of one to four strings, some with slot windows
  std::set<uint32_t> ids;
  for (int n = 0; n < 60; ++n) {
    uint32_t id = pick(rng, 0, static_cast<uint32_t>(build.rules - 1));
    if (!ids.insert(id).second) continue;
    thr::RuleSpec rule{id, chance(rng, 60) ? 0 : pick(rng, 1, static_cast<uint32_t>(set.classes.size() - 1)), {}};
    uint32_t slots = pick(rng, 1, 4);
    std::set<uint32_t> chosen;
    while (chosen.size() < slots) chosen.insert(pick(rng, 0, static_cast<uint32_t>(set.strings.size() - 1)));
    for (uint32_t index : chosen) {
      thr::SlotSpec slot{index};
      if (chance(rng, 15)) {
        slot.lo = pick(rng, 0, 200);
        slot.hi = slot.lo + pick(rng, 0, 4000);
      }
      rule.slots.push_back(slot);
    }
    set.rules.push_back(rule);
  }
  return set;
}

class RandomRun {
 public:
  RandomRun(Bench& bench, int flows) : bench_(bench), rng_(bench.rng()) {
    for (int f = 0; f < flows; ++f) flows_.push_back(new_flow());
  }

  void set_strings(const std::vector<std::vector<uint8_t>>& strings) { strings_ = strings; }

  // Queue one frame, of the sweep while one runs, otherwise of the mix
  void queue_one() {
    if (!sweep_.empty()) {
      bench_.send(segment_frame(sweep_.back(), static_cast<uint32_t>(rng_()), 0x18, random_bytes(rng_, 10)));
      sweep_.pop_back();
      ++sweep_frames;
      return;
    }
    Frame frame = follow_ < 0 && chance(rng_, 28) ? random_mix_frame() : flow_segment();
    if (uses_l4(frame)) used_.insert(context_index(bench_, frame));
    bench_.send(frame);
    ++frames;
  }

  uint64_t queued() const { return frames + sweep_frames; }

  // Tell whether a sweep, or a flow whose marked entry awaits its next segment, is still open
  bool busy() const { return !sweep_.empty() || follow_ >= 0; }

  // Push every idle context out to memory with fresh one-segment flows, twice the cache and more,
  // and fail the next write-back of some flows in use
  void start_sweep() {
    int count = 2 * bench_.build().cache_entries + 64;
    sweep_ = distinct_flows(bench_, count, static_cast<uint8_t>(180 + sweeps % 60), used_);
    ++sweeps;
    for (const State& state : flows_) {
      if (!chance(rng_, 40)) continue;
      bench_.memory().fail_next_write(state.index);
      ++armed_writes;
    }
  }

  // Check each quiet write-back against the model, and fail the next read of some flows in use.
  // A write-back leaves its index without a cache entry, and with no packet of the index queued or
  // inside, nothing can take one, so the next segment of the flow must miss and read.
  void write_back(uint32_t index, bool error, bool quiet) {
    State* state = live(index);
    if (state && error) {
      state->after_write_error = true;
      ++live_write_errors;
    }
    if (!quiet) return;
    ++checked_writes;
    ContextImage want = bench_.model().context_bytes(index);
    for (int i = 0; i < 8; ++i) checked_vector_bits += static_cast<uint64_t>(__builtin_popcount(want[kVectorByte + i]));
    compare_context(bench_, index, want, bench_.memory().context(index));
    if (!arming || !state || armed_.count(index) || bench_.context_read_errors.count(index)) return;
    if (!chance(rng_, 50)) return;
    bench_.memory().fail_next_read(index);
    bench_.context_read_errors.insert(index);
    armed_.insert(index);
    ++armed_later;
  }

  // Take back the failures that no read or write reached
  void withdraw() {
    for (uint32_t index : armed_) {
      if (!bench_.memory().withdraw_read_failure(index)) continue;
      bench_.context_read_errors.erase(index);
      ++withdrawn;
    }
    armed_.clear();
    bench_.memory().withdraw_write_failures();
  }

  bool arming = true;
  uint64_t frames = 0;
  uint64_t sweep_frames = 0;
  int sweeps = 0;
  uint64_t armed_reads = 0;
  uint64_t armed_later = 0;
  uint64_t withdrawn = 0;
  uint64_t armed_writes = 0;
  uint64_t checked_writes = 0;
  uint64_t checked_vector_bits = 0;
  uint64_t live_write_errors = 0;
  uint64_t segments_after_write_error = 0;

 private:
  struct State {
    KeyedFlow flow;
    uint32_t index = 0;
    std::vector<uint8_t> owed;  // string bytes the next in-order segment starts with
    bool fresh = true;
    bool after_write_error = false;
  };

  State new_flow() {
    State state;
    FlowKey& key = state.flow.key;
    key.ipv6 = chance(rng_, 30);
    for (auto& byte : key.src) byte = static_cast<uint8_t>(rng_());
    for (auto& byte : key.dst) byte = static_cast<uint8_t>(rng_());
    key.src_port = static_cast<uint16_t>(rng_());
    key.dst_port = chance(rng_, 30) ? static_cast<uint16_t>(pick(rng_, 400, 500)) : 443;
    key.tags = chance(rng_, 20) ? static_cast<int>(pick(rng_, 1, 2)) : 0;
    state.flow.next = static_cast<uint32_t>(rng_());
    state.index = context_index(bench_, segment_frame(key, 0, 0x18, {}));
    return state;
  }

  State* live(uint32_t index) {
    for (State& state : flows_) {
      if (state.index == index) return &state;
    }
    return nullptr;
  }

  // Draw a random frame, again when it would take the failing read of an armed index
  Frame random_mix_frame() {
    while (true) {
      FrameOptions options;
      options.max_length = chance(rng_, 10) ? 9216 : 1600;
      Frame frame = random_frame(rng_, options);
      set_beat_errors(frame, bench_.build().beat_bytes, rng_, 5);
      if (!uses_l4(frame) || !armed_.count(context_index(bench_, frame))) return frame;
    }
  }

  size_t payload_length() {
    uint32_t draw = static_cast<uint32_t>(rng_() % 100);
    if (draw < 6) return 0;
    if (draw < 55) return pick(rng_, 1, 200);
    if (draw < 94) return pick(rng_, 200, 1460);
    return pick(rng_, 1460, 8900);
  }

  // Random payload with loaded strings inside it and one left open at its end
  std::vector<uint8_t> payload(State& state, size_t length, bool in_order) {
    std::vector<uint8_t> bytes = random_bytes(rng_, length);
    if (in_order) {
      size_t count = std::min(state.owed.size(), bytes.size());
      std::copy(state.owed.begin(), state.owed.begin() + static_cast<std::ptrdiff_t>(count), bytes.begin());
    }
    state.owed.clear();
    if (strings_.empty() || bytes.empty()) return bytes;
    int inserted = static_cast<int>(rng_() % 4);
    for (int i = 0; i < inserted; ++i) {
      const std::vector<uint8_t>& string = strings_[rng_() % strings_.size()];
      if (string.size() > bytes.size()) continue;
      size_t at = rng_() % (bytes.size() - string.size() + 1);
      std::copy(string.begin(), string.end(), bytes.begin() + static_cast<std::ptrdiff_t>(at));
    }
    if (chance(rng_, 35)) {
      const std::vector<uint8_t>& string = strings_[rng_() % strings_.size()];
      size_t head = pick(rng_, 1, static_cast<uint32_t>(std::min(string.size(), bytes.size())));
      std::copy(string.begin(), string.begin() + static_cast<std::ptrdiff_t>(head),
                bytes.end() - static_cast<std::ptrdiff_t>(head));
      state.owed.assign(string.begin() + static_cast<std::ptrdiff_t>(head), string.end());
    }
    return bytes;
  }

  Frame flow_segment() {
    size_t which = follow_ >= 0 ? static_cast<size_t>(follow_) : rng_() % flows_.size();
    if (follow_ < 0 && chance(rng_, 4)) flows_[which] = new_flow();
    State& state = flows_[which];
    KeyedFlow& flow = state.flow;
    uint32_t kind = static_cast<uint32_t>(rng_() % 100);
    uint8_t flags = chance(rng_, 50) ? 0x18 : 0x10;
    SegmentOptions options;
    bool damaged = false;
    uint32_t seq = flow.next;
    size_t length = payload_length();
    bool advance = true;

    if (kind < 5) {
      flags = 0x02;
      seq = static_cast<uint32_t>(rng_());
      flow.next = seq + 1;
    } else if (kind < 10) {
      seq = flow.next - pick(rng_, 1, 3000);
      advance = false;
    } else if (kind < 14) {
      seq = flow.next + pick(rng_, 1, 5000);
      flow.next = seq;
    } else if (kind < 17) {
      seq = flow.next - 1;
      length = 0;
      advance = false;
    } else if (kind < 20) {
      flags |= 0x01;
    } else if (kind < 22) {
      flags = 0x14;
      advance = false;
    } else if (kind < 26) {
      damaged = true;
      advance = false;
    } else if (kind < 28) {
      options.ip_overrun = static_cast<int>(pick(rng_, 1, 400));
      advance = false;
    } else if (kind < 30 && !flow.key.ipv6) {
      options.first_fragment = true;
      advance = false;
    }
    bool in_order = seq == flow.next && !(flags & 0x02);
    std::vector<uint8_t> bytes = payload(state, length, in_order);
    Frame frame = segment_frame(flow.key, seq, flags, bytes, options);
    if (damaged) set_beat_errors(frame, bench_.build().beat_bytes, rng_, 100);
    if (advance) flow.next += static_cast<uint32_t>(bytes.size()) + ((flags & 0x01) ? 1 : 0);
    if (!advance && !state.owed.empty()) state.owed.clear();
    if (state.after_write_error) {
      ++segments_after_write_error;
      state.after_write_error = false;
    }

    // Fail the first read of a context no earlier frame can have cached, on a segment that commits
    uint32_t index = context_index(bench_, frame);
    bool commits = !damaged && options.ip_overrun == 0 && !options.first_fragment;
    if (state.fresh && commits && !used_.count(index) && chance(rng_, 20)) {
      bench_.memory().fail_next_read(index);
      bench_.context_read_errors.insert(index);
      ++armed_reads;
    }
    state.fresh = false;

    // A segment that does not commit leaves the read-error mark on the entry. The next segment of
    // the flow goes right behind it, because a miss in between could evict the marked entry.
    if (armed_.count(index)) {
      follow_ = commits ? -1 : static_cast<int>(which);
      if (commits) armed_.erase(index);
    }
    return frame;
  }

  Bench& bench_;
  std::mt19937_64& rng_;
  std::vector<State> flows_;
  std::vector<std::vector<uint8_t>> strings_;
  std::set<uint32_t> used_;
  std::set<uint32_t> armed_;
  std::vector<FlowKey> sweep_;
  int follow_ = -1;
};

// Remove the write-back hook however the run ends
struct HookGuard {
  Bench& bench;
  ~HookGuard() { bench.write_back_hook = nullptr; }
};

void random_run(Bench& bench, int frames, int flows, int swap_every, int sweep_every) {
  auto wall_start = std::chrono::steady_clock::now();
  thr::RuleSet first_set = random_rule_set(bench.build(), bench.rng());
  thr::RuleSet second_set = random_rule_set(bench.build(), bench.rng());
  flow_bring_up(bench, build_image(bench, first_set));
  bench.load_tables(build_image(bench, second_set));
  std::vector<std::vector<uint8_t>> strings;
  for (const thr::RuleSet* set : {&first_set, &second_set}) {
    for (const thr::StringSpec& string : set->strings) strings.push_back(string.bytes);
  }

  // Random readiness everywhere
  bench.ingress_gap_percent = 10;
  bench.egress_ready = Readiness{80, 2, 300};
  bench.match_ready = Readiness{70, 1, 1500};
  ContextMemory::Config& memory = bench.memory().config();
  memory.read_latency = 30;
  memory.latency_jitter = 80;
  memory.interleave = true;
  memory.ar_ready_percent = 70;
  memory.aw_ready_percent = 80;
  memory.w_ready_percent = 75;
  memory.write_latency = 10;
  memory.write_error_percent = 3;

  RandomRun run(bench, flows);
  run.set_strings(strings);
  HookGuard guard{bench};
  bench.write_back_hook = [&run](uint32_t index, bool error, bool quiet) { run.write_back(index, error, quiet); };
  const uint64_t first_packet = bench.ingress_packets();
  auto more = [&] { return static_cast<int>(run.frames) < frames || run.busy(); };
  int swaps = 0;
  uint64_t next_report = 0;
  while (more()) {
    // Keep a short queue so that a swap lands among frames in flight
    while (more() && run.queued() < bench.ingress_packets() - first_packet + 16) {
      if (sweep_every > 0 && !run.busy() && static_cast<int>(run.frames) < frames &&
          run.frames >= static_cast<uint64_t>(sweep_every) * (run.sweeps + 1)) {
        bench.note("sweep " + std::to_string(run.sweeps + 1) + " after " + std::to_string(run.frames) + " frames");
        run.start_sweep();
      }
      run.queue_one();
    }
    bench.tick();
    if (run.frames >= static_cast<uint64_t>(swap_every) * (swaps + 1) && !bench.register_busy()) {
      uint32_t status = bench.reg_read(THR_REG_GEN_STATUS);
      if (!THR_GET(status, THR_GEN_STATUS_PENDING)) {
        swap_now(bench);
        ++swaps;
      }
    }
    if (run.frames >= next_report) {
      bench.note(std::to_string(run.frames) + " frames queued, " + std::to_string(bench.egress_packets) + " out");
      next_report += 5000;
    }
  }
  run.arming = false;
  drain_reporting(bench);
  bench.wait_not_pending();
  run.withdraw();
  check_axi_errors(bench, "after the random run");
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
  const EgressTotals& totals = bench.totals();
  const uint64_t later_reads = run.armed_later - run.withdrawn;
  char text[700];
  std::snprintf(text, sizeof text,
                "%llu frames and %llu in %d sweeps, %llu rules fired, %d swaps, %llu context errors, %llu read "
                "and %llu write errors given, %llu reads failed on later segments, %llu write errors on flows in "
                "use and %llu segments after them, %llu write-backs checked with %llu tail hit vector bits set, "
                "%llu new flows, %llu gaps, %llu retransmissions, %.1f s",
                static_cast<unsigned long long>(run.frames), static_cast<unsigned long long>(run.sweep_frames),
                run.sweeps, static_cast<unsigned long long>(totals.rules), swaps,
                static_cast<unsigned long long>(totals.flags[THR_VERDICT_CONTEXT_ERROR_SHIFT]),
                static_cast<unsigned long long>(bench.memory().read_errors),
                static_cast<unsigned long long>(bench.memory().write_errors),
                static_cast<unsigned long long>(later_reads),
                static_cast<unsigned long long>(run.live_write_errors),
                static_cast<unsigned long long>(run.segments_after_write_error),
                static_cast<unsigned long long>(run.checked_writes),
                static_cast<unsigned long long>(run.checked_vector_bits),
                static_cast<unsigned long long>(totals.flags[THR_VERDICT_NEW_FLOW_SHIFT]),
                static_cast<unsigned long long>(totals.flags[THR_VERDICT_GAP_SHIFT]),
                static_cast<unsigned long long>(totals.flags[THR_VERDICT_RETRANSMISSION_SHIFT]), seconds);
  figure(bench, text);
  bench.check(totals.rules > 0, "no rule fired in the model");
  bench.check(totals.flags[THR_VERDICT_CONTEXT_ERROR_SHIFT] > 0, "no context error in the model");
  bench.check(totals.flags[THR_VERDICT_GAP_SHIFT] > 0 && totals.flags[THR_VERDICT_RETRANSMISSION_SHIFT] > 0,
              "no gap or no retransmission in the model");
  bench.check(bench.memory().read_errors == run.armed_reads + later_reads,
              std::to_string(bench.memory().read_errors) + " failing reads given, " +
                  std::to_string(run.armed_reads + later_reads) + " armed and reached");
  if (sweep_every > 0 && frames > sweep_every) {
    bench.check(later_reads > 0, "no read of a flow in use failed");
    bench.check(run.segments_after_write_error > 0, "no segment followed a failed write-back of its flow");
  }
}

}  // namespace

void check_context_image(Bench& bench) {
  if (bench.ingress_packets() == image_checked_at) return;
  flush_and_compare(bench);
  image_checked_at = bench.ingress_packets();
}

void test_swap_all_flows(Bench& bench) { swap_all_flows(bench); }

void test_swap_tail_positions(Bench& bench) { swap_tail_positions(bench); }

void test_context_errors(Bench& bench) { context_errors(bench); }

void test_random_long(Bench& bench) { random_run(bench, 2000, 24, 400, 1000); }

void test_random_soak(Bench& bench) {
  int frames = static_cast<int>(plusarg_number("soak_frames", 50000));
  random_run(bench, frames, 128, 2000, 5000);
}

}  // namespace thr_tb
