// Rule correlator types

package thr_correlator_pkg;

  import thr_pkg::*;

  // Walker geometry, sized for the short events of a transfer. Short expanders come
  // first. Short events can go to any expander, Bloom-class events to Bloom expanders.
  localparam int SHORT_EXPANDERS = SMALL_BUILD ? 4 : 8;
  localparam int BLOOM_EXPANDERS = SMALL_BUILD ? 4 : 8;
  localparam int EXPANDERS = SHORT_EXPANDERS + BLOOM_EXPANDERS;
  localparam int LIST_BANKS = SMALL_BUILD ? 16 : 32;
  localparam int LIST_BANK_W = $clog2(LIST_BANKS);
  localparam int LIST_ROWS = RULE_LIST_WORDS / LIST_BANKS;
  localparam int LIST_ROW_W = RULE_LIST_W - LIST_BANK_W;
  localparam int COLUMN_ENTRY_W = RULE_ID_W - 2;

  // Scoreboard geometry, entry mod SUB_BANKS picks the bank, and column c of a rule-list
  // word feeds the group of banks c, c + 4, and so on. A bank takes one update a cycle.
  // The large build has 64, so that a placed one-byte short table loads no bank past
  // about half of that.
  localparam int SUB_BANKS = SMALL_BUILD ? 32 : 64;
  localparam int SUB_W = $clog2(SUB_BANKS);
  localparam int GROUP_BANKS = SUB_BANKS / RULE_COLUMNS;
  localparam int GROUP_W = $clog2(GROUP_BANKS);
  localparam int LOCAL_W = RULE_ID_W - SUB_W;
  localparam int LOCAL_RULES = RULES / SUB_BANKS;

  // Bloom-class strings seen by the filter
  localparam int BLOOM_STRINGS = BLOOM_CLASSES * CLASS_STRINGS;
  localparam int BLOOM_ID_W = $clog2(BLOOM_STRINGS);
  localparam int FILTER_PORTS = VERIFIED_EVENTS_PER_BEAT;

  // Count of open filter ports in thermometer code, bit n set when the count exceeds n.
  // It saturates one above the Bloom expanders, which is all the drain needs to tell.
  localparam int TALLY_W = BLOOM_EXPANDERS + 1;
  typedef logic [TALLY_W-1:0] tally_t;

  // Rule-list column, naming an entry of the rule table
  typedef struct packed {
    logic [COLUMN_ENTRY_W-1:0] entry;
    logic [1:0]                slot;
    logic                      valid;
  } column_t;

  typedef column_t [RULE_COLUMNS-1:0] list_word_t;

  // Rule-table entry and the rule ID it reports
  typedef struct packed {
    logic [RULE_ID_W-1:0]     rule_id;
    window_t [RULE_SLOTS-1:0] windows;
    logic [CLASS_ID_W-1:0]    header_class;
    logic [RULE_SLOTS-1:0]    mask;
    logic                     valid;
  } rule_t;

  // Scoreboard word
  typedef struct packed {
    logic                  fired;
    logic [RULE_SLOTS-1:0] slots;
  } score_t;

  // Short events a packet can carry, one per short string
  localparam int SHORT_PACKET_EVENTS = SHORT_ENTRIES;
  localparam int SHORT_COUNT_W = $clog2(SHORT_PACKET_EVENTS + 1);
  localparam int SHORT_WINDOW_W = $clog2(SHORT_EVENTS_PER_BEAT + 1);

  // Filter output, the events that passed in one beat or an end marker
  typedef struct packed {
    logic                             is_end;
    logic                             bank;
    logic [FILTER_PORTS-1:0]          pass;
    string_event_t [FILTER_PORTS-1:0] events;
  } pass_vec_t;

  // Short event as queued, with the bank of its packet
  typedef struct packed {
    logic          bank;
    string_event_t event_data;
  } short_event_t;

  // Event for an expander, optionally followed by the packet marker
  typedef struct packed {
    logic          marker;
    logic          valid;
    logic          bank;
    string_event_t event_data;
  } walk_event_t;

  // Rule-list walk of one event
  typedef struct packed {
    logic             marker;
    logic             bank;
    list_ref_t        list;
    logic [POS_W-1:0] end_pos;
  } job_t;

  // Rule-list read on one bank
  typedef struct packed {
    logic                  valid;
    logic                  marker;
    logic                  bank;
    logic [LIST_ROW_W-1:0] row;
    logic [POS_W-1:0]      end_pos;
  } list_read_t;

  // Scoreboard update for one (entry, slot) pair
  typedef struct packed {
    logic               bank;
    logic [GROUP_W-1:0] sub;
    logic [LOCAL_W-1:0] row;
    logic [1:0]         slot;
    logic [POS_W-1:0]   end_pos;
  } entry_t;

  // Update queued on a lane, tagged with its packet. A bank moves to the next tag once
  // it has taken every entry the walker gave it for the packet.
  localparam int PACKET_COUNTS = SMALL_BUILD ? 8 : 16;
  localparam int PACKET_TAG_W = $clog2(PACKET_COUNTS) + 1;

  typedef struct packed {
    logic [PACKET_TAG_W-1:0] tag;
    entry_t                  update;
  } lane_entry_t;

  // Completed rule, the packet marker, or the rule then the marker
  typedef struct packed {
    logic                  marker;
    logic                  valid;
    logic [RULE_ID_W-1:0]  rule;
    logic [CLASS_ID_W-1:0] header_class;
  } fire_t;

endpackage
