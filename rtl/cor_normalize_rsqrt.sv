// Reciprocal square root by table

module cor_normalize_rsqrt
  import cor_normalize_pkg::*;
(
    input logic clk,
    // Reset only qualifies the assertion, the pipeline holds data alone
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic [  VAR_W-1:0] i_variance,
    output logic [RSQRT_W-1:0] o_mantissa,
    output logic [  EXP_W-1:0] o_exponent,
    output logic               o_zero
);

  localparam int POS_W = $clog2(VAR_W);

  logic [POS_W-1:0] msb;
  logic [POS_W-1:0] msb_r;
  logic [VAR_W-1:0] variance_r;
  logic zero_r;
  logic [RSQRT_INDEX_W-1:0] index;
  logic [RSQRT_INDEX_W-1:0] index_r;
  logic [EXP_W-1:0] exponent_r;
  logic [EXP_W-1:0] exponent_out_r;
  logic zero_index_r;
  logic zero_out_r;
  logic [RSQRT_W-1:0] mantissa_r;

  // Find the leading one
  always_comb begin
    msb = '0;
    for (int bit_index = 0; bit_index < VAR_W; bit_index++) begin
      if (i_variance[bit_index]) msb = POS_W'(bit_index);
    end
  end

  always_ff @(posedge clk) begin
    msb_r <= msb;
    variance_r <= i_variance;
    zero_r <= (i_variance == '0);
  end

  // Align to an even power so that f = v / 4^e lies in [1, 4)
  always_comb begin
    logic [POS_W:0] even;
    even = {1'b0, msb_r[POS_W-1:1], 1'b0};
    index = (even >= (POS_W + 1)'(RSQRT_INDEX_W - 2)) ?
        RSQRT_INDEX_W'(variance_r >> (even - (POS_W + 1)'(RSQRT_INDEX_W - 2))) :
        RSQRT_INDEX_W'(variance_r << ((POS_W + 1)'(RSQRT_INDEX_W - 2) - even));
  end

  always_ff @(posedge clk) begin
    index_r <= index;
    exponent_r <= EXP_W'(msb_r >> 1);
    zero_index_r <= zero_r;
  end

  // Look up the mantissa
  always_ff @(posedge clk) begin
    mantissa_r <= '0;
    for (int entry = 0; entry < RSQRT_ENTRIES; entry++) begin
      if (index_r == RSQRT_INDEX_W'(entry + RSQRT_FIRST)) mantissa_r <= rsqrt_entry(entry);
    end
    exponent_out_r <= exponent_r;
    zero_out_r <= zero_index_r;
  end

  assign o_mantissa = mantissa_r;
  assign o_exponent = exponent_out_r;
  assign o_zero = zero_out_r;

`ifndef SYNTHESIS
  // A non-zero variance always lands in the table
  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) !zero_index_r |-> index_r >= RSQRT_INDEX_W'(RSQRT_FIRST));
`endif

endmodule
