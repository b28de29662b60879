// Register slave, table access and generations

module thr_control
  import thr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register slave
    input  logic                    i_s_axil_awvalid,
    output logic                    o_s_axil_awready,
    input  logic [  REG_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic                    i_s_axil_wvalid,
    output logic                    o_s_axil_wready,
    input  logic [  REG_DATA_W-1:0] i_s_axil_wdata,
    input  logic [REG_DATA_W/8-1:0] i_s_axil_wstrb,
    output logic                    o_s_axil_bvalid,
    input  logic                    i_s_axil_bready,
    output logic [             1:0] o_s_axil_bresp,
    input  logic                    i_s_axil_arvalid,
    output logic                    o_s_axil_arready,
    input  logic [  REG_ADDR_W-1:0] i_s_axil_araddr,
    output logic                    o_s_axil_rvalid,
    input  logic                    i_s_axil_rready,
    output logic [  REG_DATA_W-1:0] o_s_axil_rdata,
    output logic [             1:0] o_s_axil_rresp,

    // Configuration
    output logic                        o_inspect_en,
    output logic                        o_flow_en,
    output logic       [CTX_ADDR_W-1:0] o_ctx_base,
    output gen_state_t                  o_gen,

    // Table bus
    output logic                          o_table_req_valid,
    output table_req_t                    o_table_req,
    input  logic                          i_table_ack,
    input  logic       [TABLE_DATA_W-1:0] i_table_rdata,

    // Packets entering and leaving
    input logic i_pkt_start_valid,
    input logic i_pkt_start_bank,
    input logic i_pkt_leave_valid,
    input logic i_pkt_leave_bank,

    // Packets leaving egress, for the counters
    input verdict_t               i_leave_verdict,
    input logic     [COUNT_W-1:0] i_leave_bytes,

    // Internal events, for the counters
    input cand_count_t                           i_cand_count,
    input logic        [SHORT_EVENT_COUNT_W-1:0] i_short_count,
    input logic        [    CONFIRM_COUNT_W-1:0] i_confirmed_count,
    input logic                                  i_cache_hit,
    input logic                                  i_cache_miss,

    // Context memory errors
    input logic i_axi_read_error,
    input logic i_axi_write_error,
    input logic i_table_chain_error
);

  // Register map
  localparam logic [REG_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] ADDR_VERSION = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] ADDR_CONFIG = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] ADDR_CTRL = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] ADDR_CTX_BASE_LO = 16'h0018;
  localparam logic [REG_ADDR_W-1:0] ADDR_CTX_BASE_HI = 16'h001C;
  localparam logic [REG_ADDR_W-1:0] ADDR_GEN_CTRL = 16'h0020;
  localparam logic [REG_ADDR_W-1:0] ADDR_GEN_STATUS = 16'h0024;
  localparam logic [REG_ADDR_W-1:0] ADDR_GEN_NUMBER = 16'h0028;
  localparam logic [REG_ADDR_W-1:0] ADDR_ERR_STATUS = 16'h0030;
  localparam logic [REG_ADDR_W-1:0] ADDR_TABLE_SEL = 16'h0040;
  localparam logic [REG_ADDR_W-1:0] ADDR_TABLE_INDEX = 16'h0044;
  localparam logic [REG_ADDR_W-1:0] ADDR_TABLE_CMD = 16'h0048;
  localparam logic [REG_ADDR_W-1:0] ADDR_TABLE_STATUS = 16'h004C;
  localparam logic [REG_ADDR_W-1:0] ADDR_TABLE_DATA = 16'h0080;
  localparam logic [REG_ADDR_W-1:0] ADDR_COUNTERS = 16'h0100;

  // Fixed register values
  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h5448_5231;
  localparam logic [REG_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [REG_DATA_W-1:0] CONFIG_VALUE = REG_DATA_W'({
    SMALL_BUILD, 4'h0, 4'(LANES), 8'(BEAT_BYTES)
  });

  // Field layout
  localparam int CTX_BASE_LOW_BITS = 7;
  localparam int CTX_BASE_LO_W = 32 - CTX_BASE_LOW_BITS;
  localparam int WORD_INDEX_W = $clog2(TABLE_WORDS);
  localparam int DEPTH_W = TABLE_INDEX_W + 1;
  localparam logic [REG_DATA_W-1:0] CMD_WRITE = 32'd1;
  localparam logic [REG_DATA_W-1:0] CMD_READ = 32'd2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Sticky error bits
  localparam int ERR_W = 5;
  localparam int ERR_AXI_READ = 0;
  localparam int ERR_AXI_WRITE = 1;
  localparam int ERR_TABLE_CMD = 2;
  localparam int ERR_SWAP = 3;
  localparam int ERR_TABLE_CHAIN = 4;

  // Every table owner answers well inside this, so the limit only matters when
  // no unit owns a selector that table_depth() accepts. It frees the bus
  // instead of hanging the register slave.
  localparam int TABLE_TIMEOUT = 1024;
  localparam int TIMEOUT_W = $clog2(TABLE_TIMEOUT);

  // Packets of one bank inside the block
  localparam int FLIGHT_W = $clog2(EGRESS_PKTS + PKTS_IN_FLIGHT + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_TABLE,
    ST_WRITE_RESP,
    ST_READ_RESP
  } state_e;

  state_e                       state_r;
  state_e                       state_nxt;

  // Held address and data phases
  logic                         aw_held_r;
  logic   [     REG_ADDR_W-1:0] aw_addr_r;
  logic                         w_held_r;
  logic   [     REG_DATA_W-1:0] w_data_r;
  logic                         ar_held_r;
  logic   [     REG_ADDR_W-1:0] ar_addr_r;
  logic                         aw_take;
  logic                         w_take;
  logic                         ar_take;
  logic                         write_start;
  logic                         read_start;

  // Responses
  logic   [                1:0] bresp_r;
  logic   [                1:0] bresp_nxt;
  logic   [     REG_DATA_W-1:0] rdata_r;
  logic   [                1:0] rresp_r;

  // Registers
  logic                         inspect_en_r;
  logic                         flow_en_r;
  logic                         inspect_en_applied_r;
  logic                         flow_en_applied_r;
  logic   [  CTX_BASE_LO_W-1:0] ctx_base_lo_r;
  logic   [               31:0] ctx_base_hi_r;
  logic   [          ERR_W-1:0] err_r;
  logic   [          ERR_W-1:0] err_set;
  logic   [          ERR_W-1:0] err_clear;
  logic   [     TABLE_ID_W-1:0] table_sel_r;
  logic   [        DEPTH_W-1:0] table_depth_r;
  logic   [  TABLE_INDEX_W-1:0] table_index_r;
  logic                         table_error_r;
  logic   [               31:0] table_data_r         [TABLE_WORDS];

  // Table command
  logic                         table_write_r;
  logic                         table_req_valid_r;
  logic   [      TIMEOUT_W-1:0] table_wait_r;
  logic                         table_timeout;
  logic                         table_done;
  logic                         cmd_write;
  logic                         cmd_valid;
  logic                         cmd_go;
  logic                         cmd_refused;

  // Generations
  logic   [          GEN_W-1:0] gen_number_r;
  logic                         gen_valid_r;
  logic                         pending_r;
  logic                         swap_commit_r;
  logic                         swap_write;
  logic                         swap_go;
  logic                         swap_refused;
  logic                         shadow_bank;
  logic   [       FLIGHT_W-1:0] flight_r             [          2];

  // Address decode
  logic                         write_data_hit;
  logic   [   WORD_INDEX_W-1:0] write_data_word;
  logic                         write_known;
  logic                         write_error;
  logic                         read_data_hit;
  logic   [   WORD_INDEX_W-1:0] read_data_word;
  logic                         read_counter_hit;
  logic                         read_counter_high;
  logic   [COUNTER_INDEX_W-1:0] read_counter_index;
  logic   [     REG_DATA_W-1:0] counter_value;
  logic   [     REG_DATA_W-1:0] read_value;
  logic                         read_error;

  // Accept one phase per channel
  assign o_s_axil_awready = i_rst_n && !aw_held_r;
  assign o_s_axil_wready = i_rst_n && !w_held_r;
  assign o_s_axil_arready = i_rst_n && !ar_held_r;
  assign aw_take = i_s_axil_awvalid && o_s_axil_awready;
  assign w_take = i_s_axil_wvalid && o_s_axil_wready;
  assign ar_take = i_s_axil_arvalid && o_s_axil_arready;

  // Run one access at a time, a waiting write first
  assign write_start = state_r == ST_IDLE && aw_held_r && w_held_r;
  assign read_start = state_r == ST_IDLE && ar_held_r && !aw_held_r && !w_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      ar_held_r <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_held_r <= 1'b1;
      end else if (write_start) begin
        aw_held_r <= 1'b0;
      end
      if (w_take) begin
        w_held_r <= 1'b1;
      end else if (write_start) begin
        w_held_r <= 1'b0;
      end
      if (ar_take) begin
        ar_held_r <= 1'b1;
      end else if (read_start) begin
        ar_held_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r <= i_s_axil_awaddr;
    end
    if (w_take) begin
      w_data_r <= i_s_axil_wdata;
    end
    if (ar_take) begin
      ar_addr_r <= i_s_axil_araddr;
    end
  end

  // Locate table data words
  assign write_data_hit = aw_addr_r[REG_ADDR_W-1:7] == ADDR_TABLE_DATA[REG_ADDR_W-1:7]
      && aw_addr_r[1:0] == 2'b00 && aw_addr_r[6:2] < 5'(TABLE_WORDS);
  assign write_data_word = WORD_INDEX_W'(aw_addr_r[6:2]);
  assign read_data_hit = ar_addr_r[REG_ADDR_W-1:7] == ADDR_TABLE_DATA[REG_ADDR_W-1:7]
      && ar_addr_r[1:0] == 2'b00 && ar_addr_r[6:2] < 5'(TABLE_WORDS);
  assign read_data_word = WORD_INDEX_W'(ar_addr_r[6:2]);

  // Locate counter words, low word at 0x100 + 8i and high word above it
  assign read_counter_index = COUNTER_INDEX_W'(ar_addr_r[7:3]);
  assign read_counter_high = ar_addr_r[2];
  assign read_counter_hit = ar_addr_r[REG_ADDR_W-1:8] == ADDR_COUNTERS[REG_ADDR_W-1:8]
      && ar_addr_r[1:0] == 2'b00 && 32'(ar_addr_r[7:3]) < COUNTERS;

  // Decode writes
  always_comb begin
    case (aw_addr_r)
      ADDR_CTRL, ADDR_CTX_BASE_LO, ADDR_CTX_BASE_HI, ADDR_GEN_CTRL, ADDR_ERR_STATUS,
          ADDR_TABLE_SEL, ADDR_TABLE_INDEX, ADDR_TABLE_CMD:
      write_known = 1'b1;
      default: write_known = write_data_hit;
    endcase
  end

  // Check a table command
  assign cmd_write = w_data_r == CMD_WRITE;
  assign cmd_valid = (cmd_write || w_data_r == CMD_READ)
      && DEPTH_W'(table_index_r) < table_depth_r && !pending_r;
  assign cmd_go = write_start && aw_addr_r == ADDR_TABLE_CMD && cmd_valid;
  assign cmd_refused = write_start && aw_addr_r == ADDR_TABLE_CMD && !cmd_valid;

  // Check a swap
  assign swap_write = write_start && aw_addr_r == ADDR_GEN_CTRL && w_data_r[0];
  assign swap_go = swap_write && !pending_r;
  assign swap_refused = swap_write && pending_r;

  assign write_error = !write_known || cmd_refused || swap_refused;

  // Finish a table command
  assign table_timeout = table_wait_r == TIMEOUT_W'(TABLE_TIMEOUT - 1);
  assign table_done = state_r == ST_TABLE && (i_table_ack || table_timeout);

  // Step the access
  always_comb begin
    state_nxt = state_r;
    bresp_nxt = bresp_r;
    unique case (state_r)
      ST_IDLE: begin
        if (cmd_go) begin
          state_nxt = ST_TABLE;
        end else if (write_start) begin
          state_nxt = ST_WRITE_RESP;
          bresp_nxt = write_error ? RESP_SLVERR : RESP_OKAY;
        end else if (read_start) begin
          state_nxt = ST_READ_RESP;
        end
      end
      ST_TABLE: begin
        if (table_done) begin
          state_nxt = ST_WRITE_RESP;
          bresp_nxt = i_table_ack ? RESP_OKAY : RESP_SLVERR;
        end
      end
      ST_WRITE_RESP: begin
        if (i_s_axil_bready) begin
          state_nxt = ST_IDLE;
        end
      end
      ST_READ_RESP: begin
        if (i_s_axil_rready) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      bresp_r <= RESP_OKAY;
    end else begin
      state_r <= state_nxt;
      bresp_r <= bresp_nxt;
    end
  end

  assign o_s_axil_bvalid = i_rst_n && state_r == ST_WRITE_RESP;
  assign o_s_axil_bresp  = bresp_r;

  // Select read data
  always_comb begin
    read_value = '0;
    read_error = 1'b0;
    if (read_data_hit) begin
      read_value = table_data_r[read_data_word];
    end else if (read_counter_hit) begin
      read_value = counter_value;
    end else begin
      case (ar_addr_r)
        ADDR_ID: read_value = ID_VALUE;
        ADDR_VERSION: read_value = VERSION_VALUE;
        ADDR_CONFIG: read_value = CONFIG_VALUE;
        ADDR_CTRL: read_value = REG_DATA_W'({flow_en_r, inspect_en_r});
        ADDR_CTX_BASE_LO: read_value = {ctx_base_lo_r, CTX_BASE_LOW_BITS'(0)};
        ADDR_CTX_BASE_HI: read_value = ctx_base_hi_r;
        ADDR_GEN_STATUS: read_value = REG_DATA_W'({gen_valid_r, pending_r});
        ADDR_GEN_NUMBER: read_value = gen_number_r;
        ADDR_ERR_STATUS: read_value = REG_DATA_W'(err_r);
        ADDR_TABLE_SEL: read_value = REG_DATA_W'(table_sel_r);
        ADDR_TABLE_INDEX: read_value = REG_DATA_W'(table_index_r);
        ADDR_TABLE_STATUS: read_value = REG_DATA_W'(table_error_r);
        default: read_error = 1'b1;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
      rresp_r <= RESP_OKAY;
    end else if (read_start) begin
      rdata_r <= read_error ? '0 : read_value;
      rresp_r <= read_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  assign o_s_axil_rvalid = i_rst_n && state_r == ST_READ_RESP;
  assign o_s_axil_rdata  = rdata_r;
  assign o_s_axil_rresp  = rresp_r;

  // Write configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inspect_en_r  <= 1'b0;
      flow_en_r     <= 1'b0;
      ctx_base_lo_r <= '0;
      ctx_base_hi_r <= '0;
      table_sel_r   <= '0;
      table_depth_r <= '0;
      table_index_r <= '0;
    end else if (write_start) begin
      if (aw_addr_r == ADDR_CTRL) begin
        inspect_en_r <= w_data_r[0];
        flow_en_r    <= w_data_r[1];
      end
      if (aw_addr_r == ADDR_CTX_BASE_LO) begin
        ctx_base_lo_r <= w_data_r[31:CTX_BASE_LOW_BITS];
      end
      if (aw_addr_r == ADDR_CTX_BASE_HI) begin
        ctx_base_hi_r <= w_data_r;
      end
      if (aw_addr_r == ADDR_TABLE_SEL) begin
        table_sel_r   <= w_data_r[TABLE_ID_W-1:0];
        table_depth_r <= DEPTH_W'(table_depth(w_data_r[TABLE_ID_W-1:0]));
      end
      if (aw_addr_r == ADDR_TABLE_INDEX) begin
        table_index_r <= w_data_r[TABLE_INDEX_W-1:0];
      end
    end
  end

  // Present CTRL from the cycle after its write response is issued. A first beat
  // accepted together with the response then keeps the old INSPECT_EN, the same
  // rule as for the generation after a swap.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inspect_en_applied_r <= 1'b0;
      flow_en_applied_r    <= 1'b0;
    end else begin
      inspect_en_applied_r <= inspect_en_r;
      flow_en_applied_r    <= flow_en_r;
    end
  end

  assign o_inspect_en = inspect_en_applied_r;
  assign o_flow_en = flow_en_applied_r;
  assign o_ctx_base = {ctx_base_hi_r, ctx_base_lo_r, CTX_BASE_LOW_BITS'(0)};

  // Write data words, or load them from a table read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int word = 0; word < TABLE_WORDS; word++) begin
        table_data_r[word] <= '0;
      end
    end else if (write_start && write_data_hit) begin
      table_data_r[write_data_word] <= w_data_r;
    end else if (state_r == ST_TABLE && i_table_ack && !table_write_r) begin
      for (int word = 0; word < TABLE_WORDS; word++) begin
        table_data_r[word] <= i_table_rdata[word*32+:32];
      end
    end
  end

  // Issue the table request and time it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_write_r     <= 1'b0;
      table_req_valid_r <= 1'b0;
      table_wait_r      <= '0;
      table_error_r     <= 1'b0;
    end else begin
      table_req_valid_r <= cmd_go;
      if (cmd_go) begin
        table_write_r <= cmd_write;
        table_wait_r  <= '0;
      end else if (state_r == ST_TABLE) begin
        table_wait_r <= table_wait_r + 1'b1;
      end
      if (cmd_refused || (table_done && !i_table_ack)) begin
        table_error_r <= 1'b1;
      end else if (table_done) begin
        table_error_r <= 1'b0;
      end
    end
  end

  // The selector, index and data words cannot change while the command
  // waits, so the request is driven straight from the registers.
  assign shadow_bank = !gen_number_r[0];
  assign o_table_req_valid = table_req_valid_r && i_rst_n;
  always_comb begin
    o_table_req.write    = table_write_r;
    o_table_req.bank     = shadow_bank;
    o_table_req.table_id = table_sel_r;
    o_table_req.index    = table_index_r;
    for (int word = 0; word < TABLE_WORDS; word++) begin
      o_table_req.data[word*32+:32] = table_data_r[word];
    end
  end

  // Collect sticky errors
  always_comb begin
    err_set                  = '0;
    err_set[ERR_AXI_READ]    = i_axi_read_error;
    err_set[ERR_AXI_WRITE]   = i_axi_write_error;
    err_set[ERR_TABLE_CMD]   = cmd_refused || (table_done && !i_table_ack);
    err_set[ERR_SWAP]        = swap_refused;
    err_set[ERR_TABLE_CHAIN] = i_table_chain_error;
    err_clear                = '0;
    if (write_start && aw_addr_r == ADDR_ERR_STATUS) begin
      err_clear = w_data_r[ERR_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= (err_r & ~err_clear) | err_set;
    end
  end

  // Count packets of each bank inside the block
  for (genvar bank = 0; bank < 2; bank++) begin : g_flight
    logic enter;
    logic leave;
    assign enter = i_pkt_start_valid && i_pkt_start_bank == 1'(bank);
    assign leave = i_pkt_leave_valid && i_pkt_leave_bank == 1'(bank);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flight_r[bank] <= '0;
      end else if (enter && !leave) begin
        flight_r[bank] <= flight_r[bank] + 1'b1;
      end else if (leave && !enter) begin
        flight_r[bank] <= flight_r[bank] - 1'b1;
      end
    end
  end

  // The new generation is presented from the cycle after the swap's write
  // response is issued, so a first beat accepted with that response still
  // counts in the old bank.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_number_r  <= '0;
      gen_valid_r   <= 1'b0;
      pending_r     <= 1'b0;
      swap_commit_r <= 1'b0;
    end else begin
      swap_commit_r <= swap_go;
      if (swap_commit_r) begin
        gen_number_r <= gen_number_r + 1'b1;
        gen_valid_r  <= 1'b1;
        pending_r    <= 1'b1;
      end else if (pending_r && flight_r[shadow_bank] == '0) begin
        pending_r <= 1'b0;
      end
    end
  end

  assign o_gen.valid  = gen_valid_r;
  assign o_gen.number = gen_number_r;

  // Counters
  thr_control_counters u_counters (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_leave_valid    (i_pkt_leave_valid),
      .i_leave_verdict  (i_leave_verdict),
      .i_leave_bytes    (i_leave_bytes),
      .i_cand_count     (i_cand_count),
      .i_short_count    (i_short_count),
      .i_confirmed_count(i_confirmed_count),
      .i_cache_hit      (i_cache_hit),
      .i_cache_miss     (i_cache_miss),
      .i_axi_read_error (i_axi_read_error),
      .i_axi_write_error(i_axi_write_error),
      .i_read           (read_start && read_counter_hit),
      .i_read_high      (read_counter_high),
      .i_read_index     (read_counter_index),
      .o_read_data      (counter_value)
  );

  // Byte strobes are ignored, every write is a full word
  logic unused_inputs;
  assign unused_inputs = ^i_s_axil_wstrb;

  // Verible splits system calls inside properties, so the assertions are
  // kept out of the formatter.
  // verilog_format: off
`ifndef SYNTHESIS
  logic past_valid;

  // Hold the two-cycle look-backs off after reset
  thr_past_valid #(
      .CYCLES(2)
  ) u_past_valid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_past_valid(past_valid)
  );

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s_axil_awvalid && !o_s_axil_awready |=> i_s_axil_awvalid && $stable(
      i_s_axil_awaddr
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s_axil_wvalid && !o_s_axil_wready |=> i_s_axil_wvalid && $stable(
      i_s_axil_wdata
  ));

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s_axil_arvalid && !o_s_axil_arready |=> i_s_axil_arvalid && $stable(
      i_s_axil_araddr
  ));

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid && $stable(
      o_s_axil_bresp
  ));

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_rvalid && !i_s_axil_rready |=> o_s_axil_rvalid
        && $stable(
      o_s_axil_rdata
  ) && $stable(
      o_s_axil_rresp
  ));

  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_s_axil_bvalid && o_s_axil_rvalid));

  a_b_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_bvalid && i_s_axil_bready |=> !o_s_axil_bvalid);

  a_r_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_rvalid && i_s_axil_rready |=> !o_s_axil_rvalid);

  a_table_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_table_req_valid |-> state_r == ST_TABLE && table_wait_r == '0);

  a_table_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_table_req_valid |=> !o_table_req_valid);

  a_table_ack_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_table_ack |-> state_r == ST_TABLE);

  a_table_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_TABLE && !table_done |=> $stable(
      o_table_req
  ));

  a_pending_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> gen_valid_r);

  a_swap_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_commit_r |-> !pending_r);

  a_old_bank_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !pending_r && !swap_commit_r |-> flight_r[shadow_bank] == '0);

  a_leave_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pkt_leave_valid |-> flight_r[i_pkt_leave_bank] != '0);

  a_ctrl_old_in_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_start && aw_addr_r == ADDR_CTRL |=> o_s_axil_bvalid
        && o_inspect_en == $past(inspect_en_r) && o_flow_en == $past(flow_en_r));

  a_ctrl_new_after_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_start && aw_addr_r == ADDR_CTRL |-> ##2
        o_inspect_en == $past(w_data_r[0], 2) && o_flow_en == $past(w_data_r[1], 2));

  a_ctrl_changes_after_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_valid)
    !$stable({o_inspect_en, o_flow_en}) |-> $past(write_start && aw_addr_r == ADDR_CTRL, 2));

  a_start_sees_old_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pkt_start_valid && o_s_axil_bvalid && $past(write_start)
        |-> o_inspect_en == $past(inspect_en_r) && o_flow_en == $past(flow_en_r));

  a_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r[0] != '1 && flight_r[1] != '1);
`endif
  // verilog_format: on

endmodule
