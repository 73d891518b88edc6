// Scheduler cover points

module cor_cover_sched
  import cor_pkg::*;
#(
    parameter int CREDIT_W   = 32,
    parameter int CREDIT_MAX = 1
) (
    input logic clk,
    input logic rst_n,
    input logic i_grant,
    input logic i_fallback,
    input logic i_unequal,
    input logic i_fetch_bound,
    input logic signed [CREDIT_W-1:0] i_credit[NUM_INST],
    input logic i_late_pay
);

  logic credit_top;
  logic credit_bottom;

  // Find a credit at either bound
  always_comb begin
    credit_top = 1'b0;
    credit_bottom = 1'b0;
    for (int inst = 0; inst < NUM_INST; inst++) begin
      credit_top = credit_top || (i_credit[inst] == CREDIT_W'(CREDIT_MAX));
      credit_bottom = credit_bottom || (i_credit[inst] == -CREDIT_W'(CREDIT_MAX));
    end
  end

  // Grants and credits
  cover_sched_fallback :
  cover property (@(posedge clk) disable iff (!rst_n) i_grant && i_fallback);
  cover_credit_top :
  cover property (@(posedge clk) disable iff (!rst_n) credit_top);
  cover_credit_bottom :
  cover property (@(posedge clk) disable iff (!rst_n) credit_bottom);

  // Job shapes
  cover_job_unequal :
  cover property (@(posedge clk) disable iff (!rst_n) i_grant && i_unequal);
  cover_job_fetch_bound :
  cover property (@(posedge clk) disable iff (!rst_n) i_grant && i_fetch_bound);

  // Tree job overrun charged at its end
  cover_tree_late_payment :
  cover property (@(posedge clk) disable iff (!rst_n) i_late_pay);

endmodule
