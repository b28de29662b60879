// Rule-list walker

module thr_correlator_walker
  import thr_pkg::*;
  import thr_correlator_pkg::*;
#(
    localparam int REF_DEPTH   = 2 * STRINGS,
    localparam int REF_ADDR_W  = $clog2(REF_DEPTH),
    localparam int LIST_ADDR_W = LIST_ROW_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                        i_event_valid,
    output logic                        o_event_ready,
    input  walk_event_t [EXPANDERS-1:0] i_event,

    input  logic                        i_issue_ok,
    output list_read_t [LIST_BANKS-1:0] o_lane,
    output list_word_t [LIST_BANKS-1:0] o_lane_word,

    input  logic                         i_ref_write,
    input  logic                         i_ref_read,
    input  logic       [ REF_ADDR_W-1:0] i_ref_addr,
    input  list_ref_t                    i_ref_data,
    output list_ref_t                    o_ref_data,
    input  logic                         i_list_write,
    input  logic                         i_list_read,
    input  logic       [LIST_BANK_W-1:0] i_list_bank,
    input  logic       [LIST_ADDR_W-1:0] i_list_addr,
    input  list_word_t                   i_list_data,
    output list_word_t [ LIST_BANKS-1:0] o_list_data
);

  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int JOB_DEPTH = 4;
  localparam int JOB_COUNT_W = $clog2(JOB_DEPTH + 1);

  logic                                            queue_ready_all;
  logic        [ EXPANDERS-1:0]                    queue_ready;
  logic        [ EXPANDERS-1:0]                    queue_valid;
  walk_event_t [ EXPANDERS-1:0]                    queue_head;
  logic        [ EXPANDERS-1:0]                    lookup;
  logic        [ EXPANDERS-1:0][   REF_ADDR_W-1:0] ref_addr;
  list_ref_t   [ EXPANDERS-1:0]                    ref_data;
  logic        [ EXPANDERS-1:0]                    e1_valid_r;
  walk_event_t [ EXPANDERS-1:0]                    e1_event_r;
  logic        [ EXPANDERS-1:0][QUEUE_COUNT_W-1:0] queue_count;
  logic        [ EXPANDERS-1:0]                    job_ready;
  logic        [ EXPANDERS-1:0]                    job_push;
  job_t        [ EXPANDERS-1:0]                    job_in;
  logic        [ EXPANDERS-1:0]                    job_valid;
  job_t        [ EXPANDERS-1:0]                    job_head;
  logic        [ EXPANDERS-1:0]                    job_pop;
  logic        [ EXPANDERS-1:0][  JOB_COUNT_W-1:0] job_count;

  logic        [ EXPANDERS-1:0][ LIST_COUNT_W-1:0] offset_r;
  logic        [ EXPANDERS-1:0][ LIST_COUNT_W-1:0] offset_nxt;
  logic        [ EXPANDERS-1:0][ LIST_COUNT_W-1:0] remaining;
  logic                                            first_r;
  list_read_t  [LIST_BANKS-1:0]                    issue;
  list_read_t  [LIST_BANKS-1:0]                    lane_r;
  list_word_t  [LIST_BANKS-1:0]                    list_rdata;

  // Event queues, one slot of the bundle per expander
  assign queue_ready_all = &queue_ready;
  assign o_event_ready   = queue_ready_all;

  for (genvar k = 0; k < EXPANDERS; k++) begin : g_expander
    thr_fifo #(
        .DEPTH(QUEUE_DEPTH),
        .WIDTH($bits(walk_event_t))
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_event_valid && queue_ready_all && (i_event[k].valid || i_event[k].marker)),
        .o_ready(queue_ready[k]),
        .i_data (i_event[k]),
        .o_valid(queue_valid[k]),
        .i_ready(lookup[k]),
        .o_data (queue_head[k]),
        .o_count(queue_count[k])
    );

    // Look up the list of the event's string
    assign lookup[k] = queue_valid[k] && !(k == 0 && i_ref_read)
                    && job_count[k] + JOB_COUNT_W'(e1_valid_r[k]) < JOB_COUNT_W'(JOB_DEPTH);
    assign ref_addr[k] = (k == 0 && i_ref_read) ? i_ref_addr
        : queue_head[k].bank
        ? REF_ADDR_W'(queue_head[k].event_data.string_id) + REF_ADDR_W'(STRINGS)
        : REF_ADDR_W'(queue_head[k].event_data.string_id);

    thr_ram_1r1w #(
        .DEPTH(REF_DEPTH),
        .WIDTH($bits(list_ref_t))
    ) u_refs (
        .i_clk  (i_clk),
        .i_write(i_ref_write),
        .i_waddr(i_ref_addr),
        .i_wdata(i_ref_data),
        .i_read (lookup[k] || (k == 0 && i_ref_read)),
        .i_raddr(ref_addr[k]),
        .o_rdata(ref_data[k])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        e1_valid_r[k] <= 1'b0;
      end else begin
        e1_valid_r[k] <= lookup[k];
      end
    end

    always_ff @(posedge i_clk) begin
      if (lookup[k]) begin
        e1_event_r[k] <= queue_head[k];
      end
    end

    // Queue the walk of the list
    assign job_push[k] = e1_valid_r[k];
    always_comb begin
      job_in[k].marker  = e1_event_r[k].marker;
      job_in[k].bank    = e1_event_r[k].bank;
      job_in[k].count   = e1_event_r[k].valid ? ref_data[k].count : '0;
      job_in[k].pointer = ref_data[k].pointer;
      job_in[k].end_pos = e1_event_r[k].event_data.end_pos;
    end

    thr_fifo #(
        .DEPTH(JOB_DEPTH),
        .WIDTH($bits(job_t))
    ) u_jobs (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(job_push[k]),
        .o_ready(job_ready[k]),
        .i_data (job_in[k]),
        .o_valid(job_valid[k]),
        .i_ready(job_pop[k]),
        .o_data (job_head[k]),
        .o_count(job_count[k])
    );

    assign remaining[k] = job_head[k].count - offset_r[k];
  end

  assign o_ref_data = ref_data[0];

  logic unused_levels;
  assign unused_levels = ^{queue_count, job_ready};

  // Give each bank to one word, expanders in turn, words of a list in order
  always_comb begin
    logic [ LIST_BANKS-1:0] taken;
    logic                   all_markers;
    logic                   blocked;
    logic [RULE_LIST_W-1:0] address;
    int                     k;
    taken       = '0;
    blocked     = 1'b0;
    address     = '0;
    k           = 0;
    issue       = '0;
    offset_nxt  = offset_r;
    job_pop     = '0;

    all_markers = 1'b0;

    if (i_issue_ok && !i_list_read) begin
      for (int step = 0; step < EXPANDERS; step++) begin
        k       = first_r ? EXPANDERS - 1 - step : step;
        blocked = !job_valid[k];
        for (int word = 0; word < LIST_BANKS; word++) begin
          address = job_head[k].pointer + RULE_LIST_W'(offset_r[k]) + RULE_LIST_W'(word);
          if (LIST_COUNT_W'(word) >= remaining[k] || taken[address[LIST_BANK_W-1:0]]) begin
            blocked = 1'b1;
          end
          if (!blocked) begin
            taken[address[LIST_BANK_W-1:0]]         = 1'b1;
            issue[address[LIST_BANK_W-1:0]].valid   = 1'b1;
            issue[address[LIST_BANK_W-1:0]].bank    = job_head[k].bank;
            issue[address[LIST_BANK_W-1:0]].row     = address[RULE_LIST_W-1:LIST_BANK_W];
            issue[address[LIST_BANK_W-1:0]].end_pos = job_head[k].end_pos;
            offset_nxt[k]                           = offset_nxt[k] + 1'b1;
          end
        end
        if (job_valid[k] && !job_head[k].marker && offset_nxt[k] == job_head[k].count) begin
          job_pop[k]    = 1'b1;
          offset_nxt[k] = '0;
        end
      end

      // Send the packet marker down every lane with the last words of the packet
      all_markers = 1'b1;
      for (int e = 0; e < EXPANDERS; e++) begin
        if (!(job_valid[e] && job_head[e].marker && offset_nxt[e] == job_head[e].count)) begin
          all_markers = 1'b0;
        end
      end
      if (all_markers) begin
        for (int bank = 0; bank < LIST_BANKS; bank++) begin
          issue[bank].marker = 1'b1;
        end
        for (int e = 0; e < EXPANDERS; e++) begin
          job_pop[e]    = 1'b1;
          offset_nxt[e] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_r <= '0;
      first_r  <= 1'b0;
    end else begin
      offset_r <= offset_nxt;
      first_r  <= !first_r;
    end
  end

  // Read the rule-list banks
  for (genvar bank = 0; bank < LIST_BANKS; bank++) begin : g_list
    logic                   read;
    logic [LIST_ADDR_W-1:0] raddr;
    assign read  = issue[bank].valid || (i_list_read && i_list_bank == LIST_BANK_W'(bank));
    assign raddr = i_list_read ? i_list_addr : {issue[bank].bank, issue[bank].row};

    thr_ram_1r1w #(
        .DEPTH(2 * LIST_ROWS),
        .WIDTH($bits(list_word_t))
    ) u_list (
        .i_clk  (i_clk),
        .i_write(i_list_write && i_list_bank == LIST_BANK_W'(bank)),
        .i_waddr(i_list_addr),
        .i_wdata(i_list_data),
        .i_read (read),
        .i_raddr(raddr),
        .o_rdata(list_rdata[bank])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_r <= '0;
    end else begin
      lane_r <= issue;
    end
  end

  assign o_lane      = lane_r;
  assign o_lane_word = list_rdata;
  assign o_list_data = list_rdata;

  // Verible does not converge on properties that span lines, so they stay unformatted.
  // verilog_format: off
`ifndef SYNTHESIS
  int jobs_r[EXPANDERS];

  // Count lookups not yet walked, apart from the job queues
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < EXPANDERS; k++) begin
      if (!i_rst_n) begin
        jobs_r[k] <= 0;
      end else begin
        jobs_r[k] <= jobs_r[k] + int'(lookup[k]) - int'(job_pop[k] && job_valid[k]);
      end
    end
  end

  for (genvar k = 0; k < EXPANDERS; k++) begin : g_checks
    a_job_no_loss :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        jobs_r[k] == int'(e1_valid_r[k]) + int'(job_count[k]));
  end
  a_offset_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_valid[0] |-> offset_r[0] <= job_head[0].count);
`endif
  // verilog_format: on

endmodule
