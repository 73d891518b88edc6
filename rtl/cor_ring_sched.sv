// Dump packet scheduler

module cor_ring_sched
  import cor_pkg::*;
  import cor_ring_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // The memory manager checks the window's size
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_window_t i_ring_window,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [SEG_LOG2_W-1:0] i_seg_log2,

    // Spans and their pinned slots
    input logic i_accept_valid,
    // The walk keeps the quota
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_span_t i_accept,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_push_valid,
    input logic [INST_W-1:0] i_push_inst,
    input cor_pin_entry_t i_push_entry,
    input logic [NUM_INST-1:0] i_walk_done,
    input logic [NUM_INST-1:0] i_cut,

    // Ring stop and release
    input  logic i_stop,
    output logic o_idle,
    output logic o_release,

    // Entry reads through the sequencer
    output logic o_rd_valid,
    input logic i_rd_ready,
    output logic [SEG_W-1:0] o_rd_segment,
    input logic i_rd_done,
    input cor_seg_entry_t i_entry,

    // Dump mover
    output logic o_cmd_valid,
    input logic i_cmd_ready,
    output cor_dump_cmd_t o_cmd,
    input logic i_done_valid,
    input logic [INST_W-1:0] i_done_inst,
    input logic i_done_last_of_span,
    input logic i_mover_idle,

    // Span ends and counts
    output logic [NUM_INST-1:0] o_span_end,
    output logic [NUM_INST-1:0] o_dump_event
);

  localparam int LIST_DEPTH = NUM_INST * MAX_SEGMENTS;
  localparam int LIST_W = $bits(cor_pin_entry_t);
  localparam int SHIFTED_W = SEG_W + SEG_LOG2_MAX;
  localparam int WORD_W = 32;

  typedef enum logic [2:0] {
    SCHED_PICK,
    SCHED_LIST,
    SCHED_ENTRY,
    SCHED_WAIT,
    SCHED_ADDR,
    SCHED_SEND
  } sched_state_e;

  sched_state_e state_r;
  logic [INST_W-1:0] turn_r;
  logic [INST_W-1:0] inst_r;
  logic last_r;
  logic first_r;
  logic cut_r;

  // Span records
  logic [SEG_W-1:0] written_r[NUM_INST];
  logic [SEG_W-1:0] taken_r[NUM_INST];
  logic [NUM_INST-1:0] fresh_r;
  logic [FRAME_W-1:0] span_start_r[NUM_INST];
  logic [FRAME_W-1:0] span_end_r[NUM_INST];
  logic [SLOT_SEQ_W-1:0] trigger_r[NUM_INST];

  logic [NUM_INST-1:0] eligible;
  logic pick;
  logic [INST_W-1:0] pick_inst;
  logic list_en;
  logic list_we;
  logic [$clog2(LIST_DEPTH)-1:0] list_addr;
  cor_pin_entry_t list_rdata;
  cor_pin_entry_t slot_r;
  // The header carries only some of the entry's fields
  /* verilator lint_off UNUSEDSIGNAL */
  cor_seg_entry_t entry_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SHIFTED_W-1:0] shifted_r;

  // Choose an instance with a packet ready, in turn. A choice waits for room in the
  // mover, so a turn is never decided more than one packet ahead of the one being sent.
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_eligible
    logic [SEG_W-1:0] queued;
    assign queued = written_r[inst] - taken_r[inst];
    assign eligible[inst] = (queued > SEG_W'(1)) || ((queued == SEG_W'(1)) && i_walk_done[inst]);
  end

  always_comb begin
    pick = 1'b0;
    pick_inst = turn_r;
    for (int step = NUM_INST; step >= 1; step--) begin
      if (eligible[INST_W'(turn_r+INST_W'(step))]) begin
        pick = (state_r == SCHED_PICK) && !i_stop && !i_push_valid && i_cmd_ready;
        pick_inst = INST_W'(turn_r + INST_W'(step));
      end
    end
  end

  // Keep the lists of pinned slots, pushes first
  assign list_we = i_push_valid;
  assign list_en = i_push_valid || pick;
  assign list_addr = i_push_valid ? {i_push_inst, written_r[i_push_inst]} :
      {pick_inst, taken_r[pick_inst]};

  cor_ram_sp #(
      .DEPTH(LIST_DEPTH),
      .WIDTH(LIST_W)
  ) u_list (
      .clk(clk),
      .i_en(list_en),
      .i_we(list_we),
      .i_addr(list_addr),
      .i_wdata(i_push_entry),
      .o_rdata(list_rdata)
  );

  // Record spans and count pushed and taken slots
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_span
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        written_r[inst] <= '0;
        taken_r[inst]   <= '0;
        fresh_r[inst]   <= 1'b0;
      end else if (o_release || o_span_end[inst] ||
                   (i_accept_valid && (i_accept.inst == INST_W'(inst)))) begin
        written_r[inst] <= '0;
        taken_r[inst]   <= '0;
        fresh_r[inst]   <= 1'b1;
      end else begin
        if (i_push_valid && (i_push_inst == INST_W'(inst))) begin
          written_r[inst] <= written_r[inst] + 1'b1;
        end
        if (pick && (pick_inst == INST_W'(inst))) begin
          taken_r[inst] <= taken_r[inst] + 1'b1;
          fresh_r[inst] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (i_accept_valid && (i_accept.inst == INST_W'(inst))) begin
        span_start_r[inst] <= i_accept.span_start;
        span_end_r[inst] <= i_accept.span_end;
        trigger_r[inst] <= i_accept.trigger;
      end
    end
  end

  // Step through one packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= SCHED_PICK;
      turn_r  <= '0;
    end else begin
      unique case (state_r)
        SCHED_PICK: begin
          if (pick) begin
            state_r <= SCHED_LIST;
            turn_r  <= pick_inst;
          end
        end
        SCHED_LIST: begin
          state_r <= i_stop ? SCHED_PICK : SCHED_ENTRY;
        end
        SCHED_ENTRY: begin
          if (i_stop) begin
            state_r <= SCHED_PICK;
          end else if (i_rd_ready) begin
            state_r <= SCHED_WAIT;
          end
        end
        SCHED_WAIT: begin
          if (i_rd_done) begin
            state_r <= i_stop ? SCHED_PICK : SCHED_ADDR;
          end
        end
        SCHED_ADDR: begin
          state_r <= i_stop ? SCHED_PICK : SCHED_SEND;
        end
        default: begin
          if (i_cmd_ready || i_stop) begin
            state_r <= SCHED_PICK;
          end
        end
      endcase
    end
  end

  // Capture the slot, its entry and its address
  always_ff @(posedge clk) begin
    if (pick) begin
      inst_r  <= pick_inst;
      first_r <= fresh_r[pick_inst];
      last_r  <= (written_r[pick_inst] - taken_r[pick_inst] == SEG_W'(1)) && i_walk_done[pick_inst];
    end
    if (state_r == SCHED_LIST) begin
      slot_r <= list_rdata;
      cut_r  <= i_cut[inst_r];
    end
    if (state_r == SCHED_ENTRY) begin
      shifted_r <= SHIFTED_W'(slot_r.segment) << i_seg_log2;
    end
    if ((state_r == SCHED_WAIT) && i_rd_done) begin
      entry_r <= i_entry;
    end
    if (state_r == SCHED_ADDR) begin
      o_cmd.inst <= inst_r;
      o_cmd.addr <= i_ring_window.base + AXI_ADDR_W'(shifted_r);
      o_cmd.bytes <= entry_r.valid_bytes;
      o_cmd.last_of_span <= last_r;
      o_cmd.header <= '0;
      o_cmd.header[1:0] <= inst_r;
      o_cmd.header[15:8] <= entry_r.epoch;
      o_cmd.header[16] <= first_r;
      o_cmd.header[17] <= last_r;
      o_cmd.header[18] <= slot_r.lost_before;
      o_cmd.header[19] <= last_r && cut_r;
      o_cmd.header[20] <= entry_r.dropped;
      o_cmd.header[21] <= entry_r.frame_offset == entry_r.valid_bytes;
      o_cmd.header[WORD_W+:WORD_W] <= trigger_r[inst_r];
      o_cmd.header[2*WORD_W+:WORD_W] <= entry_r.seq;
      o_cmd.header[3*WORD_W+:WORD_W] <= entry_r.first_frame;
      o_cmd.header[4*WORD_W+:SEG_BYTES_W] <= entry_r.frame_offset;
      o_cmd.header[5*WORD_W+:SEG_BYTES_W] <= entry_r.valid_bytes;
      o_cmd.header[6*WORD_W+:WORD_W] <= span_start_r[inst_r];
      o_cmd.header[7*WORD_W+:WORD_W] <= span_end_r[inst_r];
      o_cmd.header[8*WORD_W+:SEG_W] <= slot_r.segment;
    end
  end

  assign o_rd_valid = state_r == SCHED_ENTRY;
  assign o_rd_segment = slot_r.segment;
  assign o_cmd_valid = (state_r == SCHED_SEND) && !i_stop;

  // Release every span once the stream is quiet after a stop
  assign o_idle = (state_r == SCHED_PICK) && i_mover_idle;
  assign o_release = i_stop && o_idle;

  // Count packets and end spans
  always_comb begin
    o_span_end   = '0;
    o_dump_event = '0;
    if (i_done_valid) begin
      o_dump_event[i_done_inst] = 1'b1;
      o_span_end[i_done_inst]   = i_done_last_of_span;
    end
  end

`ifndef SYNTHESIS
  logic stop_owed_r;

  // Follow a stop until its release
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_owed_r <= 1'b0;
    end else begin
      stop_owed_r <= (stop_owed_r || i_stop) && !o_release;
    end
  end

  // A stop holds until every span is released, because a packet dropped at the stop
  // is never sent
  a_stop_until_release :
  assert property (@(posedge clk) disable iff (!rst_n) stop_owed_r |-> i_stop);

  // A slot is taken only after it was pushed, and the last one only after the walk
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_checks
    a_taken_behind :
    assert property (@(posedge clk) disable iff (!rst_n)
        pick && (pick_inst == INST_W'(inst)) |-> written_r[inst] != taken_r[inst]);
  end
  a_last_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) o_cmd_valid && o_cmd.last_of_span |-> i_walk_done[o_cmd.inst]);

  // The command holds until the mover takes it or the ring stops
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || i_stop)
      rst_n && o_cmd_valid && !i_cmd_ready |=> o_cmd_valid && $stable(
      o_cmd
  ));
  a_no_push_clash :
  assert property (@(posedge clk) disable iff (!rst_n) !(pick && i_push_valid));
`endif

endmodule
