// ASAP7 single-port macro tile

module cor_asap7_sp_tile
  import cor_asap7_pkg::*;
#(
    parameter cor_sp_macro_e MACRO = SP_256X32,
    localparam int DEPTH = SP_DEPTH[MACRO],
    localparam int WIDTH = SP_WIDTH[MACRO],
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic i_en,
    input logic i_we,
    input logic [ADDR_W-1:0] i_addr,
    input logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  if (MACRO == SP_2048X39) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk(clk),
        .ce_in(i_en),
        .we_in(i_we),
        .addr_in(i_addr),
        .wd_in(i_wdata),
        .rd_out(o_rdata)
    );
  end else if (MACRO == SP_256X256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk(clk),
        .ce_in(i_en),
        .we_in(i_we),
        .addr_in(i_addr),
        .wd_in(i_wdata),
        .rd_out(o_rdata)
    );
  end else if (MACRO == SP_256X32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk(clk),
        .ce_in(i_en),
        .we_in(i_we),
        .addr_in(i_addr),
        .wd_in(i_wdata),
        .rd_out(o_rdata)
    );
  end else begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk(clk),
        .ce_in(i_en),
        .we_in(i_we),
        .addr_in(i_addr),
        .wd_in(i_wdata),
        .rd_out(o_rdata)
    );
  end

endmodule
