// Single-port RAM wrapper

module cor_ram_sp
  import cor_asap7_pkg::*;
#(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic i_en,
    input logic i_we,
    input logic [ADDR_W-1:0] i_addr,
    input logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  // A read returns its word in the next clock, and o_rdata then holds it until
  // the next read. A write leaves o_rdata unchanged. The wrapper has no reset,
  // so it carries no assertions that random state before reset could trip.
  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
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

  end else begin : g_macros
    localparam cor_sp_macro_e MACRO = sp_macro(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = SP_DEPTH[MACRO];
    localparam int MACRO_WIDTH = SP_WIDTH[MACRO];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * MACRO_WIDTH;
    localparam int SPARE_ROWS = 2 ** ROW_W - ROWS;

    logic [MACRO_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] rd_row_r;
    logic [PAD_W-1:0] wdata_padded;
    // Bits above WIDTH in the last column of tiles are written as zero and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2**ROW_W-1:0][PAD_W-1:0] rdata_rows;
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the address into tile row and word
    if (ROWS > 1) begin : g_rows
      assign row = i_addr[ADDR_W-1:MACRO_ADDR_W];
      assign tile_addr = i_addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign row = '0;
      assign tile_addr = MACRO_ADDR_W'(i_addr);
    end

    assign wdata_padded = PAD_W'(i_wdata);

    // Place the tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_en;

      assign row_en = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        cor_asap7_sp_tile #(
            .MACRO(MACRO)
        ) u_tile (
            .clk(clk),
            .i_en(row_en),
            .i_we(i_we),
            .i_addr(tile_addr),
            .i_wdata(wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .o_rdata(rdata_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Tie off the rows past DEPTH so every row index reads a defined value
    if (SPARE_ROWS > 0) begin : g_spare
      assign rdata_rows[2**ROW_W-1:ROWS] = '0;
    end

    // Remember which row was read
    always_ff @(posedge clk) begin
      if (i_en && !i_we) begin
        rd_row_r <= row;
      end
    end

    assign o_rdata = rdata_rows[rd_row_r][WIDTH-1:0];
  end

endmodule
