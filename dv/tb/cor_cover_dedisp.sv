// Engine cover points

module cor_cover_dedisp
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_INST-1:0] i_restart,
    input logic [NUM_INST-1:0] i_fault,
    input logic i_stale_done,
    input logic [INST_W-1:0] i_stale_inst
);

  logic [NUM_INST-1:0] by_fault_r;

  // Remember whether each instance was last stopped by a fault or a restart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      by_fault_r <= '0;
    end else begin
      by_fault_r <= (by_fault_r | i_fault) & ~(i_restart & ~i_fault);
    end
  end

  // Stale rows drained after a restart and after a fault
  cover_stale_row_restart :
  cover property (@(posedge clk) disable iff (!rst_n) i_stale_done && !by_fault_r[i_stale_inst]);
  cover_stale_row_fault :
  cover property (@(posedge clk) disable iff (!rst_n) i_stale_done && by_fault_r[i_stale_inst]);

endmodule
