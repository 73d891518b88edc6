// Normalizer of one search instance

module cor_normalize
  import cor_pkg::*;
  import cor_normalize_pkg::*;
#(
    parameter int INST = 0
) (
    input logic clk,
    input logic rst_n,

    input logic i_pow_valid,
    input cor_pow_beat_t i_pow,

    // The normalizer reads only its own fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_inst_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input cor_inst_state_e i_state,
    input logic i_restart,

    // Filterbank ring writer
    output logic o_wr_req_valid,
    input logic i_wr_req_ready,
    output cor_mem_req_t o_wr_req,
    output logic o_wr_data_valid,
    input logic i_wr_data_ready,
    output logic [AXI_DATA_W-1:0] o_wr_data,
    input logic i_wr_resp_valid,
    input logic i_wr_resp_err,
    input logic i_wr_req_fault,

    output logic [TIME_W-1:0] o_ring_samples,
    input logic [TIME_W-1:0] i_oldest_sample,
    output logic o_overrun,
    input logic i_fetch_busy,

    // Spectral kurtosis flags
    input logic i_sk_req_valid,
    input cor_sk_req_t i_sk_req,
    output logic [SK_WORD_CHANNELS-1:0] o_sk_flags,
    output logic o_sk_flag_event
);

  logic running;
  logic [LOG2_W-1:0] log2_r;
  logic stats_valid;
  logic [FFT_LANES-1:0][SAMPLE_W-1:0] stats_sample;
  logic [4:0] stats_time;
  logic [STATS_ADDR_W-1:0] stats_group;
  logic stats_eos;
  logic clean_valid_r;
  logic [FFT_LANES-1:0][SAMPLE_W-1:0] clean_sample_r;
  logic [4:0] clean_time_r;
  logic [STATS_ADDR_W-1:0] clean_group_r;
  logic clean_eos_r;
  logic [STATS_STAGES:0] ring_restart_r;
  logic stream_start;
  logic sk_enable_r;
  logic [SK_CODE_W-1:0] sk_code_r;
  logic [SK_CODE_W-1:0] sk_code;
  logic zero_dm_r;
  logic [SK_ND_W-1:0] nd_r;
  logic [FFT_LANES-1:0] tap_live;
  logic [FFT_LANES-1:0][POW_W-1:0] tap_mean;
  logic close_wr_en;
  logic [STATS_ADDR_W-1:0] close_wr_addr;
  sk_close_t [FFT_LANES-1:0] close_wr_data;
  logic close_start;
  logic [SK_COUNT_W-1:0] close_count;
  logic [CHAN_CNT_W-1:0] close_channels;
  logic [SK_WINDOW_W-1:0] close_window;
  logic [SK_BOUND_W-1:0] close_low;
  logic [SK_BOUND_W-1:0] close_high;
  logic [TIME_W-1:0] written_samples;
  logic [TIME_W-1:0] closed_samples;
  logic [TIME_W-1:0] ring_samples_r;

  assign running = (i_state == INST_RUNNING);
  assign stream_start = i_pow_valid && running && i_pow.sos && (i_pow.sample == '0);

  // Take a new time constant at block boundaries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log2_r <= '0;
    end else if (!running || (i_pow_valid && i_pow.sos && (i_pow.sample[7:0] == '0))) begin
      log2_r <= i_cfg.norm_log2;
    end
  end

  // Take the SK and zero-DM settings at the start of the stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sk_enable_r <= 1'b0;
      sk_code_r <= '0;
      zero_dm_r <= 1'b0;
      nd_r <= '0;
    end else if (!running || stream_start) begin
      sk_enable_r <= i_cfg.sk_enable;
      sk_code_r <= i_cfg.sk_code;
      zero_dm_r <= i_cfg.zero_dm;
      nd_r <= (SK_ND_W'(i_cfg.nt) * SK_ND_W'(i_cfg.nf)) << 1;
    end
  end

  assign sk_code = stream_start ? i_cfg.sk_code : sk_code_r;

  // Running mean and variance, scale and saturate
  cor_normalize_stats u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(i_pow_valid && running),
      .i_pow(i_pow),
      .i_log2((i_pow.sos && (i_pow.sample[7:0] == '0)) ? i_cfg.norm_log2 : log2_r),
      .o_valid(stats_valid),
      .o_sample(stats_sample),
      .o_time(stats_time),
      .o_group(stats_group),
      .o_eos(stats_eos),
      .o_live(tap_live),
      .o_mean(tap_mean)
  );

  // Spectral kurtosis sums of each window
  cor_normalize_sk u_sk (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(i_pow_valid && running),
      .i_pow(i_pow),
      .i_restart(i_restart),
      .i_code(sk_code),
      .i_low(i_cfg.sk_low),
      .i_high(i_cfg.sk_high),
      .i_live(tap_live),
      .i_mean(tap_mean),
      .o_close_wr_en(close_wr_en),
      .o_close_wr_addr(close_wr_addr),
      .o_close_wr_data(close_wr_data),
      .o_close_start(close_start),
      .o_close_count(close_count),
      .o_close_channels(close_channels),
      .o_close_window(close_window),
      .o_close_low(close_low),
      .o_close_high(close_high)
  );

  // Window test, flag memory and engine lookups
  cor_normalize_sk_close #(
      .INST(INST)
  ) u_sk_close (
      .clk(clk),
      .rst_n(rst_n),
      .i_restart(i_restart),
      .i_enable(sk_enable_r),
      .i_code(sk_code_r),
      .i_nd(nd_r),
      .i_close_wr_en(close_wr_en),
      .i_close_wr_addr(close_wr_addr),
      .i_close_wr_data(close_wr_data),
      .i_close_start(close_start),
      .i_close_count(close_count),
      .i_close_channels(close_channels),
      .i_close_window(close_window),
      .i_close_low(close_low),
      .i_close_high(close_high),
      .i_sk_req_valid(i_sk_req_valid),
      .i_sk_req(i_sk_req),
      .o_sk_flags(o_sk_flags),
      .o_flag_event(o_sk_flag_event),
      .o_closed_samples(closed_samples)
  );

  // Align the normalized samples with the corner turn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clean_valid_r <= 1'b0;
    end else begin
      clean_valid_r <= stats_valid;
    end
  end

  always_ff @(posedge clk) begin
    clean_sample_r <= stats_sample;
    clean_time_r <= stats_time;
    clean_group_r <= stats_group;
    clean_eos_r <= stats_eos;
  end

  // Delay the ring's restart by the sample path, so that the samples of the
  // old stream still in the statistics pipeline reach the corner turn first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_restart_r <= '0;
    end else begin
      ring_restart_r <= {ring_restart_r[STATS_STAGES-1:0], i_restart};
    end
  end

  // Corner turn and ring writes
  cor_normalize_ring #(
      .INST(INST)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(clean_valid_r),
      .i_sample(clean_sample_r),
      .i_time(clean_time_r),
      .i_group(clean_group_r),
      .i_eos(clean_eos_r),
      .i_zero_dm(zero_dm_r),
      .i_running(running),
      .i_restart(ring_restart_r[STATS_STAGES]),
      .i_window(i_cfg.window),
      .i_oldest_sample(i_oldest_sample),
      .i_fetch_busy(i_fetch_busy),
      .o_wr_req_valid(o_wr_req_valid),
      .i_wr_req_ready(i_wr_req_ready),
      .o_wr_req(o_wr_req),
      .o_wr_data_valid(o_wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data(o_wr_data),
      .i_wr_resp_valid(i_wr_resp_valid),
      .i_wr_resp_err(i_wr_resp_err),
      .i_wr_req_fault(i_wr_req_fault),
      .o_ring_samples(written_samples),
      .o_overrun(o_overrun)
  );

  // Report only samples whose SK windows are closed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_samples_r <= '0;
    end else if (i_restart || (ring_restart_r != '0)) begin
      // Report nothing while the restart travels to the ring writer, which
      // may still be writing the old stream's last tiles
      ring_samples_r <= '0;
    end else if (sk_enable_r && (closed_samples < written_samples)) begin
      ring_samples_r <= closed_samples;
    end else begin
      ring_samples_r <= written_samples;
    end
  end

  assign o_ring_samples = ring_samples_r;

`ifndef SYNTHESIS
  // Power beats arrive in channel order within a sample
  a_pow_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_pow_valid && i_pow.sos |-> i_pow.chan == '0);
`endif

endmodule
