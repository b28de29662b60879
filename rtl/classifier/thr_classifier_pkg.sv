// Header classifier types

package thr_classifier_pkg;

  import thr_pkg::*;

  // Widest entry of the three tables, in table words
  localparam int ENTRY_WORDS = 5;
  localparam int ENTRY_W = ENTRY_WORDS * 32;
  localparam int ADDR_W = 128;
  localparam int PREFIX_W = 8;
  localparam int PORT_W = 16;
  localparam int PROTO_W = 8;
  localparam int FLAGS_W = 8;
  localparam int IPV4_PREFIX_MAX = 32;
  localparam int IPV6_PREFIX_MAX = 128;
  localparam int IPV4_MAPPED_BITS = 96;

  typedef enum logic [1:0] {
    FAMILY_ANY  = 2'd0,
    FAMILY_IPV4 = 2'd1,
    FAMILY_IPV6 = 2'd2,
    FAMILY_IP   = 2'd3
  } family_e;

  typedef struct packed {
    logic                valid;
    logic                ipv6;
    logic [PREFIX_W-1:0] prefix_len;
    logic [ADDR_W-1:0]   value;
  } addr_entry_t;

  typedef struct packed {
    logic [PORT_W-1:0] high;
    logic [PORT_W-1:0] low;
  } range_entry_t;

  // Address or range reference of a class
  typedef struct packed {
    logic                 any;
    logic                 invert;
    logic [ADDR_ID_W-1:0] index;
  } addr_ref_t;

  typedef struct packed {
    logic                  any;
    logic                  invert;
    logic [RANGE_ID_W-1:0] index;
  } range_ref_t;

  typedef struct packed {
    logic               valid;
    family_e            family;
    logic               proto_any;
    logic [PROTO_W-1:0] proto;
    addr_ref_t          src_addr;
    addr_ref_t          dst_addr;
    range_ref_t         src_range;
    range_ref_t         dst_range;
    logic [FLAGS_W-1:0] flags_value;
    logic [FLAGS_W-1:0] flags_mask;
  } class_entry_t;

  // Bits that no format defines are dropped on the way in.
  /* verilator lint_off UNUSEDSIGNAL */

  // Address entry from W0 to W4
  function automatic addr_entry_t addr_unpack(logic [ENTRY_W-1:0] words);
    addr_entry_t entry;
    entry.value      = words[127:0];
    entry.prefix_len = words[135:128];
    entry.ipv6       = words[136];
    entry.valid      = words[159];
    return entry;
  endfunction

  function automatic logic [ENTRY_W-1:0] addr_pack(addr_entry_t entry);
    logic [ENTRY_W-1:0] words;
    words          = '0;
    words[127:0]   = entry.value;
    words[135:128] = entry.prefix_len;
    words[136]     = entry.ipv6;
    words[159]     = entry.valid;
    return words;
  endfunction

  function automatic range_entry_t range_unpack(logic [ENTRY_W-1:0] words);
    range_entry_t entry;
    entry.low  = words[15:0];
    entry.high = words[31:16];
    return entry;
  endfunction

  function automatic logic [ENTRY_W-1:0] range_pack(range_entry_t entry);
    return ENTRY_W'({entry.high, entry.low});
  endfunction

  // Class entry from W0 to W3, index fields cut to the table they name
  function automatic class_entry_t class_unpack(logic [ENTRY_W-1:0] words);
    class_entry_t entry;
    entry.valid            = words[0];
    entry.family           = family_e'(words[2:1]);
    entry.proto_any        = words[3];
    entry.proto            = words[15:8];
    entry.src_addr.index   = words[32+:ADDR_ID_W];
    entry.src_addr.any     = words[40];
    entry.src_addr.invert  = words[41];
    entry.dst_addr.index   = words[48+:ADDR_ID_W];
    entry.dst_addr.any     = words[56];
    entry.dst_addr.invert  = words[57];
    entry.src_range.index  = words[64+:RANGE_ID_W];
    entry.src_range.any    = words[72];
    entry.src_range.invert = words[73];
    entry.dst_range.index  = words[80+:RANGE_ID_W];
    entry.dst_range.any    = words[88];
    entry.dst_range.invert = words[89];
    entry.flags_value      = words[103:96];
    entry.flags_mask       = words[111:104];
    return entry;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [ENTRY_W-1:0] class_pack(class_entry_t entry);
    logic [ENTRY_W-1:0] words;
    words                 = '0;
    words[0]              = entry.valid;
    words[2:1]            = entry.family;
    words[3]              = entry.proto_any;
    words[15:8]           = entry.proto;
    words[32+:ADDR_ID_W]  = entry.src_addr.index;
    words[40]             = entry.src_addr.any;
    words[41]             = entry.src_addr.invert;
    words[48+:ADDR_ID_W]  = entry.dst_addr.index;
    words[56]             = entry.dst_addr.any;
    words[57]             = entry.dst_addr.invert;
    words[64+:RANGE_ID_W] = entry.src_range.index;
    words[72]             = entry.src_range.any;
    words[73]             = entry.src_range.invert;
    words[80+:RANGE_ID_W] = entry.dst_range.index;
    words[88]             = entry.dst_range.any;
    words[89]             = entry.dst_range.invert;
    words[103:96]         = entry.flags_value;
    words[111:104]        = entry.flags_mask;
    return words;
  endfunction

  // Compared bits of an address entry, most significant first
  function automatic logic [ADDR_W-1:0] prefix_mask(logic ipv6, logic [PREFIX_W-1:0] prefix_len);
    logic [PREFIX_W-1:0] length;
    if (ipv6) begin
      length = (prefix_len > PREFIX_W'(IPV6_PREFIX_MAX)) ? PREFIX_W'(IPV6_PREFIX_MAX) : prefix_len;
    end else begin
      length = (prefix_len > PREFIX_W'(IPV4_PREFIX_MAX)) ? PREFIX_W'(IPV4_PREFIX_MAX) : prefix_len;
      length = length + PREFIX_W'(IPV4_MAPPED_BITS);
    end
    return ~({ADDR_W{1'b1}} >> length);
  endfunction

endpackage
