// Dedispersion window fetch

module cor_dedisp_fetch
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Granted jobs
    input logic i_job_valid,
    output logic o_job_ready,
    input cor_dedisp_job_t i_job,
    input logic [NUM_INST-1:0] i_kill,

    // Tree leaf loads, each a whole half, and no direct window held
    input logic i_leaf_valid,
    output logic o_leaf_ready,
    input cor_tree_leaf_load_t i_leaf,
    output logic [1:0] o_leaf_loaded,
    input logic [1:0] i_leaf_release,
    output logic o_direct_idle,

    // Delay table
    input logic i_delay_wr_valid,
    input logic [CHAN_W-1:0] i_delay_wr_addr,
    input logic [UFRAC_W-1:0] i_delay_wr_data,
    // Active bank, which table writes stay out of
    input logic i_delay_bank,

    // Memory read client
    output logic o_rd_req_valid,
    input logic i_rd_req_ready,
    output cor_mem_req_t o_rd_req,
    input logic i_rd_data_valid,
    input logic [AXI_DATA_W-1:0] i_rd_data,
    input logic i_rd_last,
    input logic i_rd_err,
    input logic i_rd_req_fault,
    input logic i_rd_req_pass,

    // Window buffer writes
    output logic o_win_wr_en,
    output logic o_win_wr_half,
    output logic [WIN_BANK_W-1:0] o_win_wr_bank,
    output logic [WIN_DEPTH_W-1:0] o_win_wr_addr,
    output logic [FFT_LANES-1:0] o_win_wr_lane_en,
    output logic [GROUP_W-1:0] o_win_wr_group,
    output logic [AXI_DATA_W-1:0] o_win_wr_data,

    // Flag lookup for each beat
    output logic o_sk_req_valid,
    output cor_sk_req_t o_sk_req,

    // Loaded halves for the accumulator
    output logic [1:0] o_task_valid,
    output cor_dedisp_task_t o_task[2],
    output logic [1:0] o_task_stale,
    output logic [1:0][BLOCK_CHANS-1:0][UFRAC_W-1:0] o_task_ufrac,
    input logic [1:0] i_half_release,

    // Oldest block of each instance whose reads are not complete
    output logic [NUM_INST-1:0] o_reading_valid,
    output logic [ BLOCK_W-1:0] o_reading_block[NUM_INST],
    output logic [NUM_INST-1:0] o_reading_stale,
    output logic [NUM_INST-1:0] o_fault
);

  localparam int TAG_DEPTH = 16;
  localparam int TAG_PTR_W = $clog2(TAG_DEPTH);
  localparam int DECIDE_DEPTH = 8;
  localparam int DECIDE_PTR_W = $clog2(DECIDE_DEPTH);
  localparam int READ_SLOTS = 3;
  localparam int RUN_TILES_W = 3;
  localparam int OUT_W = $clog2(FETCH_MAX_READS + 1);
  localparam int ROW_BYTES_W = CHAN_CNT_W + 4;
  localparam int ROW_ADDR_W = ROW_BYTES_W + REL_TILE_W;
  localparam int PAGE_BEATS_W = 7;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREP,
    ST_BASE,
    ST_ROW,
    ST_ISSUE
  } state_e;

  typedef enum logic [1:0] {
    HALF_FREE,
    HALF_BUSY,
    HALF_LOADED
  } half_e;

  typedef cor_dedisp_read_t tag_t;

  state_e state_r;
  half_e half_state_r[2];
  logic fill_half_r;
  logic [1:0] issue_done_r;
  logic [OUT_W-1:0] pend_r[2];
  cor_dedisp_task_t task_r[2];
  logic [1:0] task_stale_r;
  logic [1:0][BLOCK_CHANS-1:0][REL_TILE_W-1:0] tile_lo;
  logic [1:0][BLOCK_CHANS-1:0][REL_TILE_W-1:0] tile_hi;

  // Current job
  logic job_active_r;
  cor_dedisp_job_t job_r;
  logic job_stale_r;
  logic [CBLOCK_W-1:0] cblock_r;
  logic [CBLOCK_W-1:0] cblock_count;
  logic [CHAN_W-1:0] cprime_r;
  logic last_cblock;
  logic [BLOCK_CHAN_W:0] nchan;
  logic job_take;
  logic leaf_take;
  logic leaf_r;
  logic saved_half_r;
  logic [BLOCK_CHANS-1:0][REL_TILE_W-1:0] beat_tile_lo;
  logic [BLOCK_CHANS-1:0][REL_TILE_W-1:0] beat_tile_hi;

  // Delay preparation
  logic [BLOCK_CHAN_W:0] prep_issue_r;
  logic [BLOCK_CHAN_W:0] prep_done_r;
  logic table_read;
  logic prep_busy;
  logic prep_entry;
  logic [REL_TILE_W-1:0] prep_tile_lo;
  logic [REL_TILE_W-1:0] prep_tile_hi;
  logic [REL_TILE_W-1:0] union_lo_r;
  logic [REL_TILE_W-1:0] union_hi_r;

  // Burst issue
  logic [REL_TILE_W-1:0] tile_r;
  logic [REL_TILE_W-1:0] ring_row_r;
  logic [ROW_ADDR_W-1:0] row_addr_r;
  logic [ROW_BYTES_W-1:0] row_bytes;
  logic [AXI_ADDR_W-1:0] cblock_base_r;
  logic [GROUP_W-1:0] group_r;
  logic narrow;
  logic merge_ok;
  logic [REL_TILE_W:0] tiles_left;
  logic [REL_TILE_W:0] tiles_to_wrap;
  logic [RUN_TILES_W-1:0] run_tiles;
  logic [RUN_W-1:0] run_beats;
  logic [AXI_ADDR_W-1:0] burst_addr;
  logic [11:6] burst_page;
  logic [PAGE_BEATS_W-1:0] page_beats;
  logic [RUN_W-1:0] burst_beats;
  logic [RUN_W-1:0] burst_span;
  logic [RUN_W-1:0] burst_end;
  logic [RUN_TILES_W-1:0] burst_tiles;
  logic issue_last;
  logic req_load;
  logic req_valid_r;
  cor_mem_req_t req_r;
  logic req_leaf_r;
  logic req_half_r;
  logic req_drop;
  logic [OUT_W-1:0] outstanding_r;
  logic [OUT_W-1:0] outstanding_nxt;

  // Tags of reads waiting for the window check
  tag_t decide_mem_r[DECIDE_DEPTH];
  logic [DECIDE_PTR_W-1:0] decide_wr_r;
  logic [DECIDE_PTR_W-1:0] decide_rd_r;
  logic [DECIDE_PTR_W:0] decide_level_r;
  tag_t decide_head;
  logic decide_pop;

  // Tags of issued reads, in data order
  tag_t tag_mem_r[TAG_DEPTH];
  tag_t tag_new;
  tag_t tag_head;
  logic [TAG_PTR_W-1:0] tag_wr_r;
  logic [TAG_PTR_W-1:0] tag_rd_r;
  logic [TAG_PTR_W:0] tag_level_r;
  logic [RUN_W-2:0] beat_count_r;
  logic burst_done;
  logic read_error;
  logic [INST_W-1:0] error_inst;
  logic [INST_W-1:0] refuse_inst;
  logic [1:0] pend_up;
  logic [1:0] pend_down_done;
  logic [SK_LOOKUP_LATENCY-1:0] done_delay_r;
  logic [SK_LOOKUP_LATENCY-1:0] done_half_r;
  logic [1:0] pend_down_refuse;

  // Jobs with reads not complete, one per half and the job being issued
  logic [READ_SLOTS-1:0] slot_valid;
  logic [READ_SLOTS-1:0] slot_leaf;
  logic [READ_SLOTS-1:0] slot_stale;
  logic [INST_W-1:0] slot_inst[READ_SLOTS];
  logic [BLOCK_W-1:0] slot_block[READ_SLOTS];

  // Job geometry
  assign cblock_count = CBLOCK_W'((32'(job_r.chans) + BLOCK_CHANS - 1) >> BLOCK_CHAN_W);
  assign last_cblock = (cblock_r == cblock_count - 1'b1);
  assign nchan = ((32'(job_r.chans) - 32'(cblock_r) * BLOCK_CHANS) >= BLOCK_CHANS) ?
      (BLOCK_CHAN_W + 1)'(BLOCK_CHANS) : (BLOCK_CHAN_W + 1)'(BLOCK_CHANS / 2);
  assign row_bytes = ROW_BYTES_W'(job_r.chans) << 4;

  // Take a new job as soon as the last one has issued its reads and a half is
  // free, so the new job's first window loads while the last one computes
  assign o_job_ready = (state_r == ST_IDLE) && !job_active_r &&
      (half_state_r[fill_half_r] == HALF_FREE) && !i_leaf_valid;
  assign job_take = i_job_valid && o_job_ready;

  // Take a leaf load into the half it names once that half is free. The
  // half is filled with the 64 tiles from three blocks before the tree
  // block, so the job is anchored three blocks early, which places every
  // beat and looks up its SK window as a direct job's would.
  assign o_leaf_ready = (state_r == ST_IDLE) && !job_active_r && (half_state_r[i_leaf.half] == HALF_FREE);
  assign leaf_take = i_leaf_valid && o_leaf_ready;
  // No direct job is issuing and no half holds a direct job's window
  assign o_direct_idle = ((state_r == ST_IDLE && !job_active_r) || leaf_r) &&
      (half_state_r[0] == HALF_FREE || task_r[0].leaf) && (half_state_r[1] == HALF_FREE || task_r[1].leaf);

  // Delay table, read from the bank of the job's stream
  assign table_read = (state_r == ST_PREP) && (prep_issue_r < nchan) && !job_stale_r;

  cor_dedisp_delay u_delay (
      .clk(clk),
      .rst_n(rst_n),
      .i_delay_wr_valid(i_delay_wr_valid),
      .i_delay_wr_addr(i_delay_wr_addr),
      .i_delay_wr_data(i_delay_wr_data),
      .i_write_bank(!i_delay_bank),
      .i_read(table_read),
      .i_read_bank(job_r.delay_bank),
      .i_read_chan(cprime_r),
      .i_read_index(BLOCK_CHAN_W'(prep_issue_r)),
      .i_bdm_lo(job_r.bdm_lo),
      .i_trials(job_r.trials),
      .i_dm_step(job_r.dm_step),
      .i_half(fill_half_r),
      .o_busy(prep_busy),
      .o_entry_valid(prep_entry),
      .o_entry_tile_lo(prep_tile_lo),
      .o_entry_tile_hi(prep_tile_hi),
      .o_ufrac(o_task_ufrac),
      .o_tile_lo(tile_lo),
      .o_tile_hi(tile_hi)
  );

  // Burst address
  assign burst_addr = cblock_base_r + AXI_ADDR_W'(row_addr_r) + (AXI_ADDR_W'(group_r) << 6);
  assign burst_page = cblock_base_r[11:6] + row_addr_r[11:6] + 6'(group_r);
  assign page_beats = PAGE_BEATS_W'(64 - 32'(burst_page));

  // With 16 or 32 channels the channel block is the whole tile row and the
  // next row follows it in memory. One burst then covers up to 16 beats of
  // consecutive rows, so 12 reads keep 192 beats in flight and a one-trial
  // instance is not held back by the memory latency.
  assign narrow = (nchan != (BLOCK_CHAN_W + 1)'(BLOCK_CHANS));
  assign merge_ok = (32'(job_r.chans) == 32'(nchan));
  assign tiles_left = (REL_TILE_W + 1)'(union_hi_r - tile_r) + 1'b1;
  assign tiles_to_wrap = (REL_TILE_W + 1)'(RING_TILES) - (REL_TILE_W + 1)'(ring_row_r);

  always_comb begin
    run_tiles = RUN_TILES_W'(1);
    if (merge_ok) begin
      run_tiles = narrow ? RUN_TILES_W'(RUN_BEATS / 4) : RUN_TILES_W'(RUN_BEATS / 8);
    end
    if (32'(tiles_left) < 32'(run_tiles)) begin
      run_tiles = RUN_TILES_W'(tiles_left);
    end
    if (32'(tiles_to_wrap) < 32'(run_tiles)) begin
      run_tiles = RUN_TILES_W'(tiles_to_wrap);
    end
  end

  assign run_beats = narrow ? RUN_W'(run_tiles) << 2 : RUN_W'(run_tiles) << 3;
  assign burst_span = run_beats - RUN_W'(group_r);
  assign burst_beats = (32'(page_beats) < 32'(burst_span)) ? RUN_W'(page_beats) : burst_span;
  assign burst_end = RUN_W'(group_r) + burst_beats;
  assign burst_tiles = RUN_TILES_W'(narrow ? burst_end >> 2 : burst_end >> 3);
  assign issue_last = req_load && (burst_tiles != '0) &&
      (tile_r + REL_TILE_W'(burst_tiles) - 1'b1 == union_hi_r);
  assign req_load = (state_r == ST_ISSUE) && !job_stale_r && (!req_valid_r || i_rd_req_ready) &&
      (outstanding_r < OUT_W'(FETCH_MAX_READS)) && (32'(decide_level_r) < DECIDE_DEPTH) &&
      !(leaf_r && i_kill[job_r.inst]);

  // Withdraw a waiting leaf read once its half's instance is killed, so that
  // no read of a killed tree instance is handed on after the kill. It was the
  // last read queued for the window check, so it leaves from the tail.
  assign req_drop = req_valid_r && !i_rd_req_ready && req_leaf_r &&
      (task_stale_r[req_half_r] || i_kill[task_r[req_half_r].job.inst]);

  assign tag_new = '{half: fill_half_r, tile: tile_r, group: group_r};
  assign tag_head = tag_mem_r[tag_rd_r];
  assign decide_head = decide_mem_r[decide_rd_r];
  assign decide_pop = i_rd_req_pass || i_rd_req_fault;
  assign burst_done = i_rd_data_valid && i_rd_last;
  assign read_error = i_rd_data_valid && i_rd_err;
  assign error_inst = task_r[tag_head.half].job.inst;
  assign refuse_inst = task_r[decide_head.half].job.inst;

  // Count a burst done only once its last beat is written after the flag lookup
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_delay_r <= '0;
    end else begin
      done_delay_r <= {done_delay_r[SK_LOOKUP_LATENCY-2:0], burst_done};
    end
  end

  always_ff @(posedge clk) begin
    done_half_r <= {done_half_r[SK_LOOKUP_LATENCY-2:0], tag_head.half};
  end

  // Reads of each half, counted from the load into the request register
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      pend_up[h] = req_load && (fill_half_r == 1'(h));
      pend_down_done[h] = done_delay_r[SK_LOOKUP_LATENCY-1] &&
          (done_half_r[SK_LOOKUP_LATENCY-1] == 1'(h));
      pend_down_refuse[h] = i_rd_req_fault && (decide_head.half == 1'(h));
    end
  end

  // Reads in flight, counted from the burst's load into the request register
  always_comb begin
    outstanding_nxt = outstanding_r;
    if (req_load) begin
      outstanding_nxt = outstanding_nxt + 1'b1;
    end
    if (burst_done) begin
      outstanding_nxt = outstanding_nxt - 1'b1;
    end
    if (i_rd_req_fault) begin
      outstanding_nxt = outstanding_nxt - 1'b1;
    end
    if (req_drop) begin
      outstanding_nxt = outstanding_nxt - 1'b1;
    end
  end

  // Sequence the channel blocks of a job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= ST_IDLE;
      job_active_r <= 1'b0;
      job_stale_r <= 1'b0;
      job_r <= '0;
      cblock_r <= '0;
      cprime_r <= '0;
      fill_half_r <= 1'b0;
      issue_done_r <= '0;
      half_state_r[0] <= HALF_FREE;
      half_state_r[1] <= HALF_FREE;
      task_stale_r <= '0;
      prep_issue_r <= '0;
      prep_done_r <= '0;
      req_valid_r <= 1'b0;
      outstanding_r <= '0;
      decide_wr_r <= '0;
      decide_rd_r <= '0;
      decide_level_r <= '0;
      tag_wr_r <= '0;
      tag_rd_r <= '0;
      tag_level_r <= '0;
      beat_count_r <= '0;
      pend_r[0] <= '0;
      pend_r[1] <= '0;
      o_fault <= '0;
      leaf_r <= 1'b0;
      saved_half_r <= 1'b0;
    end else begin
      o_fault <= '0;
      outstanding_r <= outstanding_nxt;

      // Mark killed jobs
      if (i_kill[job_r.inst]) begin
        job_stale_r <= 1'b1;
      end
      for (int h = 0; h < 2; h++) begin
        if (half_state_r[h] != HALF_FREE && i_kill[task_r[h].job.inst]) begin
          task_stale_r[h] <= 1'b1;
        end
      end

      unique case (state_r)
        ST_IDLE: begin
          if (leaf_take) begin
            job_r <= '{
                inst: i_leaf.inst,
                block: BLOCK_W'(i_leaf.block - TREE_BLOCK_W'(LEAF_SHIFT_MAX / BLOCK_SAMPLES)),
                chans: i_leaf.chans,
                nf: NF_W'(1),
                sk_code: i_leaf.sk_code,
                base: i_leaf.base,
                default: '0
            };
            job_active_r <= !i_kill[i_leaf.inst];
            job_stale_r <= i_kill[i_leaf.inst];
            cblock_r <= CBLOCK_W'(i_leaf.cblock);
            leaf_r <= 1'b1;
            saved_half_r <= fill_half_r;
            fill_half_r <= i_leaf.half;
          end else if (job_take) begin
            job_r <= i_job;
            job_active_r <= !i_kill[i_job.inst];
            job_stale_r <= i_kill[i_job.inst];
            cblock_r <= '0;
            cprime_r <= CHAN_W'(i_job.nf >> 1);
            leaf_r <= 1'b0;
          end else if (job_active_r && half_state_r[fill_half_r] == HALF_FREE) begin
            // Open the next channel block, or close a killed job at once
            task_r[fill_half_r] <= '{
                job: job_r,
                cblock: cblock_r,
                nchan: nchan,
                first_of_job: (cblock_r == '0),
                last_of_job: last_cblock || job_stale_r || leaf_r,
                leaf: leaf_r
            };
            task_stale_r[fill_half_r] <= job_stale_r;
            half_state_r[fill_half_r] <= HALF_BUSY;
            issue_done_r[fill_half_r] <= job_stale_r;
            if (job_stale_r) begin
              job_active_r <= 1'b0;
              fill_half_r  <= leaf_r ? saved_half_r : !fill_half_r;
            end else if (leaf_r) begin
              state_r <= ST_BASE;
              union_lo_r <= '0;
              union_hi_r <= REL_TILE_W'(WIN_UNITS - 1);
              cblock_base_r <= job_r.base + (AXI_ADDR_W'(cblock_r) << 9);
            end else begin
              state_r <= ST_PREP;
              prep_issue_r <= '0;
              prep_done_r <= '0;
              union_lo_r <= '1;
              union_hi_r <= '0;
              cblock_base_r <= job_r.base + (AXI_ADDR_W'(cblock_r) << 9);
            end
          end
        end

        ST_PREP: begin
          if (table_read) begin
            prep_issue_r <= prep_issue_r + 1'b1;
            cprime_r <= cprime_r + CHAN_W'(job_r.nf);
          end
          if (job_stale_r && !prep_busy) begin
            state_r <= ST_ISSUE;
          end else if (prep_done_r == nchan) begin
            state_r <= ST_BASE;
          end
        end

        ST_BASE: begin
          tile_r <= union_lo_r;
          ring_row_r <= REL_TILE_W'({job_r.block, 4'd0} + BLOCK_W'(union_lo_r));
          state_r <= ST_ROW;
        end

        ST_ROW: begin
          row_addr_r <= ROW_ADDR_W'(ring_row_r) * ROW_ADDR_W'(row_bytes);
          group_r <= '0;
          state_r <= ST_ISSUE;
        end

        ST_ISSUE: begin
          if (req_load) begin
            group_r <= narrow ? GROUP_W'(burst_end[1:0]) : burst_end[GROUP_W-1:0];
            if (burst_tiles != '0) begin
              tile_r <= tile_r + REL_TILE_W'(burst_tiles);
              ring_row_r <= ring_row_r + REL_TILE_W'(burst_tiles);
              row_addr_r <= (32'(ring_row_r) + 32'(burst_tiles) >= RING_TILES) ? '0 :
                  row_addr_r + ROW_ADDR_W'(row_bytes) * ROW_ADDR_W'(burst_tiles);
            end
          end
          if (job_stale_r || issue_last) begin
            issue_done_r[fill_half_r] <= 1'b1;
            fill_half_r <= leaf_r ? saved_half_r : !fill_half_r;
            state_r <= ST_IDLE;
            cblock_r <= cblock_r + 1'b1;
            if (last_cblock || job_stale_r || leaf_r) begin
              job_active_r <= 1'b0;
            end
          end
        end

        default: state_r <= ST_IDLE;
      endcase

      // Store each channel's tile range and delay fraction
      if (prep_entry) begin
        prep_done_r <= prep_done_r + 1'b1;
        if (prep_tile_lo < union_lo_r) begin
          union_lo_r <= prep_tile_lo;
        end
        if (prep_tile_hi > union_hi_r) begin
          union_hi_r <= prep_tile_hi;
        end
      end

      // Present one burst at a time
      if (req_load) begin
        req_valid_r <= 1'b1;
        req_r.addr <= burst_addr;
        req_r.len <= AXI_LEN_W'(burst_beats - 1'b1);
        req_r.owner <= cor_owner_e'({1'b0, job_r.inst});
        req_leaf_r <= leaf_r;
        req_half_r <= fill_half_r;
        decide_mem_r[decide_wr_r] <= tag_new;
        decide_wr_r <= decide_wr_r + 1'b1;
      end else if (i_rd_req_ready || req_drop) begin
        req_valid_r <= 1'b0;
      end
      if (req_drop) begin
        decide_wr_r <= decide_wr_r - 1'b1;
      end

      // Move a checked read to the data order, drop a refused one
      if (decide_pop) begin
        decide_rd_r <= decide_rd_r + 1'b1;
      end
      if (i_rd_req_pass) begin
        tag_mem_r[tag_wr_r] <= decide_head;
        tag_wr_r <= tag_wr_r + 1'b1;
      end
      decide_level_r <= decide_level_r + (DECIDE_PTR_W + 1)'(req_load) -
          (DECIDE_PTR_W + 1)'(decide_pop) - (DECIDE_PTR_W + 1)'(req_drop);
      for (int h = 0; h < 2; h++) begin
        pend_r[h] <= pend_r[h] + OUT_W'(pend_up[h]) - OUT_W'(pend_down_done[h]) -
            OUT_W'(pend_down_refuse[h]) - OUT_W'(req_drop && req_half_r == 1'(h));
      end

      // Follow the beats of the burst at the tag head
      if (i_rd_data_valid) begin
        beat_count_r <= i_rd_last ? '0 : beat_count_r + 1'b1;
      end
      if (burst_done) begin
        tag_rd_r <= tag_rd_r + 1'b1;
      end
      tag_level_r <= tag_level_r + (TAG_PTR_W + 1)'(i_rd_req_pass) - (TAG_PTR_W + 1)'(burst_done);

      // Fault the instance of a refused burst or an error response. The
      // instance's work is then killed, and a job still issuing stops at once.
      if (read_error) begin
        o_fault[error_inst] <= 1'b1;
        if (job_active_r && error_inst == job_r.inst) begin
          job_stale_r <= 1'b1;
        end
      end
      if (i_rd_req_fault) begin
        o_fault[refuse_inst] <= 1'b1;
        if (job_active_r && refuse_inst == job_r.inst) begin
          job_stale_r <= 1'b1;
        end
      end

      // Mark halves loaded and free them on release
      for (int h = 0; h < 2; h++) begin
        if (half_state_r[h] == HALF_BUSY && issue_done_r[h] && pend_r[h] == '0) begin
          half_state_r[h] <= HALF_LOADED;
        end
        if (i_half_release[h] || i_leaf_release[h]) begin
          half_state_r[h] <= HALF_FREE;
          issue_done_r[h] <= 1'b0;
          task_stale_r[h] <= 1'b0;
        end
      end
    end
  end

  // A leaf half takes every tile of its 64 for every channel
  always_comb begin
    for (int c = 0; c < BLOCK_CHANS; c++) begin
      beat_tile_lo[c] = task_r[tag_head.half].leaf ? '0 : tile_lo[tag_head.half][c];
      beat_tile_hi[c] = task_r[tag_head.half].leaf ? REL_TILE_W'(WIN_UNITS - 1) : tile_hi[tag_head.half][c];
    end
  end

  // Place each beat in the window buffer
  cor_dedisp_beat u_beat (
      .clk(clk),
      .rst_n(rst_n),
      .i_rd_data_valid(i_rd_data_valid),
      .i_rd_data(i_rd_data),
      .i_rd_err(i_rd_err),
      .i_read(tag_head),
      .i_beat_count(beat_count_r),
      .i_nchan(task_r[tag_head.half].nchan),
      .i_cblock(SK_WORD_W'(task_r[tag_head.half].cblock)),
      .i_inst(task_r[tag_head.half].job.inst),
      .i_block(task_r[tag_head.half].job.block),
      .i_sk_code(task_r[tag_head.half].job.sk_code),
      .i_tile_lo(beat_tile_lo),
      .i_tile_hi(beat_tile_hi),
      .o_win_wr_en(o_win_wr_en),
      .o_win_wr_half(o_win_wr_half),
      .o_win_wr_bank(o_win_wr_bank),
      .o_win_wr_addr(o_win_wr_addr),
      .o_win_wr_lane_en(o_win_wr_lane_en),
      .o_win_wr_group(o_win_wr_group),
      .o_win_wr_data(o_win_wr_data),
      .o_sk_req_valid(o_sk_req_valid),
      .o_sk_req(o_sk_req)
  );

  // Outputs
  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req = req_r;
  assign o_task_stale = task_stale_r;

  // Report the oldest live block and any killed job of each instance. A leaf
  // load belongs to the tree job in the executor, which the scheduler counts
  // for its instance's oldest block, so only its stale reads are reported.
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      slot_valid[h] = (half_state_r[h] == HALF_BUSY);
      slot_leaf[h]  = task_r[h].leaf;
      slot_stale[h] = task_stale_r[h];
      slot_inst[h]  = task_r[h].job.inst;
      slot_block[h] = task_r[h].job.block;
    end
    slot_valid[2] = job_active_r;
    slot_leaf[2]  = leaf_r;
    slot_stale[2] = job_stale_r;
    slot_inst[2]  = job_r.inst;
    slot_block[2] = job_r.block;
  end

  always_comb begin
    for (int i = 0; i < NUM_INST; i++) begin
      o_reading_valid[i] = 1'b0;
      o_reading_block[i] = '0;
      o_reading_stale[i] = 1'b0;
      for (int k = 0; k < READ_SLOTS; k++) begin
        if (slot_valid[k] && slot_inst[k] == INST_W'(i)) begin
          if (slot_stale[k]) begin
            o_reading_stale[i] = 1'b1;
          end else if (slot_leaf[k]) begin
            o_reading_stale[i] = o_reading_stale[i];
          end else if (!o_reading_valid[i] || slot_block[k] < o_reading_block[i]) begin
            o_reading_valid[i] = 1'b1;
            o_reading_block[i] = slot_block[k];
          end
        end
      end
    end
  end

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      o_task_valid[h] = (half_state_r[h] == HALF_LOADED) && !task_r[h].leaf;
      o_leaf_loaded[h] = (half_state_r[h] == HALF_LOADED) && task_r[h].leaf;
      o_task[h] = task_r[h];
    end
  end

`ifndef SYNTHESIS
  // Reads in flight stay within the cap
  a_outstanding_cap :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_r <= OUT_W'(FETCH_MAX_READS));

  // Request held until taken, unless a killed leaf read is withdrawn
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_rd_req_valid && !i_rd_req_ready && !req_drop |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  // No leaf read of a killed half is handed on, and direct reads are never
  // withdrawn
  a_leaf_live :
  assert property (@(posedge clk) disable iff (!rst_n) o_rd_req_valid && req_leaf_r |-> !task_stale_r[req_half_r]);
  a_direct_kept :
  assert property (@(posedge clk) disable iff (!rst_n) req_drop |-> req_leaf_r);

  // A leaf load goes to a free half, and a half serves a direct job or
  // leaves, never both
  a_leaf_half_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_take |-> half_state_r[i_leaf.half] == HALF_FREE && !job_take);
  for (genvar h = 0; h < 2; h++) begin : g_leaf_half
    a_leaf_release_loaded :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_leaf_release[h] |-> o_leaf_loaded[h] && !i_half_release[h]);
  end

  // Every beat has a tag and every decision a waiting read
  a_beat_tagged :
  assert property (@(posedge clk) disable iff (!rst_n) i_rd_data_valid |-> tag_level_r != '0);
  a_decision_tagged :
  assert property (@(posedge clk) disable iff (!rst_n) decide_pop |-> decide_level_r != '0);
  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) !(i_rd_req_pass && i_rd_req_fault));

  // A half's read count never wraps
  for (genvar h = 0; h < 2; h++) begin : g_pend
    a_pend_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
        (pend_down_done[h] || pend_down_refuse[h]) |-> pend_r[h] != '0);
  end

  // Bursts never cross 4 KB
  a_no_page_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_rd_req_valid |-> 32'(o_rd_req.addr[11:0]) + (32'(o_rd_req.len) + 1) * BEAT_BYTES <= PAGE_BYTES);

  // Halves are released only when loaded
  a_release_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_half_release[0] |-> half_state_r[0] == HALF_LOADED);
`endif

endmodule
