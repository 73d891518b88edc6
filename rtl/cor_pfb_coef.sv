// Filter coefficient store

module cor_pfb_coef
  import cor_pkg::*;
#(
    localparam int COEF_WORDS  = MAX_CHANNELS / 8,
    localparam int COEF_WORD_W = $clog2(COEF_WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Load port, into the given bank, addresses of 6M and above ignored
    input logic i_wr_valid,
    input logic [COEF_ADDR_W-1:0] i_wr_addr,
    input logic [COEF_W-1:0] i_wr_data,
    input cor_mode_e i_wr_mode,
    input logic i_wr_bank,

    // Read of one branch group for all taps
    input logic i_rd_valid,
    input logic i_rd_bank,
    input logic [COEF_WORD_W-1:0] i_rd_addr,
    input logic i_rd_mirror,

    // Coefficients of tap k, lane l, two clocks after the request
    output logic [NUM_TAPS-1:0][FFT_LANES-1:0][COEF_W-1:0] o_coef
);

  localparam int NUM_BANKS = 2;
  localparam int HALF_TAPS = NUM_TAPS / 2;
  localparam int TAP_W = $clog2(NUM_TAPS);
  localparam int LANE_W = $clog2(FFT_LANES);
  localparam int SPAN_W = $clog2(3 * HALF_TAPS);
  localparam int LOG2_W = 4;

  // Load pipeline, stage 1
  logic wr_valid_1_r;
  logic [COEF_ADDR_W-1:0] wr_addr_1_r;
  logic [COEF_W-1:0] wr_data_1_r;
  logic wr_bank_1_r;
  logic [LOG2_W-1:0] wr_log2_1_r;
  logic wr_radix3_1_r;

  // Load pipeline, stage 2
  logic wr_valid_2_r;
  logic [COEF_ADDR_W-1:0] wr_addr_2_r;
  logic [COEF_W-1:0] wr_data_2_r;
  logic wr_bank_2_r;
  logic [LOG2_W-1:0] wr_log2_2_r;
  logic wr_radix3_2_r;
  logic [TAP_W-1:0] wr_tap_2_r;

  // Load pipeline, stage 3
  logic wr_valid_3_r;
  logic [COEF_W-1:0] wr_data_3_r;
  logic wr_bank_3_r;
  logic [CHAN_CNT_W-1:0] wr_branch_3_r;
  logic [CHAN_CNT_W-1:0] wr_channels_3_r;
  logic [TAP_W-1:0] wr_tap_3_r;

  // Load pipeline, stage 4
  logic wr_valid_4_r;
  logic [COEF_W-1:0] wr_data_4_r;
  logic wr_bank_4_r;
  logic [TAP_W-1:0] wr_group_4_r;
  logic [COEF_WORD_W-1:0] wr_word_4_r;
  logic [LANE_W-1:0] wr_lane_4_r;

  logic [COEF_ADDR_W-1:0] wr_span_full;
  logic [SPAN_W-1:0] wr_span;
  logic wr_in_range;
  logic [TAP_W-1:0] wr_tap;
  logic [COEF_ADDR_W-1:0] wr_tap_base;
  logic [CHAN_CNT_W-1:0] wr_branch;
  logic wr_mirror;
  logic [CHAN_CNT_W-1:0] wr_mirror_branch;

  logic rd_bank_r;
  logic rd_mirror_r;
  logic [NUM_BANKS-1:0][NUM_TAPS-1:0][FFT_LANES-1:0][COEF_W-1:0] ram_data;

  // Tap index of a load address, n div M, from n shifted by the power-of-two factor
  function automatic logic [TAP_W-1:0] div3(logic [SPAN_W-1:0] value);
    if (value >= SPAN_W'(15)) return TAP_W'(5);
    else if (value >= SPAN_W'(12)) return TAP_W'(4);
    else if (value >= SPAN_W'(9)) return TAP_W'(3);
    else if (value >= SPAN_W'(6)) return TAP_W'(2);
    else if (value >= SPAN_W'(3)) return TAP_W'(1);
    else return TAP_W'(0);
  endfunction

  // Capture the load
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_1_r <= 1'b0;
      wr_valid_2_r <= 1'b0;
      wr_valid_3_r <= 1'b0;
      wr_valid_4_r <= 1'b0;
    end else begin
      wr_valid_1_r <= i_wr_valid;
      wr_valid_2_r <= wr_valid_1_r & wr_in_range;
      wr_valid_3_r <= wr_valid_2_r;
      wr_valid_4_r <= wr_valid_3_r;
    end
  end

  always_ff @(posedge clk) begin
    wr_addr_1_r   <= i_wr_addr;
    wr_data_1_r   <= i_wr_data;
    wr_bank_1_r   <= i_wr_bank;
    wr_log2_1_r   <= mode_log2(i_wr_mode);
    wr_radix3_1_r <= mode_radix3(i_wr_mode);
  end

  // Find the tap k = n div M
  assign wr_span_full = wr_addr_1_r >> wr_log2_1_r;
  assign wr_span = SPAN_W'(wr_span_full);
  assign wr_in_range = wr_span_full < (wr_radix3_1_r ? COEF_ADDR_W'(3 * HALF_TAPS)
                                                     : COEF_ADDR_W'(HALF_TAPS));
  assign wr_tap = wr_radix3_1_r ? div3(wr_span) : TAP_W'(wr_span);

  always_ff @(posedge clk) begin
    wr_addr_2_r <= wr_addr_1_r;
    wr_data_2_r <= wr_data_1_r;
    wr_bank_2_r <= wr_bank_1_r;
    wr_log2_2_r <= wr_log2_1_r;
    wr_radix3_2_r <= wr_radix3_1_r;
    wr_tap_2_r <= wr_tap;
  end

  // Find the branch p = n - kM
  assign wr_tap_base = (COEF_ADDR_W'(wr_tap_2_r) << wr_log2_2_r)
      + (wr_radix3_2_r ? (COEF_ADDR_W'(wr_tap_2_r) << (wr_log2_2_r + 1'b1)) : '0);
  assign wr_branch = CHAN_CNT_W'(wr_addr_2_r - wr_tap_base);

  always_ff @(posedge clk) begin
    wr_data_3_r <= wr_data_2_r;
    wr_bank_3_r <= wr_bank_2_r;
    wr_tap_3_r <= wr_tap_2_r;
    wr_branch_3_r <= wr_branch;
    wr_channels_3_r <= (CHAN_CNT_W'(1) << wr_log2_2_r)
        + (wr_radix3_2_r ? (CHAN_CNT_W'(1) << (wr_log2_2_r + 1'b1)) : '0);
  end

  // Place the upper half of a branch set in the mirrored word of tap 11 - k
  assign wr_mirror = wr_branch_3_r >= (wr_channels_3_r >> 1);
  assign wr_mirror_branch = wr_channels_3_r - 1'b1 - wr_branch_3_r;

  always_ff @(posedge clk) begin
    wr_data_4_r <= wr_data_3_r;
    wr_bank_4_r <= wr_bank_3_r;
    if (wr_mirror) begin
      wr_group_4_r <= TAP_W'(NUM_TAPS - 1) - wr_tap_3_r;
      wr_word_4_r  <= COEF_WORD_W'(wr_mirror_branch >> LANE_W);
      wr_lane_4_r  <= wr_mirror_branch[LANE_W-1:0];
    end else begin
      wr_group_4_r <= wr_tap_3_r;
      wr_word_4_r  <= COEF_WORD_W'(wr_branch_3_r >> LANE_W);
      wr_lane_4_r  <= wr_branch_3_r[LANE_W-1:0];
    end
  end

  // Coefficient RAMs, one per bank, tap group and lane
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    for (genvar g = 0; g < NUM_TAPS; g++) begin : g_group
      for (genvar l = 0; l < FFT_LANES; l++) begin : g_lane
        logic we;
        logic re;

        assign we = wr_valid_4_r && (wr_bank_4_r == 1'(bank))
            && (wr_group_4_r == TAP_W'(g)) && (wr_lane_4_r == LANE_W'(l));
        assign re = i_rd_valid && (i_rd_bank == 1'(bank));

        cor_ram_sp #(
            .DEPTH(COEF_WORDS),
            .WIDTH(COEF_W)
        ) u_ram (
            .clk(clk),
            .i_en(we | re),
            .i_we(we),
            .i_addr(we ? wr_word_4_r : i_rd_addr),
            .i_wdata(wr_data_4_r),
            .o_rdata(ram_data[bank][g][l])
        );

`ifndef SYNTHESIS
        // The load never hits the bank the filter reads
        assert property (@(posedge clk) disable iff (!rst_n) !(we && re));
`endif
      end
    end
  end

  // Route groups to taps, reversed for the mirrored half
  always_ff @(posedge clk) begin
    rd_bank_r   <= i_rd_bank;
    rd_mirror_r <= i_rd_mirror;
    for (int k = 0; k < NUM_TAPS; k++) begin
      for (int l = 0; l < FFT_LANES; l++) begin
        if (rd_mirror_r) begin
          o_coef[k][l] <= ram_data[rd_bank_r][NUM_TAPS-1-k][FFT_LANES-1-l];
        end else begin
          o_coef[k][l] <= ram_data[rd_bank_r][k][l];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Only addresses below 6M reach the RAMs
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid_2_r |-> (wr_tap_2_r < TAP_W'(HALF_TAPS)));
`endif

endmodule
