// Stokes output unit testbench

module tb_stokes;
  import cor_pkg::*;
  import cor_stokes_pkg::*;

  localparam int DRAIN_CLOCKS = 400;
  localparam int SIDE_FIELDS = 8;
  localparam int CHAN_FIELDS = 5;

  logic clk = 1'b0;
  logic rst_n;
  cor_stokes_in_t sums[NUM_INST];
  logic tvalid;
  logic tready;
  logic [STOKES_TDATA_W-1:0] tdata;
  logic tlast;
  logic [STOKES_TID_W-1:0] tid;
  logic [STOKES_TUSER_W-1:0] tuser;
  logic [SAT_COUNT_W-1:0] sat_count[NUM_INST];
  logic [NUM_INST-1:0] trunc_event;
  logic [NUM_INST-1:0] drop_event;

  cor_stokes dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_sums(sums),
      .o_stokes_tvalid(tvalid),
      .i_stokes_tready(tready),
      .o_stokes_tdata(tdata),
      .o_stokes_tlast(tlast),
      .o_stokes_tid(tid),
      .o_stokes_tuser(tuser),
      .o_sat_count(sat_count),
      .o_trunc_event(trunc_event),
      .o_drop_event(drop_event)
  );

  always #1 clk = ~clk;

  string outdir;
  int stim_file;
  int out_file;
  int errors = 0;
  int beats = 0;
  int packets = 0;
  int drops = 0;
  int truncations = 0;
  longint clock = -1;
  longint unsigned cycles = 0;
  logic in_reset_r = 1'b0;
  logic stalled_r = 1'b0;
  logic [STOKES_TDATA_W-1:0] stalled_data_r;
  logic [STOKES_TUSER_W-1:0] stalled_user_r;
  logic [STOKES_TID_W-1:0] stalled_tid_r;
  logic stalled_last_r;
  cor_tb_pkg::cor_tb_rng rng;

  // Fill a lane past the count with noise, which the unit must ignore
  function automatic cor_stokes_sums_t noise_sums();
    cor_stokes_sums_t value;
    value.i = 32'(rng.next());
    value.i_clamped = rng.chance(50);
    value.q = STOKES_SUM_W'(rng.next());
    value.u = STOKES_SUM_W'(rng.next());
    value.v = STOKES_SUM_W'(rng.next());
    return value;
  endfunction

  // Read one clock of stimulus, returns 0 at the end of the file
  function automatic bit read_line();
    int fields;
    logic [63:0] rst_value, ready_value;
    logic [63:0] side[SIDE_FIELDS];
    logic [63:0] chan[CHAN_FIELDS];
    fields = $fscanf(stim_file, "%h %h", rst_value, ready_value);
    if (fields != 2) return 0;
    rst_n  = rst_value[0];
    tready = ready_value[0];
    for (int inst = 0; inst < NUM_INST; inst++) begin
      for (int field = 0; field < SIDE_FIELDS; field++) begin
        fields = $fscanf(stim_file, "%h", side[field]);
        if (fields != 1) return 0;
      end
      sums[inst].count = STOKES_COUNT_W'(side[0]);
      sums[inst].first = side[1][0];
      sums[inst].last = side[2][0];
      sums[inst].cut = side[3][0];
      sums[inst].sample = TIME_W'(side[4]);
      sums[inst].stream = STREAM_W'(side[5]);
      sums[inst].shift = STOKES_SHIFT_W'(side[6]);
      sums[inst].flags = cor_frame_flags_t'(side[7][3:0]);
      for (int lane = 0; lane < STOKES_LANES; lane++) begin
        if (64'(lane) < side[0]) begin
          for (int field = 0; field < CHAN_FIELDS; field++) begin
            fields = $fscanf(stim_file, "%h", chan[field]);
            if (fields != 1) return 0;
          end
          sums[inst].chan[lane].i = POW_W'(chan[0]);
          sums[inst].chan[lane].i_clamped = chan[1][0];
          sums[inst].chan[lane].q = STOKES_SUM_W'(chan[2]);
          sums[inst].chan[lane].u = STOKES_SUM_W'(chan[3]);
          sums[inst].chan[lane].v = STOKES_SUM_W'(chan[4]);
        end else begin
          sums[inst].chan[lane] = noise_sums();
        end
      end
    end
    return 1;
  endfunction

  // Present no channels
  task automatic idle_inputs();
    for (int inst = 0; inst < NUM_INST; inst++) begin
      sums[inst] = '0;
      for (int lane = 0; lane < STOKES_LANES; lane++) begin
        sums[inst].chan[lane] = noise_sums();
      end
    end
  endtask

  // Record accepted beats, counter events and resets
  always @(posedge clk) begin
    cycles <= cycles + 1;
    in_reset_r <= !rst_n;
    if (!rst_n && !in_reset_r && clock >= 0) begin
      $fdisplay(out_file, "R %0d", clock);
    end
    if (rst_n) begin
      if (tvalid && tready) begin
        $fdisplay(out_file, "B %0d %0d %0d %012h %0128h", clock, tid, tlast, tuser, tdata);
        beats++;
        if (tlast) packets++;
      end
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (sat_count[inst] != '0) begin
          $fdisplay(out_file, "S %0d %0d %0d", clock, inst, sat_count[inst]);
        end
        if (trunc_event[inst]) begin
          $fdisplay(out_file, "T %0d %0d", clock, inst);
          truncations++;
        end
        if (drop_event[inst]) begin
          $fdisplay(out_file, "D %0d %0d", clock, inst);
          drops++;
        end
      end
    end
  end

  // Stalled beats hold, and nothing leaves in reset or in the first clock after it
  always @(posedge clk) begin
    if (rst_n && stalled_r && !(tvalid && tdata == stalled_data_r && tuser == stalled_user_r &&
                                tid == stalled_tid_r && tlast == stalled_last_r)) begin
      errors++;
      $error("tb: stalled beat changed at clock %0d", clock);
    end
    stalled_r <= rst_n && tvalid && !tready;
    stalled_data_r <= tdata;
    stalled_user_r <= tuser;
    stalled_tid_r <= tid;
    stalled_last_r <= tlast;
  end

  always @(posedge clk) begin
    if (in_reset_r && (tvalid || tdata != '0 || tlast || tid != '0 || tuser != '0 ||
                       trunc_event != '0 || drop_event != '0)) begin
      errors++;
      $error("tb: stream or events active in or just after reset at clock %0d", clock);
    end
    for (int inst = 0; inst < NUM_INST; inst++) begin
      if (in_reset_r && sat_count[inst] != '0) begin
        errors++;
        $error("tb: saturation count of instance %0d just after reset at clock %0d", inst, clock);
      end
    end
  end

  // Stop a run that hangs
  cor_tb_watchdog u_watchdog (
      .clk(clk)
  );

  initial begin
    int summary;
    outdir = cor_tb_pkg::plusarg_outdir();
    rng = new(cor_tb_pkg::plusarg_seed(32'h5703));
    stim_file = $fopen({outdir, "/stim.txt"}, "r");
    if (stim_file == 0) begin
      $error("tb: cannot open %s/stim.txt", outdir);
      $display("TEST FAILED no stimulus");
      $finish;
    end
    out_file = $fopen({outdir, "/out.txt"}, "w");

    // Hold reset, then play the stimulus one line per clock
    rst_n = 1'b0;
    tready = 1'b0;
    idle_inputs();
    repeat (4) @(posedge clk);
    $display("tb: playing stimulus");
    while (1) begin
      @(negedge clk);
      if (!read_line()) break;
      clock++;
      if (clock % 5000 == 0) begin
        $display("tb: clock %0d, %0d beats, %0d packets, %0d drops, %0d truncations", clock, beats,
                 packets, drops, truncations);
      end
    end

    // Drain with the stream ready
    $display("tb: stimulus ends at clock %0d, draining", clock);
    rst_n  = 1'b1;
    tready = 1'b1;
    idle_inputs();
    repeat (DRAIN_CLOCKS) begin
      @(negedge clk);
      clock++;
    end
    if (tvalid) begin
      errors++;
      $error("tb: the stream still offers beats after %0d clocks of drain", DRAIN_CLOCKS);
    end

    summary = $fopen({outdir, "/summary.txt"}, "w");
    $fdisplay(summary, "clocks %0d", clock + 1);
    $fdisplay(summary, "beats %0d", beats);
    $fdisplay(summary, "packets %0d", packets);
    $fclose(summary);
    $fclose(out_file);
    $display("tb: %0d clocks, %0d beats, %0d packets, %0d drops, %0d truncations", clock + 1,
             beats, packets, drops, truncations);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
