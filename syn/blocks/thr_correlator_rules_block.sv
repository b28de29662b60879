// Correlator rule group layout block

module thr_correlator_rules_block
  import thr_pkg::*;
  import thr_correlator_pkg::*;
#(
    localparam int RULE_ADDR_W = LOCAL_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic   [LIST_BANKS-1:0] i_push,
    input  entry_t [LIST_BANKS-1:0] i_entry,
    input  logic                    i_marker,
    output logic                    o_room,

    output logic  [GROUP_BANKS-1:0] o_fire_valid,
    input  logic  [GROUP_BANKS-1:0] i_fire_ready,
    output fire_t [GROUP_BANKS-1:0] o_fire,

    input  logic                    i_rule_write,
    input  logic                    i_rule_read,
    input  logic  [    GROUP_W-1:0] i_rule_sub,
    input  logic  [RULE_ADDR_W-1:0] i_rule_addr,
    input  rule_t                   i_rule_data,
    output rule_t [GROUP_BANKS-1:0] o_rule_data
);

  logic                   rule_read_r;
  logic [    GROUP_W-1:0] rule_sub_r;
  logic [RULE_ADDR_W-1:0] rule_addr_r;

  // Register the table read as the correlator's latched command does. The group takes
  // it straight to the read ports of its rule tables, which would otherwise hang on
  // input ports and fail hold against the macros' clock latency.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rule_read_r <= 1'b0;
    end else begin
      rule_read_r <= i_rule_read;
    end
  end

  always_ff @(posedge i_clk) begin
    rule_sub_r  <= i_rule_sub;
    rule_addr_r <= i_rule_addr;
  end

  thr_correlator_rules u_rules (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_push),
      .i_entry     (i_entry),
      .i_marker    (i_marker),
      .o_room      (o_room),
      .o_fire_valid(o_fire_valid),
      .i_fire_ready(i_fire_ready),
      .o_fire      (o_fire),
      .i_rule_write(i_rule_write),
      .i_rule_read (rule_read_r),
      .i_rule_sub  (rule_sub_r),
      .i_rule_addr (rule_addr_r),
      .i_rule_data (i_rule_data),
      .o_rule_data (o_rule_data)
  );

endmodule
