// Synchronous FIFO

module cor_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic i_valid,
    output logic o_ready,
    input logic [WIDTH-1:0] i_data,
    output logic o_valid,
    input logic i_ready,
    output logic [WIDTH-1:0] o_data,
    output logic [LEVEL_W-1:0] o_level
);

endmodule
