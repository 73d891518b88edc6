// Twiddle lookup from octant tables

module cor_fft_twgen
  import cor_pkg::*;
  import cor_fft_const_pkg::*;
#(
    parameter  bit RADIX3  = 1'b0,
    localparam int INDEX_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic [INDEX_W-1:0] i_index,
    output logic signed [TW_W-1:0] o_re,
    output logic signed [TW_W-1:0] o_im
);

  localparam int CIRCLE = RADIX3 ? TW_R3_CIRCLE : TW_BIG_CIRCLE;
  localparam int QUARTER = CIRCLE / 4;
  localparam int EIGHTH = CIRCLE / 8;
  localparam int OCTANT_W = RADIX3 ? TW_R3_INDEX_W : TW_BIG_INDEX_W;

  logic [1:0] quadrant;
  logic [INDEX_W-1:0] in_quadrant;
  logic [OCTANT_W-1:0] folded;
  logic swap;
  logic [2*TW_MAG_W-1:0] entry;
  logic [2*TW_MAG_W-1:0] entry_r;
  logic [1:0] quadrant_r;
  logic swap_r;
  logic signed [TW_W-1:0] cos_value;
  logic signed [TW_W-1:0] sin_value;

  // Split the angle into quadrant and folded octant index
  always_comb begin
    quadrant = 2'd0;
    for (int quarter = 1; quarter < 4; quarter++) begin
      if (i_index >= INDEX_W'(quarter * QUARTER)) begin
        quadrant = 2'(quarter);
      end
    end
    in_quadrant = i_index - INDEX_W'(quadrant) * INDEX_W'(QUARTER);
    swap = in_quadrant > INDEX_W'(EIGHTH);
    folded = OCTANT_W'(swap ? INDEX_W'(QUARTER) - in_quadrant : in_quadrant);
  end

  // Read the octant table
  if (RADIX3) begin : g_r3_table
    assign entry = tw_r3_octant(folded);
  end else begin : g_big_table
    assign entry = tw_big_octant(folded);
  end

  always_ff @(posedge clk) begin
    entry_r <= entry;
    quadrant_r <= quadrant;
    swap_r <= swap;
  end

  // Unfold into cos and sin of the full angle
  always_comb begin
    logic signed [TW_W-1:0] first;
    logic signed [TW_W-1:0] second;
    first  = TW_W'(entry_r[2*TW_MAG_W-1:TW_MAG_W]);
    second = TW_W'(entry_r[TW_MAG_W-1:0]);
    if (swap_r) begin
      {first, second} = {second, first};
    end
    unique case (quadrant_r)
      2'd0: {cos_value, sin_value} = {first, second};
      2'd1: {cos_value, sin_value} = {-second, first};
      2'd2: {cos_value, sin_value} = {-first, -second};
      default: {cos_value, sin_value} = {second, -first};
    endcase
  end

  // Register the twiddle exp(-j angle)
  always_ff @(posedge clk) begin
    o_re <= cos_value;
    o_im <= -sin_value;
  end

  logic unused_reset;
  assign unused_reset = rst_n;

endmodule
