// Event counter

module cor_regs_counter #(
    parameter int COUNT_W = 32,
    parameter int INC_W = 1,
    parameter bit SATURATE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic [INC_W-1:0] i_inc,
    output logic [COUNT_W-1:0] o_count
);

  logic [COUNT_W-1:0] count_r;
  logic [INC_W-1:0] inc_r;
  logic [INC_W:0] low_sum;
  logic overflow;

  // Detect overflow from the low bits and an all-ones top, off the carry chain
  assign low_sum  = {1'b0, count_r[INC_W-1:0]} + (INC_W + 1)'(inc_r);
  assign overflow = (&count_r[COUNT_W-1:INC_W]) && low_sum[INC_W];

  // Register the events, then add them, stopping at all ones
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_r   <= '0;
      count_r <= '0;
    end else begin
      inc_r <= i_inc;
      if (SATURATE && overflow) begin
        count_r <= '1;
      end else begin
        count_r <= count_r + COUNT_W'(inc_r);
      end
    end
  end

  assign o_count = count_r;

`ifndef SYNTHESIS
  // Never moves backwards while saturating
  if (SATURATE) begin : g_monotonic
    a_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> count_r >= $past(
        count_r
    ));
  end
`endif

endmodule
