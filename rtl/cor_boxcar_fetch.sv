// Boxcar record prefetch

module cor_boxcar_fetch
  import cor_pkg::*;
  import cor_boxcar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the DM count, N_f and window base are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_inst_cfg_t i_inst_cfg[NUM_INST],
    /* verilator lint_on UNUSEDSIGNAL */
    input cor_mode_e i_mode,

    // Blocks in the order the engine starts them
    input logic [NUM_INST-1:0] i_block_start,
    input logic [NUM_INST-1:0] i_inst_restart,
    input logic [NUM_INST-1:0] i_inst_stopped,

    // Record the drain head needs
    input logic i_demand_valid,
    input logic [INST_W-1:0] i_demand_inst,
    input logic [DM_W-1:0] i_demand_dm,
    input logic [ORDER_TAG_W-1:0] i_demand_block,

    // Head record to the loader, beats 0 to 4
    input logic i_load_ready,
    output logic o_rec_valid,
    input logic i_rec_ready,
    output logic [AXI_DATA_W-1:0] o_rec_beat,
    output logic [INST_W-1:0] o_rec_inst,
    output logic [DM_W-1:0] o_rec_dm,

    // Records loaded or checked out until their write-back completes
    input logic i_held_valid,
    input logic [INST_W-1:0] i_held_inst,
    input logic [DM_W-1:0] i_held_dm,
    input logic [TABLE_DEPTH-1:0] i_busy,
    input logic [INST_W-1:0] i_busy_inst[TABLE_DEPTH],
    input logic [DM_W-1:0] i_busy_dm[TABLE_DEPTH],

    // Memory read client
    output logic o_rd_req_valid,
    input logic i_rd_req_ready,
    output cor_mem_req_t o_rd_req,
    input logic i_rd_data_valid,
    input logic [AXI_DATA_W-1:0] i_rd_data,
    input logic i_rd_last,
    // An error response faults the instance elsewhere, and its stale DMs
    // then ignore the record
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_rd_err,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_rd_req_fault,

    // Drain head that the engine has marked stale
    input logic i_stale_valid,
    input logic [INST_W-1:0] i_stale_inst
);

  localparam int DATA_DEPTH = LIST_DEPTH * RECORD_BEATS;
  localparam int DATA_LEVEL_W = $clog2(DATA_DEPTH + 1);
  localparam int LEDGER_DEPTH = 2 * LIST_DEPTH;
  localparam int LEDGER_W = $clog2(LEDGER_DEPTH);

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_FIRST,
    ISSUE_SECOND
  } cor_issue_e;

  typedef enum logic [1:0] {
    TAKE_IDLE,
    TAKE_USE,
    TAKE_DROP
  } cor_take_e;

  // Blocks started and not yet reached by the predictor, oldest at the head
  logic [INST_W-1:0] order_inst_r[ORDER_DEPTH];
  logic [ORDER_TAG_W-1:0] order_tag_r[ORDER_DEPTH];
  logic [ORDER_DEPTH-1:0] order_live_r;
  logic [ORDER_W-1:0] order_head_r;
  logic [ORDER_W-1:0] order_tail_r;
  logic [ORDER_W:0] order_count_r;
  logic [ORDER_TAG_W-1:0] started_r[NUM_INST];
  logic order_push;
  logic [INST_W-1:0] order_push_inst;
  logic order_pop;
  logic order_flush;
  logic [ORDER_DEPTH-1:0] order_match;
  logic [ORDER_W-1:0] order_match_index;
  logic [ORDER_W-1:0] order_match_age;
  logic [ORDER_DEPTH-1:0] order_in;
  logic order_next;

  // Records requested, oldest at the head
  logic [INST_W-1:0] list_inst_r[LIST_DEPTH];
  logic [DM_W-1:0] list_dm_r[LIST_DEPTH];
  logic [REC_BEAT_W-1:0] list_recv_r[LIST_DEPTH];
  logic [LIST_DEPTH-1:0] list_taint_r;
  logic [LIST_DEPTH-1:0] list_open;
  logic [LIST_W-1:0] list_head_r;
  logic [LIST_W-1:0] list_tail_r;
  logic [LIST_W:0] list_count_r;
  logic [LIST_DEPTH-1:0] list_live;
  logic list_push;
  logic list_pop;

  // Bursts taken by the memory manager and not yet answered, oldest at the head
  logic [LIST_W-1:0] ledger_entry_r[LEDGER_DEPTH];
  logic [LEDGER_W-1:0] ledger_head_r;
  logic [LEDGER_W-1:0] ledger_tail_r;
  logic [LEDGER_W:0] ledger_count_r;
  logic [LEDGER_W:0] ledger_pops;
  logic [LEDGER_W:0] ledger_count_nxt;
  logic [LEDGER_DEPTH-1:0] ledger_live;
  logic ledger_push;
  logic data_keep;
  logic data_last;

  // Bursts whose answers are discarded after a refusal
  logic [LEDGER_W:0] taint_bursts_r;
  logic [LEDGER_W:0] taint_refused_r;
  logic [LEDGER_W:0] taint_lasts_r;
  logic taint_active;
  logic taint_done;

  // Predictor and issue
  logic pred_valid_r;
  logic [INST_W-1:0] pred_inst_r;
  logic [DM_W-1:0] pred_dm_r;
  logic pred_listed;
  logic pred_busy;
  logic pred_last;
  logic pred_kill;
  logic demand_listed;
  logic reset_pred;
  cor_issue_e issue_r;
  logic [LIST_W-1:0] issue_entry_r;
  logic [AXI_ADDR_W-1:0] issue_addr_r;
  logic [REC_BEAT_W-1:0] first_beats_r;
  logic [REC_BEAT_W-1:0] issue_beats;
  logic start_issue;
  logic pred_demanded;
  logic req_taken;

  // Consumption
  cor_take_e take_r;
  logic [REC_BEAT_W-1:0] beat_r;
  logic [REC_BEAT_W-1:0] drop_r;
  logic head_live;
  logic head_done;
  logic head_taint;
  logic head_match;
  logic load_done;
  logic data_ready;
  logic data_valid;
  logic [AXI_DATA_W-1:0] data_head;
  logic data_pop;
  logic [DATA_LEVEL_W-1:0] data_level;

  // Live list entries, and those with a burst still to issue or answer
  always_comb begin
    for (int index = 0; index < LIST_DEPTH; index++) begin
      logic [LIST_W-1:0] offset;
      logic [  LIST_W:0] age;
      // Subtract at the pointer width so that the distance wraps
      offset = LIST_W'(index) - list_head_r;
      age = {1'b0, offset};
      list_live[index] = age < list_count_r;
      list_open[index] = (issue_r != ISSUE_IDLE) && (issue_entry_r == LIST_W'(index));
    end
    for (int burst = 0; burst < LEDGER_DEPTH; burst++) begin
      logic [LEDGER_W-1:0] offset;
      logic [  LEDGER_W:0] age;
      offset = LEDGER_W'(burst) - ledger_head_r;
      age = {1'b0, offset};
      ledger_live[burst] = age < ledger_count_r;
      if (ledger_live[burst]) list_open[ledger_entry_r[burst]] = 1'b1;
    end
  end

  // Compare the predicted and demanded records with the list and the table
  always_comb begin
    pred_listed   = 1'b0;
    demand_listed = 1'b0;
    for (int index = 0; index < LIST_DEPTH; index++) begin
      if (list_live[index] && list_inst_r[index] == pred_inst_r && list_dm_r[index] == pred_dm_r) begin
        pred_listed = 1'b1;
      end
      if (list_live[index] && list_inst_r[index] == i_demand_inst && list_dm_r[index] == i_demand_dm) begin
        demand_listed = 1'b1;
      end
    end
    pred_busy = i_held_valid && i_held_inst == pred_inst_r && i_held_dm == pred_dm_r;
    for (int index = 0; index < TABLE_DEPTH; index++) begin
      if (i_busy[index] && i_busy_inst[index] == pred_inst_r && i_busy_dm[index] == pred_dm_r) begin
        pred_busy = 1'b1;
      end
    end
  end

  // Restart the prediction at a demand nothing covers
  assign reset_pred = i_demand_valid && !demand_listed && (take_r == TAKE_IDLE) &&
      !(pred_valid_r && pred_inst_r == i_demand_inst && pred_dm_r == i_demand_dm);

  // A demand that moves the prediction lets the current one issue in the same
  // clock, which keeps the drain head off the address path
  // A stopped instance issues no burst but the record a drained row demands
  assign pred_demanded = i_demand_valid && (pred_inst_r == i_demand_inst) && (pred_dm_r == i_demand_dm);
  assign start_issue = (issue_r == ISSUE_IDLE) && pred_valid_r && !pred_listed && !pred_busy &&
      (!i_inst_stopped[pred_inst_r] || pred_demanded) &&
      (list_count_r < (LIST_W + 1)'(LIST_DEPTH)) && (ledger_count_r <= (LEDGER_W + 1)'(LEDGER_DEPTH - 2));
  assign list_push = start_issue;

  // Predict the DMs of a block in order, then the first DM of the next block
  // the engine started
  assign pred_last = (NDM_W'(pred_dm_r) + 1'b1) >= i_inst_cfg[pred_inst_r].ndm;
  assign pred_kill = (i_stale_valid && i_stale_inst == pred_inst_r) || i_inst_restart[pred_inst_r] ||
      (i_inst_stopped[pred_inst_r] && !pred_demanded);
  // The prediction moves to the next started block only from the end of a
  // block it predicted, so that it never wakes up on a block of an instance
  // that has stopped since
  assign order_next = !reset_pred && (order_count_r != '0) && !pred_kill && pred_valid_r &&
      start_issue && pred_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pred_valid_r <= 1'b0;
      issue_r <= ISSUE_IDLE;
    end else begin
      if (reset_pred) begin
        pred_valid_r <= 1'b1;
      end else if (order_next) begin
        pred_valid_r <= order_live_r[order_head_r] && !i_inst_restart[order_inst_r[order_head_r]] &&
            !i_inst_stopped[order_inst_r[order_head_r]];
      end else if (pred_kill) begin
        // Fetch nothing more for a job the engine has given up
        pred_valid_r <= 1'b0;
      end else if (start_issue) begin
        pred_valid_r <= !pred_last;
      end
      unique case (issue_r)
        ISSUE_IDLE: if (start_issue) issue_r <= ISSUE_FIRST;
        ISSUE_FIRST: begin
          if (req_taken)
            issue_r <= (first_beats_r == REC_BEAT_W'(RECORD_BEATS)) ? ISSUE_IDLE : ISSUE_SECOND;
        end
        ISSUE_SECOND: if (req_taken) issue_r <= ISSUE_IDLE;
        default: issue_r <= ISSUE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (reset_pred) begin
      pred_inst_r <= i_demand_inst;
      pred_dm_r   <= i_demand_dm;
    end else if (order_next) begin
      pred_inst_r <= order_inst_r[order_head_r];
      pred_dm_r   <= '0;
    end else if (start_issue) begin
      pred_dm_r <= pred_dm_r + 1'b1;
    end
    if (start_issue) begin
      issue_entry_r <= list_tail_r;
      issue_addr_r <= record_addr(
          i_inst_cfg[pred_inst_r].window.base,
          CHAN_TABLE[{
            i_mode, i_inst_cfg[pred_inst_r].nf
          }],
          pred_dm_r
      );
      first_beats_r <= record_first_beats(pred_dm_r);
      o_rd_req.owner <= cor_owner_e'(pred_inst_r);
    end else if (req_taken) begin
      issue_addr_r <= issue_addr_r + AXI_ADDR_W'(first_beats_r) * AXI_ADDR_W'(BEAT_BYTES);
    end
  end

  // Block order. A block is pushed when the engine starts it, and an entry of
  // a restarted instance, or of one whose rows turn stale, is kept but no
  // longer predicted.
  always_comb begin
    order_push = 1'b0;
    order_push_inst = '0;
    for (int inst = NUM_INST - 1; inst >= 0; inst--) begin
      if (i_block_start[inst] && !i_inst_restart[inst]) begin
        order_push = 1'b1;
        order_push_inst = INST_W'(inst);
      end
    end
  end

  // A demand nothing covers drops the blocks up to its own, which the drain
  // has passed
  always_comb begin
    order_match_index = '0;
    for (int index = 0; index < ORDER_DEPTH; index++) begin
      logic [ORDER_W-1:0] offset;
      logic [  ORDER_W:0] age;
      offset = ORDER_W'(index) - order_head_r;
      age = {1'b0, offset};
      order_in[index] = age < order_count_r;
      order_match[index] = order_in[index] && order_live_r[index] &&
          (order_inst_r[index] == i_demand_inst) && (order_tag_r[index] == i_demand_block);
      if (order_match[index]) order_match_index = ORDER_W'(index);
    end
    order_match_age = order_match_index - order_head_r;
  end

  assign order_flush = reset_pred && (order_match != '0);
  assign order_pop   = order_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head_r  <= '0;
      order_tail_r  <= '0;
      order_count_r <= '0;
      order_live_r  <= '0;
      for (int inst = 0; inst < NUM_INST; inst++) begin
        started_r[inst] <= '0;
      end
    end else begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (i_inst_restart[inst]) begin
          started_r[inst] <= '0;
        end else if (i_block_start[inst]) begin
          started_r[inst] <= started_r[inst] + 1'b1;
        end
      end
      for (int index = 0; index < ORDER_DEPTH; index++) begin
        if (i_inst_restart[order_inst_r[index]] || i_inst_stopped[order_inst_r[index]] ||
            (i_stale_valid && (order_inst_r[index] == i_stale_inst))) begin
          order_live_r[index] <= 1'b0;
        end
      end

      // A full list loses the push, which costs only a prediction
      if (order_push && (order_count_r != (ORDER_W + 1)'(ORDER_DEPTH))) begin
        order_inst_r[order_tail_r] <= order_push_inst;
        order_tag_r[order_tail_r] <= started_r[order_push_inst];
        order_live_r[order_tail_r] <= 1'b1;
        order_tail_r <= order_tail_r + 1'b1;
      end
      if (order_flush) begin
        order_head_r <= order_match_index + 1'b1;
      end else if (order_pop) begin
        order_head_r <= order_head_r + 1'b1;
      end
      order_count_r <= order_count_r +
          (ORDER_W + 1)'(order_push && (order_count_r != (ORDER_W + 1)'(ORDER_DEPTH))) -
          (order_flush ? ((ORDER_W + 1)'(order_match_age) + 1'b1) : (ORDER_W + 1)'(order_pop));
    end
  end

  // Read requests, one or two bursts per record
  assign issue_beats = (issue_r == ISSUE_FIRST) ? first_beats_r : REC_BEAT_W'(RECORD_BEATS) - first_beats_r;
  assign o_rd_req_valid = (issue_r != ISSUE_IDLE);
  assign o_rd_req.addr = issue_addr_r;
  assign o_rd_req.len = AXI_LEN_W'(issue_beats - 1'b1);
  assign req_taken = o_rd_req_valid && i_rd_req_ready;
  assign ledger_push = req_taken;

  // Answers come back in order, one burst per last beat. The memory manager
  // does not say which burst a refusal belongs to, so every burst not yet
  // answered is tainted: its data is dropped, its record is read again when
  // it is needed, and the taint ends once every tainted burst that was issued
  // has sent its last beat.
  assign taint_active = (taint_bursts_r != '0);
  assign data_keep = i_rd_data_valid && !taint_active;
  assign data_last = i_rd_data_valid && i_rd_last;
  assign taint_done = taint_active && !i_rd_req_fault &&
      (taint_lasts_r + (LEDGER_W + 1)'(data_last) + taint_refused_r == taint_bursts_r);
  assign ledger_pops = taint_done ? taint_bursts_r : (LEDGER_W + 1)'(data_keep && i_rd_last);
  assign ledger_count_nxt = ledger_count_r + (LEDGER_W + 1)'(ledger_push) - ledger_pops;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ledger_head_r   <= '0;
      ledger_tail_r   <= '0;
      ledger_count_r  <= '0;
      taint_bursts_r  <= '0;
      taint_refused_r <= '0;
      taint_lasts_r   <= '0;
    end else begin
      if (ledger_push) ledger_tail_r <= ledger_tail_r + 1'b1;
      ledger_head_r  <= ledger_head_r + LEDGER_W'(ledger_pops);
      ledger_count_r <= ledger_count_nxt;
      if (i_rd_req_fault) begin
        taint_bursts_r  <= ledger_count_nxt;
        taint_refused_r <= taint_refused_r + 1'b1;
        taint_lasts_r   <= taint_lasts_r + (LEDGER_W + 1)'(taint_active && data_last);
      end else if (taint_done) begin
        taint_bursts_r  <= '0;
        taint_refused_r <= '0;
        taint_lasts_r   <= '0;
      end else if (taint_active && data_last) begin
        taint_lasts_r <= taint_lasts_r + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ledger_push) ledger_entry_r[ledger_tail_r] <= issue_entry_r;
  end

  // Record list
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_head_r  <= '0;
      list_tail_r  <= '0;
      list_count_r <= '0;
      list_taint_r <= '0;
    end else begin
      if (list_push) list_tail_r <= list_tail_r + 1'b1;
      if (list_pop) list_head_r <= list_head_r + 1'b1;
      list_count_r <= list_count_r + (LIST_W + 1)'(list_push) - (LIST_W + 1)'(list_pop);
      for (int index = 0; index < LIST_DEPTH; index++) begin
        if (i_rd_req_fault && list_live[index] && list_recv_r[index] != REC_BEAT_W'(RECORD_BEATS)) begin
          list_taint_r[index] <= 1'b1;
        end
      end
      if (list_push) list_taint_r[list_tail_r] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (list_push) begin
      list_inst_r[list_tail_r] <= pred_inst_r;
      list_dm_r[list_tail_r]   <= pred_dm_r;
      list_recv_r[list_tail_r] <= '0;
    end
    if (data_keep) begin
      list_recv_r[ledger_entry_r[ledger_head_r]] <= list_recv_r[ledger_entry_r[ledger_head_r]] + 1'b1;
    end
  end

  // Record data
  cor_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(data_keep),
      .o_ready(data_ready),
      .i_data(i_rd_data),
      .o_valid(data_valid),
      .i_ready(data_pop),
      .o_data(data_head),
      .o_level(data_level)
  );

  // The head record is whole once all its beats are in, and a tainted one is
  // settled once none of its bursts is outstanding
  assign head_live = (list_count_r != '0);
  assign head_taint = list_taint_r[list_head_r];
  assign head_done = head_live && !list_open[list_head_r] &&
      (head_taint || (list_recv_r[list_head_r] == REC_BEAT_W'(RECORD_BEATS)));
  assign head_match = list_inst_r[list_head_r] == i_demand_inst && list_dm_r[list_head_r] == i_demand_dm;

  // Hand the head record to the loader, ahead of the drain head, or drop it
  // when the drain head wants another record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_r <= TAKE_IDLE;
      beat_r <= '0;
      drop_r <= '0;
    end else begin
      unique case (take_r)
        TAKE_IDLE: begin
          beat_r <= '0;
          drop_r <= '0;
          if (head_done && (head_taint || (i_demand_valid && !head_match))) begin
            take_r <= TAKE_DROP;
          end else if (head_done && i_load_ready) begin
            take_r <= TAKE_USE;
          end
        end
        TAKE_USE: begin
          if (o_rec_valid && i_rec_ready) begin
            beat_r <= beat_r + 1'b1;
            if (beat_r == REC_BEAT_W'(RECORD_BEATS - 1)) take_r <= TAKE_IDLE;
          end
        end
        TAKE_DROP: begin
          if (drop_r == list_recv_r[list_head_r]) begin
            take_r <= TAKE_IDLE;
          end else if (data_valid) begin
            drop_r <= drop_r + 1'b1;
          end
        end
        default: take_r <= TAKE_IDLE;
      endcase
    end
  end

  assign o_rec_valid = (take_r == TAKE_USE) && data_valid;
  assign o_rec_beat = data_head;
  assign o_rec_inst = list_inst_r[list_head_r];
  assign o_rec_dm = list_dm_r[list_head_r];
  assign data_pop = ((take_r == TAKE_USE) && i_rec_ready && data_valid) ||
      ((take_r == TAKE_DROP) && (drop_r != list_recv_r[list_head_r]) && data_valid);
  assign load_done = (take_r == TAKE_USE) && o_rec_valid && i_rec_ready &&
      (beat_r == REC_BEAT_W'(RECORD_BEATS - 1));
  assign list_pop = load_done || ((take_r == TAKE_DROP) && (drop_r == list_recv_r[list_head_r]));

`ifndef SYNTHESIS
  // Data never overflows its buffer, a read is requested only with room
  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_rd_data_valid |-> data_ready);
  a_data_level :
  assert property (@(posedge clk) disable iff (!rst_n) data_level <= DATA_LEVEL_W'(DATA_DEPTH));
  a_data_owner :
  assert property (@(posedge clk) disable iff (!rst_n) i_rd_data_valid |-> ledger_count_r != '0);

  // A taint covers only bursts taken, and a record in use is never tainted
  a_taint_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      taint_lasts_r + taint_refused_r <= taint_bursts_r && taint_bursts_r <= ledger_count_r);
  a_use_clean :
  assert property (@(posedge clk) disable iff (!rst_n) take_r == TAKE_USE |-> !head_taint);

  // Request stays up until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  // No record is requested twice, or while it is loaded or its write-back is
  // pending
  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) start_issue |-> !pred_listed && !pred_busy);

  // Record beats hold until the loader takes them
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      {o_rec_beat, o_rec_inst, o_rec_dm}
  ));

  // Block starts come one at a time, and one demand matches one block
  a_one_block_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(i_block_start));
  a_one_order_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(order_match));
  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_r <= (ORDER_W + 1)'(ORDER_DEPTH));

  // Lists stay within their depths
  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n) list_count_r <= (LIST_W + 1)'(LIST_DEPTH));
  a_ledger_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ledger_count_r <= (LEDGER_W + 1)'(LEDGER_DEPTH));
`endif

endmodule
