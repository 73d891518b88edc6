// Radix-2 stage with a delay feedback per lane

module cor_fft_sdf
  import cor_pkg::*;
  import cor_fft_pkg::*;
#(
    parameter int STAGE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic i_valid,
    input logic i_sof,
    input logic [POS_W-1:0] i_pos,
    input fft_word_t i_data,
    input logic [LOG2N_W-1:0] i_log2n,
    input logic i_scale,
    output logic o_valid,
    output logic o_sof,
    output logic [POS_W-1:0] o_pos,
    output fft_word_t o_data,
    output logic o_sat
);

  localparam int DELAY_LOG2 = R2_DELAY_STAGES - 1 - STAGE;
  localparam int DELAY = 1 << DELAY_LOG2;
  localparam bit ODD = (STAGE % 2) == 1;
  localparam int LAT_W = DELAY_LOG2 + 2;
  localparam int RAM_ADDR_W = (DELAY > 1) ? DELAY_LOG2 : 1;

  logic active;
  logic core_valid;
  logic core_sof;
  logic [POS_W-1:0] core_pos;
  fft_word_t core_data;
  logic turn_sat;
  logic second_half;
  fft_word_t feedback;
  fft_word_t stored_r;
  fft_word_t stored_nxt;
  fft_word_t out_nxt;
  logic butterfly_sat;
  logic sat_nxt;

  assign active = (5'(i_log2n) + 5'(STAGE)) >= 5'd12;

  // Rotate the last quarter by -j ahead of an odd stage
  if (ODD) begin : g_turn
    logic turn;
    fft_word_t turned;
    logic turned_sat;

    assign turn = active && i_valid && (i_pos[DELAY_LOG2+1:DELAY_LOG2] == 2'b11);

    always_comb begin
      logic [IQ18_W:0] rotated;
      rotated = '0;
      turned = i_data;
      turned_sat = 1'b0;
      if (turn) begin
        for (int pol = 0; pol < NUM_POL; pol++) begin
          for (int lane = 0; lane < FFT_LANES; lane++) begin
            rotated = rotate_minus_j(i_data.smp[pol][lane]);
            turned.smp[pol][lane] = rotated[IQ18_W-1:0];
            turned_sat = turned_sat | rotated[IQ18_W];
          end
        end
        turned.sat = i_data.sat | turned_sat;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        core_valid <= 1'b0;
        core_sof   <= 1'b0;
      end else begin
        core_valid <= i_valid;
        core_sof   <= i_sof;
      end
    end

    always_ff @(posedge clk) begin
      core_pos  <= i_pos;
      core_data <= turned;
      turn_sat  <= turned_sat;
    end
  end else begin : g_direct
    assign core_valid = i_valid;
    assign core_sof   = i_sof;
    assign core_pos   = i_pos;
    assign core_data  = i_data;
    assign turn_sat   = 1'b0;
  end

  assign second_half = active && core_valid && core_pos[DELAY_LOG2];

  // Add and subtract the stored and the arriving sample
  always_comb begin
    logic [FFT_W:0] fit;
    logic scale;
    fit = '0;
    scale = active && i_scale;
    stored_nxt = core_data;
    out_nxt = active ? feedback : core_data;
    butterfly_sat = 1'b0;
    if (second_half) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int lane = 0; lane < FFT_LANES; lane++) begin
          fit = add_scaled(feedback.smp[pol][lane].i, core_data.smp[pol][lane].i, 1'b0, scale);
          out_nxt.smp[pol][lane].i = fit[FFT_W-1:0];
          butterfly_sat = butterfly_sat | fit[FFT_W];
          fit = add_scaled(feedback.smp[pol][lane].q, core_data.smp[pol][lane].q, 1'b0, scale);
          out_nxt.smp[pol][lane].q = fit[FFT_W-1:0];
          butterfly_sat = butterfly_sat | fit[FFT_W];
          fit = add_scaled(feedback.smp[pol][lane].i, core_data.smp[pol][lane].i, 1'b1, scale);
          stored_nxt.smp[pol][lane].i = fit[FFT_W-1:0];
          butterfly_sat = butterfly_sat | fit[FFT_W];
          fit = add_scaled(feedback.smp[pol][lane].q, core_data.smp[pol][lane].q, 1'b1, scale);
          stored_nxt.smp[pol][lane].q = fit[FFT_W-1:0];
          butterfly_sat = butterfly_sat | fit[FFT_W];
        end
      end
      out_nxt.sat = feedback.sat | core_data.sat | butterfly_sat;
      stored_nxt.sat = feedback.sat | core_data.sat | butterfly_sat;
    end
  end

  assign sat_nxt = (core_valid && turn_sat) || butterfly_sat;

  always_ff @(posedge clk) begin
    stored_r <= stored_nxt;
    o_data   <= out_nxt;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_sat <= 1'b0;
    end else begin
      o_sat <= sat_nxt;
    end
  end

  // Delay the stored stream by DELAY - 1 clocks, because the stored word is
  // registered once before the delay line and must return exactly DELAY clocks
  // after it was formed.
  if (DELAY == 1) begin : g_delay_reg
    assign feedback = stored_r;
  end else if (DELAY == 2) begin : g_delay_two
    fft_word_t delayed_r;
    always_ff @(posedge clk) begin
      delayed_r <= stored_r;
    end
    assign feedback = delayed_r;
  end else begin : g_delay_ram
    logic [RAM_ADDR_W-1:0] write_addr_r;
    logic [RAM_ADDR_W-1:0] read_addr_r;

    // Read two places ahead of the write pointer, which returns each word
    // DELAY - 1 clocks after its write. The read pointer is a register of its
    // own, so the macros' read address pins see no adder.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_addr_r <= '0;
        read_addr_r  <= RAM_ADDR_W'(2);
      end else begin
        write_addr_r <= write_addr_r + 1'b1;
        read_addr_r  <= read_addr_r + 1'b1;
      end
    end

    cor_ram_1r1w #(
        .DEPTH(DELAY),
        .WIDTH(WORD_W)
    ) u_delay (
        .clk(clk),
        .i_wr_en(1'b1),
        .i_wr_addr(write_addr_r),
        .i_wr_data(stored_r),
        .i_rd_en(1'b1),
        .i_rd_addr(read_addr_r),
        .o_rd_data(feedback)
    );

`ifndef SYNTHESIS
    // The read pointer stays two places ahead of the write pointer
    a_read_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_addr_r == write_addr_r + RAM_ADDR_W'(2));
`endif
  end

  // Track the frame at the output
  cor_fft_track #(
      .LAT_W(LAT_W)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .i_sof(core_sof),
      .i_latency(active ? LAT_W'(DELAY + 1) : LAT_W'(1)),
      .i_log2n(i_log2n),
      .o_sof(o_sof),
      .o_valid(o_valid),
      .o_pos(o_pos)
  );

endmodule
