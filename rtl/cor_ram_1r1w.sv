// Two-port RAM wrapper, one read and one write port

module cor_ram_1r1w #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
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

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Write port
  always_ff @(posedge clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
  end

  // Read port, old data on a same-address collision
  always_ff @(posedge clk) begin
    if (i_rd_en) begin
      rdata_r <= mem_r[i_rd_addr];
    end
  end

  assign o_rd_data = rdata_r;

endmodule
