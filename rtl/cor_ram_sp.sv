// Single-port RAM wrapper

module cor_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic i_en,
    input logic i_we,
    input logic [ADDR_W-1:0] i_addr,
    input logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Read or write one word
  always_ff @(posedge clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;

endmodule
