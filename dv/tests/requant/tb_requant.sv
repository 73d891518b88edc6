// Requantizer testbench

module tb_requant;
  import cor_pkg::*;

  localparam int NUM_VALUES = 16;

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  cor_lane_beat_t in_beat;
  cor_chan_active_t active;
  logic gain_wr_valid;
  logic [CHAN_W-1:0] gain_wr_addr;
  logic [GAIN_W-1:0] gain_wr_data;
  logic req_valid;
  cor_req_beat_t req;
  logic chan_tvalid;
  logic chan_tready;
  logic [CHAN_TDATA_W-1:0] chan_tdata;
  logic chan_tlast;
  logic [CHAN_TUSER_W-1:0] chan_tuser;
  logic [SAT_EVENT_W-1:0] req_sat_count;
  logic frame_drop_event;

  cor_requant dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(in_valid),
      .i_beat(in_beat),
      .i_active(active),
      .i_gain_wr_valid(gain_wr_valid),
      .i_gain_wr_addr(gain_wr_addr),
      .i_gain_wr_data(gain_wr_data),
      .o_req_valid(req_valid),
      .o_req(req),
      .o_chan_tvalid(chan_tvalid),
      .i_chan_tready(chan_tready),
      .o_chan_tdata(chan_tdata),
      .o_chan_tlast(chan_tlast),
      .o_chan_tuser(chan_tuser),
      .o_req_sat_count(req_sat_count),
      .o_frame_drop_event(frame_drop_event)
  );

  always #1 clk = ~clk;

  string outdir;
  int stim_file;
  int chan_file;
  int req_file;
  int drop_file;
  int errors = 0;
  longint unsigned sat_total = 0;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 2000000;
  logic [FRAME_W-1:0] last_sof_frame;
  logic in_reset_r = 1'b1;

  // Read one clock of stimulus, returns 0 at the end of the file
  function automatic bit read_line();
    int fields;
    int unsigned rst_value, valid, sof, eof, frame, epoch, mode, flags;
    int unsigned shift, bank, wr_valid, wr_addr, wr_data, ready;
    int unsigned value[NUM_VALUES];
    fields = $fscanf(
        stim_file,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        rst_value,
        valid,
        sof,
        eof,
        frame,
        epoch,
        mode,
        flags,
        shift,
        bank,
        wr_valid,
        wr_addr,
        wr_data,
        ready
    );
    if (fields != 14) return 0;
    for (int v = 0; v < NUM_VALUES; v++) begin
      fields = $fscanf(stim_file, "%h", value[v]);
    end
    rst_n = rst_value[0];
    in_valid = valid[0];
    in_beat = '0;
    in_beat.sof = sof[0];
    in_beat.eof = eof[0];
    in_beat.frame = FRAME_W'(frame);
    in_beat.epoch = EPOCH_W'(epoch);
    in_beat.mode = cor_mode_e'(mode[2:0]);
    in_beat.flags = cor_frame_flags_t'(flags[3:0]);
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      in_beat.x[lane].i = FFT_W'(value[2*lane]);
      in_beat.x[lane].q = FFT_W'(value[2*lane+1]);
      in_beat.y[lane].i = FFT_W'(value[2*FFT_LANES+2*lane]);
      in_beat.y[lane].q = FFT_W'(value[2*FFT_LANES+2*lane+1]);
    end
    active = '0;
    active.mode = MODE_4096;
    active.req_shift = REQ_SHIFT_W'(shift);
    active.gain_bank = bank[0];
    gain_wr_valid = wr_valid[0];
    gain_wr_addr = CHAN_W'(wr_addr);
    gain_wr_data = GAIN_W'(wr_data);
    chan_tready = ready[0];
    return 1;
  endfunction

  // Record outputs at every clock edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    in_reset_r <= !rst_n;
    if (!rst_n && !in_reset_r) begin
      $fdisplay(chan_file, "RESET");
      $fdisplay(req_file, "RESET");
    end
    if (rst_n) begin
      if (chan_tvalid && chan_tready) begin
        $fdisplay(chan_file, "%h %0d %h", chan_tdata, chan_tlast, chan_tuser);
      end
      if (req_valid) begin
        $fdisplay(req_file, "%h %0d %0d %h %h %0d", req.data, req.sof, req.eof, req.frame,
                  req.flags, req.req_sat);
        if (req.sof) last_sof_frame <= req.frame;
      end
      if (frame_drop_event) begin
        $fdisplay(drop_file, "%h", last_sof_frame);
      end
      sat_total <= sat_total + req_sat_count;
    end
  end

  // No valid output after a clock edge that samples reset low, which covers
  // reset and the first clock after it
  always @(negedge clk) begin
    if (in_reset_r && chan_tvalid) begin
      errors++;
      $error("tb: o_chan_tvalid high in or just after reset at cycle %0d", cycle);
    end
    if (rst_n && (cycle > max_cycles)) begin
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
    chan_file = $fopen({outdir, "/chan.txt"}, "w");
    req_file = $fopen({outdir, "/req.txt"}, "w");
    drop_file = $fopen({outdir, "/drops.txt"}, "w");

    // Hold reset, then play the stimulus one line per clock
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_beat = '0;
    active = '0;
    gain_wr_valid = 1'b0;
    gain_wr_addr = '0;
    gain_wr_data = '0;
    chan_tready = 1'b0;
    repeat (4) @(posedge clk);
    $display("tb: playing stimulus");
    while (1) begin
      @(negedge clk);
      if (!read_line()) break;
      if (cycle % 5000 == 0) $display("tb: cycle %0d", cycle);
    end
    @(negedge clk);
    in_valid = 1'b0;
    gain_wr_valid = 1'b0;
    repeat (20) @(posedge clk);

    summary = $fopen({outdir, "/summary.txt"}, "w");
    $fdisplay(summary, "sat %0d", sat_total);
    $fclose(summary);
    $fclose(chan_file);
    $fclose(req_file);
    $fclose(drop_file);
    $display("tb: %0d cycles, %0d saturations", cycle, sat_total);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
