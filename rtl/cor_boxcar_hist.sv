// Boxcar record loader

module cor_boxcar_hist
  import cor_pkg::*;
  import cor_boxcar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Record beats from the prefetch, four history beats then statistics
    input logic i_rec_valid,
    output logic o_rec_ready,
    input logic [AXI_DATA_W-1:0] i_rec_beat,
    input logic [INST_W-1:0] i_rec_inst,
    input logic [DM_W-1:0] i_rec_dm,
    output logic o_load_ready,

    // Loaded record, held until a DM uses it or the drain head rejects it
    output logic o_loaded,
    output logic [INST_W-1:0] o_loaded_inst,
    output logic [DM_W-1:0] o_loaded_dm,
    output cor_box_stats_t o_loaded_stats,
    input logic i_use,
    input logic i_cancel,

    // Running prefix of the 128 history samples, oldest first
    output logic [PREFIX_W-1:0] o_window[HIST_SAMPLES]
);

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_HIST,
    LOAD_STATS,
    LOAD_FULL
  } cor_load_e;

  cor_load_e state_r;
  logic [LOAD_PASS_W-1:0] pass_r;
  logic second_half;
  logic issue;

  // Prefix pipeline, one pass of 16 samples per clock
  logic h0_valid_r;
  logic h0_first_r;
  logic signed [Y_W-1:0] h0_y_r[DRAIN_LANES];
  logic ha_valid_r;
  logic ha_first_r;
  logic signed [Y_W+2-1:0] ha_local_r[DRAIN_LANES];
  logic hb_valid_r;
  logic hb_first_r;
  logic signed [Y_W+2-1:0] hb_local_r[DRAIN_LANES];
  logic signed [Y_W+4-1:0] hb_offset_r[4];
  logic hc_valid_r;
  logic hc_first_r;
  logic signed [Y_W+4-1:0] hc_local_r[DRAIN_LANES];
  logic [PREFIX_W-1:0] window_r[HIST_SAMPLES];

  // Issue a pass whenever its beat is at hand
  assign issue = ((state_r == LOAD_IDLE) || (state_r == LOAD_HIST)) && i_rec_valid;
  assign second_half = (state_r != LOAD_IDLE) && pass_r[0];
  assign o_rec_ready = (issue && second_half) || ((state_r == LOAD_STATS) && i_rec_valid);
  assign o_load_ready = (state_r == LOAD_IDLE);
  assign o_loaded = (state_r == LOAD_FULL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= LOAD_IDLE;
      pass_r  <= '0;
    end else begin
      unique case (state_r)
        LOAD_IDLE: begin
          if (issue) begin
            state_r <= LOAD_HIST;
            pass_r  <= LOAD_PASS_W'(1);
          end
        end
        LOAD_HIST: begin
          if (issue) begin
            pass_r <= pass_r + 1'b1;
            if (pass_r == LOAD_PASS_W'(HIST_PASSES - 1)) state_r <= LOAD_STATS;
          end
        end
        LOAD_STATS: begin
          if (i_rec_valid) state_r <= LOAD_FULL;
        end
        LOAD_FULL: begin
          if (i_use || i_cancel) state_r <= LOAD_IDLE;
        end
        default: state_r <= LOAD_IDLE;
      endcase
    end
  end

  // Keep the record's name and statistics
  always_ff @(posedge clk) begin
    if (issue && (state_r == LOAD_IDLE)) begin
      o_loaded_inst <= i_rec_inst;
      o_loaded_dm   <= i_rec_dm;
    end
    if ((state_r == LOAD_STATS) && i_rec_valid) begin
      o_loaded_stats <= cor_box_stats_t'(i_rec_beat[STATS_W-1:0]);
    end
  end

  // Take half a history beat
  always_ff @(posedge clk) begin
    h0_first_r <= (state_r == LOAD_IDLE);
    for (int lane = 0; lane < DRAIN_LANES; lane++) begin
      h0_y_r[lane] <= $signed(i_rec_beat[(32'(second_half)*DRAIN_LANES+lane)*Y_W+:Y_W]);
    end
  end

  // Prefix within groups of four
  always_ff @(posedge clk) begin
    ha_first_r <= h0_first_r;
    for (int group = 0; group < 4; group++) begin
      logic signed [Y_W+2-1:0] pair_low;
      logic signed [Y_W+2-1:0] pair_high;
      pair_low  = (Y_W + 2)'(h0_y_r[4*group]) + (Y_W + 2)'(h0_y_r[4*group+1]);
      pair_high = (Y_W + 2)'(h0_y_r[4*group+2]) + (Y_W + 2)'(h0_y_r[4*group+3]);
      ha_local_r[4*group]   <= (Y_W + 2)'(h0_y_r[4*group]);
      ha_local_r[4*group+1] <= pair_low;
      ha_local_r[4*group+2] <= pair_low + (Y_W + 2)'(h0_y_r[4*group+2]);
      ha_local_r[4*group+3] <= pair_low + pair_high;
    end
  end

  // Offsets of the groups
  always_ff @(posedge clk) begin
    logic signed [Y_W+4-1:0] first_two;
    hb_first_r <= ha_first_r;
    hb_local_r <= ha_local_r;
    first_two = (Y_W + 4)'(ha_local_r[3]) + (Y_W + 4)'(ha_local_r[7]);
    hb_offset_r[0] <= '0;
    hb_offset_r[1] <= (Y_W + 4)'(ha_local_r[3]);
    hb_offset_r[2] <= first_two;
    hb_offset_r[3] <= first_two + (Y_W + 4)'(ha_local_r[11]);
  end

  // Prefix within the pass
  always_ff @(posedge clk) begin
    hc_first_r <= hb_first_r;
    for (int lane = 0; lane < DRAIN_LANES; lane++) begin
      hc_local_r[lane] <= hb_offset_r[lane/4] + (Y_W + 4)'(hb_local_r[lane]);
    end
  end

  // Shift the running prefix into the window, from zero at the first pass
  always_ff @(posedge clk) begin
    if (hc_valid_r) begin
      for (int index = 0; index < HIST_SAMPLES - DRAIN_LANES; index++) begin
        window_r[index] <= window_r[index+DRAIN_LANES];
      end
      for (int lane = 0; lane < DRAIN_LANES; lane++) begin
        window_r[HIST_SAMPLES-DRAIN_LANES+lane] <= (hc_first_r ? '0 : window_r[HIST_SAMPLES-1]) +
            PREFIX_W'(hc_local_r[lane]);
      end
    end
  end

  assign o_window = window_r;

  // Valid bits of the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h0_valid_r <= 1'b0;
      ha_valid_r <= 1'b0;
      hb_valid_r <= 1'b0;
      hc_valid_r <= 1'b0;
    end else begin
      h0_valid_r <= issue;
      ha_valid_r <= h0_valid_r;
      hb_valid_r <= ha_valid_r;
      hc_valid_r <= hb_valid_r;
    end
  end

`ifndef SYNTHESIS
  // A record is used or rejected only once it is whole, never both
  a_use_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) (i_use || i_cancel) |-> o_loaded);
  a_use_or_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) !(i_use && i_cancel));

  // The last pass is past its first stage once the record is whole, so it
  // reaches the window at most three clocks later, ahead of the DM's first
  // beat, which needs five
  a_window_whole :
  assert property (@(posedge clk) disable iff (!rst_n) o_loaded |-> !h0_valid_r);

  // Record beats hold until taken
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && i_rec_valid && !o_rec_ready |=> i_rec_valid && $stable(
      i_rec_beat
  ));
`endif

endmodule
