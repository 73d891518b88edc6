// Pin walk over the slots of a span

module cor_ring_walk
  import cor_pkg::*;
  import cor_ring_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [SEG_CNT_W-1:0] i_nseg,

    // Accepted spans, their ends and a ring stop
    input logic i_accept_valid,
    // The trigger number is for the dump header only
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_span_t i_accept,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_INST-1:0] i_span_end,
    input logic i_release,

    // Finished slots from the writer
    input logic i_close_valid,
    // The slot table is indexed by the slot number modulo its depth
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [SLOT_SEQ_W-1:0] i_close_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input cor_slot_info_t i_close_info,
    input logic [SLOT_SEQ_W-1:0] i_closed_slots,

    // Pin reads through the sequencer
    output logic o_pin_valid,
    input logic i_pin_ready,
    output cor_pin_op_t o_pin_op,
    input logic i_pin_done,
    // The sequencer has checked the slot number already
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_pin_op_t i_pin_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_pin_holdable,
    output logic o_pin_set,

    // Pinned slots in slot order, and the walk's outcome
    output logic o_push_valid,
    output logic [INST_W-1:0] o_push_inst,
    output cor_pin_entry_t o_push_entry,
    output logic [NUM_INST-1:0] o_walk_done,
    output logic [NUM_INST-1:0] o_cut,
    output logic [NUM_INST-1:0] o_no_slot,
    output logic [SEG_CNT_W-1:0] o_inst_pinned[NUM_INST]
);

  localparam int SLOT_INDEX_W = $clog2(MAX_SEGMENTS);
  localparam int SLOT_INFO_W = $bits(cor_slot_info_t);
  localparam int PIN_OP_W = $bits(cor_pin_op_t);
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int PENDING_W = FIFO_LEVEL_W + 1;

  // Walk state per instance
  logic [NUM_INST-1:0] walking_r;
  logic [NUM_INST-1:0] ending_r;
  logic [NUM_INST-1:0] generation_r;
  logic [NUM_INST-1:0] first_r;
  logic [NUM_INST-1:0] lost_r;
  logic [NUM_INST-1:0] cut_r;
  logic [NUM_INST-1:0] done_r;
  logic [SLOT_SEQ_W-1:0] cursor_r[NUM_INST];
  logic [FRAME_W-1:0] span_start_r[NUM_INST];
  logic [FRAME_W-1:0] span_last_r[NUM_INST];
  logic [SEG_CNT_W-1:0] quota_r[NUM_INST];
  logic [SEG_CNT_W-1:0] count_r[NUM_INST];
  logic [PENDING_W-1:0] pending_r[NUM_INST];

  // Slot reads in flight
  logic [INST_W-1:0] turn_r;
  logic [NUM_INST-1:0] ready_to_read;
  logic issue;
  logic [INST_W-1:0] issue_inst;
  logic [PENDING_W-1:0] inflight_r;
  logic w1_valid_r;
  cor_pin_op_t w1_op_r;
  logic w2_valid_r;
  cor_pin_op_t w2_op_r;
  cor_slot_info_t w2_info_r;
  cor_slot_info_t slot_rdata;

  // Slot decisions
  logic w2_live;
  logic w2_beyond;
  logic w2_before;
  logic w2_last;
  logic w2_push;
  logic fifo_ready;
  logic fifo_take;
  // The read count bounds the queue, so its level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FIFO_LEVEL_W-1:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PIN_OP_W-1:0] fifo_data;
  cor_pin_op_t pin_in;

  // Pin decisions
  logic q2_live;
  logic pin_room;

  // Compare frame numbers modulo 2^32
  function automatic logic frame_after(logic [FRAME_W-1:0] a, logic [FRAME_W-1:0] b);
    logic [FRAME_W-1:0] diff;
    diff = a - b;
    return !diff[FRAME_W-1] && (diff != '0);
  endfunction

  // Slot table, written as each slot closes
  cor_ram_1r1w #(
      .DEPTH(MAX_SEGMENTS),
      .WIDTH(SLOT_INFO_W)
  ) u_slot_table (
      .clk(clk),
      .i_wr_en(i_close_valid),
      .i_wr_addr(i_close_slot[SLOT_INDEX_W-1:0]),
      .i_wr_data(i_close_info),
      .i_rd_en(issue),
      .i_rd_addr(cursor_r[issue_inst][SLOT_INDEX_W-1:0]),
      .o_rd_data(slot_rdata)
  );

  // Choose the next instance to read a slot, in turn
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_ready
    assign ready_to_read[inst] = walking_r[inst] && !ending_r[inst] &&
        (cursor_r[inst] < i_closed_slots);
  end

  always_comb begin
    issue = 1'b0;
    issue_inst = turn_r;
    for (int step = NUM_INST; step >= 1; step--) begin
      if (ready_to_read[INST_W'(turn_r+INST_W'(step))]) begin
        issue = inflight_r < PENDING_W'(FIFO_DEPTH);
        issue_inst = INST_W'(turn_r + INST_W'(step));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_r <= '0;
    end else if (issue) begin
      turn_r <= issue_inst;
    end
  end

  // Carry the read to the registered slot word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w1_valid_r <= 1'b0;
      w2_valid_r <= 1'b0;
    end else begin
      w1_valid_r <= issue;
      w2_valid_r <= w1_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      w1_op_r.inst <= issue_inst;
      w1_op_r.generation <= generation_r[issue_inst];
      w1_op_r.slot <= cursor_r[issue_inst];
      w1_op_r.segment <= '0;
    end
    if (w1_valid_r) begin
      w2_op_r   <= w1_op_r;
      w2_info_r <= slot_rdata;
    end
  end

  // Place the slot against the span
  assign w2_live = w2_valid_r && walking_r[w2_op_r.inst] && !ending_r[w2_op_r.inst] &&
      (w2_op_r.generation == generation_r[w2_op_r.inst]);
  assign w2_beyond = frame_after(w2_info_r.head_frame, span_last_r[w2_op_r.inst]);
  assign w2_before = frame_after(span_start_r[w2_op_r.inst], w2_info_r.tail_frame);
  assign w2_last = frame_after(
      w2_info_r.tail_frame, span_last_r[w2_op_r.inst]
  ) || ((w2_info_r.tail_frame == span_last_r[w2_op_r.inst]) && w2_info_r.tail_done);
  assign w2_push = w2_live && !w2_beyond && !w2_before;

  // Queue the span's slots for the sequencer
  always_comb begin
    pin_in = w2_op_r;
    pin_in.segment = w2_info_r.segment;
  end

  cor_fifo #(
      .WIDTH(PIN_OP_W),
      .DEPTH(FIFO_DEPTH)
  ) u_pin_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(w2_push),
      .o_ready(fifo_ready),
      .i_data(pin_in),
      .o_valid(o_pin_valid),
      .i_ready(i_pin_ready),
      .o_data(fifo_data),
      .o_level(fifo_level)
  );

  assign o_pin_op  = cor_pin_op_t'(fifo_data);
  assign fifo_take = o_pin_valid && i_pin_ready;

  // Count reads between the slot table and the sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + PENDING_W'(issue) - PENDING_W'(w2_valid_r && !w2_push) -
          PENDING_W'(fifo_take);
    end
  end

  // Pin the slot if the segment still holds it and the quota has room
  assign q2_live = i_pin_done && !i_release && walking_r[i_pin_op.inst] && !cut_r[i_pin_op.inst] &&
      (i_pin_op.generation == generation_r[i_pin_op.inst]);
  assign pin_room = count_r[i_pin_op.inst] < quota_r[i_pin_op.inst];
  assign o_pin_set = q2_live && i_pin_holdable && pin_room;

  assign o_push_valid = o_pin_set;
  assign o_push_inst = i_pin_op.inst;
  assign o_push_entry.segment = i_pin_op.segment;
  assign o_push_entry.lost_before = lost_r[i_pin_op.inst];

  // Walk state
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_walk
    logic start;
    logic slot_here;
    logic pin_here;
    logic finish;

    assign start = i_accept_valid && (i_accept.inst == INST_W'(inst));
    assign slot_here = w2_live && (w2_op_r.inst == INST_W'(inst));
    assign pin_here = q2_live && (i_pin_op.inst == INST_W'(inst));
    assign finish = walking_r[inst] && ending_r[inst] && (pending_r[inst] == '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        walking_r[inst] <= 1'b0;
        ending_r[inst] <= 1'b0;
        generation_r[inst] <= 1'b0;
        first_r[inst] <= 1'b0;
        lost_r[inst] <= 1'b0;
        cut_r[inst] <= 1'b0;
        done_r[inst] <= 1'b0;
        cursor_r[inst] <= '0;
        count_r[inst] <= '0;
        pending_r[inst] <= '0;
        o_no_slot[inst] <= 1'b0;
      end else begin
        o_no_slot[inst] <= 1'b0;
        if (i_release) begin
          walking_r[inst] <= 1'b0;
          generation_r[inst] <= !generation_r[inst];
          done_r[inst] <= 1'b0;
          count_r[inst] <= '0;
          pending_r[inst] <= '0;
        end else if (start) begin
          walking_r[inst] <= 1'b1;
          ending_r[inst] <= 1'b0;
          generation_r[inst] <= !generation_r[inst];
          first_r[inst] <= 1'b1;
          lost_r[inst] <= 1'b0;
          cut_r[inst] <= 1'b0;
          done_r[inst] <= 1'b0;
          count_r[inst] <= '0;
          pending_r[inst] <= '0;
          cursor_r[inst] <= (i_closed_slots > SLOT_SEQ_W'(i_nseg)) ?
              i_closed_slots - SLOT_SEQ_W'(i_nseg) : '0;
        end else if (i_span_end[inst]) begin
          done_r[inst]  <= 1'b0;
          count_r[inst] <= '0;
        end else begin
          // Step the read position
          if (issue && (issue_inst == INST_W'(inst))) begin
            cursor_r[inst] <= cursor_r[inst] + 1'b1;
          end

          // Place a slot, the oldest one read also checks the span's start
          if (slot_here) begin
            first_r[inst] <= 1'b0;
            if (first_r[inst] && frame_after(w2_info_r.head_frame, span_start_r[inst])) begin
              lost_r[inst] <= 1'b1;
            end
            if (w2_beyond || (w2_push && w2_last)) begin
              ending_r[inst] <= 1'b1;
            end
          end

          // Decide a pin
          if (pin_here) begin
            if (!i_pin_holdable) begin
              lost_r[inst] <= 1'b1;
            end else if (pin_room) begin
              lost_r[inst]  <= 1'b0;
              count_r[inst] <= count_r[inst] + 1'b1;
            end else begin
              cut_r[inst] <= 1'b1;
              ending_r[inst] <= 1'b1;
            end
          end
          pending_r[inst] <= pending_r[inst] + PENDING_W'(w2_push && (w2_op_r.inst == INST_W'(inst))) -
              PENDING_W'(i_pin_done && (i_pin_op.inst == INST_W'(inst)) &&
                         (i_pin_op.generation == generation_r[inst]));

          // End the walk once every slot read has been decided
          if (finish) begin
            walking_r[inst] <= 1'b0;
            done_r[inst] <= count_r[inst] != '0;
            o_no_slot[inst] <= count_r[inst] == '0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (start) begin
        span_start_r[inst] <= i_accept.span_start;
        span_last_r[inst] <= i_accept.span_end - 1'b1;
        quota_r[inst] <= i_accept.quota;
      end
    end

    assign o_inst_pinned[inst] = count_r[inst];
  end

  assign o_walk_done = done_r;
  assign o_cut = cut_r;

`ifndef SYNTHESIS
  // The queue never overflows
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && w2_push |-> fifo_ready);
  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_r <= PENDING_W'(FIFO_DEPTH));

  // A walk reads only finished slots and pins within its quota
  a_read_finished :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> cursor_r[issue_inst] < i_closed_slots);
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_checks
    a_within_quota :
    assert property (@(posedge clk) disable iff (!rst_n) count_r[inst] <= quota_r[inst] || !walking_r[inst] && !done_r[inst]);
    a_start_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_accept_valid && (i_accept.inst == INST_W'(inst)) |-> !walking_r[inst] && !done_r[inst]);
  end
`endif

endmodule
