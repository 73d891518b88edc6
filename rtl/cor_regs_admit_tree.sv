// Tree load terms

module cor_regs_admit_tree
  import cor_pkg::*;
  import cor_tree_pkg::*;
#(
    parameter int NUM_W = 33,
    parameter int DEN_W = 14
) (
    input logic clk,

    // Captured request, held from the clock after capture to the decision
    input logic [ENTRY_IDX_W-1:0] i_entries,
    input logic [NDM_W-1:0] i_ndm,
    input logic [NT_W-1:0] i_nt,
    input cor_mode_e i_mode,

    // Load = ceil(o_num / o_den), three clocks after the inputs settle
    output logic [NUM_W-1:0] o_num,
    output logic [DEN_W-1:0] o_den
);

  // The load is ceil(2^18 x clocks / (N_t M)). With M = 2^n or 3 x 2^n and
  // n at most 12, the power of two leaves the quotient as a shift of the clocks.
  localparam int LOAD_LOG2 = 18;
  localparam longint CLOCKS_MAX = (longint'(1) << ENTRY_IDX_W) * longint'(K_ROW) +
      (longint'(1) << NDM_W) * (longint'(K_ROOT) - longint'(K_ROW)) + longint'(K_BLOCK);
  localparam int CLOCKS_W = $clog2(CLOCKS_MAX);
  localparam int SCALE_W = 4;

  logic [CLOCKS_W-1:0] row_clocks_r;
  logic [CLOCKS_W-1:0] root_clocks_r;
  logic [CLOCKS_W-1:0] clocks_r;
  logic [SCALE_W-1:0] shift_r;
  logic [SCALE_W-1:0] shift_d_r;
  logic [DEN_W-1:0] den_r;
  logic [DEN_W-1:0] den_d_r;
  logic [NUM_W-1:0] num_r;

  // Charge every entry K_row and every root K_root - K_row more, so that no
  // subtraction of N_DM from R is needed
  always_ff @(posedge clk) begin
    row_clocks_r <= CLOCKS_W'(i_entries) * CLOCKS_W'(K_ROW);
    root_clocks_r <= CLOCKS_W'(i_ndm) * CLOCKS_W'(K_ROOT - K_ROW) + CLOCKS_W'(K_BLOCK);
    shift_r <= SCALE_W'(LOAD_LOG2) - SCALE_W'(mode_log2(i_mode));
    den_r <= mode_radix3(i_mode) ? DEN_W'(i_nt) + (DEN_W'(i_nt) << 1) : DEN_W'(i_nt);
  end

  // Add the block's clocks
  always_ff @(posedge clk) begin
    clocks_r  <= row_clocks_r + root_clocks_r;
    shift_d_r <= shift_r;
    den_d_r   <= den_r;
  end

  // Scale by 2^18 / 2^n
  always_ff @(posedge clk) begin
    num_r <= NUM_W'(clocks_r) << shift_d_r;
  end

  assign o_num = num_r;
  assign o_den = den_d_r;

`ifndef SYNTHESIS
  // The clocks scaled by the largest shift fit the numerator
  if (CLOCKS_W + LOAD_LOG2 - $clog2(MIN_CHANNELS) > NUM_W) begin : g_num_check
    $error("tree load numerator of %0d bits is too narrow", NUM_W);
  end
`endif

endmodule
