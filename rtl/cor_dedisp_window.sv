// Dedispersion window buffer

module cor_dedisp_window
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fetched beats
    input logic i_wr_en,
    input logic i_wr_half,
    input logic [WIN_BANK_W-1:0] i_wr_bank,
    input logic [WIN_DEPTH_W-1:0] i_wr_addr,
    input logic [FFT_LANES-1:0] i_wr_lane_en,
    input logic [AXI_DATA_W-1:0] i_wr_data,

    // Row reads of one channel
    input logic i_rd_en,
    input logic i_rd_half,
    input logic [WIN_BANKS-1:0][WIN_DEPTH_W-1:0] i_rd_addr,
    input logic [1:0] i_rd_lane,
    output logic [WIN_BANKS-1:0][UNIT_BITS-1:0] o_rd_data
);

  logic [1:0][WIN_BANKS-1:0][FFT_LANES-1:0][UNIT_BITS-1:0] ram_rdata;
  logic rd_half_r;
  logic [1:0] rd_lane_r;

  // Place one RAM per half, bank and lane
  for (genvar h = 0; h < 2; h++) begin : g_half
    for (genvar b = 0; b < WIN_BANKS; b++) begin : g_bank
      for (genvar l = 0; l < FFT_LANES; l++) begin : g_lane
        logic write;
        logic read;

        assign write = i_wr_en && (i_wr_half == 1'(h)) && (i_wr_bank == WIN_BANK_W'(b)) &&
            i_wr_lane_en[l];
        assign read = i_rd_en && (i_rd_half == 1'(h));

        cor_ram_sp #(
            .DEPTH(WIN_DEPTH),
            .WIDTH(UNIT_BITS)
        ) u_ram (
            .clk(clk),
            .i_en(write || read),
            .i_we(write),
            .i_addr(write ? i_wr_addr : i_rd_addr[b]),
            .i_wdata(i_wr_data[l*UNIT_BITS+:UNIT_BITS]),
            .o_rdata(ram_rdata[h][b][l])
        );
      end
    end
  end

  // Remember the half and lane of the read
  always_ff @(posedge clk) begin
    if (i_rd_en) begin
      rd_half_r <= i_rd_half;
      rd_lane_r <= i_rd_lane;
    end
  end

  // Select the read lane
  always_comb begin
    for (int b = 0; b < WIN_BANKS; b++) begin
      o_rd_data[b] = ram_rdata[rd_half_r][b][rd_lane_r];
    end
  end

`ifndef SYNTHESIS
  // Fetch and accumulate never share a half
  a_half_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(i_wr_en && i_rd_en && (i_wr_half == i_rd_half)));
`endif

endmodule
