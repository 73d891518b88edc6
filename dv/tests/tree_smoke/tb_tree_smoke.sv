// Tree executor bring-up test

module tb_tree_smoke;
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
  import cor_tree_pkg::*;
  import cor_tb_mem_pkg::*;

  localparam int LATENCY = 40;
  localparam int DECIDE_CLOCKS = 3;
  localparam int LOAD_CLOCKS = 60;
  localparam int CHANS = 16;
  localparam logic [AXI_ADDR_W-1:0] BASE = 40'h10_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] PLAN_OFFSET = 40'h4_0000;
  localparam logic [AXI_ADDR_W-1:0] STATE_OFFSET = 40'h8_0000;
  localparam int MAX_ENTRIES = 64;
  localparam int MAX_ROWS = 64;
  localparam int MAX_BLOCKS = 4;

  logic clk = 1'b0;
  logic rst_n;
  longint now;
  longint max_cycles;
  int errors;
  int mem_errors;
  int leaf_mode;
  int seed;

  // Ports
  logic job_valid;
  logic job_ready;
  cor_tree_job_t job;
  logic job_end_valid;
  cor_tree_job_end_t job_end;
  logic [NUM_INST-1:0] kill;
  logic [NUM_INST-1:0] write_busy;
  logic idle;
  logic plan_fault_valid;
  cor_tree_plan_fault_t plan_fault;
  logic [NUM_INST-1:0] fault;
  logic sat_valid;
  logic [INST_W-1:0] sat_inst;
  logic [SAT_COUNT_W-1:0] sat_count;
  logic rd_req_valid;
  logic rd_req_ready;
  cor_mem_req_t rd_req;
  logic rd_data_valid;
  logic [AXI_DATA_W-1:0] rd_data;
  logic rd_last;
  logic rd_err;
  logic rd_req_fault;
  logic rd_req_pass;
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
  logic leaf_load_valid;
  logic leaf_load_ready;
  cor_tree_leaf_load_t leaf_load;
  logic [1:0] leaf_loaded;
  logic [1:0] leaf_release;
  logic win_rd_en;
  logic win_rd_half;
  logic [WIN_BANKS-1:0][WIN_DEPTH_W-1:0] win_rd_addr;
  logic [1:0] win_rd_lane;
  logic [WIN_BANKS-1:0][UNIT_BITS-1:0] win_rd_data;
  logic root_valid;
  logic root_ready;
  cor_tree_root_t root;

  always #1ns clk = ~clk;

  cor_dedisp_tree u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_job_valid(job_valid),
      .o_job_ready(job_ready),
      .i_job(job),
      .i_prior_busy(1'b0),
      .o_job_end_valid(job_end_valid),
      .o_job_end(job_end),
      .i_kill(kill),
      .o_write_busy(write_busy),
      .o_idle(idle),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_busy_valid(),
      .o_busy_inst(),
      .o_busy_block(),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_plan_fault_valid(plan_fault_valid),
      .o_plan_fault(plan_fault),
      .o_fault(fault),
      .o_sat_valid(sat_valid),
      .o_sat_inst(sat_inst),
      .o_sat_count(sat_count),
      .o_rd_req_valid(rd_req_valid),
      .i_rd_req_ready(rd_req_ready),
      .o_rd_req(rd_req),
      .i_rd_data_valid(rd_data_valid),
      .i_rd_data(rd_data),
      .i_rd_last(rd_last),
      .i_rd_err(rd_err),
      .i_rd_req_fault(rd_req_fault),
      .i_rd_req_pass(rd_req_pass),
      .o_wr_req_valid(wr_req_valid),
      .i_wr_req_ready(wr_req_ready),
      .o_wr_req(wr_req),
      .o_wr_data_valid(wr_data_valid),
      .i_wr_data_ready(wr_data_ready),
      .o_wr_data(wr_data),
      .i_wr_resp_valid(wr_resp_valid),
      .i_wr_resp_err(wr_resp_err),
      .i_wr_req_fault(wr_req_fault),
      .i_wr_req_pass(wr_req_pass),
      .o_leaf_load_valid(leaf_load_valid),
      .i_leaf_load_ready(leaf_load_ready),
      .o_leaf_load(leaf_load),
      .i_leaf_loaded(leaf_loaded),
      .o_leaf_release(leaf_release),
      .o_win_rd_en(win_rd_en),
      .o_win_rd_half(win_rd_half),
      .o_win_rd_addr(win_rd_addr),
      .o_win_rd_lane(win_rd_lane),
      .i_win_rd_data(win_rd_data),
      .o_root_valid(root_valid),
      .i_root_ready(root_ready),
      .o_root(root)
  );

  // Leaf samples of the stream, 0 before its start
  function automatic int leaf_value(int chan, int u);
    if (u < 0) return 0;
    if (leaf_mode == 1) return (chan == 0) ? 100 : -77;
    return ((chan * 7 + u * 3) % 23) - 11;
  endfunction

  // Plan entry fields
  function automatic cor_tree_src_t leaf_src(int chan);
    cor_tree_src_t src;
    src = '0;
    src.index = ROW_OFFSET_W'(chan);
    return src;
  endfunction

  function automatic cor_tree_src_t row_src(int row, int ring);
    cor_tree_src_t src;
    src.is_row = 1'b1;
    src.index = ROW_OFFSET_W'(row);
    src.ring = RING_LOG2_W'(ring);
    return src;
  endfunction

  function automatic cor_tree_entry_t make_entry(cor_tree_src_t a, cor_tree_src_t b, int shift, bit halve,
                                                 bit is_root, int row_or_sweep, int ring);
    cor_tree_entry_t e;
    e = '0;
    e.src_a = a;
    e.src_b = b;
    e.shift = SHIFT_W'(shift);
    e.halve = halve;
    e.root = is_root;
    e.dest_row = ROW_OFFSET_W'(row_or_sweep);
    e.dest_ring = is_root ? '0 : RING_LOG2_W'(ring);
    return e;
  endfunction

  // Plan under test and its reference evaluation
  cor_tree_entry_t plan[MAX_ENTRIES];
  int plan_len;
  int plan_ndm;
  int row_value[MAX_ROWS][MAX_BLOCKS][TREE_ROW_SAMPLES];
  bit row_written[MAX_ROWS][MAX_BLOCKS];
  int root_expect[$];
  int sat_expect;
  int sat_seen;
  int roots_seen;

  // Memory behind both clients, one beat per index
  logic [AXI_DATA_W-1:0] mem[longint];

  function automatic logic [AXI_DATA_W-1:0] mem_read(longint beat);
    if (mem.exists(beat)) return mem[beat];
    return {(AXI_DATA_W / 32) {32'h5a5a_a5a5}};
  endfunction

  task automatic write_plan();
    for (int i = 0; i < plan_len; i++) begin
      longint beat;
      logic [AXI_DATA_W-1:0] word;
      beat = longint'((BASE + PLAN_OFFSET) >> 6) + i / ENTRIES_PER_BEAT;
      word = mem_read(beat);
      word[(i%ENTRIES_PER_BEAT)*ENTRY_BITS+:ENTRY_BITS] = plan[i];
      mem[beat] = word;
    end
  endtask

  // Source value by the specification's rule for one sample
  function automatic int source_value(cor_tree_src_t src, int u);
    int blk;
    if (u < 0) return 0;
    if (!src.is_row) return leaf_value(int'(src.index), u);
    blk = u / TREE_ROW_SAMPLES;
    if (!row_written[src.index][blk]) begin
      $error("reference reads row %0d block %0d before it is written", src.index, blk);
      errors++;
      return 0;
    end
    return row_value[src.index][blk][u%TREE_ROW_SAMPLES];
  endfunction

  // Evaluate the plan for one block, expected roots in order
  task automatic reference_block(int blk);
    for (int i = 0; i < plan_len; i++) begin
      int values[TREE_ROW_SAMPLES];
      for (int k = 0; k < TREE_ROW_SAMPLES; k++) begin
        int t;
        int sum;
        int v;
        t = blk * TREE_ROW_SAMPLES + k;
        sum = source_value(plan[i].src_a, t) + source_value(plan[i].src_b, t - int'(plan[i].shift));
        v = plan[i].halve ? ((sum + 1) >>> 1) : sum;
        if (v > 32767) begin
          v = 32767;
          sat_expect++;
        end else if (v < -32768) begin
          v = -32768;
          sat_expect++;
        end
        values[k] = v;
      end
      if (plan[i].root) begin
        foreach (values[k]) root_expect.push_back(values[k]);
      end else begin
        row_value[plan[i].dest_row][blk] = values;
        row_written[plan[i].dest_row][blk] = 1'b1;
      end
    end
  endtask

  // Check a row slot in memory against the reference
  task automatic check_row(int row, int ring, int blk);
    longint beat;
    beat = longint'((BASE + STATE_OFFSET) >> 6) + longint'(8 * (row + (blk % (1 << ring))));
    for (int k = 0; k < TREE_ROW_SAMPLES; k++) begin
      logic [AXI_DATA_W-1:0] word;
      logic signed [15:0] got;
      word = mem_read(beat + k / WORD_SAMPLES);
      got = word[(k%WORD_SAMPLES)*16+:16];
      if (int'(got) != row_value[row][blk][k]) begin
        if (errors < 20) $error("row %0d block %0d sample %0d: %0d, expected %0d", row, blk, k, got, row_value[row][blk][k]);
        errors++;
      end
    end
  endtask

  logic rd_ready_r;
  logic wr_ready_r;
  logic root_ready_r;

  // Random backpressure
  always_ff @(posedge clk) begin
    rd_ready_r   <= ($urandom % 4) != 0;
    wr_ready_r   <= ($urandom % 3) != 0;
    root_ready_r <= ($urandom % 5) != 0;
  end

  assign rd_req_ready = rst_n && rd_ready_r;
  assign wr_req_ready = rst_n && wr_ready_r;

  // Memory behind the read and write clients. A row write at or past
  // refuse_from is refused.
  logic [AXI_ADDR_W-1:0] refuse_from;

  class smoke_hooks extends cor_tb_mem_hooks #(AXI_DATA_W);
    virtual function logic [AXI_DATA_W-1:0] read_beat(longint beat);
      return mem_read(beat);
    endfunction

    virtual function void write_beat(longint beat, logic [AXI_DATA_W-1:0] data);
      mem[beat] = data;
    endfunction

    virtual function bit refuse(cor_mem_req_t req, int tag, bit write);
      return write && req.addr >= refuse_from;
    endfunction
  endclass

  initial begin
    smoke_hooks hooks;
    hooks = new();
    u_mem.hooks = hooks;
  end

  cor_tb_mem_client #(
      .DECIDE_MIN(DECIDE_CLOCKS),
      .DECIDE_MAX(DECIDE_CLOCKS)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .i_latency_min(LATENCY),
      .i_latency_max(LATENCY),
      .i_rd_req_valid(rd_req_valid),
      .i_rd_req_ready(rd_req_ready),
      .i_rd_req(rd_req),
      .o_rd_req_pass(rd_req_pass),
      .o_rd_req_fault(rd_req_fault),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_rd_decision_tag(),
      .o_rd_data_tag(),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_rd_data_valid(rd_data_valid),
      .o_rd_data(rd_data),
      .o_rd_last(rd_last),
      .o_rd_err(rd_err),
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
      .o_errors(mem_errors)
  );

  // Window fetch and buffer: a load fills a half some clocks later
  cor_tree_leaf_load_t half_load[2];
  longint half_ready_at[2];
  logic [1:0] half_pending;
  int load_clocks;

  assign leaf_load_ready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leaf_loaded  <= '0;
      half_pending <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (leaf_release[h]) begin
          if (!leaf_loaded[h]) begin
            $error("release of half %0d that is not loaded", h);
            errors++;
          end
          leaf_loaded[h] <= 1'b0;
        end
        if (half_pending[h] && half_ready_at[h] <= now) begin
          half_pending[h] <= 1'b0;
          leaf_loaded[h]  <= 1'b1;
        end
      end
      if (leaf_load_valid && leaf_load_ready) begin
        if (leaf_loaded[leaf_load.half] || half_pending[leaf_load.half]) begin
          $error("load into half %0d that is in use", leaf_load.half);
          errors++;
        end
        half_load[leaf_load.half] <= leaf_load;
        half_ready_at[leaf_load.half] <= now + load_clocks;
        half_pending[leaf_load.half] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && win_rd_en) begin
      if (!leaf_loaded[win_rd_half]) begin
        $error("window read of half %0d that is not loaded", win_rd_half);
        errors++;
      end
      for (int b = 0; b < WIN_BANKS; b++) begin
        int unit;
        int chan;
        int first;
        unit = int'(win_rd_addr[b][2:0]) * WIN_BANKS + b;
        chan = int'(half_load[win_rd_half].cblock) * BLOCK_CHANS + int'(win_rd_addr[b][5:3]) * 4 + int'(win_rd_lane);
        first = int'(half_load[win_rd_half].block) * TREE_ROW_SAMPLES - 768;
        for (int k = 0; k < TILE_SAMPLES; k++) begin
          int place;
          int u;
          place = unit * TILE_SAMPLES + k;
          u = first + ((place - first) % 1024 + 1024) % 1024;
          win_rd_data[b][k*8+:8] <= (u < 0) ? 8'h5a : 8'(leaf_value(chan, u));
        end
      end
    end
  end

  // Root rows against the reference, with some backpressure
  assign root_ready = rst_n && root_ready_r;

  always_ff @(posedge clk) begin
    if (rst_n && root_valid && root_ready && root.stale) begin
      stale_roots++;
    end else if (rst_n && root_valid && root_ready) begin
      if (kill_seen_r[root.inst]) begin
        $error("root row of instance %0d after its kill not marked stale", root.inst);
        errors++;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        int want;
        logic signed [ACC_W-1:0] got;
        if (root_expect.size() == 0) begin
          $error("root row with no expected sample");
          errors++;
          break;
        end
        want = root_expect.pop_front();
        got = root.sum[l];
        if (int'(got) != want) begin
          if (errors < 20) $error("root trial %0d row %0d lane %0d: %0d, expected %0d", root.trial, root.row, l, got, want);
          errors++;
        end
      end
      roots_seen++;
    end
    if (rst_n && sat_valid) begin
      sat_seen += int'(sat_count);
    end
  end

  // No burst of a killed instance is handed on after the clock of its kill,
  // until a new job of the instance is taken
  logic [NUM_INST-1:0] kill_seen_r;
  int stale_roots;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_seen_r <= '0;
    end else begin
      for (int i = 0; i < NUM_INST; i++) begin
        if (kill[i]) begin
          kill_seen_r[i] <= 1'b1;
        end else if (job_valid && job_ready && int'(job.inst) == i) begin
          kill_seen_r[i] <= 1'b0;
        end
      end
      if (rd_req_valid && rd_req_ready && kill_seen_r[rd_req.owner[INST_W-1:0]]) begin
        $error("read burst of instance %0d after its kill", rd_req.owner);
        errors++;
      end
      if (wr_req_valid && wr_req_ready && kill_seen_r[wr_req.owner[INST_W-1:0]]) begin
        $error("write burst of instance %0d after its kill", wr_req.owner);
        errors++;
      end
      if (leaf_load_valid && leaf_load_ready && kill_seen_r[leaf_load.inst]) begin
        $error("leaf load of instance %0d after its kill", leaf_load.inst);
        errors++;
      end
    end
  end

  // Job ends and faults of the current scenario
  int ends_seen;
  int window_faults;
  int limit_seen;
  int faults_seen;
  cor_tree_plan_fault_t last_fault;

  always_ff @(posedge clk) begin
    if (rst_n && job_end_valid) begin
      ends_seen++;
      if (job_end.limit) limit_seen++;
      $display("job end: instance %0d, %0d clocks, limit %0d", job_end.inst, job_end.clocks, job_end.limit);
    end
    if (rst_n && fault[1]) begin
      window_faults++;
    end
    if (rst_n && plan_fault_valid) begin
      faults_seen++;
      last_fault = plan_fault;
      $display("plan fault: instance %0d, rule %0d, entry %0d", plan_fault.inst, plan_fault.rule, plan_fault.entry);
    end
  end

  // Clock count
  always_ff @(posedge clk) begin
    now <= now + 1;
  end

  // Grant one job and wait for its end
  task automatic run_job(int inst, int blk, int first, int count, int charge);
    int roots;
    int ends_before;
    roots = 0;
    for (int i = first; i < first + count; i++) roots += int'(plan[i].root);
    job = '0;
    job.inst = INST_W'(inst);
    job.block = TREE_BLOCK_W'(blk);
    job.first_entry = ENTRY_IDX_W'(first);
    job.entries = JOB_ENTRIES_W'(count);
    job.roots = JOB_ROOTS_W'(roots);
    job.first_trial = '0;
    job.first_of_block = (first == 0);
    job.last_of_block = (first + count == plan_len);
    job.base = BASE;
    job.plan_addr = BASE + PLAN_OFFSET;
    job.state_addr = BASE + STATE_OFFSET;
    job.chans = CHAN_CNT_W'(CHANS);
    job.ndm = NDM_W'(plan_ndm);
    job.plan_entries = ENTRY_IDX_W'(plan_len);
    job.charge = CHARGE_W'(charge);
    ends_before = ends_seen;
    job_valid <= 1'b1;
    do @(posedge clk); while (!job_ready);
    job_valid <= 1'b0;
    while (ends_seen == ends_before) @(posedge clk);
  endtask

  task automatic wait_quiet();
    repeat (20) @(posedge clk);
    while (write_busy != '0 || root_valid) @(posedge clk);
    repeat (2 * LATENCY) @(posedge clk);
  endtask

  task automatic clear_reference();
    foreach (row_written[r, b]) row_written[r][b] = 1'b0;
    root_expect.delete();
    sat_expect = 0;
    sat_seen = 0;
    roots_seen = 0;
  endtask

  function automatic int nominal(int first, int count, bit first_of_block);
    int n;
    n = first_of_block ? K_BLOCK : 0;
    for (int i = first; i < first + count; i++) n += plan[i].root ? K_ROOT : K_ROW;
    return n;
  endfunction

  // Scenarios
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    now = 0;
    ends_seen = 0;
    limit_seen = 0;
    faults_seen = 0;
    refuse_from = '1;
    job_valid = 1'b0;
    kill = '0;
    rst_n = 1'b0;
    leaf_mode = 0;
    load_clocks = LOAD_CLOCKS;
    stale_roots = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // A small tree over three blocks: leaf pairs, a halved sum, two roots,
    // rows read back across the block boundary
    $display("scenario: small tree, three blocks");
    plan_len = 5;
    plan_ndm = 2;
    plan[0] = make_entry(leaf_src(0), leaf_src(1), 2, 1'b0, 1'b0, 0, 1);
    plan[1] = make_entry(leaf_src(2), leaf_src(3), 0, 1'b1, 1'b0, 4, 0);
    plan[2] = make_entry(row_src(4, 0), row_src(0, 1), 3, 1'b0, 1'b0, 8, 2);
    plan[3] = make_entry(row_src(4, 0), row_src(8, 2), 300, 1'b1, 1'b1, 17, 0);
    plan[4] = make_entry(row_src(0, 1), leaf_src(5), 1, 1'b0, 1'b1, 21, 0);
    write_plan();
    clear_reference();
    for (int blk = 0; blk < 3; blk++) begin
      reference_block(blk);
      run_job(1, blk, 0, 3, nominal(0, 3, 1'b1));
      run_job(1, blk, 3, 2, nominal(3, 2, 1'b0));
      wait_quiet();
      check_row(0, 1, blk);
      check_row(4, 0, blk);
      check_row(8, 2, blk);
    end
    if (roots_seen != 3 * 2 * 4) begin
      $error("%0d root rows, expected %0d", roots_seen, 3 * 2 * 4);
      errors++;
    end
    if (root_expect.size() != 0) begin
      $error("%0d root samples missing", root_expect.size());
      errors++;
    end
    if (limit_seen != 0 || faults_seen != 0) begin
      $error("unexpected time limit or plan fault");
      errors++;
    end

    // A chain of doublings that saturates, each entry reading the row the
    // previous one wrote
    $display("scenario: saturating chain");
    leaf_mode = 1;
    plan_len = 12;
    plan_ndm = 1;
    plan[0] = make_entry(leaf_src(0), leaf_src(0), 0, 1'b0, 1'b0, 0, 0);
    for (int k = 1; k < 11; k++) begin
      plan[k] = make_entry(row_src(k - 1, 0), row_src(k - 1, 0), 0, 1'b0, 1'b0, k, 0);
    end
    plan[11] = make_entry(row_src(10, 0), leaf_src(1), 0, 1'b1, 1'b1, 5, 0);
    write_plan();
    clear_reference();
    reference_block(0);
    run_job(2, 0, 0, 12, nominal(0, 12, 1'b1));
    wait_quiet();
    for (int k = 0; k < 11; k++) check_row(k, 0, 0);
    if (sat_seen != sat_expect || sat_expect == 0) begin
      $error("%0d saturated samples counted, expected %0d", sat_seen, sat_expect);
      errors++;
    end
    if (roots_seen != 4 || root_expect.size() != 0) begin
      $error("chain root rows %0d, samples left %0d", roots_seen, root_expect.size());
      errors++;
    end

    // A leaf channel beyond C in entry 2: rule 1, and no row of that entry
    $display("scenario: plan fault");
    leaf_mode = 0;
    faults_seen = 0;
    plan_len = 4;
    plan_ndm = 1;
    plan[0] = make_entry(leaf_src(0), leaf_src(1), 0, 1'b0, 1'b0, 30, 0);
    plan[1] = make_entry(leaf_src(2), leaf_src(3), 0, 1'b0, 1'b0, 31, 0);
    plan[2] = make_entry(leaf_src(CHANS), leaf_src(3), 0, 1'b0, 1'b0, 32, 0);
    plan[3] = make_entry(row_src(30, 0), row_src(31, 0), 0, 1'b0, 1'b1, 0, 0);
    write_plan();
    clear_reference();
    run_job(3, 0, 0, 4, nominal(0, 4, 1'b1));
    kill[3] <= 1'b1;
    wait_quiet();
    kill[3] <= 1'b0;
    if (faults_seen != 1 || last_fault.rule != PLAN_LEAF_CHAN || last_fault.entry != 2 || last_fault.inst != 3) begin
      $error("plan fault %0d seen, rule %0d entry %0d", faults_seen, last_fault.rule, last_fault.entry);
      errors++;
    end
    if (mem.exists(longint'((BASE + STATE_OFFSET) >> 6) + 8 * 32)) begin
      $error("the faulting entry wrote its row");
      errors++;
    end
    if (roots_seen != 0) begin
      $error("root rows after a plan fault");
      errors++;
    end

    // A job held past four K_block by a slow leaf load: rule 6 at that
    // floor, although four times its charge of 10 clocks is far less
    $display("scenario: time limit");
    faults_seen = 0;
    limit_seen = 0;
    plan[2] = make_entry(leaf_src(4), leaf_src(3), 0, 1'b0, 1'b0, 32, 0);
    write_plan();
    load_clocks = TIME_LIMIT_FACTOR * K_BLOCK + 2000;
    run_job(0, 0, 0, 4, 10);
    kill[0] <= 1'b1;
    if (job_end.clocks != (CHARGE_W + 2)'(TIME_LIMIT_FACTOR * K_BLOCK)) begin
      $error("time limit after %0d clocks, expected %0d", job_end.clocks, TIME_LIMIT_FACTOR * K_BLOCK);
      errors++;
    end
    while (half_pending != '0 || leaf_loaded != '0) @(posedge clk);
    wait_quiet();
    kill[0] <= 1'b0;
    load_clocks = LOAD_CLOCKS;
    if (limit_seen != 1 || faults_seen != 1 || last_fault.rule != PLAN_TIME || last_fault.entry != 0) begin
      $error("time limit: %0d limits, %0d faults, rule %0d", limit_seen, faults_seen, last_fault.rule);
      errors++;
    end

    // A restart while row writes are in flight: no burst of the instance
    // after the kill, rows leave stale, the table empties, and the block
    // then runs again in full
    $display("scenario: restart with writes in flight");
    plan[0] = make_entry(leaf_src(0), leaf_src(1), 2, 1'b0, 1'b0, 0, 1);
    plan[1] = make_entry(leaf_src(2), leaf_src(3), 0, 1'b1, 1'b0, 4, 0);
    plan[2] = make_entry(row_src(4, 0), row_src(0, 1), 3, 1'b0, 1'b0, 8, 2);
    plan[3] = make_entry(row_src(4, 0), row_src(8, 2), 300, 1'b1, 1'b1, 17, 0);
    plan[4] = make_entry(row_src(0, 1), leaf_src(5), 1, 1'b0, 1'b1, 21, 0);
    plan_len = 5;
    plan_ndm = 2;
    write_plan();
    clear_reference();
    faults_seen = 0;
    stale_roots = 0;
    fork
      run_job(2, 0, 0, 5, nominal(0, 5, 1'b1));
      begin
        do @(posedge clk); while (!(wr_req_valid && wr_req_ready && int'(wr_req.owner) == 2));
        kill[2] <= 1'b1;
        @(posedge clk);
        kill[2] <= 1'b0;
      end
    join
    wait_quiet();
    if (write_busy != '0 || !idle) begin
      $error("restart: writes busy %b, idle %0d", write_busy, idle);
      errors++;
    end
    clear_reference();
    reference_block(0);
    run_job(2, 0, 0, 5, nominal(0, 5, 1'b1));
    wait_quiet();
    check_row(0, 1, 0);
    check_row(4, 0, 0);
    check_row(8, 2, 0);
    if (roots_seen != 2 * 4 || root_expect.size() != 0 || faults_seen != 0) begin
      $error("after the restart: %0d root rows, %0d samples left, %0d faults", roots_seen, root_expect.size(),
             faults_seen);
      errors++;
    end
    $display("restart: %0d stale root rows", stale_roots);

    // A row write outside the window is refused: the instance faults and its
    // table entry goes, so the next run of the plan is not held
    $display("scenario: refused row write");
    plan_len = 5;
    plan_ndm = 2;
    leaf_mode = 0;
    plan[0] = make_entry(leaf_src(0), leaf_src(1), 2, 1'b0, 1'b0, 0, 1);
    plan[1] = make_entry(leaf_src(2), leaf_src(3), 0, 1'b1, 1'b0, 4, 0);
    plan[2] = make_entry(row_src(4, 0), row_src(0, 1), 3, 1'b0, 1'b0, 8, 2);
    plan[3] = make_entry(row_src(4, 0), row_src(8, 2), 300, 1'b1, 1'b1, 17, 0);
    plan[4] = make_entry(row_src(0, 1), leaf_src(5), 1, 1'b0, 1'b1, 21, 0);
    write_plan();
    refuse_from = BASE + STATE_OFFSET + 4 * ROW_SLOT_BYTES;
    faults_seen = 0;
    window_faults = 0;
    run_job(1, 0, 0, 3, nominal(0, 3, 1'b1));
    kill[1] <= 1'b1;
    wait_quiet();
    kill[1] <= 1'b0;
    if (window_faults == 0) begin
      $error("no fault for a refused row write");
      errors++;
    end
    if (write_busy != '0) begin
      $error("row writes still unanswered after a refusal");
      errors++;
    end
    refuse_from = '1;
    clear_reference();
    for (int blk = 0; blk < 2; blk++) begin
      reference_block(blk);
      run_job(1, blk, 0, 5, nominal(0, 5, 1'b1));
      wait_quiet();
    end
    if (roots_seen != 2 * 2 * 4 || root_expect.size() != 0) begin
      $error("after the refusal: %0d root rows, %0d samples left", roots_seen, root_expect.size());
      errors++;
    end

    errors += mem_errors;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

  // Watchdog
  always_ff @(posedge clk) begin
    if (now > max_cycles) begin
      $display("TEST FAILED watchdog at %0d cycles", now);
      $finish;
    end
  end

endmodule
