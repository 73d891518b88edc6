// Frame position after a stage delay

module cor_fft_track
  import cor_fft_pkg::*;
#(
    parameter int LAT_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic i_sof,
    input logic [LAT_W-1:0] i_latency,
    input logic [LOG2N_W-1:0] i_log2n,
    output logic o_sof,
    output logic o_valid,
    output logic [POS_W-1:0] o_pos
);

  logic pending_r;
  logic [LAT_W-1:0] count_r;
  logic running_r;
  logic [POS_W-1:0] pos_r;
  logic [POS_W-1:0] last_pos;

  // Count down the delay of the frame start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_r <= 1'b0;
      count_r   <= '0;
    end else if (i_sof) begin
      pending_r <= 1'b1;
      count_r   <= i_latency - 1'b1;
    end else if (pending_r) begin
      pending_r <= (count_r != '0);
      count_r   <= count_r - 1'b1;
    end
  end

  assign o_sof = pending_r && (count_r == '0);

  // Run for N/4 beats from the delayed start
  assign last_pos = POS_W'((1 << (i_log2n - LOG2N_W'(2))) - 1);
  assign o_valid = o_sof || running_r;
  assign o_pos = o_sof ? '0 : pos_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_r <= 1'b0;
      pos_r <= '0;
    end else if (o_valid) begin
      running_r <= (o_pos != last_pos);
      pos_r <= o_pos + 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Allow one frame start in flight
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) i_sof |-> !pending_r || o_sof);
`endif

endmodule
