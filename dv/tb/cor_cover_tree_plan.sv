// Tree job and plan fault cover points

module cor_cover_tree_plan
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_fault_valid,
    input cor_plan_rule_e i_fault_rule,
    input logic i_limit_stop,
    input logic [CHARGE_W-1:0] i_charge,
    input logic i_done_end,
    input logic [JOB_ENTRIES_W-1:0] i_entries,
    input logic [JOB_ROOTS_W-1:0] i_roots,
    input logic i_last_of_block
);

  // Plan fault rules
  covergroup cg_plan with function sample (cor_plan_rule_e rule);
    cp_rule: coverpoint rule {
      bins leaf_channel = {PLAN_LEAF_CHAN};
      bins leaf_shift = {PLAN_LEAF_SHIFT};
      bins row_shift = {PLAN_ROW_SHIFT};
      bins ring = {PLAN_RING};
      bins root = {PLAN_ROOT};
      bins time_limit = {PLAN_TIME};
    }
  endgroup

  cg_plan plan_cg = new();

  always_ff @(posedge clk) begin
    if (rst_n && i_fault_valid) begin
      plan_cg.sample(i_fault_rule);
    end
  end

  // Time limit at four times a charge above K_block, not at the floor
  cover_tree_limit_charge :
  cover property (@(posedge clk) disable iff (!rst_n) i_limit_stop && (32'(i_charge) > K_BLOCK));

  // Job cut by its 64th root alone
  cover_tree_job_64_roots :
  cover property (@(posedge clk) disable iff (!rst_n)
      i_done_end && (32'(i_roots) == JOB_ROOTS_MAX) && (32'(i_entries) < JOB_ENTRIES_MAX) && !i_last_of_block);

endmodule
