// Detector and integrator

module cor_detect
  import cor_pkg::*;
  import cor_detect_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic i_valid,
    input cor_lane_beat_t i_beat,

    input cor_inst_cfg_t i_inst_cfg[NUM_INST],
    input cor_inst_state_e i_inst_state[NUM_INST],
    input logic [NUM_INST-1:0] i_inst_restart,
    output logic [NUM_INST-1:0] o_inst_restart,
    input logic [EPOCH_W-1:0] i_chan_epoch,

    output logic [NUM_INST-1:0] o_pow_valid,
    output cor_pow_beat_t o_pow[NUM_INST],
    output logic [NUM_INST-1:0] o_excise_event,
    output logic [FRAME_W-1:0] o_start_frame[NUM_INST]
);

  logic power_valid;
  logic [FFT_LANES-1:0][POWER_W-1:0] power;
  logic power_sof;
  logic power_eof;
  logic [FRAME_W-1:0] power_frame;
  logic [EPOCH_W-1:0] power_epoch;
  logic power_excise;

  // Channel power, shared by the contexts
  cor_detect_power u_power (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(i_valid),
      .i_beat(i_beat),
      .o_valid(power_valid),
      .o_power(power),
      .o_sof(power_sof),
      .o_eof(power_eof),
      .o_frame(power_frame),
      .o_epoch(power_epoch),
      .o_excise(power_excise)
  );

  // One context per instance
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_context
    cor_detect_context u_context (
        .clk(clk),
        .rst_n(rst_n),
        .i_valid(power_valid),
        .i_power(power),
        .i_sof(power_sof),
        .i_eof(power_eof),
        .i_frame(power_frame),
        .i_epoch(power_epoch),
        .i_excise(power_excise),
        .i_chan_epoch(i_chan_epoch),
        .i_cfg(i_inst_cfg[inst]),
        .i_state(i_inst_state[inst]),
        .i_restart(i_inst_restart[inst]),
        .o_restart(o_inst_restart[inst]),
        .o_pow_valid(o_pow_valid[inst]),
        .o_pow(o_pow[inst]),
        .o_excise_event(o_excise_event[inst]),
        .o_start_frame(o_start_frame[inst])
    );
  end

`ifndef SYNTHESIS
  // Frames enter whole, sof first
  a_input_frame :
  assert property (@(posedge clk) disable iff (!rst_n) i_valid && i_beat.sof |-> !i_beat.eof);
`endif

endmodule
