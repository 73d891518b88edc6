// Dedispersion accumulator

module cor_dedisp_accum
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Loaded halves
    input logic [1:0] i_task_valid,
    input cor_dedisp_task_t i_task[2],
    input logic [1:0] i_task_stale,
    input logic [1:0][BLOCK_CHANS-1:0][UFRAC_W-1:0] i_task_ufrac,
    output logic [1:0] o_half_release,
    input logic [NUM_INST-1:0] i_kill,

    // Tree root rows, written into a bank of their own
    input logic i_root_valid,
    output logic o_root_ready,
    input cor_tree_root_t i_root,

    // Window buffer reads
    output logic o_win_rd_en,
    output logic o_win_rd_half,
    output logic [WIN_BANKS-1:0][WIN_DEPTH_W-1:0] o_win_rd_addr,
    output logic [1:0] o_win_rd_lane,
    input logic [WIN_BANKS-1:0][UNIT_BITS-1:0] i_win_rd_data,

    // Full banks to the drain
    output logic o_done_valid,
    output cor_dedisp_done_t o_done,
    output logic o_done_stale,
    input logic [NUM_ACC_BANKS-1:0] i_bank_release,

    // Drain reads
    input logic i_drain_rd_en,
    input logic [ACC_BANK_W-1:0] i_drain_rd_bank,
    input logic i_drain_rd_half,
    input logic [ACC_ADDR_W-1:0] i_drain_rd_addr,
    output logic [ACC_ROW_W-1:0] o_drain_rd_data,
    output logic [SWEEP_W-1:0] o_drain_rd_sweep
);

  localparam int STAGES = 9;
  localparam int DELAY_PROD_W = BDM_W + UFRAC_W;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN
  } state_e;

  typedef struct packed {
    logic valid;
    logic skip;
    logic init;
    logic half;
    logic [BLOCK_CHAN_W-1:0] chan;
    logic [TRIAL_IDX_W-1:0] trial;
    logic [1:0] row;
    logic [1:0] block_lsb;
    logic [ACC_BANK_W-1:0] bank;
    logic task_end;
    logic job_end;
    logic stale;
    cor_dedisp_tag_t tag;
  } item_t;

  state_e state_r;
  logic phase_r;
  logic cur_half_r;
  // The task record also carries the fetch fields (window base, N_f, channel block).
  /* verilator lint_off UNUSEDSIGNAL */
  cor_dedisp_task_t cur_task;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cur_stale;
  logic next_first;
  logic [BDM_W-1:0] next_bdm_lo;
  logic next_stale;
  logic next_start;
  logic [BLOCK_CHAN_W:0] chan_r;
  logic [TRIAL_IDX_W:0] trial_r;
  logic [1:0] row_r;
  logic [BDM_W-1:0] bdm_r;
  logic [NUM_ACC_BANKS-1:0] bank_busy_r;
  logic [ACC_BANK_W-1:0] bank_r;
  logic bank_valid_r;
  logic [ACC_BANK_W-1:0] free_bank;
  logic free_found;
  logic issue;
  logic issue_close;
  logic close_item;
  logic last_item_or_close;
  logic [1:0] consumed_r;
  logic last_item;
  item_t item_new;
  item_t item_r[STAGES];

  // Datapath registers
  logic [BDM_W-1:0] bdm0_r;
  logic [UFRAC_W-1:0] ufrac0_r;
  logic [BDM_W+7:0] prod_lo_r;
  logic [BDM_W+7:0] prod_hi_r;
  logic [DELAY_PROD_W-1:0] product;
  logic [WIN_ADDR_W-1:0] delay_r;
  logic [WIN_ADDR_W-1:0] offset;
  logic [UNIT_W-1:0] unit0;
  logic [3:0] shift3_r;
  logic [3:0] shift4_r;
  logic [3:0] shift5_r;
  logic [3:0] shift6_r;
  logic [WIN_BANK_W-1:0] unit0_lsb4_r;
  logic [WIN_BANK_W-1:0] unit0_lsb5_r;
  logic [WIN_BANK_W-1:0] unit0_lsb6_r;
  logic [WIN_BANKS-1:0][WIN_DEPTH_W-1:0] win_addr_r;
  logic [WIN_BANKS-1:0][UNIT_BITS-1:0] win_data_r;
  logic [ROW_UNITS*TILE_SAMPLES-1:0][SAMPLE_W-1:0] ordered_r;
  logic [NUM_LANES-1:0][SAMPLE_W-1:0] samples_r;
  logic [NUM_LANES-1:0][ACC_W-1:0] acc_r;
  logic [NUM_LANES-1:0][ACC_W-1:0] sum_r;

  // Accumulator bank ports
  logic [2**ACC_BANK_W-1:0][1:0][ACC_ROW_W-1:0] bank_rdata;
  logic acc_read;
  logic acc_write;

  // Root rows
  logic pipe_empty;
  logic root_open_r;
  logic [ACC_BANK_W-1:0] root_bank_r;
  logic [INST_W-1:0] root_inst_r;
  logic [BLOCK_W-1:0] root_block_r;
  logic [DM_W-1:0] root_dm_lo_r;
  logic root_take;
  logic stage_valid_r;
  // The job number serves the executor's stale mark only
  /* verilator lint_off UNUSEDSIGNAL */
  cor_tree_root_t stage_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic root_write;
  logic root_last;
  logic root_cut;
  logic [ACC_BANK_W-1:0] root_bank;
  logic [TRIAL_IDX_W-1:0] root_index;
  logic [NUM_LANES-1:0][ACC_W-1:0] root_lanes;
  logic direct_done;
  logic [ACC_BANK_W-1:0] acc_rd_bank_r;
  logic acc_rd_half_r;
  logic [ACC_BANK_W-1:0] drain_bank_r;
  logic drain_half_r;

  assign cur_task = i_task[cur_half_r];
  assign cur_stale = i_task_stale[cur_half_r];
  assign next_first = i_task[!cur_half_r].first_of_job;
  assign next_bdm_lo = i_task[!cur_half_r].job.bdm_lo;
  assign next_stale = i_task_stale[!cur_half_r];

  // The other half's task can follow the current one without a gap
  assign next_start = i_task_valid[!cur_half_r] && !consumed_r[!cur_half_r] &&
      (next_stale || !next_first || free_found);

  // Lowest free bank
  always_comb begin
    free_found = 1'b0;
    free_bank  = '0;
    for (int b = NUM_ACC_BANKS - 1; b >= 0; b--) begin
      if (!bank_busy_r[b]) begin
        free_found = 1'b1;
        free_bank  = ACC_BANK_W'(b);
      end
    end
  end

  // Take root rows only while no direct row is in the pipeline, into the
  // job's bank, opened at its first root row. A stale row is dropped. A kill
  // of the bank's instance, or a stale row of it, hands the bank on at once
  // as stale, so the drain frees it, and the job's later rows come stale and
  // are dropped. The kill reaches only registers here, because the row's
  // bank write comes from the executor's registered stale mark.
  always_comb begin
    pipe_empty = (state_r == ST_IDLE);
    for (int s = 0; s < STAGES; s++) begin
      if (item_r[s].valid) begin
        pipe_empty = 1'b0;
      end
    end
  end

  // Register each root row before its bank write, so that the write starts
  // at registers of this unit
  assign root_take = stage_valid_r && pipe_empty && (stage_r.stale || root_open_r || free_found);
  assign o_root_ready = !stage_valid_r || root_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_r <= 1'b0;
    end else if (o_root_ready) begin
      stage_valid_r <= i_root_valid;
    end
  end

  // A kill while a row is taken or held makes it stale, from a register
  always_ff @(posedge clk) begin
    if (o_root_ready && i_root_valid) begin
      stage_r <= i_root;
      stage_r.stale <= i_root.stale || i_kill[i_root.inst];
    end else if (i_kill[stage_r.inst]) begin
      stage_r.stale <= 1'b1;
    end
  end

  assign root_write = root_take && !stage_r.stale;
  assign root_last = root_write && stage_r.last_of_job;
  assign root_bank = root_open_r ? root_bank_r : free_bank;
  assign root_index = root_open_r ? TRIAL_IDX_W'(stage_r.trial - root_dm_lo_r) : '0;
  assign root_lanes = stage_r.sum;
  assign root_cut = root_open_r ?
      (i_kill[root_inst_r] || (stage_valid_r && stage_r.stale && stage_r.inst == root_inst_r)) :
      (root_write && i_kill[stage_r.inst]);

  // Walk channels, trials and rows. A row is issued only in the clock phase
  // of its parity, so reads and write-backs keep to opposite halves after any
  // wait.
  assign last_item = (chan_r == cur_task.nchan - 1'b1) &&
      (trial_r == (TRIAL_IDX_W + 1)'(cur_task.job.trials - 1'b1)) && (row_r == 2'd3);
  assign issue = (state_r == ST_RUN) && !cur_stale && (row_r[0] == phase_r);
  assign issue_close = (state_r == ST_RUN) && cur_stale;
  assign close_item = issue_close && cur_task.last_of_job && bank_valid_r;
  assign last_item_or_close = issue_close || last_item;

  always_comb begin
    item_new = '0;
    item_new.valid = issue || issue_close;
    item_new.skip = issue_close;
    item_new.init = cur_task.first_of_job && (chan_r == '0);
    item_new.half = cur_half_r;
    item_new.chan = BLOCK_CHAN_W'(chan_r);
    item_new.trial = TRIAL_IDX_W'(trial_r);
    item_new.row = row_r;
    item_new.block_lsb = cur_task.job.block[1:0];
    item_new.bank = bank_r;
    item_new.task_end = issue_close || last_item;
    item_new.job_end = (issue || close_item) && last_item_or_close && cur_task.last_of_job;
    item_new.stale = cur_stale || i_kill[cur_task.job.inst];
    item_new.tag = '{
        inst: cur_task.job.inst,
        block: cur_task.job.block,
        dm_lo: cur_task.job.dm_lo,
        trials: cur_task.job.trials,
        last_of_block: cur_task.job.last_of_block,
        tree: 1'b0
    };
  end

  assign direct_done = item_r[STAGES-1].valid && item_r[STAGES-1].job_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= ST_IDLE;
      phase_r <= 1'b0;
      cur_half_r <= 1'b0;
      bank_busy_r <= '0;
      bank_valid_r <= 1'b0;
      bank_r <= '0;
      chan_r <= '0;
      trial_r <= '0;
      row_r <= '0;
      for (int s = 0; s < STAGES; s++) begin
        item_r[s] <= '0;
      end
      consumed_r <= '0;
      o_half_release <= '0;
      o_done_valid <= 1'b0;
      root_open_r <= 1'b0;
    end else begin
      phase_r   <= !phase_r;
      item_r[0] <= item_new;
      for (int s = 1; s < STAGES; s++) begin
        item_r[s] <= item_r[s-1];
      end

      // Each item carries its job to the bank handover and learns of kills on the way
      for (int s = 0; s < STAGES - 1; s++) begin
        if (i_kill[item_r[s].tag.inst]) begin
          item_r[s+1].stale <= 1'b1;
        end
      end

      // A finished half stays loaded until its release reaches the fetcher
      for (int h = 0; h < 2; h++) begin
        if (!i_task_valid[h]) begin
          consumed_r[h] <= 1'b0;
        end
      end

      // Start a task, taking a bank for the first block of a job
      if (state_r == ST_IDLE && i_task_valid[cur_half_r] && !consumed_r[cur_half_r]) begin
        chan_r  <= '0;
        trial_r <= '0;
        row_r   <= '0;
        bdm_r   <= cur_task.job.bdm_lo;
        if (cur_stale) begin
          state_r <= ST_RUN;
        end else if (!cur_task.first_of_job) begin
          state_r <= ST_RUN;
        end else if (free_found) begin
          state_r <= ST_RUN;
          bank_r <= free_bank;
          bank_valid_r <= 1'b1;
          bank_busy_r[free_bank] <= 1'b1;
        end
      end

      // Advance the walk
      if (issue) begin
        row_r <= row_r + 1'b1;
        if (row_r == 2'd3) begin
          if (trial_r == (TRIAL_IDX_W + 1)'(cur_task.job.trials - 1'b1)) begin
            trial_r <= '0;
            bdm_r   <= cur_task.job.bdm_lo;
            chan_r  <= chan_r + 1'b1;
          end else begin
            trial_r <= trial_r + 1'b1;
            bdm_r   <= bdm_r + BDM_W'(cur_task.job.dm_step);
          end
        end
      end

      // Finish the task. A killed task sends one skip item to close its job.
      if (issue_close || (issue && last_item)) begin
        state_r <= ST_IDLE;
        cur_half_r <= !cur_half_r;
        consumed_r[cur_half_r] <= 1'b1;
        if (cur_task.last_of_job) begin
          bank_valid_r <= 1'b0;
        end

        // Start the other half's task in the next clock if it is loaded
        if (next_start) begin
          state_r <= ST_RUN;
          chan_r  <= '0;
          trial_r <= '0;
          row_r   <= '0;
          bdm_r   <= next_bdm_lo;
          if (!next_stale && next_first) begin
            bank_r <= free_bank;
            bank_valid_r <= 1'b1;
            bank_busy_r[free_bank] <= 1'b1;
          end
        end
      end

      // Release a half once its last window read is issued
      o_half_release <= '0;
      if (item_r[3].valid && item_r[3].task_end) begin
        o_half_release[item_r[3].half] <= 1'b1;
      end

      // Hand the full bank to the drain, a direct job's or a tree job's
      o_done_valid <= direct_done || root_last || root_cut;
      if (direct_done) begin
        o_done_stale <= item_r[STAGES-1].stale || i_kill[item_r[STAGES-1].tag.inst];
        o_done.job   <= item_r[STAGES-1].tag;
        o_done.bank  <= item_r[STAGES-1].bank;
      end else begin
        o_done_stale <= root_cut;
        o_done.job <= '{
            inst: root_inst_r,
            block: root_block_r,
            dm_lo: root_dm_lo_r,
            trials: TRIAL_W'(root_index) + 1'b1,
            last_of_block: stage_r.last_of_block,
            tree: 1'b1
        };
        if (!root_open_r) begin
          o_done.job.inst  <= stage_r.inst;
          o_done.job.block <= stage_r.block;
          o_done.job.dm_lo <= stage_r.trial;
        end
        o_done.bank <= root_bank;
      end

      // Open and close the root bank
      if (root_write && !root_open_r) begin
        bank_busy_r[free_bank] <= 1'b1;
        root_bank_r <= free_bank;
        root_inst_r <= stage_r.inst;
        root_block_r <= stage_r.block;
        root_dm_lo_r <= stage_r.trial;
      end
      if (root_write) begin
        root_open_r <= !stage_r.last_of_job;
      end
      if (root_cut) begin
        root_open_r <= 1'b0;
      end

      for (int b = 0; b < NUM_ACC_BANKS; b++) begin
        if (i_bank_release[b]) begin
          bank_busy_r[b] <= 1'b0;
        end
      end
    end
  end

  // Delay products, split in bytes of u for timing
  always_ff @(posedge clk) begin
    if (issue) begin
      bdm0_r   <= bdm_r;
      ufrac0_r <= i_task_ufrac[cur_half_r][BLOCK_CHAN_W'(chan_r)];
    end
    prod_lo_r <= bdm0_r * ufrac0_r[7:0];
    prod_hi_r <= bdm0_r * ufrac0_r[15:8];
  end

  // Keep the rounded delay modulo the window. A delay of MAX_DELAY then lands
  // on the unit where the fetch placed its tile, the same unit as a delay of 0.
  assign product = DELAY_PROD_W'(prod_lo_r) + (DELAY_PROD_W'(prod_hi_r) << 8);

  always_ff @(posedge clk) begin
    delay_r <= WIN_ADDR_W'((product + (1 << 23)) >> 24);
  end

  // Window offset of the row and bank addresses
  assign offset = WIN_ADDR_W'({item_r[2].block_lsb, 8'd0}) + delay_r +
      WIN_ADDR_W'({item_r[2].row, 6'd0});
  assign unit0 = offset[WIN_ADDR_W-1:4];

  always_ff @(posedge clk) begin
    shift3_r <= offset[3:0];
    unit0_lsb4_r <= unit0[WIN_BANK_W-1:0];
    for (int b = 0; b < WIN_BANKS; b++) begin
      logic [WIN_BANK_W-1:0] step;
      logic [UNIT_W-WIN_BANK_W-1:0] unit_row;
      step = WIN_BANK_W'(b) - unit0[WIN_BANK_W-1:0];
      unit_row = (UNIT_W - WIN_BANK_W)'((unit0 + UNIT_W'(step)) >> WIN_BANK_W);
      win_addr_r[b] <= {item_r[2].chan[BLOCK_CHAN_W-1:2], unit_row};
    end
  end

  // Window read
  assign o_win_rd_en   = item_r[3].valid && !item_r[3].skip;
  assign o_win_rd_half = item_r[3].half;
  assign o_win_rd_addr = win_addr_r;
  assign o_win_rd_lane = item_r[3].chan[1:0];

  // Register the units, order them and rotate
  always_ff @(posedge clk) begin
    shift4_r <= shift3_r;
    shift5_r <= shift4_r;
    shift6_r <= shift5_r;
    unit0_lsb5_r <= unit0_lsb4_r;
    unit0_lsb6_r <= unit0_lsb5_r;
    win_data_r <= i_win_rd_data;
    for (int k = 0; k < ROW_UNITS; k++) begin
      ordered_r[k*TILE_SAMPLES+:TILE_SAMPLES] <= win_data_r[WIN_BANK_W'(unit0_lsb6_r + WIN_BANK_W'(k))];
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      samples_r[l] <= ordered_r[7'(shift6_r)+7'(l)];
    end
  end

  // Accumulator banks, split by row parity into single-port halves
  assign acc_read  = item_r[5].valid && !item_r[5].skip && !item_r[5].init;
  assign acc_write = item_r[8].valid && !item_r[8].skip;

  for (genvar b = 0; b < NUM_ACC_BANKS; b++) begin : g_bank
    for (genvar p = 0; p < 2; p++) begin : g_half
      logic read;
      logic write;
      logic drain;

      assign read = acc_read && (item_r[5].bank == ACC_BANK_W'(b)) && (item_r[5].row[0] == 1'(p));
      logic root;

      assign root = root_write && (root_bank == ACC_BANK_W'(b)) && (stage_r.row[0] == 1'(p));
      assign write = (acc_write && (item_r[8].bank == ACC_BANK_W'(b)) && (item_r[8].row[0] == 1'(p))) || root;
      assign drain = i_drain_rd_en && (i_drain_rd_bank == ACC_BANK_W'(b)) && (i_drain_rd_half == 1'(p));

      cor_ram_sp #(
          .DEPTH(ACC_DEPTH),
          .WIDTH(ACC_ROW_W)
      ) u_ram (
          .clk(clk),
          .i_en(read || write || drain),
          .i_we(write),
          .i_addr(root ? {root_index, stage_r.row[1]} : write ? {item_r[8].trial, item_r[8].row[1]} :
                  read ? {item_r[5].trial, item_r[5].row[1]} : i_drain_rd_addr),
          .i_wdata(root ? root_lanes : sum_r),
          .o_rdata(bank_rdata[b][p])
      );

`ifndef SYNTHESIS
      // One user per half and clock
      a_port_exclusive :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0({read, write, drain}));
`endif
    end
  end

  // Tie off the unused bank index so every index reads a defined value
  assign bank_rdata[2**ACC_BANK_W-1:NUM_ACC_BANKS] = '0;

  always_ff @(posedge clk) begin
    if (acc_read) begin
      acc_rd_bank_r <= item_r[5].bank;
      acc_rd_half_r <= item_r[5].row[0];
    end
    if (i_drain_rd_en) begin
      drain_bank_r <= i_drain_rd_bank;
      drain_half_r <= i_drain_rd_half;
    end
  end

  // Add the row into its lanes
  always_ff @(posedge clk) begin
    acc_r <= bank_rdata[acc_rd_bank_r][acc_rd_half_r];
    for (int l = 0; l < NUM_LANES; l++) begin
      sum_r[l] <= (item_r[7].init ? '0 : acc_r[l]) + ACC_W'(signed'(samples_r[l]));
    end
  end

  assign o_drain_rd_data = bank_rdata[drain_bank_r][drain_half_r];

  // Sweep of each root trial, by bank and trial, read beside the drain's rows
  cor_ram_1r1w #(
      .DEPTH(2 ** ACC_BANK_W * NUM_LANES),
      .WIDTH(SWEEP_W)
  ) u_sweep (
      .clk(clk),
      .i_wr_en(root_write && stage_r.row == '0),
      .i_wr_addr({root_bank, root_index}),
      .i_wr_data(stage_r.sweep),
      .i_rd_en(i_drain_rd_en),
      .i_rd_addr({i_drain_rd_bank, i_drain_rd_addr[ACC_ADDR_W-1:1]}),
      .o_rd_data(o_drain_rd_sweep)
  );

`ifndef SYNTHESIS
  // A half is never read and written in one clock
  a_half_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(acc_read && acc_write && item_r[5].bank == item_r[8].bank && item_r[5].row[0] == item_r[8].row[0]));

  // Reads and write-backs keep to the clock phase of their row parity
  a_read_phase :
  assert property (@(posedge clk) disable iff (!rst_n) acc_read |-> item_r[5].row[0] == phase_r);

  // The drain never reads a bank in use by the accumulator
  a_drain_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_drain_rd_en |-> !(bank_valid_r && i_drain_rd_bank == bank_r));

  // Root rows meet no direct row, fill their bank in trial order, and a root
  // bank is handed on alone
  a_root_alone :
  assert property (@(posedge clk) disable iff (!rst_n) root_take |-> pipe_empty && !issue);
  a_root_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      root_write && root_open_r |-> stage_r.trial >= root_dm_lo_r && 32'(stage_r.trial - root_dm_lo_r) < NUM_LANES);
  // No root row of a killed instance is written into a bank after the kill
  a_root_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && i_kill[stage_r.inst] && stage_valid_r && !root_take |=> !root_write);

  a_done_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(direct_done && (root_last || root_cut)));
  a_root_bank_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_drain_rd_en |-> !(root_open_r && i_drain_rd_bank == root_bank_r));

  // Done banks were taken
  a_done_bank :
  assert property (@(posedge clk) disable iff (!rst_n) o_done_valid |-> bank_busy_r[o_done.bank]);
`endif

endmodule
