// Flow context manager types

package thr_flow_pkg;

  import thr_pkg::*;

  // Sizes
  localparam int PIN_W = CREDIT_W + 1;
  localparam int RESOLVE_DEPTH = PKTS_IN_FLIGHT;
  localparam int WB_TAGS = 32;
  localparam int WB_TAG_W = $clog2(WB_TAGS);
  localparam int WB_DATA_DEPTH = 2;
  localparam int BEAT_W = $clog2(CTX_BEATS);
  localparam int SEQ_W = 32;
  localparam int TAIL_LO_BYTES = 32;
  localparam int TAIL_HI_BYTES = TAIL_BYTES - TAIL_LO_BYTES;

  // Cache entry states
  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_WAIT_WB,
    ENTRY_FILL,
    ENTRY_VALID
  } entry_state_e;

  // Next unpinned entry that lookup can evict
  typedef struct packed {
    logic                    found;
    logic [CACHE_ID_W-1:0]   entry;
    logic                    dirty;
    logic [FLOW_INDEX_W-1:0] index;
  } victim_t;

  // Flow key, split as the arrays hold it
  typedef struct packed {
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
  } key_addr_t;

  typedef struct packed {
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [7:0]  protocol;
    logic        ipv6;
  } key_rest_t;

  typedef struct packed {
    key_addr_t addr;
    key_rest_t rest;
  } flow_key_t;

  // Sequence state of an entry
  typedef struct packed {
    logic             mark;
    logic             valid;
    logic [SEQ_W-1:0] next;
  } seq_state_t;

  // Tail record without its bytes
  typedef struct packed {
    logic [GEN_W-1:0]      vec_gen;
    logic [HIT_VEC_W-1:0]  hit_vec;
    logic [TAIL_LEN_W-1:0] tail_len;
  } tail_meta_t;

  // Packet as lookup and resolve carry it
  typedef struct packed {
    logic [PKT_NUM_W-1:0] pkt_num;
    logic [GEN_W-1:0]     gen;
    logic                 inspect;
    parse_flags_t         parse_flags;
    logic                 has_context;
    flow_key_t            key;
    logic [SEQ_W-1:0]     seq;
    logic [SEQ_W-1:0]     seq_end;
    logic [SEQ_W-1:0]     next_after;
    logic                 empty;
    logic                 syn;
    logic                 rst;
  } flow_pkt_t;

  // Packet leaving lookup
  typedef struct packed {
    flow_pkt_t             pkt;
    logic [CACHE_ID_W-1:0] entry;
  } resolve_pkt_t;

  // Sequence table rows
  typedef enum logic [2:0] {
    ROW_READ_ERROR,
    ROW_NEW,
    ROW_RST,
    ROW_IN_ORDER,
    ROW_GAP,
    ROW_EMPTY_OLD,
    ROW_RETRANSMIT,
    ROW_OVERLAP
  } row_e;

  // Context array write at commit
  typedef struct packed {
    logic [CACHE_ID_W-1:0] entry;
    logic                  write_key;
    flow_key_t             key;
    seq_state_t            seq;
  } ctx_write_t;

  // Context read queued by fill
  typedef struct packed {
    logic [CACHE_ID_W-1:0]   entry;
    logic [FLOW_INDEX_W-1:0] index;
  } read_req_t;

  // Context read beat buffered by fill
  typedef struct packed {
    logic [CTX_ID_W-1:0]   id;
    logic [CTX_DATA_W-1:0] data;
    logic                  error;
    logic                  last;
  } r_beat_t;

  // Context image of a write-back
  typedef struct packed {
    logic [FLOW_INDEX_W-1:0] index;
    logic [CTX_BYTES*8-1:0]  image;
  } wb_image_t;

endpackage
