// Detector Stokes I front end

module cor_detect_power
  import cor_pkg::*;
  import cor_detect_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic i_valid,
    // Mode and saturation flags are not used, instance channels follow the frame ends
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_lane_beat_t i_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic o_valid,
    output logic [FFT_LANES-1:0][POWER_W-1:0] o_power,
    output logic o_sof,
    output logic o_eof,
    output logic [FRAME_W-1:0] o_frame,
    output logic [EPOCH_W-1:0] o_epoch,
    output logic o_excise
);

  localparam int NUM_PARTS = 4;
  localparam int STAGES = 3;

  typedef struct packed {
    logic sof;
    logic eof;
    logic [FRAME_W-1:0] frame;
    logic [EPOCH_W-1:0] epoch;
    logic excise;
  } info_t;

  logic [FFT_LANES-1:0][NUM_PARTS-1:0][FFT_W-1:0] parts;
  logic [FFT_LANES-1:0][NUM_PARTS-1:0][MAG_W-1:0] magnitude_r;
  logic [FFT_LANES-1:0][NUM_PARTS-1:0][SQUARE_W-1:0] square;
  logic [FFT_LANES-1:0][NUM_PARTS-1:0][SQUARE_W-1:0] square_r;
  logic [FFT_LANES-1:0][POWER_W-1:0] power_r;
  logic [STAGES-1:0] valid_r;
  info_t info;
  info_t info_r[STAGES];

  // Gather the four real parts of each lane
  for (genvar lane = 0; lane < FFT_LANES; lane++) begin : g_parts
    assign parts[lane][0] = i_beat.x[lane].i;
    assign parts[lane][1] = i_beat.x[lane].q;
    assign parts[lane][2] = i_beat.y[lane].i;
    assign parts[lane][3] = i_beat.y[lane].q;
  end

  // Take magnitudes
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      for (int part = 0; part < NUM_PARTS; part++) begin
        magnitude_r[lane][part] <= parts[lane][part][FFT_W-1] ?
            MAG_W'(-parts[lane][part]) : MAG_W'(parts[lane][part]);
      end
    end
  end

  // Square
  for (genvar lane = 0; lane < FFT_LANES; lane++) begin : g_lane
    for (genvar part = 0; part < NUM_PARTS; part++) begin : g_part
      cor_detect_square u_square (
          .i_magnitude(magnitude_r[lane][part]),
          .o_square(square[lane][part])
      );
    end
  end

  always_ff @(posedge clk) begin
    square_r <= square;
  end

  // Add the four squares and scale
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      logic [POWER_SUM_W-1:0] sum;
      sum = POWER_SUM_W'(square_r[lane][0]) + POWER_SUM_W'(square_r[lane][1]) +
          POWER_SUM_W'(square_r[lane][2]) + POWER_SUM_W'(square_r[lane][3]);
      power_r[lane] <= POWER_W'(sum >> POWER_SHIFT);
    end
  end

  // Delay the frame fields with the data
  assign info.sof = i_beat.sof;
  assign info.eof = i_beat.eof;
  assign info.frame = i_beat.frame;
  assign info.epoch = i_beat.epoch;
  assign info.excise = i_beat.flags.invalid || i_beat.flags.gap;

  always_ff @(posedge clk) begin
    info_r[0] <= info;
    for (int stage = 1; stage < STAGES; stage++) begin
      info_r[stage] <= info_r[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_power = power_r;
  assign o_sof = info_r[STAGES-1].sof;
  assign o_eof = info_r[STAGES-1].eof;
  assign o_frame = info_r[STAGES-1].frame;
  assign o_epoch = info_r[STAGES-1].epoch;
  assign o_excise = info_r[STAGES-1].excise;

endmodule
