// Rule-list walker

module thr_correlator_walker
  import thr_pkg::*;
  import thr_correlator_pkg::*;
#(
    localparam int LIST_ADDR_W = LIST_ROW_W + 1,
    localparam int EXPANDER_W  = $clog2(EXPANDERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                        i_event_valid,
    output logic                        o_event_ready,
    input  walk_event_t [EXPANDERS-1:0] i_event,

    input  logic                        i_issue_ok,
    output list_read_t [LIST_BANKS-1:0] o_lane,
    output list_word_t [LIST_BANKS-1:0] o_lane_word,

    input  logic                         i_list_write,
    input  logic                         i_list_read,
    input  logic       [LIST_BANK_W-1:0] i_list_bank,
    input  logic       [LIST_ADDR_W-1:0] i_list_addr,
    input  list_word_t                   i_list_data,
    output list_word_t [ LIST_BANKS-1:0] o_list_data
);

  localparam int JOB_DEPTH = 8;
  localparam int JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam int RUN_W = LIST_BANK_W + 1;

  logic                                          job_ready_all;
  logic       [ EXPANDERS-1:0]                   job_ready;
  logic       [ EXPANDERS-1:0]                   job_push;
  job_t       [ EXPANDERS-1:0]                   job_in;
  logic       [ EXPANDERS-1:0]                   job_valid;
  job_t       [ EXPANDERS-1:0]                   job_head;
  logic       [ EXPANDERS-1:0]                   job_pop;
  logic       [ EXPANDERS-1:0][ JOB_COUNT_W-1:0] job_count;

  logic       [ EXPANDERS-1:0]                   started_r;
  logic       [ EXPANDERS-1:0]                   started_nxt;
  logic       [ EXPANDERS-1:0][ LIST_BANK_W-1:0] next_bank_r;
  logic       [ EXPANDERS-1:0][ LIST_BANK_W-1:0] next_bank_nxt;
  logic       [ EXPANDERS-1:0][  LIST_ROW_W-1:0] next_row_r;
  logic       [ EXPANDERS-1:0][  LIST_ROW_W-1:0] next_row_nxt;
  logic       [ EXPANDERS-1:0][LIST_COUNT_W-1:0] left_r;
  logic       [ EXPANDERS-1:0][LIST_COUNT_W-1:0] left_nxt;
  logic       [ EXPANDERS-1:0][ LIST_BANK_W-1:0] walk_bank;
  logic       [ EXPANDERS-1:0][  LIST_ROW_W-1:0] walk_row;
  logic       [ EXPANDERS-1:0][LIST_COUNT_W-1:0] walk_left;
  logic       [ EXPANDERS-1:0][       RUN_W-1:0] run;
  logic       [ EXPANDERS-1:0][  LIST_BANKS-1:0] request;
  logic       [LIST_BANKS-1:0][   EXPANDERS-1:0] requesters;
  logic       [ EXPANDERS-1:0][   EXPANDERS-1:0] higher;
  logic       [ EXPANDERS-1:0][  LIST_BANKS-1:0] grant;
  logic       [ EXPANDERS-1:0][       RUN_W-1:0] granted;
  logic       [ EXPANDERS-1:0]                   job_done;
  logic       [ EXPANDERS-1:0]                   marker_done;
  logic       [ EXPANDERS-1:0]                   run_clear;
  logic       [ EXPANDERS-1:0]                   run_open;
  logic       [EXPANDER_W-1:0]                   first_r;
  logic                                          issue_run;
  logic                                          all_markers;
  logic                                          direct_marker;
  list_read_t [LIST_BANKS-1:0]                   issue;
  list_read_t [LIST_BANKS-1:0]                   issue_r;
  list_read_t [LIST_BANKS-1:0]                   lane_r;
  list_word_t [LIST_BANKS-1:0]                   list_rdata;

  // Take a bundle when every expander has room for its slot
  assign job_ready_all = &job_ready;
  assign o_event_ready = job_ready_all;

  for (genvar k = 0; k < EXPANDERS; k++) begin : g_expander

    // Queue the walk of the event's list, empty for a marker alone
    assign job_push[k] = i_event_valid && job_ready_all && (i_event[k].valid || i_event[k].marker);

    always_comb begin
      job_in[k].marker       = i_event[k].marker;
      job_in[k].bank         = i_event[k].bank;
      job_in[k].list.pointer = i_event[k].event_data.list.pointer;
      job_in[k].list.count   = i_event[k].valid ? i_event[k].event_data.list.count : '0;
      job_in[k].end_pos      = i_event[k].event_data.end_pos;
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

    // Continue the job at the head, or start it from its pointer and count
    assign walk_bank[k] = started_r[k] ? next_bank_r[k] : job_head[k].list.pointer[LIST_BANK_W-1:0];
    assign walk_row[k] = started_r[k]
        ? next_row_r[k] : job_head[k].list.pointer[RULE_LIST_W-1:LIST_BANK_W];
    assign walk_left[k] = started_r[k] ? left_r[k] : job_head[k].list.count;

    // Request the next words of the list, one bank each, wrapping into the next row
    always_comb begin
      run[k] = walk_left[k] >= LIST_COUNT_W'(LIST_BANKS) ? RUN_W'(LIST_BANKS) : RUN_W'(walk_left[k]);
      request[k] = '0;
      for (int bank = 0; bank < LIST_BANKS; bank++) begin
        logic [LIST_BANK_W-1:0] distance;
        distance = LIST_BANK_W'(bank) - walk_bank[k];
        request[k][bank] = job_valid[k] && RUN_W'(distance) < run[k];
      end
    end
  end

  logic unused_levels;
  assign unused_levels = ^job_count;

  // Grant each expander the words of its run up to the first bank that an expander of
  // higher priority requests. Comparing with requests rather than grants keeps the
  // expanders independent of each other within the cycle.
  assign issue_run = i_issue_ok && !i_list_read;

  // Priority of an expander this cycle, 0 for the highest
  function automatic logic [EXPANDER_W-1:0] rank(logic [EXPANDER_W-1:0] index,
                                                 logic [EXPANDER_W-1:0] first);
    return index >= first ? index - first : index + EXPANDER_W'(EXPANDERS) - first;
  endfunction

  // Count the leading ones of a run, two gate levels per bit
  function automatic logic [RUN_W-1:0] run_length(logic [LIST_BANKS-1:0] thermometer);
    logic [RUN_W-1:0] length;
    length = '0;
    for (int b = 0; b < RUN_W; b++) begin
      for (int low = (1 << b) - 1; low < LIST_BANKS; low += 1 << (b + 1)) begin
        if (thermometer[low] && (low + (1 << b) >= LIST_BANKS || !thermometer[low+(1<<b)])) begin
          length[b] = 1'b1;
        end
      end
    end
    return length;
  endfunction

  // Order the expanders from the rotating first one
  always_comb begin
    for (int k = 0; k < EXPANDERS; k++) begin
      for (int other = 0; other < EXPANDERS; other++) begin
        higher[k][other] = rank(EXPANDER_W'(other), first_r) < rank(EXPANDER_W'(k), first_r);
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < LIST_BANKS; bank++) begin
      for (int k = 0; k < EXPANDERS; k++) begin
        requesters[bank][k] = request[k][bank];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < EXPANDERS; k++) begin
      logic [LIST_BANKS-1:0] blocked;
      logic [LIST_BANKS-1:0] open;
      logic [LIST_BANKS-1:0] clear;
      logic [LIST_BANKS-1:0] reach;

      // Find the banks an expander of higher priority requests, one OR tree a bank
      for (int bank = 0; bank < LIST_BANKS; bank++) begin
        blocked[bank] = (requesters[bank] & higher[k]) != '0;
      end
      run_clear[k] = (request[k] & blocked) == '0;

      // Walk the run from its first bank, stopping at the first blocked one. Each step
      // takes its own AND over the steps before it, because a chain through all the
      // banks is too deep for the cycle.
      for (int step = 0; step < LIST_BANKS; step++) begin
        clear[step] = RUN_W'(step) < run[k]
                   && !blocked[LIST_BANK_W'(walk_bank[k]+LIST_BANK_W'(step))];
      end
      for (int step = 0; step < LIST_BANKS; step++) begin
        reach = LIST_BANKS'((64'(1) << (step + 1)) - 1);
        open[step] = issue_run && job_valid[k] && (clear & reach) == reach;
      end
      for (int bank = 0; bank < LIST_BANKS; bank++) begin
        grant[k][bank] = open[LIST_BANK_W'(LIST_BANK_W'(bank)-walk_bank[k])];
      end
      granted[k]  = run_length(open);
      run_open[k] = open[0];
    end
  end

  // Place the granted words on their banks. Grants are one-hot per bank, so each field
  // bit is an OR tree over the expanders. The row wraps with its width, which takes a
  // list on from the last rule-list word to word 0.
  always_comb begin
    list_read_t [EXPANDERS-1:0] offer;
    logic       [EXPANDERS-1:0] column;
    for (int bank = 0; bank < LIST_BANKS; bank++) begin
      for (int k = 0; k < EXPANDERS; k++) begin
        offer[k]         = '0;
        offer[k].valid   = 1'b1;
        offer[k].bank    = job_head[k].bank;
        offer[k].row     = LIST_BANK_W'(bank) >= walk_bank[k] ? walk_row[k] : walk_row[k] + 1'b1;
        offer[k].end_pos = job_head[k].end_pos;
      end
      for (int i = 0; i < $bits(list_read_t); i++) begin
        for (int k = 0; k < EXPANDERS; k++) begin
          column[k] = grant[k][bank] && offer[k][i];
        end
        issue[bank][i] = column != '0;
      end
    end
  end

  // Advance each job, and send the packet marker once every expander has finished it
  always_comb begin
    logic [RUN_W-1:0] sum;
    for (int k = 0; k < EXPANDERS; k++) begin
      sum = RUN_W'(walk_bank[k]) + granted[k];
      next_bank_nxt[k] = sum[LIST_BANK_W-1:0];
      next_row_nxt[k] = sum[LIST_BANK_W] ? walk_row[k] + 1'b1 : walk_row[k];
      left_nxt[k] = walk_left[k] - LIST_COUNT_W'(granted[k]);

      // Finish a job whose last run meets no blocked bank, without waiting for the count
      job_done[k] = job_valid[k] && (walk_left[k] == '0
          || (issue_run && walk_left[k] <= LIST_COUNT_W'(LIST_BANKS) && run_clear[k]));
      marker_done[k] = job_done[k] && job_head[k].marker;
    end
    all_markers = issue_run && marker_done == '1;
    for (int k = 0; k < EXPANDERS; k++) begin
      job_pop[k]     = issue_run && job_done[k] && (!job_head[k].marker || all_markers);
      started_nxt[k] = job_valid[k] && issue_run ? !job_pop[k] : started_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= '0;
      first_r   <= '0;
    end else begin
      started_r <= started_nxt;
      first_r   <= first_r == EXPANDER_W'(EXPANDERS - 1) ? '0 : first_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < EXPANDERS; k++) begin
      if (job_valid[k] && issue_run) begin
        next_bank_r[k] <= next_bank_nxt[k];
        next_row_r[k]  <= next_row_nxt[k];
        left_r[k]      <= left_nxt[k];
      end
    end
  end

  // A marker with no word in this cycle or the one before goes straight to the lanes,
  // so a packet without events does not pay for the issue register
  assign direct_marker = all_markers && run_open == '0 && !issue_r[0].marker;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= '0;
      lane_r  <= '0;
    end else if (i_list_read) begin
      lane_r <= '0;
    end else begin
      for (int bank = 0; bank < LIST_BANKS; bank++) begin
        issue_r[bank]        <= issue[bank];
        issue_r[bank].marker <= all_markers && !direct_marker;
        lane_r[bank]         <= issue_r[bank];
        lane_r[bank].marker  <= issue_r[bank].marker || direct_marker;
      end
    end
  end

  // Read the rule-list banks from the issue register, writes registered per bank
  for (genvar bank = 0; bank < LIST_BANKS; bank++) begin : g_list
    logic                         read;
    logic       [LIST_ADDR_W-1:0] raddr;
    logic                         write_r;
    logic       [LIST_ADDR_W-1:0] write_addr_r;
    list_word_t                   write_data_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_r <= 1'b0;
      end else begin
        write_r <= i_list_write && i_list_bank == LIST_BANK_W'(bank);
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (i_list_write && i_list_bank == LIST_BANK_W'(bank)) begin
        write_addr_r <= i_list_addr;
        write_data_r <= i_list_data;
      end
    end

    assign read  = i_list_read ? i_list_bank == LIST_BANK_W'(bank) : issue_r[bank].valid;
    assign raddr = i_list_read ? i_list_addr : {issue_r[bank].bank, issue_r[bank].row};

    thr_ram_1r1w #(
        .DEPTH(2 * LIST_ROWS),
        .WIDTH($bits(list_word_t))
    ) u_list (
        .i_clk  (i_clk),
        .i_write(write_r),
        .i_waddr(write_addr_r),
        .i_wdata(write_data_r),
        .i_read (read),
        .i_raddr(raddr),
        .o_rdata(list_rdata[bank])
    );
  end

  assign o_lane      = lane_r;
  assign o_lane_word = list_rdata;
  assign o_list_data = list_rdata;

  // Verible does not converge on properties that span lines, so they stay unformatted.
  // verilog_format: off
`ifndef SYNTHESIS
  int jobs_r[EXPANDERS];
  logic [LIST_BANKS-1:0] granted_banks;

  // Count the jobs not yet walked apart from the job queues
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < EXPANDERS; k++) begin
      if (!i_rst_n) begin
        jobs_r[k] <= 0;
      end else begin
        jobs_r[k] <= jobs_r[k] + int'(job_push[k]) - int'(job_pop[k] && job_valid[k]);
      end
    end
  end

  // Collect the banks granted to all expanders
  always_comb begin
    granted_banks = '0;
    for (int k = 0; k < EXPANDERS; k++) begin
      granted_banks = granted_banks | grant[k];
    end
  end

  for (genvar k = 0; k < EXPANDERS; k++) begin : g_checks
    a_job_no_loss :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        jobs_r[k] == int'(job_count[k]));
    a_grant_in_run :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (grant[k] & ~request[k]) == '0 && 32'(granted[k]) <= 32'(walk_left[k]));
    a_run_in_banks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(granted[k]) <= LIST_BANKS && 32'(granted[k]) == $countones(grant[k]));
    a_done_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        job_valid[k] |-> job_done[k] == (left_nxt[k] == '0));
    a_started_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        started_r[k] |-> job_valid[k]);
    a_job_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        job_push[k] |-> job_ready[k]);
    if (k < SHORT_EXPANDERS) begin : g_short_only
      a_short_events :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          job_push[k] && i_event[k].valid
          |-> 32'(i_event[k].event_data.string_id) >= SHORT_ID_BASE);
    end
  end

  a_one_grant_per_bank : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $countones(granted_banks) == $countones(grant));
  a_highest_progress : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_run && job_valid[first_r] && walk_left[first_r] != '0 |-> granted[first_r] != '0);
  a_open_issue : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (run_open == '0) == (issue == '0));
  a_no_read_during_issue : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_list_read |-> issue == '0 && !all_markers);
`endif
  // verilog_format: on

endmodule
