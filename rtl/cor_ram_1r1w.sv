// Two-port RAM wrapper, one read and one write port

module cor_ram_1r1w
  import cor_asap7_pkg::*;
#(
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

  // A read returns its word in the next clock, and o_rd_data then holds it
  // until the next read. A read of the address written in the same clock
  // returns the old word. The wrapper has no reset, so it carries no
  // assertions that random state before reset could trip.
  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Write port
    always_ff @(posedge clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    // Read port
    always_ff @(posedge clk) begin
      if (i_rd_en) begin
        rdata_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rdata_r;

  end else begin : g_macros
    localparam cor_rf_macro_e MACRO = rf_macro(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = RF_DEPTH[MACRO];
    localparam int MACRO_WIDTH = RF_WIDTH[MACRO];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * MACRO_WIDTH;
    localparam int SPARE_ROWS = 2 ** ROW_W - ROWS;

    logic [MACRO_ADDR_W-1:0] wr_tile_addr;
    logic [MACRO_ADDR_W-1:0] rd_tile_addr;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] rd_row_r;
    logic [PAD_W-1:0] wr_data_padded;
    // Bits above WIDTH in the last column of tiles are written as zero and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2**ROW_W-1:0][PAD_W-1:0] rd_data_rows;
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the addresses into tile row and word
    if (ROWS > 1) begin : g_rows
      assign wr_row = i_wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_row = i_rd_addr[ADDR_W-1:MACRO_ADDR_W];
      assign wr_tile_addr = i_wr_addr[MACRO_ADDR_W-1:0];
      assign rd_tile_addr = i_rd_addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
      assign wr_tile_addr = MACRO_ADDR_W'(i_wr_addr);
      assign rd_tile_addr = MACRO_ADDR_W'(i_rd_addr);
    end

    assign wr_data_padded = PAD_W'(i_wr_data);

    // Place the tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic wr_row_en;
      logic rd_row_en;

      assign wr_row_en = i_wr_en && (wr_row == ROW_W'(r));
      assign rd_row_en = i_rd_en && (rd_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        cor_asap7_rf_tile #(
            .MACRO(MACRO)
        ) u_tile (
            .clk(clk),
            .i_wr_en(wr_row_en),
            .i_wr_addr(wr_tile_addr),
            .i_wr_data(wr_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .i_rd_en(rd_row_en),
            .i_rd_addr(rd_tile_addr),
            .o_rd_data(rd_data_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Tie off the rows past DEPTH so every row index reads a defined value
    if (SPARE_ROWS > 0) begin : g_spare
      assign rd_data_rows[2**ROW_W-1:ROWS] = '0;
    end

    // Remember which row was read
    always_ff @(posedge clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    assign o_rd_data = rd_data_rows[rd_row_r][WIDTH-1:0];
  end

endmodule
