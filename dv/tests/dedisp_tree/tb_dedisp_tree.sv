// Engine testbench for tree jobs

module tb_dedisp_tree;
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
  import cor_tree_pkg::*;
  import cor_tb_mem_pkg::*;

  localparam int DECIDE_CLOCKS = 3;
  localparam int READY_PERCENT = 80;
  localparam int DRAIN_PERCENT = 70;
  localparam int RESTART_RING_CLOCKS = 20;
  localparam int QUIET_CLOCKS = 3000;
  localparam int WINDOW_SHIFT = 28;
  localparam int M_SIZE = 256;

  logic clk = 1'b0;
  logic rst_n;
  longint cycle = 0;
  int errors = 0;
  string outdir;
  int max_cycles;
  int file;
  int events;

  // Scenario
  int mode_code;
  int latency;
  int active[NUM_INST];
  int is_tree[NUM_INST];
  int ndm[NUM_INST];
  int dm0[NUM_INST];
  int dm_step[NUM_INST];
  int nf[NUM_INST];
  int nblocks[NUM_INST];
  int load[NUM_INST];
  longint plan_offset[NUM_INST];
  longint state_offset[NUM_INST];
  int entries[NUM_INST];
  int chans[NUM_INST];
  int restart_block[NUM_INST];
  int stall_job[NUM_INST];
  int restart_roots[NUM_INST];
  logic [UFRAC_W-1:0] delay_table[M_SIZE];
  logic [AXI_DATA_W-1:0] mem[longint];

  // Engine ports
  cor_inst_cfg_t inst_cfg[NUM_INST];
  cor_inst_cfg_t block_cfg[NUM_INST];
  cor_inst_state_e inst_state[NUM_INST];
  logic [NUM_INST-1:0] inst_restart;
  logic [LOAD_W-1:0] inst_load[NUM_INST];
  cor_chan_active_t chan_active;
  logic delay_wr_valid;
  logic [CHAN_W-1:0] delay_wr_addr;
  logic [UFRAC_W-1:0] delay_wr_data;
  logic delay_hold;
  logic [TIME_W-1:0] ring_shown[NUM_INST];
  logic [TIME_W-1:0] oldest_sample[NUM_INST];
  logic [1:0] rd_req_valid;
  logic [1:0] rd_req_ready;
  cor_mem_req_t rd_req[2];
  logic [1:0] rd_data_valid;
  logic [AXI_DATA_W-1:0] rd_data[2];
  logic [1:0] rd_last;
  logic [1:0] rd_err;
  logic [1:0] rd_req_fault;
  logic [1:0] rd_req_pass;
  logic wr_req_valid;
  logic wr_req_ready;
  cor_mem_req_t wr_req;
  logic wr_data_valid;
  logic wr_data_ready;
  logic [AXI_DATA_W-1:0] wr_data;
  logic wr_resp_valid;
  logic wr_resp_err;
  logic wr_req_fault;
  logic wr_req_pass;
  logic plan_fault_valid;
  cor_tree_plan_fault_t plan_fault;
  logic sat_valid;
  logic [INST_W-1:0] sat_inst;
  logic [SAT_COUNT_W-1:0] sat_count;
  logic sk_req_valid;
  cor_sk_req_t sk_req;
  logic drain_valid;
  logic drain_ready;
  cor_drain_beat_t drain;
  logic [NUM_INST-1:0] block_done;
  logic [NUM_INST-1:0] fetch_busy;
  logic [NUM_INST-1:0] block_start;
  logic [DRAIN_LANES-1:0][ACC_W-1:0] drain_sums;

  cor_dedisp dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_inst_cfg(inst_cfg),
      .i_inst_state(inst_state),
      .i_inst_restart(inst_restart),
      .i_inst_load(inst_load),
      .i_chan_active(chan_active),
      .i_delay_wr_valid(delay_wr_valid),
      .i_delay_wr_addr(delay_wr_addr),
      .i_delay_wr_data(delay_wr_data),
      .o_delay_hold(delay_hold),
      .i_ring_samples(ring_shown),
      .o_oldest_sample(oldest_sample),
      .o_rd_req_valid(rd_req_valid[0]),
      .i_rd_req_ready(rd_req_ready[0]),
      .o_rd_req(rd_req[0]),
      .i_rd_data_valid(rd_data_valid[0]),
      .i_rd_data(rd_data[0]),
      .i_rd_last(rd_last[0]),
      .i_rd_err(rd_err[0]),
      .i_rd_req_fault(rd_req_fault[0]),
      .i_rd_req_pass(rd_req_pass[0]),
      .o_tree_rd_req_valid(rd_req_valid[1]),
      .i_tree_rd_req_ready(rd_req_ready[1]),
      .o_tree_rd_req(rd_req[1]),
      .i_tree_rd_data_valid(rd_data_valid[1]),
      .i_tree_rd_data(rd_data[1]),
      .i_tree_rd_last(rd_last[1]),
      .i_tree_rd_err(rd_err[1]),
      .i_tree_rd_req_fault(rd_req_fault[1]),
      .i_tree_rd_req_pass(rd_req_pass[1]),
      .o_tree_wr_req_valid(wr_req_valid),
      .i_tree_wr_req_ready(wr_req_ready),
      .o_tree_wr_req(wr_req),
      .o_tree_wr_data_valid(wr_data_valid),
      .i_tree_wr_data_ready(wr_data_ready),
      .o_tree_wr_data(wr_data),
      .i_tree_wr_resp_valid(wr_resp_valid),
      .i_tree_wr_resp_err(wr_resp_err),
      .i_tree_wr_req_fault(wr_req_fault),
      .i_tree_wr_req_pass(wr_req_pass),
      .o_plan_fault_valid(plan_fault_valid),
      .o_plan_fault(plan_fault),
      .o_tree_sat_valid(sat_valid),
      .o_tree_sat_inst(sat_inst),
      .o_tree_sat_count(sat_count),
      .o_sk_req_valid(sk_req_valid),
      .o_sk_req(sk_req),
      .i_sk_flags('0),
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

  function automatic logic [AXI_DATA_W-1:0] mem_read(longint beat);
    if (mem.exists(beat)) return mem[beat];
    return {(AXI_DATA_W / 32) {32'hdead_beef}};
  endfunction

  // Read the scenario and the memory image
  initial begin
    int fields;
    int index;
    longint beat;
    logic [AXI_DATA_W-1:0] word;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    file   = $fopen({outdir, "/config.txt"}, "r");
    fields = $fscanf(file, "%d %d", mode_code, latency);
    for (int i = 0; i < NUM_INST; i++) begin
      fields = $fscanf(
          file,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          index,
          active[i],
          is_tree[i],
          ndm[i],
          dm0[i],
          dm_step[i],
          nf[i],
          nblocks[i],
          load[i],
          plan_offset[i],
          state_offset[i],
          entries[i],
          chans[i],
          restart_block[i],
          stall_job[i],
          restart_roots[i]
      );
      if (fields != 16 || index != i) $fatal(1, "config.txt: instance %0d unreadable", i);
    end
    $fclose(file);
    file = $fopen({outdir, "/mem.txt"}, "r");
    while ($fscanf(file, "%h %h", beat, word) == 2) mem[beat] = word;
    $fclose(file);
    $readmemh({outdir, "/delay.hex"}, delay_table);
    events = $fopen({outdir, "/events.txt"}, "w");
    $display("tb_dedisp_tree: latency %0d, %0d memory beats", latency, mem.num());
  end

  // Random readiness of the clients and the drain
  logic [1:0] rd_ready_r;
  logic wr_ready_r;
  logic drain_ready_r;
  logic tree_stall;
  logic write_stall;

  always @(posedge clk) begin
    rd_ready_r[0] <= ($urandom % 100) < READY_PERCENT;
    rd_ready_r[1] <= ($urandom % 100) < READY_PERCENT;
    wr_ready_r <= ($urandom % 100) < READY_PERCENT;
    drain_ready_r <= ($urandom % 100) < DRAIN_PERCENT;
  end

  assign rd_req_ready[0] = rst_n && rd_ready_r[0];
  assign rd_req_ready[1] = rst_n && rd_ready_r[1] && !tree_stall;
  assign wr_req_ready = rst_n && wr_ready_r && !write_stall;
  assign drain_ready = rst_n && drain_ready_r;

  // Window fetch (client 0) and tree reads and row writes (client 1), over
  // one memory. Row writes are counted per instance and stream.
  int stream_of[NUM_INST];
  int writes_open[NUM_INST][2];
  int mem_errors[2];

  class engine_hooks extends cor_tb_mem_hooks #(AXI_DATA_W);
    virtual function logic [AXI_DATA_W-1:0] read_beat(longint beat);
      return mem_read(beat);
    endfunction

    virtual function void write_beat(longint beat, logic [AXI_DATA_W-1:0] data);
      mem[beat] = data;
    endfunction

    virtual function int tag(cor_mem_req_t req, bit write);
      int owner;
      if (!write) return 0;
      owner = int'(req.owner);
      writes_open[owner][stream_of[owner]%2]++;
      return stream_of[owner];
    endfunction

    virtual function bit write_error(cor_mem_req_t req, int tag);
      writes_open[int'(req.owner)][tag%2]--;
      return 1'b0;
    endfunction
  endclass

  initial begin
    engine_hooks hooks;
    hooks = new();
    u_fetch_mem.hooks = hooks;
    u_tree_mem.hooks = hooks;
  end

  cor_tb_mem_client #(
      .DECIDE_MIN(DECIDE_CLOCKS),
      .DECIDE_MAX(DECIDE_CLOCKS)
  ) u_fetch_mem (
      .clk(clk),
      .rst_n(rst_n),
      .i_latency_min(latency),
      .i_latency_max(latency),
      .i_rd_req_valid(rd_req_valid[0]),
      .i_rd_req_ready(rd_req_ready[0]),
      .i_rd_req(rd_req[0]),
      .o_rd_req_pass(rd_req_pass[0]),
      .o_rd_req_fault(rd_req_fault[0]),
      .o_rd_data_valid(rd_data_valid[0]),
      .o_rd_data(rd_data[0]),
      .o_rd_last(rd_last[0]),
      .o_rd_err(rd_err[0]),
      .i_wr_req_valid(1'b0),
      .i_wr_req_ready(1'b0),
      .i_wr_req('0),
      .i_wr_data_valid(1'b0),
      .i_wr_data('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_rd_decision_tag(),
      .o_rd_data_tag(),
      .o_wr_req_pass(),
      .o_wr_req_fault(),
      .o_wr_data_ready(),
      .o_wr_resp_valid(),
      .o_wr_resp_err(),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_errors(mem_errors[0])
  );

  cor_tb_mem_client #(
      .DECIDE_MIN(DECIDE_CLOCKS),
      .DECIDE_MAX(DECIDE_CLOCKS),
      .SEED_SALT(32'h3E31)
  ) u_tree_mem (
      .clk(clk),
      .rst_n(rst_n),
      .i_latency_min(latency),
      .i_latency_max(latency),
      .i_rd_req_valid(rd_req_valid[1]),
      .i_rd_req_ready(rd_req_ready[1]),
      .i_rd_req(rd_req[1]),
      .o_rd_req_pass(rd_req_pass[1]),
      .o_rd_req_fault(rd_req_fault[1]),
      .o_rd_data_valid(rd_data_valid[1]),
      .o_rd_data(rd_data[1]),
      .o_rd_last(rd_last[1]),
      .o_rd_err(rd_err[1]),
      .i_wr_req_valid(wr_req_valid),
      .i_wr_req_ready(wr_req_ready),
      .i_wr_req(wr_req),
      .o_wr_req_pass(wr_req_pass),
      .o_wr_req_fault(wr_req_fault),
      .i_wr_data_valid(wr_data_valid),
      .o_wr_data_ready(wr_data_ready),
      .i_wr_data(wr_data),
      .o_wr_resp_valid(wr_resp_valid),
      .o_wr_resp_err(wr_resp_err),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_rd_decision_tag(),
      .o_rd_data_tag(),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_errors(mem_errors[1])
  );

  // No read or write burst of a killed tree instance after the clock of its
  // kill, until a job of its new stream is taken, and no such job while a
  // row write of the old stream is unanswered
  logic [NUM_INST-1:0] killed_r;
  logic job_valid_r;
  logic direct_idle_r;
  logic tree_take;

  assign tree_take = dut.tree_job_valid && dut.tree_job_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      killed_r <= '0;
    end else begin
      for (int i = 0; i < NUM_INST; i++) begin
        if (inst_restart[i] || inst_state[i] != INST_RUNNING) begin
          killed_r[i] <= 1'b1;
        end else if (tree_take && int'(dut.tree_job.inst) == i) begin
          killed_r[i] <= 1'b0;
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (rd_req_valid[k] && rd_req_ready[k] && is_tree[int'(rd_req[k].owner)] != 0 &&
            killed_r[int'(rd_req[k].owner)]) begin
          $error("read burst of killed tree instance %0d on client %0d", rd_req[k].owner, k);
          errors++;
        end
      end
      if (wr_req_valid && wr_req_ready && killed_r[int'(wr_req.owner)]) begin
        $error("row write of killed tree instance %0d", wr_req.owner);
        errors++;
      end
      if (tree_take) begin
        int i;
        i = int'(dut.tree_job.inst);
        if (writes_open[i][(stream_of[i]+1)%2] != 0) begin
          $error("tree job of instance %0d taken with %0d old-stream writes unanswered", i,
                 writes_open[i][(stream_of[i]+1)%2]);
          errors++;
        end
      end
    end
  end

  // The oldest sample that a tree instance reports never passes the first
  // leaf sample of the job it runs, 256 b - 768
  always @(posedge clk) begin
    if (rst_n && dut.tree_busy_valid && is_tree[int'(dut.tree_busy_inst)] != 0) begin
      longint reach;
      reach = longint'(dut.tree_busy_block) * 256 - 768;
      if (reach < 0) reach = 0;
      if (longint'(oldest_sample[dut.tree_busy_inst]) > reach) begin
        $error("instance %0d reports oldest sample %0d while its job of block %0d reads from %0d",
               dut.tree_busy_inst, oldest_sample[dut.tree_busy_inst], dut.tree_busy_block, reach);
        errors++;
      end
    end
  end

  // Events for the check
  logic signed [CREDIT_BITS-1:0] credit_seen[NUM_INST];
  int takes[NUM_INST];
  int blocks_done[NUM_INST];

  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid_r   <= 1'b0;
      direct_idle_r <= 1'b1;
      for (int i = 0; i < NUM_INST; i++) begin
        credit_seen[i] <= '0;
        takes[i] <= 0;
      end
    end else begin
      job_valid_r   <= dut.job_valid;
      // The clock after a direct job ends, as the grant is logged the clock after it
      direct_idle_r <= dut.direct_idle;
      if (dut.direct_idle && !direct_idle_r) begin
        $fdisplay(events, "I %0d", cycle + 1);
      end
      if (dut.job_valid && !job_valid_r && dut.job_tree) begin
        $fdisplay(events, "G %0d %0d %0d %0d %0d", cycle, dut.tree_job.inst, dut.tree_job.charge,
                  dut.tree_job.first_entry, dut.tree_job.entries);
      end
      if (tree_take) begin
        $fdisplay(events, "T %0d %0d", cycle, dut.tree_job.inst);
        takes[dut.tree_job.inst] <= takes[dut.tree_job.inst] + 1;
      end
      if (dut.tree_end_valid) begin
        $fdisplay(events, "E %0d %0d %0d %0d", cycle, dut.tree_end.inst, dut.tree_end.clocks,
                  dut.tree_end.limit);
      end
      for (int i = 0; i < NUM_INST; i++) begin
        if (is_tree[i] != 0 && dut.u_sched.credit_r[i] != credit_seen[i]) begin
          $fdisplay(events, "C %0d %0d %0d", cycle, i, dut.u_sched.credit_r[i]);
        end
        credit_seen[i] <= dut.u_sched.credit_r[i];
        if (block_done[i]) begin
          $fdisplay(events, "B %0d %0d", cycle, i);
        end
      end
      if (plan_fault_valid) begin
        $fdisplay(events, "P %0d %0d %0d %0d", cycle, plan_fault.inst, plan_fault.rule,
                  plan_fault.entry);
      end
      if (sat_valid) begin
        $fdisplay(events, "S %0d %0d %0d", cycle, sat_inst, sat_count);
      end
      if (drain_valid && drain_ready) begin
        $fwrite(events, "D %0d %0d %0d %0d %0d %0d %0d", drain.inst, drain.block, drain.dm,
                drain.row, drain.part, drain.stale, drain.sweep);
        for (int l = 0; l < DRAIN_LANES; l++) begin
          $fwrite(events, " %05h", drain_sums[l]);
        end
        $fwrite(events, "\n");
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
    tree_stall = 1'b0;
    write_stall = 1'b0;
    for (int i = 0; i < NUM_INST; i++) begin
      inst_cfg[i] = '0;
      inst_load[i] = '0;
      inst_state[i] = INST_IDLE;
      ring_shown[i] = '0;
      stream_of[i] = 0;
      writes_open[i][0] = 0;
      writes_open[i][1] = 0;
      blocks_done[i] = 0;
    end
    #0;
    chan_active.mode = cor_mode_e'(mode_code);
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Delay table into the shadow bank, then active
    for (int c = 0; c < M_SIZE; c++) begin
      delay_wr_valid <= 1'b1;
      delay_wr_addr  <= CHAN_W'(c);
      delay_wr_data  <= delay_table[c];
      @(posedge clk);
    end
    delay_wr_valid <= 1'b0;
    chan_active.delay_bank <= 1'b1;
    @(posedge clk);

    // Start the instances
    for (int i = 0; i < NUM_INST; i++) begin
      if (active[i] != 0) begin
        inst_cfg[i].ndm <= NDM_W'(ndm[i]);
        inst_cfg[i].dm0 <= DM0_W'(dm0[i]);
        inst_cfg[i].dm_step <= DMSTEP_W'(dm_step[i]);
        inst_cfg[i].nf <= NF_W'(nf[i]);
        inst_cfg[i].nt <= NT_W'(1);
        inst_cfg[i].window.base <= AXI_ADDR_W'(i + 1) << WINDOW_SHIFT;
        inst_cfg[i].window.size <= AXI_ADDR_W'(1) << WINDOW_SHIFT;
        inst_cfg[i].tree.tree <= is_tree[i] != 0;
        inst_cfg[i].tree.chans <= PLAN_CHAN_W'(chans[i]);
        inst_cfg[i].tree.entries <= ENTRY_IDX_W'(entries[i]);
        inst_cfg[i].tree.plan_offset <= (OFFSET_W - PLAN_OFFSET_LSB)'(plan_offset[i] >> PLAN_OFFSET_LSB);
        inst_cfg[i].tree.state_offset <= (OFFSET_W - STATE_OFFSET_LSB)'(state_offset[i] >> STATE_OFFSET_LSB);
        inst_load[i] <= LOAD_W'(load[i]);
        inst_state[i] <= INST_RUNNING;
        inst_restart[i] <= 1'b1;
        $display("tb_dedisp_tree: instance %0d %s, N_DM %0d, N_f %0d, %0d blocks", i,
                 is_tree[i] != 0 ? "tree" : "direct", ndm[i], nf[i], nblocks[i]);
      end
    end
    @(posedge clk);
    inst_restart <= '0;
    repeat (RESTART_RING_CLOCKS) @(posedge clk);
    for (int i = 0; i < NUM_INST; i++) begin
      if (active[i] != 0) ring_shown[i] <= ring_full(i);
    end
  end

  // Count blocks, restart a tree instance while its row writes are in
  // flight, stall a tree job's reads past its time limit, and fault the
  // instance of a plan fault as the register block does
  int restarted[NUM_INST];
  longint ring_back_at[NUM_INST];
  longint write_back_at = -1;

  initial begin
    for (int i = 0; i < NUM_INST; i++) begin
      restarted[i] = 0;
      ring_back_at[i] = -1;
    end
  end

  // Samples of the stream that the ring holds: exactly the scenario's blocks
  function automatic logic [TIME_W-1:0] ring_full(int i);
    int delay;
    delay = is_tree[i] != 0 ? 0 : (dm0[i] + (ndm[i] - 1) * dm_step[i] + 255) / 256;
    return TIME_W'(nblocks[i] * 256 + delay);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NUM_INST; i++) begin
        if (block_done[i]) blocks_done[i] = blocks_done[i] + 1;
        // Hold the row writes once one is open, so that rows wait for their
        // requests, and restart while one waits
        if (active[i] != 0 && restarted[i] == 0 && restart_block[i] >= 0 && restart_roots[i] == 0 &&
            blocks_done[i] == restart_block[i] && writes_open[i][stream_of[i]%2] != 0 &&
            dut.tree_busy_valid && int'(dut.tree_busy_inst) == i && !write_stall) begin
          write_stall <= 1'b1;
        end
        // Or restart while a root row of a later trial is offered to the
        // accumulator, so that the kill meets root rows on their way
        if (active[i] != 0 && restarted[i] == 0 && restart_block[i] >= 0 &&
            ((restart_roots[i] == 0 && write_stall && wr_req_valid && int'(wr_req.owner) == i &&
              dut.write_busy[i]) ||
             (restart_roots[i] != 0 && blocks_done[i] == restart_block[i] && dut.root_valid &&
              int'(dut.root.inst) == i && dut.root.trial >= 70))) begin
          restarted[i] = 1;
          $display("tb_dedisp_tree: restart of instance %0d at cycle %0d with %0d writes open", i,
                   cycle, writes_open[i][stream_of[i]%2]);
          $fdisplay(events, "R %0d %0d", cycle, i);
          inst_restart[i] <= 1'b1;
          stream_of[i] <= stream_of[i] + 1;
          blocks_done[i] = 0;
          ring_shown[i] <= '0;
          ring_back_at[i] = cycle + RESTART_RING_CLOCKS;
          write_back_at = cycle + RESTART_RING_CLOCKS;
        end else if (inst_restart[i] && restarted[i] != 0) begin
          inst_restart[i] <= 1'b0;
        end
        if (write_back_at >= 0 && cycle >= write_back_at) begin
          write_stall <= 1'b0;
          write_back_at = -1;
        end
        if (ring_back_at[i] >= 0 && cycle >= ring_back_at[i]) begin
          ring_shown[i] <= ring_full(i);
          ring_back_at[i] = -1;
        end
        if (active[i] != 0 && is_tree[i] != 0 && stall_job[i] >= 0 && takes[i] == stall_job[i] + 1 &&
            !tree_stall && inst_state[i] == INST_RUNNING) begin
          $display("tb_dedisp_tree: stalling the tree reads at cycle %0d", cycle);
          tree_stall <= 1'b1;
        end
      end
      if (plan_fault_valid) begin
        $display("tb_dedisp_tree: plan fault of instance %0d, rule %0d, entry %0d at cycle %0d",
                 plan_fault.inst, plan_fault.rule, plan_fault.entry, cycle);
        inst_state[plan_fault.inst] <= INST_FAULTED;
        tree_stall <= 1'b0;
      end
    end
  end

  // End once every running instance has searched its blocks
  initial begin
    bit done;
    wait (rst_n);
    repeat (400) @(posedge clk);
    do begin
      @(posedge clk);
      done = 1'b1;
      for (int i = 0; i < NUM_INST; i++) begin
        if (active[i] != 0 && inst_state[i] == INST_RUNNING && blocks_done[i] < nblocks[i])
          done = 1'b0;
        if (restart_block[i] >= 0 && restarted[i] == 0 && active[i] != 0) done = 1'b0;
      end
    end while (!done && cycle < max_cycles);
    repeat (QUIET_CLOCKS) @(posedge clk);
    if (!done) begin
      $error("watchdog: blocks %0d %0d %0d %0d at cycle %0d", blocks_done[0], blocks_done[1],
             blocks_done[2], blocks_done[3], cycle);
      errors++;
    end
    errors += mem_errors[0] + mem_errors[1];
    $fdisplay(events, "X %0d", errors);
    $fclose(events);
    $display("tb_dedisp_tree: %0d cycles, %0d errors", cycle, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
