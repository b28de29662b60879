// Table images as written over the table bus
#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace thr {

constexpr int kTableWords = 19;

enum TableId : uint8_t {
  kTableAddress = 0x01,
  kTablePortRange = 0x02,
  kTableClass = 0x03,
  kTableH3Seed = 0x10,
  kTableShort = 0x11,
  kTableBloomBase = 0x20,  // + 4 * class + hash
  kTableDispBase = 0x30,   // + class
  kTableSigBase = 0x34,    // + class
  kTableLinkBase = 0x38,   // + class
  kTableRuleList = 0x41,
  kTableRule = 0x42,
};

// Words of the string entries that hold bounds and rule lists
constexpr int kShortBoundsWord = 1;
constexpr int kShortListWord = 2;
constexpr int kSigListWord = 17;
constexpr int kSigBoundsWord = 18;

using TableWords = std::array<uint32_t, kTableWords>;

struct TableEntry {
  uint8_t table;
  uint32_t index;
  TableWords words;
};

// One bank's worth of writes, applied in order
using TableImage = std::vector<TableEntry>;

}  // namespace thr
