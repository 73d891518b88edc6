// Stokes rounding testbench

module tb_stokes_round;
  import cor_pkg::*;
  import cor_stokes_pkg::*;

  localparam int DRAIN_CLOCKS = 20;
  localparam int CHAN_FIELDS = 5;

  logic clk = 1'b0;
  logic rst_n;
  cor_stokes_in_t sums;
  logic beat_valid;
  cor_stokes_beat_t beat;
  logic close;
  cor_stokes_close_t close_flags;
  logic [SAT_COUNT_W-1:0] sat_count;

  cor_stokes_pack dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_sums(sums),
      .o_beat_valid(beat_valid),
      .o_beat(beat),
      .o_close(close),
      .o_close_flags(close_flags),
      .o_sat_count(sat_count)
  );

  always #1 clk = ~clk;

  string outdir;
  int stim_file;
  int out_file;
  int beats = 0;
  int closes = 0;
  longint unsigned cycles = 0;
  logic in_sample = 1'b0;

  // Read one clock of stimulus, returns 0 at the end of the file
  function automatic bit read_line();
    int fields;
    logic [63:0] first, last, shift;
    logic [63:0] chan[CHAN_FIELDS];
    fields = $fscanf(stim_file, "%h %h %h", first, last, shift);
    if (fields != 3) return 0;
    sums = '0;
    sums.first = first[0];
    sums.last = last[0];
    sums.shift = STOKES_SHIFT_W'(shift);
    for (int lane = 0; lane < STOKES_LANES; lane++) begin
      for (int field = 0; field < CHAN_FIELDS; field++) begin
        fields = $fscanf(stim_file, "%h", chan[field]);
        if (fields != 1) return 0;
      end
      sums.chan[lane].i = POW_W'(chan[0]);
      sums.chan[lane].i_clamped = chan[1][0];
      sums.chan[lane].q = STOKES_SUM_W'(chan[2]);
      sums.chan[lane].u = STOKES_SUM_W'(chan[3]);
      sums.chan[lane].v = STOKES_SUM_W'(chan[4]);
    end
    sums.count = (sums.first || sums.last || in_sample) ? STOKES_COUNT_W'(STOKES_LANES) : '0;
    return 1;
  endfunction

  // Follow the sample being presented, so its middle clocks carry channels
  always @(posedge clk) begin
    if (rst_n) begin
      if (sums.first) in_sample <= 1'b1;
      if (sums.last) in_sample <= 1'b0;
    end
  end

  // Record formed beats and saturation counts
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (rst_n) begin
      if (beat_valid) begin
        $fdisplay(out_file, "B %0d %012h %0128h", beat.last, beat.user, beat.data);
        beats++;
      end
      if (close) begin
        closes++;
      end
      if (sat_count != '0) begin
        $fdisplay(out_file, "S %0d", sat_count);
      end
    end
  end

  // Stop a run that hangs
  cor_tb_watchdog u_watchdog (
      .clk(clk)
  );

  initial begin
    outdir = cor_tb_pkg::plusarg_outdir();
    stim_file = $fopen({outdir, "/stim.txt"}, "r");
    if (stim_file == 0) begin
      $error("tb: cannot open %s/stim.txt", outdir);
      $display("TEST FAILED no stimulus");
      $finish;
    end
    out_file = $fopen({outdir, "/out.txt"}, "w");

    // Hold reset, then play the stimulus one line per clock
    rst_n = 1'b0;
    sums  = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    $display("tb: playing stimulus");
    while (1) begin
      @(negedge clk);
      if (!read_line()) break;
    end

    // Drain the pipeline
    sums = '0;
    repeat (DRAIN_CLOCKS) @(negedge clk);
    $fclose(out_file);
    $display("tb: %0d beats formed", beats);
    if (closes > 0) begin
      $display("TEST FAILED %0d closes without a cut", closes);
    end else if (beats > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED no beat formed");
    end
    $finish;
  end

endmodule
