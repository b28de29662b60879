// Skid buffer

module thr_skid #(
    parameter int WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic push;
  logic head_free;
  logic head_valid_r;
  logic [WIDTH-1:0] head_data_r;
  logic skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;

  assign o_ready = !skid_valid_r;
  assign push = i_valid && o_ready;
  assign head_free = !head_valid_r || i_ready;

  // Move words through head and skid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (head_free) begin
      head_valid_r <= skid_valid_r || push;
      skid_valid_r <= 1'b0;
    end else if (push) begin
      skid_valid_r <= 1'b1;
    end
  end

  // Load the data registers
  always_ff @(posedge i_clk) begin
    if (head_free) begin
      head_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
    if (!head_free && push) begin
      skid_data_r <= i_data;
    end
  end

  assign o_valid = head_valid_r;
  assign o_data  = head_data_r;

  // Verible splits system calls inside properties, so the assertions are
  // kept out of the formatter.
  // verilog_format: off
`ifndef SYNTHESIS
  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !o_ready |=> i_valid && $stable(i_data));

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_data));

  a_skid_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_valid_r |-> head_valid_r);
`endif
  // verilog_format: on

endmodule
