// Detector testbench

module tb_detect;
  import cor_pkg::*;

  localparam int NUM_VALUES = 16;
  localparam int CTRL_FIELDS = 4;

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  cor_lane_beat_t in_beat;
  cor_inst_cfg_t inst_cfg[NUM_INST];
  cor_inst_state_e inst_state[NUM_INST];
  logic [NUM_INST-1:0] inst_restart;
  logic [NUM_INST-1:0] search_restart;
  logic [EPOCH_W-1:0] chan_epoch;
  logic [NUM_INST-1:0] pow_valid;
  cor_pow_beat_t pow[NUM_INST];
  logic [NUM_INST-1:0] excise_event;
  logic [FRAME_W-1:0] start_frame[NUM_INST];

  cor_detect dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(in_valid),
      .i_beat(in_beat),
      .i_inst_cfg(inst_cfg),
      .i_inst_state(inst_state),
      .i_inst_restart(inst_restart),
      .o_inst_restart(search_restart),
      .i_chan_epoch(chan_epoch),
      .o_pow_valid(pow_valid),
      .o_pow(pow),
      .o_excise_event(excise_event),
      .o_start_frame(start_frame)
  );

  always #1 clk = ~clk;

  string outdir;
  int stim_file;
  int pow_file;
  int start_file;
  logic [FRAME_W-1:0] start_frame_r[NUM_INST];
  int errors = 0;
  int beats = 0;
  int excise_total[NUM_INST];
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 1000000;
  logic in_reset_r = 1'b1;

  // Read one clock of stimulus, returns 0 at the end of the file
  function automatic bit read_line();
    int fields;
    int unsigned rst_value, valid, sof, eof, frame, epoch, flags, chan_epoch_value;
    int unsigned value[NUM_VALUES];
    int unsigned ctrl[NUM_INST*CTRL_FIELDS];
    fields =
        $fscanf(stim_file, "%h %h %h %h %h %h %h", rst_value, valid, sof, eof, frame, epoch, flags);
    if (fields != 7) return 0;
    for (int v = 0; v < NUM_VALUES; v++) begin
      fields = $fscanf(stim_file, "%h", value[v]);
      if (fields != 1) return 0;
    end
    for (int v = 0; v < NUM_INST * CTRL_FIELDS; v++) begin
      fields = $fscanf(stim_file, "%h", ctrl[v]);
      if (fields != 1) return 0;
    end
    fields = $fscanf(stim_file, "%h", chan_epoch_value);
    if (fields != 1) return 0;
    chan_epoch = EPOCH_W'(chan_epoch_value);
    rst_n = rst_value[0];
    in_valid = valid[0];
    in_beat = '0;
    in_beat.sof = sof[0];
    in_beat.eof = eof[0];
    in_beat.frame = FRAME_W'(frame);
    in_beat.epoch = EPOCH_W'(epoch);
    in_beat.flags = cor_frame_flags_t'(flags[3:0]);
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      in_beat.x[lane].i = FFT_W'(value[4*lane]);
      in_beat.x[lane].q = FFT_W'(value[4*lane+1]);
      in_beat.y[lane].i = FFT_W'(value[4*lane+2]);
      in_beat.y[lane].q = FFT_W'(value[4*lane+3]);
    end
    for (int inst = 0; inst < NUM_INST; inst++) begin
      inst_state[inst]   = cor_inst_state_e'(ctrl[CTRL_FIELDS*inst][1:0]);
      inst_restart[inst] = ctrl[CTRL_FIELDS*inst+1][0];
      inst_cfg[inst].nf  = NF_W'(ctrl[CTRL_FIELDS*inst+2]);
      inst_cfg[inst].nt  = NT_W'(ctrl[CTRL_FIELDS*inst+3]);
    end
    return 1;
  endfunction

  // Record power beats, and the restarts passed on among them
  always @(posedge clk) begin
    cycle <= cycle + 1;
    in_reset_r <= !rst_n;
    if (rst_n) begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (search_restart[inst]) begin
          $fdisplay(pow_file, "R %0d %0d", inst, cycle);
        end
        if (pow_valid[inst]) begin
          $fdisplay(pow_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", inst,
                    pow[inst].sample, pow[inst].chan, pow[inst].sos, pow[inst].eos,
                    pow[inst].excise, pow[inst].power[0], pow[inst].power[1], pow[inst].power[2],
                    pow[inst].power[3], start_frame[inst]);
          beats++;
        end
        if (excise_event[inst]) excise_total[inst]++;
        if (!in_reset_r && (start_frame[inst] != start_frame_r[inst])) begin
          $fdisplay(start_file, "%0d %0d", inst, start_frame[inst]);
        end
        start_frame_r[inst] <= start_frame[inst];
      end
    end
  end

  // No output in reset or in the first clock after it
  always @(negedge clk) begin
    if ((!rst_n || in_reset_r) && (pow_valid != '0)) begin
      errors++;
      $error("tb: o_pow_valid high in or just after reset at cycle %0d", cycle);
    end
    if (cycle > max_cycles) begin
      $error("tb: watchdog expired after %0d cycles", cycle);
      $display("TEST FAILED watchdog");
      $finish;
    end
  end

  initial begin
    int summary;
    outdir = cor_tb_pkg::plusarg_outdir();
    void'($value$plusargs("max_cycles=%d", max_cycles));
    stim_file = $fopen({outdir, "/stim.txt"}, "r");
    if (stim_file == 0) begin
      $error("tb: cannot open %s/stim.txt", outdir);
      $display("TEST FAILED no stimulus");
      $finish;
    end
    pow_file   = $fopen({outdir, "/pow.txt"}, "w");
    start_file = $fopen({outdir, "/start.txt"}, "w");
    for (int inst = 0; inst < NUM_INST; inst++) begin
      excise_total[inst] = 0;
      inst_cfg[inst] = '0;
      inst_state[inst] = INST_IDLE;
    end

    // Hold reset, then play the stimulus one line per clock
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_beat = '0;
    inst_restart = '0;
    chan_epoch = '0;
    repeat (4) @(posedge clk);
    $display("tb: playing stimulus");
    while (1) begin
      @(negedge clk);
      if (!read_line()) break;
      if (cycle % 4000 == 0) $display("tb: cycle %0d, %0d power beats", cycle, beats);
    end
    @(negedge clk);
    in_valid = 1'b0;
    inst_restart = '0;
    repeat (20) @(posedge clk);

    summary = $fopen({outdir, "/summary.txt"}, "w");
    for (int inst = 0; inst < NUM_INST; inst++) begin
      $fdisplay(summary, "excise %0d %0d", inst, excise_total[inst]);
    end
    $fclose(summary);
    $fclose(pow_file);
    $fclose(start_file);
    $display("tb: %0d cycles, %0d power beats", cycle, beats);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
