// Boxcar statistics update and record write-back

module cor_boxcar_core_stats
  import cor_pkg::*;
  import cor_boxcar_pkg::*;
#(
    parameter int WB_DEPTH   = 16,
    parameter int WB_LEVEL_W = $clog2(WB_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_INST-1:0] i_inst_restart,

    // Last beat of a DM at the running prefix stage
    input logic i_last_valid,
    // Only the instance, DM, drop, cut and seed marks are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_box_tag_t i_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic signed [SUM_W-1:0] i_sum,
    input logic [SQ_SUM_W-1:0] i_sq_sum,
    input logic signed [MEAN_W-1:0] i_mean,
    input logic [VAR_W-1:0] i_var,
    input logic [PREFIX_W-1:0] i_prefix[DRAIN_LANES],
    input logic [PREFIX_W-1:0] i_window[HIST_SAMPLES],

    // Record write-back
    output logic o_wb_valid,
    input logic i_wb_ready,
    output cor_box_wb_t o_wb,
    output logic [WB_RECORDS_W-1:0] o_wb_records,
    output logic [WB_LEVEL_W-1:0] o_wb_level,
    output logic o_record_done
);

  localparam int WB_BITS = $bits(cor_box_wb_t);

  logic u0_valid_r;
  logic u0_seed_r;
  logic signed [SUM_W-1:0] u0_sum_r;
  logic [SQ_SUM_W-1:0] u0_sq_r;
  logic signed [MEAN_W-1:0] u0_mean_r;
  logic [VAR_W-1:0] u0_var_r;
  logic u1_valid_r;
  logic u1b_valid_r;
  logic [SUM_W+SUM_W/2-1:0] square_low_r;
  logic [SUM_W+SUM_W/2-1:0] square_high_r;
  logic [VAR_W-1:0] u1_block_var_r;
  logic u2_valid_r;
  logic signed [MEAN_W-1:0] u2_mean_r;
  logic [VAR_W-1:0] u2_var_r;
  logic u3_valid_r;
  logic signed [MEAN_W-1:0] u3_mean_r;
  logic [VAR_W-1:0] u3_var_r;
  logic [RSQRT_INDEX_W-1:0] u3_index_r;
  logic [RSQRT_EXP_W-1:0] u3_exp_r;
  logic stats_valid_r;
  cor_box_stats_t stats_r;
  logic [INST_W-1:0] wb_inst_r;
  logic [DM_W-1:0] wb_dm_r;
  logic wb_drop_r;
  logic [Y_W-1:0] wb_hist_r[HIST_SAMPLES];
  logic [2:0] wb_count_r;
  logic wb_push;
  cor_box_wb_t wb_in;
  logic wb_ready;
  logic [WB_BITS-1:0] wb_fifo_data;

  // Statistics update, started by the DM's last beat
  always_ff @(posedge clk) begin
    if (i_last_valid) begin
      u0_seed_r <= i_tag.seed;
      u0_sum_r  <= i_sum;
      u0_sq_r   <= i_sq_sum;
      u0_mean_r <= i_mean;
      u0_var_r  <= i_var;
    end
  end

  // Block variance x 2^16 = 256 S2 - S1^2, never negative, with the square in two halves
  always_ff @(posedge clk) begin
    logic [SUM_W-1:0] magnitude;
    magnitude = (u0_sum_r < 0) ? SUM_W'(-u0_sum_r) : SUM_W'(u0_sum_r);
    square_low_r <= (SUM_W + SUM_W / 2)'(magnitude) * (SUM_W + SUM_W / 2)'(magnitude[SUM_W/2-1:0]);
    square_high_r <= (SUM_W + SUM_W / 2)'(magnitude) * (SUM_W + SUM_W / 2)'(magnitude[SUM_W-1:SUM_W/2]);
    u1_block_var_r <= (VAR_W'(u0_sq_r) << 8) - (VAR_W'(square_high_r) << (SUM_W / 2)) - VAR_W'(square_low_r);
  end

  // Exponential update with time constant 2^STAT_LOG2 blocks, after the
  // warm-up blocks, each of which seeds the statistics again
  always_ff @(posedge clk) begin
    logic signed [MEAN_W:0] mean_step;
    logic signed [ VAR_W:0] var_step;
    mean_step = ((MEAN_W + 1)'(u0_sum_r) - (MEAN_W + 1)'(u0_mean_r)) >>> STAT_LOG2;
    var_step  = ($signed({1'b0, u1_block_var_r}) - $signed({1'b0, u0_var_r})) >>> STAT_LOG2;
    if (u0_seed_r) begin
      u2_mean_r <= MEAN_W'(u0_sum_r);
      u2_var_r  <= u1_block_var_r;
    end else begin
      u2_mean_r <= MEAN_W'((MEAN_W + 1)'(u0_mean_r) + mean_step);
      u2_var_r  <= VAR_W'($signed({1'b0, u0_var_r}) + var_step);
    end
  end

  // Normalize the variance for the table
  always_ff @(posedge clk) begin
    logic [5:0] msb;
    // Only the seven bits below the leading one index the table
    /* verilator lint_off UNUSEDSIGNAL */
    logic [VAR_W-1:0] aligned;
    /* verilator lint_on UNUSEDSIGNAL */
    msb = '0;
    for (int index = 0; index < VAR_W; index++) begin
      if (u2_var_r[index]) msb = 6'(index);
    end
    aligned = u2_var_r << (6'(VAR_W - 1) - msb);
    u3_mean_r  <= u2_mean_r;
    u3_var_r   <= u2_var_r;
    u3_index_r <= {msb[0], aligned[VAR_W-2-:RSQRT_INDEX_W-1]};
    u3_exp_r   <= RSQRT_EXP_W'(8) + RSQRT_EXP_W'(msb >> 1);
  end

  always_ff @(posedge clk) begin
    if (u3_valid_r) begin
      stats_r.mean <= u3_mean_r;
      stats_r.variance <= u3_var_r;
      stats_r.rsqrt <= (u3_var_r == '0) ? '0 : RSQRT_TABLE[u3_index_r];
      stats_r.rsqrt_exp <= (u3_var_r == '0) ? '0 : u3_exp_r;
    end
  end

  // Capture the DM's last 128 samples as the new history
  always_ff @(posedge clk) begin
    if (i_last_valid) begin
      wb_inst_r <= i_tag.inst;
      wb_dm_r   <= i_tag.dm;
      wb_drop_r <= i_tag.drop || i_tag.cut || i_inst_restart[i_tag.inst];
      for (int index = 0; index < HIST_SAMPLES; index++) begin
        logic [PREFIX_W-1:0] current;
        logic [PREFIX_W-1:0] previous;
        current = (index >= HIST_SAMPLES - DRAIN_LANES) ?
            i_prefix[index-(HIST_SAMPLES-DRAIN_LANES)] : i_window[index+DRAIN_LANES];
        previous = (index >= HIST_SAMPLES - DRAIN_LANES + 1) ?
            i_prefix[index-(HIST_SAMPLES-DRAIN_LANES)-1] : i_window[index+DRAIN_LANES-1];
        wb_hist_r[index] <= Y_W'(current - previous);
      end
    end else if (i_inst_restart[wb_inst_r]) begin
      // A restart while the record waits also drops it
      wb_drop_r <= 1'b1;
    end
  end

  // Push four history beats, then the statistics beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u0_valid_r <= 1'b0;
      u1_valid_r <= 1'b0;
      u1b_valid_r <= 1'b0;
      u2_valid_r <= 1'b0;
      u3_valid_r <= 1'b0;
      stats_valid_r <= 1'b0;
      wb_count_r <= '0;
    end else begin
      u0_valid_r  <= i_last_valid;
      u1_valid_r  <= u0_valid_r;
      u1b_valid_r <= u1_valid_r;
      u2_valid_r  <= u1b_valid_r;
      u3_valid_r  <= u2_valid_r;
      if (u3_valid_r) begin
        stats_valid_r <= 1'b1;
      end else if (wb_push && wb_count_r == 3'(HIST_BEATS)) begin
        stats_valid_r <= 1'b0;
      end
      if (i_last_valid) begin
        wb_count_r <= '0;
      end else if (wb_push) begin
        wb_count_r <= wb_count_r + 1'b1;
      end
    end
  end

  // The first push waits a clock for the captured history
  logic wb_active_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_active_r <= 1'b0;
    end else if (i_last_valid) begin
      wb_active_r <= 1'b1;
    end else if (wb_push && wb_count_r == 3'(HIST_BEATS)) begin
      wb_active_r <= 1'b0;
    end
  end

  assign wb_push = wb_active_r && ((wb_count_r < 3'(HIST_BEATS)) || stats_valid_r);

  always_comb begin
    wb_in.inst = wb_inst_r;
    wb_in.dm   = wb_dm_r;
    wb_in.drop = wb_drop_r;
    wb_in.last = (wb_count_r == 3'(HIST_BEATS));
    wb_in.data = '0;
    if (wb_count_r == 3'(HIST_BEATS)) begin
      wb_in.data[STATS_W-1:0] = stats_r;
    end else begin
      for (int lane = 0; lane < HIST_BEAT_SAMPLES; lane++) begin
        wb_in.data[lane*Y_W+:Y_W] = wb_hist_r[32'(wb_count_r[1:0])*HIST_BEAT_SAMPLES+lane];
      end
    end
  end

  cor_fifo #(
      .WIDTH(WB_BITS),
      .DEPTH(WB_DEPTH)
  ) u_wb_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(wb_push),
      .o_ready(wb_ready),
      .i_data(wb_in),
      .o_valid(o_wb_valid),
      .i_ready(i_wb_ready),
      .o_data(wb_fifo_data),
      .o_level(o_wb_level)
  );

  assign o_wb = cor_box_wb_t'(wb_fifo_data);

  assign o_record_done = wb_push && wb_in.last;

  // Count whole records in the write-back buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_wb_records <= '0;
    end else begin
      o_wb_records <= o_wb_records + WB_RECORDS_W'(wb_push && wb_in.last) -
          WB_RECORDS_W'(o_wb_valid && i_wb_ready && o_wb.last);
    end
  end

`ifndef SYNTHESIS
  // Write-back never overflows, because a DM starts only with room for every
  // DM in flight
  a_wb_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && wb_push |-> wb_ready);

  // The statistics of a DM are written back before the next DM's are ready
  a_stats_order :
  assert property (@(posedge clk) disable iff (!rst_n) u3_valid_r |-> !stats_valid_r);
`endif

endmodule
