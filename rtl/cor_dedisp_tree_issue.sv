// Tree entry issue, write table and leaf halves

module cor_dedisp_tree_issue
  import cor_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Checked entries
    input logic i_entry_valid,
    output logic o_entry_ready,
    input cor_tree_checked_t i_entry,

    // Current job
    input logic i_job_active,
    // The plan fields and the charge are used by the job control only
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_tree_job_t i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [JOB_SEQ_W-1:0] i_job_seq,
    input logic [NUM_INST-1:0] i_kill,

    // Source reads
    output logic o_reads_valid,
    input logic i_reads_ready,
    output cor_tree_reads_t o_reads,

    // Leaf loads
    output logic o_leaf_load_valid,
    input logic i_leaf_load_ready,
    output cor_tree_leaf_load_t o_leaf_load,
    input logic [1:0] i_leaf_loaded,
    output logic [1:0] o_leaf_release,

    // Leaf copies
    output logic o_copy_valid,
    input logic i_copy_ready,
    output cor_tree_leaf_copy_t o_copy,
    input logic i_copy_done_valid,
    input logic [SRC_SLOT_W-1:0] i_copy_done_slot,
    input logic i_copy_done_half,

    // Finished parts of each slot
    input logic i_burst_done_valid,
    input logic [SRC_SLOT_W-1:0] i_burst_done_slot,
    input logic i_burst_refuse_valid,
    input logic [SRC_SLOT_W-1:0] i_burst_refuse_slot,
    input logic i_burst_skip_valid,
    input logic [SRC_SLOT_W-1:0] i_burst_skip_slot,

    // Slots in issue order to the adder
    output logic o_order_valid,
    input logic i_order_ready,
    output logic [SRC_SLOT_W-1:0] o_order_slot,
    output logic [SRC_SLOTS-1:0] o_slot_ready,
    output logic [SRC_SLOTS-1:0] o_slot_stale,
    output cor_tree_flight_t o_flight[SRC_SLOTS],
    input logic i_slot_free_valid,
    input logic [SRC_SLOT_W-1:0] i_slot_free,

    // Write table
    input logic [TABLE_DEPTH-1:0] i_table_release,
    output logic [TABLE_COUNT_W-1:0] o_table_count,
    output logic [TABLE_DEPTH-1:0] o_table_dead,
    output logic [NUM_INST-1:0] o_write_busy,

    // No half, slot or load held
    output logic o_quiet
);

  localparam int COPY_DEPTH = 4;
  localparam int COPY_LEVEL_W = $clog2(COPY_DEPTH + 1);
  localparam int READS_DEPTH = 4;
  localparam int USE_W = 4;
  localparam int MASK_W = RING_LOG2_MAX;
  localparam int STEP_W = 9;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_KEYS,
    ST_ADDR,
    ST_GO
  } state_e;

  typedef enum logic [1:0] {
    HALF_EMPTY,
    HALF_LOADING,
    HALF_LOADED,
    HALF_RELEASE
  } half_e;

  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic [TREE_BLOCK_W-1:0] block;
    logic [CBLOCK_IDX_W-1:0] cblock;
  } half_key_t;

  state_e state_r;
  // The entry index and rule stay with the plan checks
  /* verilator lint_off UNUSEDSIGNAL */
  cor_tree_checked_t entry_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic entry_stale;

  // Keys and addresses
  logic [SLOT_IDX_W-1:0] key_a_r;
  logic [SLOT_IDX_W-1:0] key_b1_r;
  logic [SLOT_IDX_W-1:0] key_b2_r;
  logic [SLOT_IDX_W-1:0] key_d_r;
  logic split_r;
  logic merge_r;
  logic [2:0] w0_r;
  logic [WORD_OFFSET_W-1:0] offset_r;
  logic [ZERO_LIMIT_W-1:0] zero_limit_r;
  logic [LEAF_POS_W-1:0] start_a_r;
  logic [LEAF_POS_W-1:0] start_b_r;
  logic [AXI_ADDR_W-1:0] addr_a_r;
  logic [AXI_ADDR_W-1:0] addr_b1_r;
  logic [AXI_ADDR_W-1:0] addr_b2_r;
  logic [AXI_ADDR_W-1:0] addr_d_r;
  logic hit_r;

  // Write table
  logic [TABLE_DEPTH-1:0] tab_valid_r;
  logic [TABLE_DEPTH-1:0] tab_busy_r;
  logic [INST_W-1:0] tab_inst_r[TABLE_DEPTH];
  logic [SLOT_IDX_W-1:0] tab_key_r[TABLE_DEPTH];
  logic tab_free_found;
  logic [TABLE_IDX_W-1:0] tab_free;
  logic [TABLE_DEPTH-1:0] hit_vec;

  // Source slots
  logic [SRC_SLOTS-1:0] slot_busy_r;
  logic [SRC_SLOTS-1:0] slot_stale_r;
  logic [SRC_PARTS_W-1:0] parts_need_r[SRC_SLOTS];
  logic [SRC_PARTS_W-1:0] parts_done_r[SRC_SLOTS];
  logic [INST_W-1:0] slot_inst_r[SRC_SLOTS];
  cor_tree_flight_t flight_r[SRC_SLOTS];
  logic slot_free_found;
  logic [SRC_SLOT_W-1:0] slot_free;

  // Leaf halves
  half_e half_state_r[2];
  half_key_t half_key_r[2];
  logic [USE_W-1:0] half_use_r[2];
  logic load_valid_r;
  logic need_a;
  logic need_b;
  half_key_t key_leaf_a;
  half_key_t key_leaf_b;
  logic [1:0] has_a;
  logic [1:0] has_b;
  logic missing;
  half_key_t missing_key;
  logic [1:0] keep;
  logic [1:0] release_now;
  logic load_now;
  logic load_half;
  logic [1:0] idle_release;
  logic load_withdraw;

  // Issue resources
  logic go;
  logic drop;
  logic room;
  logic reads_ready;
  logic copy_ready;
  logic [COPY_LEVEL_W-1:0] copy_level;
  logic order_ready;
  cor_tree_reads_t reads_new;
  logic [1:0] copies_valid;
  cor_tree_leaf_copy_t copy_new[2];
  logic copy_push;
  logic copy_sel_r;
  logic copy_fifo_valid;
  logic copy_pop;
  logic [2*$bits(cor_tree_leaf_copy_t)+1:0] copy_word;
  logic [SRC_PARTS_W-1:0] parts_new;

  // Sequence one entry at a time through keys, addresses and the table check
  assign entry_stale   = !i_job_active || (entry_r.seq != i_job_seq) || i_kill[i_job.inst];
  assign o_entry_ready = (state_r == ST_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      unique case (state_r)
        ST_IDLE: begin
          if (i_entry_valid) begin
            state_r <= ST_KEYS;
          end
        end
        ST_KEYS: state_r <= ST_ADDR;
        ST_ADDR: state_r <= ST_GO;
        ST_GO: begin
          if (go || drop) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_r == ST_IDLE && i_entry_valid) begin
      entry_r <= i_entry;
    end
  end

  // Slot keys of the sources and the destination
  always_ff @(posedge clk) begin
    logic [MASK_W-1:0] block_lo;
    logic [MASK_W-1:0] first_lo;
    logic [MASK_W-1:0] mask_a;
    logic [MASK_W-1:0] mask_b;
    logic [MASK_W-1:0] mask_d;
    logic [7:0] rest;
    logic signed [SHIFT_W+1:0] reach;
    if (state_r == ST_KEYS) begin
      block_lo = i_job.block[MASK_W-1:0];
      mask_a = MASK_W'((1 << entry_r.entry.src_a.ring) - 1);
      mask_b = MASK_W'((1 << entry_r.entry.src_b.ring) - 1);
      mask_d = MASK_W'((1 << entry_r.entry.dest_ring) - 1);
      rest = 8'(0) - entry_r.entry.shift[7:0];
      first_lo = block_lo - MASK_W'(entry_r.entry.shift[SHIFT_W-1:8]) -
          MASK_W'(entry_r.entry.shift[7:0] != '0);
      key_a_r <= SLOT_IDX_W'(entry_r.entry.src_a.index) + SLOT_IDX_W'(block_lo & mask_a);
      key_b1_r <= SLOT_IDX_W'(entry_r.entry.src_b.index) + SLOT_IDX_W'(first_lo & mask_b);
      key_b2_r <= SLOT_IDX_W'(entry_r.entry.src_b.index) + SLOT_IDX_W'(MASK_W'(first_lo + 1'b1) & mask_b);
      key_d_r <= SLOT_IDX_W'(entry_r.entry.dest_row) + SLOT_IDX_W'(block_lo & mask_d);
      split_r <= (entry_r.entry.shift[7:0] != '0);
      merge_r <= (entry_r.entry.shift[7:0] != '0) && ((first_lo & mask_b) != mask_b) &&
          (((entry_r.entry.src_b.index[2:0] + 3'(first_lo & mask_b))) != 3'd7);
      w0_r <= rest[7:5];
      offset_r <= entry_r.entry.src_b.is_row ? rest[WORD_OFFSET_W-1:0] : '0;
      start_a_r <= {i_job.block[1:0], 8'd0};
      start_b_r <= {i_job.block[1:0], 8'd0} - entry_r.entry.shift[LEAF_POS_W-1:0];

      // Samples before the stream's start read as zero
      reach = (SHIFT_W + 2)'(entry_r.entry.shift) - (SHIFT_W + 2)'({i_job.block[3:0], 8'd0});
      if (i_job.block >= TREE_BLOCK_W'(16) || reach <= 0) begin
        zero_limit_r <= '0;
      end else if (reach >= (SHIFT_W + 2)'(TREE_ROW_SAMPLES)) begin
        zero_limit_r <= ZERO_LIMIT_W'(TREE_ROW_SAMPLES);
      end else begin
        zero_limit_r <= ZERO_LIMIT_W'(reach);
      end
    end
  end

  // Burst addresses
  always_ff @(posedge clk) begin
    if (state_r == ST_ADDR) begin
      addr_a_r  <= i_job.state_addr + (AXI_ADDR_W'(key_a_r) << STEP_W);
      addr_b1_r <= i_job.state_addr + (AXI_ADDR_W'(key_b1_r) << STEP_W) + (AXI_ADDR_W'(w0_r) << 6);
      addr_b2_r <= i_job.state_addr + (AXI_ADDR_W'(key_b2_r) << STEP_W);
      addr_d_r  <= i_job.state_addr + (AXI_ADDR_W'(key_d_r) << STEP_W);
    end
  end

  // Compare the source slots with every unanswered write
  always_comb begin
    for (int t = 0; t < TABLE_DEPTH; t++) begin
      hit_vec[t] = tab_valid_r[t] && (tab_inst_r[t] == i_job.inst) &&
          ((entry_r.entry.src_a.is_row && tab_key_r[t] == key_a_r) ||
           (entry_r.entry.src_b.is_row && tab_key_r[t] == key_b1_r) ||
           (entry_r.entry.src_b.is_row && split_r && tab_key_r[t] == key_b2_r));
    end
  end

  always_ff @(posedge clk) begin
    hit_r <= |hit_vec;
  end

  // Free table entry and free source slot
  always_comb begin
    tab_free_found = 1'b0;
    tab_free = '0;
    for (int t = TABLE_DEPTH - 1; t >= 0; t--) begin
      if (!tab_valid_r[t] && !tab_busy_r[t]) begin
        tab_free_found = 1'b1;
        tab_free = TABLE_IDX_W'(t);
      end
    end
    slot_free_found = 1'b0;
    slot_free = '0;
    for (int s = SRC_SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_r[s]) begin
        slot_free_found = 1'b1;
        slot_free = SRC_SLOT_W'(s);
      end
    end
  end

  // Leaf channel blocks the entry needs
  assign need_a = !entry_r.entry.src_a.is_row;
  assign need_b = !entry_r.entry.src_b.is_row;
  assign key_leaf_a = '{
          inst: i_job.inst,
          block: i_job.block,
          cblock: CBLOCK_IDX_W'(entry_r.entry.src_a.index[CHAN_W-1:5])
      };
  assign key_leaf_b = '{
          inst: i_job.inst,
          block: i_job.block,
          cblock: CBLOCK_IDX_W'(entry_r.entry.src_b.index[CHAN_W-1:5])
      };

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      logic present;
      present  = (half_state_r[h] == HALF_LOADING) || (half_state_r[h] == HALF_LOADED);
      has_a[h] = present && (half_key_r[h] == key_leaf_a);
      has_b[h] = present && (half_key_r[h] == key_leaf_b);
      keep[h]  = (need_a && has_a[h]) || (need_b && has_b[h]);
    end
    missing = (need_a && (has_a == '0)) || (need_b && (has_b == '0));
    missing_key = (need_a && (has_a == '0)) ? key_leaf_a : key_leaf_b;
  end

  // Load a missing channel block into an empty half, or release a half that
  // no queued copy uses. At the end of a job every unused half is given back.
  always_comb begin
    release_now = '0;
    load_now = 1'b0;
    load_half = 1'b0;
    idle_release = '0;
    for (int h = 0; h < 2; h++) begin
      idle_release[h] = !i_job_active && (half_state_r[h] == HALF_LOADED) && (half_use_r[h] == '0);
    end
    if (state_r == ST_GO && !entry_stale && missing) begin
      if (half_state_r[0] == HALF_EMPTY || half_state_r[1] == HALF_EMPTY) begin
        load_half = (half_state_r[0] != HALF_EMPTY);
        load_now  = !load_valid_r;
      end else begin
        for (int h = 1; h >= 0; h--) begin
          if (half_state_r[h] == HALF_LOADED && half_use_r[h] == '0 && !keep[h]) begin
            release_now = '0;
            release_now[h] = 1'b1;
          end
        end
      end
    end
    release_now = release_now | idle_release;
  end

  // Withdraw a load that waits when its job ends or its instance is killed,
  // so that the fetch issues no read for it
  assign load_withdraw = load_valid_r && !i_leaf_load_ready && (!i_job_active || i_kill[o_leaf_load.inst]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid_r   <= 1'b0;
      o_leaf_release <= '0;
      for (int h = 0; h < 2; h++) begin
        half_state_r[h] <= HALF_EMPTY;
        half_key_r[h]   <= '0;
        half_use_r[h]   <= '0;
      end
    end else begin
      o_leaf_release <= release_now;
      if (load_now) begin
        load_valid_r <= 1'b1;
        o_leaf_load <= '{
            inst: missing_key.inst,
            block: missing_key.block,
            cblock: missing_key.cblock,
            half: load_half,
            base: i_job.base,
            chans: i_job.chans,
            sk_code: i_job.sk_code
        };
        half_key_r[load_half] <= missing_key;
      end else if (i_leaf_load_ready || load_withdraw) begin
        load_valid_r <= 1'b0;
      end
      for (int h = 0; h < 2; h++) begin
        logic [USE_W-1:0] use_nxt;
        unique case (half_state_r[h])
          HALF_EMPTY: begin
            if (load_now && load_half == 1'(h)) begin
              half_state_r[h] <= HALF_LOADING;
            end
          end
          HALF_LOADING: begin
            if (load_withdraw && o_leaf_load.half == 1'(h)) begin
              half_state_r[h] <= HALF_EMPTY;
            end else if (i_leaf_loaded[h]) begin
              half_state_r[h] <= HALF_LOADED;
            end
          end
          HALF_LOADED: begin
            if (release_now[h]) begin
              half_state_r[h] <= HALF_RELEASE;
            end
          end
          default: begin
            if (!i_leaf_loaded[h]) begin
              half_state_r[h] <= HALF_EMPTY;
            end
          end
        endcase
        use_nxt = half_use_r[h];
        if (go) begin
          use_nxt = use_nxt + USE_W'(need_a && has_a[h]) + USE_W'(need_b && has_b[h]);
        end
        if (i_copy_done_valid && i_copy_done_half == 1'(h)) begin
          use_nxt = use_nxt - 1'b1;
        end
        half_use_r[h] <= use_nxt;
      end
    end
  end

  assign o_leaf_load_valid = load_valid_r;

  // Source bursts of the entry
  always_comb begin
    reads_new = '0;
    for (int k = 0; k < ENTRY_BURSTS; k++) begin
      reads_new.burst[k].slot = slot_free;
      reads_new.burst[k].inst = i_job.inst;
    end
    if (entry_r.entry.src_a.is_row) begin
      reads_new.valid[0] = 1'b1;
      reads_new.burst[0].addr = addr_a_r;
      reads_new.burst[0].len = BURST_LEN_W'(ROW_SLOT_BEATS - 1);
      reads_new.burst[0].side = 1'b0;
      reads_new.burst[0].word = '0;
    end
    if (entry_r.entry.src_b.is_row) begin
      reads_new.valid[1] = 1'b1;
      reads_new.burst[1].addr = addr_b1_r;
      reads_new.burst[1].side = 1'b1;
      reads_new.burst[1].word = '0;
      reads_new.burst[2].addr = addr_b2_r;
      reads_new.burst[2].side = 1'b1;
      if (!split_r) begin
        reads_new.burst[1].len = BURST_LEN_W'(ROW_SLOT_BEATS - 1);
      end else if (merge_r) begin
        reads_new.burst[1].len = BURST_LEN_W'(ROW_SLOT_BEATS);
      end else begin
        reads_new.valid[2] = 1'b1;
        reads_new.burst[1].len = BURST_LEN_W'(ROW_SLOT_BEATS - 1) - BURST_LEN_W'(w0_r);
        reads_new.burst[2].len = BURST_LEN_W'(w0_r);
        reads_new.burst[2].word = SRC_WORD_W'(ROW_SLOT_BEATS) - SRC_WORD_W'(w0_r);
      end
    end
  end

  // Leaf copies of the entry
  always_comb begin
    copies_valid = {need_b, need_a};
    copy_new[0] = '{
        slot: slot_free,
        side: 1'b0,
        half: has_a[1],
        chan: CHAN_W'(entry_r.entry.src_a.index),
        start: start_a_r
    };
    copy_new[1] = '{
        slot: slot_free,
        side: 1'b1,
        half: has_b[1],
        chan: CHAN_W'(entry_r.entry.src_b.index),
        start: start_b_r
    };
  end

  assign parts_new = SRC_PARTS_W'(reads_new.valid[0]) + SRC_PARTS_W'(reads_new.valid[1]) +
      SRC_PARTS_W'(reads_new.valid[2]) + SRC_PARTS_W'(need_a) + SRC_PARTS_W'(need_b);

  // Issue once no source waits for a write and every resource is free
  assign room = slot_free_found && (entry_r.entry.root || tab_free_found) &&
      (reads_ready || reads_new.valid == '0) && (copy_ready || copies_valid == '0) && order_ready;
  assign drop = (state_r == ST_GO) && entry_stale;
  assign go = (state_r == ST_GO) && !entry_stale && !hit_r && !missing && room;

  // Write table, entered at the issue, left at the answer or at a kill
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tab_valid_r <= '0;
      tab_busy_r  <= '0;
    end else begin
      for (int t = 0; t < TABLE_DEPTH; t++) begin
        if (i_kill[tab_inst_r[t]]) begin
          tab_valid_r[t] <= 1'b0;
        end
        if (i_table_release[t]) begin
          tab_valid_r[t] <= 1'b0;
          tab_busy_r[t]  <= 1'b0;
        end
      end
      if (go && !entry_r.entry.root) begin
        tab_valid_r[tab_free] <= 1'b1;
        tab_busy_r[tab_free]  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (go && !entry_r.entry.root) begin
      tab_inst_r[tab_free] <= i_job.inst;
      tab_key_r[tab_free]  <= key_d_r;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_write_busy  <= '0;
      o_table_count <= '0;
    end else begin
      for (int i = 0; i < NUM_INST; i++) begin
        logic busy;
        busy = 1'b0;
        for (int t = 0; t < TABLE_DEPTH; t++) begin
          busy = busy || (tab_busy_r[t] && tab_inst_r[t] == INST_W'(i));
        end
        o_write_busy[i] <= busy;
      end
      // Count writes entered and left rather than busy entries, so that a
      // write entered into a busy entry shows as more writes than entries
      o_table_count <= o_table_count + TABLE_COUNT_W'(go && !entry_r.entry.root) -
          TABLE_COUNT_W'($countones(i_table_release & tab_busy_r));
    end
  end

  // Source slots, taken at the issue and given back by the adder
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_r  <= '0;
      slot_stale_r <= '0;
      for (int s = 0; s < SRC_SLOTS; s++) begin
        parts_done_r[s] <= '0;
        parts_need_r[s] <= '0;
        slot_inst_r[s]  <= '0;
      end
    end else begin
      for (int s = 0; s < SRC_SLOTS; s++) begin
        parts_done_r[s] <= parts_done_r[s] +
            SRC_PARTS_W'(i_burst_done_valid && i_burst_done_slot == SRC_SLOT_W'(s)) +
            SRC_PARTS_W'(i_burst_refuse_valid && i_burst_refuse_slot == SRC_SLOT_W'(s)) +
            SRC_PARTS_W'(i_burst_skip_valid && i_burst_skip_slot == SRC_SLOT_W'(s)) +
            SRC_PARTS_W'(i_copy_done_valid && i_copy_done_slot == SRC_SLOT_W'(s));
        if (slot_busy_r[s] && i_kill[slot_inst_r[s]]) begin
          slot_stale_r[s] <= 1'b1;
        end
      end
      if (i_slot_free_valid) begin
        slot_busy_r[i_slot_free] <= 1'b0;
      end
      if (go) begin
        slot_busy_r[slot_free]  <= 1'b1;
        slot_stale_r[slot_free] <= 1'b0;
        parts_need_r[slot_free] <= parts_new;
        parts_done_r[slot_free] <= '0;
        slot_inst_r[slot_free]  <= i_job.inst;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      flight_r[slot_free] <= '{
          inst: i_job.inst,
          root: entry_r.entry.root,
          halve: entry_r.entry.halve,
          offset: offset_r,
          zero_limit: zero_limit_r,
          dest_addr: addr_d_r,
          table_idx: tab_free,
          block: i_job.block,
          trial: entry_r.trial,
          sweep: SWEEP_W'(entry_r.entry.dest_row),
          last_of_job: entry_r.last_of_job,
          last_of_block: i_job.last_of_block,
          seq: entry_r.seq
      };
    end
  end

  always_comb begin
    for (int s = 0; s < SRC_SLOTS; s++) begin
      o_slot_ready[s] = slot_busy_r[s] && (parts_done_r[s] == parts_need_r[s]);
      o_flight[s] = flight_r[s];
    end
  end

  assign o_slot_stale = slot_stale_r;

  // A table entry that a kill left busy names a row whose write must not be
  // issued any more
  assign o_table_dead = tab_busy_r & ~tab_valid_r;

  assign o_quiet = (half_state_r[0] == HALF_EMPTY) && (half_state_r[1] == HALF_EMPTY) && !load_valid_r &&
      (slot_busy_r == '0) && (state_r == ST_IDLE);

  // Reads, copies and the slot order, one word per issued entry
  cor_fifo #(
      .WIDTH($bits(cor_tree_reads_t)),
      .DEPTH(READS_DEPTH)
  ) u_reads (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(go && reads_new.valid != '0),
      .o_ready(reads_ready),
      .i_data(reads_new),
      .o_valid(o_reads_valid),
      .i_ready(i_reads_ready),
      .o_data(o_reads),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_level()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign copy_push = go && (copies_valid != '0);

  cor_fifo #(
      .WIDTH(2 * $bits(cor_tree_leaf_copy_t) + 2),
      .DEPTH(COPY_DEPTH)
  ) u_copies (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(copy_push),
      .o_ready(copy_ready),
      .i_data({copies_valid, copy_new[1], copy_new[0]}),
      .o_valid(copy_fifo_valid),
      .i_ready(copy_pop),
      .o_data(copy_word),
      .o_level(copy_level)
  );

  // Hand the copies of a word out one by one
  always_comb begin
    logic [1:0] valid_bits;
    cor_tree_leaf_copy_t first;
    cor_tree_leaf_copy_t second;
    {valid_bits, second, first} = copy_word;
    o_copy_valid = copy_fifo_valid;
    if (!valid_bits[0] || copy_sel_r) begin
      o_copy = second;
    end else begin
      o_copy = first;
    end
    copy_pop = copy_fifo_valid && i_copy_ready && (copy_sel_r || !valid_bits[1] || !valid_bits[0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_sel_r <= 1'b0;
    end else if (o_copy_valid && i_copy_ready) begin
      copy_sel_r <= !copy_pop;
    end
  end

  cor_fifo #(
      .WIDTH(SRC_SLOT_W),
      .DEPTH(SRC_SLOTS)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(go),
      .o_ready(order_ready),
      .i_data(slot_free),
      .o_valid(o_order_valid),
      .i_ready(i_order_ready),
      .o_data(o_order_slot),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_level()
      /* verilator lint_on PINCONNECTEMPTY */
  );

`ifndef SYNTHESIS
  // No read of a row whose write is unanswered
  a_no_read_after_unanswered :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> hit_vec == '0);

  // Slot of block b of a row with offset r and ring length 2^ring, r + (b mod L)
  function automatic logic [SLOT_IDX_W-1:0] plan_slot(
      logic [ROW_OFFSET_W-1:0] row, logic [RING_LOG2_W-1:0] ring, logic [TREE_BLOCK_W-1:0] block);
    return SLOT_IDX_W'(row) + SLOT_IDX_W'(block & TREE_BLOCK_W'((1 << ring) - 1));
  endfunction

  // Slots the issued entry reads and writes, from its plan fields. Source B
  // with shift s reads block b - ceil(s / 256) and, unless s is a multiple
  // of 256, the block after it.
  logic [TREE_BLOCK_W-1:0] plan_back;
  logic plan_split;
  logic [SLOT_IDX_W-1:0] plan_a;
  logic [SLOT_IDX_W-1:0] plan_b1;
  logic [SLOT_IDX_W-1:0] plan_b2;
  logic [SLOT_IDX_W-1:0] plan_d;

  assign plan_split = entry_r.entry.shift[7:0] != '0;
  assign plan_back = i_job.block - TREE_BLOCK_W'(entry_r.entry.shift[SHIFT_W-1:8]) - TREE_BLOCK_W'(plan_split);
  assign plan_a = plan_slot(entry_r.entry.src_a.index, entry_r.entry.src_a.ring, i_job.block);
  assign plan_b1 = plan_slot(entry_r.entry.src_b.index, entry_r.entry.src_b.ring, plan_back);
  assign plan_b2 = plan_slot(entry_r.entry.src_b.index, entry_r.entry.src_b.ring, plan_back + 1'b1);
  assign plan_d = plan_slot(entry_r.entry.dest_row, entry_r.entry.dest_ring, i_job.block);

  // Shadow of the write table, keyed by the plan's slots. An entry holds
  // from its issue until the write unit releases it or its instance is
  // killed.
  logic [TABLE_DEPTH-1:0] shadow_valid_r;
  logic [INST_W-1:0] shadow_inst_r[TABLE_DEPTH];
  logic [SLOT_IDX_W-1:0] shadow_slot_r[TABLE_DEPTH];
  logic [TABLE_DEPTH-1:0] shadow_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid_r <= '0;
    end else begin
      for (int t = 0; t < TABLE_DEPTH; t++) begin
        if (i_table_release[t] || i_kill[shadow_inst_r[t]]) begin
          shadow_valid_r[t] <= 1'b0;
        end
      end
      if (go && !entry_r.entry.root) begin
        shadow_valid_r[tab_free] <= 1'b1;
        shadow_inst_r[tab_free]  <= i_job.inst;
        shadow_slot_r[tab_free]  <= plan_d;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < TABLE_DEPTH; t++) begin
      shadow_hit[t] = shadow_valid_r[t] && (shadow_inst_r[t] == i_job.inst) &&
          ((entry_r.entry.src_a.is_row && shadow_slot_r[t] == plan_a) ||
           (entry_r.entry.src_b.is_row && (shadow_slot_r[t] == plan_b1 || (plan_split && shadow_slot_r[t] == plan_b2))));
    end
  end

  // No entry is issued that reads a slot of an unreleased row write of its
  // instance, and no entry takes a table place that is still held
  a_no_read_of_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> shadow_hit == '0);
  a_table_place_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      go && !entry_r.entry.root |-> !shadow_valid_r[tab_free]);

  // An instance stays write-busy while a table entry of it is busy
  for (genvar t = 0; t < TABLE_DEPTH; t++) begin : g_busy
    logic busy_r;
    logic [INST_W-1:0] busy_inst_r;

    always_ff @(posedge clk) begin
      busy_r <= rst_n && tab_busy_r[t];
      busy_inst_r <= tab_inst_r[t];
    end

    a_write_busy_held :
    assert property (@(posedge clk) disable iff (!rst_n) busy_r |-> o_write_busy[busy_inst_r]);
  end

  // A kill leaves no hazard of the instance in the table
  for (genvar t = 0; t < TABLE_DEPTH; t++) begin : g_table
    a_kill_drops_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && i_kill[tab_inst_r[t]] && !(go && tab_free == TABLE_IDX_W'(t)) |=> !tab_valid_r[t]);
    a_valid_busy :
    assert property (@(posedge clk) disable iff (!rst_n) tab_valid_r[t] |-> tab_busy_r[t]);

    // A released entry, answered, refused or dropped, is gone a clock later
    a_release_leaves :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_table_release[t] |=> !tab_busy_r[t] && !tab_valid_r[t]);
  end

  // Released entries and slots were taken
  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (i_table_release & ~tab_busy_r) == '0);
  a_slot_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) i_slot_free_valid |-> slot_busy_r[i_slot_free]);

  // Parts of a slot never pass their count
  for (genvar s = 0; s < SRC_SLOTS; s++) begin : g_slot
    a_parts_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_busy_r[s] |-> parts_done_r[s] <= parts_need_r[s]);
  end

  // Queues never overflow
  a_copy_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && copy_push |-> copy_ready);
  a_copy_level :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(copy_level) <= COPY_DEPTH);
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && go |-> order_ready);

  // Halves are released only when loaded and unused
  for (genvar h = 0; h < 2; h++) begin : g_half
    a_release_unused :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_now[h] |-> half_state_r[h] == HALF_LOADED && half_use_r[h] == '0);
    a_use_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_copy_done_valid && i_copy_done_half == 1'(h) |-> half_use_r[h] != '0);
  end

  // Load request held until taken or withdrawn
  a_load_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_leaf_load_valid && !i_leaf_load_ready && !load_withdraw |=> o_leaf_load_valid && $stable(
      o_leaf_load
  ));

  // No load of an ended job or a killed instance is handed on after the kill
  a_load_live :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && load_withdraw |=> !o_leaf_load_valid);
`endif

endmodule
