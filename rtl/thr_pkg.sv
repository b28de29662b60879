// Theremin-DPI shared types

package thr_pkg;

  // Build selection. THR_FORMAL shrinks the small build for the proofs.
`ifdef THR_FORMAL
  localparam bit SMALL_BUILD = 1'b1;
  localparam int BEAT_BYTES = 16;
  localparam int SHORT_ENTRIES = 16;
  localparam int CLASS_STRINGS = 256;
  localparam int BLOOM_HASH_W = 11;
  localparam int HDR_CLASSES = 64;
  localparam int ADDR_ENTRIES = 16;
  localparam int PORT_RANGES = 16;
  localparam int RULES = 1024;
  localparam int RULE_LIST_WORDS = 2048;
  localparam int FLOW_INDEX_W = 3;
  localparam int CACHE_ENTRIES = 4;
  localparam int READ_SLOTS = 2;
  localparam int LANES = 2;
  localparam int BUCKETS = 64;
`elsif THR_SMALL
  localparam bit SMALL_BUILD = 1'b1;
  localparam int BEAT_BYTES = 16;
  localparam int SHORT_ENTRIES = 16;
  localparam int CLASS_STRINGS = 256;
  localparam int BLOOM_HASH_W = 11;
  localparam int HDR_CLASSES = 64;
  localparam int ADDR_ENTRIES = 16;
  localparam int PORT_RANGES = 16;
  localparam int RULES = 1024;
  localparam int RULE_LIST_WORDS = 2048;
  localparam int FLOW_INDEX_W = 14;
  localparam int CACHE_ENTRIES = 128;
  localparam int READ_SLOTS = 32;
  localparam int LANES = 2;
  localparam int BUCKETS = 64;
`else
  localparam bit SMALL_BUILD = 1'b0;
  localparam int BEAT_BYTES = 32;
  localparam int SHORT_ENTRIES = 64;
  localparam int CLASS_STRINGS = 1024;
  localparam int BLOOM_HASH_W = 13;
  localparam int HDR_CLASSES = 256;
  localparam int ADDR_ENTRIES = 64;
  localparam int PORT_RANGES = 64;
  localparam int RULES = 4096;
  localparam int RULE_LIST_WORDS = 8192;
  localparam int FLOW_INDEX_W = 16;
  localparam int CACHE_ENTRIES = 512;
  localparam int READ_SLOTS = 64;
  localparam int LANES = 4;
  localparam int BUCKETS = 256;
`endif

  // Stream geometry
  localparam int DATA_W = BEAT_BYTES * 8;
  localparam int LANE_W = $clog2(BEAT_BYTES);
  localparam int COUNT_W = $clog2(BEAT_BYTES + 1);
  localparam int MAC_ERR_W = 1;
  localparam int EGRESS_USER_W = 65;

  // Packet bookkeeping
`ifdef THR_FORMAL
  localparam int PKTS_IN_FLIGHT = 2;
  localparam int PKT_BUF_BEATS = 4;
  localparam int EGRESS_PKTS = 2;
`else
  localparam int PKTS_IN_FLIGHT = 64;
  localparam int PKT_BUF_BEATS = 1024;
  localparam int EGRESS_PKTS = 512;
`endif
  localparam int CREDIT_W = $clog2(PKTS_IN_FLIGHT + 1);
  localparam int PKT_BUF_ADDR_W = $clog2(PKT_BUF_BEATS);
  localparam int PAYLOAD_Q_BEATS = 256;
  localparam int PKT_NUM_W = 16;
  localparam int GEN_W = 32;
  localparam int HEADER_WINDOW = 160;
  localparam int IP_LEN_W = 16;

  // Payload coordinates
  localparam int POS_W = 14;
  localparam int START_W = POS_W + 1;
  localparam logic [POS_W-1:0] POS_UNLIMITED = '1;
  localparam int TAIL_BYTES = 63;
  localparam int TAIL_LEN_W = 6;
  localparam int MAX_STRING = 64;
  localparam int STRING_LEN_W = 7;

  // String tables
  localparam int BLOOM_CLASSES = 3;
  localparam int BLOOM_HASHES = 4;
  localparam int BLOOM_BITS = 1 << BLOOM_HASH_W;
  localparam int BLOOM_WORD_BITS = 32;
  localparam int BLOOM_WORDS = BLOOM_BITS / BLOOM_WORD_BITS;
  localparam int SHORT_MAX_LEN = 3;
  localparam int STRINGS = BLOOM_CLASSES * CLASS_STRINGS + SHORT_ENTRIES;
  localparam int STRING_ID_W = $clog2(STRINGS);
  localparam int SHORT_ID_BASE = BLOOM_CLASSES * CLASS_STRINGS;
  localparam int HIT_VEC_W = 58;
  localparam int BUCKET_W = $clog2(BUCKETS);
  localparam int BUCKET_ENTRIES = 5;
  localparam int DISP_ENTRIES = BUCKETS;

  // Rules and classes
  localparam int RULE_ID_W = $clog2(RULES);
  localparam int VERDICT_RULE_ID_W = 12;
  localparam int RULE_COUNT_W = 13;
  localparam int RULE_SLOTS = 4;
  localparam int RULE_LIST_W = $clog2(RULE_LIST_WORDS);
  localparam int LIST_COUNT_W = 13;
  localparam int RULE_COLUMNS = 4;
  localparam int CLASS_ID_W = $clog2(HDR_CLASSES);
  localparam int ADDR_ID_W = $clog2(ADDR_ENTRIES);
  localparam int RANGE_ID_W = $clog2(PORT_RANGES);

  // Flow contexts
  localparam int FLOW_CONTEXTS = 1 << FLOW_INDEX_W;
  localparam int CACHE_ID_W = $clog2(CACHE_ENTRIES);
  localparam int CTX_BYTES = 128;
  localparam int CTX_ADDR_W = 64;
  localparam int CTX_DATA_W = 256;
  localparam int CTX_ID_W = $clog2(READ_SLOTS);
  localparam int CTX_BEATS = CTX_BYTES * 8 / CTX_DATA_W;

  // Register slave
  localparam int REG_ADDR_W = 16;
  localparam int REG_DATA_W = 32;

  // Table bus
  localparam int TABLE_ID_W = 8;
  localparam int TABLE_INDEX_W = 16;
  localparam int TABLE_WORDS = 19;
  localparam int TABLE_DATA_W = TABLE_WORDS * 32;

  // Event streams. The large build takes twice the bytes of the small one a beat, and
  // a short table of one-byte strings gives it up to 4.5 short events a cycle.
  localparam int SHORT_EVENTS_PER_BEAT = SMALL_BUILD ? 4 : 8;
  localparam int LANE_EVENTS = BUCKET_ENTRIES;
  localparam int VERIFIED_EVENTS_PER_BEAT = LANE_EVENTS * LANES;

  // Counters
  localparam int COUNTERS = 23;
  localparam int COUNTER_W = 64;
  localparam int COUNTER_INDEX_W = $clog2(COUNTERS);

  // Event counts of one cycle, for the counters
  localparam int CAND_COUNT_W = $clog2(LANES + 1);
  localparam int SHORT_EVENT_COUNT_W = $clog2(SHORT_EVENTS_PER_BEAT + 1);
  localparam int CONFIRM_COUNT_W = $clog2(VERIFIED_EVENTS_PER_BEAT + 1);
  typedef logic [BLOOM_CLASSES-1:0][CAND_COUNT_W-1:0] cand_count_t;

  // Table identifiers
  typedef enum logic [TABLE_ID_W-1:0] {
    TABLE_ADDRESS    = 8'h01,
    TABLE_PORT_RANGE = 8'h02,
    TABLE_CLASS      = 8'h03,
    TABLE_H3_SEED    = 8'h10,
    TABLE_SHORT      = 8'h11,
    TABLE_BLOOM_BASE = 8'h20,
    TABLE_DISP_BASE  = 8'h30,
    TABLE_SIG_BASE   = 8'h34,
    TABLE_LINK_BASE  = 8'h38,
    TABLE_RULE_LIST  = 8'h41,
    TABLE_RULE       = 8'h42
  } table_id_e;

  // Bloom class windows and their rows in the H3 seeds of a hash
  localparam int H3_ROWS_PER_HASH = 8 * (4 + 8 + 16);

  function automatic int window_bytes(int bloom_class);
    return 4 << bloom_class;
  endfunction

  function automatic int seed_base(int bloom_class);
    return (bloom_class == 0) ? 0 : ((bloom_class == 1) ? 32 : 96);
  endfunction

  // Table sizes by identifier, zero for an unknown table
  function automatic int unsigned table_depth(logic [TABLE_ID_W-1:0] id);
    int unsigned code;
    code = 32'(id);
    if (code == 32'(TABLE_ADDRESS)) return ADDR_ENTRIES;
    if (code == 32'(TABLE_PORT_RANGE)) return PORT_RANGES;
    if (code == 32'(TABLE_CLASS)) return HDR_CLASSES;
    if (code == 32'(TABLE_H3_SEED)) return BLOOM_HASHES * H3_ROWS_PER_HASH;
    if (code == 32'(TABLE_SHORT)) return SHORT_ENTRIES;
    if (code >= 32'(TABLE_BLOOM_BASE) && code < 32'(TABLE_BLOOM_BASE) + BLOOM_CLASSES * BLOOM_HASHES) begin
      return BLOOM_WORDS;
    end
    if (code >= 32'(TABLE_DISP_BASE) && code < 32'(TABLE_DISP_BASE) + BLOOM_CLASSES) begin
      return DISP_ENTRIES;
    end
    if (code >= 32'(TABLE_SIG_BASE) && code < 32'(TABLE_SIG_BASE) + BLOOM_CLASSES) begin
      return BUCKETS * BUCKET_ENTRIES;
    end
    if (code >= 32'(TABLE_LINK_BASE) && code < 32'(TABLE_LINK_BASE) + BLOOM_CLASSES) begin
      return BUCKETS;
    end
    if (code == 32'(TABLE_RULE_LIST)) return RULE_LIST_WORDS;
    if (code == 32'(TABLE_RULE)) return RULES;
    return 0;
  endfunction

  // Table bus request, one per command
  typedef struct packed {
    logic                     write;
    logic                     bank;
    logic [TABLE_ID_W-1:0]    table_id;
    logic [TABLE_INDEX_W-1:0] index;
    logic [TABLE_DATA_W-1:0]  data;
  } table_req_t;

  // Frame beat into the packet buffer
  typedef struct packed {
    logic [DATA_W-1:0]     data;
    logic [BEAT_BYTES-1:0] keep;
    logic                  last;
    logic                  mac_error;
  } frame_beat_t;

  // Realigned payload beat, payload byte 0 in lane 0
  typedef struct packed {
    logic [DATA_W-1:0]  data;
    logic [COUNT_W-1:0] count;
    logic               last;
    logic               mac_error;
    logic               truncated;
  } payload_beat_t;

  // Parse outcome known with the header record
  typedef struct packed {
    logic not_inspected;
    logic unsupported;
    logic fragment;
    logic length_error;
  } parse_flags_t;

  // Flow outcome from the resolve stage
  typedef struct packed {
    logic new_flow;
    logic gap;
    logic retransmission;
    logic context_error;
  } flow_flags_t;

  // Header record, one per packet
  typedef struct packed {
    logic [PKT_NUM_W-1:0] pkt_num;
    logic [GEN_W-1:0]     gen;
    logic                 inspect;
    parse_flags_t         flags;
    logic                 ip_valid;
    logic                 ipv6;
    logic                 l4_valid;
    logic                 tcp;
    logic [127:0]         src_addr;
    logic [127:0]         dst_addr;
    logic [7:0]           protocol;
    logic [15:0]          src_port;
    logic [15:0]          dst_port;
    logic [7:0]           tcp_flags;
    logic [31:0]          seq;
    logic [IP_LEN_W-1:0]  payload_len;
  } header_rec_t;

  // End record at tlast, one per packet
  typedef struct packed {
    logic [PKT_NUM_W-1:0] pkt_num;
    logic                 mac_error;
    logic                 truncated;
  } end_rec_t;

  // Packet descriptor from the flow manager to the matcher
  typedef struct packed {
    logic [PKT_NUM_W-1:0]  pkt_num;
    logic [GEN_W-1:0]      gen;
    logic                  inspect;
    parse_flags_t          parse_flags;
    flow_flags_t           flow_flags;
    logic                  has_context;
    logic [CACHE_ID_W-1:0] entry;
    logic                  carry;
    logic                  advance;
  } flow_desc_t;

  // Context tail held in the cache
  typedef struct packed {
    logic [GEN_W-1:0]        vec_gen;
    logic [HIT_VEC_W-1:0]    hit_vec;
    logic [TAIL_LEN_W-1:0]   tail_len;
    logic [TAIL_BYTES*8-1:0] tail;
  } tail_rec_t;

  // Entry release at packet end, with the new tail when the packet commits
  typedef struct packed {
    logic                  write;
    logic [CACHE_ID_W-1:0] entry;
    tail_rec_t             tail;
  } tail_write_t;

  // Packet end marker carried by the event streams
  typedef struct packed {
    logic [PKT_NUM_W-1:0] pkt_num;
    logic [GEN_W-1:0]     gen;
    parse_flags_t         parse_flags;
    flow_flags_t          flow_flags;
    logic                 mac_error;
    logic                 truncated;
  } pkt_end_t;

  // End-position bounds of a string or a rule slot
  typedef struct packed {
    logic [POS_W-1:0] hi;
    logic [POS_W-1:0] lo;
  } window_t;

  // Rule list of a string
  typedef struct packed {
    logic [LIST_COUNT_W-1:0] count;
    logic [RULE_LIST_W-1:0]  pointer;
  } list_ref_t;

  // String event at an end position, with the string's rule list
  typedef struct packed {
    logic [STRING_ID_W-1:0] string_id;
    logic [POS_W-1:0]       end_pos;
    list_ref_t              list;
  } string_event_t;

  // Confirmed event with the bounds of its signature entry
  typedef struct packed {
    string_event_t event_data;
    window_t       bounds;
  } confirmed_event_t;

  // Short-string events of one beat, or an end marker
  typedef struct packed {
    logic                                      is_end;
    logic                                      bank;
    pkt_end_t                                  pkt_end;
    logic [SHORT_EVENTS_PER_BEAT-1:0]          valid;
    string_event_t [SHORT_EVENTS_PER_BEAT-1:0] events;
  } short_beat_t;

  // Bloom candidate
  typedef struct packed {
    logic [PKT_NUM_W-1:0]      pkt_num;
    logic [GEN_W-1:0]          gen;
    logic [1:0]                bloom_class;
    logic signed [START_W-1:0] start_pos;
    logic [STRING_LEN_W-1:0]   valid_bytes;
    logic [MAX_STRING*8-1:0]   bytes;
  } candidate_t;

  // Candidates of one cycle, or an end marker
  typedef struct packed {
    logic                   is_end;
    logic [PKT_NUM_W-1:0]   pkt_num;
    logic [LANES-1:0]       valid;
    candidate_t [LANES-1:0] candidates;
  } candidate_beat_t;

  // Confirmed events of one cycle, or an end marker
  typedef struct packed {
    logic                                            is_end;
    logic                                            bank;
    logic [PKT_NUM_W-1:0]                            pkt_num;
    logic [VERIFIED_EVENTS_PER_BEAT-1:0]             valid;
    confirmed_event_t [VERIFIED_EVENTS_PER_BEAT-1:0] events;
  } verified_beat_t;

  // Verdict on the last egress beat
  typedef struct packed {
    logic [2:0]                   reserved;
    logic                         gen_bit;
    logic                         context_error;
    logic                         retransmission;
    logic                         gap;
    logic                         new_flow;
    logic                         mac_error;
    logic                         truncated;
    logic                         length_error;
    logic                         fragment;
    logic                         unsupported;
    logic                         not_inspected;
    logic                         overflow;
    logic [VERDICT_RULE_ID_W-1:0] rule_id2;
    logic [VERDICT_RULE_ID_W-1:0] rule_id1;
    logic [VERDICT_RULE_ID_W-1:0] rule_id0;
    logic [RULE_COUNT_W-1:0]      rule_count;
  } verdict_t;

  // Match record on the match stream
  localparam int MATCH_W = 32;
  typedef struct packed {
    logic [3:0]                   reserved;
    logic [VERDICT_RULE_ID_W-1:0] rule_id;
    logic [PKT_NUM_W-1:0]         pkt_num;
  } match_rec_t;

  // Generation state broadcast by control
  typedef struct packed {
    logic             valid;
    logic [GEN_W-1:0] number;
  } gen_state_t;

endpackage
