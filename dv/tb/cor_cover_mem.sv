// Memory manager cover points

module cor_cover_mem
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_WR_CLIENTS-1:0] i_wr_resp_valid,
    input logic [NUM_WR_CLIENTS-1:0] i_wr_resp_err,
    input logic [NUM_RD_CLIENTS-1:0] i_rd_data_valid,
    input logic [NUM_RD_CLIENTS-1:0] i_rd_err,
    input logic [NUM_OWNERS-1:0] i_owner_fault,
    input cor_fault_e i_owner_fault_cause[NUM_OWNERS],
    input logic i_traffic
);

  logic mixed_faults;
  logic window_fault;
  logic resp_fault;
  logic rst_n_r;

  // Find two owners faulting in one clock with different causes
  always_comb begin
    mixed_faults = 1'b0;
    window_fault = 1'b0;
    resp_fault   = 1'b0;
    for (int owner = 0; owner < NUM_OWNERS; owner++) begin
      window_fault = window_fault || (i_owner_fault[owner] && (i_owner_fault_cause[owner] == FAULT_WINDOW));
      resp_fault = resp_fault || (i_owner_fault[owner] && (i_owner_fault_cause[owner] == FAULT_AXI_RESP));
    end
    for (int first = 0; first < NUM_OWNERS; first++) begin
      for (int second = first + 1; second < NUM_OWNERS; second++) begin
        if (i_owner_fault[first] && i_owner_fault[second] &&
            (i_owner_fault_cause[first] != i_owner_fault_cause[second])) begin
          mixed_faults = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    rst_n_r <= rst_n;
  end

  // Error responses per client
  covergroup cg_error with function sample (cor_client_e client);
    cp_client: coverpoint client {
      bins ring = {CLIENT_RING};
      bins filterbank_0 = {CLIENT_FB0};
      bins filterbank_1 = {CLIENT_FB1};
      bins filterbank_2 = {CLIENT_FB2};
      bins filterbank_3 = {CLIENT_FB3};
      bins record_write = {CLIENT_HIST_WR};
      bins tree_write = {CLIENT_TREE_WR};
      bins window_fetch = {CLIENT_FETCH};
      bins record_read = {CLIENT_HIST_RD};
      bins dump = {CLIENT_DUMP};
      bins tree_read = {CLIENT_TREE_RD};
    }
  endgroup

  cg_error error_cg = new();

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
        if (i_wr_resp_valid[client] && i_wr_resp_err[client]) begin
          error_cg.sample(cor_client_e'(client));
        end
      end
      for (int client = 0; client < NUM_RD_CLIENTS; client++) begin
        if (i_rd_data_valid[client] && i_rd_err[client]) begin
          error_cg.sample(cor_client_e'(CLIENT_FETCH + client));
        end
      end
    end
  end

  // Fault causes of the memory manager
  cover_mem_fault_window :
  cover property (@(posedge clk) disable iff (!rst_n) window_fault);
  cover_mem_fault_axi_resp :
  cover property (@(posedge clk) disable iff (!rst_n) resp_fault);

  // Faults of two owners in one clock
  cover_two_faults_mixed :
  cover property (@(posedge clk) disable iff (!rst_n) mixed_faults);

  // Reset in mid-traffic
  cover_reset_mid_traffic :
  cover property (@(posedge clk) rst_n_r && !rst_n && i_traffic);

endmodule
