// Candidate sifter testbench

module tb_sifter;
  import cor_pkg::*;
  import cor_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n;

  logic event_valid;
  cor_peak_t event_beat;
  cor_inst_cfg_t inst_cfg[NUM_INST];
  logic [NUM_INST-1:0] inst_restart;
  logic [NUM_INST-1:0] block_start;
  logic [QUEUE_LEVEL_W-1:0] cand_level[NUM_INST];
  cor_cand_t cand_head[NUM_INST];
  logic [NUM_INST-1:0] cand_pop;
  logic [NUM_INST-1:0] cand_event;
  logic [NUM_INST-1:0] quota_drop_event;
  logic [NUM_INST-1:0] queue_drop_event;
  logic trig_valid;
  logic trig_ready;
  cor_trig_t trig;
  logic [NUM_INST-1:0] trig_drop_event;

  cor_sifter dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_event_valid(event_valid),
      .i_event(event_beat),
      .i_inst_cfg(inst_cfg),
      .i_inst_restart(inst_restart),
      .i_block_start(block_start),
      .o_cand_level(cand_level),
      .o_cand_head(cand_head),
      .i_cand_pop(cand_pop),
      .o_cand_event(cand_event),
      .o_quota_drop_event(quota_drop_event),
      .o_queue_drop_event(queue_drop_event),
      .o_trig_valid(trig_valid),
      .i_trig_ready(trig_ready),
      .o_trig(trig),
      .o_trig_drop_event(trig_drop_event)
  );

  cor_tb_watchdog u_watchdog (.clk(clk));

  localparam int KIND_RESTART = 5;
  localparam int KIND_CONFIG = 6;
  localparam int KIND_BLOCK_START = 7;

  always #1 clk = !clk;

  string outdir;
  int seed;
  int pop_percent;
  int ready_percent;
  bit draining;
  int popped_file;
  int trig_file;
  int counts_file;
  int cand_count[NUM_INST];
  int queue_drops[NUM_INST];
  int quota_drops[NUM_INST];
  int trig_drops[NUM_INST];
  int trig_count;
  int pop_count;
  int errors;
  cor_tb_rng rng;

  // Read the instance settings
  task automatic load_cfg();
    int handle;
    int dm_tol;
    int time_tol;
    int width_tol;
    int quota;
    int dump;
    handle = $fopen({outdir, "/sifter_cfg.txt"}, "r");
    if (handle == 0) $fatal(1, "no sifter_cfg.txt in %s", outdir);
    for (int inst = 0; inst < NUM_INST; inst++) begin
      inst_cfg[inst] = '0;
      if ($fscanf(handle, "%d %d %d %d %d", dm_tol, time_tol, width_tol, quota, dump) != 5) begin
        $fatal(1, "bad sifter_cfg.txt line %0d", inst);
      end
      inst_cfg[inst].dm_tol = 8'(dm_tol);
      inst_cfg[inst].time_tol = 8'(time_tol);
      inst_cfg[inst].width_tol = 2'(width_tol);
      inst_cfg[inst].block_quota = 8'(quota);
      inst_cfg[inst].dump_thresh = SNR_W'(dump);
    end
    $fclose(handle);
  endtask

  // Drive the event stream
  task automatic play_events();
    int handle;
    int gap;
    int kind;
    int inst;
    int block;
    int dm;
    longint sample;
    int width;
    int snr;
    int sweep;
    int count;
    handle = $fopen({outdir, "/sifter_events.txt"}, "r");
    if (handle == 0) $fatal(1, "no sifter_events.txt in %s", outdir);
    count = 0;
    forever begin
      if ($fscanf(
              handle,
              "%d %d %d %d %d %d %d %d %d",
              gap,
              kind,
              inst,
              block,
              dm,
              sample,
              width,
              snr,
              sweep
          ) != 9) begin
        $fatal(1, "bad event line %0d", count);
      end
      if (gap < 0) break;

      // End a block start pulse unless another follows at once
      if (kind != KIND_BLOCK_START || gap > 1) block_start <= '0;

      // Keep valid high between back-to-back events
      if (gap > 1 || kind >= KIND_RESTART) begin
        event_valid <= 1'b0;
        repeat (gap - 1) @(posedge clk);
      end
      if (kind == KIND_RESTART) begin
        inst_restart[inst] <= 1'b1;
        @(posedge clk);
        inst_restart <= '0;
        $display("tb_sifter: restart of instance %0d after %0d events", inst, count);
      end else if (kind == KIND_BLOCK_START) begin
        block_start <= NUM_INST'(1) << inst;
        @(posedge clk);
      end else if (kind == KIND_CONFIG) begin
        // A commit: tolerances, quota and dump threshold in the event fields
        inst_cfg[inst].dm_tol <= 8'(block);
        inst_cfg[inst].time_tol <= 8'(dm);
        inst_cfg[inst].width_tol <= 2'(sample);
        inst_cfg[inst].block_quota <= 8'(width);
        inst_cfg[inst].dump_thresh <= SNR_W'(snr);
        @(posedge clk);
        $display("tb_sifter: commit of instance %0d after %0d events", inst, count);
      end else begin
        event_beat.kind <= cor_event_e'(kind);
        event_beat.inst <= INST_W'(inst);
        event_beat.block <= TIME_W'(block);
        event_beat.dm <= DM_W'(dm);
        event_beat.sample <= CAND_TIME_W'(sample);
        event_beat.width_log2 <= 3'(width);
        event_beat.snr <= SNR_W'(snr);
        event_beat.sweep <= SWEEP_W'(sweep);
        event_valid <= 1'b1;
        @(posedge clk);
      end
      count++;
      if (count % 200 == 0) $display("tb_sifter: %0d events sent", count);
    end
    event_valid <= 1'b0;
    block_start <= '0;
    $fclose(handle);
    $display("tb_sifter: %0d events sent in all", count);
  endtask

  // Pop heads and record them
  always @(posedge clk) begin
    if (rst_n) begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        // A pop of an empty queue is ignored
        if (cand_pop[inst] && cand_level[inst] != '0) begin
          $fdisplay(popped_file, "%0d %0d %0d %0d %0d %0d %0d", inst, cand_head[inst].sample,
                    cand_head[inst].dm, cand_head[inst].width_log2, cand_head[inst].snr,
                    cand_head[inst].peaks, cand_head[inst].dm_extent);
          pop_count++;
        end else if (cand_level[inst] == '0 && cand_head[inst] != '0) begin
          $error("queue %0d head not zero while empty", inst);
          errors++;
        end
        if (cand_event[inst]) cand_count[inst]++;
        if (queue_drop_event[inst]) queue_drops[inst]++;
        if (quota_drop_event[inst]) quota_drops[inst]++;
        if (trig_drop_event[inst]) trig_drops[inst]++;
      end
      if (trig_valid && trig_ready) begin
        $fdisplay(trig_file, "%0d %0d %0d %0d %0d %0d %0d %0d", trig.inst, trig.cand.sample,
                  trig.cand.dm, trig.cand.width_log2, trig.cand.snr, trig.cand.peaks,
                  trig.cand.dm_extent, trig.sweep);
        trig_count++;
      end
    end
  end

  always @(posedge clk) begin
    for (int inst = 0; inst < NUM_INST; inst++) begin
      cand_pop[inst] <= rst_n && (draining || rng.chance(pop_percent));
    end
    trig_ready <= draining || rng.chance(ready_percent);
  end

  initial begin
    outdir = plusarg_outdir();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(plusarg_seed(32'h5173));
    pop_percent = (seed == 1) ? 0 : int'(rng.range(1, 30));
    ready_percent = (seed == 1) ? 100 : int'(rng.range(10, 100));
    $display("tb_sifter: seed %0d, pop %0d%%, trigger ready %0d%%", seed, pop_percent,
             ready_percent);
    draining = 1'b0;
    errors = 0;
    pop_count = 0;
    trig_count = 0;
    foreach (cand_count[inst]) begin
      cand_count[inst]  = 0;
      queue_drops[inst] = 0;
      quota_drops[inst] = 0;
      trig_drops[inst]  = 0;
    end
    popped_file = $fopen({outdir, "/sifter_popped.txt"}, "w");
    trig_file = $fopen({outdir, "/sifter_trig.txt"}, "w");
    event_valid = 1'b0;
    event_beat = '0;
    inst_restart = '0;
    block_start = '0;
    load_cfg();

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    play_events();
    repeat (300) @(posedge clk);
    $display("tb_sifter: stream done, draining the queues");
    draining = 1'b1;
    repeat (2000) @(posedge clk);
    for (int inst = 0; inst < NUM_INST; inst++) begin
      if (cand_level[inst] != '0) begin
        $error("queue %0d not empty after draining", inst);
        errors++;
      end
    end

    counts_file = $fopen({outdir, "/sifter_counts.txt"}, "w");
    for (int inst = 0; inst < NUM_INST; inst++) begin
      $fdisplay(counts_file, "%0d %0d %0d %0d %0d", inst, cand_count[inst], queue_drops[inst],
                quota_drops[inst], trig_drops[inst]);
      $display(
          "tb_sifter: instance %0d queued %0d, queue drops %0d, quota drops %0d, trigger drops %0d",
          inst, cand_count[inst], queue_drops[inst], quota_drops[inst], trig_drops[inst]);
    end
    $fclose(counts_file);
    $fclose(popped_file);
    $fclose(trig_file);
    $display("tb_sifter: %0d popped, %0d triggers", pop_count, trig_count);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
