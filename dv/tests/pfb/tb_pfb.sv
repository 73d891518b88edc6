// Ingest and filter testbench

module tb_pfb;
  import cor_pkg::*;

  localparam cor_mode_e RESET_MODE = MODE_256;
  localparam int RESET_CLOCKS = 5;
  localparam int IDLE_MAX = 1 << 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Stimulus
  logic adc_x_valid;
  logic adc_y_valid;
  logic [ADC_DATA_W-1:0] adc_x_data;
  logic [ADC_DATA_W-1:0] adc_y_data;
  logic [ADC_COUNT_W-1:0] adc_x_count;
  logic [ADC_COUNT_W-1:0] adc_y_count;
  logic chan_commit;
  cor_chan_cfg_t chan_shadow;
  logic coef_wr_valid;
  logic [COEF_ADDR_W-1:0] coef_wr_addr;
  logic [COEF_W-1:0] coef_wr_data;
  cor_mode_e coef_wr_mode;
  logic fft_idle;

  // Ingest to filter
  logic switch_req;
  cor_mode_e switch_mode;
  logic switch_ack;
  logic word_valid;
  cor_hop_word_t word;
  logic word_row_gap;

  // Outputs
  logic gap_event;
  logic [ADC_COUNT_W-1:0] gap_exp;
  logic [ADC_COUNT_W-1:0] gap_seen;
  logic onepol_event;
  logic chan_commit_done;
  logic chan_pending;
  cor_chan_active_t chan_active;
  logic [EPOCH_W-1:0] epoch;
  logic invalid_active;
  logic lane_valid;
  cor_lane_beat_t lane;
  logic [SAT_EVENT_W-1:0] pfb_sat_count;
  logic frame_event;

  cor_ingest #(
      .RESET_MODE(RESET_MODE)
  ) u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .i_adc_x_valid(adc_x_valid),
      .i_adc_x_data(adc_x_data),
      .i_adc_x_count(adc_x_count),
      .i_adc_y_valid(adc_y_valid),
      .i_adc_y_data(adc_y_data),
      .i_adc_y_count(adc_y_count),
      .i_switch_req(switch_req),
      .i_switch_mode(switch_mode),
      .o_switch_ack(switch_ack),
      .o_word_valid(word_valid),
      .o_word(word),
      .o_word_row_gap(word_row_gap),
      .o_gap_event(gap_event),
      .o_gap_exp(gap_exp),
      .o_gap_seen(gap_seen),
      .o_onepol_event(onepol_event)
  );

  cor_pfb #(
      .RESET_MODE(RESET_MODE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_word_valid(word_valid),
      .i_word(word),
      .i_word_row_gap(word_row_gap),
      .o_switch_req(switch_req),
      .o_switch_mode(switch_mode),
      .i_switch_ack(switch_ack),
      .i_chan_shadow(chan_shadow),
      .i_chan_commit(chan_commit),
      .o_chan_commit_done(chan_commit_done),
      .o_chan_pending(chan_pending),
      .o_chan_active(chan_active),
      .o_epoch(epoch),
      .o_invalid_active(invalid_active),
      .i_coef_wr_valid(coef_wr_valid),
      .i_coef_wr_addr(coef_wr_addr),
      .i_coef_wr_data(coef_wr_data),
      .i_coef_wr_mode(coef_wr_mode),
      .i_fft_idle(fft_idle),
      .o_lane_valid(lane_valid),
      .o_lane(lane),
      .o_pfb_sat_count(pfb_sat_count),
      .o_frame_event(frame_event)
  );

  always #1 clk = ~clk;

  string outdir;
  int stim_file;
  int lane_file;
  int event_file;
  int errors = 0;
  int commits = 0;
  int commits_done = 0;
  int frames = 0;
  int stim_cycles = 0;
  int drain_cycles = 0;
  int fft_drain = 0;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 2000000;
  int idle_count = IDLE_MAX;

  // Report a failed check
  task automatic fail(input string text);
    errors++;
    $error("%s at cycle %0d", text, cycle);
  endtask

  // Read one stimulus line
  task automatic read_line(output logic ok);
    logic [3:0] flags;
    logic [ADC_DATA_W-1:0] x_data;
    logic [ADC_DATA_W-1:0] y_data;
    logic [ADC_COUNT_W-1:0] x_count;
    logic [ADC_COUNT_W-1:0] y_count;
    logic [COEF_ADDR_W-1:0] addr;
    logic [COEF_W-1:0] data;
    logic [2:0] mode;
    logic [$bits(cor_chan_cfg_t)-1:0] cfg;
    int fields;
    fields = $fscanf(
        stim_file,
        "%h %h %h %h %h %h %h %h %h\n",
        flags,
        x_data,
        y_data,
        x_count,
        y_count,
        addr,
        data,
        mode,
        cfg
    );
    ok = (fields == 9);
    if (ok) begin
      adc_x_valid <= flags[0];
      adc_y_valid <= flags[1];
      chan_commit <= flags[2];
      coef_wr_valid <= flags[3];
      adc_x_data <= x_data;
      adc_y_data <= y_data;
      adc_x_count <= x_count;
      adc_y_count <= y_count;
      coef_wr_addr <= addr;
      coef_wr_data <= data;
      coef_wr_mode <= cor_mode_e'(mode);
      chan_shadow <= cor_chan_cfg_t'(cfg);
    end
  endtask

  // Drive nothing
  task automatic drive_idle();
    adc_x_valid   <= 1'b0;
    adc_y_valid   <= 1'b0;
    chan_commit   <= 1'b0;
    coef_wr_valid <= 1'b0;
  endtask

  // Model the FFT drain with a fixed delay after its last input beat
  assign fft_idle = idle_count >= fft_drain;

  always @(posedge clk) begin
    if (lane_valid) begin
      idle_count <= 0;
    end else if (idle_count < IDLE_MAX) begin
      idle_count <= idle_count + 1;
    end
  end

  // Log lanes and events, and check the configuration at each frame start
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (lane_valid) begin
        $fwrite(lane_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, lane.sof,
                lane.eof, lane.frame, lane.epoch, lane.mode, lane.flags.invalid, lane.flags.gap,
                lane.flags.pfb_sat, lane.flags.fft_sat, pfb_sat_count);
        for (int l = 0; l < FFT_LANES; l++) begin
          cor_iq18_t x_lane;
          cor_iq18_t y_lane;
          x_lane = lane.x[l];
          y_lane = lane.y[l];
          $fwrite(lane_file, " %h %h %h %h", x_lane.i, x_lane.q, y_lane.i, y_lane.q);
        end
        $fwrite(lane_file, "\n");
        if (lane.sof) begin
          if (lane.epoch !== epoch) fail("frame epoch differs from the active epoch");
          if (lane.mode !== chan_active.mode) fail("frame mode differs from the active mode");
          if (lane.flags.invalid && !invalid_active)
            fail("invalid frame while no change is flagged");
          if (frames % 50 == 0) begin
            $display("[%0d] frame %0d mode %0d epoch %0d", cycle, lane.frame, lane.mode,
                     lane.epoch);
          end
          frames++;
        end
      end else if (pfb_sat_count !== '0) begin
        fail("saturation counted outside a beat");
      end
      if (frame_event !== (lane_valid && lane.eof)) begin
        fail("frame event does not match the last beat");
      end
      if (gap_event) $fwrite(event_file, "gap %0d %0d %0d\n", cycle, gap_exp, gap_seen);
      if (onepol_event) $fwrite(event_file, "onepol %0d\n", cycle);
      if (switch_ack) $fwrite(event_file, "switch %0d\n", cycle);
      if (chan_commit_done) begin
        $fwrite(event_file, "done %0d\n", cycle);
        commits_done++;
      end
      if (chan_commit) commits++;
      if (coef_wr_valid && chan_pending) fail("coefficient write while a commit is pending");
    end
  end

  // Run the stimulus, then drain
  initial begin
    logic ok;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    stim_file = $fopen({outdir, "/stim.txt"}, "r");
    if (stim_file == 0) begin
      $error("cannot open %s/stim.txt", outdir);
      $display("TEST FAILED no stimulus");
      $finish;
    end
    lane_file  = $fopen({outdir, "/lanes.txt"}, "w");
    event_file = $fopen({outdir, "/events.txt"}, "w");
    if (lane_file == 0 || event_file == 0) begin
      $error("cannot write to %s", outdir);
      $display("TEST FAILED no output files");
      $finish;
    end
    if ($fscanf(stim_file, "%d %d %d\n", stim_cycles, drain_cycles, fft_drain) != 3) begin
      $error("bad stimulus header");
      $display("TEST FAILED bad stimulus header");
      $finish;
    end
    $display("stimulus of %0d clocks, FFT drain %0d clocks", stim_cycles, fft_drain);
    if (longint'(stim_cycles + drain_cycles) > max_cycles) begin
      $error("stimulus exceeds the cycle budget");
      $display("TEST FAILED cycle budget");
      $finish;
    end

    drive_idle();
    chan_shadow  <= '0;
    adc_x_data   <= '0;
    adc_y_data   <= '0;
    adc_x_count  <= '0;
    adc_y_count  <= '0;
    coef_wr_addr <= '0;
    coef_wr_data <= '0;
    coef_wr_mode <= MODE_256;
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;

    for (int c = 0; c < stim_cycles; c++) begin
      @(posedge clk);
      read_line(ok);
      if (!ok) begin
        fail("stimulus ended early");
        break;
      end
      if (c % 10000 == 0) $display("[%0d] stimulus clock %0d of %0d", cycle, c, stim_cycles);
    end
    @(posedge clk);
    drive_idle();
    repeat (drain_cycles) @(posedge clk);

    // Final state
    if (commits_done != commits) fail($sformatf("%0d commits, %0d done", commits, commits_done));
    if (chan_pending) fail("commit still pending at the end");
    if (invalid_active) fail("invalid frames still flagged at the end");
    if (lane_valid) fail("filter still busy at the end");
    $fclose(lane_file);
    $fclose(event_file);
    $fclose(stim_file);
    $display("%0d frames, %0d commits", frames, commits);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
