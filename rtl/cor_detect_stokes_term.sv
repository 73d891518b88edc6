// Stokes Q, U and V terms of one channel

module cor_detect_stokes_term
  import cor_pkg::*;
  import cor_detect_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic i_valid,
    input cor_iq18_t i_x,
    input cor_iq18_t i_y,

    // Truncated squares of the I and Q parts of X and Y, in units of
    // 2^SQUARE_DROP_COLS. They belong to the beat that entered CROSS_STAGES
    // clocks earlier, which is when the detector's power path has them.
    input logic [1:0][SQUARE_W-1:0] i_square_x,
    input logic [1:0][SQUARE_W-1:0] i_square_y,

    output logic o_valid,
    output logic signed [STOKES_W-1:0] o_q,
    output logic signed [STOKES_W-1:0] o_u,
    output logic signed [STOKES_W-1:0] o_v
);

  localparam int PRODUCTS = 4;
  localparam int XR_YR = 0;
  localparam int XI_YI = 1;
  localparam int XR_YI = 2;
  localparam int XI_YR = 3;

  localparam logic signed [STOKES_SUM_W-1:0] CROSS_HALF = STOKES_SUM_W'(1) <<< (STOKES_CROSS_SHIFT - 1);
  localparam logic signed [STOKES_Q_SUM_W-1:0] Q_HALF = STOKES_Q_SUM_W'(1) <<< (POWER_SHIFT - 1);

  logic [PRODUCTS-1:0][FFT_W-1:0] multiplicand;
  logic [PRODUCTS-1:0][FFT_W-1:0] multiplier;
  logic [PRODUCTS-1:0] product_valid;
  logic [PRODUCTS-1:0][CROSS_PRODUCT_W-1:0] product;
  logic signed [STOKES_SUM_W-1:0] wide[PRODUCTS];
  logic signed [STOKES_SUM_W-1:0] u_sum;
  logic signed [STOKES_SUM_W-1:0] v_up;
  logic signed [STOKES_SUM_W-1:0] v_down;
  logic v_negative;
  logic signed [STOKES_Q_SUM_W-1:0] x_square[2];
  logic signed [STOKES_Q_SUM_W-1:0] y_square[2];
  logic signed [STOKES_Q_SUM_W-1:0] q_difference;
  logic signed [STOKES_Q_SUM_W-1:0] q_up;
  logic signed [STOKES_Q_SUM_W-1:0] q_down;
  logic q_negative;
  logic signed [STOKES_SUM_W-1:0] u_scaled;
  logic signed [STOKES_SUM_W-1:0] v_scaled;
  logic signed [STOKES_Q_SUM_W-1:0] q_scaled;
  logic signed [STOKES_W-1:0] q_r;
  logic signed [STOKES_W-1:0] u_r;
  logic signed [STOKES_W-1:0] v_r;
  logic valid_r;

  // Pair the operands of XrYr, XiYi, XrYi and XiYr
  assign multiplicand[XR_YR] = i_x.i;
  assign multiplier[XR_YR]   = i_y.i;
  assign multiplicand[XI_YI] = i_x.q;
  assign multiplier[XI_YI]   = i_y.q;
  assign multiplicand[XR_YI] = i_x.i;
  assign multiplier[XR_YI]   = i_y.q;
  assign multiplicand[XI_YR] = i_x.q;
  assign multiplier[XI_YR]   = i_y.i;

  // Multiply
  for (genvar index = 0; index < PRODUCTS; index++) begin : g_product
    cor_detect_cross u_cross (
        .clk(clk),
        .rst_n(rst_n),
        .i_valid(i_valid),
        .i_multiplicand(multiplicand[index]),
        .i_multiplier(multiplier[index]),
        .o_valid(product_valid[index]),
        .o_product(product[index])
    );
  end

  for (genvar index = 0; index < PRODUCTS; index++) begin : g_wide
    assign wide[index] = STOKES_SUM_W'(signed'(product[index]));
  end

  // Round U by adding the half. Each product carries the correction's
  // -2^5, so the sum is an odd multiple of 2^6 and never lands half way, and
  // this already gives ties away from zero.
  assign u_sum = wide[XR_YR] + wide[XI_YI] + CROSS_HALF;
  assign u_scaled = u_sum >>> STOKES_CROSS_SHIFT;

  // Round V and Q half away from zero. The sums for either sign and the
  // sign itself are formed side by side, so that no carry chain waits for
  // another.
  assign v_up = CROSS_HALF + wide[XR_YI] - wide[XI_YR];
  assign v_down = (CROSS_HALF - 1) + wide[XR_YI] - wide[XI_YR];
  assign v_negative = wide[XR_YI] < wide[XI_YR];
  assign v_scaled = (v_negative ? v_down : v_up) >>> STOKES_CROSS_SHIFT;

  for (genvar part = 0; part < 2; part++) begin : g_square
    assign x_square[part] = STOKES_Q_SUM_W'(i_square_x[part]);
    assign y_square[part] = STOKES_Q_SUM_W'(i_square_y[part]);
  end

  assign q_up = Q_HALF + x_square[0] + x_square[1] - y_square[0] - y_square[1];
  assign q_down = (Q_HALF - 1) + x_square[0] + x_square[1] - y_square[0] - y_square[1];
  assign q_difference = x_square[0] + x_square[1] - y_square[0] - y_square[1];
  assign q_negative = q_difference[STOKES_Q_SUM_W-1];
  assign q_scaled = (q_negative ? q_down : q_up) >>> POWER_SHIFT;

  always_ff @(posedge clk) begin
    q_r <= STOKES_W'(q_scaled);
    u_r <= STOKES_W'(u_scaled);
    v_r <= STOKES_W'(v_scaled);
  end

  // Track valid beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= product_valid[XR_YR];
    end
  end

  assign o_valid = valid_r;
  assign o_q = q_r;
  assign o_u = u_r;
  assign o_v = v_r;

`ifndef SYNTHESIS
  // The four multipliers run in step
  a_products_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      product_valid == '0 || product_valid == '1);

  // Every beat leaves exactly STOKES_STAGES clocks after it entered
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) i_valid |-> ##STOKES_STAGES o_valid);

  a_gap_latency :
  assert property (@(posedge clk) disable iff (!rst_n) !i_valid |-> ##STOKES_STAGES !o_valid);

  // U never lands half way
  a_u_no_tie :
  assert property (@(posedge clk) disable iff (!rst_n)
      product_valid[XR_YR] |-> u_sum[STOKES_CROSS_SHIFT-1:0] != '0);

  // Scaled terms fit the output without wrapping
  a_q_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      product_valid[XR_YR] |-> q_scaled == STOKES_Q_SUM_W'(signed'(STOKES_W'(q_scaled))));

  a_u_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      product_valid[XR_YR] |-> u_scaled == STOKES_SUM_W'(signed'(STOKES_W'(u_scaled))));

  a_v_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      product_valid[XR_YR] |-> v_scaled == STOKES_SUM_W'(signed'(STOKES_W'(v_scaled))));
`endif

endmodule
