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
  localparam int TERM_STAGES = STOKES_STAGES - CROSS_STAGES;

  logic [PRODUCTS-1:0][FFT_W-1:0] multiplicand;
  logic [PRODUCTS-1:0][FFT_W-1:0] multiplier;
  logic [PRODUCTS-1:0] product_valid;
  logic [PRODUCTS-1:0][CROSS_PRODUCT_W-1:0] product;
  logic signed [STOKES_SUM_W-1:0] wide[PRODUCTS];
  logic signed [STOKES_Q_SUM_W-1:0] x_square_r[2];
  logic signed [STOKES_Q_SUM_W-1:0] y_square_r[2];
  logic signed [STOKES_SUM_W-1:0] u_sum_r;
  logic signed [STOKES_SUM_W-1:0] v_sum_r;
  logic signed [STOKES_Q_SUM_W-1:0] q_sum_r;
  logic signed [STOKES_W-1:0] u_round_r;
  logic signed [STOKES_W-1:0] v_round_r;
  logic signed [STOKES_W-1:0] q_r;
  logic signed [STOKES_W-1:0] u_r;
  logic signed [STOKES_W-1:0] v_r;
  logic [TERM_STAGES-1:0] valid_r;

  // Divide by 2^shift and round to nearest, ties away from zero. The kept
  // bits take a carry decided by the dropped bits and the sign, so only an
  // incrementer follows the register of the sum.
  function automatic logic signed [STOKES_W-1:0] round_away(logic signed [STOKES_SUM_W-1:0] value,
                                                           int shift);
    logic [STOKES_SUM_W-1:0] dropped;
    logic [STOKES_SUM_W-1:0] half;
    logic up;
    dropped = value & ((STOKES_SUM_W'(1) << shift) - 1);
    half = STOKES_SUM_W'(1) << (shift - 1);
    up = (dropped > half) || (dropped == half && !value[STOKES_SUM_W-1]);
    return STOKES_W'(value >>> shift) + STOKES_W'(up);
  endfunction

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

  // Add the products
  for (genvar index = 0; index < PRODUCTS; index++) begin : g_wide
    assign wide[index] = STOKES_SUM_W'(signed'(product[index]));
  end

  always_ff @(posedge clk) begin
    u_sum_r <= wide[XR_YR] + wide[XI_YI];
    v_sum_r <= wide[XR_YI] - wide[XI_YR];
  end

  // Scale U and V to the power LSB, then wait for Q
  always_ff @(posedge clk) begin
    u_round_r <= round_away(u_sum_r, STOKES_CROSS_SHIFT);
    v_round_r <= round_away(v_sum_r, STOKES_CROSS_SHIFT);
    u_r <= u_round_r;
    v_r <= v_round_r;
  end

  // Register the squares first, because a sum of four does not fit the
  // clock behind the port's input delay
  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      x_square_r[part] <= STOKES_Q_SUM_W'(i_square_x[part]);
      y_square_r[part] <= STOKES_Q_SUM_W'(i_square_y[part]);
    end
  end

  // Take the difference of the square sums and scale it
  always_ff @(posedge clk) begin
    q_sum_r <= x_square_r[0] + x_square_r[1] - y_square_r[0] - y_square_r[1];
    q_r <= round_away(STOKES_SUM_W'(q_sum_r), POWER_SHIFT);
  end

  // Track valid beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[TERM_STAGES-2:0], product_valid[XR_YR]};
    end
  end

  assign o_valid = valid_r[TERM_STAGES-1];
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
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_valid |-> ##STOKES_STAGES o_valid);

  a_gap_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !i_valid |-> ##STOKES_STAGES !o_valid);

  // Scaled terms fit the output without wrapping
  function automatic bit fits(logic signed [STOKES_SUM_W-1:0] value, int shift);
    longint scaled;
    scaled = longint'(value) >>> shift;
    return scaled >= -(longint'(1) <<< (STOKES_W - 1)) && scaled < (longint'(1) <<< (STOKES_W - 1)) - 1;
  endfunction

  a_u_fits :
  assert property (@(posedge clk) disable iff (!rst_n) valid_r[0] |-> fits(u_sum_r, STOKES_CROSS_SHIFT));

  a_v_fits :
  assert property (@(posedge clk) disable iff (!rst_n) valid_r[0] |-> fits(v_sum_r, STOKES_CROSS_SHIFT));

  a_q_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_r[1] |-> fits(STOKES_SUM_W'(q_sum_r), POWER_SHIFT));
`endif

endmodule
