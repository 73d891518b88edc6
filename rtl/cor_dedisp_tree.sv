// Tree dedispersion executor

module cor_dedisp_tree
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Granted jobs
    input logic i_job_valid,
    output logic o_job_ready,
    input cor_tree_job_t i_job,

    // Job ends
    output logic o_job_end_valid,
    output cor_tree_job_end_t o_job_end,

    // Kills, and row writes still unanswered
    input  logic [NUM_INST-1:0] i_kill,
    output logic [NUM_INST-1:0] o_write_busy,

    // Faults
    output logic o_plan_fault_valid,
    output cor_tree_plan_fault_t o_plan_fault,
    output logic [NUM_INST-1:0] o_fault,

    // Saturated samples
    output logic o_sat_valid,
    output logic [INST_W-1:0] o_sat_inst,
    output logic [SAT_COUNT_W-1:0] o_sat_count,

    // Memory read client
    output logic o_rd_req_valid,
    input logic i_rd_req_ready,
    output cor_mem_req_t o_rd_req,
    input logic i_rd_data_valid,
    input logic [AXI_DATA_W-1:0] i_rd_data,
    input logic i_rd_last,
    input logic i_rd_err,
    input logic i_rd_req_fault,
    input logic i_rd_req_pass,

    // Memory write client
    output logic o_wr_req_valid,
    input logic i_wr_req_ready,
    output cor_mem_req_t o_wr_req,
    output logic o_wr_data_valid,
    input logic i_wr_data_ready,
    output logic [AXI_DATA_W-1:0] o_wr_data,
    input logic i_wr_resp_valid,
    input logic i_wr_resp_err,
    input logic i_wr_req_fault,
    input logic i_wr_req_pass,

    // Leaf loads through the window fetch
    output logic o_leaf_load_valid,
    input logic i_leaf_load_ready,
    output cor_tree_leaf_load_t o_leaf_load,
    input logic [1:0] i_leaf_loaded,
    output logic [1:0] o_leaf_release,

    // Window buffer reads
    output logic o_win_rd_en,
    output logic o_win_rd_half,
    output logic [WIN_BANKS-1:0][WIN_DEPTH_W-1:0] o_win_rd_addr,
    output logic [1:0] o_win_rd_lane,
    input logic [WIN_BANKS-1:0][UNIT_BITS-1:0] i_win_rd_data,

    // Root rows to the drain
    output logic o_root_valid,
    input logic i_root_ready,
    output cor_tree_root_t o_root
);

  // Tie off until the body is written
  assign o_job_ready = 1'b0;
  assign o_job_end_valid = 1'b0;
  assign o_job_end = '0;
  assign o_write_busy = '0;
  assign o_plan_fault_valid = 1'b0;
  assign o_plan_fault = '0;
  assign o_fault = '0;
  assign o_sat_valid = 1'b0;
  assign o_sat_inst = '0;
  assign o_sat_count = '0;
  assign o_rd_req_valid = 1'b0;
  assign o_rd_req = '0;
  assign o_wr_req_valid = 1'b0;
  assign o_wr_req = '0;
  assign o_wr_data_valid = 1'b0;
  assign o_wr_data = '0;
  assign o_leaf_load_valid = 1'b0;
  assign o_leaf_load = '0;
  assign o_leaf_release = '0;
  assign o_win_rd_en = 1'b0;
  assign o_win_rd_half = 1'b0;
  assign o_win_rd_addr = '0;
  assign o_win_rd_lane = '0;
  assign o_root_valid = 1'b0;
  assign o_root = '0;

endmodule
