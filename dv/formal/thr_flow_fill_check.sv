// Flow read slot ownership check

module thr_flow_fill_check
  import thr_pkg::*;
  import thr_flow_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_request_push,
    input logic [CACHE_ID_W-1:0] i_request_entry,
    input logic                  i_request_high,
    input logic                  i_wake_push,
    input logic [CACHE_ID_W-1:0] i_wake_entry,
    input logic                  i_write_allowed,
    input logic                  i_arready,
    input logic                  i_r_push,
    input logic [  CTX_ID_W-1:0] i_r_id,
    input logic                  i_r_error
);

  localparam int SHIFT = 7;

  logic                    request_valid;
  logic                    request_ready;
  logic [  CACHE_ID_W-1:0] request_entry;
  logic [FLOW_INDEX_W-1:0] request_index;
  logic                    wake_valid;
  logic                    wake_ready;
  logic [  CACHE_ID_W-1:0] wake_entry;
  logic [FLOW_INDEX_W-1:0] wake_index;
  logic                    write_valid;
  logic [  CACHE_ID_W-1:0] write_entry;
  logic [      BEAT_W-1:0] write_beat;
  logic [  CTX_DATA_W-1:0] write_data;
  logic                    write_last;
  logic                    write_error;
  logic                    read_error;
  logic                    arvalid;
  logic [    CTX_ID_W-1:0] arid;
  logic [  CTX_ADDR_W-1:0] araddr;
  logic                    rvalid;
  logic                    rready;
  logic [    CTX_ID_W-1:0] rid;
  logic [  CTX_DATA_W-1:0] rdata;
  logic                    rlast;
  logic [             1:0] rresp;

  logic                                     request_pending_r;
  logic [  CACHE_ID_W-1:0]                  request_entry_r;
  logic [FLOW_INDEX_W-1:0]                  request_index_r;
  logic                                     wake_pending_r;
  logic [  CACHE_ID_W-1:0]                  wake_entry_r;
  logic                                     r_pending_r;
  logic [    CTX_ID_W-1:0]                  r_id_r;
  logic                                     r_error_r;
  logic [  READ_SLOTS-1:0]                  open_r;
  logic [  READ_SLOTS-1:0][CACHE_ID_W-1:0]  owner_r;
  logic [  READ_SLOTS-1:0][    BEAT_W-1:0]  sent_r;
  logic [  READ_SLOTS-1:0][    BEAT_W-1:0]  written_r;
  logic [    CTX_ID_W-1:0]                  write_id;
  logic [  CACHE_ID_W-1:0]                  ar_entry;

  // Every read names its entry in the index, so the address shows the issuer
  assign request_valid = request_pending_r || i_request_push;
  assign request_entry = request_pending_r ? request_entry_r : i_request_entry;
  assign request_index = request_pending_r ? request_index_r
      : FLOW_INDEX_W'({i_request_high, i_request_entry});
  assign wake_valid = wake_pending_r || i_wake_push;
  assign wake_entry = wake_pending_r ? wake_entry_r : i_wake_entry;
  assign wake_index = FLOW_INDEX_W'(wake_entry);

  // Return beats only for open slots, each beat carrying its slot
  assign rvalid = r_pending_r || (i_r_push && open_r[i_r_id]);
  assign rid = r_pending_r ? r_id_r : i_r_id;
  assign rdata = CTX_DATA_W'(rid);
  assign rlast = sent_r[rid] == BEAT_W'(CTX_BEATS - 1);
  assign rresp = (r_pending_r ? r_error_r : i_r_error) ? 2'b10 : 2'b00;

  thr_flow_fill u_fill (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctx_base     ('0),
      .i_request_valid(request_valid),
      .o_request_ready(request_ready),
      .i_request_entry(request_entry),
      .i_request_index(request_index),
      .i_wake_valid   (wake_valid),
      .o_wake_ready   (wake_ready),
      .i_wake_entry   (wake_entry),
      .i_wake_index   (wake_index),
      .i_write_allowed(i_write_allowed),
      .o_write_valid  (write_valid),
      .o_write_entry  (write_entry),
      .o_write_beat   (write_beat),
      .o_write_data   (write_data),
      .o_write_last   (write_last),
      .o_write_error  (write_error),
      .o_read_error   (read_error),
      .o_m_axi_arvalid(arvalid),
      .i_m_axi_arready(i_arready),
      .o_m_axi_arid   (arid),
      .o_m_axi_araddr (araddr),
      .i_m_axi_rvalid (rvalid),
      .o_m_axi_rready (rready),
      .i_m_axi_rid    (rid),
      .i_m_axi_rdata  (rdata),
      .i_m_axi_rresp  (rresp),
      .i_m_axi_rlast  (rlast)
  );

  assign write_id = write_data[CTX_ID_W-1:0];
  assign ar_entry = araddr[SHIFT+:CACHE_ID_W];

  // Hold offers, open a slot at each AR and close it at its last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_pending_r <= 1'b0;
      wake_pending_r    <= 1'b0;
      r_pending_r       <= 1'b0;
      open_r            <= '0;
      for (int s = 0; s < READ_SLOTS; s++) begin
        sent_r[s]    <= '0;
        written_r[s] <= '0;
      end
    end else begin
      request_pending_r <= request_valid && !request_ready;
      wake_pending_r    <= wake_valid && !wake_ready;
      r_pending_r       <= rvalid && !rready;
      if (rvalid && rready) begin
        sent_r[rid] <= sent_r[rid] + 1'b1;
        if (rlast) begin
          open_r[rid] <= 1'b0;
          sent_r[rid] <= '0;
        end
      end
      if (write_valid) begin
        written_r[write_id] <= write_last ? '0 : written_r[write_id] + 1'b1;
      end
      if (arvalid && i_arready) begin
        open_r[arid] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    request_entry_r <= request_entry;
    request_index_r <= request_index;
    wake_entry_r    <= wake_entry;
    r_id_r          <= rid;
    r_error_r       <= rresp != 2'b00;
    if (arvalid && i_arready) begin
      owner_r[arid] <= ar_entry;
    end
  end

  // verilog_format: off
`ifdef FORMAL
  logic checking;
  logic reset_seen_r = 1'b0;
  logic other_open;

  // Check only once a reset has been applied
  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
  end

  assign checking = i_rst_n && reset_seen_r;

  // A slot closes on the memory side before its last beat is written, so the
  // overlap is seen on the other slots only
  assign other_open = (open_r & ~(READ_SLOTS'(1) << write_id)) != '0;

  c_read_written : cover property (@(posedge i_clk) checking && write_valid && write_last);
  c_read_written_other_open : cover property (@(posedge i_clk) checking && write_valid && write_last && other_open);
  a_slot_data_to_owner : assert property (@(posedge i_clk) !checking || !write_valid || write_entry == owner_r[write_id]);
  a_slot_beats_in_order : assert property (@(posedge i_clk) !checking || !write_valid || (write_beat == written_r[write_id] && write_last == (write_beat == BEAT_W'(CTX_BEATS - 1))));
  a_no_ar_on_open_slot : assert property (@(posedge i_clk) !checking || !arvalid || !open_r[arid] || !i_arready);
`endif
  // verilog_format: on

endmodule
