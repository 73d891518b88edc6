// Memory client

module cor_tb_mem_client
  import cor_pkg::*;
  import cor_tb_pkg::*;
  import cor_tb_mem_pkg::*;
#(
    parameter int DATA_W = AXI_DATA_W,
    parameter int DECIDE_MIN = 1,
    parameter int DECIDE_MAX = 3,
    parameter int MAX_READS = 1024,
    parameter int MAX_WRITES = 1024,
    parameter int unsigned SEED_SALT = 32'h3E30
) (
    input logic clk,
    input logic rst_n,
    input int i_latency_min,
    input int i_latency_max,

    // Read client
    input logic i_rd_req_valid,
    input logic i_rd_req_ready,
    input cor_mem_req_t i_rd_req,
    output logic o_rd_req_pass,
    output logic o_rd_req_fault,
    output int o_rd_decision_tag,
    output logic o_rd_data_valid,
    output logic [DATA_W-1:0] o_rd_data,
    output logic o_rd_last,
    output logic o_rd_err,
    output int o_rd_data_tag,

    // Write client, data pulled after the decision
    input logic i_wr_req_valid,
    input logic i_wr_req_ready,
    input cor_mem_req_t i_wr_req,
    output logic o_wr_req_pass,
    output logic o_wr_req_fault,
    input logic i_wr_data_valid,
    output logic o_wr_data_ready,
    input logic [DATA_W-1:0] i_wr_data,
    output logic o_wr_resp_valid,
    output logic o_wr_resp_err,

    output int o_errors
);

  cor_tb_mem_hooks #(DATA_W) hooks;
  cor_tb_mem_model #(DATA_W) model;
  longint cycle = 0;
  logic owed_r;

  initial begin
    cor_tb_rng rng;
    rng = new(plusarg_seed(SEED_SALT));
    model = new(rng);
    model.decide_min = DECIDE_MIN;
    model.decide_max = DECIDE_MAX;
    model.max_reads = MAX_READS;
    model.max_writes = MAX_WRITES;
  end

  assign o_wr_data_ready = rst_n && owed_r && i_wr_data_valid;

  // A plain always, because the initial block above also writes the model
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      model.clear();
    end else begin
      model.hooks = hooks;
      model.rd_latency_min = i_latency_min;
      model.rd_latency_max = i_latency_max;
      model.wr_latency_min = i_latency_min;
      model.wr_latency_max = i_latency_max;
      model.clock(cycle, i_rd_req_valid && i_rd_req_ready, i_rd_req, i_wr_req_valid && i_wr_req_ready,
                  i_wr_req, o_wr_data_ready, i_wr_data);
    end
    o_rd_req_pass <= model.rd_pass;
    o_rd_req_fault <= model.rd_fault;
    o_rd_decision_tag <= model.rd_decision_tag;
    o_rd_data_valid <= model.rd_data_valid;
    o_rd_data <= model.rd_data;
    o_rd_last <= model.rd_last;
    o_rd_err <= model.rd_err;
    o_rd_data_tag <= model.rd_data_tag;
    o_wr_req_pass <= model.wr_pass;
    o_wr_req_fault <= model.wr_fault;
    o_wr_resp_valid <= model.wr_resp_valid;
    o_wr_resp_err <= model.wr_resp_err;
    owed_r <= model.owed() != 0;
    o_errors <= model.errors;
  end

endmodule
