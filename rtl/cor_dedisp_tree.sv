// Tree dedispersion executor

module cor_dedisp_tree
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Granted jobs
    input logic i_job_valid,
    output logic o_job_ready,
    input cor_tree_job_t i_job,

    // A direct job before the tree job still holds the window buffer
    input logic i_prior_busy,

    // Job ends, in their own clock and reported a clock later
    output logic o_job_ending_valid,
    output cor_tree_job_end_t o_job_ending,
    output logic o_job_end_valid,
    output cor_tree_job_end_t o_job_end,

    // Kills, row writes still unanswered, and the executor at rest
    input logic [NUM_INST-1:0] i_kill,
    output logic [NUM_INST-1:0] o_write_busy,
    output logic o_idle,

    // Instance and block of the job in progress
    output logic o_busy_valid,
    output logic [INST_W-1:0] o_busy_inst,
    output logic [TREE_BLOCK_W-1:0] o_busy_block,

    // Faults
    output logic o_plan_fault_valid,
    output cor_tree_plan_fault_t o_plan_fault,
    output logic [NUM_INST-1:0] o_fault,

    // Saturated samples
    output logic o_sat_valid,
    output logic [INST_W-1:0] o_sat_inst,
    output logic [SAT_COUNT_W-1:0] o_sat_count,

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

    // Memory write client
    output logic o_wr_req_valid,
    input logic i_wr_req_ready,
    output cor_mem_req_t o_wr_req,
    output logic o_wr_data_valid,
    input logic i_wr_data_ready,
    output logic [AXI_DATA_W-1:0] o_wr_data,
    input logic i_wr_resp_valid,
    input logic i_wr_resp_err,
    input logic i_wr_req_fault,
    input logic i_wr_req_pass,

    // Leaf loads through the window fetch
    output logic o_leaf_load_valid,
    input logic i_leaf_load_ready,
    output cor_tree_leaf_load_t o_leaf_load,
    input logic [1:0] i_leaf_loaded,
    output logic [1:0] o_leaf_release,

    // Window buffer reads
    output logic o_win_rd_en,
    output logic o_win_rd_half,
    output logic [WIN_BANKS-1:0][WIN_DEPTH_W-1:0] o_win_rd_addr,
    output logic [1:0] o_win_rd_lane,
    input logic [WIN_BANKS-1:0][UNIT_BITS-1:0] i_win_rd_data,

    // Root rows to the drain
    output logic o_root_valid,
    input logic i_root_ready,
    output cor_tree_root_t o_root
);

  // Kills, external and from the executor's own faults
  logic [NUM_INST-1:0] kill;
  logic [NUM_INST-1:0] plan_kill;
  logic [NUM_INST-1:0] read_fault;
  logic [NUM_INST-1:0] write_fault;

  // Job
  logic job_active;
  cor_tree_job_t job;
  logic [JOB_SEQ_W-1:0] job_seq;
  logic last_done;
  logic [JOB_SEQ_W-1:0] last_seq;

  // Entries
  logic ent_req_valid;
  logic ent_req_ready;
  logic [AXI_ADDR_W-1:0] ent_req_addr;
  logic [BURST_LEN_W-1:0] ent_req_len;
  logic [JOB_SEQ_W-1:0] ent_req_seq;
  logic [INST_W-1:0] ent_req_inst;
  logic ent_beat_valid;
  logic [AXI_DATA_W-1:0] ent_beat;
  logic [JOB_SEQ_W-1:0] ent_beat_seq;
  logic ent_refuse;
  logic [BURST_LEN_W-1:0] ent_refuse_len;
  logic ent_drop;
  logic [BURST_LEN_W-1:0] ent_drop_len;
  logic entry_valid;
  logic entry_ready;
  cor_tree_checked_t entry;

  // Sources
  logic reads_valid;
  logic reads_ready;
  cor_tree_reads_t reads;
  logic copy_valid;
  logic copy_ready;
  cor_tree_leaf_copy_t copy;
  logic copy_done_valid;
  logic [SRC_SLOT_W-1:0] copy_done_slot;
  logic copy_done_half;
  logic burst_done_valid;
  logic [SRC_SLOT_W-1:0] burst_done_slot;
  logic burst_refuse_valid;
  logic [SRC_SLOT_W-1:0] burst_refuse_slot;
  logic burst_skip_valid;
  logic [SRC_SLOT_W-1:0] burst_skip_slot;
  logic mem_wr_valid;
  logic mem_wr_side;
  logic [SRC_SLOT_W-1:0] mem_wr_slot;
  logic [SRC_WORD_W-1:0] mem_wr_word;
  logic [AXI_DATA_W-1:0] mem_wr_data;
  logic leaf_wr_valid;
  logic leaf_wr_ready;
  logic leaf_wr_side;
  logic [SRC_SLOT_W-1:0] leaf_wr_slot;
  logic [SRC_WORD_W-1:0] leaf_wr_word;
  logic [AXI_DATA_W-1:0] leaf_wr_data;

  // Slots and the table
  logic order_valid;
  logic order_ready;
  logic [SRC_SLOT_W-1:0] order_slot;
  logic [SRC_SLOTS-1:0] slot_ready;
  logic [SRC_SLOTS-1:0] slot_stale;
  cor_tree_flight_t flight[SRC_SLOTS];
  logic slot_free_valid;
  logic [SRC_SLOT_W-1:0] slot_free;
  logic drop_valid;
  logic [TABLE_IDX_W-1:0] drop_idx;
  logic [TABLE_DEPTH-1:0] write_release;
  logic [TABLE_DEPTH-1:0] table_release;
  logic [TABLE_DEPTH-1:0] table_dead;
  logic issue_quiet;
  logic add_quiet;

  // Jobs by sequence number, and those a kill reached
  logic job_take;
  logic [INST_W-1:0] seq_inst_r[2**JOB_SEQ_W];
  logic [2**JOB_SEQ_W-1:0] seq_killed_r;
  cor_tree_root_t root_out;
  // The count serves the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TABLE_COUNT_W-1:0] table_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Row writes
  logic write_room;
  logic write_start;
  logic write_req_valid;
  cor_tree_write_t write_req;
  logic write_data_valid;
  logic [AXI_DATA_W-1:0] write_data;

  // Stop an instance at once on its own plan fault or refused burst
  always_comb begin
    plan_kill = '0;
    if (o_plan_fault_valid) begin
      plan_kill[o_plan_fault.inst] = 1'b1;
    end
  end

  assign kill = i_kill | plan_kill | read_fault | write_fault;
  assign o_fault = read_fault | write_fault;

  // Jobs, entry reads and plan checks
  cor_dedisp_tree_plan u_plan (
      .clk(clk),
      .rst_n(rst_n),
      .i_job_valid(i_job_valid),
      .o_job_ready(o_job_ready),
      .i_job(i_job),
      .i_prior_busy(i_prior_busy),
      .o_job_ending_valid(o_job_ending_valid),
      .o_job_ending(o_job_ending),
      .o_job_end_valid(o_job_end_valid),
      .o_job_end(o_job_end),
      .i_last_done(last_done),
      .i_last_seq(last_seq),
      .o_job_active(job_active),
      .o_job(job),
      .o_job_seq(job_seq),
      .i_kill(kill),
      .o_ent_req_valid(ent_req_valid),
      .i_ent_req_ready(ent_req_ready),
      .o_ent_req_addr(ent_req_addr),
      .o_ent_req_len(ent_req_len),
      .o_ent_req_seq(ent_req_seq),
      .o_ent_req_inst(ent_req_inst),
      .i_ent_beat_valid(ent_beat_valid),
      .i_ent_beat(ent_beat),
      .i_ent_beat_seq(ent_beat_seq),
      .i_ent_refuse(ent_refuse),
      .i_ent_refuse_len(ent_refuse_len),
      .i_ent_drop(ent_drop),
      .i_ent_drop_len(ent_drop_len),
      .o_entry_valid(entry_valid),
      .i_entry_ready(entry_ready),
      .o_entry(entry),
      .o_plan_fault_valid(o_plan_fault_valid),
      .o_plan_fault(o_plan_fault)
  );

  // Issue, write table and leaf halves
  cor_dedisp_tree_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .i_entry_valid(entry_valid),
      .o_entry_ready(entry_ready),
      .i_entry(entry),
      .i_job_active(job_active),
      .i_job(job),
      .i_job_seq(job_seq),
      .i_kill(kill),
      .o_reads_valid(reads_valid),
      .i_reads_ready(reads_ready),
      .o_reads(reads),
      .o_leaf_load_valid(o_leaf_load_valid),
      .i_leaf_load_ready(i_leaf_load_ready),
      .o_leaf_load(o_leaf_load),
      .i_leaf_loaded(i_leaf_loaded),
      .o_leaf_release(o_leaf_release),
      .o_copy_valid(copy_valid),
      .i_copy_ready(copy_ready),
      .o_copy(copy),
      .i_copy_done_valid(copy_done_valid),
      .i_copy_done_slot(copy_done_slot),
      .i_copy_done_half(copy_done_half),
      .i_burst_done_valid(burst_done_valid),
      .i_burst_done_slot(burst_done_slot),
      .i_burst_refuse_valid(burst_refuse_valid),
      .i_burst_refuse_slot(burst_refuse_slot),
      .i_burst_skip_valid(burst_skip_valid),
      .i_burst_skip_slot(burst_skip_slot),
      .o_order_valid(order_valid),
      .i_order_ready(order_ready),
      .o_order_slot(order_slot),
      .o_slot_ready(slot_ready),
      .o_slot_stale(slot_stale),
      .o_flight(flight),
      .i_slot_free_valid(slot_free_valid),
      .i_slot_free(slot_free),
      .i_table_release(table_release),
      .o_table_count(table_count),
      .o_table_dead(table_dead),
      .o_write_busy(o_write_busy),
      .o_quiet(issue_quiet)
  );

  // Memory reads of entries and state rows
  cor_dedisp_tree_read u_read (
      .clk(clk),
      .rst_n(rst_n),
      .i_ent_req_valid(ent_req_valid),
      .o_ent_req_ready(ent_req_ready),
      .i_ent_req_addr(ent_req_addr),
      .i_ent_req_len(ent_req_len),
      .i_ent_req_seq(ent_req_seq),
      .i_ent_req_inst(ent_req_inst),
      .o_ent_beat_valid(ent_beat_valid),
      .o_ent_beat(ent_beat),
      .o_ent_beat_seq(ent_beat_seq),
      .o_ent_refuse(ent_refuse),
      .o_ent_refuse_len(ent_refuse_len),
      .o_ent_drop(ent_drop),
      .o_ent_drop_len(ent_drop_len),
      .i_kill(kill),
      .i_job_active(job_active),
      .i_job_seq(job_seq),
      .i_slot_stale(slot_stale),
      .i_reads_valid(reads_valid),
      .o_reads_ready(reads_ready),
      .i_reads(reads),
      .o_buf_wr_valid(mem_wr_valid),
      .o_buf_wr_side(mem_wr_side),
      .o_buf_wr_slot(mem_wr_slot),
      .o_buf_wr_word(mem_wr_word),
      .o_buf_wr_data(mem_wr_data),
      .o_burst_done_valid(burst_done_valid),
      .o_burst_done_slot(burst_done_slot),
      .o_burst_refuse_valid(burst_refuse_valid),
      .o_burst_refuse_slot(burst_refuse_slot),
      .o_burst_skip_valid(burst_skip_valid),
      .o_burst_skip_slot(burst_skip_slot),
      .o_rd_req_valid(o_rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req(o_rd_req),
      .i_rd_data_valid(i_rd_data_valid),
      .i_rd_data(i_rd_data),
      .i_rd_last(i_rd_last),
      .i_rd_err(i_rd_err),
      .i_rd_req_fault(i_rd_req_fault),
      .i_rd_req_pass(i_rd_req_pass),
      .o_fault(read_fault)
  );

  // Leaf copies from the window buffer
  cor_dedisp_tree_leaf u_leaf (
      .clk(clk),
      .rst_n(rst_n),
      .i_copy_valid(copy_valid),
      .o_copy_ready(copy_ready),
      .i_copy(copy),
      .i_slot_stale(slot_stale),
      .i_leaf_loaded(i_leaf_loaded),
      .o_win_rd_en(o_win_rd_en),
      .o_win_rd_half(o_win_rd_half),
      .o_win_rd_addr(o_win_rd_addr),
      .o_win_rd_lane(o_win_rd_lane),
      .i_win_rd_data(i_win_rd_data),
      .o_buf_wr_valid(leaf_wr_valid),
      .i_buf_wr_ready(leaf_wr_ready),
      .o_buf_wr_side(leaf_wr_side),
      .o_buf_wr_slot(leaf_wr_slot),
      .o_buf_wr_word(leaf_wr_word),
      .o_buf_wr_data(leaf_wr_data),
      .o_copy_done_valid(copy_done_valid),
      .o_copy_done_slot(copy_done_slot),
      .o_copy_done_half(copy_done_half)
  );

  // Sums
  cor_dedisp_tree_add u_add (
      .clk(clk),
      .rst_n(rst_n),
      .i_mem_wr_valid(mem_wr_valid),
      .i_mem_wr_side(mem_wr_side),
      .i_mem_wr_slot(mem_wr_slot),
      .i_mem_wr_word(mem_wr_word),
      .i_mem_wr_data(mem_wr_data),
      .i_leaf_wr_valid(leaf_wr_valid),
      .o_leaf_wr_ready(leaf_wr_ready),
      .i_leaf_wr_side(leaf_wr_side),
      .i_leaf_wr_slot(leaf_wr_slot),
      .i_leaf_wr_word(leaf_wr_word),
      .i_leaf_wr_data(leaf_wr_data),
      .i_order_valid(order_valid),
      .o_order_ready(order_ready),
      .i_order_slot(order_slot),
      .i_slot_ready(slot_ready),
      .i_slot_stale(slot_stale),
      .i_flight(flight),
      .o_slot_free_valid(slot_free_valid),
      .o_slot_free(slot_free),
      .i_kill(kill),
      .o_drop_valid(drop_valid),
      .o_drop_idx(drop_idx),
      .i_write_room(write_room),
      .o_write_start(write_start),
      .o_write_req_valid(write_req_valid),
      .o_write_req(write_req),
      .o_write_data_valid(write_data_valid),
      .o_write_data(write_data),
      .o_root_valid(o_root_valid),
      .i_root_ready(i_root_ready),
      .o_root(root_out),
      .o_last_done(last_done),
      .o_last_seq(last_seq),
      .o_sat_valid(o_sat_valid),
      .o_sat_inst(o_sat_inst),
      .o_sat_count(o_sat_count),
      .o_quiet(add_quiet)
  );

  // Row writes
  cor_dedisp_tree_write u_write (
      .clk(clk),
      .rst_n(rst_n),
      .o_room(write_room),
      .i_start(write_start),
      .i_req_valid(write_req_valid),
      .i_req(write_req),
      .i_data_valid(write_data_valid),
      .i_data(write_data),
      .i_table_dead(table_dead),
      .o_wr_req_valid(o_wr_req_valid),
      .i_wr_req_ready(i_wr_req_ready),
      .o_wr_req(o_wr_req),
      .o_wr_data_valid(o_wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data(o_wr_data),
      .i_wr_resp_valid(i_wr_resp_valid),
      .i_wr_resp_err(i_wr_resp_err),
      .i_wr_req_fault(i_wr_req_fault),
      .i_wr_req_pass(i_wr_req_pass),
      .o_table_release(write_release),
      .o_fault(write_fault)
  );

  // Table entries leave at the answer, or with a dropped row
  always_comb begin
    table_release = write_release;
    if (drop_valid) begin
      table_release[drop_idx] = 1'b1;
    end
  end

  // Remember the instance of each job sequence number, and mark the number
  // killed when a kill of that instance arrives. Root rows of a killed job
  // that leave after the kill go out stale. The mark comes from a register,
  // because it selects the accumulator's bank writes.
  assign job_take = i_job_valid && o_job_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_killed_r <= '0;
      for (int q = 0; q < 2 ** JOB_SEQ_W; q++) begin
        seq_inst_r[q] <= '0;
      end
    end else begin
      for (int q = 0; q < 2 ** JOB_SEQ_W; q++) begin
        if (kill[seq_inst_r[q]]) begin
          seq_killed_r[q] <= 1'b1;
        end
      end
      if (job_take) begin
        seq_inst_r[job_seq+1'b1]   <= i_job.inst;
        seq_killed_r[job_seq+1'b1] <= kill[i_job.inst];
      end
    end
  end

  always_comb begin
    o_root = root_out;
    o_root.stale = seq_killed_r[root_out.seq];
  end

  assign o_busy_valid = job_active;
  assign o_busy_inst = job.inst;
  assign o_busy_block = job.block;

  // At rest with no job, no half, no slot and no root row
  assign o_idle = !job_active && issue_quiet && add_quiet;

`ifndef SYNTHESIS
  // Handshakes at the ports
  cor_tree_root_t root_unmarked;

  always_comb begin
    root_unmarked = o_root;
    root_unmarked.stale = 1'b0;
  end

  a_root_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_root_valid && !i_root_ready |=> o_root_valid && $stable(
      root_unmarked
  ));

  // A root row once stale stays stale
  a_root_stale_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_root_valid && !i_root_ready && o_root.stale |=> o_root.stale);
  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) o_job_end_valid |-> !$past(o_job_end_valid));

  // The table never holds more writes than it has entries
  a_table_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(table_count) <= TABLE_DEPTH);

  // Reads and writes go to an instance window
  a_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n) o_rd_req_valid |-> int'(o_rd_req.owner) < NUM_INST);
  a_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n) o_wr_req_valid |-> int'(o_wr_req.owner) < NUM_INST);
`endif

endmodule
