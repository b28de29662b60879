// Transaction-level model of Theremin-DPI
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <memory>
#include <vector>

#include "thr_build.h"
#include "thr_tables.h"

namespace thr {

// Header fields as the classifier and flow manager see them
struct HeaderFields {
  bool ip_valid = false;
  bool ipv6 = false;
  bool l4_valid = false;
  bool tcp = false;
  std::array<uint8_t, 16> src_addr{};  // byte 0 first on the wire, IPv4-mapped
  std::array<uint8_t, 16> dst_addr{};
  uint8_t protocol = 0;
  uint16_t src_port = 0;
  uint16_t dst_port = 0;
  uint8_t tcp_flags = 0;
  uint32_t seq = 0;
  uint32_t payload_len = 0;  // IP end minus L4 header end, valid with l4_valid
};

// Parse outcome of one frame
struct ParseResult {
  HeaderFields header;
  bool not_inspected = false;
  bool unsupported = false;
  bool fragment = false;
  bool first_fragment = false;
  bool length_error = false;
  bool truncated = false;
  bool ends_in_headers = false;
  bool mac_error = false;
  std::vector<uint8_t> payload;  // bytes searched, empty when not inspected
};

// Parse a frame; inspect_allowed is CTRL.INSPECT_EN with a valid generation
ParseResult parse_frame(const std::vector<uint8_t>& frame, bool mac_error,
                        bool inspect_allowed);

// Flow hash of a header, the low bits give the context index
uint32_t flow_crc32(const HeaderFields& header);

// One bank of every table, as table words
class TableBank {
 public:
  explicit TableBank(const Build& build);
  void write(uint8_t table, uint32_t index, const TableWords& words);
  TableWords read(uint8_t table, uint32_t index) const;
  bool valid_index(uint8_t table, uint32_t index) const;

 private:
  Build build_;
  std::map<uint32_t, TableWords> entries_;  // key table << 16 | index
};

// Class vector of a header under one bank, bit c of the vector is class c
std::vector<bool> class_vector(const Build& build, const TableBank& bank,
                               const HeaderFields& header);

// Verdict fields of one packet
struct Verdict {
  uint32_t rule_count = 0;
  std::array<uint32_t, 3> rule_ids{};
  bool overflow = false;
  bool not_inspected = false;
  bool unsupported = false;
  bool fragment = false;
  bool length_error = false;
  bool truncated = false;
  bool mac_error = false;
  bool new_flow = false;
  bool gap = false;
  bool retransmission = false;
  bool context_error = false;
  bool gen_bit = false;

  uint64_t pack() const;
  static Verdict unpack(uint64_t bits);
};

// Expected result of one packet
struct PacketResult {
  uint16_t pkt_num = 0;
  uint32_t gen = 0;
  Verdict verdict;
  std::vector<uint32_t> rules;  // rule ID of every fired entry, ascending, with repeats
  std::vector<std::pair<uint32_t, uint32_t>> events;  // (string ID, end position)
  ParseResult parse;
  bool uses_context = false;
  uint32_t context_index = 0;
  bool carried = false;
  uint32_t tail_len = 0;
  bool duplicate_ids = false;  // bank holds a string ID twice, so rules and match records are not specified
};

// Whole-block model, fed packets in ingress order
class Model {
 public:
  explicit Model(const Build& build);
  ~Model();

  // Registers and tables
  void set_ctrl(bool inspect_en, bool flow_en);
  void table_write(uint8_t table, uint32_t index, const TableWords& words);  // shadow bank
  TableWords table_read(uint8_t table, uint32_t index) const;               // shadow bank
  bool table_index_valid(uint8_t table, uint32_t index) const;
  void swap();  // the caller decides when a swap is accepted
  uint32_t gen_number() const;
  bool gen_valid() const;
  void reset();  // reset of the block: generation, packet number, cache; tables kept

  // Traffic. read_error marks a packet whose context read is answered with an error.
  PacketResult process(const std::vector<uint8_t>& frame, bool mac_error,
                       bool read_error = false);

  // Context image as the memory would hold it after every commit so far
  std::array<uint8_t, 128> context_bytes(uint32_t index) const;

  // Tail hit vector of an image's tail under the tables of one generation. The model keeps a
  // generation's Bloom tables and H3 seeds while a context carries its number, and answers false
  // when a tail of four bytes or more names any other generation.
  bool tail_vector(const std::array<uint8_t, 128>& image, uint32_t generation, uint64_t& vector) const;

  // Complete windows of one Bloom class in bytes whose four Bloom bits are set under the tables in force
  uint64_t bloom_hits(const std::vector<uint8_t>& bytes, int cls) const;

  // Clear the context region, as software does before it sets FLOW_EN
  void clear_contexts();

  // Either table bank, for read-back checks
  const TableBank& bank(int index) const;

 private:
  struct State;
  std::unique_ptr<State> state_;
};

}  // namespace thr
