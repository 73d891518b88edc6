// FFT unit testbench

module tb_fft;

  import cor_pkg::*;

  localparam int RESET_CLOCKS = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  cor_lane_beat_t in_beat = '0;
  logic [FFT_SCALE_W-1:0] scale = '0;
  logic out_valid;
  cor_lane_beat_t out_beat;
  logic [NUM_SAT_STAGES-1:0] sat_stage;
  logic idle;

  longint cycle = 0;
  longint max_cycles = 2000000;
  string outdir = ".";
  int stim_file;
  int out_file;
  int sat_file;
  int frames_out = 0;
  int errors = 0;

  always #1ns clk = ~clk;

  cor_fft u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(in_valid),
      .i_beat(in_beat),
      .i_scale(scale),
      .o_valid(out_valid),
      .o_beat(out_beat),
      .o_sat_stage(sat_stage),
      .o_idle(idle)
  );

  // Widen a sample before printing it, because one simulator prints signed
  // struct fields with stray upper bits
  function automatic int as_int(logic signed [FFT_W-1:0] value);
    return int'(value);
  endfunction

  // Count clocks and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $error("watchdog: %0d clocks", cycle);
      $display("TEST FAILED watchdog");
      $finish;
    end
  end

  // Record every output beat and every saturation pulse. Inputs change and
  // outputs are sampled on the falling edge, so both simulators see settled values.
  always @(negedge clk) begin
    if (rst_n && out_valid) begin
      $fwrite(out_file, "%0d %0d %0d %0d %0d %0d %0d", cycle, out_beat.sof, out_beat.eof,
              out_beat.frame, out_beat.epoch, out_beat.mode, out_beat.flags);
      for (int lane = 0; lane < FFT_LANES; lane++) begin
        $fwrite(out_file, " %0d %0d", as_int(out_beat.x[lane].i), as_int(out_beat.x[lane].q));
      end
      for (int lane = 0; lane < FFT_LANES; lane++) begin
        $fwrite(out_file, " %0d %0d", as_int(out_beat.y[lane].i), as_int(out_beat.y[lane].q));
      end
      $fwrite(out_file, "\n");
      if (out_beat.eof) begin
        frames_out++;
        if (frames_out % 8 == 0) begin
          $display("tb_fft: %0d frames out at clock %0d", frames_out, cycle);
        end
      end
    end
    if (rst_n && sat_stage != '0) begin
      $fwrite(sat_file, "%0d %0d\n", cycle, sat_stage);
    end
  end

  // Drive one frame, or only its first beats when a reset cuts it
  task automatic drive_frame(input cor_mode_e mode, input int beats, input int limit,
                             input logic [31:0] frame, input logic [7:0] epoch,
                             input int flags_on_eof, input cor_frame_flags_t flags,
                             ref int samples[][4]);
    for (int beat = 0; beat < limit; beat++) begin
      in_valid = 1'b1;
      in_beat.sof = (beat == 0);
      in_beat.eof = (beat == beats - 1);
      in_beat.frame = frame;
      in_beat.epoch = epoch;
      in_beat.mode = mode;
      in_beat.flags = (flags_on_eof == 0 || beat == beats - 1) ? flags : '0;
      for (int lane = 0; lane < FFT_LANES; lane++) begin
        in_beat.x[lane].i = FFT_W'(samples[4*beat+lane][0]);
        in_beat.x[lane].q = FFT_W'(samples[4*beat+lane][1]);
        in_beat.y[lane].i = FFT_W'(samples[4*beat+lane][2]);
        in_beat.y[lane].q = FFT_W'(samples[4*beat+lane][3]);
      end
      @(negedge clk);
    end
    in_valid = 1'b0;
    in_beat  = '0;
  endtask

  initial begin
    int frame_count;
    int mode_code;
    int scale_value;
    int gap;
    int reset_before;
    int frame;
    int epoch;
    int flags_on_eof;
    int flags;
    int kind;
    int size;
    int samples[][4];
    int last_mode;
    int status;

    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("outdir=%s", outdir));
    stim_file = $fopen({outdir, "/stim.txt"}, "r");
    out_file  = $fopen({outdir, "/out.txt"}, "w");
    sat_file  = $fopen({outdir, "/sat.txt"}, "w");
    if (stim_file == 0 || out_file == 0 || sat_file == 0) begin
      $error("cannot open the files in %s", outdir);
      $display("TEST FAILED files");
      $finish;
    end
    status = $fscanf(stim_file, "%d", frame_count);
    $display("tb_fft: %0d frames from %s", frame_count, outdir);

    // Leave reset on a falling edge
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;

    last_mode = -1;
    for (int index = 0; index < frame_count; index++) begin
      status = $fscanf(
          stim_file,
          "%d %d %d %d %d %d %d %d %d",
          mode_code,
          scale_value,
          gap,
          reset_before,
          frame,
          epoch,
          flags_on_eof,
          flags,
          kind
      );
      if (status != 9) begin
        $error("stimulus header %0d unreadable", index);
        errors++;
        break;
      end
      size = int'(mode_channels(cor_mode_e'(mode_code)));
      samples = new[size];
      for (int sample = 0; sample < size; sample ++) begin
        status = $fscanf(
            stim_file,
            "%d %d %d %d",
            samples[sample][0],
            samples[sample][1],
            samples[sample][2],
            samples[sample][3]
        );
        if (status != 4) begin
          $error("stimulus sample %0d of frame %0d unreadable", sample, index);
          errors++;
        end
      end

      // Change the size only with the FFT empty
      if (mode_code != last_mode) begin
        while (!idle) @(negedge clk);
        $display("tb_fft: %0d-point frames from clock %0d", size, cycle);
      end
      last_mode = mode_code;

      // Keep the schedule steady while frames are inside
      if (scale != FFT_SCALE_W'(scale_value)) begin
        while (!idle) @(negedge clk);
        scale = FFT_SCALE_W'(scale_value);
      end
      repeat (gap) @(negedge clk);

      // Cut a frame in half with a reset
      if (reset_before != 0) begin
        drive_frame(cor_mode_e'(mode_code), size / 4, size / 8, 32'(frame), 8'(epoch), flags_on_eof,
                    cor_frame_flags_t'(flags), samples);
        rst_n = 1'b0;
        $fwrite(out_file, "R %0d\n", cycle);
        repeat (RESET_CLOCKS) @(negedge clk);
        rst_n = 1'b1;
        $display("tb_fft: reset in mid-frame at clock %0d", cycle);
      end

      drive_frame(cor_mode_e'(mode_code), size / 4, size / 4, 32'(frame), 8'(epoch), flags_on_eof,
                  cor_frame_flags_t'(flags), samples);
    end

    // Drain
    repeat (8) @(negedge clk);
    while (!idle) @(negedge clk);
    repeat (8) @(negedge clk);
    if (out_valid) begin
      $error("output still valid after the FFT went idle");
      errors++;
    end
    $fclose(out_file);
    $fclose(sat_file);
    $display("tb_fft: %0d frames out, %0d clocks", frames_out, cycle);
    if (errors != 0) begin
      $display("TEST FAILED %0d errors", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
