// Tree write table proof wrapper

module cor_formal_tree
  import cor_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Plan checks and job control
    input logic i_entry_valid,
    input cor_tree_checked_t i_entry,
    input logic i_job_active,
    input cor_tree_job_t i_job,
    input logic [JOB_SEQ_W-1:0] i_job_seq,
    input logic [NUM_INST-1:0] i_kill,

    // Read unit, leaf units and adder slots
    input logic i_reads_ready,
    input logic i_leaf_load_ready,
    input logic [1:0] i_leaf_loaded,
    input logic i_copy_ready,
    input logic i_copy_done_valid,
    input logic [SRC_SLOT_W-1:0] i_copy_done_slot,
    input logic i_copy_done_half,
    input logic i_burst_done_valid,
    input logic [SRC_SLOT_W-1:0] i_burst_done_slot,
    input logic i_burst_refuse_valid,
    input logic [SRC_SLOT_W-1:0] i_burst_refuse_slot,
    input logic i_burst_skip_valid,
    input logic [SRC_SLOT_W-1:0] i_burst_skip_slot,
    input logic i_order_ready,
    input logic i_slot_free_valid,
    input logic [SRC_SLOT_W-1:0] i_slot_free,

    // Adder rows
    input logic i_drop_valid,
    input logic [TABLE_IDX_W-1:0] i_drop_idx,
    input logic i_start,
    input logic i_req_valid,
    input logic [TABLE_IDX_W-1:0] i_req_idx,
    input logic [AXI_ADDR_W-1:0] i_req_addr,
    input logic i_data_valid,

    // Memory write client
    input logic i_wr_req_ready,
    input logic i_wr_data_ready,
    input logic i_wr_resp_valid,
    input logic i_wr_resp_err,
    input logic i_wr_req_fault,
    input logic i_wr_req_pass,

    // Solver's choice of the tracked row write
    input logic i_tag
);

  localparam int COUNT_W = TABLE_IDX_W + 2;
  localparam int BEATS_W = 8;
  // Issue states
  localparam logic [1:0] ISSUE_IDLE = 2'd0;
  localparam logic [1:0] ISSUE_KEYS = 2'd1;
  localparam logic [1:0] ISSUE_GO = 2'd3;

  typedef enum logic [2:0] {
    TAG_IDLE,
    TAG_TABLE,
    TAG_QUEUE,
    TAG_DECIDE,
    TAG_ANSWER
  } tag_e;

  // Units
  logic entry_ready;
  logic [NUM_INST-1:0] kill;
  logic [NUM_INST-1:0] write_fault;
  logic [TABLE_DEPTH-1:0] write_release;
  logic [TABLE_DEPTH-1:0] table_release;
  logic [TABLE_DEPTH-1:0] table_dead;
  logic [NUM_INST-1:0] write_busy;
  logic write_room;
  logic wr_req_valid;
  cor_mem_req_t wr_req;
  cor_tree_write_t write_req;

  // Kills from outside and from the write unit's own faults, as in the
  // executor
  assign kill = i_kill | write_fault;

  // Dropped rows leave the table as in the executor
  always_comb begin
    table_release = write_release;
    if (i_drop_valid) begin
      table_release[i_drop_idx] = 1'b1;
    end
  end

  cor_dedisp_tree_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .i_entry_valid(i_entry_valid),
      .o_entry_ready(entry_ready),
      .i_entry(i_entry),
      .i_job_active(i_job_active),
      .i_job(i_job),
      .i_job_seq(i_job_seq),
      .i_kill(kill),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_reads_valid(),
      .i_reads_ready(i_reads_ready),
      .o_reads(),
      .o_leaf_load_valid(),
      .i_leaf_load_ready(i_leaf_load_ready),
      .o_leaf_load(),
      .i_leaf_loaded(i_leaf_loaded),
      .o_leaf_release(),
      .o_copy_valid(),
      .i_copy_ready(i_copy_ready),
      .o_copy(),
      .i_copy_done_valid(i_copy_done_valid),
      .i_copy_done_slot(i_copy_done_slot),
      .i_copy_done_half(i_copy_done_half),
      .i_burst_done_valid(i_burst_done_valid),
      .i_burst_done_slot(i_burst_done_slot),
      .i_burst_refuse_valid(i_burst_refuse_valid),
      .i_burst_refuse_slot(i_burst_refuse_slot),
      .i_burst_skip_valid(i_burst_skip_valid),
      .i_burst_skip_slot(i_burst_skip_slot),
      .o_order_valid(),
      .i_order_ready(i_order_ready),
      .o_order_slot(),
      .o_slot_ready(),
      .o_slot_stale(),
      .o_flight(),
      .i_slot_free_valid(i_slot_free_valid),
      .i_slot_free(i_slot_free),
      .i_table_release(table_release),
      .o_table_count(),
      .o_table_dead(table_dead),
      .o_write_busy(write_busy),
      .o_quiet()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The adder's request names its table entry and that entry's instance
  logic [INST_W-1:0] entry_inst_r[TABLE_DEPTH];

  assign write_req = '{addr: i_req_addr, inst: entry_inst_r[i_req_idx], table_idx: i_req_idx};

  cor_dedisp_tree_write u_write (
      .clk(clk),
      .rst_n(rst_n),
      .o_room(write_room),
      .i_start(i_start),
      .i_req_valid(i_req_valid),
      .i_req(write_req),
      .i_data_valid(i_data_valid),
      .i_data('0),
      .i_table_dead(table_dead),
      .o_wr_req_valid(wr_req_valid),
      .i_wr_req_ready(i_wr_req_ready),
      .o_wr_req(wr_req),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_wr_data_valid(),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_wr_resp_valid(i_wr_resp_valid),
      .i_wr_resp_err(i_wr_resp_err),
      .i_wr_req_fault(i_wr_req_fault),
      .i_wr_req_pass(i_wr_req_pass),
      .o_table_release(write_release),
      .o_fault(write_fault)
  );

  // Start in reset
  logic started_r;
  logic live_r;

  cor_formal_start u_start (
      .clk(clk),
      .rst_n(rst_n),
      .o_started(started_r),
      .o_live(live_r)
  );

  // Entry issue and the write request hand-on, the points the proof checks
  logic go;
  logic [TABLE_IDX_W-1:0] go_idx;
  logic go_write;
  logic entry_take;
  logic req_take;
  logic req_leave;

  assign go = u_issue.go;
  assign go_idx = u_issue.tab_free;
  assign go_write = go && !u_issue.entry_r.entry.root;
  assign entry_take = i_entry_valid && entry_ready;
  assign req_take = wr_req_valid && i_wr_req_ready;
  assign req_leave = req_take || u_write.req_drop;

  // Job control contract: a job keeps its instance, block and sequence
  // number until the next job is taken, which counts the number up by one,
  // and entries come only for the current job
  logic [JOB_SEQ_W-1:0] job_seq_r;
  logic job_active_r;
  logic [INST_W-1:0] job_inst_r;
  logic [TREE_BLOCK_W-1:0] job_block_r;

  always_ff @(posedge clk) begin
    job_seq_r <= i_job_seq;
    job_active_r <= i_job_active;
    job_inst_r <= i_job.inst;
    job_block_r <= i_job.block;
  end

  always_comb begin
    if (started_r && rst_n && live_r) begin
      if (i_job_seq == job_seq_r) begin
        assume (i_job.inst == job_inst_r && i_job.block == job_block_r);
        assume (!i_job_active || job_active_r);
      end else begin
        assume (i_job_seq == job_seq_r + 1'b1);
        assume (i_job_active);
      end
    end
    if (i_entry_valid) begin
      assume (i_job_active && i_entry.seq == i_job_seq && i_entry.rule == PLAN_OK);
    end
  end

  // Plan rule 4: ring lengths of state rows and destinations up to 2^5
  always_comb begin
    if (i_entry_valid) begin
      assume (!i_entry.entry.src_a.is_row || 32'(i_entry.entry.src_a.ring) <= RING_LOG2_MAX);
      assume (!i_entry.entry.src_b.is_row || 32'(i_entry.entry.src_b.ring) <= RING_LOG2_MAX);
      assume (i_entry.entry.root || 32'(i_entry.entry.dest_ring) <= RING_LOG2_MAX);
    end
  end

  // Adder contract. A table entry waits for its row from its issue until
  // the adder hands the row's request on or drops the row, which it does
  // only after a kill of the entry's instance. Each row reserves room with
  // a start and then sends one request and eight beats.
  logic [TABLE_DEPTH-1:0] pending_r;
  logic [TABLE_DEPTH-1:0] killed_r;
  logic [COUNT_W-1:0] started_rows_r;
  logic [BEATS_W-1:0] beats_owed_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_r <= '0;
      killed_r <= '0;
      started_rows_r <= '0;
      beats_owed_r <= '0;
    end else begin
      for (int t = 0; t < TABLE_DEPTH; t++) begin
        if (kill[entry_inst_r[t]]) begin
          killed_r[t] <= 1'b1;
        end
        if ((i_req_valid && i_req_idx == TABLE_IDX_W'(t)) || (i_drop_valid && i_drop_idx == TABLE_IDX_W'(t))) begin
          pending_r[t] <= 1'b0;
        end
      end
      if (go_write) begin
        pending_r[go_idx] <= 1'b1;
        killed_r[go_idx]  <= 1'b0;
      end
      started_rows_r <= started_rows_r + COUNT_W'(i_start) - COUNT_W'(i_req_valid);
      beats_owed_r <= beats_owed_r + (i_start ? BEATS_W'(ROW_SLOT_BEATS) : '0) - BEATS_W'(i_data_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (go_write) begin
      entry_inst_r[go_idx] <= i_job.inst;
    end
  end

  always_comb begin
    if (i_start) begin
      assume (write_room);
    end
    if (i_req_valid) begin
      assume (pending_r[i_req_idx] && started_rows_r != '0);
    end
    if (i_drop_valid) begin
      assume (pending_r[i_drop_idx] && killed_r[i_drop_idx]);
      assume (!(i_req_valid && i_req_idx == i_drop_idx));
    end
    if (i_data_valid) begin
      assume (beats_owed_r != '0);
    end
  end

  // Memory contract: the port decides the taken requests in order, one per
  // clock, and the responses of the passed ones come back in order, as
  // they do for one AXI ID
  logic [COUNT_W-1:0] undecided_r;
  logic [COUNT_W-1:0] unanswered_r;
  logic decide;

  assign decide = i_wr_req_pass || i_wr_req_fault;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      undecided_r  <= '0;
      unanswered_r <= '0;
    end else begin
      undecided_r  <= undecided_r + COUNT_W'(req_take) - COUNT_W'(decide);
      unanswered_r <= unanswered_r + COUNT_W'(i_wr_req_pass) - COUNT_W'(i_wr_resp_valid);
    end
  end

  // The port holds at most as many writes of the client as the table has
  // entries, as its cap of 6 does at the shipped 16 entries
  always_comb begin
    if (i_wr_req_ready) begin
      assume (32'(undecided_r) + 32'(unanswered_r) < TABLE_DEPTH);
    end
  end

  always_comb begin
    assume (!(i_wr_req_pass && i_wr_req_fault));
    if (decide) begin
      assume (undecided_r != '0);
    end
    if (i_wr_resp_valid) begin
      assume (unanswered_r != '0);
    end
  end

  // Slots an entry writes and reads, by the plan's rules: row r with ring
  // length L keeps block b in slot r + (b mod L), and source B read with
  // shift s covers blocks b - ceil(s / 256) and, unless s is a multiple of
  // 256, the block after it
  cor_tree_entry_t ent_r;

  always_ff @(posedge clk) begin
    if (entry_take) begin
      ent_r <= i_entry.entry;
    end
  end

  function automatic logic [SLOT_IDX_W-1:0] slot_of(
      logic [ROW_OFFSET_W-1:0] row, logic [RING_LOG2_W-1:0] ring, logic [TREE_BLOCK_W-1:0] block);
    logic [TREE_BLOCK_W-1:0] mask;
    mask = TREE_BLOCK_W'((1 << ring) - 1);
    return SLOT_IDX_W'(row) + SLOT_IDX_W'(block & mask);
  endfunction

  logic [TREE_BLOCK_W-1:0] back_block;
  logic b_two;
  logic [SLOT_IDX_W-1:0] dest_slot;
  logic [SLOT_IDX_W-1:0] a_slot;
  logic [SLOT_IDX_W-1:0] b_slot1;
  logic [SLOT_IDX_W-1:0] b_slot2;

  assign b_two = (ent_r.shift[7:0] != '0);
  assign back_block = i_job.block - TREE_BLOCK_W'(ent_r.shift[SHIFT_W-1:8]) - TREE_BLOCK_W'(b_two);
  assign dest_slot = slot_of(ent_r.dest_row, ent_r.dest_ring, i_job.block);
  assign a_slot = slot_of(ent_r.src_a.index, ent_r.src_a.ring, i_job.block);
  assign b_slot1 = slot_of(ent_r.src_b.index, ent_r.src_b.ring, back_block);
  assign b_slot2 = slot_of(ent_r.src_b.index, ent_r.src_b.ring, back_block + 1'b1);

  // Follow one row write, chosen by the solver at its entry's issue, until
  // memory answers it, refuses it, or it is dropped before its request
  tag_e tag_r;
  logic [TABLE_IDX_W-1:0] tag_idx_r;
  logic [INST_W-1:0] tag_inst_r;
  logic [SLOT_IDX_W-1:0] tag_slot_r;
  logic tag_killed_r;
  logic tag_new_r;
  logic [COUNT_W-1:0] ahead_r;
  logic [COUNT_W-1:0] queued_r;
  logic refused_r;
  logic [1:0] refused_age_r;
  logic [TABLE_IDX_W-1:0] refused_idx_r;
  logic [INST_W-1:0] refused_inst_r;
  logic tag_out;
  logic tag_sent;

  assign tag_out  = (tag_r == TAG_QUEUE) && (ahead_r == '0) && req_leave;
  assign tag_sent = tag_out && req_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_r <= '0;
    end else begin
      queued_r <= queued_r + COUNT_W'(i_req_valid) - COUNT_W'(req_leave);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_r <= TAG_IDLE;
      tag_killed_r <= 1'b0;
      tag_new_r <= 1'b0;
      ahead_r <= '0;
      refused_r <= 1'b0;
      refused_age_r <= '0;
    end else begin
      tag_new_r <= 1'b0;
      if (kill[tag_inst_r]) begin
        tag_killed_r <= 1'b1;
      end
      unique case (tag_r)
        TAG_IDLE: begin
          if (go_write && i_tag) begin
            tag_r <= TAG_TABLE;
            tag_idx_r <= go_idx;
            tag_inst_r <= i_job.inst;
            tag_slot_r <= dest_slot;
            tag_killed_r <= 1'b0;
            tag_new_r <= 1'b1;
          end
        end
        TAG_TABLE: begin
          if (i_drop_valid && i_drop_idx == tag_idx_r) begin
            tag_r <= TAG_IDLE;
          end else if (i_req_valid && i_req_idx == tag_idx_r) begin
            tag_r   <= TAG_QUEUE;
            ahead_r <= queued_r - COUNT_W'(req_leave);
          end
        end
        TAG_QUEUE: begin
          if (req_leave) begin
            if (ahead_r != '0) begin
              ahead_r <= ahead_r - 1'b1;
            end else if (req_take) begin
              tag_r   <= TAG_DECIDE;
              ahead_r <= undecided_r - COUNT_W'(decide);
            end else begin
              tag_r <= TAG_IDLE;
            end
          end
        end
        TAG_DECIDE: begin
          if (decide) begin
            if (ahead_r != '0) begin
              ahead_r <= ahead_r - 1'b1;
            end else if (i_wr_req_pass) begin
              tag_r   <= TAG_ANSWER;
              ahead_r <= unanswered_r - COUNT_W'(i_wr_resp_valid);
            end else begin
              tag_r <= TAG_IDLE;
            end
          end
        end
        TAG_ANSWER: begin
          if (i_wr_resp_valid) begin
            if (ahead_r != '0) begin
              ahead_r <= ahead_r - 1'b1;
            end else begin
              tag_r <= TAG_IDLE;
            end
          end
        end
        default: tag_r <= TAG_IDLE;
      endcase

      // Remember a refusal of the tracked write for two clocks
      refused_r <= 1'b0;
      refused_age_r <= '0;
      if (tag_r == TAG_DECIDE && i_wr_req_fault && ahead_r == '0) begin
        refused_r <= 1'b1;
        refused_idx_r <= tag_idx_r;
        refused_inst_r <= tag_inst_r;
      end else if (refused_r && refused_age_r == '0) begin
        refused_r <= 1'b1;
        refused_age_r <= 2'd1;
      end
    end
  end

  // Reads of the entry being issued that meet the tracked row's slot
  logic reads_tag;

  assign reads_tag = (ent_r.src_a.is_row && a_slot == tag_slot_r) ||
      (ent_r.src_b.is_row && (b_slot1 == tag_slot_r || (b_two && b_slot2 == tag_slot_r)));

  // Kill of an instance in the clock before
  logic [NUM_INST-1:0] kill_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_r <= '0;
    end else begin
      kill_r <= kill;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && live_r) begin
      // (a) No source read of the tracked row's slot is issued for its
      // instance until memory has answered the write, unless a kill ended
      // the instance's stream first
      if (tag_r != TAG_IDLE && !tag_new_r && !tag_killed_r && go && i_job.inst == tag_inst_r) begin
        c_no_read_unanswered : assert (!reads_tag);
      end

      // Lemma: the table holds the tracked write until it is answered
      if (tag_r != TAG_IDLE && !tag_killed_r) begin
        c_tag_in_table :
        assert (u_issue.tab_valid_r[tag_idx_r] && u_issue.tab_inst_r[tag_idx_r] == tag_inst_r &&
                u_issue.tab_key_r[tag_idx_r] == tag_slot_r);
      end
      if (tag_r != TAG_IDLE) begin
        c_tag_busy : assert (u_issue.tab_busy_r[tag_idx_r] && !write_release[tag_idx_r]);
      end

      // (b) A refused write faults its instance in the next clock and has
      // left the table one clock later
      if (refused_r && refused_age_r == '0) begin
        c_refuse_faults : assert (write_fault[refused_inst_r]);
      end
      if (refused_r && refused_age_r == 2'd1) begin
        c_refuse_leaves :
        assert (!u_issue.tab_valid_r[refused_idx_r] && !u_issue.tab_busy_r[refused_idx_r]);
      end

      // (c) A kill leaves no entry of the instance that holds a read back
      // (checked per entry below), no request of a write the kill reached is handed on to memory, and
      // the instance stays write-busy until its writes are answered
      if (tag_sent) begin
        c_no_write_after_kill : assert (!tag_killed_r);
      end
      if (tag_r != TAG_IDLE && !tag_new_r) begin
        c_write_busy : assert (write_busy[tag_inst_r]);
      end
    end
  end

  for (genvar t = 0; t < TABLE_DEPTH; t++) begin : g_table
    always_ff @(posedge clk) begin
      if (rst_n && live_r && kill_r[u_issue.tab_inst_r[t]]) begin
        c_kill_drops : assert (!u_issue.tab_valid_r[t]);
      end
    end
  end

  // Induction lemmas. The queues of the write unit hold the tracked write
  // exactly at the place the counts above give it, and nowhere else.
  localparam int REQ_DEPTH = 4;
  localparam int REQ_PTR_W = 2;

  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic [TABLE_IDX_W-1:0] table_idx;
  } answer_t;

  logic [REQ_PTR_W-1:0] req_rd;
  logic [TABLE_IDX_W-1:0] decide_rd;
  logic [TABLE_IDX_W-1:0] answer_rd;
  logic [TABLE_IDX_W-1:0] req_idx_at[REQ_DEPTH];
  logic [TABLE_IDX_W-1:0] decide_idx_at[TABLE_DEPTH];
  logic [TABLE_IDX_W-1:0] answer_idx_at[TABLE_DEPTH];

  assign req_rd = u_write.u_req.g_flops.rd_addr_r;
  assign decide_rd = u_write.u_decide.g_flops.rd_addr_r;
  assign answer_rd = u_write.u_answer.g_flops.rd_addr_r;

  always_ff @(posedge clk) begin
    if (rst_n && live_r) begin
      c_req_level : assert (u_write.u_req.level_r == queued_r && u_write.u_req.accept_r);
      c_decide_level :
      assert (u_write.u_decide.level_r == undecided_r && u_write.u_decide.accept_r);
      c_answer_level :
      assert (u_write.u_answer.level_r == unanswered_r && u_write.u_answer.accept_r);
      c_req_ptr : assert (u_write.u_req.wr_addr_r == req_rd + REQ_PTR_W'(queued_r));
      c_decide_ptr : assert (u_write.u_decide.wr_addr_r == decide_rd + TABLE_IDX_W'(undecided_r));
      c_answer_ptr : assert (u_write.u_answer.wr_addr_r == answer_rd + TABLE_IDX_W'(unanswered_r));
      c_reserved :
      assert (32'(u_write.req_reserved_r) == 32'(started_rows_r) + 32'(queued_r) &&
              32'(u_write.req_reserved_r) <= REQ_DEPTH);
      c_held : assert (32'(undecided_r) + 32'(unanswered_r) <= TABLE_DEPTH);
      if (tag_r != TAG_IDLE) begin
        c_tag_pending : assert (pending_r[tag_idx_r] == (tag_r == TAG_TABLE));
        c_tag_killed :
        assert (killed_r[tag_idx_r] == tag_killed_r && entry_inst_r[tag_idx_r] == tag_inst_r);
      end
      if (tag_r == TAG_QUEUE) begin
        c_queue_place : assert (ahead_r < queued_r);
      end
      if (tag_r == TAG_DECIDE) begin
        c_decide_place : assert (ahead_r < undecided_r);
      end
      if (tag_r == TAG_ANSWER) begin
        c_answer_place : assert (ahead_r < unanswered_r);
      end
    end
  end

  for (genvar p = 0; p < REQ_DEPTH; p++) begin : g_req_place
    cor_tree_write_t req_at;

    assign req_at = u_write.u_req.g_flops.mem_r[req_rd+REQ_PTR_W'(p)];
    assign req_idx_at[p] = req_at.table_idx;

    always_ff @(posedge clk) begin
      if (rst_n && live_r && tag_r != TAG_IDLE && COUNT_W'(p) < queued_r) begin
        c_req_at :
        assert ((tag_r == TAG_QUEUE && ahead_r == COUNT_W'(p)) ?
                (req_at.table_idx == tag_idx_r && req_at.inst == tag_inst_r) : (req_at.table_idx != tag_idx_r));
      end
    end
  end

  for (genvar p = 0; p < TABLE_DEPTH; p++) begin : g_write_place
    answer_t decide_at;
    answer_t answer_at;

    assign decide_at = u_write.u_decide.g_flops.mem_r[decide_rd+TABLE_IDX_W'(p)];
    assign answer_at = u_write.u_answer.g_flops.mem_r[answer_rd+TABLE_IDX_W'(p)];
    assign decide_idx_at[p] = decide_at.table_idx;
    assign answer_idx_at[p] = answer_at.table_idx;

    always_ff @(posedge clk) begin
      if (rst_n && live_r && tag_r != TAG_IDLE) begin
        if (COUNT_W'(p) < undecided_r) begin
          c_decide_at :
          assert ((tag_r == TAG_DECIDE && ahead_r == COUNT_W'(p)) ?
                  (decide_at.table_idx == tag_idx_r && decide_at.inst == tag_inst_r) :
                  (decide_at.table_idx != tag_idx_r));
        end
        if (COUNT_W'(p) < unanswered_r) begin
          c_answer_at :
          assert ((tag_r == TAG_ANSWER && ahead_r == COUNT_W'(p)) ?
                  (answer_at.table_idx == tag_idx_r && answer_at.inst == tag_inst_r) :
                  (answer_at.table_idx != tag_idx_r));
        end
      end
    end
  end

  // Every busy table entry is in exactly one place: waiting for its row, in
  // one of the write unit's queues, or being released
  for (genvar t = 0; t < TABLE_DEPTH; t++) begin : g_place_entry
    logic [COUNT_W:0] places;

    always_comb begin
      places = (COUNT_W + 1)'(pending_r[t]) + (COUNT_W + 1)'(write_release[t]);
      for (int q = 0; q < REQ_DEPTH; q++) begin
        places = places + (COUNT_W + 1)'(COUNT_W'(q) < queued_r && req_idx_at[q] == TABLE_IDX_W'(t));
      end
      for (int q = 0; q < TABLE_DEPTH; q++) begin
        places = places + (COUNT_W + 1)'(COUNT_W'(q) < undecided_r && decide_idx_at[q] == TABLE_IDX_W'(t)) +
            (COUNT_W + 1)'(COUNT_W'(q) < unanswered_r && answer_idx_at[q] == TABLE_IDX_W'(t));
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n && live_r) begin
        c_one_place : assert (places == (COUNT_W + 1)'(u_issue.tab_busy_r[t]));
        if (u_issue.tab_busy_r[t]) begin
          c_entry_kill :
          assert (u_issue.tab_valid_r[t] == !killed_r[t] && u_issue.tab_inst_r[t] == entry_inst_r[t]);
        end
      end
    end
  end

  // The issue unit holds the entry taken last, and the slots it compares
  // are those of the current job's block
  logic [JOB_SEQ_W-1:0] seq_lag;

  assign seq_lag = i_job_seq - u_issue.entry_r.seq;

  always_ff @(posedge clk) begin
    if (rst_n && live_r && u_issue.state_r != ISSUE_IDLE) begin
      c_entry_held : assert (u_issue.entry_r.entry == ent_r && 32'(seq_lag) <= 3);
      if (u_issue.state_r != ISSUE_KEYS && !u_issue.entry_stale) begin
        c_keys :
        assert ((!ent_r.src_a.is_row || u_issue.key_a_r == a_slot) &&
                (!ent_r.src_b.is_row || (u_issue.key_b1_r == b_slot1 && u_issue.key_b2_r == b_slot2)) &&
                (ent_r.root || u_issue.key_d_r == dest_slot) && u_issue.split_r == b_two);
      end
    end
  end

  // Cases the cover run must reach
  always_comb begin
    if (rst_n && live_r) begin
      v_read_held :
      cover (tag_r == TAG_ANSWER && u_issue.state_r == ISSUE_GO && !u_issue.entry_stale && u_issue.hit_r &&
             i_job.inst == tag_inst_r);
      v_refused : cover (refused_r && refused_age_r == 2'd1);
      v_answered : cover (tag_r == TAG_ANSWER && ahead_r == '0 && i_wr_resp_valid);
      v_killed_dropped : cover (tag_r == TAG_QUEUE && tag_killed_r && tag_out && !req_take);
    end
  end

endmodule
