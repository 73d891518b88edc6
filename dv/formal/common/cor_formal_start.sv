// Formal start in reset

module cor_formal_start (
    input  logic clk,
    input  logic rst_n,
    output logic o_started,
    output logic o_live
);

  // Initial values mark the first clock for the proof only
  logic started_r = 1'b0;
  logic live_r = 1'b0;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
    live_r <= rst_n;
  end

  // Hold reset in the first clock
  always_comb begin
    if (!started_r) begin
      assume (!rst_n);
    end
  end

  assign o_started = started_r;
  assign o_live = live_r;

endmodule
