// Channel requantizer and output stream

module cor_requant
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_valid,
    input cor_lane_beat_t i_beat,
    // Only the gain bank and shift are used, the other fields serve the filter and FFT
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_chan_active_t i_active,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_gain_wr_valid,
    input logic [CHAN_W-1:0] i_gain_wr_addr,
    input logic [GAIN_W-1:0] i_gain_wr_data,
    output logic o_req_valid,
    output cor_req_beat_t o_req,
    output logic o_chan_tvalid,
    input logic i_chan_tready,
    output logic [CHAN_TDATA_W-1:0] o_chan_tdata,
    output logic o_chan_tlast,
    output logic [CHAN_TUSER_W-1:0] o_chan_tuser,
    output logic [SAT_EVENT_W-1:0] o_req_sat_count,
    output logic o_frame_drop_event
);

  localparam int NUM_SAMPLES = NUM_POL * FFT_LANES;
  localparam int GAIN_WORDS = MAX_CHANNELS / FFT_LANES;
  localparam int GAIN_WORD_W = $clog2(GAIN_WORDS);
  localparam int GAIN_DEPTH = 2 * GAIN_WORDS;
  localparam int PROD_W = FFT_W + GAIN_W + 1;
  localparam int PRE_SHIFT = 7;
  localparam int SHIFTED_W = PROD_W - PRE_SHIFT;
  localparam int FIFO_DEPTH = 2048;
  localparam int FIFO_WIDTH = CHAN_TUSER_W + 1 + CHAN_TDATA_W;
  localparam int FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 4);
  localparam int PIPE_STAGES = 6;

  typedef struct packed {
    logic sof;
    logic eof;
    logic [FRAME_W-1:0] frame;
    logic [EPOCH_W-1:0] epoch;
    cor_mode_e mode;
    cor_frame_flags_t flags;
    logic [REQ_SHIFT_W-1:0] shift;
  } meta_t;

  // Frame-level selections
  logic [GAIN_WORD_W-1:0] beat_index_r;
  logic gain_bank_r;
  logic [REQ_SHIFT_W-1:0] req_shift_r;
  logic [GAIN_WORD_W-1:0] beat_index;
  logic gain_bank;
  logic [REQ_SHIFT_W-1:0] req_shift;

  // Pipeline
  logic [PIPE_STAGES-1:0] valid_r;
  meta_t meta_r[PIPE_STAGES];
  cor_iq18_t [NUM_SAMPLES-1:0] sample_in;
  cor_iq18_t [NUM_SAMPLES-1:0] sample_r[2];
  logic [GAIN_W-1:0] gain_rdata[FFT_LANES];
  logic [GAIN_W-1:0] gain_r[FFT_LANES];
  logic signed [PROD_W-1:0] prod_i_r[NUM_SAMPLES];
  logic signed [PROD_W-1:0] prod_q_r[NUM_SAMPLES];
  logic signed [SHIFTED_W-1:0] shifted_i_r[NUM_SAMPLES];
  logic signed [SHIFTED_W-1:0] shifted_q_r[NUM_SAMPLES];
  logic signed [SHIFTED_W-1:0] rounded_i_r[NUM_SAMPLES];
  logic signed [SHIFTED_W-1:0] rounded_q_r[NUM_SAMPLES];

  // Output stage
  logic [NUM_SAMPLES-1:0] sample_sat;
  cor_iq8_t [NUM_SAMPLES-1:0] sample_out;
  logic frame_sat_r;
  logic frame_sat;
  logic [SAT_EVENT_W-1:0] sat_count;

  // Output FIFO
  logic admit_r;
  logic admit_now;
  logic fifo_push;
  logic fifo_pop;
  logic fifo_ready;
  logic [FIFO_LEVEL_W-1:0] fifo_level;
  logic [FIFO_LEVEL_W-1:0] fifo_free_r;
  logic [FIFO_LEVEL_W-1:0] frame_beats;
  cor_chan_tuser_t tuser;
  logic [FIFO_WIDTH-1:0] fifo_in;
  logic [FIFO_WIDTH-1:0] fifo_out;

  // Select the gain word and frame settings, latched at sof
  assign beat_index = i_beat.sof ? '0 : beat_index_r;
  assign gain_bank  = i_beat.sof ? i_active.gain_bank : gain_bank_r;
  assign req_shift  = i_beat.sof ? i_active.req_shift : req_shift_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index_r <= '0;
      gain_bank_r  <= 1'b0;
      req_shift_r  <= '0;
    end else if (i_valid) begin
      beat_index_r <= beat_index + 1'b1;
      gain_bank_r  <= gain_bank;
      req_shift_r  <= req_shift;
    end
  end

  // Gain tables, one per lane, bank in the top address bit
  for (genvar lane = 0; lane < FFT_LANES; lane++) begin : g_gain
    logic wr_en;
    assign wr_en = i_gain_wr_valid && (i_gain_wr_addr[1:0] == 2'(lane));

    cor_ram_1r1w #(
        .DEPTH(GAIN_DEPTH),
        .WIDTH(GAIN_W)
    ) u_gain (
        .clk(clk),
        .i_wr_en(wr_en),
        .i_wr_addr({~i_active.gain_bank, i_gain_wr_addr[CHAN_W-1:2]}),
        .i_wr_data(i_gain_wr_data),
        .i_rd_en(i_valid),
        .i_rd_addr({gain_bank, beat_index}),
        .o_rd_data(gain_rdata[lane])
    );
  end

  // Gather the samples of both polarizations
  for (genvar lane = 0; lane < FFT_LANES; lane++) begin : g_gather
    assign sample_in[lane] = i_beat.x[lane];
    assign sample_in[FFT_LANES+lane] = i_beat.y[lane];
  end

  // Advance the valid chain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[PIPE_STAGES-2:0], i_valid};
    end
  end

  // Carry frame fields along
  always_ff @(posedge clk) begin
    meta_r[0] <= '{
        sof: i_beat.sof,
        eof: i_beat.eof,
        frame: i_beat.frame,
        epoch: i_beat.epoch,
        mode: i_beat.mode,
        flags: i_beat.flags,
        shift: req_shift
    };
    for (int stage = 1; stage < PIPE_STAGES; stage++) begin
      meta_r[stage] <= meta_r[stage-1];
    end
  end

  // Wait for the gain read and register it
  always_ff @(posedge clk) begin
    sample_r[0] <= sample_in;
    sample_r[1] <= sample_r[0];
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      gain_r[lane] <= gain_rdata[lane];
    end
  end

  // Multiply by the gain
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      prod_i_r[s] <= sample_r[1][s].i * $signed({1'b0, gain_r[s%FFT_LANES]});
      prod_q_r[s] <= sample_r[1][s].q * $signed({1'b0, gain_r[s%FFT_LANES]});
    end
  end

  // Shift down to one bit above the rounding point
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      shifted_i_r[s] <= SHIFTED_W'(prod_i_r[s] >>> (PRE_SHIFT + int'(meta_r[2].shift)));
      shifted_q_r[s] <= SHIFTED_W'(prod_q_r[s] >>> (PRE_SHIFT + int'(meta_r[2].shift)));
    end
  end

  // Round half up
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      rounded_i_r[s] <= (shifted_i_r[s] + SHIFTED_W'(1)) >>> 1;
      rounded_q_r[s] <= (shifted_q_r[s] + SHIFTED_W'(1)) >>> 1;
    end
  end

  // Saturate to 8 bits and count clamped samples
  function automatic logic signed [IQ_W-1:0] sat8(logic signed [SHIFTED_W-1:0] value);
    if (value > SHIFTED_W'(127)) begin
      return IQ_W'(127);
    end else if (value < -SHIFTED_W'(128)) begin
      return IQ_W'(-128);
    end
    return value[IQ_W-1:0];
  endfunction

  function automatic logic clamps(logic signed [SHIFTED_W-1:0] value);
    return (value > SHIFTED_W'(127)) || (value < -SHIFTED_W'(128));
  endfunction

  always_comb begin
    sat_count = '0;
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      sample_out[s].i = sat8(rounded_i_r[s]);
      sample_out[s].q = sat8(rounded_q_r[s]);
      sample_sat[s] = clamps(rounded_i_r[s]) || clamps(rounded_q_r[s]);
      sat_count = sat_count + SAT_EVENT_W'(sample_sat[s]);
    end
  end

  assign frame_sat = (|sample_sat) || (frame_sat_r && !meta_r[4].sof);

  // Register the requantized beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_sat_r <= 1'b0;
      o_req_sat_count <= '0;
    end else begin
      if (valid_r[4]) begin
        frame_sat_r <= frame_sat;
      end
      o_req_sat_count <= valid_r[4] ? sat_count : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      o_req.data[32*lane+:32] <= {sample_out[FFT_LANES+lane], sample_out[lane]};
    end
    o_req.sof <= meta_r[4].sof;
    o_req.eof <= meta_r[4].eof;
    o_req.frame <= meta_r[4].frame;
    o_req.epoch <= meta_r[4].epoch;
    o_req.flags <= meta_r[4].flags;
    o_req.req_sat <= frame_sat;
  end

  assign o_req_valid = valid_r[5];

  // Admit a frame only if all its beats fit. The free count mirrors the FIFO
  // level, so that the room check is a compare and not an add.
  assign frame_beats = FIFO_LEVEL_W'(mode_channels(meta_r[5].mode) >> 2);
  assign admit_now   = frame_beats <= fifo_free_r;
  assign fifo_push   = o_req_valid && (o_req.sof ? admit_now : admit_r);
  assign fifo_pop    = o_chan_tvalid && i_chan_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit_r <= 1'b0;
      o_frame_drop_event <= 1'b0;
      fifo_free_r <= FIFO_LEVEL_W'(FIFO_DEPTH);
    end else begin
      fifo_free_r <= fifo_free_r - FIFO_LEVEL_W'(fifo_push) + FIFO_LEVEL_W'(fifo_pop);
      if (o_req_valid && o_req.sof) begin
        admit_r <= admit_now;
      end
      o_frame_drop_event <= o_req_valid && o_req.sof && !admit_now;
    end
  end

  // Build the stream word
  always_comb begin
    tuser = '0;
    tuser.frame = o_req.frame[FRAME_TAG_W-1:0];
    tuser.sof = o_req.sof;
    if (o_req.eof) begin
      tuser.invalid = o_req.flags.invalid;
      tuser.gap = o_req.flags.gap;
      tuser.pfb_sat = o_req.flags.pfb_sat;
      tuser.fft_sat = o_req.flags.fft_sat;
      tuser.req_sat = o_req.req_sat;
    end
  end

  assign fifo_in = {tuser, o_req.eof, o_req.data};

  cor_mem_fifo #(
      .WIDTH(FIFO_WIDTH),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(fifo_push),
      .o_ready(fifo_ready),
      .i_data(fifo_in),
      .o_valid(o_chan_tvalid),
      .i_ready(i_chan_tready),
      .o_data(fifo_out),
      .o_level(fifo_level)
  );

  assign o_chan_tdata = fifo_out[CHAN_TDATA_W-1:0];
  assign o_chan_tlast = fifo_out[CHAN_TDATA_W];
  assign o_chan_tuser = fifo_out[FIFO_WIDTH-1-:CHAN_TUSER_W];

`ifndef SYNTHESIS
  // Stream rules
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_chan_tvalid && !i_chan_tready |=> o_chan_tvalid);
  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && o_chan_tvalid && !i_chan_tready |=> $stable(
      o_chan_tdata
  ) && $stable(
      o_chan_tlast
  ) && $stable(
      o_chan_tuser
  ));

  // Admission keeps the FIFO from overflowing
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fifo_push |-> fifo_ready);
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level <= FIFO_LEVEL_W'(FIFO_DEPTH));
  a_free_mirror :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_free_r + fifo_level == FIFO_LEVEL_W'(FIFO_DEPTH));
  a_sat_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_req_sat_count <= SAT_EVENT_W'(NUM_SAMPLES));
`endif

endmodule
