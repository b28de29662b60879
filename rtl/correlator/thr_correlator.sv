// Rule correlator

module thr_correlator
  import thr_pkg::*;
  import thr_correlator_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                             i_class_valid,
    output logic                             o_class_ready,
    input  logic           [HDR_CLASSES-1:0] i_class_vec,
    input  logic                             i_short_valid,
    output logic                             o_short_ready,
    input  short_beat_t                      i_short,
    input  logic                             i_verified_valid,
    output logic                             o_verified_ready,
    input  verified_beat_t                   i_verified,

    output logic     o_verdict_valid,
    input  logic     i_verdict_ready,
    output verdict_t o_verdict,

    output logic               o_match_axis_tvalid,
    input  logic               i_match_axis_tready,
    output logic [MATCH_W-1:0] o_match_axis_tdata,
    output logic               o_match_axis_tlast,

    input  logic                          i_table_req_valid,
    input  table_req_t                    i_table_req,
    output logic                          o_table_ack,
    output logic       [TABLE_DATA_W-1:0] o_table_rdata
);

  localparam int LIST_ADDR_W = LIST_ROW_W + 1;
  localparam int RULE_ADDR_W = LOCAL_W + 1;
  localparam int EXPANDER_W = $clog2(EXPANDERS);
  localparam int BLOOM_ROTATE_W = $clog2(BLOOM_EXPANDERS);
  localparam int FILTER_RANK_W = $clog2(FILTER_PORTS + 1);
  localparam int PREFIX_LEVELS = $clog2(FILTER_PORTS);

  // Short events and end records
  logic         [SHORT_EVENTS_PER_BEAT-1:0]                 window_valid;
  short_event_t [SHORT_EVENTS_PER_BEAT-1:0]                 window;
  logic                                                     window_last;
  logic         [       SHORT_WINDOW_W-1:0]                 window_count;
  logic         [       SHORT_WINDOW_W-1:0]                 window_taken;
  logic                                                     info_valid;
  pkt_end_t                                                 info_head;
  logic                                                     info_pop;

  // Filter and drain
  logic                                                     vec_valid;
  logic                                                     vec_ready;
  pass_vec_t                                                vec_head;
  logic         [         FILTER_PORTS-1:0]                 vec_taken_r;
  logic         [         FILTER_PORTS-1:0]                 vec_taken_nxt;
  logic         [         FILTER_PORTS-1:0]                 vec_open;
  tally_t       [         FILTER_PORTS-1:0]                 open_tally      [PREFIX_LEVELS+1];
  logic         [           EXPANDER_W-1:0]                 next_short_r;
  logic         [           EXPANDER_W-1:0]                 next_short_nxt;
  logic         [       BLOOM_ROTATE_W-1:0]                 next_bloom_r;
  logic         [       BLOOM_ROTATE_W-1:0]                 next_bloom_nxt;
  logic                                                     bundle_valid;
  logic                                                     bundle_ready;
  logic                                                     bundle_close;
  walk_event_t  [            EXPANDERS-1:0]                 bundle;

  // Walker lanes and rule banks
  logic                                                     issue_ok;
  list_read_t   [           LIST_BANKS-1:0]                 lane;
  list_word_t   [           LIST_BANKS-1:0]                 lane_word;
  logic         [         RULE_COLUMNS-1:0][LIST_BANKS-1:0] entry_push;
  entry_t       [         RULE_COLUMNS-1:0][LIST_BANKS-1:0] entry;
  logic         [         RULE_COLUMNS-1:0]                 group_room;
  logic         [            SUB_BANKS-1:0]                 fire_valid;
  logic         [            SUB_BANKS-1:0]                 fire_ready;
  fire_t        [            SUB_BANKS-1:0]                 fire;
  rule_t        [            SUB_BANKS-1:0]                 rule_rdata;

  // Table access
  logic                                                     table_mine;
  logic                                                     table_pending_r;
  logic                                                     table_reading_r;
  table_req_t                                               table_req_r;
  logic                                                     op_write;
  logic                                                     op_read;
  logic                                                     is_list;
  logic                                                     is_rule;
  logic         [          LIST_BANK_W-1:0]                 list_bank;
  logic         [          LIST_ADDR_W-1:0]                 list_addr;
  list_word_t                                               list_wdata;
  list_word_t   [           LIST_BANKS-1:0]                 list_rdata;
  logic         [                SUB_W-1:0]                 rule_sub;
  logic         [          RULE_ADDR_W-1:0]                 rule_addr;
  rule_t                                                    rule_wdata;
  logic         [         TABLE_DATA_W-1:0]                 read_data;

  // Short events pick their expander by rotation, modulo a power of two
  if ((1 << EXPANDER_W) != EXPANDERS || SHORT_EVENTS_PER_BEAT > EXPANDERS) begin : g_expanders_check
    $error("EXPANDERS must be a power of two and take every short event of a transfer");
  end

  // Bloom expanders are ranked by rotation, and list words are spread over whole rows
  if ((1 << BLOOM_ROTATE_W) != BLOOM_EXPANDERS || (1 << LIST_BANK_W) != LIST_BANKS
      || LIST_ROWS * LIST_BANKS != RULE_LIST_WORDS || SUB_BANKS % RULE_COLUMNS != 0)
  begin : g_walk_check
    $error("the walker needs power-of-two expanders and banks over whole rule-list rows");
  end

  // Queue short events by lane and end records by packet
  thr_correlator_short u_short (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_short_valid (i_short_valid),
      .o_short_ready (o_short_ready),
      .i_short       (i_short),
      .o_window_valid(window_valid),
      .o_window      (window),
      .o_window_last (window_last),
      .o_window_count(window_count),
      .i_taken       (window_taken),
      .i_close       (bundle_close),
      .o_info_valid  (info_valid),
      .i_info_pop    (info_pop),
      .o_info        (info_head)
  );

  // Filter the confirmed Bloom-class events
  thr_correlator_filter u_filter (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(i_verified_valid),
      .o_beat_ready(o_verified_ready),
      .i_beat      (i_verified),
      .o_vec_valid (vec_valid),
      .i_vec_ready (vec_ready),
      .o_vec       (vec_head)
  );

  // Add two tallies, saturating. Each bit is an OR of pairs, so there is no carry chain.
  function automatic tally_t tally_add(tally_t a, tally_t b);
    tally_t             sum;
    logic   [TALLY_W:0] terms;
    for (int n = 0; n < TALLY_W; n++) begin
      terms    = '0;
      terms[0] = a[n];
      terms[1] = b[n];
      for (int i = 0; i < n; i++) begin
        terms[i+2] = a[i] && b[n-1-i];
      end
      sum[n] = |terms;
    end
    return sum;
  endfunction

  // Convert a tally to binary, each bit the OR of the exact counts that set it
  function automatic logic [FILTER_RANK_W-1:0] tally_value(tally_t tally);
    tally_t                     exact;
    tally_t                     column;
    logic   [FILTER_RANK_W-1:0] value;
    exact = tally & ~(tally >> 1);
    for (int k = 0; k < FILTER_RANK_W; k++) begin
      for (int n = 0; n < TALLY_W; n++) begin
        column[n] = exact[n] && ((n + 1) >> k) % 2 == 1;
      end
      value[k] = |column;
    end
    return value;
  endfunction

  // Mask the ports already handed out
  assign vec_open = vec_valid ? vec_head.pass & ~vec_taken_r : '0;

  // Count the open ports up to each port by parallel prefix. The vector comes straight
  // from the FIFO's RAM and decides its pop, which leaves no time for a ripple count.
  for (genvar port = 0; port < FILTER_PORTS; port++) begin : g_tally
    assign open_tally[0][port] = tally_t'(vec_open[port]);
  end

  for (genvar level = 0; level < PREFIX_LEVELS; level++) begin : g_prefix
    for (genvar port = 0; port < FILTER_PORTS; port++) begin : g_port
      if (port >= 1 << level) begin : g_add
        assign open_tally[level+1][port] = tally_add(
            open_tally[level][port], open_tally[level][port-(1<<level)]
        );
      end else begin : g_keep
        assign open_tally[level+1][port] = open_tally[level][port];
      end
    end
  end

  // Count set bits in a balanced tree of tallies
  function automatic tally_t tally_count(logic [BLOOM_EXPANDERS-1:0] bits);
    tally_t node[2*BLOOM_EXPANDERS-1];
    for (int leaf = 0; leaf < BLOOM_EXPANDERS; leaf++) begin
      node[BLOOM_EXPANDERS-1+leaf] = tally_t'(bits[leaf]);
    end
    for (int n = BLOOM_EXPANDERS - 2; n >= 0; n--) begin
      node[n] = tally_add(node[2*n+1], node[2*n+2]);
    end
    return node[0];
  endfunction

  // Hand short events to any expander, in turn, and passed Bloom-class events to the
  // Bloom expanders left free. Bloom events are rare on random payload, and the short
  // expanders alone cannot keep up with a short table of one-byte strings. Each stream
  // gives the events of the packet being drained as they come, so neither waits for the
  // other stream's end marker, and the packet closes once both ends are at the heads.
  always_comb begin
    logic          [         FILTER_PORTS-1:0]                      picked;
    logic          [            EXPANDERS-1:0]                      used;
    logic          [      BLOOM_EXPANDERS-1:0]                      free;
    logic          [           EXPANDER_W-1:0]                      distance;
    logic          [       BLOOM_ROTATE_W-1:0]                      order        [BLOOM_EXPANDERS];
    tally_t                                                         rank_tally;
    logic          [      BLOOM_EXPANDERS-1:0][BLOOM_EXPANDERS-1:0] free_place;
    tally_t                                                         free_more;
    tally_t                                                         open_total;
    logic          [         FILTER_PORTS-1:0][BLOOM_EXPANDERS-1:0] open_place;
    logic          [      BLOOM_EXPANDERS-1:0][   FILTER_PORTS-1:0] grab;
    logic          [         FILTER_PORTS-1:0]                      column;
    logic          [SHORT_EVENTS_PER_BEAT-1:0]                      short_column;
    logic          [SHORT_EVENTS_PER_BEAT-1:0][      EXPANDERS-1:0] short_place;
    string_event_t                                                  grabbed;
    short_event_t                                                   chosen;
    logic          [                TALLY_W:0]                      at_least;
    logic          [        FILTER_RANK_W-1:0]                      blooms;
    logic          [       SHORT_WINDOW_W-1:0]                      shorts;
    logic                                                           all_picked;
    bundle        = '0;
    used          = '0;
    vec_taken_nxt = vec_taken_r;
    vec_ready     = 1'b0;
    window_taken  = '0;
    bundle_close  = 1'b0;
    shorts        = window_count;

    // Give short event d to expander next_short_r + d. Every expander selects its own
    // event with an OR tree, because a write through a rotated index chains the bundle.
    for (int slot = 0; slot < EXPANDERS; slot++) begin
      distance = EXPANDER_W'(slot) - next_short_r;
      for (int index = 0; index < SHORT_EVENTS_PER_BEAT; index++) begin
        short_place[index][slot] = distance == EXPANDER_W'(index) && window_valid[index];
      end
      for (int index = 0; index < SHORT_EVENTS_PER_BEAT; index++) begin
        short_column[index] = short_place[index][slot];
      end
      used[slot] = short_column != '0;
      for (int i = 0; i < $bits(short_event_t); i++) begin
        for (int index = 0; index < SHORT_EVENTS_PER_BEAT; index++) begin
          short_column[index] = short_place[index][slot] && window[index][i];
        end
        chosen[i] = short_column != '0;
      end
      bundle[slot].valid      = used[slot];
      bundle[slot].bank       = chosen.bank;
      bundle[slot].event_data = chosen.event_data;
    end

    // Rank the open ports and the free Bloom expanders in rotation order, then give the
    // n-th free expander the n-th open port. Only ranks below BLOOM_EXPANDERS can be
    // taken, so each port keeps a one-hot place among them from the tally below it.
    for (int port = 0; port < FILTER_PORTS; port++) begin
      at_least = port == 0 ? (TALLY_W + 1)'(1) : {open_tally[PREFIX_LEVELS][port-1], 1'b1};
      for (int r = 0; r < BLOOM_EXPANDERS; r++) begin
        open_place[port][r] = vec_open[port] && at_least[r] && !at_least[r+1];
      end
    end
    open_total = open_tally[PREFIX_LEVELS][FILTER_PORTS-1];

    // Rank each free Bloom expander by the free ones ahead of it in rotation order
    for (int b = 0; b < BLOOM_EXPANDERS; b++) begin
      free[b]  = !used[SHORT_EXPANDERS+b];
      order[b] = BLOOM_ROTATE_W'(b) - next_bloom_r;
    end
    for (int b = 0; b < BLOOM_EXPANDERS; b++) begin
      logic [BLOOM_EXPANDERS-1:0] ahead;
      for (int other = 0; other < BLOOM_EXPANDERS; other++) begin
        ahead[other] = free[other] && order[other] < order[b];
      end
      rank_tally = tally_count(ahead);
      at_least   = {rank_tally, 1'b1};
      for (int r = 0; r < BLOOM_EXPANDERS; r++) begin
        free_place[b][r] = free[b] && at_least[r] && !at_least[r+1];
      end
    end
    free_more = tally_count(free);

    // Select each free expander's port, then OR the selected events bit by bit
    for (int b = 0; b < BLOOM_EXPANDERS; b++) begin
      for (int port = 0; port < FILTER_PORTS; port++) begin
        grab[b][port] = (open_place[port] & free_place[b]) != '0;
      end
      for (int i = 0; i < $bits(string_event_t); i++) begin
        for (int port = 0; port < FILTER_PORTS; port++) begin
          column[port] = grab[b][port] && vec_head.events[port][i];
        end
        grabbed[i] = column != '0;
      end
      if (grab[b] != '0) begin
        bundle[SHORT_EXPANDERS+b].valid      = 1'b1;
        bundle[SHORT_EXPANDERS+b].bank       = vec_head.bank;
        bundle[SHORT_EXPANDERS+b].event_data = grabbed;
      end
    end

    // Compare the places and the total with the free count
    for (int port = 0; port < FILTER_PORTS; port++) begin
      picked[port] = (open_place[port] & free_more[BLOOM_EXPANDERS-1:0]) != '0;
    end
    all_picked     = (open_total & ~free_more) == '0;
    blooms         = tally_value(open_total & free_more);

    next_short_nxt = next_short_r;
    next_bloom_nxt = next_bloom_r;
    if (bundle_ready) begin
      next_short_nxt = next_short_r + EXPANDER_W'(shorts);
      next_bloom_nxt = next_bloom_r + BLOOM_ROTATE_W'(blooms);
    end

    // Close the packet with these events when both streams are at their end
    if (window_last && vec_valid && vec_head.is_end && all_picked) begin
      for (int k = 0; k < EXPANDERS; k++) begin
        bundle[k].marker = 1'b1;
      end
    end

    // Hand over the bundle. Without a valid bundle no event is picked or shown, so the
    // handshake leaves out bundle_valid and its depth.
    bundle_valid = shorts != '0 || blooms != '0 || bundle[0].marker;
    if (bundle_ready) begin
      vec_taken_nxt = vec_taken_r | picked;
      window_taken  = shorts;
      bundle_close  = bundle[0].marker;
    end
    if (bundle_ready && vec_valid && (bundle[0].marker || (!vec_head.is_end && all_picked))) begin
      vec_ready     = 1'b1;
      vec_taken_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vec_taken_r  <= '0;
      next_short_r <= '0;
      next_bloom_r <= '0;
    end else begin
      vec_taken_r  <= vec_taken_nxt;
      next_short_r <= next_short_nxt;
      next_bloom_r <= next_bloom_nxt;
    end
  end

  // Walk the rule lists
  thr_correlator_walker u_walker (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_event_valid(bundle_valid),
      .o_event_ready(bundle_ready),
      .i_event      (bundle),
      .i_issue_ok   (issue_ok),
      .o_lane       (lane),
      .o_lane_word  (lane_word),
      .i_list_write (op_write && is_list),
      .i_list_read  (op_read && is_list),
      .i_list_bank  (list_bank),
      .i_list_addr  (list_addr),
      .i_list_data  (list_wdata),
      .o_list_data  (list_rdata)
  );

  assign issue_ok = &group_room;

  // Send column c of every rule-list word to the group of banks c, c + 4, ...
  always_comb begin
    entry_push = '0;
    entry      = '0;
    for (int c = 0; c < RULE_COLUMNS; c++) begin
      for (int l = 0; l < LIST_BANKS; l++) begin
        entry_push[c][l]    = lane[l].valid && lane_word[l][c].valid;
        entry[c][l].bank    = lane[l].bank;
        entry[c][l].sub     = lane_word[l][c].entry[GROUP_W-1:0];
        entry[c][l].row     = LOCAL_W'(lane_word[l][c].entry >> GROUP_W);
        entry[c][l].slot    = lane_word[l][c].slot;
        entry[c][l].end_pos = lane[l].end_pos;
      end
    end
  end

  for (genvar c = 0; c < RULE_COLUMNS; c++) begin : g_rules
    logic  [GROUP_BANKS-1:0] group_fire_valid;
    logic  [GROUP_BANKS-1:0] group_fire_ready;
    fire_t [GROUP_BANKS-1:0] group_fire;
    rule_t [GROUP_BANKS-1:0] group_rdata;

    thr_correlator_rules u_rules (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push      (entry_push[c]),
        .i_entry     (entry[c]),
        .i_marker    (lane[0].marker),
        .o_room      (group_room[c]),
        .o_fire_valid(group_fire_valid),
        .i_fire_ready(group_fire_ready),
        .o_fire      (group_fire),
        .i_rule_write(op_write && is_rule && rule_sub[1:0] == 2'(c)),
        .i_rule_read (op_read && is_rule && rule_sub[1:0] == 2'(c)),
        .i_rule_sub  (rule_sub[SUB_W-1:2]),
        .i_rule_addr (rule_addr),
        .i_rule_data (rule_wdata),
        .o_rule_data (group_rdata)
    );

    // Number the banks by entry mod SUB_BANKS
    for (genvar sub = 0; sub < GROUP_BANKS; sub++) begin : g_bank
      assign fire_valid[sub*RULE_COLUMNS+c] = group_fire_valid[sub];
      assign fire[sub*RULE_COLUMNS+c]       = group_fire[sub];
      assign rule_rdata[sub*RULE_COLUMNS+c] = group_rdata[sub];
      assign group_fire_ready[sub]          = fire_ready[sub*RULE_COLUMNS+c];
    end
  end

  // Records and verdicts
  thr_correlator_verdict u_verdict (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_fire_valid       (fire_valid),
      .o_fire_ready       (fire_ready),
      .i_fire             (fire),
      .i_class_valid      (i_class_valid),
      .o_class_ready      (o_class_ready),
      .i_class_vec        (i_class_vec),
      .i_info_valid       (info_valid),
      .o_info_pop         (info_pop),
      .i_info             (info_head),
      .o_verdict_valid    (o_verdict_valid),
      .i_verdict_ready    (i_verdict_ready),
      .o_verdict          (o_verdict),
      .o_match_axis_tvalid(o_match_axis_tvalid),
      .i_match_axis_tready(i_match_axis_tready),
      .o_match_axis_tdata (o_match_axis_tdata),
      .o_match_axis_tlast (o_match_axis_tlast)
  );

  // Latch a command for the correlator tables
  assign table_mine = i_table_req.table_id == TABLE_RULE_LIST || i_table_req.table_id == TABLE_RULE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_pending_r <= 1'b0;
      table_reading_r <= 1'b0;
    end else begin
      table_pending_r <= i_table_req_valid && table_mine;
      table_reading_r <= op_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_table_req_valid && table_mine) begin
      table_req_r <= i_table_req;
    end
  end

  // Write at once, or read in the next cycle by taking the port from traffic
  assign op_write = table_pending_r && table_req_r.write;
  assign op_read  = table_pending_r && !table_req_r.write;
  assign is_list  = table_req_r.table_id == TABLE_RULE_LIST;
  assign is_rule  = table_req_r.table_id == TABLE_RULE;

  // Place the entry in its RAMs
  always_comb begin
    list_bank = table_req_r.index[LIST_BANK_W-1:0];
    list_addr = {table_req_r.bank, table_req_r.index[RULE_LIST_W-1:LIST_BANK_W]};
    for (int c = 0; c < RULE_COLUMNS; c++) begin
      list_wdata[c].valid = table_req_r.data[16*c];
      list_wdata[c].slot  = table_req_r.data[16*c+1+:2];
      list_wdata[c].entry = table_req_r.data[16*c+3+:COLUMN_ENTRY_W];
    end

    rule_sub                = table_req_r.index[SUB_W-1:0];
    rule_addr               = {table_req_r.bank, table_req_r.index[RULE_ID_W-1:SUB_W]};
    rule_wdata.valid        = table_req_r.data[0];
    rule_wdata.mask         = table_req_r.data[1+:RULE_SLOTS];
    rule_wdata.header_class = table_req_r.data[8+:CLASS_ID_W];
    rule_wdata.rule_id      = table_req_r.data[16+:RULE_ID_W];
    for (int s = 0; s < RULE_SLOTS; s++) begin
      rule_wdata.windows[s].lo = table_req_r.data[32*(s+1)+:POS_W];
      rule_wdata.windows[s].hi = table_req_r.data[32*(s+1)+16+:POS_W];
    end
  end

  // Format the words read back
  always_comb begin
    list_word_t word;
    rule_t      rule;
    read_data = '0;
    word      = list_rdata[list_bank];
    rule      = rule_rdata[rule_sub];
    if (is_list) begin
      for (int c = 0; c < RULE_COLUMNS; c++) begin
        read_data[16*c]                   = word[c].valid;
        read_data[16*c+1+:2]              = word[c].slot;
        read_data[16*c+3+:COLUMN_ENTRY_W] = word[c].entry;
      end
    end else if (is_rule) begin
      read_data[0]             = rule.valid;
      read_data[1+:RULE_SLOTS] = rule.mask;
      read_data[8+:CLASS_ID_W] = rule.header_class;
      read_data[16+:RULE_ID_W] = rule.rule_id;
      for (int s = 0; s < RULE_SLOTS; s++) begin
        read_data[32*(s+1)+:POS_W]    = rule.windows[s].lo;
        read_data[32*(s+1)+16+:POS_W] = rule.windows[s].hi;
      end
    end
  end

  assign o_table_ack   = op_write || table_reading_r;
  assign o_table_rdata = table_reading_r ? read_data : '0;


  // Verible does not converge on properties that span lines, so they stay unformatted.
  // verilog_format: off
`ifndef SYNTHESIS
  logic [PKT_NUM_W-1:0] closed_r;
  logic [PKT_NUM_W-1:0] short_ends_r;
  logic [PKT_NUM_W-1:0] verified_ends_r;
  logic [PKT_NUM_W-1:0] last_record_r;
  match_rec_t           record;
  logic [PKT_NUM_W-1:0] newest_end_r;
  logic [PKT_NUM_W-1:0] next_open_r;
  logic                 verified_seen_r;
  logic [PKT_NUM_W-1:0] verified_end_r;
  logic [PKT_NUM_W-1:0] classes_r;
  logic                 short_push;
  logic                 short_open_r;
  logic                 short_bank_r;
  logic                 verified_open_r;
  logic                 verified_bank_r;

  assign record     = o_match_axis_tdata;
  assign short_push = i_short_valid && o_short_ready;

  // Remember whether a packet is open on each stream, and its bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      short_open_r    <= 1'b0;
      verified_open_r <= 1'b0;
    end else begin
      if (short_push) begin
        short_open_r <= !i_short.is_end;
        short_bank_r <= i_short.bank;
      end
      if (i_verified_valid && o_verified_ready) begin
        verified_open_r <= !i_verified.is_end;
        verified_bank_r <= i_verified.bank;
      end
    end
  end

  // Remember the packet of the last record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_record_r <= '0;
    end else if (o_match_axis_tvalid && i_match_axis_tready) begin
      last_record_r <= record.pkt_num;
    end
  end

  // Remember the packet of the last verified end marker
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verified_seen_r <= 1'b0;
    end else if (i_verified_valid && o_verified_ready && i_verified.is_end) begin
      verified_seen_r <= 1'b1;
      verified_end_r  <= i_verified.pkt_num;
    end
  end

  // Count packets at each boundary
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r        <= '0;
      short_ends_r    <= '0;
      verified_ends_r <= '0;
      classes_r       <= '0;
      next_open_r     <= '0;
    end else begin
      classes_r       <= classes_r + PKT_NUM_W'(i_class_valid && o_class_ready);
      closed_r        <= closed_r + PKT_NUM_W'(o_verdict_valid && i_verdict_ready);
      short_ends_r    <= short_ends_r + PKT_NUM_W'(short_push && i_short.is_end);
      if (short_push && i_short.is_end) begin
        newest_end_r <= i_short.pkt_end.pkt_num;
        next_open_r  <= i_short.pkt_end.pkt_num + 1'b1;
      end
      verified_ends_r <= verified_ends_r
          + PKT_NUM_W'(i_verified_valid && o_verified_ready && i_verified.is_end);
    end
  end

  a_short_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_short_valid && !o_short_ready |=> i_short_valid && $stable(i_short));
  a_verified_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_verified_valid && !o_verified_ready |=> i_verified_valid && $stable(i_verified));
  a_packets_in_flight : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(PKT_NUM_W'(short_ends_r - closed_r)) + 32'(short_open_r) <= PKTS_IN_FLIGHT);
  a_short_never_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_short_valid |-> o_short_ready);
  a_short_bank : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      short_push && short_open_r
      |-> (i_short.is_end ? i_short.pkt_end.gen[0] : i_short.bank) == short_bank_r);
  a_verified_bank : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_verified_valid && o_verified_ready && !i_verified.is_end && verified_open_r
      |-> i_verified.bank == verified_bank_r);
  a_verdict_after_inputs : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_verdict_valid && i_verdict_ready |-> closed_r != short_ends_r
      && closed_r != verified_ends_r && closed_r != classes_r);
  a_record_fields : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_match_axis_tvalid |-> record.reserved == '0 && 32'(record.rule_id) < RULES);
  a_records_in_packet_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_match_axis_tvalid && i_match_axis_tready
      |-> PKT_NUM_W'(record.pkt_num - last_record_r) <= PKT_NUM_W'(next_open_r - last_record_r));
  a_verified_consecutive : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_verified_valid && o_verified_ready && i_verified.is_end && verified_seen_r
      |-> i_verified.pkt_num == verified_end_r + 1'b1);
  a_short_consecutive : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      short_push && i_short.is_end && short_ends_r != '0
      |-> i_short.pkt_end.pkt_num == newest_end_r + 1'b1);
  a_table_ack_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_table_ack |=> !o_table_ack);
`endif
  // verilog_format: on

endmodule
