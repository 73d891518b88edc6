// Two-port RAM with free read data

module cor_ram_1r1w #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic i_wr_en,
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic [WIDTH-1:0] i_wr_data,
    input logic i_rd_en,
    input logic [ADDR_W-1:0] i_rd_addr,
    output logic [WIDTH-1:0] o_rd_data
);

  // Read words, any value in any clock
  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign o_rd_data = free_data;

endmodule
