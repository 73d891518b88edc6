// Tree executor testbench

module tb_tree_exec;
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
  import cor_tree_pkg::*;
  import cor_tb_pkg::*;
  import cor_tb_mem_pkg::*;

  localparam int MAX_PLANS = 16;
  localparam int MAX_STREAMS = 32;
  localparam int MAX_PLAN_JOBS = 256;
  localparam int LEAF_WORDS = 32768;
  localparam int SK_WINDOW_WORDS = 16;
  localparam int IDLE_LIMIT = 40000;
  localparam int LEAF_KILL_GRACE = 8;
  localparam int SETTLE_CLOCKS = 16;
  localparam int FAULT_REPORT_CLOCKS = 64;
  localparam int HALF_FREE = 0;
  localparam int HALF_LOADING = 1;
  localparam int HALF_LOADED = 2;
  localparam int ST_IDLE = 0;
  localparam int ST_WAIT = 1;
  localparam int ST_RUN = 2;
  localparam int ST_CUT = 3;
  localparam int ST_DONE = 4;

  logic clk = 1'b0;
  logic rst_n;

  logic job_valid;
  logic job_ready;
  cor_tree_job_t job;
  logic job_end_valid;
  cor_tree_job_end_t job_end;
  logic [NUM_INST-1:0] kill;
  logic [NUM_INST-1:0] write_busy;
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
  logic wr_pull;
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
  cor_tree_root_t root_row;
  logic [NUM_LANES*ACC_W-1:0] root_sums;

  cor_dedisp_tree dut (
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
      .o_root(root_row)
  );
  always #1 clk = !clk;

  // The memory manager pulls a write beat only while the client offers one
  assign wr_data_ready = wr_pull && wr_data_valid;

  // Lane sums are the last field of a root row
  assign root_sums = root_row[NUM_LANES*ACC_W-1:0];

  // Scenario
  string outdir;
  int max_cycles;
  int rd_lat_min;
  int rd_lat_max;
  int wr_lat_min;
  int wr_lat_max;
  int rd_ready_pct;
  int wr_ready_pct;
  int wdata_ready_pct;
  int rd_beat_pct;
  int root_ready_pct;
  int leaf_ready_pct;
  int fetch_min;
  int fetch_max;
  int kill_min;
  int kill_max;
  int reset_grant;
  int reset_offset;
  int reset_len;
  int rate_mode;
  int num_plans;
  int num_streams;
  int num_mem_lines;
  int leaf_base[NUM_INST];
  int leaf_len[NUM_INST];
  int leaf_chans[NUM_INST];
  int plan_chans[MAX_PLANS];
  int plan_ndm[MAX_PLANS];
  int plan_count[MAX_PLANS];
  int plan_jobs[MAX_PLANS];
  int plan_slots[MAX_PLANS];
  int job_first[MAX_PLANS][MAX_PLAN_JOBS];
  int job_count[MAX_PLANS][MAX_PLAN_JOBS];
  int job_roots[MAX_PLANS][MAX_PLAN_JOBS];
  int job_trial[MAX_PLANS][MAX_PLAN_JOBS];
  int job_nominal[MAX_PLANS][MAX_PLAN_JOBS];
  int st_inst[MAX_STREAMS];
  int st_plan[MAX_STREAMS];
  int st_blocks[MAX_STREAMS];
  longint st_base[MAX_STREAMS];
  longint st_plan_addr[MAX_STREAMS];
  longint st_state_addr[MAX_STREAMS];
  longint st_window[MAX_STREAMS];
  int st_sk[MAX_STREAMS];
  int st_kill_job[MAX_STREAMS];
  int st_kill_offset[MAX_STREAMS];
  int st_start_delay[MAX_STREAMS];
  int st_after_reset[MAX_STREAMS];
  int st_charge_job[MAX_STREAMS];
  int st_charge_value[MAX_STREAMS];
  int st_err_job[MAX_STREAMS];
  int st_werr_job[MAX_STREAMS];
  int st_kill_leaf[MAX_STREAMS];
  logic [AXI_DATA_W-1:0] leaf_words[LEAF_WORDS];
  logic [1023:0] sk_words[NUM_INST*SK_WINDOW_WORDS];

  // Run state
  cor_tb_rng rng;
  longint cycle = 0;
  int errors = 0;
  int log_file;
  logic [AXI_DATA_W-1:0] mem[longint];
  logic [UNIT_BITS-1:0] win_mem[2][WIN_BANKS][64][4];
  int half_state[2];
  cor_tree_leaf_load_t half_load[2];

  // Streams and the scheduler's view of them
  int st_state[MAX_STREAMS];
  int st_block[MAX_STREAMS];
  int st_job[MAX_STREAMS];
  int st_granted[MAX_STREAMS];
  longint st_start_at[MAX_STREAMS];
  longint st_kill_at[MAX_STREAMS];
  longint st_err_at[MAX_STREAMS];
  longint st_werr_at[MAX_STREAMS];
  int inst_stream[NUM_INST];
  int last_stream[NUM_INST];
  int inst_pending[NUM_INST];
  longint inst_kill_due[NUM_INST];
  longint inst_kill_edge[NUM_INST];
  longint inst_last_end[NUM_INST];
  longint inst_fault_event[NUM_INST];
  bit inst_fault_seen[NUM_INST];
  int inst_outstanding[NUM_INST];
  int rr_next;
  int kill_latency;
  int grants_total;
  longint reset_at;
  int reset_left;
  bit reset_done;
  longint last_progress;
  bit job_is_fresh;
  int job_stream;
  int job_index;
  int job_block;

  // Jobs granted and not yet ended, per instance
  int gq_stream[NUM_INST][$];
  int gq_block[NUM_INST][$];
  int gq_job[NUM_INST][$];
  longint gq_cycle[NUM_INST][$];
  int gq_charge[NUM_INST][$];

  // Requests held valid at a kill, which may still be taken
  bit leaf_held[NUM_INST];

  // Leaf load left waiting at the last edge, and a kill that keeps it waiting
  bit leaf_was_waiting;
  int leaf_wait_inst;
  bit leaf_hold;

  // Memory client, with the window decision of the bursts taken in this
  // clock. Row writes are tagged with their index, reads with their owner.
  typedef struct packed {
    longint addr;
    int len;
    int inst;
    int stream;
    int idx;
  } wr_burst_t;
  cor_tb_mem_model #(AXI_DATA_W) client;
  bit rd_take_pass;
  bit wr_take_pass;
  int wr_idx;
  wr_burst_t open_writes[$];
  logic [AXI_DATA_W-1:0] wr_landed[$];

  // Window fetch: loads in order, each after its delay
  longint fetch_due[$];
  cor_tree_leaf_load_t fetch_q[$];
  longint fetch_last;

  function automatic logic [AXI_DATA_W-1:0] garbage(longint unsigned beat);
    logic [AXI_DATA_W-1:0] word;
    for (int k = 0; k < 16; k = k + 1) begin
      logic [31:0] x;
      x = (32'(beat) * 32'h9E3779B1) ^ 32'(beat >> 32) ^ (32'(k) * 32'h85EBCA77);
      x = x ^ (x >> 15);
      x = x * 32'h2C1B3C6D;
      x = x ^ (x >> 12);
      x = x * 32'h297A2D39;
      x = x ^ (x >> 15);
      word[32*k+:32] = x;
    end
    return word;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] mem_read(longint beat);
    if (mem.exists(beat)) return mem[beat];
    return garbage(beat);
  endfunction

  function automatic void fail(string text);
    if (errors < 40) $display("tb_tree_exec: error at cycle %0d: %s", cycle, text);
    $fdisplay(log_file, "! %0d %s", cycle, text);
    errors++;
  endfunction

  function automatic int open_write(int idx);
    foreach (open_writes[k]) begin
      if (open_writes[k].idx == idx) return k;
    end
    return -1;
  endfunction

  // Memory, window decisions and error responses of the memory client.
  // A read error goes to the first beat 20 clocks or more after the chosen
  // grant, and a write error to the first response, and the write's data
  // lands all the same.
  class exec_hooks extends cor_tb_mem_hooks #(AXI_DATA_W);
    virtual function logic [AXI_DATA_W-1:0] read_beat(longint beat);
      return mem_read(beat);
    endfunction

    virtual function void write_beat(longint beat, logic [AXI_DATA_W-1:0] data);
      mem[beat] = data;
      wr_landed.push_back(data);
    endfunction

    virtual function int tag(cor_mem_req_t req, bit write);
      return write ? wr_idx - 1 : int'(req.owner);
    endfunction

    virtual function bit refuse(cor_mem_req_t req, int tag, bit write);
      return write ? !wr_take_pass : !rd_take_pass;
    endfunction

    virtual function bit read_error(cor_mem_req_t req, int tag);
      int inst;
      int s;
      inst = tag;
      s = inst_stream[inst];
      if (s >= 0 && st_err_at[s] >= 0 && cycle >= st_err_at[s] && st_state[s] == ST_RUN) begin
        st_err_at[s] = -1;
        inst_fault_event[inst] = cycle;
        $display("tb_tree_exec: read error for instance %0d at cycle %0d", inst, cycle);
        $fdisplay(log_file, "e %0d %0d", cycle, inst);
        schedule_kill(inst, "read error");
        return 1'b1;
      end
      return 1'b0;
    endfunction

    virtual function bit write_error(cor_mem_req_t req, int tag);
      wr_burst_t burst;
      burst = open_writes[open_write(tag)];
      if (burst.stream >= 0 && st_werr_at[burst.stream] >= 0 && cycle >= st_werr_at[burst.stream] &&
          st_state[burst.stream] == ST_RUN) begin
        st_werr_at[burst.stream] = -1;
        inst_fault_event[burst.inst] = cycle;
        $display("tb_tree_exec: write error for instance %0d at cycle %0d", burst.inst, cycle);
        schedule_kill(burst.inst, "write error");
        return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // Scenario files
  function automatic void read_config();
    int file;
    int fields;
    string path;
    path = {outdir, "/config.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    fields = $fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        rd_lat_min,
        rd_lat_max,
        wr_lat_min,
        wr_lat_max,
        rd_ready_pct,
        wr_ready_pct,
        wdata_ready_pct,
        rd_beat_pct,
        root_ready_pct,
        leaf_ready_pct,
        fetch_min,
        fetch_max,
        kill_min,
        kill_max,
        reset_grant,
        reset_offset,
        reset_len,
        rate_mode
    );
    if (fields != 18) $fatal(1, "bad config header");
    fields = $fscanf(file, "%d %d %d", num_plans, num_streams, num_mem_lines);
    if (fields != 3 || num_plans > MAX_PLANS || num_streams > MAX_STREAMS)
      $fatal(1, "bad plan and stream counts");
    for (int i = 0; i < NUM_INST; i = i + 1) begin
      fields = $fscanf(file, "%d %d %d", leaf_base[i], leaf_len[i], leaf_chans[i]);
      if (fields != 3) $fatal(1, "bad leaf line");
    end
    for (int p = 0; p < num_plans; p = p + 1) begin
      fields = $fscanf(
          file,
          "%d %d %d %d %d",
          plan_chans[p],
          plan_ndm[p],
          plan_count[p],
          plan_jobs[p],
          plan_slots[p]
      );
      if (fields != 5 || plan_jobs[p] > MAX_PLAN_JOBS) $fatal(1, "bad plan line %0d", p);
      for (int j = 0; j < plan_jobs[p]; j = j + 1) begin
        fields = $fscanf(
            file,
            "%d %d %d %d %d",
            job_first[p][j],
            job_count[p][j],
            job_roots[p][j],
            job_trial[p][j],
            job_nominal[p][j]
        );
        if (fields != 5) $fatal(1, "bad job line");
      end
    end
    for (int s = 0; s < num_streams; s = s + 1) begin
      fields = $fscanf(
          file,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          st_inst[s],
          st_plan[s],
          st_blocks[s],
          st_base[s],
          st_plan_addr[s],
          st_state_addr[s],
          st_window[s],
          st_sk[s],
          st_kill_job[s],
          st_kill_offset[s],
          st_start_delay[s],
          st_after_reset[s],
          st_charge_job[s],
          st_charge_value[s],
          st_err_job[s],
          st_werr_job[s],
          st_kill_leaf[s]
      );
      if (fields != 17) $fatal(1, "bad stream line %0d", s);
    end
    $fclose(file);

    // Plan images
    path = {outdir, "/mem.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    for (int n = 0; n < num_mem_lines; n = n + 1) begin
      longint beat;
      logic [AXI_DATA_W-1:0] data;
      fields = $fscanf(file, "%h %h", beat, data);
      if (fields != 2) $fatal(1, "bad memory line %0d", n);
      mem[beat] = data;
    end
    $fclose(file);
  endfunction

  initial begin
    outdir = plusarg_outdir();
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    rng = new(plusarg_seed(32'h7EEE));
    read_config();
    begin
      exec_hooks hooks;
      hooks = new();
      client = new(rng);
      client.hooks = hooks;
      client.data_first = 1'b1;
      client.rd_latency_min = rd_lat_min;
      client.rd_latency_max = rd_lat_max;
      client.wr_latency_min = wr_lat_min;
      client.wr_latency_max = wr_lat_max;
      client.beat_percent = rd_beat_pct;
    end
    $readmemh({outdir, "/leaf.hex"}, leaf_words);
    $readmemh({outdir, "/sk.hex"}, sk_words);
    log_file = $fopen({outdir, "/log.txt"}, "w");
    $display(
        "tb_tree_exec: %0d plans, %0d streams, read latency %0d to %0d, write latency %0d to %0d",
        num_plans, num_streams, rd_lat_min, rd_lat_max, wr_lat_min, wr_lat_max);
  end

  // Fill a window buffer half as the window fetch places a channel block
  function automatic void fill_half(int half, cor_tree_leaf_load_t load);
    int inst;
    int chans;
    inst  = int'(load.inst);
    chans = int'(load.chans);
    for (int cc = 0; cc < BLOCK_CHANS; cc = cc + 1) begin
      int c;
      c = BLOCK_CHANS * int'(load.cblock) + cc;
      for (int k = 0; k < 64; k = k + 1) begin
        longint tile;
        longint first;
        logic [UNIT_BITS-1:0] unit;
        int place;
        tile  = 16 * longint'(load.block) - 48 + k;
        first = 16 * tile;
        if (c >= chans || c >= leaf_chans[inst] || first < 0 || first + 16 > leaf_len[inst]) begin
          logic [AXI_DATA_W-1:0] noise;
          noise = garbage(64'h1_0000_0000_0000 + (longint'(inst) << 40) + (longint'(c) << 24) +
                          (tile & 24'hFFFFFF));
          unit = noise[UNIT_BITS-1:0];
        end else if (sk_words[inst*SK_WINDOW_WORDS+int'(first>>(8+int'(load.sk_code)))][c]) begin
          unit = '0;
        end else begin
          unit = leaf_words[leaf_base[inst]+c*(leaf_len[inst]/64)+int'(first/64)][UNIT_BITS*int'((first%64)/16)+:UNIT_BITS];
        end
        place = int'(tile & 63);
        win_mem[half][place%8][8*(cc/4)+place/8][cc%4] = unit;
      end
    end
  endfunction

  // Read and write bursts must lie in the stream's plan or state area
  function automatic int stream_of(int inst);
    return inst_stream[inst];
  endfunction

  function automatic bit in_area(int s, longint addr, longint bytes);
    longint plan_end;
    longint state_end;
    plan_end  = st_plan_addr[s] + 16 * longint'(plan_count[st_plan[s]]);
    state_end = st_state_addr[s] + 512 * longint'(plan_slots[st_plan[s]]);
    if (addr >= (st_plan_addr[s] & ~longint'(63)) && addr + bytes <= ((plan_end + 63) & ~longint'(63)))
      return 1;
    if (addr >= st_state_addr[s] && addr + bytes <= state_end) return 1;
    return 0;
  endfunction

  function automatic bit live(int inst);
    int s;
    s = inst_stream[inst];
    return s >= 0 && st_state[s] == ST_RUN && inst_kill_due[inst] < 0;
  endfunction

  function automatic bit in_window(int s, longint addr, longint bytes);
    return addr >= st_base[s] && addr + bytes <= st_base[s] + st_window[s];
  endfunction

  // Job of a stream as the scheduler grants it
  function automatic cor_tree_job_t make_job(int s, int block, int index);
    cor_tree_job_t value;
    int p;
    p = st_plan[s];
    value = '0;
    value.inst = INST_W'(st_inst[s]);
    value.block = TREE_BLOCK_W'(block);
    value.first_entry = ENTRY_IDX_W'(job_first[p][index]);
    value.entries = JOB_ENTRIES_W'(job_count[p][index]);
    value.roots = JOB_ROOTS_W'(job_roots[p][index]);
    value.first_trial = DM_W'(job_trial[p][index]);
    value.first_of_block = (index == 0);
    value.last_of_block = (index == plan_jobs[p] - 1);
    value.base = AXI_ADDR_W'(st_base[s]);
    value.plan_addr = AXI_ADDR_W'(st_plan_addr[s]);
    value.state_addr = AXI_ADDR_W'(st_state_addr[s]);
    value.chans = CHAN_CNT_W'(plan_chans[p]);
    value.ndm = NDM_W'(plan_ndm[p]);
    value.plan_entries = ENTRY_IDX_W'(plan_count[p]);
    value.sk_code = 2'(st_sk[s]);
    value.charge = CHARGE_W'(job_nominal[p][index]);
    if (st_charge_job[s] == st_granted[s] + 1) value.charge = CHARGE_W'(st_charge_value[s]);
    return value;
  endfunction

  // Next stream of an instance that has not started
  function automatic int next_stream(int inst, int after_reset);
    for (int s = 0; s < num_streams; s = s + 1) begin
      if (st_inst[s] == inst && st_state[s] == ST_IDLE && st_after_reset[s] == after_reset)
        return s;
    end
    return -1;
  endfunction

  task automatic start_next(int inst, int after_reset, longint delay);
    int s;
    s = next_stream(inst, after_reset);
    inst_stream[inst] = s;
    if (s >= 0) begin
      st_state[s] = ST_WAIT;
      st_start_at[s] = cycle + delay + st_start_delay[s];
    end
  endtask

  // Kill an instance as the register block does at a fault, stop or restart
  task automatic kill_now(int inst, string why);
    int s;
    s = inst_stream[inst];
    kill[inst] <= 1'b1;
    inst_kill_edge[inst] = cycle + 1;
    if (s >= 0 && st_state[s] == ST_RUN) begin
      st_state[s] = ST_CUT;
      $fdisplay(log_file, "K %0d %0d %0d %s", cycle + 1, inst, s, why);
      $display("tb_tree_exec: kill of instance %0d (stream %0d, %s) at cycle %0d", inst, s, why,
               cycle + 1);
    end
    inst_pending[inst]  = 0;
    inst_kill_due[inst] = -1;
    if (job_valid && int'(job.inst) == inst) job_valid <= 1'b0;
  endtask

  function automatic void schedule_kill(int inst, string why);
    int s;
    s = inst_stream[inst];
    if (s >= 0 && st_state[s] == ST_RUN && st_granted[s] > 0 && inst_kill_due[inst] < 0) begin
      inst_kill_due[inst] = cycle + longint'(rng.range(kill_min, kill_max)) - 1;
      $fdisplay(log_file, "k %0d %0d %s", cycle, inst, why);
    end
  endfunction

  task automatic clear_models();
    if (client != null) client.clear();
    open_writes.delete();
    wr_landed.delete();
    fetch_due.delete();
    fetch_q.delete();
    fetch_last = 0;
    leaf_was_waiting = 0;
    for (int h = 0; h < 2; h = h + 1) half_state[h] = HALF_FREE;
    for (int i = 0; i < NUM_INST; i = i + 1) begin
      inst_outstanding[i] = 0;
      gq_stream[i].delete();
      gq_block[i].delete();
      gq_job[i].delete();
      gq_cycle[i].delete();
      gq_charge[i].delete();
      inst_pending[i]  = 0;
      inst_kill_due[i] = -1;
    end
  endtask

  // Pick the next job in round-robin order and present it
  task automatic present_job();
    for (int n = 0; n < NUM_INST; n = n + 1) begin
      int inst;
      int s;
      inst = (rr_next + n) % NUM_INST;
      s = inst_stream[inst];
      if (s < 0 || st_state[s] != ST_RUN) continue;
      if (st_block[s] >= st_blocks[s]) continue;
      if (st_job[s] == 0 && inst_pending[inst] > 0) continue;
      job <= make_job(s, st_block[s], st_job[s]);
      job_valid <= 1'b1;
      job_stream = s;
      job_index  = st_job[s];
      job_block  = st_block[s];
      return;
    end
    job_valid <= 1'b0;
  endtask

  // One clock of every model, sampling the outputs before the edge
  initial begin
    rst_n = 1'b0;
    job_valid = 1'b0;
    job = '0;
    kill = '0;
    rd_req_ready = 1'b0;
    rd_data_valid = 1'b0;
    rd_data = '0;
    rd_last = 1'b0;
    rd_err = 1'b0;
    rd_req_fault = 1'b0;
    rd_req_pass = 1'b0;
    wr_req_ready = 1'b0;
    wr_pull = 1'b0;
    wr_resp_valid = 1'b0;
    wr_resp_err = 1'b0;
    wr_req_fault = 1'b0;
    wr_req_pass = 1'b0;
    leaf_load_ready = 1'b0;
    leaf_loaded = '0;
    win_rd_data = '0;
    root_ready = 1'b0;
    rr_next = 0;
    kill_latency = 0;
    grants_total = 0;
    reset_at = -1;
    reset_left = 0;
    reset_done = 0;
    job_stream = -1;
    leaf_wait_inst = 0;
    leaf_hold = 0;
    for (int s = 0; s < MAX_STREAMS; s = s + 1) begin
      st_state[s] = ST_IDLE;
      st_block[s] = 0;
      st_job[s] = 0;
      st_granted[s] = 0;
      st_kill_at[s] = -1;
      st_err_at[s] = -1;
      st_werr_at[s] = -1;
    end
    for (int i = 0; i < NUM_INST; i = i + 1) begin
      inst_stream[i] = -1;
      last_stream[i] = -1;
      inst_kill_edge[i] = -1;
      inst_last_end[i] = 0;
      inst_fault_event[i] = -1;
      inst_fault_seen[i] = 0;
      leaf_held[i] = 0;
    end
    wr_idx = 0;
    clear_models();
    repeat (2) @(posedge clk);
    for (int i = 0; i < NUM_INST; i = i + 1) start_next(i, 0, 0);
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    last_progress = cycle;
    forever begin
      @(posedge clk);
      step();
    end
  end

  task automatic step();
    bit granted;
    cycle++;
    kill <= '0;
    // Loaded stays high from the end of a half's load until its release
    leaf_loaded <= {
      half_state[1] == HALF_LOADED && !leaf_release[1],
      half_state[0] == HALF_LOADED && !leaf_release[0]
    };
    rd_req_fault <= 1'b0;
    rd_req_pass <= 1'b0;
    rd_data_valid <= 1'b0;
    rd_last <= 1'b0;
    rd_err <= 1'b0;
    wr_req_fault <= 1'b0;
    wr_req_pass <= 1'b0;
    wr_resp_valid <= 1'b0;

    // Reset in mid-traffic, with a job presented in the first clock after it
    if (reset_left > 0) begin
      reset_left--;
      clear_models();
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        for (int i = 0; i < NUM_INST; i = i + 1) start_next(i, 1, 0);
        for (int i = 0; i < NUM_INST; i = i + 1) begin
          if (inst_stream[i] >= 0) st_start_at[inst_stream[i]] = cycle;
        end
        for (int s = 0; s < num_streams; s = s + 1) begin
          if (st_state[s] == ST_WAIT && st_start_at[s] <= cycle) begin
            st_state[s] = ST_RUN;
            $fdisplay(log_file, "T %0d %0d %0d", cycle + 1, st_inst[s], s);
          end
        end
        present_job();
        $display("tb_tree_exec: reset ends, a job is presented in the first clock after it");
      end else begin
        job_valid <= 1'b0;
      end
      return;
    end
    if (reset_at >= 0 && cycle == reset_at) begin
      $display("tb_tree_exec: reset at cycle %0d", cycle);
      $fdisplay(log_file, "X %0d", cycle + 1);
      rst_n <= 1'b0;
      reset_left = reset_len;
      reset_done = 1;
      reset_at   = -1;
      for (int s = 0; s < num_streams; s = s + 1) begin
        if (st_state[s] == ST_RUN || st_state[s] == ST_WAIT) st_state[s] = ST_CUT;
      end
      for (int i = 0; i < NUM_INST; i = i + 1) inst_stream[i] = -1;
      job_valid <= 1'b0;
      clear_models();
      return;
    end
    if (!rst_n) return;

    // Log a leaf load that was withdrawn instead of taken
    if (leaf_was_waiting && !leaf_load_valid) begin
      $fdisplay(log_file, "V %0d %0d", cycle - 1, leaf_wait_inst);
      $display("tb_tree_exec: leaf load of instance %0d withdrawn at cycle %0d", leaf_wait_inst,
               cycle - 1);
    end
    leaf_was_waiting = leaf_load_valid && !leaf_load_ready;
    leaf_wait_inst = int'(leaf_load.inst);
    leaf_hold = 0;

    // Outputs of the previous clock
    check_kill_window();
    memory_read();
    memory_write();
    memory_clock();
    window_fetch();
    sink_root();
    watch_results();

    // Write busy while a row write of the instance is unanswered
    for (int i = 0; i < NUM_INST; i = i + 1) begin
      if (inst_outstanding[i] > 0 && !write_busy[i]) begin
        fail($sformatf(
             "instance %0d has %0d row writes unanswered but write busy is low",
             i,
             inst_outstanding[i]
             ));
      end
    end

    // Granted job
    granted = job_valid && job_ready;
    if (granted) begin
      int s;
      int inst;
      s = job_stream;
      inst = st_inst[s];
      if (int'(job.inst) != inst) fail("granted job is not the presented stream's");
      $fdisplay(log_file, "G %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, s, inst, job_block,
                job_index, job.first_entry, job.entries, job.roots, job.charge);
      // Forget jobs of the instance's last stream that never ended
      if (st_granted[s] == 0) begin
        gq_stream[inst].delete();
        gq_block[inst].delete();
        gq_job[inst].delete();
        gq_cycle[inst].delete();
        gq_charge[inst].delete();
      end
      gq_stream[inst].push_back(s);
      gq_block[inst].push_back(job_block);
      gq_job[inst].push_back(job_index);
      gq_cycle[inst].push_back(cycle);
      gq_charge[inst].push_back(int'(job.charge));
      inst_pending[inst] = inst_pending[inst] + 1;
      if (st_granted[s] == 0) inst_fault_seen[inst] = 0;
      last_stream[inst] = s;
      st_granted[s] = st_granted[s] + 1;
      st_job[s] = st_job[s] + 1;
      if (st_job[s] == plan_jobs[st_plan[s]]) begin
        st_job[s]   = 0;
        st_block[s] = st_block[s] + 1;
      end
      grants_total++;
      rr_next = (inst + 1) % NUM_INST;
      if (st_kill_job[s] == st_granted[s]) st_kill_at[s] = cycle + st_kill_offset[s];
      if (st_err_job[s] == st_granted[s]) st_err_at[s] = cycle + 20;
      if (st_werr_job[s] == st_granted[s]) st_werr_at[s] = cycle + 20;
      if (reset_grant > 0 && grants_total == reset_grant && !reset_done)
        reset_at = cycle + reset_offset;
      last_progress = cycle;
    end

    // Kills that are due, planned or after a fault. A kill at a waiting leaf
    // load holds the load's ready low in the clock of the kill.
    for (int i = 0; i < NUM_INST; i = i + 1) begin
      int s;
      s = inst_stream[i];
      if (s >= 0 && st_state[s] == ST_RUN && st_kill_at[s] >= 0 && cycle >= st_kill_at[s] &&
          (st_kill_leaf[s] == 0 || leaf_was_waiting && leaf_wait_inst == i)) begin
        st_kill_at[s] = -1;
        if (st_kill_leaf[s] != 0) begin
          leaf_hold = 1;
          kill_now(i, "leaf-wait");
        end else begin
          kill_now(i, "planned");
        end
      end else if (inst_kill_due[i] >= 0 && cycle >= inst_kill_due[i]) begin
        kill_now(i, "fault");
      end
    end

    // Stream starts, ends and the next stream of an instance
    for (int i = 0; i < NUM_INST; i = i + 1) begin
      int s;
      s = inst_stream[i];
      if (s < 0) continue;
      if (st_state[s] == ST_WAIT && cycle >= st_start_at[s]) begin
        st_state[s] = ST_RUN;
        $fdisplay(log_file, "T %0d %0d %0d", cycle, i, s);
      end
      if (st_state[s] == ST_RUN && st_block[s] >= st_blocks[s] && inst_pending[i] == 0 &&
          cycle > inst_last_end[i] + SETTLE_CLOCKS && inst_kill_due[i] < 0) begin
        st_state[s] = ST_DONE;
        $fdisplay(log_file, "D %0d %0d %0d", cycle, i, s);
      end
      if ((st_state[s] == ST_CUT || st_state[s] == ST_DONE) && cycle > inst_kill_edge[i] &&
          !write_busy[i] && inst_outstanding[i] == 0) begin
        start_next(i, st_after_reset[s], 1);
      end
    end

    // Present the next job once the last one was taken or withdrawn
    if (!job_valid || granted || (job_stream >= 0 && st_state[job_stream] != ST_RUN)) begin
      present_job();
    end

    // Random readiness for the next clock
    rd_req_ready <= rng.chance(rd_ready_pct);
    wr_req_ready <= rng.chance(wr_ready_pct);
    leaf_load_ready <= rng.chance(leaf_ready_pct) && !leaf_hold;
    root_ready <= rng.chance(root_ready_pct);
    wr_pull <= client.owed() != 0 || wr_req_valid && wr_req_ready ? rng.chance(wdata_ready_pct) : 1'b0;
  endtask

  // New requests of a killed instance before its next stream starts
  task automatic check_kill_window();
    for (int i = 0; i < NUM_INST; i = i + 1) begin
      int s;
      s = inst_stream[i];
      if (inst_kill_edge[i] < 0 || cycle < inst_kill_edge[i]) continue;
      if (s >= 0 && st_state[s] == ST_RUN) continue;

      if ((rd_req_valid && rd_req_ready && int'(rd_req.owner) == i) ||
          (wr_req_valid && wr_req_ready && int'(wr_req.owner) == i) ||
          (leaf_load_valid && leaf_load_ready && int'(leaf_load.inst) == i)) begin
        if (cycle - inst_kill_edge[i] > kill_latency)
          kill_latency = int'(cycle - inst_kill_edge[i]);
      end
      // No read or write burst of the instance is taken after the kill's clock
      if (cycle > inst_kill_edge[i] && rd_req_valid && rd_req_ready && int'(rd_req.owner) == i)
        fail($sformatf(
             "read of killed instance %0d taken %0d clocks after the kill",
             i,
             cycle - inst_kill_edge[i]
             ));
      if (cycle > inst_kill_edge[i] && wr_req_valid && wr_req_ready && int'(wr_req.owner) == i)
        fail($sformatf(
             "row write of killed instance %0d taken %0d clocks after the kill",
             i,
             cycle - inst_kill_edge[i]
             ));

      // A leaf load already waiting a few clocks after the kill may still be taken
      if (cycle == inst_kill_edge[i] + LEAF_KILL_GRACE)
        leaf_held[i] = leaf_load_valid && !leaf_load_ready && int'(leaf_load.inst) == i;
      if (cycle <= inst_kill_edge[i] + LEAF_KILL_GRACE) continue;
      if (leaf_load_valid && leaf_load_ready && int'(leaf_load.inst) == i) begin
        if (!leaf_held[i])
          fail($sformatf("leaf load of killed instance %0d issued after the kill", i));
        leaf_held[i] = 0;
      end
    end
  endtask

  // Read client of the memory manager
  task automatic memory_read();
    if (rd_req_valid && rd_req_ready) begin
      int inst;
      int s;
      longint addr;
      longint bytes;
      bit pass;
      inst = int'(rd_req.owner);
      addr = longint'(rd_req.addr);
      bytes = 64 * (longint'(rd_req.len) + 1);
      last_progress = cycle;
      s = (inst < NUM_INST) ? stream_of(inst) : -1;
      if (s < 0) begin
        fail($sformatf("read at %h for owner %0d, which has no stream", addr, inst));
        s = 0;
      end
      if (addr[5:0] != 0) fail($sformatf("read at %h not beat-aligned", addr));
      if ((addr >> 12) != ((addr + bytes - 1) >> 12))
        fail($sformatf("read at %h of %0d bytes crosses 4 KB", addr, bytes));
      if (!in_area(s, addr, bytes))
        fail($sformatf(
             "read at %h of %0d bytes outside the plan and state area of stream %0d", addr, bytes, s
             ));

      // A state row read after the response of every earlier write to it
      foreach (open_writes[n]) begin
        if (addr < open_writes[n].addr + 64 * open_writes[n].len && open_writes[n].addr < addr + bytes) begin
          fail($sformatf(
               "read at %h of %0d bytes issued before the response of write %0d at %h",
               addr,
               bytes,
               open_writes[n].idx,
               open_writes[n].addr
               ));
        end
      end
      pass = in_window(s, addr, bytes);
      $fdisplay(log_file, "r %0d %0d %h %0d %0d", cycle, inst, addr, rd_req.len, pass);
      rd_take_pass = pass;
      if (!pass) begin
        $display("tb_tree_exec: read at %h of instance %0d refused at cycle %0d", addr, inst,
                 cycle);
        if (live(inst)) inst_fault_event[inst] = cycle;
        schedule_kill(inst, "refused read");
      end
    end
  endtask

  // Write client of the memory manager
  task automatic memory_write();
    if (wr_req_valid && wr_req_ready) begin
      wr_burst_t burst;
      int s;
      burst.addr = longint'(wr_req.addr);
      burst.len = int'(wr_req.len) + 1;
      burst.inst = int'(wr_req.owner);
      burst.idx = wr_idx++;
      last_progress = cycle;
      s = (burst.inst < NUM_INST) ? stream_of(burst.inst) : -1;
      if (s < 0) begin
        fail($sformatf("write at %h for owner %0d, which has no stream", burst.addr, burst.inst));
        s = 0;
      end
      burst.stream = s;
      if (burst.len != ROW_SLOT_BEATS)
        fail($sformatf("row write at %h of %0d beats", burst.addr, burst.len));
      if (burst.addr % 512 != 0) fail($sformatf("row write at %h not slot-aligned", burst.addr));
      if (burst.addr < st_state_addr[s] ||
          burst.addr + 512 > st_state_addr[s] + 512 * longint'(plan_slots[st_plan[s]])) begin
        fail($sformatf("row write at %h outside the state area of stream %0d", burst.addr, s));
      end
      wr_take_pass = in_window(s, burst.addr, 64 * longint'(burst.len));
      $fdisplay(log_file, "A %0d %0d %0d %0d %h %0d", cycle, burst.idx, s, burst.inst, burst.addr,
                wr_take_pass);
      inst_outstanding[burst.inst] = inst_outstanding[burst.inst] + 1;
      open_writes.push_back(burst);
    end
    if (wr_data_valid && wr_data_ready) last_progress = cycle;
  endtask

  // One clock of the memory client, then the refused row writes and the
  // responses, the data landing in memory with them
  task automatic memory_clock();
    client.clock(cycle, rd_req_valid && rd_req_ready, rd_req, wr_req_valid && wr_req_ready, wr_req,
                 wr_data_valid && wr_data_ready, wr_data);
    rd_req_pass <= client.rd_pass;
    rd_req_fault <= client.rd_fault;
    rd_data_valid <= client.rd_data_valid;
    if (client.rd_data_valid) rd_data <= client.rd_data;
    rd_last <= client.rd_last;
    rd_err <= client.rd_err;
    wr_req_pass <= client.wr_pass;
    wr_req_fault <= client.wr_fault;
    wr_resp_valid <= client.wr_resp_valid;
    wr_resp_err <= client.wr_resp_err;

    if (client.wr_fault) begin
      wr_burst_t burst;
      int n;
      n = open_write(client.wr_decision_tag);
      burst = open_writes[n];
      open_writes.delete(n);
      inst_outstanding[burst.inst] = inst_outstanding[burst.inst] - 1;
      $display("tb_tree_exec: row write at %h of instance %0d refused at cycle %0d", burst.addr,
               burst.inst, cycle);
      $fdisplay(log_file, "F %0d %0d %0d", cycle, burst.idx, burst.inst);
      if (live(burst.inst)) inst_fault_event[burst.inst] = cycle;
      schedule_kill(burst.inst, "refused write");
    end

    if (client.wr_resp_valid) begin
      wr_burst_t burst;
      int n;
      n = open_write(client.wr_resp_tag);
      burst = open_writes[n];
      open_writes.delete(n);
      inst_outstanding[burst.inst] = inst_outstanding[burst.inst] - 1;
      $fwrite(log_file, "W %0d %0d %0d %0d %h", cycle, burst.idx, burst.stream, burst.inst,
              burst.addr);
      foreach (wr_landed[b]) $fwrite(log_file, " %h", wr_landed[b]);
      $fwrite(log_file, "\n");
      wr_landed.delete();
    end
  endtask

  // Window fetch serving leaf loads, and the window buffer read port
  task automatic window_fetch();
    if (leaf_load_valid && leaf_load_ready) begin
      int h;
      int inst;
      int s;
      longint due;
      h = int'(leaf_load.half);
      inst = int'(leaf_load.inst);
      s = inst_stream[inst];
      last_progress = cycle;
      $fdisplay(log_file, "L %0d %0d %0d %0d %0d", cycle, h, inst, leaf_load.block,
                leaf_load.cblock);
      if (half_state[h] != HALF_FREE)
        fail($sformatf("leaf load into half %0d, which is not released", h));
      if (s < 0) begin
        fail($sformatf("leaf load for instance %0d, which has no stream", inst));
      end else begin
        if (longint'(leaf_load.base) != st_base[s]) fail("leaf load with a wrong base");
        if (int'(leaf_load.chans) != plan_chans[st_plan[s]])
          fail("leaf load with a wrong channel count");
        if (int'(leaf_load.sk_code) != st_sk[s]) fail("leaf load with a wrong SK window code");
        if (BLOCK_CHANS * int'(leaf_load.cblock) >= plan_chans[st_plan[s]])
          fail("leaf load of a channel block past C");
        if (int'(leaf_load.block) >= st_blocks[s])
          fail("leaf load of a block the stream does not run");
      end
      half_state[h] = HALF_LOADING;
      half_load[h] = leaf_load;
      due = cycle + longint'(rng.range(fetch_min, fetch_max));
      if (due <= fetch_last) due = fetch_last + 1;
      if (rate_mode != 0 && fetch_last > cycle) due = fetch_last + longint'(fetch_min) - 100;
      fetch_last = due;
      fetch_due.push_back(due);
      fetch_q.push_back(leaf_load);
    end
    if (fetch_due.size() > 0 && fetch_due[0] <= cycle) begin
      cor_tree_leaf_load_t load;
      load = fetch_q.pop_front();
      void'(fetch_due.pop_front());
      fill_half(int'(load.half), load);
      half_state[int'(load.half)] = HALF_LOADED;
      leaf_loaded[int'(load.half)] <= 1'b1;
      $fdisplay(log_file, "l %0d %0d", cycle, load.half);
    end
    for (int h = 0; h < 2; h = h + 1) begin
      if (leaf_release[h]) begin
        if (half_state[h] != HALF_LOADED)
          fail($sformatf("release of half %0d, which is not loaded", h));
        half_state[h] = HALF_FREE;
        $fdisplay(log_file, "f %0d %0d", cycle, h);
      end
    end
    if (win_rd_en) begin
      int h;
      h = int'(win_rd_half);
      if (half_state[h] != HALF_LOADED)
        fail($sformatf("window read of half %0d, which is not loaded", h));
      for (int b = 0; b < WIN_BANKS; b = b + 1)
      win_rd_data[b] <= win_mem[h][b][int'(win_rd_addr[b])][int'(win_rd_lane)];
    end
  endtask

  // Root rows to the drain
  task automatic sink_root();
    if (root_valid && root_ready) begin
      int inst;
      inst = int'(root_row.inst);
      last_progress = cycle;
      $fwrite(log_file, "R %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, inst, last_stream[inst],
              root_row.block, root_row.trial, root_row.row, root_row.sweep, root_row.last_of_job,
              root_row.last_of_block);
      for (int l = 0; l < NUM_LANES; l = l + 1)
      $fwrite(log_file, " %05h", root_sums[ACC_W*l+:ACC_W]);
      $fwrite(log_file, "\n");
    end
  endtask

  // Job ends, plan faults, faults and saturation counts
  task automatic watch_results();
    if (job_end_valid) begin
      int inst;
      inst = int'(job_end.inst);
      last_progress = cycle;
      if (gq_stream[inst].size() == 0) begin
        $fdisplay(log_file, "E %0d %0d -1 -1 -1 -1 -1 %0d %0d", cycle, inst, job_end.clocks,
                  job_end.limit);
      end else begin
        $fdisplay(log_file, "E %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, inst,
                  gq_stream[inst][0], gq_block[inst][0], gq_job[inst][0], gq_cycle[inst][0],
                  gq_charge[inst][0], job_end.clocks, job_end.limit);
        void'(gq_stream[inst].pop_front());
        void'(gq_block[inst].pop_front());
        void'(gq_job[inst].pop_front());
        void'(gq_cycle[inst].pop_front());
        void'(gq_charge[inst].pop_front());
        if (inst_pending[inst] > 0) inst_pending[inst] = inst_pending[inst] - 1;
        inst_last_end[inst] = cycle;
      end
    end
    if (plan_fault_valid) begin
      int inst;
      inst = int'(plan_fault.inst);
      $fdisplay(log_file, "P %0d %0d %0d %0d %0d", cycle, inst, last_stream[inst], plan_fault.rule,
                plan_fault.entry);
      $display("tb_tree_exec: plan fault of instance %0d, rule %0d at entry %0d, cycle %0d", inst,
               plan_fault.rule, plan_fault.entry, cycle);
      schedule_kill(inst, "plan fault");
    end
    for (int i = 0; i < NUM_INST; i = i + 1) begin
      if (fault[i]) begin
        $fdisplay(log_file, "O %0d %0d %0d", cycle, i, last_stream[i]);
        inst_fault_seen[i] = 1;
        schedule_kill(i, "fault output");
      end
      if (inst_fault_event[i] >= 0 && cycle > inst_fault_event[i] + FAULT_REPORT_CLOCKS) begin
        if (!inst_fault_seen[i])
          fail($sformatf("no fault output for instance %0d after its refused or failed burst", i));
        inst_fault_event[i] = -1;
      end
      if (inst_fault_event[i] >= 0 && inst_fault_seen[i]) inst_fault_event[i] = -1;
    end
    if (sat_valid) begin
      $fdisplay(log_file, "S %0d %0d %0d %0d", cycle, sat_inst, last_stream[int'(sat_inst)],
                sat_count);
    end
  endtask

  // Finish when every stream has run, or at the watchdog
  initial begin
    bit finished;
    wait (rst_n === 1'b1);
    finished = 0;
    while (!finished) begin
      @(posedge clk);
      #0;
      finished = rst_n && (reset_grant == 0 || reset_done) && !job_valid;
      for (int s = 0; s < num_streams; s = s + 1) begin
        if (st_state[s] == ST_IDLE || st_state[s] == ST_WAIT || st_state[s] == ST_RUN) finished = 0;
      end
      for (int i = 0; i < NUM_INST; i = i + 1) begin
        if (inst_outstanding[i] != 0 || write_busy[i] || inst_kill_due[i] >= 0) finished = 0;
      end
      if (client.busy()) finished = 0;
      if (cycle > max_cycles) begin
        fail($sformatf("watchdog: %0d cycles", max_cycles));
        finished = 1;
      end
      if (cycle - last_progress > IDLE_LIMIT) begin
        fail($sformatf("watchdog: no progress for %0d cycles", IDLE_LIMIT));
        for (int s = 0; s < num_streams; s = s + 1) begin
          $display("tb_tree_exec: stream %0d state %0d block %0d job %0d granted %0d", s,
                   st_state[s], st_block[s], st_job[s], st_granted[s]);
        end
        for (int i = 0; i < NUM_INST; i = i + 1) begin
          $display("tb_tree_exec: instance %0d pending %0d outstanding %0d busy %0d", i,
                   inst_pending[i], inst_outstanding[i], write_busy[i]);
        end
        $display("tb_tree_exec: halves %0d %0d, job valid %0d ready %0d", half_state[0],
                 half_state[1], job_valid, job_ready);
        finished = 1;
      end
    end
    repeat (300) @(posedge clk);
    if (client.errors != 0) fail($sformatf("%0d write data beats with no burst taken", client.errors));
    if (cycle - last_progress < 290 && errors == 0) fail("activity after every stream had ended");
    for (int h = 0; h < 2; h = h + 1) begin
      if (half_state[h] == HALF_LOADING) fail($sformatf("half %0d still loading at the end", h));
    end
    $display("tb_tree_exec: %0d jobs granted, %0d row writes, halves at the end %0d %0d",
             grants_total, wr_idx, half_state[0], half_state[1]);
    $display("tb_tree_exec: a killed instance's last request was taken %0d clocks after its kill",
             kill_latency);
    $fdisplay(log_file, "Z %0d %0d", cycle, errors);
    $fclose(log_file);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d errors", errors);
    $finish;
  end

  // Payloads stay stable while valid waits for ready, except that a kill
  // withdraws the instance's memory requests. A plan fault, a refused burst
  // or an error response is a kill of its instance from the clock in which
  // the executor reports it, ahead of the external kill that follows.
  logic rd_req_wait;
  logic wr_req_wait;
  logic wr_data_wait;
  logic leaf_wait;
  logic root_wait;
  logic any_kill;
  logic [NUM_INST-1:0] stop_now;
  assign any_kill = kill != '0 || fault != '0 || plan_fault_valid;

  // A waiting leaf load may be withdrawn at a stop of its instance or at the
  // end of its job
  always_comb begin
    stop_now = kill | fault;
    if (plan_fault_valid) stop_now[plan_fault.inst] = 1'b1;
  end

  assign rd_req_wait = rd_req_valid && !rd_req_ready && !any_kill;
  assign wr_req_wait = wr_req_valid && !wr_req_ready && !any_kill;
  assign wr_data_wait = wr_data_valid && !wr_data_ready;
  assign leaf_wait = leaf_load_valid && !leaf_load_ready && !stop_now[leaf_load.inst] && !job_end_valid;
  assign root_wait = root_valid && !root_ready;

  a_rd_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_wait |=> rd_req_valid && $stable(
      rd_req
  ));
  a_wr_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_wait |=> wr_req_valid && $stable(
      wr_req
  ));
  a_wr_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wr_data_wait |=> wr_data_valid && $stable(
      wr_data
  ));
  a_leaf_stable :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_wait |=> leaf_load_valid && $stable(
      leaf_load
  ));
  a_root_stable :
  assert property (@(posedge clk) disable iff (!rst_n) root_wait |=> root_valid && $stable(
      root_row
  ));

  // Outputs stay quiet in reset and in the first clock after it
  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !job_ready && !job_end_valid && !plan_fault_valid &&
      fault == '0 && !sat_valid && !rd_req_valid && !wr_req_valid && !wr_data_valid &&
      !leaf_load_valid && leaf_release == '0 && !win_rd_en && !root_valid && write_busy == '0);

endmodule
