// Window matcher types

package thr_matcher_pkg;

  import thr_pkg::*;

  // Window geometry
  localparam int WINDOW_MAX = 16;
  localparam int SPAN_BYTES = BEAT_BYTES + WINDOW_MAX - 1;
  localparam int SPAN_W = SPAN_BYTES * 8;
  localparam int TAIL_W = TAIL_BYTES * 8;
  localparam int CAND_W = MAX_STRING * 8;
  localparam int HASH_GROUPS = 4;
  localparam int GROUP_BYTES = 4;

  // Tail windows ending at -48 to -1 are looked up again after a swap
  localparam int REBUILD_SPAN = 48;
  localparam int REBUILD_BEATS = (REBUILD_SPAN + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int REBUILD_W = (REBUILD_BEATS > 1) ? $clog2(REBUILD_BEATS) : 1;

  // Beats after a hit beat that can hold bytes of its candidate
  localparam int AHEAD_BEATS = (BEAT_BYTES + MAX_STRING - 5) / BEAT_BYTES;
  localparam int WINDOW_BEATS = AHEAD_BEATS + 1;
  localparam int WINDOW_BYTES = TAIL_BYTES + WINDOW_BEATS * BEAT_BYTES;

  // Candidate sources of one beat
  localparam int HITS_W = BLOOM_CLASSES * BEAT_BYTES;
  localparam int CAND_BITS = HITS_W + HIT_VEC_W;
  localparam int LANE_BITS = (CAND_BITS + LANES - 1) / LANES;

  // Pending tail writes
  localparam int SLOTS = 8;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int SEQ_W = SLOT_W + 2;
  localparam int RING = 1 << SEQ_W;

  // Descriptors whose tail reads run ahead of the feed stage. Four cover a
  // read latency of up to six cycles at the parser's rate of one frame every
  // two cycles.
  localparam int DESC_QUEUE = 4;
  localparam int DESC_QUEUE_W = $clog2(DESC_QUEUE);

  // Short comparator
  localparam int SHORT_W = $clog2(SHORT_ENTRIES);

  // Table command as the matcher registers it, cut to its widest entry
  localparam int TABLE_CMD_DATA_W = 96;

  // Rows or entries written from one registered copy of the table command
  localparam int SEED_COPY_ROWS = 32;
  localparam int SHORT_COPY_ENTRIES = (SHORT_ENTRIES < 16) ? SHORT_ENTRIES : 16;

  // Per-class constants
  function automatic int vec_base(int bloom_class);
    return (bloom_class == 0) ? 0 : ((bloom_class == 1) ? 3 : 10);
  endfunction

  function automatic int vec_bits(int bloom_class);
    return (bloom_class == 0) ? 3 : ((bloom_class == 1) ? 7 : 48);
  endfunction

  function automatic int vec_first_start(int bloom_class);
    return (bloom_class == 0) ? -6 : ((bloom_class == 1) ? -14 : -63);
  endfunction

  function automatic int vec_class(int bit_index);
    return (bit_index < 3) ? 0 : ((bit_index < 10) ? 1 : 2);
  endfunction

  function automatic int vec_start(int bit_index);
    int bloom_class;
    bloom_class = vec_class(bit_index);
    return vec_first_start(bloom_class) + bit_index - vec_base(bloom_class);
  endfunction

  // Class and start offset of candidate bit j of a beat
  function automatic int cand_class(int j);
    return (j < HITS_W) ? j / BEAT_BYTES : vec_class(j - HITS_W);
  endfunction

  function automatic int cand_start(int j);
    return (j < HITS_W) ? j % BEAT_BYTES - window_bytes(j / BEAT_BYTES) + 1 : vec_start(j - HITS_W);
  endfunction

  // Table command held by the matcher
  typedef struct packed {
    logic                        write;
    logic                        bank;
    logic [TABLE_ID_W-1:0]       table_id;
    logic [TABLE_INDEX_W-1:0]    index;
    logic [TABLE_CMD_DATA_W-1:0] data;
  } table_cmd_t;

  // Packet state that travels with every beat
  typedef struct packed {
    logic [PKT_NUM_W-1:0]      pkt_num;
    logic [GEN_W-1:0]          gen;
    parse_flags_t              parse_flags;
    flow_flags_t               flow_flags;
    logic                      first;
    logic                      payload_first;
    logic                      rebuild_beat;
    logic                      last;
    logic                      mac_error;
    logic                      truncated;
    logic signed [START_W-1:0] base;
    logic [COUNT_W-1:0]        count;
    logic [TAIL_LEN_W-1:0]     tail_len;
    logic                      carry;
    logic                      rebuild;
    logic                      vec_from_slot;
    logic [SEQ_W-1:0]          vec_seq;
    logic [HIT_VEC_W-1:0]      vec;
    logic                      alloc;
    logic [SEQ_W-1:0]          alloc_seq;
  } beat_meta_t;

  // Tail restored for the next packet
  typedef struct packed {
    logic [PKT_NUM_W-1:0]  pkt_num;
    logic [GEN_W-1:0]      gen;
    parse_flags_t          parse_flags;
    flow_flags_t           flow_flags;
    logic                  has_context;
    logic [CACHE_ID_W-1:0] entry;
    logic                  carry;
    logic                  advance;
    logic                  rebuild;
    logic [TAIL_LEN_W-1:0] tail_len;
    logic [TAIL_W-1:0]     tail;
    logic                  vec_from_slot;
    logic [SEQ_W-1:0]      vec_seq;
    logic [HIT_VEC_W-1:0]  vec;
  } restored_t;

  // Slot claimed at the end of every packet with a context
  typedef struct packed {
    logic                  write;
    logic [CACHE_ID_W-1:0] entry;
    logic [GEN_W-1:0]      gen;
    logic [TAIL_LEN_W-1:0] tail_len;
    logic [TAIL_W-1:0]     tail;
  } slot_t;

  // Beat leaving the feed stage
  typedef struct packed {
    beat_meta_t                               meta;
    logic [SPAN_W-1:0]                        span;
    logic [BLOOM_CLASSES-1:0][BEAT_BYTES-1:0] end_valid;
    logic [SHORT_MAX_LEN-1:0][BEAT_BYTES-1:0] short_valid;
  } work_beat_t;

  // Beat leaving the hash stages
  typedef struct packed {
    beat_meta_t                                                                   meta;
    logic [DATA_W-1:0]                                                            data;
    logic [BLOOM_CLASSES-1:0][BEAT_BYTES-1:0]                                     end_valid;
    logic [BLOOM_CLASSES-1:0][BLOOM_HASHES-1:0][BEAT_BYTES-1:0][BLOOM_HASH_W-1:0] hash;
  } hash_beat_t;

  // Beat with its Bloom hits
  typedef struct packed {
    beat_meta_t                               meta;
    logic [DATA_W-1:0]                        data;
    logic [BLOOM_CLASSES-1:0][BEAT_BYTES-1:0] hits;
  } hit_beat_t;

  // Beat handed to the candidate builder
  typedef struct packed {
    logic [PKT_NUM_W-1:0]      pkt_num;
    logic [GEN_W-1:0]          gen;
    logic                      payload_first;
    logic                      last;
    logic signed [START_W-1:0] base;
    logic [COUNT_W-1:0]        count;
    logic [DATA_W-1:0]         data;
    logic [CAND_BITS-1:0]      cands;
  } build_beat_t;

endpackage
