// Verifier types

package thr_verifier_pkg;

  import thr_pkg::*;

  // Chains and hashing
  localparam int CHAIN_BUCKETS = 8;
  localparam int STEP_W = $clog2(CHAIN_BUCKETS);
  localparam int VERIFY_HASHES = 2;
  localparam int GROUP_BYTES = 4;
  localparam int HASH_GROUPS = 7;
  localparam int WINDOW_MAX = 16;
  localparam int SLOT_W = $clog2(BUCKET_ENTRIES);
  localparam int BANKS = 2;

  // Signature entry head
  localparam int ID_FIELD_W = STRING_ID_W;
  localparam int ENTRY_HEAD_W = 1 + STRING_LEN_W + ID_FIELD_W + RULE_LIST_W + LIST_COUNT_W
      + 2 * POS_W;
  localparam int COMPARE_GROUPS = MAX_STRING / 8;

  // Table words of a signature entry's rule list and bounds
  localparam int SIG_LIST_WORD = 17;
  localparam int SIG_BOUNDS_WORD = 18;

  // Widest signature-store RAM behind one registered copy of its access
  localparam int SLICE_W = 256;

  // Queues
  localparam int QUEUE_DEPTH = 64;
  localparam int ORDER_DEPTH = 32;
  localparam int RESULT_DEPTH = 8;
  localparam int RESULT_COUNT_W = $clog2(RESULT_DEPTH + 1);

  // Per-class constants
  function automatic int group_base(int bloom_class);
    return (bloom_class == 0) ? 0 : ((bloom_class == 1) ? 1 : 3);
  endfunction

  function automatic int kept_bytes(int bloom_class);
    return (bloom_class == 0) ? 7 : ((bloom_class == 1) ? 15 : MAX_STRING);
  endfunction

  function automatic int shortest_string(int bloom_class);
    return window_bytes(bloom_class);
  endfunction

  function automatic int longest_string(int bloom_class);
    return (bloom_class == BLOOM_CLASSES - 1) ? MAX_STRING : 2 * window_bytes(bloom_class) - 1;
  endfunction

  function automatic int entry_width(int bloom_class);
    return ENTRY_HEAD_W + 8 * kept_bytes(bloom_class);
  endfunction

  // Seed rows of hashes 0 and 1 in both banks, cut to the bucket width
  typedef logic [BANKS-1:0][VERIFY_HASHES-1:0][H3_ROWS_PER_HASH-1:0][BUCKET_W-1:0] seed_set_t;

  // Head of a signature entry
  typedef struct packed {
    window_t                 bounds;
    list_ref_t               list;
    logic [ID_FIELD_W-1:0]   string_id;
    logic [STRING_LEN_W-1:0] length;
    logic                    valid;
  } entry_head_t;

  // Load only entries inside their class's ID and length ranges
  function automatic logic entry_loads(logic [1:0] bloom_class, logic [ID_FIELD_W-1:0] string_id,
                                       logic [STRING_LEN_W-1:0] length);
    logic loads;
    loads = 1'b0;
    for (int c = 0; c < BLOOM_CLASSES; c++) begin
      if (bloom_class == 2'(c)) begin
        loads = 32'(string_id) >= 32'(c * CLASS_STRINGS)
             && 32'(string_id) < 32'((c + 1) * CLASS_STRINGS)
             && 32'(length) >= 32'(shortest_string(c)) && 32'(length) <= 32'(longest_string(c));
      end
    end
    return loads;
  endfunction

  // Bucket link
  typedef struct packed {
    logic                valid;
    logic [BUCKET_W-1:0] next;
  } link_t;

  // Candidate fields a lane uses
  typedef struct packed {
    logic                      bank;
    logic [1:0]                bloom_class;
    logic signed [START_W-1:0] start_pos;
    logic [STRING_LEN_W-1:0]   valid_bytes;
    logic [MAX_STRING*8-1:0]   bytes;
  } lane_cand_t;

  // Verifier table kinds
  typedef enum logic [1:0] {
    KIND_DISP = 2'd0,
    KIND_SIG  = 2'd1,
    KIND_LINK = 2'd2
  } table_kind_e;

  // Table command as the lanes see it
  typedef struct packed {
    logic                    write;
    logic                    read;
    table_kind_e             kind;
    logic [1:0]              bloom_class;
    logic                    bank;
    logic [BUCKET_W-1:0]     bucket;
    logic [SLOT_W-1:0]       slot;
    entry_head_t             head;
    logic [MAX_STRING*8-1:0] bytes;
    link_t                   link;
    logic [BUCKET_W-1:0]     disp;
  } lane_table_t;

  // Events of one bucket read
  typedef struct packed {
    logic                                  last;
    logic [BUCKET_ENTRIES-1:0]             valid;
    confirmed_event_t [BUCKET_ENTRIES-1:0] events;
  } lane_result_t;

  // Dispatched beat awaiting its results
  typedef struct packed {
    logic                 is_end;
    logic                 bank;
    logic [PKT_NUM_W-1:0] pkt_num;
    logic [LANES-1:0]     lanes;
  } order_t;

endpackage
