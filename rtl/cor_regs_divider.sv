// Serial restoring divider

module cor_regs_divider #(
    parameter int NUM_W = 32,
    parameter int DEN_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic i_start,
    input logic [NUM_W-1:0] i_num,
    input logic [DEN_W-1:0] i_den,
    output logic o_busy,
    output logic [NUM_W-1:0] o_quot,
    output logic [DEN_W-1:0] o_rem
);

  localparam int STEP_W = $clog2(NUM_W + 1);

  logic [STEP_W-1:0] steps_r;
  logic [NUM_W-1:0] quot_r;
  logic [DEN_W-1:0] rem_r;
  logic [DEN_W-1:0] den_r;
  logic [DEN_W:0] trial;
  logic [DEN_W:0] diff;

  // Shift one numerator bit into the remainder per clock
  assign trial = {rem_r, quot_r[NUM_W-1]};
  assign diff  = trial - {1'b0, den_r};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steps_r <= '0;
    end else if (i_start) begin
      steps_r <= STEP_W'(NUM_W);
    end else if (steps_r != '0) begin
      steps_r <= steps_r - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (i_start) begin
      quot_r <= i_num;
      rem_r  <= '0;
      den_r  <= i_den;
    end else if (steps_r != '0) begin
      if (!diff[DEN_W]) begin
        rem_r  <= diff[DEN_W-1:0];
        quot_r <= {quot_r[NUM_W-2:0], 1'b1};
      end else begin
        rem_r  <= trial[DEN_W-1:0];
        quot_r <= {quot_r[NUM_W-2:0], 1'b0};
      end
    end
  end

  assign o_busy = (steps_r != '0);
  assign o_quot = quot_r;
  assign o_rem  = rem_r;

`ifndef SYNTHESIS
  // Start only when idle
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> !o_busy);
`endif

endmodule
