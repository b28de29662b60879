// Context reads and fills

module thr_flow_fill
  import thr_pkg::*;
  import thr_flow_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [CTX_ADDR_W-1:0] i_ctx_base,

    input  logic                    i_request_valid,
    output logic                    o_request_ready,
    input  logic [  CACHE_ID_W-1:0] i_request_entry,
    input  logic [FLOW_INDEX_W-1:0] i_request_index,

    input  logic                    i_wake_valid,
    output logic                    o_wake_ready,
    input  logic [  CACHE_ID_W-1:0] i_wake_entry,
    input  logic [FLOW_INDEX_W-1:0] i_wake_index,

    input  logic                  i_write_allowed,
    output logic                  o_write_valid,
    output logic [CACHE_ID_W-1:0] o_write_entry,
    output logic [    BEAT_W-1:0] o_write_beat,
    output logic [CTX_DATA_W-1:0] o_write_data,
    output logic                  o_write_last,
    output logic                  o_write_error,
    output logic                  o_read_error,

    output logic                  o_m_axi_arvalid,
    input  logic                  i_m_axi_arready,
    output logic [  CTX_ID_W-1:0] o_m_axi_arid,
    output logic [CTX_ADDR_W-1:0] o_m_axi_araddr,
    input  logic                  i_m_axi_rvalid,
    output logic                  o_m_axi_rready,
    input  logic [  CTX_ID_W-1:0] i_m_axi_rid,
    input  logic [CTX_DATA_W-1:0] i_m_axi_rdata,
    input  logic [           1:0] i_m_axi_rresp,
    input  logic                  i_m_axi_rlast
);

  localparam int R_FIFO_DEPTH = 4;
  localparam int REQUEST_DEPTH = 4;

  logic queue_valid;
  logic [$clog2(REQUEST_DEPTH+1)-1:0] queue_count;
  logic [$clog2(R_FIFO_DEPTH+1)-1:0] r_count;
  logic unused_counts;
  logic queue_ready;
  read_req_t queue_head;
  read_req_t request;
  logic request_valid;
  logic ar_load;
  logic ar_valid_r;
  logic [CTX_ID_W-1:0] ar_id_r;
  logic [CTX_ADDR_W-1:0] ar_addr_r;

  logic [READ_SLOTS-1:0] slot_busy_r;
  logic [READ_SLOTS-1:0][CACHE_ID_W-1:0] slot_entry_r;
  logic [READ_SLOTS-1:0][BEAT_W-1:0] slot_beat_r;
  logic [READ_SLOTS-1:0] slot_error_r;
  logic slot_free;
  logic [CTX_ID_W-1:0] free_slot;

  logic r_push;
  logic r_ready;
  r_beat_t r_in;
  logic r_valid;
  r_beat_t r_head;
  logic r_pop;
  logic beat_error;

  // Queue misses ready to read
  thr_fifo #(
      .DEPTH(REQUEST_DEPTH),
      .WIDTH($bits(read_req_t))
  ) u_request_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_request_valid),
      .o_ready(o_request_ready),
      .i_data ({i_request_entry, i_request_index}),
      .o_valid(queue_valid),
      .i_ready(queue_ready),
      .o_data (queue_head),
      .o_count(queue_count)
  );

  assign unused_counts = ^{queue_count, r_count};

  // Pick the lowest idle read slot in a tree of two-way choices
  always_comb begin
    logic [READ_SLOTS-1:0] found;
    logic [  CTX_ID_W-1:0] position[READ_SLOTS];
    found = ~slot_busy_r;
    for (int s = 0; s < READ_SLOTS; s++) begin
      position[s] = '0;
    end
    for (int level = 0; level < CTX_ID_W; level++) begin
      for (int node = 0; node < (READ_SLOTS >> (level + 1)); node++) begin
        if (found[2*node]) begin
          position[node] = position[2*node];
        end else begin
          position[node] = position[2*node+1] | CTX_ID_W'(1 << level);
        end
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    slot_free = found[0];
    free_slot = position[0];
  end

  // Issue AR, woken entries first
  assign request_valid = i_wake_valid || queue_valid;
  assign request       = i_wake_valid ? '{entry: i_wake_entry, index: i_wake_index} : queue_head;
  assign ar_load       = request_valid && slot_free && (!ar_valid_r || i_m_axi_arready);
  assign o_wake_ready  = ar_load;
  assign queue_ready   = ar_load && !i_wake_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
    end else if (i_m_axi_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_id_r   <= free_slot;
      ar_addr_r <= i_ctx_base + CTX_ADDR_W'({request.index, 7'b0});
    end
  end

  assign o_m_axi_arvalid = ar_valid_r && i_rst_n;
  assign o_m_axi_arid = ar_id_r;
  assign o_m_axi_araddr = ar_addr_r;

  // Buffer R beats
  assign r_in = '{
          id: i_m_axi_rid,
          data: i_m_axi_rdata,
          error: i_m_axi_rresp != 2'b00,
          last: i_m_axi_rlast
      };
  assign r_push = i_m_axi_rvalid && i_rst_n;
  assign o_m_axi_rready = r_ready && i_rst_n;

  thr_fifo #(
      .DEPTH(R_FIFO_DEPTH),
      .WIDTH($bits(r_beat_t))
  ) u_r_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r_push),
      .o_ready(r_ready),
      .i_data (r_in),
      .o_valid(r_valid),
      .i_ready(r_pop),
      .o_data (r_head),
      .o_count(r_count)
  );

  // Write each beat into the arrays of its slot's entry
  assign r_pop         = r_valid && i_write_allowed;
  assign beat_error    = slot_error_r[r_head.id] || r_head.error;
  assign o_write_valid = r_pop;
  assign o_write_entry = slot_entry_r[r_head.id];
  assign o_write_beat  = slot_beat_r[r_head.id];
  assign o_write_data  = r_head.data;
  assign o_write_last  = r_head.last;
  assign o_write_error = beat_error;
  assign o_read_error  = r_pop && r_head.last && beat_error;

  // Track read slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r  <= '0;
      slot_error_r <= '0;
      for (int s = 0; s < READ_SLOTS; s++) begin
        slot_beat_r[s] <= '0;
      end
    end else begin
      if (r_pop) begin
        slot_beat_r[r_head.id]  <= slot_beat_r[r_head.id] + 1'b1;
        slot_error_r[r_head.id] <= beat_error && !r_head.last;
        if (r_head.last) begin
          slot_busy_r[r_head.id] <= 1'b0;
        end
      end
      if (ar_load) begin
        slot_busy_r[free_slot]  <= 1'b1;
        slot_error_r[free_slot] <= 1'b0;
        slot_beat_r[free_slot]  <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      slot_entry_r[free_slot] <= request.entry;
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_arvalid && !i_m_axi_arready |=> o_m_axi_arvalid && $stable(o_m_axi_arid)
      && $stable(o_m_axi_araddr));

  a_r_on_busy_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_pop |-> slot_busy_r[r_head.id]);

  a_slot_freed_at_rlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_pop && !r_head.last |-> slot_beat_r[r_head.id] != BEAT_W'(CTX_BEATS - 1));

  a_rlast_on_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_pop && r_head.last |-> slot_beat_r[r_head.id] == BEAT_W'(CTX_BEATS - 1));

  a_slot_not_reused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_load |-> !slot_busy_r[free_slot]);

  a_r_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_axi_rvalid && !o_m_axi_rready |=> i_m_axi_rvalid && $stable(i_m_axi_rid)
      && $stable(i_m_axi_rdata) && $stable(i_m_axi_rlast));
`endif
  // verilog_format: on

  // Read slot ownership
  // verilog_format: off
`ifndef SYNTHESIS
  for (genvar s = 0; s < READ_SLOTS; s++) begin : g_slot_checks
    a_slot_owner_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_busy_r[s] |=> !slot_busy_r[s] || $stable(slot_entry_r[s]));
  end

  logic [CACHE_ID_W-1:0]                 ar_entry_r;
  logic [READ_SLOTS-1:0]                 read_open_r;
  logic [READ_SLOTS-1:0][CACHE_ID_W-1:0] read_entry_r;

  // Carry the requesting entry along with the AR
  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_entry_r <= request.entry;
    end
  end

  // Open a read under its ID at the AR handshake, close it at its last write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_open_r <= '0;
    end else begin
      if (o_write_valid && o_write_last) begin
        read_open_r[r_head.id] <= 1'b0;
      end
      if (o_m_axi_arvalid && i_m_axi_arready) begin
        read_open_r[o_m_axi_arid] <= 1'b1;
      end
    end
  end

  // Record the issuing entry by ID
  always_ff @(posedge i_clk) begin
    if (o_m_axi_arvalid && i_m_axi_arready) begin
      read_entry_r[o_m_axi_arid] <= ar_entry_r;
    end
  end

  // Write each beat into the entry that issued the read of its ID
  a_write_to_issuer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_write_valid |-> read_open_r[r_head.id] && o_write_entry == read_entry_r[r_head.id]);
`endif
  // verilog_format: on

endmodule
