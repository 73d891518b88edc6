// ASAP7 two-port register file tile

module cor_asap7_rf_tile
  import cor_asap7_pkg::*;
#(
    parameter cor_rf_macro_e MACRO = RF_128X64,
    localparam int DEPTH = RF_DEPTH[MACRO],
    localparam int WIDTH = RF_WIDTH[MACRO],
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic i_wr_en,
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic [WIDTH-1:0] i_wr_data,
    input logic i_rd_en,
    input logic [ADDR_W-1:0] i_rd_addr,
    output logic [WIDTH-1:0] o_rd_data
);

  localparam logic [WIDTH-1:0] FULL_MASK = '1;

  if (MACRO == RF_128X64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk(clk),
        .ren_in(i_rd_en),
        .raddr_in(i_rd_addr),
        .rdata_out(o_rd_data),
        .wclk(clk),
        .wen_in(i_wr_en),
        .waddr_in(i_wr_addr),
        .wdata_in(i_wr_data),
        .wmask_in(FULL_MASK)
    );
  end else if (MACRO == RF_64X64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk(clk),
        .ren_in(i_rd_en),
        .raddr_in(i_rd_addr),
        .rdata_out(o_rd_data),
        .wclk(clk),
        .wen_in(i_wr_en),
        .waddr_in(i_wr_addr),
        .wdata_in(i_wr_data),
        .wmask_in(FULL_MASK)
    );
  end else begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk(clk),
        .ren_in(i_rd_en),
        .raddr_in(i_rd_addr),
        .rdata_out(o_rd_data),
        .wclk(clk),
        .wen_in(i_wr_en),
        .waddr_in(i_wr_addr),
        .wdata_in(i_wr_data),
        .wmask_in(FULL_MASK)
    );
  end

endmodule
