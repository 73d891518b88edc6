// Filter history banks

module cor_pfb_hist
  import cor_pkg::*;
#(
    localparam int BANK_W = $clog2(NUM_HIST_BANKS)
) (
    input logic clk,
    input logic rst_n,

    // Write of one word into the row being filled
    input logic i_wr_valid,
    input logic [BANK_W-1:0] i_wr_bank,
    input logic [HOP_WORD_W-1:0] i_wr_addr,
    input logic [HIST_WORD_W-1:0] i_wr_x,
    input logic [HIST_WORD_W-1:0] i_wr_y,

    // One read per tap, each from its own bank
    input logic i_rd_valid,
    input logic [NUM_TAPS-1:0][BANK_W-1:0] i_rd_bank,
    input logic [NUM_TAPS-1:0][HOP_WORD_W-1:0] i_rd_addr,

    // Read words, two clocks after the request
    output logic [NUM_TAPS-1:0][HIST_WORD_W-1:0] o_rd_x,
    output logic [NUM_TAPS-1:0][HIST_WORD_W-1:0] o_rd_y
);

  localparam int BANK_WORDS = MAX_HOP_WORDS;

  logic [NUM_HIST_BANKS-1:0] bank_we;
  logic [NUM_HIST_BANKS-1:0] bank_re;
  logic [NUM_HIST_BANKS-1:0][HOP_WORD_W-1:0] bank_addr;
  logic [NUM_HIST_BANKS-1:0][HIST_WORD_W-1:0] bank_x;
  logic [NUM_HIST_BANKS-1:0][HIST_WORD_W-1:0] bank_y;
  logic [NUM_TAPS-1:0][BANK_W-1:0] rd_bank_r;
  logic [NUM_TAPS-1:0][HIST_WORD_W-1:0] rd_x;
  logic [NUM_TAPS-1:0][HIST_WORD_W-1:0] rd_y;

  // Steer the tap addresses to their banks
  always_comb begin
    for (int b = 0; b < NUM_HIST_BANKS; b++) begin
      bank_we[b]   = i_wr_valid && (i_wr_bank == BANK_W'(b));
      bank_re[b]   = 1'b0;
      bank_addr[b] = '0;
      for (int k = 0; k < NUM_TAPS; k++) begin
        if (i_rd_valid && (i_rd_bank[k] == BANK_W'(b))) begin
          bank_re[b]   = 1'b1;
          bank_addr[b] = bank_addr[b] | i_rd_addr[k];
        end
      end
      if (bank_we[b]) begin
        bank_addr[b] = i_wr_addr;
      end
    end
  end

  // Bank RAMs, one per polarization
  for (genvar b = 0; b < NUM_HIST_BANKS; b++) begin : g_bank
    cor_ram_sp #(
        .DEPTH(BANK_WORDS),
        .WIDTH(HIST_WORD_W)
    ) u_ram_x (
        .clk(clk),
        .i_en(bank_we[b] | bank_re[b]),
        .i_we(bank_we[b]),
        .i_addr(bank_addr[b]),
        .i_wdata(i_wr_x),
        .o_rdata(bank_x[b])
    );

    cor_ram_sp #(
        .DEPTH(BANK_WORDS),
        .WIDTH(HIST_WORD_W)
    ) u_ram_y (
        .clk(clk),
        .i_en(bank_we[b] | bank_re[b]),
        .i_we(bank_we[b]),
        .i_addr(bank_addr[b]),
        .i_wdata(i_wr_y),
        .o_rdata(bank_y[b])
    );
  end

  // Select and register each tap's word
  always_comb begin
    for (int k = 0; k < NUM_TAPS; k++) begin
      rd_x[k] = '0;
      rd_y[k] = '0;
      for (int b = 0; b < NUM_HIST_BANKS; b++) begin
        if (rd_bank_r[k] == BANK_W'(b)) begin
          rd_x[k] = rd_x[k] | bank_x[b];
          rd_y[k] = rd_y[k] | bank_y[b];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    rd_bank_r <= i_rd_bank;
    o_rd_x <= rd_x;
    o_rd_y <= rd_y;
  end

`ifndef SYNTHESIS
  // No bank is read and written in one clock
  for (genvar b = 0; b < NUM_HIST_BANKS; b++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n) !(bank_we[b] && bank_re[b]));
  end

  // Taps read distinct banks
  for (genvar k = 0; k < NUM_TAPS; k++) begin : g_tap_check
    for (genvar j = k + 1; j < NUM_TAPS; j++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          i_rd_valid |-> (i_rd_bank[k] != i_rd_bank[j]));
    end
  end

  // Bank indices stay in range
  assert property (@(posedge clk) disable iff (!rst_n)
      i_wr_valid |-> (i_wr_bank < BANK_W'(NUM_HIST_BANKS)));
`endif

endmodule
