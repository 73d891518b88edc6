// Dedispersion drain

module cor_dedisp_drain
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Full banks in job order
    input logic i_done_valid,
    input cor_dedisp_done_t i_done,
    input logic i_done_stale,
    input logic [NUM_INST-1:0] i_kill,
    // The kill in parts, a fault or stop from registers and a restart
    input logic [NUM_INST-1:0] i_kill_held,
    input logic [NUM_INST-1:0] i_restart,
    output logic [NUM_ACC_BANKS-1:0] o_bank_release,

    // Bank reads
    output logic o_rd_en,
    output logic [ACC_BANK_W-1:0] o_rd_bank,
    output logic o_rd_half,
    output logic [ACC_ADDR_W-1:0] o_rd_addr,
    input logic [ACC_ROW_W-1:0] i_rd_data,
    input logic [SWEEP_W-1:0] i_rd_sweep,

    // Rows to the boxcar
    output logic o_drain_valid,
    input logic i_drain_ready,
    output cor_drain_beat_t o_drain,
    output logic [NUM_INST-1:0] o_block_done
);

  // One entry per bank, in a power-of-two queue
  localparam int PTR_W = $clog2(NUM_ACC_BANKS);
  localparam int BANK_QUEUE_DEPTH = 2 ** PTR_W;
  localparam int QUEUE_W = PTR_W + 1;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_READ,
    ST_WAIT,
    ST_EMIT
  } state_e;

  state_e state_r;
  cor_dedisp_done_t queue_r[BANK_QUEUE_DEPTH];
  logic [BANK_QUEUE_DEPTH-1:0] stale_r;
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [QUEUE_W-1:0] count_r;
  cor_dedisp_done_t head;
  logic [TRIAL_IDX_W-1:0] trial_r;
  logic [1:0] row_r;
  logic [1:0] part_r;
  logic [NUM_LANES-1:0][ACC_W-1:0] row_data_r;
  logic [SWEEP_W-1:0] sweep_r;
  logic [DRAIN_LANES-1:0][ACC_W-1:0] part_sums;
  logic last_row;
  logic beat_take;
  logic head_drop;
  logic head_killed;
  logic [NUM_INST-1:0] head_select_r;
  logic draining_stale_r;
  logic beat_stale;
  logic pop;

  assign head = queue_r[head_r];
  assign last_row = (trial_r == TRIAL_IDX_W'(head.job.trials - 1'b1)) && (row_r == 2'd3);
  assign beat_take = (state_r == ST_EMIT) && i_drain_ready;
  assign head_killed = i_kill[head.job.inst];
  assign head_drop = (state_r == ST_IDLE) && (count_r != '0) && (stale_r[head_r] || head_killed);
  assign pop = head_drop || (beat_take && (part_r == 2'd3) && last_row);

  // A job that started draining before its instance was killed drains to the
  // end, and every beat taken from the kill's clock on is marked stale. The
  // mark comes straight from the kill in that clock, so it can rise while a
  // beat waits for ready, and it never falls until the job ends. For timing
  // the restart joins the mark apart from the rest of the kill, selected by a
  // registered copy of the head's instance, which is settled because a beat
  // comes at least two clocks after the head is read.
  assign beat_stale = draining_stale_r || ((head_select_r & i_kill_held) != '0) ||
      ((head_select_r & i_restart) != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_select_r <= '0;
    end else begin
      head_select_r <= NUM_INST'(1) << head.job.inst;
    end
  end

  // Queue of full banks, at most one per bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
      stale_r <= '0;
    end else begin
      // Drop jobs of killed instances that have not started draining
      for (int q = 0; q < BANK_QUEUE_DEPTH; q++) begin
        if (i_kill[queue_r[q].job.inst] && !(PTR_W'(q) == head_r && state_r != ST_IDLE)) begin
          stale_r[q] <= 1'b1;
        end
      end
      if (i_done_valid) begin
        queue_r[tail_r] <= i_done;
        stale_r[tail_r] <= i_done_stale || i_kill[i_done.job.inst];
        tail_r <= tail_r + 1'b1;
      end
      if (pop) begin
        head_r <= head_r + 1'b1;
      end
      count_r <= count_r + QUEUE_W'(i_done_valid) - QUEUE_W'(pop);
    end
  end

  // Read each row and send it as four beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= ST_IDLE;
      trial_r <= '0;
      row_r <= '0;
      part_r <= '0;
      o_bank_release <= '0;
      o_block_done <= '0;
    end else begin
      o_bank_release <= '0;
      o_block_done   <= '0;
      unique case (state_r)
        ST_IDLE: begin
          trial_r <= '0;
          row_r   <= '0;
          part_r  <= '0;
          if (count_r != '0) begin
            if (head_drop) begin
              o_bank_release[head.bank] <= 1'b1;
            end else begin
              state_r <= ST_READ;
            end
          end
        end
        ST_READ: state_r <= ST_WAIT;
        ST_WAIT: state_r <= ST_EMIT;
        ST_EMIT: begin
          if (beat_take) begin
            part_r <= part_r + 1'b1;
            if (part_r == 2'd3) begin
              row_r <= row_r + 1'b1;
              if (row_r == 2'd3) begin
                trial_r <= trial_r + 1'b1;
              end
              if (last_row) begin
                state_r <= ST_IDLE;
                o_bank_release[head.bank] <= 1'b1;
                o_block_done[head.job.inst] <= head.job.last_of_block && !beat_stale;
              end else begin
                state_r <= ST_READ;
              end
            end
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Remember a kill that lands while the head job drains
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining_stale_r <= 1'b0;
    end else if (state_r == ST_IDLE) begin
      draining_stale_r <= 1'b0;
    end else if (head_killed) begin
      draining_stale_r <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_r == ST_WAIT) begin
      row_data_r <= i_rd_data;
      sweep_r <= head.job.tree ? i_rd_sweep : '0;
    end
  end

  // Bank read
  assign o_rd_en   = (state_r == ST_READ);
  assign o_rd_bank = head.bank;
  assign o_rd_half = row_r[0];
  assign o_rd_addr = {trial_r, row_r[1]};

  // Output beat
  always_comb begin
    for (int l = 0; l < DRAIN_LANES; l++) begin
      part_sums[l] = row_data_r[{part_r, 4'(l)}];
    end
  end

  assign o_drain_valid = (state_r == ST_EMIT);

  always_comb begin
    o_drain.inst = head.job.inst;
    o_drain.block = TIME_W'(head.job.block);
    o_drain.dm = head.job.dm_lo + DM_W'(trial_r);
    o_drain.row = row_r;
    o_drain.part = part_r;
    o_drain.last_of_dm = (row_r == 2'd3) && (part_r == 2'd3);
    o_drain.last_of_job = last_row && (part_r == 2'd3);
    o_drain.last_of_block = last_row && (part_r == 2'd3) && head.job.last_of_block;
    o_drain.stale = beat_stale;
    o_drain.sweep = sweep_r;
    o_drain.sum = part_sums;
  end

`ifndef SYNTHESIS
  // Queue never overflows
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_done_valid |-> (count_r < QUEUE_W'(NUM_ACC_BANKS)) || pop);

  // Beat fields other than the stale mark
  cor_drain_beat_t drain_unmarked;

  always_comb begin
    drain_unmarked = o_drain;
    drain_unmarked.stale = 1'b0;
  end

  // Beat held until taken, with only the stale mark free to rise
  a_drain_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_drain_valid && !i_drain_ready |=> o_drain_valid && $stable(
      drain_unmarked
  ));

  // The registered instance select names the head of every beat
  a_head_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_drain_valid |-> head_select_r == NUM_INST'(1) << head.job.inst);

  a_stale_rises_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_drain_valid && !i_drain_ready && o_drain.stale |=> o_drain.stale);

  // A job marked stale stays stale to its last beat
  a_stale_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_drain_valid && o_drain.stale |=> state_r == ST_IDLE || draining_stale_r);

  // A stale job reports no block end
  a_stale_no_block_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && beat_take && o_drain.stale |=> o_block_done == '0);
`endif

endmodule
