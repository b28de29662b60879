// Past-valid flag for assertions

module thr_past_valid #(
    parameter int CYCLES = 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_past_valid
);

  // The flag is asserted once the CYCLES cycles before this one were all out
  // of reset. A property that looks back that far waits for it, because
  // disable iff covers only the cycles in which reset is low.
  logic [CYCLES-1:0] history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '0;
    end else begin
      history_r <= (history_r << 1) | CYCLES'(1);
    end
  end

  assign o_past_valid = history_r[CYCLES-1];

endmodule
