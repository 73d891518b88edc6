// Control port cover points

module cor_cover_axil (
    input logic clk,
    input logic rst_n,
    input logic i_access
);

  logic rst_n_r;

  always_ff @(posedge clk) begin
    rst_n_r <= rst_n;
  end

  // Access in the first clock after reset
  cover_access_after_reset :
  cover property (@(posedge clk) rst_n && !rst_n_r && i_access);

endmodule
