// Flow context manager

// Only the pass-through is built so far: every packet leaves with no context, as with
// CTRL.FLOW_EN clear, and the context master stays idle.
module thr_flow
  import thr_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_flow_en,
    input logic [CTX_ADDR_W-1:0] i_ctx_base,

    input  logic        i_header_valid,
    output logic        o_header_ready,
    input  header_rec_t i_header,
    input  logic        i_end_valid,
    output logic        o_end_ready,
    input  end_rec_t    i_end,

    output logic       o_desc_valid,
    input  logic       i_desc_ready,
    output flow_desc_t o_desc,

    input  logic                         i_tail_read_valid,
    output logic                         o_tail_read_ready,
    input  logic        [CACHE_ID_W-1:0] i_tail_read_entry,
    output logic                         o_tail_rsp_valid,
    output tail_rec_t                    o_tail_rsp,
    input  logic                         i_tail_write_valid,
    output logic                         o_tail_write_ready,
    input  tail_write_t                  i_tail_write,

    output logic o_axi_read_error,
    output logic o_axi_write_error,

    output logic                    o_m_axi_awvalid,
    input  logic                    i_m_axi_awready,
    output logic [    CTX_ID_W-1:0] o_m_axi_awid,
    output logic [  CTX_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [             7:0] o_m_axi_awlen,
    output logic [             2:0] o_m_axi_awsize,
    output logic [             1:0] o_m_axi_awburst,
    output logic                    o_m_axi_wvalid,
    input  logic                    i_m_axi_wready,
    output logic [  CTX_DATA_W-1:0] o_m_axi_wdata,
    output logic [CTX_DATA_W/8-1:0] o_m_axi_wstrb,
    output logic                    o_m_axi_wlast,
    input  logic                    i_m_axi_bvalid,
    output logic                    o_m_axi_bready,
    input  logic [    CTX_ID_W-1:0] i_m_axi_bid,
    input  logic [             1:0] i_m_axi_bresp,
    output logic                    o_m_axi_arvalid,
    input  logic                    i_m_axi_arready,
    output logic [    CTX_ID_W-1:0] o_m_axi_arid,
    output logic [  CTX_ADDR_W-1:0] o_m_axi_araddr,
    output logic [             7:0] o_m_axi_arlen,
    output logic [             2:0] o_m_axi_arsize,
    output logic [             1:0] o_m_axi_arburst,
    input  logic                    i_m_axi_rvalid,
    output logic                    o_m_axi_rready,
    input  logic [    CTX_ID_W-1:0] i_m_axi_rid,
    input  logic [  CTX_DATA_W-1:0] i_m_axi_rdata,
    input  logic [             1:0] i_m_axi_rresp,
    input  logic                    i_m_axi_rlast
);

  flow_desc_t desc_in;

  // Form a descriptor without a context
  always_comb begin
    desc_in             = '0;
    desc_in.pkt_num     = i_header.pkt_num;
    desc_in.gen         = i_header.gen;
    desc_in.inspect     = i_header.inspect;
    desc_in.parse_flags = i_header.flags;
  end

  thr_skid #(
      .WIDTH($bits(flow_desc_t))
  ) u_desc_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_header_valid),
      .o_ready(o_header_ready),
      .i_data (desc_in),
      .o_valid(o_desc_valid),
      .i_ready(i_desc_ready),
      .o_data (o_desc)
  );

  // Take end records and tail traffic
  assign o_end_ready        = i_rst_n;
  assign o_tail_read_ready  = i_rst_n;
  assign o_tail_rsp_valid   = 1'b0;
  assign o_tail_rsp         = '0;
  assign o_tail_write_ready = i_rst_n;
  assign o_axi_read_error   = 1'b0;
  assign o_axi_write_error  = 1'b0;

  // Keep the context master idle
  assign o_m_axi_awvalid    = 1'b0;
  assign o_m_axi_awid       = '0;
  assign o_m_axi_awaddr     = '0;
  assign o_m_axi_awlen      = 8'd3;
  assign o_m_axi_awsize     = 3'd5;
  assign o_m_axi_awburst    = 2'b01;
  assign o_m_axi_wvalid     = 1'b0;
  assign o_m_axi_wdata      = '0;
  assign o_m_axi_wstrb      = '1;
  assign o_m_axi_wlast      = 1'b0;
  assign o_m_axi_bready     = i_rst_n;
  assign o_m_axi_arvalid    = 1'b0;
  assign o_m_axi_arid       = '0;
  assign o_m_axi_araddr     = '0;
  assign o_m_axi_arlen      = 8'd3;
  assign o_m_axi_arsize     = 3'd5;
  assign o_m_axi_arburst    = 2'b01;
  assign o_m_axi_rready     = i_rst_n;

  // Inputs that the pass-through leaves unused
  logic unused_inputs;
  assign unused_inputs = ^{i_header, i_flow_en, i_ctx_base, i_end_valid, i_end, i_tail_read_valid,
                           i_tail_read_entry, i_tail_write_valid, i_tail_write,
                           i_m_axi_awready, i_m_axi_wready, i_m_axi_bvalid, i_m_axi_bid,
                           i_m_axi_bresp, i_m_axi_arready, i_m_axi_rvalid, i_m_axi_rid,
                           i_m_axi_rdata, i_m_axi_rresp, i_m_axi_rlast};

`ifndef SYNTHESIS
  // No memory traffic can answer a request never made
  a_no_read_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_m_axi_rvalid);
  a_no_write_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_m_axi_bvalid);
`endif

endmodule
