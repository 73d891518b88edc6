// Accumulator cover points

module cor_cover_accum (
    input logic clk,
    input logic rst_n,
    input logic i_waiting
);

  localparam int COUNT_W = 16;

  logic waiting_r;
  logic [COUNT_W-1:0] wait_count_r;
  logic wait_end;

  // Count the clocks of each wait inside a job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_r <= 1'b0;
      wait_count_r <= '0;
    end else begin
      waiting_r <= i_waiting;
      if (i_waiting) begin
        wait_count_r <= waiting_r ? wait_count_r + 1'b1 : COUNT_W'(1);
      end
    end
  end

  assign wait_end = waiting_r && !i_waiting;

  // Stalls of odd and even length
  cover_accum_stall_odd :
  cover property (@(posedge clk) disable iff (!rst_n) wait_end && wait_count_r[0]);
  cover_accum_stall_even :
  cover property (@(posedge clk) disable iff (!rst_n) wait_end && !wait_count_r[0]);

endmodule
