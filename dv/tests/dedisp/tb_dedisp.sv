// Dedispersion engine testbench

module tb_dedisp;
  import cor_pkg::*;
  import cor_tb_pkg::*;
  import cor_tb_mem_pkg::*;

  localparam int BEATS_PER_INST = 16384;
  localparam int INST_ADDR_SHIFT = 20;
  localparam int MAX_PENDING = 64;

  logic clk = 1'b0;
  logic rst_n;

  cor_inst_cfg_t inst_cfg[NUM_INST];
  cor_inst_cfg_t cfg_set[NUM_INST];
  cor_inst_cfg_t block_cfg[NUM_INST];
  logic [NUM_INST-1:0] block_start;
  cor_inst_state_e inst_state[NUM_INST];
  logic [NUM_INST-1:0] inst_restart;
  logic [NUM_INST-1:0] queued_restart;
  logic [LOAD_W-1:0] inst_load[NUM_INST];
  cor_chan_active_t chan_active;
  logic delay_wr_valid;
  logic [CHAN_W-1:0] delay_wr_addr;
  logic [UFRAC_W-1:0] delay_wr_data;
  logic delay_hold;
  logic [TIME_W-1:0] ring_samples[NUM_INST];
  logic [TIME_W-1:0] ring_shown[NUM_INST];
  logic [TIME_W-1:0] ring_held[NUM_INST];
  logic [TIME_W-1:0] oldest_sample[NUM_INST];
  logic rd_req_valid;
  logic rd_req_ready;
  cor_mem_req_t rd_req;
  logic rd_data_valid;
  logic [AXI_DATA_W-1:0] rd_data;
  logic rd_last;
  logic rd_err;
  logic rd_req_fault;
  logic rd_req_pass;
  logic drain_valid;
  logic drain_ready;
  cor_drain_beat_t drain;
  logic [NUM_INST-1:0] block_done;
  logic [NUM_INST-1:0] fetch_busy;
  logic sk_req_valid;
  cor_sk_req_t sk_req;
  logic [SK_WORD_CHANNELS-1:0] sk_flags;
  logic [SK_WORD_CHANNELS-1:0] sk_lookup_r;
  logic [DRAIN_LANES-1:0][ACC_W-1:0] drain_sums;

  cor_dedisp dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_inst_cfg(inst_cfg),
      .i_inst_state(inst_state),
      .i_inst_restart(inst_restart | queued_restart),
      .i_inst_load(inst_load),
      .i_chan_active(chan_active),
      .i_delay_wr_valid(delay_wr_valid),
      .i_delay_wr_addr(delay_wr_addr),
      .i_delay_wr_data(delay_wr_data),
      .o_delay_hold(delay_hold),
      .i_ring_samples(ring_shown),
      .o_oldest_sample(oldest_sample),
      .o_rd_req_valid(rd_req_valid),
      .i_rd_req_ready(rd_req_ready),
      .o_rd_req(rd_req),
      .i_rd_data_valid(rd_data_valid),
      .i_rd_data(rd_data),
      .i_rd_last(rd_last),
      .i_rd_err(rd_err),
      .i_rd_req_fault(rd_req_fault),
      .i_rd_req_pass(rd_req_pass),
      // Direct instances only, so the tree clients stay idle
      /* verilator lint_off PINCONNECTEMPTY */
      .o_tree_rd_req_valid(),
      .i_tree_rd_req_ready(1'b0),
      .o_tree_rd_req(),
      .i_tree_rd_data_valid(1'b0),
      .i_tree_rd_data('0),
      .i_tree_rd_last(1'b0),
      .i_tree_rd_err(1'b0),
      .i_tree_rd_req_fault(1'b0),
      .i_tree_rd_req_pass(1'b0),
      .o_tree_wr_req_valid(),
      .i_tree_wr_req_ready(1'b0),
      .o_tree_wr_req(),
      .o_tree_wr_data_valid(),
      .i_tree_wr_data_ready(1'b0),
      .o_tree_wr_data(),
      .i_tree_wr_resp_valid(1'b0),
      .i_tree_wr_resp_err(1'b0),
      .i_tree_wr_req_fault(1'b0),
      .i_tree_wr_req_pass(1'b0),
      .o_plan_fault_valid(),
      .o_plan_fault(),
      .o_tree_sat_valid(),
      .o_tree_sat_inst(),
      .o_tree_sat_count(),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_sk_req_valid(sk_req_valid),
      .o_sk_req(sk_req),
      .i_sk_flags(sk_flags),
      .o_drain_valid(drain_valid),
      .i_drain_ready(drain_ready),
      .o_drain(drain),
      .o_block_done(block_done),
      .o_fetch_busy(fetch_busy),
      .o_block_start(block_start),
      .o_block_cfg(block_cfg)
  );
  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  assign drain_sums = drain.sum;

  // Scenario
  string outdir;
  int max_cycles;
  int mode_code;
  int latency;
  int ready_percent;
  int drain_percent;
  int reset_grant;
  int reset_clocks;
  longint reset_at = -1;
  int resets_seen = 0;
  int active[NUM_INST];
  int ndm[NUM_INST];
  int dm0[NUM_INST];
  int dm_step[NUM_INST];
  int nf[NUM_INST];
  int nblocks[NUM_INST];
  int dmax[NUM_INST];
  int load[NUM_INST];
  int ring_period[NUM_INST];
  int restart_grant[NUM_INST];
  int fault_grant[NUM_INST];
  int delay_exact[NUM_INST];
  int queued_job[NUM_INST];
  int sk_code[NUM_INST];
  int sk_requests;
  int switch_inst = -1;
  int switch_block;
  int switch_offset;
  int switch_dm0;
  int switch_step;
  bit switch_now;
  bit switched_r;
  int swap_inst = -1;
  int swap_job;
  int swap_offset;
  int swap_lag[NUM_INST];
  longint swap_at = -1;
  longint late_first_write = -1;
  int restarts_left;
  int ring_lag = 0;
  int lag_left[NUM_INST];
  bit acc_idle;
  bit engine_starved;
  bit drain_wait;
  bit drain_waited_r;
  int starved_clocks;
  int drain_wait_clocks;
  longint fault_at[NUM_INST];
  int faulted[NUM_INST];
  int busy_clocks[NUM_INST];
  int contended_grants;
  int grants_total;
  logic [UFRAC_W-1:0] delay_table[MAX_CHANNELS];
  logic [UFRAC_W-1:0] delay_new[MAX_CHANNELS];
  logic [UFRAC_W-1:0] delay_late[MAX_CHANNELS];
  logic [AXI_DATA_W-1:0] mem[NUM_INST*BEATS_PER_INST];
  logic [SK_WORD_CHANNELS-1:0] sk_table[NUM_INST*SK_WINDOWS*(MAX_CHANNELS/SK_WORD_CHANNELS)];

  // Run state
  cor_tb_rng rng;
  longint cycle = 0;
  int drain_file;
  int rate_file;
  int grant_file;
  int done_count[NUM_INST];
  int grant_count[NUM_INST];
  int restart_at[NUM_INST];
  int jobs_queued[NUM_INST];
  int jobs_drained[NUM_INST];
  int job_beats[NUM_INST];
  int fault_marked[NUM_INST];
  int stale_beats;
  int queue_drops;
  longint start_at = -1;
  int restarted[NUM_INST];
  int ring_tick[NUM_INST];
  longint first_grant;
  longint last_done;
  longint inst_first_grant[NUM_INST];
  longint inst_last_done[NUM_INST];
  int errors = 0;
  // Memory reads: the owner of the last refusal and error response, and the
  // one refusal that a fault at a read decision takes
  int err_owner;
  int refuse_owner;
  bit refuse_taken;
  int mem_errors;
  function automatic void read_config();
    int file;
    int fields;
    string path;
    path = {outdir, "/config.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    fields = $fscanf(
        file,
        "%d %d %d %d %d %d",
        mode_code,
        latency,
        ready_percent,
        drain_percent,
        reset_grant,
        reset_clocks
    );
    if (fields != 6) $fatal(1, "bad config header");
    for (int i = 0; i < NUM_INST; i++) begin
      fields = $fscanf(
          file,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          active[i],
          ndm[i],
          dm0[i],
          dm_step[i],
          nf[i],
          nblocks[i],
          dmax[i],
          load[i],
          ring_period[i],
          restart_grant[i],
          fault_grant[i],
          delay_exact[i],
          queued_job[i],
          sk_code[i]
      );
      if (fields != 14) $fatal(1, "bad config line for instance %0d", i);
    end
    $fclose(file);

    // A DM-grid change of one instance at the first grant of one block
    path = {outdir, "/switch.txt"};
    file = $fopen(path, "r");
    if (file != 0) begin
      fields = $fscanf(file, "%d %d %d %d %d", switch_inst, switch_block, switch_offset, switch_dm0,
                       switch_step);
      if (fields != 5) $fatal(1, "bad grid switch line");
      $fclose(file);
    end

    // A delay bank swap with each instance's restart lag after it
    path = {outdir, "/swap.txt"};
    file = $fopen(path, "r");
    if (file != 0) begin
      fields = $fscanf(
          file,
          "%d %d %d %d %d %d %d",
          swap_inst,
          swap_job,
          swap_offset,
          swap_lag[0],
          swap_lag[1],
          swap_lag[2],
          swap_lag[3]
      );
      if (fields != 7) $fatal(1, "bad bank swap line");
      $fclose(file);
    end

    // Clocks after a restart in which the ring count is still the old stream's
    path = {outdir, "/ring_lag.txt"};
    file = $fopen(path, "r");
    if (file != 0) begin
      fields = $fscanf(file, "%d", ring_lag);
      if (fields != 1) $fatal(1, "bad ring lag line");
      $fclose(file);
      $display("tb_dedisp: ring counts restart %0d clocks after each restart", ring_lag);
    end
  endfunction

  initial begin
    outdir = plusarg_outdir();
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    rng = new(plusarg_seed(32'h0DED));
    read_config();
    $readmemh({outdir, "/delay.hex"}, delay_table);
    if (swap_inst >= 0) begin
      $readmemh({outdir, "/delay_new.hex"}, delay_new);
      $readmemh({outdir, "/delay_late.hex"}, delay_late);
    end
    $readmemh({outdir, "/ring.hex"}, mem);
    $readmemh({outdir, "/sk.hex"}, sk_table);
    drain_file = $fopen({outdir, "/drain.txt"}, "w");
    grant_file = $fopen({outdir, "/grants.txt"}, "w");
    $display("tb_dedisp: mode %0d, latency %0d, ready %0d%%, drain ready %0d%%", mode_code,
             latency, ready_percent, drain_percent);
    for (int i = 0; i < NUM_INST; i++) begin
      if (active[i] != 0) begin
        $display("tb_dedisp: instance %0d N_DM %0d DM0 %0d step %0d N_f %0d blocks %0d D_max %0d",
                 i, ndm[i], dm0[i], dm_step[i], nf[i], nblocks[i], dmax[i]);
      end
    end
  end

  // Stimulus
  initial begin
    rst_n = 1'b0;
    inst_restart = '0;
    delay_wr_valid = 1'b0;
    delay_wr_addr = '0;
    delay_wr_data = '0;
    chan_active = '0;
    for (int i = 0; i < NUM_INST; i++) begin
      cfg_set[i]   = '0;
      inst_load[i] = '0;
    end
    #0;
    chan_active.mode = cor_mode_e'(mode_code);
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Load the shadow delay table, then make it active
    $display("tb_dedisp: loading the delay table");
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      delay_wr_valid <= 1'b1;
      delay_wr_addr  <= CHAN_W'(c);
      delay_wr_data  <= delay_table[c];
      @(posedge clk);
    end
    delay_wr_valid <= 1'b0;
    chan_active.delay_bank <= 1'b1;
    @(posedge clk);

    // Load the next stream's table into the new shadow bank
    if (swap_inst >= 0) begin
      $display("tb_dedisp: loading the next stream's delay table");
      for (int c = 0; c < MAX_CHANNELS; c++) begin
        delay_wr_valid <= 1'b1;
        delay_wr_addr  <= CHAN_W'(c);
        delay_wr_data  <= delay_new[c];
        @(posedge clk);
      end
      delay_wr_valid <= 1'b0;
      @(posedge clk);
    end

    // Start the instances
    for (int i = 0; i < NUM_INST; i++) begin
      if (active[i] != 0) begin
        cfg_set[i].ndm <= NDM_W'(ndm[i]);
        cfg_set[i].dm0 <= DM0_W'(dm0[i]);
        cfg_set[i].dm_step <= DMSTEP_W'(dm_step[i]);
        cfg_set[i].nf <= NF_W'(nf[i]);
        cfg_set[i].nt <= NT_W'(1);
        cfg_set[i].sk_code <= 2'(sk_code[i]);
        cfg_set[i].window.base <= AXI_ADDR_W'(i) << INST_ADDR_SHIFT;
        cfg_set[i].window.size <= AXI_ADDR_W'(1) << INST_ADDR_SHIFT;
        inst_load[i] <= LOAD_W'(load[i]);
      end
    end
    start_at = cycle + 1;
    @(posedge clk);
    $display("tb_dedisp: instances started");

    // Reset the engine in mid-traffic and start every instance again
    if (reset_grant > 0) begin
      wait (reset_at >= 0 && cycle >= reset_at);
      $display("tb_dedisp: reset of %0d clocks at cycle %0d", reset_clocks, cycle);
      rst_n <= 1'b0;
      $fdisplay(drain_file, "X");
      $fdisplay(grant_file, "X");
      repeat (reset_clocks) @(posedge clk);
      rst_n <= 1'b1;
      resets_seen = 1;
      @(posedge clk);
      start_at = cycle + 1;
    end
  end

  // Change the grid of the chosen instance in the very clock of the first
  // grant of the chosen block (offset 0), which only a combinational change
  // can reach, or in the clock after it (offset 1)
  always_comb begin
    switch_now = switch_inst >= 0 && !switched_r && dut.u_sched.grant &&
        int'(dut.u_sched.grant_inst) == switch_inst &&
        dut.u_sched.job_index_r[dut.u_sched.grant_inst] == '0 &&
        int'(dut.u_sched.next_block_r[dut.u_sched.grant_inst]) == switch_block;
    for (int i = 0; i < NUM_INST; i++) begin
      inst_cfg[i] = cfg_set[i];
      if (i == switch_inst && (switched_r || (switch_now && switch_offset == 0))) begin
        inst_cfg[i].dm0 = DM0_W'(switch_dm0);
        inst_cfg[i].dm_step = DMSTEP_W'(switch_step);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      switched_r <= 1'b0;
    end else if (switch_now) begin
      $display(
          "tb_dedisp: grid of instance %0d changes at cycle %0d, offset %0d from the first grant of block %0d",
          switch_inst, cycle + switch_offset, switch_offset, switch_block);
      switched_r <= 1'b1;
    end
  end

  // Swap the delay bank as a mode change does, then restart each running
  // instance after its lag. Table writes start again as the register block
  // lets them, one clock after the engine's hold is seen low, and fill the old
  // bank with a table that no stream may read.
  initial begin
    longint restart_due[NUM_INST];
    wait (rst_n === 1'b1);
    if (swap_inst >= 0) begin
      wait (grant_count[swap_inst] >= swap_job);
      repeat (swap_offset) @(posedge clk);
      chan_active.delay_bank <= 1'b0;
      swap_at = cycle;
      $fdisplay(grant_file, "S %0d", cycle);
      restarts_left = 0;
      for (int i = 0; i < NUM_INST; i++) begin
        restart_due[i] = -1;
        if (active[i] != 0 && inst_state[i] == INST_RUNNING) begin
          restart_due[i] = cycle + longint'(swap_lag[i]);
          restarts_left++;
        end
      end
      $display(
          "tb_dedisp: delay bank swaps at cycle %0d, %0d clocks after instance %0d took job %0d",
          cycle, swap_offset, swap_inst, swap_job);
      for (int i = 0; i < NUM_INST; i++) begin
        if (restart_due[i] >= 0) begin
          restart_at[i] <= int'(restart_due[i]);
        end
      end
      @(posedge clk);
      for (int c = 0; c < MAX_CHANNELS; c++) begin
        @(posedge clk);
        while (delay_hold) @(posedge clk);
        if (c == 0) begin
          late_first_write = cycle + 1;
          $display("tb_dedisp: delay writes resume at cycle %0d, %0d clocks after the swap",
                   late_first_write, late_first_write - swap_at);
        end
        delay_wr_valid <= 1'b1;
        delay_wr_addr  <= CHAN_W'(c);
        delay_wr_data  <= delay_late[c];
        @(posedge clk);
        delay_wr_valid <= 1'b0;
      end
    end
  end

  // Count the swap's restarts, and hold delay writes no longer than the last
  // of them needs: one clock for the restart to reach the stream's bank and
  // one for the hold register
  always @(posedge clk) begin
    if (swap_at >= 0) begin
      int due;
      due = 0;
      for (int i = 0; i < NUM_INST; i++) begin
        if (cycle == restart_at[i]) due++;
      end
      restarts_left <= restarts_left - due;
      if (restarts_left != 0 && !delay_hold && cycle > swap_at + 1) begin
        $error("delay writes let through at cycle %0d with an old stream running", cycle);
        errors <= errors + 1;
      end
      if (restarts_left == 0 && delay_hold && cycle > swap_at + 2) begin
        bit was_restart;
        was_restart = 0;
        for (int i = 0; i < NUM_INST; i++) begin
          if (restart_at[i] >= 0 && cycle <= restart_at[i] + 2) was_restart = 1;
        end
        if (!was_restart) begin
          $error("delay writes held at cycle %0d with every stream restarted", cycle);
          errors <= errors + 1;
        end
      end
    end
  end

  // Clocks in which the fetcher could take a job but no instance has a block
  // ready, and clocks in which the accumulator waits for a bank that the
  // drain holds
  always_comb begin
    acc_idle = dut.u_accum.state_r == 2'd0;
    engine_starved = dut.u_fetch.o_job_ready && !dut.job_valid && dut.u_sched.ready_r == '0;
    drain_wait = (acc_idle && dut.task_valid[dut.u_accum.cur_half_r] &&
        !dut.u_accum.consumed_r[dut.u_accum.cur_half_r] && !dut.task_stale[dut.u_accum.cur_half_r] &&
        dut.tasks[dut.u_accum.cur_half_r].first_of_job && !dut.u_accum.free_found) ||
        (drain_waited_r && !dut.u_accum.issue);
  end

  // The clocks from the bank's release to the job's first row count as the wait
  always @(posedge clk) begin
    if (!rst_n) begin
      drain_waited_r <= 1'b0;
    end else begin
      drain_waited_r <= drain_wait;
    end
  end

  // Restart an instance in the clock its chosen job joins the drain queue. The
  // pulse is combinational on the drain's input so that the kill and the queue
  // write meet in one clock, which no registered stimulus can reach.
  always_comb begin
    for (int i = 0; i < NUM_INST; i++) begin
      queued_restart[i] = rst_n && queued_job[i] != 0 && restarted[i] == 0 &&
          dut.u_drain.i_done_valid && int'(dut.u_drain.i_done.job.inst) == i &&
          jobs_queued[i] + 1 == queued_job[i];
    end
  end

  // Show the engine the old stream's count for the ring lag after a restart
  // and then zero for one clock, as the normalizer restarts its ring after the
  // engine. The grant check below uses the new stream's own count.
  always_comb begin
    for (int i = 0; i < NUM_INST; i++) begin
      if (lag_left[i] > 1) begin
        ring_shown[i] = ring_held[i];
      end else if (lag_left[i] == 1) begin
        ring_shown[i] = '0;
      end else begin
        ring_shown[i] = ring_samples[i];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_INST; i++) begin
        lag_left[i]  <= 0;
        ring_held[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_INST; i++) begin
        if (lag_left[i] > 0) begin
          lag_left[i] <= lag_left[i] - 1;
        end
        // A registered restart reaches the engine in the next clock, a queued one in this
        if ((cycle == start_at && active[i] != 0) || cycle == restart_at[i]) begin
          ring_held[i] <= ring_shown[i];
          lag_left[i]  <= ring_lag + 2;
        end else if (queued_restart[i]) begin
          ring_held[i] <= ring_shown[i];
          lag_left[i]  <= ring_lag + 1;
        end
      end
    end
  end

  // Ring fill, restarts and drain handshake
  always @(posedge clk) begin
    if (!rst_n) begin
      drain_ready  <= 1'b0;
      inst_restart <= '0;
      for (int i = 0; i < NUM_INST; i++) begin
        ring_samples[i] <= '0;
        ring_tick[i] <= 0;
        restarted[i] <= 0;
        faulted[i] <= 0;
        busy_clocks[i] <= 0;
        inst_state[i] <= INST_IDLE;
      end
    end else begin
      drain_ready  <= rng.chance(drain_percent);
      inst_restart <= '0;
      for (int i = 0; i < NUM_INST; i++) begin
        int limit;
        limit = nblocks[i] * BLOCK_SAMPLES + dmax[i];
        if (cycle == start_at && active[i] != 0) begin
          inst_restart[i] <= 1'b1;
          inst_state[i]   <= INST_RUNNING;
        end

        // Fault the owner of an error response, as the register block does
        if (((rd_data_valid && rd_err && err_owner == i) || (rd_req_fault && refuse_owner == i)) &&
            faulted[i] == 0) begin
          $display("tb_dedisp: instance %0d faulted at cycle %0d", i, cycle);
          inst_state[i] <= INST_FAULTED;
          faulted[i] <= 1;
        end
        if (fetch_busy[i]) begin
          busy_clocks[i] <= busy_clocks[i] + 1;
        end
        if ((cycle == start_at && active[i] != 0) || cycle == restart_at[i] || queued_restart[i]) begin
          ring_samples[i] <= (ring_period[i] == 0) ? '0 : TIME_W'(dmax[i] + 1);
        end
        if (active[i] != 0 && inst_state[i] == INST_RUNNING && !fetch_busy[i] && !inst_restart[i] &&
            !queued_restart[i] && cycle > start_at && cycle != restart_at[i]) begin
          ring_tick[i] <= ring_tick[i] + 1;
          if (ring_period[i] == 0) begin
            ring_samples[i] <= TIME_W'(limit);
          end else if (ring_tick[i] % ring_period[i] == 0 && 32'(ring_samples[i]) < limit) begin
            ring_samples[i] <= ring_samples[i] + 1'b1;
          end
        end
        if (cycle == restart_at[i]) begin
          $display("tb_dedisp: restart of instance %0d at cycle %0d", i, cycle);
          inst_restart[i] <= 1'b1;
          restarted[i] <= 1;
        end
        if (queued_restart[i]) begin
          $display("tb_dedisp: restart of instance %0d at cycle %0d as its job %0d is queued", i,
                   cycle, queued_job[i]);
          restarted[i] <= 1;
        end
      end
    end
  end

  // Memory reads, one instance a window. An instance that faults at a grant
  // has its first read after the fault refused, or its beats answered with
  // errors, as its scenario chooses.
  class engine_hooks extends cor_tb_mem_hooks #(AXI_DATA_W);
    virtual function logic [AXI_DATA_W-1:0] read_beat(longint beat);
      return mem[beat];
    endfunction

    virtual function void write_beat(longint beat, logic [AXI_DATA_W-1:0] data);
      $fatal(1, "write to the read-only ring at beat %0d", beat);
    endfunction

    virtual function int tag(cor_mem_req_t req, bit write);
      return int'(req.addr >> INST_ADDR_SHIFT);
    endfunction

    virtual function bit refuse(cor_mem_req_t req, int tag, bit write);
      if (fault_grant[tag] < 0 && fault_at[tag] >= 0 && cycle >= fault_at[tag] && faulted[tag] == 0 &&
          !refuse_taken) begin
        refuse_taken = 1;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    virtual function bit read_error(cor_mem_req_t req, int tag);
      return fault_grant[tag] > 0 && fault_at[tag] >= 0 && cycle >= fault_at[tag] && faulted[tag] == 0;
    endfunction
  endclass

  initial begin
    engine_hooks hooks;
    hooks = new();
    u_mem.hooks = hooks;
  end

  cor_tb_mem_client #(
      .DECIDE_MIN(1),
      .DECIDE_MAX(3),
      .MAX_READS (MAX_PENDING)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .i_latency_min(latency),
      .i_latency_max(latency + 8),
      .i_rd_req_valid(rd_req_valid),
      .i_rd_req_ready(rd_req_ready),
      .i_rd_req(rd_req),
      .o_rd_req_pass(rd_req_pass),
      .o_rd_req_fault(rd_req_fault),
      .o_rd_decision_tag(refuse_owner),
      .o_rd_data_valid(rd_data_valid),
      .o_rd_data(rd_data),
      .o_rd_last(rd_last),
      .o_rd_err(rd_err),
      .o_rd_data_tag(err_owner),
      .i_wr_req_valid(1'b0),
      .i_wr_req_ready(1'b0),
      .i_wr_req('0),
      .i_wr_data_valid(1'b0),
      .i_wr_data('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_wr_req_pass(),
      .o_wr_req_fault(),
      .o_wr_data_ready(),
      .o_wr_resp_valid(),
      .o_wr_resp_err(),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_errors(mem_errors)
  );

  // Read readiness, and each burst in its owner's window and page
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      refuse_taken = 0;
    end else begin
      rd_req_ready <= rng.chance(ready_percent);
      if (rd_req_valid && rd_req_ready) begin
        int unsigned inst;
        inst = 32'(rd_req.addr >> INST_ADDR_SHIFT);
        if (inst >= NUM_INST || rd_req.owner != cor_owner_e'(inst)) begin
          $error("read outside the owner's window: addr %h owner %0d", rd_req.addr, rd_req.owner);
          errors <= errors + 1;
        end
        if (32'(rd_req.addr[11:0]) + (32'(rd_req.len) + 1) * BEAT_BYTES > PAGE_BYTES) begin
          $error("burst crosses 4 KB: addr %h len %0d", rd_req.addr, rd_req.len);
          errors <= errors + 1;
        end
      end
    end
  end

  // SK flag source: the table entry of each request, two clocks later
  always @(posedge clk) begin
    if (!rst_n) begin
      sk_lookup_r <= '0;
      sk_flags <= '0;
      sk_requests <= 0;
    end else begin
      sk_lookup_r <= '0;
      if (sk_req_valid) begin
        if (active[sk_req.inst] == 0 || 32'(sk_req.word) * SK_WORD_CHANNELS >= int'(mode_channels(
                chan_active.mode
            )) / nf[sk_req.inst]) begin
          $error("flag lookup for instance %0d word %0d, which has no such channels", sk_req.inst,
                 sk_req.word);
          errors <= errors + 1;
        end
        sk_lookup_r <= sk_table[(int'(sk_req.inst)*SK_WINDOWS+int'(sk_req.window))*
            (MAX_CHANNELS/SK_WORD_CHANNELS)+int'(sk_req.word)];
        sk_requests <= sk_requests + 1;
      end
      sk_flags <= sk_lookup_r;
    end
  end

  // Record drained rows, grants and block ends
  always @(posedge clk) begin
    if (!rst_n) begin
      first_grant <= -1;
      starved_clocks <= 0;
      drain_wait_clocks <= 0;
      grants_total <= 0;
      contended_grants <= 0;
      stale_beats <= 0;
      queue_drops <= 0;
      for (int i = 0; i < NUM_INST; i++) begin
        done_count[i] <= 0;
        grant_count[i] <= 0;
        restart_at[i] <= -1;
        fault_at[i] <= -1;
        jobs_drained[i] <= 0;
        jobs_queued[i] <= 0;
        job_beats[i] <= 0;
        fault_marked[i] <= 0;
        inst_first_grant[i] <= -1;
        inst_last_done[i] <= -1;
      end
    end else begin
      // Mark restarts and faults in the clock the engine sees them, ahead of
      // the beats taken in that clock
      for (int i = 0; i < NUM_INST; i++) begin
        if (inst_restart[i] && restarted[i] != 0) begin
          $fdisplay(drain_file, "R %0d", i);
        end
        if (queued_restart[i]) begin
          $fdisplay(drain_file, "R %0d", i);
          $fdisplay(drain_file, "K %0d %0d %0d", i, dut.u_drain.i_done.job.block,
                    dut.u_drain.i_done.job.dm_lo);
        end
        if (fault_grant[i] != 0 && grant_count[i] > 0 && dut.kill[i] && fault_marked[i] == 0) begin
          $fdisplay(drain_file, "F %0d", i);
          $fdisplay(grant_file, "F %0d", i);
          fault_marked[i] <= 1;
        end
      end
      if (drain_valid && drain_ready) begin
        int inst;
        inst = int'(drain.inst);
        $fwrite(drain_file, "D %0d %0d %0d %0d %0d %0d %0d %0d %0d", drain.inst, drain.block,
                drain.dm, drain.row, drain.part, drain.last_of_dm, drain.last_of_job,
                drain.last_of_block, drain.stale);
        for (int l = 0; l < DRAIN_LANES; l++) begin
          $fwrite(drain_file, " %05h", drain_sums[l]);
        end
        $fwrite(drain_file, "\n");
        if (drain.stale) stale_beats <= stale_beats + 1;

        // Restart some instances in the middle of a job's drain
        if (restart_grant[inst] < 0 && restarted[inst] == 0 && restart_at[inst] < 0 &&
            jobs_drained[inst] == -restart_grant[inst] - 1 && job_beats[inst] == 5) begin
          restart_at[inst] <= int'(cycle) + 1;
        end
        job_beats[inst] <= drain.last_of_job ? 0 : job_beats[inst] + 1;
        if (drain.last_of_job) jobs_drained[inst] <= jobs_drained[inst] + 1;
      end
      if (dut.u_drain.i_done_valid) begin
        jobs_queued[dut.u_drain.i_done.job.inst] <= jobs_queued[dut.u_drain.i_done.job.inst] + 1;
      end
      if (dut.u_drain.head_drop) begin
        $fdisplay(drain_file, "Q %0d %0d %0d", dut.u_drain.head.job.inst,
                  dut.u_drain.head.job.block, dut.u_drain.head.job.dm_lo);
        queue_drops <= queue_drops + 1;
      end
      if (dut.u_sched.grant) begin
        int inst;
        longint block;
        inst  = int'(dut.u_sched.grant_inst);
        block = longint'(dut.u_sched.next_block_r[inst]);

        // A block starts only once the ring holds its last delayed sample
        if (longint'(ring_samples[inst]) <= block * BLOCK_SAMPLES + BLOCK_SAMPLES - 1 +
            delay_exact[inst]) begin
          $error("instance %0d block %0d granted with %0d samples in the ring, %0d needed", inst,
                 block, ring_samples[inst],
                 block * BLOCK_SAMPLES + BLOCK_SAMPLES + delay_exact[inst]);
          errors <= errors + 1;
        end
        grants_total <= grants_total + 1;
        if (reset_grant > 0 && grants_total + 1 == reset_grant && reset_at < 0) begin
          reset_at <= cycle + 50;
        end
        if ($countones(dut.u_sched.candidate) > 1) contended_grants <= contended_grants + 1;
      end
      for (int i = 0; i < NUM_INST; i++) begin
        if (block_start[i]) begin
          $fdisplay(grant_file, "B %0d %0d %0d %0d %0d %0d", cycle, i, dut.job.block,
                    block_cfg[i].ndm, block_cfg[i].dm0, block_cfg[i].dm_step);
        end
      end
      if (dut.done_valid) begin
        $fdisplay(grant_file, "J %0d %0d %0d %0d %0d %0d %0d", cycle, dut.done.job.inst,
                  dut.done.job.block, dut.done.job.dm_lo, dut.done_stale,
                  starved_clocks + int'(engine_starved), drain_wait_clocks + int'(drain_wait));
        starved_clocks <= 0;
        drain_wait_clocks <= 0;
      end else begin
        starved_clocks <= starved_clocks + int'(engine_starved);
        drain_wait_clocks <= drain_wait_clocks + int'(drain_wait);
      end
      if (dut.u_fetch.job_take) begin
        int inst;
        inst = int'(dut.u_fetch.i_job.inst);
        $fdisplay(grant_file, "G %0d %0d %0d %0d %0d %0d %0d", cycle, inst,
                  dut.u_fetch.i_job.block, dut.u_fetch.i_job.dm_lo, dut.u_fetch.i_job.trials,
                  dut.u_fetch.i_job.last_of_block, dut.u_sched.credit_r[inst]);
        grant_count[inst]++;
        if (first_grant < 0) first_grant <= cycle;
        if (inst_first_grant[inst] < 0) inst_first_grant[inst] <= cycle;
        if (restart_grant[inst] > 0 && grant_count[inst] == restart_grant[inst] && restarted[inst] == 0) begin
          restart_at[inst] <= cycle + 40;
        end
        if (fault_grant[inst] != 0 && grant_count[inst] == (fault_grant[inst] < 0 ?
                                                            -fault_grant[inst] : fault_grant[inst])) begin
          fault_at[inst] <= cycle + 30;
        end
      end
      for (int i = 0; i < NUM_INST; i++) begin
        if ((inst_restart[i] && restarted[i] != 0) || queued_restart[i]) begin
          $fdisplay(grant_file, "R %0d", i);
        end
      end
      for (int i = 0; i < NUM_INST; i++) begin
        if (cycle == restart_at[i] || queued_restart[i]) begin
          done_count[i] <= 0;
        end else if (block_done[i]) begin
          done_count[i] <= done_count[i] + 1;
          last_done <= cycle;
          inst_last_done[i] <= cycle;
          $display("tb_dedisp: instance %0d block done (%0d) at cycle %0d", i, done_count[i] + 1,
                   cycle);
        end
      end
    end
  end

  // Finish when every instance has all its blocks, or at the watchdog
  initial begin
    bit finished;
    wait (rst_n === 1'b1);
    finished = 0;
    while (!finished) begin
      @(posedge clk);
      finished = (reset_grant == 0 || resets_seen > 0);
      for (int i = 0; i < NUM_INST; i++) begin
        if (active[i] != 0 && fault_grant[i] == 0 &&
            (done_count[i] < nblocks[i] ||
             ((restart_grant[i] != 0 || queued_job[i] != 0) && restarted[i] == 0))) begin
          finished = 0;
        end
        if (fault_grant[i] != 0 && faulted[i] == 0) begin
          finished = 0;
        end
      end
      if (swap_inst >= 0 && (swap_at < 0 || restarts_left != 0 || late_first_write < 0)) begin
        finished = 0;
      end
      if (cycle > max_cycles) begin
        $error("watchdog: %0d cycles", max_cycles);
        $display("TEST FAILED watchdog");
        $finish;
      end
    end
    repeat (2000) @(posedge clk);
    if (drain_valid) begin
      $error("rows drained after the last block");
      $display("TEST FAILED late rows");
      $finish;
    end
    $display("tb_dedisp: engine clocks from first grant to last block %0d",
             last_done - first_grant);
    rate_file = $fopen({outdir, "/rate.txt"}, "w");
    for (int i = 0; i < NUM_INST; i++) begin
      if (done_count[i] > 0 && inst_first_grant[i] >= 0) begin
        $fdisplay(rate_file, "%0d %0d %0d %0d", i, done_count[i], inst_first_grant[i],
                  inst_last_done[i]);
        $display(
            "tb_dedisp: instance %0d, %0d blocks, %0.1f engine clocks per block from its first grant",
            i, done_count[i],
            real'(inst_last_done[i] - inst_first_grant[i]) / real'(done_count[i]));
      end
    end
    $display("tb_dedisp: %0d grants, %0d with more than one ready instance", grants_total,
             contended_grants);
    $display("tb_dedisp: %0d flag lookups", sk_requests);
    $display("tb_dedisp: %0d stale beats drained, %0d queued jobs dropped", stale_beats,
             queue_drops);
    for (int i = 0; i < NUM_INST; i++) begin
      if (restart_grant[i] != 0) begin
        $display("tb_dedisp: instance %0d fetch busy for %0d clocks after its restart", i,
                 busy_clocks[i]);
      end
    end
    $fclose(rate_file);
    $fclose(drain_file);
    $fclose(grant_file);
    if (errors + mem_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors + mem_errors);
    end
    $finish;
  end

  // Fetch busy only for an instance that was restarted, faulted or stopped
  for (genvar i = 0; i < NUM_INST; i++) begin : g_busy
    a_fetch_busy_restarted :
    assert property (@(posedge clk) disable iff (!rst_n)
        fetch_busy[i] |-> restarted[i] != 0 || faulted[i] != 0 || inst_state[i] != INST_RUNNING);
  end

  // Outputs stay quiet in reset and in the first clock after it
  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !rd_req_valid && !drain_valid);

endmodule
