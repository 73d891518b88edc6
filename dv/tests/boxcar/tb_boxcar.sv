// Boxcar stage testbench

module tb_boxcar;
  import cor_pkg::*;
  import cor_boxcar_pkg::*;
  import cor_tb_pkg::*;

  localparam int MAX_BEATS = 8192;
  localparam int RECORD_BASE_LOG2 = 22;
  localparam int INST_BASE_LOG2 = 30;
  localparam int MAX_ACTIONS = 128;
  localparam int ACTION_FIELDS = 8;
  localparam int BEAT_FIELDS = 9;
  localparam int ACTION_RESTART = 1;
  localparam int ACTION_CONFIG = 2;
  localparam int ACTION_READ_FAULT = 3;
  localparam int ACTION_WRITE_FAULT = 4;
  localparam int ACTION_BLOCK_START = 5;

  logic clk = 1'b0;
  logic rst_n;

  logic drain_valid;
  logic drain_ready;
  cor_drain_beat_t drain;
  cor_inst_cfg_t inst_cfg[NUM_INST];
  logic [NUM_INST-1:0] inst_restart;
  cor_inst_state_e inst_state[NUM_INST];
  logic [NUM_INST-1:0] block_start;
  cor_chan_active_t chan_active;
  logic rd_req_valid;
  logic rd_req_ready;
  cor_mem_req_t rd_req;
  logic rd_data_valid;
  logic [AXI_DATA_W-1:0] rd_data;
  logic rd_last;
  logic rd_req_fault;
  logic wr_req_fault;
  logic wr_req_valid;
  logic wr_req_ready;
  cor_mem_req_t wr_req;
  logic wr_data_valid;
  logic wr_data_ready;
  logic [AXI_DATA_W-1:0] wr_data;
  logic wr_resp_valid;
  logic event_valid;
  cor_peak_t event_beat;

  // Every instance runs
  always_comb begin
    for (int inst = 0; inst < NUM_INST; inst++) begin
      inst_state[inst] = INST_RUNNING;
    end
  end

  cor_boxcar dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_drain_valid(drain_valid),
      .o_drain_ready(drain_ready),
      .i_drain(drain),
      .i_inst_cfg(inst_cfg),
      .i_inst_restart(inst_restart),
      .i_inst_state(inst_state),
      .i_block_start(block_start),
      .i_chan_active(chan_active),
      .o_rd_req_valid(rd_req_valid),
      .i_rd_req_ready(rd_req_ready),
      .o_rd_req(rd_req),
      .i_rd_data_valid(rd_data_valid),
      .i_rd_data(rd_data),
      .i_rd_last(rd_last),
      .i_rd_err(1'b0),
      .i_rd_req_fault(rd_req_fault),
      .o_wr_req_valid(wr_req_valid),
      .i_wr_req_ready(wr_req_ready),
      .o_wr_req(wr_req),
      .o_wr_data_valid(wr_data_valid),
      .i_wr_data_ready(wr_data_ready),
      .o_wr_data(wr_data),
      .i_wr_resp_valid(wr_resp_valid),
      .i_wr_resp_err(1'b0),
      .i_wr_req_fault(wr_req_fault),
      .o_event_valid(event_valid),
      .o_event(event_beat)
  );

  cor_tb_watchdog u_watchdog (.clk(clk));

  always #1 clk = !clk;

  string outdir;
  int seed;
  int valid_percent;
  int ready_percent;
  int resp_delay;
  int errors;
  int num_beats;
  int ndm;
  int num_actions;
  int burst;
  int actions[MAX_ACTIONS][ACTION_FIELDS];
  int next_action;
  int stale_count;
  cor_drain_beat_t beats[MAX_BEATS];
  logic [AXI_DATA_W-1:0] memory[longint unsigned];
  longint unsigned cycle;
  int event_file;
  int restart_file;
  int event_count;
  int write_count;
  int read_count;
  int wait_count;
  int cancel_count;
  int flush_count;
  int read_latency;
  int measured_beats;
  longint unsigned measure_first;
  longint unsigned measure_last;
  cor_tb_rng rng;

  // Memory model state
  bit rd_fault_armed;
  bit wr_fault_armed;
  longint unsigned rd_fault_addr;
  longint unsigned wr_fault_addr;
  int rd_fault_count;
  int wr_fault_count;
  longint unsigned rd_fault_q[$];
  longint unsigned wr_fault_q[$];
  bit wr_ok_q[$];
  longint unsigned rd_addr_q[$];
  int rd_len_q[$];
  longint unsigned rd_time_q[$];
  longint unsigned wr_addr_q[$];
  int wr_len_q[$];
  longint unsigned resp_time_q[$];
  longint unsigned resp_first_q[$];
  int resp_len_q[$];
  longint unsigned last_resp_time;
  longint unsigned resp_at;
  int rd_beat;
  int wr_beat;

  function automatic longint unsigned record_base(int inst, int dm);
    return (longint'(inst) << INST_BASE_LOG2) + (longint'(1) << RECORD_BASE_LOG2) + longint'(dm) * 320;
  endfunction

  // Word of the memory, garbage where never written
  function automatic logic [AXI_DATA_W-1:0] read_word(longint unsigned addr);
    logic [AXI_DATA_W-1:0] word;
    if (memory.exists(addr)) return memory[addr];
    for (int part = 0; part < AXI_DATA_W / 64; part++) word[part*64+:64] = rng.next();
    memory[addr] = word;
    return word;
  endfunction

  // A byte range that a write in flight still covers
  function automatic bit write_pending(longint unsigned first, int beats);
    for (int index = 0; index < wr_addr_q.size(); index++) begin
      if (wr_ok_q[index] && first < wr_addr_q[index] + longint'(wr_len_q[index]) * 64 && wr_addr_q[index] < first + longint'(beats) * 64)
        return 1'b1;
    end
    for (int index = 0; index < resp_first_q.size(); index++) begin
      if (first < resp_first_q[index] + longint'(resp_len_q[index]) * 64 &&
          resp_first_q[index] < first + longint'(beats) * 64)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Read the drain beats and settings
  task automatic load_inputs();
    int handle;
    int shift;
    int thresh;
    int warmup;
    int fields[BEAT_FIELDS];
    int sum;
    logic [DRAIN_LANES-1:0][ACC_W-1:0] lanes;
    handle = $fopen({outdir, "/boxcar_cfg.txt"}, "r");
    if (handle == 0) $fatal(1, "no boxcar_cfg.txt in %s", outdir);
    if ($fscanf(
            handle,
            "%d %d %d %d %d %d %d",
            shift,
            thresh,
            warmup,
            num_beats,
            ndm,
            num_actions,
            burst
        ) != 7)
      $fatal(1, "bad boxcar_cfg.txt");
    $fclose(handle);
    if (num_beats > MAX_BEATS) $fatal(1, "too many beats");
    if (num_actions > MAX_ACTIONS) $fatal(1, "too many actions");
    handle = $fopen({outdir, "/boxcar_actions.txt"}, "r");
    if (handle == 0) $fatal(1, "no boxcar_actions.txt in %s", outdir);
    for (int index = 0; index < num_actions; index++) begin
      for (int field = 0; field < ACTION_FIELDS; field++) begin
        if ($fscanf(handle, "%d", actions[index][field]) != 1)
          $fatal(1, "bad action line %0d", index);
      end
    end
    $fclose(handle);
    for (int inst = 0; inst < NUM_INST; inst++) begin
      inst_cfg[inst] = '0;
      inst_cfg[inst].box_shift = 5'(shift);
      inst_cfg[inst].snr_thresh = SNR_W'(thresh);
      inst_cfg[inst].warmup = 4'(warmup);
    end
    handle = $fopen({outdir, "/boxcar_drain.txt"}, "r");
    if (handle == 0) $fatal(1, "no boxcar_drain.txt in %s", outdir);
    for (int index = 0; index < num_beats; index++) begin
      for (int field = 0; field < BEAT_FIELDS; field++) begin
        if ($fscanf(handle, "%d", fields[field]) != 1) $fatal(1, "bad drain line %0d", index);
      end
      beats[index] = '0;
      beats[index].inst = INST_W'(fields[0]);
      beats[index].block = TIME_W'(fields[1]);
      beats[index].dm = DM_W'(fields[2]);
      beats[index].row = 2'(fields[3]);
      beats[index].part = 2'(fields[4]);
      beats[index].last_of_dm = fields[5][0];
      beats[index].last_of_block = fields[6][0];
      beats[index].last_of_job = fields[6][0];
      beats[index].stale = fields[7][0];
      beats[index].sweep = SWEEP_W'(fields[8]);
      for (int lane = 0; lane < DRAIN_LANES; lane++) begin
        if ($fscanf(handle, "%d", sum) != 1) $fatal(1, "bad drain line %0d", index);
        lanes[lane] = ACC_W'(sum);
      end
      beats[index].sum = lanes;
    end
    $fclose(handle);
  endtask

  // Apply the actions due before a beat. A restart or block start takes a
  // clock of its own, with no beat offered, except that in a burst a block
  // start goes with the beat unless another block start is due first.
  task automatic apply_actions(int index);
    while (next_action < num_actions && actions[next_action][0] <= index) begin
      int inst;
      inst = actions[next_action][2];
      case (actions[next_action][1])
        ACTION_RESTART: begin
          inst_restart = NUM_INST'(1) << inst;
          @(posedge clk);
          @(negedge clk);
          inst_restart = '0;
          $display("tb_boxcar: restart of instance %0d before beat %0d", inst, index);
        end
        ACTION_BLOCK_START: begin
          if (burst != 0 && block_start != '0) begin
            @(posedge clk);
            @(negedge clk);
            block_start = '0;
          end
          block_start = block_start | (NUM_INST'(1) << inst);
          if (burst == 0) begin
            @(posedge clk);
            @(negedge clk);
            block_start = '0;
          end
        end
        ACTION_CONFIG: begin
          inst_cfg[inst].ndm = NDM_W'(actions[next_action][3]);
          inst_cfg[inst].dm0 = DM0_W'(actions[next_action][4]);
          inst_cfg[inst].snr_thresh = SNR_W'(actions[next_action][5]);
          inst_cfg[inst].box_shift = 5'(actions[next_action][6]);
          inst_cfg[inst].warmup = 4'(actions[next_action][7]);
          $display("tb_boxcar: commit of instance %0d at beat %0d", inst, index);
        end
        ACTION_READ_FAULT: begin
          rd_fault_armed = 1'b1;
          rd_fault_addr  = record_base(inst, actions[next_action][3]);
          $display("tb_boxcar: next read of record %0d.%0d will be refused", inst,
                   actions[next_action][3]);
        end
        ACTION_WRITE_FAULT: begin
          wr_fault_armed = 1'b1;
          wr_fault_addr  = record_base(inst, actions[next_action][3]);
          $display("tb_boxcar: next write of record %0d.%0d will be refused", inst,
                   actions[next_action][3]);
        end
        default: $fatal(1, "unknown action %0d", actions[next_action][1]);
      endcase
      next_action++;
    end
  endtask

  // Drive the drain beats with random gaps, changing inputs only at the
  // falling edge and sampling ready at the rising edge
  task automatic play_drain();
    @(negedge clk);
    for (int index = 0; index < num_beats; index++) begin
      while (!rng.chance(valid_percent)) @(negedge clk);
      apply_actions(index);
      drain = beats[index];
      drain_valid = 1'b1;
      @(posedge clk);
      block_start <= '0;
      while (!drain_ready) begin
        @(negedge clk);
        @(posedge clk);
      end
      if (drain.stale) stale_count++;
      if (burst != 0 && drain.block != '0) begin
        if (measured_beats == 0) measure_first = cycle;
        measure_last = cycle;
        measured_beats++;
      end
      @(negedge clk);
      drain_valid = 1'b0;
      if ((index + 1) % 256 == 0)
        $display("tb_boxcar: %0d of %0d drain beats", index + 1, num_beats);
    end
  endtask

  // Memory model: reads return after a random latency, write responses come
  // back late and in order, so a record read can overtake a write
  always @(posedge clk) begin
    cycle++;
    rd_req_ready <= rng.chance(ready_percent);
    wr_req_ready <= rng.chance(ready_percent);
    rd_data_valid <= 1'b0;
    rd_last <= 1'b0;
    wr_resp_valid <= 1'b0;
    rd_req_fault <= 1'b0;
    wr_req_fault <= 1'b0;
    if (rst_n) begin

      // Take read requests, checking for a write still in flight
      if (rd_req_valid && rd_req_ready) begin
        if (write_pending(longint'(rd_req.addr), int'(rd_req.len) + 1)) begin
          $error("record read at %h overtakes a write in flight", rd_req.addr);
          errors++;
        end
        if (rd_req.owner != cor_owner_e'(rd_req.addr >> INST_BASE_LOG2)) begin
          $error("read at %h has owner %0d", rd_req.addr, rd_req.owner);
          errors++;
        end
        if (rd_fault_armed && longint'(rd_req.addr) == rd_fault_addr) begin
          // Refuse the burst, as a window check would
          rd_fault_armed = 1'b0;
          rd_fault_count++;
          rd_fault_q.push_back(cycle + longint'(rng.range(2, 5)));
        end else begin
          rd_addr_q.push_back(longint'(rd_req.addr));
          rd_len_q.push_back(int'(rd_req.len) + 1);
          rd_time_q.push_back(cycle + ((burst != 0) ? longint'(read_latency) : longint'(rng.range(
                              20, 120))));
          read_count++;
        end
      end
      if (rd_fault_q.size() != 0 && rd_fault_q[0] <= cycle) begin
        rd_req_fault <= 1'b1;
        void'(rd_fault_q.pop_front());
      end

      // Return read data in order, one beat per clock
      if (rd_addr_q.size() != 0 && rd_time_q[0] <= cycle) begin
        rd_data_valid <= 1'b1;
        rd_data <= read_word((rd_addr_q[0] >> 6) + longint'(rd_beat));
        rd_last <= (rd_beat == rd_len_q[0] - 1);
        if (rd_beat == rd_len_q[0] - 1) begin
          rd_beat <= 0;
          void'(rd_addr_q.pop_front());
          void'(rd_len_q.pop_front());
          void'(rd_time_q.pop_front());
        end else begin
          rd_beat <= rd_beat + 1;
        end
      end

      // Take write requests and pull their data
      if (wr_req_valid && wr_req_ready) begin
        if (wr_req.owner != cor_owner_e'(wr_req.addr >> INST_BASE_LOG2)) begin
          $error("write at %h has owner %0d", wr_req.addr, wr_req.owner);
          errors++;
        end
        if ((wr_req.addr >> 12) != ((wr_req.addr + (AXI_ADDR_W'(wr_req.len) + 1) * 64 - 1) >> 12)) begin
          $error("write at %h crosses 4 KB", wr_req.addr);
          errors++;
        end
        wr_addr_q.push_back(longint'(wr_req.addr));
        wr_len_q.push_back(int'(wr_req.len) + 1);
        if (wr_fault_armed && longint'(wr_req.addr) == wr_fault_addr) begin
          // Refuse the burst, pull its data and drop it, and send no response
          wr_fault_armed = 1'b0;
          wr_fault_count++;
          wr_ok_q.push_back(1'b0);
          wr_fault_q.push_back(cycle + longint'(rng.range(2, 5)));
        end else begin
          wr_ok_q.push_back(1'b1);
        end
      end
      if (wr_fault_q.size() != 0 && wr_fault_q[0] <= cycle) begin
        wr_req_fault <= 1'b1;
        void'(wr_fault_q.pop_front());
      end
      if (wr_data_valid && wr_data_ready) begin
        if (wr_ok_q[0]) memory[(wr_addr_q[0]>>6)+longint'(wr_beat)] = wr_data;
        if (wr_beat == wr_len_q[0] - 1) begin
          wr_beat <= 0;
          if (wr_ok_q[0]) begin
            resp_at = cycle + longint'((burst != 0) ? resp_delay : rng.range(0, resp_delay));
            last_resp_time = (resp_at > last_resp_time) ? resp_at : last_resp_time + 1;
            resp_time_q.push_back(last_resp_time);
            resp_first_q.push_back(wr_addr_q[0]);
            resp_len_q.push_back(wr_len_q[0]);
            write_count++;
          end
          void'(wr_addr_q.pop_front());
          void'(wr_len_q.pop_front());
          void'(wr_ok_q.pop_front());
        end else begin
          wr_beat <= wr_beat + 1;
        end
      end
      if (resp_time_q.size() != 0 && resp_time_q[0] <= cycle) begin
        wr_resp_valid <= 1'b1;
        void'(resp_time_q.pop_front());
        void'(resp_first_q.pop_front());
        void'(resp_len_q.pop_front());
      end
    end
  end

  // Pull write data only for a taken burst
  always @(posedge clk) begin
    wr_data_ready <= rst_n && (wr_addr_q.size() != 0 || (wr_req_valid && wr_req_ready)) && rng.chance(
        ready_percent);
  end

  // Count clocks the drain head waits for its record, and records loaded for
  // a DM that the drain did not reach next
  always @(posedge clk) begin
    if (rst_n && drain_valid && !drain_ready) wait_count++;
    if (rst_n && dut.u_core.cancel_record) cancel_count++;
    if (rst_n && dut.u_fetch.order_flush) flush_count++;
  end

  // Log restarts and events with their clock
  always @(posedge clk) begin
    for (int inst = 0; inst < NUM_INST; inst++) begin
      if (rst_n && inst_restart[inst]) $fdisplay(restart_file, "%0d %0d", inst, cycle);
    end
    if (rst_n && event_valid) begin
      $fdisplay(event_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d", event_beat.kind,
                event_beat.inst, event_beat.block, event_beat.dm, event_beat.sample,
                event_beat.width_log2, event_beat.snr, event_beat.sweep, cycle);
      event_count++;
    end
  end

  initial begin
    int handle;
    outdir = plusarg_outdir();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(plusarg_seed(32'hB0C));
    load_inputs();
    valid_percent = (seed == 1) ? 100 : int'(rng.range(40, 100));
    ready_percent = (seed == 1) ? 100 : int'(rng.range(30, 100));
    resp_delay = (seed == 1) ? 10 : int'(rng.range(50, 300));
    read_latency = 100;
    if (burst != 0) begin
      // Every beat offered at once, and the memory answers after exactly
      // 100 clocks
      valid_percent = 100;
      ready_percent = 100;
      resp_delay = read_latency;
      $display("tb_boxcar: seed %0d, burst at the drain, memory latency %0d clocks", seed,
               read_latency);
    end else begin
      $display(
          "tb_boxcar: seed %0d, drain valid %0d%%, memory ready %0d%%, write response delay up to %0d",
          seed, valid_percent, ready_percent, resp_delay);
    end
    errors = 0;
    event_count = 0;
    write_count = 0;
    read_count = 0;
    wait_count = 0;
    cancel_count = 0;
    flush_count = 0;
    stale_count = 0;
    next_action = 0;
    rd_fault_armed = 1'b0;
    wr_fault_armed = 1'b0;
    rd_fault_count = 0;
    wr_fault_count = 0;
    cycle = 0;
    last_resp_time = 0;
    rd_beat = 0;
    wr_beat = 0;
    drain_valid = 1'b0;
    drain = '0;
    inst_restart = '0;
    block_start = '0;
    chan_active = '0;
    chan_active.mode = MODE_256;
    rd_data = '0;
    measured_beats = 0;
    measure_first = 0;
    measure_last = 0;
    for (int inst = 0; inst < NUM_INST; inst++) begin
      inst_cfg[inst].nf = NF_W'(1);
      inst_cfg[inst].ndm = NDM_W'(ndm);
      inst_cfg[inst].window.base = AXI_ADDR_W'(inst) << INST_BASE_LOG2;
      inst_cfg[inst].window.size = AXI_ADDR_W'(1) << (RECORD_BASE_LOG2 + 1);
    end
    event_file = $fopen({outdir, "/boxcar_events.txt"}, "w");
    restart_file = $fopen({outdir, "/boxcar_restarts.txt"}, "w");

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    play_drain();
    repeat (1000) @(posedge clk);
    $fclose(event_file);
    $fclose(restart_file);
    $display("tb_boxcar: %0d events, %0d record reads, %0d record writes, drain held %0d clocks",
             event_count, read_count, write_count, wait_count);
    $display("tb_boxcar: %0d stale beats, %0d refused reads, %0d refused writes", stale_count,
             rd_fault_count, wr_fault_count);
    $display("tb_boxcar: %0d loaded records dropped, %0d block orders resynchronized",
             cancel_count, flush_count);
    if (rd_addr_q.size() != 0 || wr_addr_q.size() != 0 || resp_time_q.size() != 0 ||
        rd_fault_q.size() != 0 || wr_fault_q.size() != 0) begin
      $error("memory traffic still pending at the end");
      errors++;
    end
    if (burst != 0) begin
      // Clocks per DM trial from the first beat after block 0 to the last
      real per_trial;
      int  trials;
      trials = measured_beats / 16;
      if (trials == 0) begin
        $error("no trials measured");
        errors++;
      end else begin
        per_trial = real'(measure_last - measure_first + 1) / real'(trials);
        $display("tb_boxcar: %0d trials in %0d clocks, %.2f clocks per trial at the drain", trials,
                 measure_last - measure_first + 1, per_trial);
        if (measure_last - measure_first + 1 > longint'(16 * trials)) begin
          $error("the drain takes more than 16 clocks per trial");
          errors++;
        end
      end
    end
    if (rd_fault_armed || wr_fault_armed) begin
      $error("a refusal was set up but no matching burst came");
      errors++;
    end
    if (dut.u_writer.count_r != '0 || dut.u_fetch.ledger_count_r != '0) begin
      $error("records still checked out or bursts still owed at the end");
      errors++;
    end

    // Dump the records of every DM
    handle = $fopen({outdir, "/boxcar_records.txt"}, "w");
    for (int inst = 0; inst < NUM_INST; inst++) begin
      for (int dm = 0; dm < ndm; dm++) begin
        for (int beat = 0; beat < RECORD_BEATS; beat++) begin
          longint unsigned addr;
          addr = (record_base(inst, dm) >> 6) + longint'(beat);
          if (memory.exists(addr))
            $fdisplay(handle, "%0d %0d %0d %h", inst, dm, beat, memory[addr]);
        end
      end
    end
    $fclose(handle);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
