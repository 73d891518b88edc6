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

    // Of the configuration only the time constant and window base are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_inst_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input cor_inst_state_e i_state,
    input logic i_restart,
    // The mode matters only to the later spectral kurtosis stage
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_mode_e i_mode,
    /* verilator lint_on UNUSEDSIGNAL */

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
    input logic i_fetch_busy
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

  assign running = (i_state == INST_RUNNING);

  // Take a new time constant at block boundaries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log2_r <= '0;
    end else if (!running || (i_pow_valid && i_pow.sos && (i_pow.sample[7:0] == '0))) begin
      log2_r <= i_cfg.norm_log2;
    end
  end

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
      .o_eos(stats_eos)
  );

  // Spectral kurtosis flags and zero-DM subtraction go in this stage, which
  // passes samples through unchanged until they are built.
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
      .i_running(running),
      .i_restart(i_restart),
      .i_base(i_cfg.window.base),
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
      .o_ring_samples(o_ring_samples),
      .o_overrun(o_overrun)
  );

`ifndef SYNTHESIS
  // Power beats arrive in channel order within a sample
  a_pow_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_pow_valid && i_pow.sos |-> i_pow.chan == '0);
`endif

endmodule
