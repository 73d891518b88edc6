// Pipelined 26 x 26 multiplier

module cor_normalize_mul
  import cor_normalize_pkg::*;
(
    input logic clk,
    input logic [MUL_W-1:0] i_a,
    input logic [MUL_W-1:0] i_b,
    output logic [2*MUL_W-1:0] o_product
);

  localparam int HALF_W = MUL_W / 2;
  localparam int PART_W = 2 * HALF_W;

  logic [PART_W-1:0] low_low_r;
  logic [PART_W-1:0] low_high_r;
  logic [PART_W-1:0] high_low_r;
  logic [PART_W-1:0] high_high_r;
  logic [PART_W-1:0] low2_r;
  logic [PART_W:0] middle2_r;
  logic [PART_W-1:0] high2_r;
  logic [PART_W:0] low3_r;
  logic [PART_W-1:0] high3_r;
  logic [2*MUL_W-1:0] product_r;

  // Form the four half products
  always_ff @(posedge clk) begin
    low_low_r   <= i_a[HALF_W-1:0] * i_b[HALF_W-1:0];
    low_high_r  <= i_a[HALF_W-1:0] * i_b[MUL_W-1:HALF_W];
    high_low_r  <= i_a[MUL_W-1:HALF_W] * i_b[HALF_W-1:0];
    high_high_r <= i_a[MUL_W-1:HALF_W] * i_b[MUL_W-1:HALF_W];
  end

  // Add the cross terms
  always_ff @(posedge clk) begin
    low2_r <= low_low_r;
    middle2_r <= (PART_W + 1)'(low_high_r) + (PART_W + 1)'(high_low_r);
    high2_r <= high_high_r;
  end

  // Add the cross sum into both halves
  always_ff @(posedge clk) begin
    low3_r  <= (PART_W + 1)'(low2_r) + (PART_W + 1)'({middle2_r[HALF_W-1:0], HALF_W'(0)});
    high3_r <= high2_r + PART_W'(middle2_r[PART_W:HALF_W]);
  end

  // Carry into the high half
  always_ff @(posedge clk) begin
    product_r <= {high3_r + PART_W'(low3_r[PART_W]), low3_r[PART_W-1:0]};
  end

  assign o_product = product_r;

endmodule
