// Build constants seen by the testbench
#pragma once

#include <cstdint>

namespace thr {

struct Build {
  bool small;
  int beat_bytes;
  int short_entries;
  int class_strings;
  int bloom_hash_w;
  int header_classes;
  int addr_entries;
  int port_ranges;
  int rules;
  int rule_list_words;
  int flow_index_w;
  int cache_entries;
  int read_slots;
  int lanes;
  int buckets;

  int strings() const { return 3 * class_strings + short_entries; }
  int short_id_base() const { return 3 * class_strings; }
  int bloom_words() const { return (1 << bloom_hash_w) / 32; }
  int bucket_w() const { return small ? 6 : 8; }

  static Build large() {
    return Build{false, 32, 64, 1024, 13, 256, 64, 64, 4096, 8192, 16, 512, 64, 4, 256};
  }
  static Build small_build() {
    return Build{true, 16, 16, 256, 11, 64, 16, 16, 1024, 2048, 14, 128, 32, 2, 64};
  }

  // Build chosen by THR_SMALL
  static Build selected() {
#ifdef THR_SMALL
    return small_build();
#else
    return large();
#endif
  }
};

}  // namespace thr
